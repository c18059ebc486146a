Bluegrass L2 interface
======================

The Bluegrass L2 is the shared, coherent second-level cache of a dual-core processor. It holds
256 KiB in 8 ways of 64-byte lines and is inclusive of every line the cores cache. Each tag
entry also records which cores may hold its line and whether one of them holds it writable, so
the tags act as a snoop filter and a probe goes only to a core that can hold the line. Each core
connects over its own TileLink TL-C link, on which the L2 is the manager. An AXI4 subordinate
(the I/O port) gives other masters coherent access, an AXI4 manager (the memory port) goes to
the memory controller, an APB4 port carries maintenance commands, error records and counters,
and a Q-Channel lets the power controller stop the L2.

The links follow the TileLink specification 1.8.1, and we restate it only where the L2 chooses
between legal behaviours or asks more of a core. How the units inside work together is
described in L2 microarchitecture.

Sizes
-----

The top (``bg_l2_top``) has two configurations. The build is the one laid out. The stress
configuration is linted and run by the top-level tests, so that set conflicts, evictions of
lines the cores hold and a full entry table are frequent. Only these two are built and tested.

=================== ======= ====== ===========================================================
Parameter           Build   Stress Meaning
=================== ======= ====== ===========================================================
``SETS``            512     16     sets
``WAYS``            8       4      ways per set
``ENTRIES``         8       4      transaction entries, numbered 0 to ``ENTRIES`` - 1
capacity            256 KiB 4 KiB  ``SETS`` x ``WAYS`` x 64 bytes
tag bits            25      30     address bits above the set index
=================== ======= ====== ===========================================================

Both configurations have 64-byte lines carried as 8 beats of 64 bits, 40-bit physical
addresses, 4-bit TileLink source IDs, 3-bit sink IDs, 3-bit size fields and 4-bit AXI IDs on
both AXI ports. The set of an address is given by bits 14:6 in the build and bits 9:6 in the
stress configuration. Every address is treated as cacheable memory.

Clock and reset
---------------

There is one clock (``clk``, 333 MHz) and one synchronous active-low reset (``rst_n``). The
reset is also the reset of both TileLink links, ARESETn of both AXI interfaces and PRESETn of
the register port, so every core, master, subordinate and register bridge connected to the L2
must be reset with it. There is no other reset domain.

No handshake output is high in any cycle with ``rst_n`` low, the first cycle of reset included.
These are ``tl*_a_ready``, ``tl*_b_valid``, ``tl*_c_ready``, ``tl*_d_valid``, ``tl*_e_ready``,
``io_axi_arready``, ``io_axi_awready``, ``io_axi_wready``, ``io_axi_rvalid``,
``io_axi_bvalid``, ``mem_axi_arvalid``, ``mem_axi_awvalid``, ``mem_axi_wvalid``,
``mem_axi_rready``, ``mem_axi_bready`` and ``pready``. Nothing presented during reset is
transferred, and the L2 keeps no trace of it. ``qaccept_n`` and ``qdeny`` are low from the
first rising edge of ``clk`` with ``rst_n`` low until reset ends.

Reset clears every register to its reset value, every transaction entry and queue, the error
record and the counters. A message or transaction that was open on any port when reset was
asserted is never answered after it. After reset the init sweep writes every tag row invalid,
so the L2 starts with no valid line and no holder, and no port takes anything before the sweep
is over. A message, transaction or register access presented in the first cycle after reset
ends is handled normally. It is taken once its ready is high, which is at most
``SETS`` / tag macros + 16 cycles after the end of reset (272 cycles in the build, 32 in the
stress configuration) when ``qreq_n`` is high.

Every port but ``clk`` and ``qreq_n`` is timed with the budgets of the TLB block
(Bluegrass-TLB interface, Clock and reset), against its port clock, the ``clk`` edge delayed by
211 ps: a maximum input and output delay of 900 ps, a minimum input delay of 40 ps and a
minimum output delay of 50 ps. ``qreq_n`` is asynchronous and passes through ``bg_sync``.

Ports
-----

Core links
~~~~~~~~~~

Core 0 connects to the signals with the prefix ``tl0_`` and core 1 to ``tl1_``. Both links have
the signals below. Direction is seen from the L2.

================= ===== ========= ===========================================================
Signal            Width Direction Meaning
================= ===== ========= ===========================================================
``a_valid``       1     in        A message beat presented
``a_ready``       1     out       A beat taken
``a_opcode``      3     in        A opcode
``a_param``       3     in        grow parameter of an Acquire, 0 otherwise
``a_size``        3     in        log2 of the message's size in bytes
``a_source``      4     in        request's source ID
``a_address``     40    in        byte address
``a_mask``        8     in        byte lanes of the beat
``a_data``        64    in        Put data
``a_corrupt``     1     in        Put beat is corrupt
``b_valid``       1     out       Probe presented
``b_ready``       1     in        Probe taken
``b_opcode``      3     out       6 (ProbeBlock)
``b_param``       3     out       cap: 0 toT, 1 toB, 2 toN
``b_size``        3     out       6
``b_source``      4     out       0
``b_address``     40    out       line address (bits 5:0 zero)
``b_mask``        8     out       all ones
``b_data``        64    out       0
``b_corrupt``     1     out       0
``c_valid``       1     in        C message beat presented
``c_ready``       1     out       C beat taken
``c_opcode``      3     in        4 ProbeAck, 5 ProbeAckData, 6 Release, 7 ReleaseData
``c_param``       3     in        prune or report parameter
``c_size``        3     in        6
``c_source``      4     in        Release's source ID, echoed in ReleaseAck, ignored in a
                                  probe answer
``c_address``     40    in        line address
``c_data``        64    in        line data, beat 0 first
``c_corrupt``     1     in        beat is corrupt
``d_valid``       1     out       D message beat presented
``d_ready``       1     in        D beat taken
``d_opcode``      3     out       0 AccessAck, 1 AccessAckData, 2 HintAck, 4 Grant,
                                  5 GrantData, 6 ReleaseAck
``d_param``       2     out       cap of a Grant or GrantData, 0 otherwise
``d_size``        3     out       size of the message
``d_source``      4     out       source ID of the request or Release answered
``d_sink``        3     out       transaction entry of a Grant or GrantData, 0 otherwise
``d_denied``      1     out       access denied
``d_data``        64    out       read data, 0 in messages without data
``d_corrupt``     1     out       beat is corrupt
``e_valid``       1     in        GrantAck presented
``e_ready``       1     out       GrantAck taken
``e_sink``        3     in        ``d_sink`` of the Grant or GrantData acknowledged
================= ===== ========= ===========================================================

I/O port
~~~~~~~~

================================ ===== ========= ==============================================
Signal                           Width Direction Meaning
================================ ===== ========= ==============================================
``io_axi_arvalid``, ``arready``  1, 1  in, out   read address handshake
``io_axi_arid``                  4     in        read ID
``io_axi_araddr``                40    in        byte address
``io_axi_arlen``                 8     in        beats - 1
``io_axi_arsize``                3     in        bytes per beat, 0 to 3
``io_axi_arburst``               2     in        0 FIXED, 1 INCR, 2 WRAP
``io_axi_arlock``                1     in        ignored, an exclusive read is a normal read
``io_axi_arcache``               4     in        ignored
``io_axi_arprot``                3     in        ignored
``io_axi_arqos``                 4     in        ignored
``io_axi_rvalid``, ``rready``    1, 1  out, in   read data handshake
``io_axi_rid``                   4     out       read ID
``io_axi_rdata``                 64    out       read data
``io_axi_rresp``                 2     out       OKAY, SLVERR or DECERR
``io_axi_rlast``                 1     out       last beat of the burst
``io_axi_awvalid``, ``awready``  1, 1  in, out   write address handshake
``io_axi_aw*``                   \-    in        id (4), addr (40), len (8), size (3), burst
                                                 (2), lock, cache, prot and qos as on AR
``io_axi_wvalid``, ``wready``    1, 1  in, out   write data handshake
``io_axi_wdata``                 64    in        write data
``io_axi_wstrb``                 8     in        byte strobes
``io_axi_wlast``                 1     in        last beat of the burst
``io_axi_bvalid``, ``bready``    1, 1  out, in   write response handshake
``io_axi_bid``                   4     out       write ID
``io_axi_bresp``                 2     out       OKAY, SLVERR or DECERR
================================ ===== ========= ==============================================

Memory port
~~~~~~~~~~~

================================= ===== ========= =============================================
Signal                            Width Direction Meaning
================================= ===== ========= =============================================
``mem_axi_arvalid``, ``arready``  1, 1  out, in   read address handshake
``mem_axi_arid``                  4     out       transaction entry
``mem_axi_araddr``                40    out       byte address
``mem_axi_arlen``                 8     out       beats - 1, at most 7
``mem_axi_arsize``                3     out       3 (8 bytes)
``mem_axi_arburst``               2     out       1 (INCR)
``mem_axi_arlock``                1     out       0
``mem_axi_arcache``               4     out       0011 (normal, bufferable, modifiable)
``mem_axi_arprot``                3     out       000
``mem_axi_arqos``                 4     out       0
``mem_axi_rvalid``, ``rready``    1, 1  in, out   read data handshake, ``rready`` high in
                                                  every cycle from the second cycle after reset
``mem_axi_rid``                   4     in        transaction entry
``mem_axi_rdata``                 64    in        read data
``mem_axi_rresp``                 2     in        response, EXOKAY is taken as OKAY
``mem_axi_rlast``                 1     in        last beat
``mem_axi_awvalid``, ``awready``  1, 1  out, in   write address handshake
``mem_axi_aw*``                   \-    out       id, addr, len, size, burst, lock, cache,
                                                  prot and qos, with the values of AR
``mem_axi_wvalid``, ``wready``    1, 1  out, in   write data handshake
``mem_axi_wdata``                 64    out       write data
``mem_axi_wstrb``                 8     out       byte strobes
``mem_axi_wlast``                 1     out       last beat
``mem_axi_bvalid``, ``bready``    1, 1  in, out   write response handshake, ``bready`` high
                                                  in every cycle from the second cycle after
                                                  reset
``mem_axi_bid``                   4     in        transaction entry
``mem_axi_bresp``                 2     in        response, EXOKAY is taken as OKAY
================================= ===== ========= =============================================

Clock, reset, registers, interrupt and Q-Channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================== ===== ========= ===================================================
Signal                      Width Direction Meaning
=========================== ===== ========= ===================================================
``clk``                     1     in        clock
``rst_n``                   1     in        synchronous reset, active low
``psel``, ``penable``       1     in        APB4 select and enable
``pwrite``                  1     in        APB4 write
``paddr``                   12    in        register byte offset (bits 1:0 ignored)
``pwdata``                  32    in        write data
``pstrb``, ``pprot``        4, 3  in        ignored, every write writes the whole register
``pready``                  1     out       access complete
``prdata``                  32    out       read data
``pslverr``                 1     out       always 0
``irq``                     1     out       level interrupt
``qreq_n``                  1     in        Q-Channel request, asynchronous
``qaccept_n``, ``qdeny``    1     out       Q-Channel accept and deny
``qactive``                 1     out       Q-Channel activity, combinational
=========================== ===== ========= ===================================================

TileLink link
-------------

Each core's link carries the five TL-C channels. The L2 takes A, C and E messages and sends B
and D messages. A message with data has one beat per 8 bytes of its size, and at least one.
The beats of one message are never interleaved with another message on the same channel, but
``d_valid`` may fall between two beats of a message whose data is still arriving from memory.

Requests on A
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Request (opcode)
     - Fields the core must send
     - Response
   * - AcquireBlock (6), NtoB (0)
     - size 6, line-aligned address, mask all ones
     - GrantData, cap toB
   * - AcquireBlock (6), NtoT (1)
     - as above
     - GrantData, cap toT
   * - AcquireBlock (6), BtoT (2)
     - as above
     - Grant (no data), cap toT, if the directory still shows the requester as a holder
       when the request is looked up, otherwise GrantData, cap toT
   * - AcquirePerm (7), NtoT (1) or BtoT (2)
     - as above
     - Grant, cap toT
   * - Get (4)
     - size 0 to 6, address aligned to the size, mask of the addressed bytes
     - AccessAckData of the request's size
   * - PutFullData (0)
     - size 0 to 6, aligned, mask of every addressed byte
     - AccessAck of the request's size
   * - PutPartialData (1)
     - size 0 to 6, aligned, mask a subset of the addressed bytes
     - AccessAck of the request's size
   * - ArithmeticData (2), LogicalData (3)
     - any
     - AccessAckData of the request's size, denied and corrupt on every beat, data 0
   * - Intent (5)
     - any
     - HintAck, denied

The D messages carry these fields. ``d_source`` is always the ``a_source`` of the request
answered, or the ``c_source`` of the Release.

=============== ====== ========= ================= ========= ======================= ==========
Message         Opcode d_param   d_size            d_sink    d_denied                Beats
=============== ====== ========= ================= ========= ======================= ==========
GrantData       5      cap       6                 entry     0                       8
Grant           4      0 (toT)   6                 entry     0                       1
AccessAckData   1      0         request's a_size  0         1 for atomics           as below
AccessAck       0      0         request's a_size  0         1 after a failed        1
                                                             write-around
HintAck         2      0         request's a_size  0         1                       1
ReleaseAck      6      0         6                 0         0                       1
=============== ====== ========= ================= ========= ======================= ==========

The sink of a Grant or GrantData is the transaction entry that serves the request (0 to
``ENTRIES`` - 1). ``d_corrupt`` is 0 in every message without data, and it is set on data
beats only as Errors and poison states.

The core must answer every Grant and GrantData with one GrantAck whose ``e_sink`` is the
message's ``d_sink``. The entry holds the line until the GrantAck arrives, so no Probe for
that block is sent while its GrantAck is outstanding, and no other request for the line is
served meanwhile.

An AcquireBlock hit answers with the L2's line after any probe has been answered. An
AcquirePerm transfers permission only, but on a miss the L2 still reads the line from memory
into its way before it grants. A miss of either allocates the line (see Victim choice).

A Get is answered with the beats that hold the addressed bytes, starting at the beat of the
address. A Get of 8 bytes or less gets one beat, and a Get of 16, 32 or 64 bytes gets 2, 4
or 8 beats. Every beat is a full 64-bit word of the line, so bytes outside the request carry
the L2's data. A Get hit on a line that a core holds at T probes that core toT first, the
requester included. A Get miss allocates the line, and its beats go to the core as the refill
brings them.

A Put hit probes every holder toN, the requester included if it holds the line. Once every
probe is answered, the Put's bytes (by mask) are merged over the line, the line becomes dirty,
and the AccessAck is sent. A Put miss writes around to memory without allocating the line, and
its AccessAck is sent after the memory port's B. A B of SLVERR or DECERR makes the write-around
failed.

Atomics and Intent are not supported and are never performed. Each is answered as the table
gives and is recorded in the error record with cause 4 (unsupported).

Releases and probe answers on C
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======================== =================================================
Message (opcode)    Parameter                Response
=================== ======================== =================================================
Release (6)         prune or report          ReleaseAck
ReleaseData (7)     prune or report          ReleaseAck, data written into the L2 line
ProbeAck (4)        report after the probe   none
ProbeAckData (5)    report after the probe   none, data written into the L2 line
=================== ======================== =================================================

The parameters are those of the TileLink specification 1.8.1, section 9.1.4: TtoB 0, TtoN 1,
BtoN 2, TtoT 3, BtoB 4 and NtoN 5. Every C message has ``c_size`` 6 and a line-aligned
address, and a message with data has 8 beats. A ProbeAck or ProbeAckData carries the report
parameter of the core's permission after the probe.

The ReleaseAck does not wait for the transaction that holds the line, and it is sent also while
a Probe for that block to that core is outstanding. No Release is ever refused because its line
is busy. The one wait is for an answer of the same line that is already on its way from the
L2's line buffer to a core (a Grant or Get answer being sent beat by beat): the Release waits
in the C channel until that answer's last beat has left, so that every beat of the answer
comes from one version of the line, and is then taken and acknowledged. The wait is bounded by
one D message to the requester. C and E
messages never wait behind A requests. ``c_ready`` and ``e_ready`` may be low for some cycles,
but never because an A request waits.

Data that a Release or a probe answer returns is written into the L2 line, which becomes dirty.
Data returned for a line that is being evicted goes to that victim's writeback instead.

Probes on B
~~~~~~~~~~~

The L2 sends ProbeBlock only, with the fields of the port table. At most one Probe per block
per core is outstanding, from the B handshake until the core's ProbeAck or ProbeAckData has
been taken. The core must answer every Probe, including while its own Acquire for the block is
pending.

What the L2 requires of a core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The concurrency rules of the TileLink specification 1.8.1, section 9.2 (Flows and Waves),
  hold on the link.
- A core gives up permission only with a Release, never silently, because the directory must
  know whether a core can hold a line. A clean line is released without data.
- Source IDs of A requests and Releases in flight are distinct, as TileLink requires.
- Only the messages and parameters in the tables above are sent.

A C message that no transaction and no line expects (a probe answer with no Probe outstanding,
or a Release of a line the directory does not show the core holding) is recorded with cause 5
(protocol). A Release of that kind is still answered with ReleaseAck, and its data is dropped.

Directory and probes
--------------------

The L2 keeps for every valid line a presence bit per core and a trunk bit, set when the one
present core holds the line at T. A core whose presence bit is set is a holder. A holder may
hold the line at B, or at T if the trunk bit is set. A core at T may have written the line
without telling the L2, so its copy is treated as possibly dirty whenever another reader needs
the data.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Request
     - Probes sent
     - Directory after
   * - AcquireBlock NtoB, no other core at T
     - none
     - requester present
   * - AcquireBlock NtoB, the other core at T
     - toB to the owner, which returns its dirty data
     - both present, no trunk
   * - AcquireBlock or AcquirePerm to T
     - toN to every other holder
     - requester alone present, trunk
   * - Get or I/O read
     - toT to a core at T, which keeps T and returns its dirty data
     - unchanged
   * - Put or I/O write, hit
     - toN to every holder
     - no holder, line dirty
   * - eviction of a held line
     - toN to every holder
     - line invalid
   * - clean (maintenance)
     - toT to a core at T
     - unchanged, line clean
   * - flush (maintenance)
     - toN to every holder
     - line invalid

A miss finds no holder, because the L2 is inclusive, so it sends probes only for its victim.
A Release changes the directory by its parameter. TtoB clears the trunk bit, TtoN and BtoN
clear the core's presence bit (and the trunk bit), and TtoT, BtoB and NtoN change nothing.
A probe answer changes it the same way. When a request's probes are answered, the final
directory state counts every answer and every Release that arrived for the line meanwhile.

Victim choice
~~~~~~~~~~~~~

A miss that allocates (AcquireBlock, AcquirePerm, Get) takes an invalid way of its set if
there is one. Otherwise it takes the tree-PLRU choice among the ways no core holds, and
otherwise the tree-PLRU choice among all ways. A way whose line an active transaction holds is
never chosen, and a miss whose set has no other way waits and retries. The PLRU state is not
visible at the ports, so the tests check this order of preference and not which way the PLRU
picks among equals. The victim's holders are probed toN and its dirty data is written back.
The refill is written into the way only after every probe of the victim has been answered and
any dirty data is in the writeback buffer, but the refill's beats go on to the core as they
arrive.

Memory port
-----------

Each memory transaction carries the AXI ID of the transaction entry that issued it. Every
transfer is INCR with 8-byte beats (AxSIZE 3), AxCACHE 0011, AxPROT 000, AxLOCK 0 and AxQOS 0,
and ``mem_axi_rready`` and ``mem_axi_bready`` are high in every cycle from the second cycle after
reset.

============== ============================================================================
Transfer       Form
============== ============================================================================
refill         AR at the line address, 8 beats, beats forwarded to the core as they arrive
writeback      AW at the line address, 8 beats, every strobe set
read-around    AR from the lowest to the highest 8-byte word the I/O line operation reads
write-around   AW from the lowest to the highest 8-byte word the I/O operation or Put
               writes, strobes of the written bytes (0 for a word not written)
============== ============================================================================

R beats of different IDs may be interleaved. W beats follow the order of their AWs, and the
first W beat of a burst is never presented before the cycle in which its AW is first presented.
A victim's writeback and a write-around hold their line until their B arrives, so no request
for that line proceeds, and no refill reads memory, before a write to that line has landed.
A poisoned line is never written back.

I/O port
--------

The I/O port is an AXI4 subordinate with coherent access to every line. A burst may be INCR,
WRAP or FIXED, with AxSIZE up to 3 and any legal length. It is split at line boundaries into
line operations, which pass the L2 in burst order. A FIXED burst is one line operation per beat.

- A read hit returns the L2's data after any toT probe of a core at T. A read miss reads around
  from memory without allocating, because no core holds a line the L2 does not hold.
- A write hit probes every holder toN and merges the strobed bytes over the line, which
  becomes dirty. A write miss writes around to memory without allocating.
- Read data is returned in order of AR acceptance, with no interleaving of bursts, and at
  least 4 reads may be outstanding.
- Each write burst gets one B after its last line operation and every earlier write burst have
  completed, so B responses come in order of AW acceptance. A write-around completes at its
  memory B.
- W beats are taken in AW order. ``wready`` may stay low until the burst's AW has been accepted.
- RRESP is OKAY, or the error of the read-around or of a poisoned line (see Errors and poison).
  BRESP is OKAY, or the first error a write-around of the burst got from memory.
- AxLOCK, AxCACHE, AxPROT and AxQOS are ignored. An exclusive access is performed as a normal
  one and answered OKAY, which tells the master it failed.

Errors and poison
-----------------

A line is poisoned when its data is known to be bad. These rules apply:

- A refill beat with RRESP SLVERR or DECERR sets ``d_corrupt`` on the D beat from that line
  beat and on every D beat from a later line beat of the GrantData or AccessAckData, and
  ``d_denied`` stays 0 on every beat. The line is kept with its presence bit and poisoned, and
  the error is recorded with cause 1 (refill). A Grant after a failed refill is sent as usual.
- Every later reader of a poisoned line gets ``d_corrupt`` on every beat of its GrantData or
  AccessAckData, or SLVERR on every I/O read beat from the line. The data of a corrupt or
  SLVERR beat is not defined.
- A ReleaseData or ProbeAckData with a corrupt beat, and a Put hit with a corrupt beat, poison
  the line. A full-line write with good data (ReleaseData or ProbeAckData without a corrupt
  beat, a PutFullData of 64 bytes without one, or an I/O line operation with all 64 strobes
  set) clears the poison. Other writes merge into a poisoned line and leave it poisoned.
- A poisoned line that is dropped (evicted, flushed or invalidated) is recorded with cause 3
  (poison drop), because every write merged into it since is lost.
- A writeback that gets BRESP SLVERR or DECERR loses its data and is recorded with cause 2
  (writeback).
- Read-around and write-around errors go back to their requester only (RRESP, BRESP or
  AccessAck denied) and are not recorded. A Put miss with a corrupt beat is written around
  with its data as it is.

The error record keeps the cause and address of the first error and counts the later ones
until software clears it. The address is the request's byte address for causes 4 and 5 and the
line address for the others. If two errors occur in one cycle, which of them is recorded first
is free, and the other is counted.

Registers
---------

The registers are 32 bits wide at word offsets. Unlisted offsets read 0 and ignore writes, and
unlisted bits read 0. A register write takes effect at the edge that ends its access phase.
``pready`` is high in every access phase except while the ports are closed (during the init
sweep and while the Q-Channel keeps them closed). Then it is held low and the access waits.

The access types are RW (read and write), RO (read only, writes ignored), W1C (a 1 written
clears the bit), WO (reads 0) and WC (read only, and a write of any value clears it to 0).

======== ================== ====== =========== ==============================================
Offset   Register           Access Reset       Fields
======== ================== ====== =========== ==============================================
0x000    MAINT_START_LO     RW     0           [31:0] start address bits 31:0
0x004    MAINT_START_HI     RW     0           [7:0] start address bits 39:32
0x008    MAINT_END_LO       RW     0           [31:0] end address bits 31:0
0x00C    MAINT_END_HI       RW     0           [7:0] end address bits 39:32
0x010    MAINT_CMD          WO     0           [1:0] 1 clean range, 2 flush range,
                                               3 flush all, a write starts the command
0x014    STATUS             RO/W1C 0           [0] MAINT_BUSY (RO), [1] ERROR (RO),
                                               [2] CMD_ERROR (W1C)
0x018    IRQ_ENABLE         RW     0           [1:0] one enable per IRQ_STATUS bit
0x01C    IRQ_STATUS         W1C    0           [0] MAINT_DONE, [1] ERROR
0x020    ERROR_CAUSE        WC     0           [2:0] cause of the first error, a write clears
                                               the whole error record
0x024    ERROR_ADDR_LO      RO     0           [31:0] address bits 31:0
0x028    ERROR_ADDR_HI      RO     0           [7:0] address bits 39:32
0x02C    ERROR_COUNT        RO     0           [31:0] errors after the first, saturating
0x040    COUNT_LOOKUPS      WC     0           [31:0] lookups
0x044    COUNT_MISSES       WC     0           [31:0] misses
0x048    COUNT_PROBES       WC     0           [31:0] probes sent
0x04C    COUNT_WRITEBACKS   WC     0           [31:0] writebacks
0x0FC    ID                 RO     0x4C320100  [31:0] block identifier
======== ================== ====== =========== ==============================================

STATUS. MAINT_BUSY is high from the cycle after a MAINT_CMD write that starts a command until
the command completes. ERROR is high while the error record holds an error (ERROR_CAUSE is not
0). CMD_ERROR is set by a write of MAINT_CMD while MAINT_BUSY is high.

IRQ_STATUS. MAINT_DONE is set when a command completes. ERROR is set whenever an error is
recorded or counted. ``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE, from a flop, so it follows
the status one cycle later.

Error record. The causes are 0 none, 1 refill, 2 writeback, 3 poison drop, 4 unsupported and
5 protocol. While ERROR_CAUSE is 0 the next error writes its cause and address. Later errors
add 1 to ERROR_COUNT, which stops at 0xFFFFFFFF. A write of ERROR_CAUSE clears the cause, the
address and the count.

Counters. Each is 32 bits, wraps to 0, and is cleared by a write of any value. COUNT_LOOKUPS
counts every A request of either core other than atomics and Intent, and every I/O line
operation, once each. COUNT_MISSES counts those of them that miss. COUNT_PROBES counts every
ProbeBlock sent on either link, and COUNT_WRITEBACKS every writeback burst issued on the memory
port. A counter may lag its events by a few cycles, and it is exact whenever the L2 is idle.

Maintenance
-----------

A write of MAINT_CMD while MAINT_BUSY is low starts a command. A write of 0 does nothing. The
range commands cover every line from the line that holds the start address to the line that
holds the end address, both included, and do nothing if the end is below the start. The range
registers are read at the MAINT_CMD write.

- Clean range. Every valid line of the range is probed as the directory table gives and
  written back if it is dirty in the L2 or came back dirty. The line stays valid and clean,
  and the cores keep their permissions. A poisoned line is neither written back nor dropped.
- Flush range. Every valid line of the range is probed as the directory table gives, written
  back if it is dirty, and invalidated.
- Flush all. Every set, in order from set 0, is read once, and every valid way in it is
  flushed as above. A line allocated in a set after that set has been read is left valid.

Each line operation waits behind a busy line like any request, so maintenance is ordered with
other traffic line by line, and traffic goes on meanwhile. A command completes once every line
operation it started has completed, its writebacks' B included. Software cleans a range before
a non-coherent master reads it, and flushes all before the L2 is powered down.

Q-Channel
---------

The L2 is quiescent when no transaction entry is active, every port queue is empty, no
maintenance command runs, no APB access is open, no core holds a line and no line is dirty.
Software therefore stops the cores' accesses through the L2 and flushes all before it asks for
power-down, because the flush probes every holder toN and writes every dirty line back. A beat
counts toward quiescence from the cycle after its handshake.

When the synchronized ``qreq_n`` falls, the A channels of both links, the I/O port's AR and AW
channels and the register port (``pready``) close. One cycle later the L2 accepts
(``qaccept_n`` low) if it is quiescent and denies (``qdeny`` high) otherwise. The B, C, D and
E channels, the I/O port's W, R and B channels and the memory port stay open so that traffic in
flight can finish. After a deny the ports reopen in the cycle in which ``qdeny`` falls. After an
accept the ports stay closed until ``qreq_n`` rises, and then the init sweep invalidates every
line before any port opens, because the clock may have been stopped and the tags lost.
Registers, the error record and the counters keep their contents.

``qactive`` is high in any cycle in which an A, C or E beat on either link, an I/O AR, AW or W
beat, or ``psel`` is presented, and in the cycle after one in which the L2 was not quiescent.
It is combinational, so it works with the clock stopped. The L2 leaves reset stopped if
``qreq_n`` is low and running if it is high, as the AMBA Low Power Interface Specification
requires.

Latency
-------

Latencies are counted with every ready of the other side high and no other traffic. The table
gives the targets, and the measured figures are in the README.

=================================================================== =========================
Case                                                                Target
=================================================================== =========================
Get or AcquireBlock hit with no probe, A handshake to first D beat  8 cycles, then one beat
                                                                    per cycle
miss with a 20-cycle memory (AR to first R), with or without a      40 cycles to the first
dirty victim, no probe                                              D beat
hit on a line the other core holds at T, that core answering the    24 cycles to the first
probe 4 cycles after its B handshake                                D beat
ReleaseData, last beat to ReleaseAck                                8 cycles
I/O read hit, single beat, AR handshake to R                        8 cycles
both cores streaming 64-byte Get hits, 4 outstanding each           at least 0.9 beats per
                                                                    cycle on each D channel
flush all with no valid line, MAINT_CMD write to completion         ``SETS`` x 2 + 32 cycles
wake or reset to ports open                                         ``SETS`` / tag macros
                                                                    + 16 cycles
=================================================================== =========================

By design a hit with no probe presents its first D beat 5 cycles after the A handshake
(L2 microarchitecture, Latency). The build has two tag macros and the stress configuration one.

Where requests meet
-------------------

A core's A requests enter the L2 in the order they were accepted, and one that waits holds
back the later requests of that core. Where requests meet on one line or resource, the outcome
is as follows.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Both cores send an A request for one line in one cycle
     - The pipeline takes them in turn, round robin between the cores. The second waits in its
       core's A queue until the transaction of the first has retired (for an Acquire, after
       its GrantAck), and it is then looked up against the directory as the first left it.
       Which core goes first is free.
   * - Both cores on one set, different lines
     - Independent. A miss may pick a way that the other core's request hits only if no
       active transaction holds it.
   * - A Release crossing a Probe for the same block
     - The L2 accepts the Release, applies it to the transaction that holds the line (its
       data goes into the line, or into the victim's writeback if the block is being evicted)
       and sends ReleaseAck at once (after the last beat of an answer of that line already on
       its way, see above). The core then answers the Probe with the report
       parameter of its new permission (NtoN after a Release to N). The block's final
       directory state counts both.
   * - An Acquire from a core that is being probed for that block
     - The Acquire waits until the transaction that sent the probe has retired, and the core
       answers the probe meanwhile, because C does not wait behind A. The Acquire is then
       looked up against the directory as the probe left it, so a BtoT from a core probed to
       N gets GrantData.
   * - A Put or I/O write while a core holds the line
     - Every holder is probed toN. The write is merged after every answer, over any dirty
       data they return, and its response follows the merge.
   * - An eviction of a line a core is acquiring
     - The Acquire waits until the evicting transaction has retired, with its probes answered
       and its writeback's B received. It then misses and reads the line from memory, which
       holds the written-back data.
   * - A request for a line whose writeback or write-around is in flight
     - It waits until that write's B. No refill reads memory before a write to its line has
       landed.
   * - A Release for a line no transaction holds
     - Applied in one pass, and its ReleaseAck follows at once.
   * - A core holds ``d_ready`` or ``b_ready`` low
     - A core that holds D low stalls only its own D messages and its own requests that need
       D room. A core that holds B low stalls only the transactions that must probe it. The
       other core and the I/O port go on, because a core's requests never take the last free
       transaction entry, so one core holds at most ``ENTRIES`` - 1 entries.
   * - Two I/O reads, or two I/O writes
     - Reads return in order of AR acceptance and write B responses in order of AW
       acceptance, whatever their IDs, lines, hits and misses.
   * - A core request and an I/O or maintenance operation on one line
     - They are served one after the other, each against the directory as the other left it.
       Which goes first is free.
   * - An error and a write of ERROR_CAUSE in one cycle
     - The clear takes effect first, and the error becomes the first of the new record.

Protocol model
--------------

The protocol is model-checked in Murphi with two models under ``model/``. ``bg_l2_msg`` covers
the messages of both links, the directory and the transaction entries, and ``bg_l2_pipe``
covers the pipeline cycle by cycle. ``make model`` runs them. Their findings, and the rules
their writer had to decide, are listed below.

Both models check single writer or many readers, inclusion, the value of every read against
the last write, the TileLink concurrency rules and deadlock (rumur's stuck-state check, and
the liveness property that every request completes).

.. list-table::
   :header-rows: 1

   * - model
     - what it holds
     - states
     - result
   * - ``bg_l2_msg``
     - two cores, the L2 with one set of one way for two lines, two transaction entries,
       memory, every link channel as a queue of depth 1, cores that acquire (every grow
       param and AcquirePerm), write silently at T, release and answer probes at any time,
       Get and PutFullData, one I/O agent with line reads and writes
     - 1,481,891
     - no error (``make model-bg_l2_msg``, 203 s of checking on a loaded machine)
   * - ``bg_l2_pipe``
     - one set of two ways, three lines, two entries, an A slot per core and one C slot, the
       tag row read-modify-write, the set-conflict stall, the busy-line check, victim choice,
       Releases for busy lines and retirement through the pipeline, cycle by cycle
     - 6,084,406
     - no error (``make model-bg_l2_pipe``, 145 s)

The pipeline model found one fault in the first form of the rules. A Release for a line whose
entry had already sent its retirement into the pipeline was absorbed by the entry after the
retirement had read the entry's directory, so the retirement wrote the core back as present.
The rule is now that a Release is absorbed only under the set-conflict stall, like any
operation that enters the pipeline, so it waits while the retirement of its set is in S1 or
S2 and then enters as a normal Release.

Rules the models fixed:

- A Release that crosses a Probe is applied by the entry that holds the line and answered at
  once, and the core's later probe answer (usually NtoN) is accepted. Holding the Release
  until the entry retires deadlocks, because the core holds its probe answer until
  ReleaseAck.
- Whether a BtoT gets data is decided from the directory when the Acquire is taken, not from
  its param.
- A core holds a line only if the way shows it present, or the active entry that owns the line
  does. The second case covers a GrantData sent from the fill buffer before the refill is
  written.
- A read may return any value that was the last write at some moment between its acceptance and
  its answer, because a core that answered TtoT can write again at once.
- A write-around counts at its AW, and its line stays held until its B, so the L2 never has an
  AR and an AW, or two AWs, to one line outstanding.

Each model was run against planted faults, each in a copy of the model. Every one gave a
counterexample, and each trace is replayed at the top level by a directed test in
``dv/l2/counterexample_tests.py``. The message model's I/O reads and writes are replaced there
by Gets and Puts of the other core.

.. list-table::
   :header-rows: 1

   * - planted fault
     - counterexample
     - top-level test
   * - refill written into the way before the victim's probes are answered
     - the probed core holds a line the L2 no longer holds (inclusion), 7 steps
     - ``VictimProbeAfterRefillTest``
   * - a crossing ReleaseData of a victim dropped
     - a later I/O read returns the old value from memory, 15 steps
     - ``VictimReleaseDataTest``
   * - an entry retires without waiting for GrantAck
     - a Probe is sent for a block whose GrantAck is outstanding, 5 steps
     - ``ProbeAfterGrantAckTest``
   * - a Release of a busy line held until its entry retires
     - deadlock, 9 steps
     - ``ReleaseAcrossReadProbeTest``
   * - every BtoT answered with a Grant without data
     - a Grant without data to a core probed to N meanwhile, 10 steps
     - ``UpgradeAfterPutProbeTest``
   * - victim probes skip the trunk owner
     - inclusion fails, 7 steps
     - ``OwnerVictimProbeTest``
   * - a write-around frees its line at AW
     - an AR to a line with a write outstanding, 4 steps
     - ``WriteAroundHoldsLineTest``
   * - no set-conflict stall
     - two entries hold one line, 5 steps
     - ``ConsecutiveAcquireTest``
   * - a busy line allowed to enter
     - two entries hold one line, 7 steps
     - ``BusyLineWaitTest``
   * - a Release absorbed by an entry whose retirement is in the pipeline
     - the retirement writes a directory other than the entry's, 10 steps
     - ``ReleaseAfterGrantAckTest``
   * - victim choice ignores the ways of active entries
     - two entries hold one way, 7 steps
     - ``ParallelMissWaysTest``
   * - the set conflict checked against S1 only, without the tag-port rule
     - two entries hold one way, 14 steps
     - ``RetirementLookupTest``

What the models leave out, to run within five minutes: queues deeper than one, more than one
A request per core at a time, more than two data values (a read during which a write happens
accepts either), PutPartialData, Get and Put from a core that holds the line, ProbeAckData from
a clean T, errors and poison, maintenance, the Q-Channel, I/O burst splitting and response
order, and, in the pipeline model, the data array, hits without an entry and output-queue
reservation. The entries' internal steps happen as soon as they are enabled in the message
model, and a whole transaction is one step in the pipeline model.

