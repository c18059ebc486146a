Bluegrass IOMMU interface
=========================

The IOMMU translates the DMA of two masters, the display controller (device 0) and the
camera (device 1), through the same Sv39 page tables that the harts use. It sits between
each master and the interconnect as an AXI4 pass-through. The read and write address channels
are translated, and every other channel and field passes through unchanged. Each device has
its own context in the satp format, so a driver can hand a device a user buffer by its
virtual address.

The block is built on the translation units of Bluegrass-TLB (see Bluegrass-TLB interface).
Its translation, caching and invalidation rules are those of that block, and we restate them
here only where the IOMMU adds to them or chooses between legal behaviours.

Sizes
-----

The top (``bg_iommu_top``) has one build. Its parameters are the defaults below.

============================== ======= ======================================
Parameter                      Value   Meaning
============================== ======= ======================================
``ID_WIDTH``                   4       AXI ID width of the four DMA interfaces
``UTLB_ENTRIES``               4       micro-TLB entries per address channel
``STLB_SETS`` x ``STLB_WAYS``  8 x 4   shared TLB, held in flops
``WC_ENTRIES``                 8       walk cache entries
``NUM_WALKERS``                2       walker 0 serves the display, walker 1 the camera
============================== ======= ======================================

``ID_WIDTH`` may be set from 1 to 8. The other parameters keep their values.

Clock and reset
---------------

There is one clock (``clk``, 333 MHz) and one synchronous active-low reset (``rst_n``).
The reset is also ARESETn of all five AXI interfaces and PRESETn of the register port, so
every master, subordinate and register bridge connected to the block must be reset with it.

No handshake output is high in any cycle with ``rst_n`` low, the first cycle of reset
included. These are ``s*_axi_arready``, ``s*_axi_awready``, ``s*_axi_wready``,
``s*_axi_rvalid``, ``s*_axi_bvalid``, ``m*_axi_arvalid``, ``m*_axi_awvalid``,
``m*_axi_wvalid``, ``m*_axi_rready``, ``m*_axi_bready``, ``pte_axi_arvalid``,
``pte_axi_rready`` and ``pready``. Nothing presented during reset is transferred, and the
block keeps no trace of it. ``qaccept_n`` and ``qdeny`` are low from the first rising edge of
``clk`` with ``rst_n`` low until reset ends.

Reset clears every register to its reset value, so both devices are Off. It clears the fault
queue, every cached translation, every command and all control state. A transaction that was
open on any AXI interface when reset was asserted is never answered after it, on any
interface. Upstream, the master is reset with the block and forgets it. Downstream and on
the PTE port, the subordinate is reset with the block and never returns the response.
A transaction or register access presented in the first cycle after reset ends is handled
normally. It is transferred once the address ready or ``pready`` is high, within five cycles
of the end of reset when ``qreq_n`` is high, because the Q-Channel leaves reset stopped and
opens the ports once the synchronized ``qreq_n`` is high.

Ports
-----

Per-device AXI interfaces carry the prefix ``s0_axi_`` and ``m0_axi_`` for the display and
``s1_axi_`` and ``m1_axi_`` for the camera. The ``s`` interfaces are AXI4 subordinates that
face the device, with virtual addresses. The ``m`` interfaces are AXI4 managers that face the
interconnect, with physical addresses.

=========================== ===== ========= ===============================================
Signal                      Width Direction Meaning
=========================== ===== ========= ===============================================
``psel``, ``penable``       1     in        APB4 select and enable
``pwrite``                  1     in        APB4 write
``paddr``                   12    in        register byte offset (bits 1:0 ignored)
``pwdata``                  32    in        write data
``pstrb``, ``pprot``        4, 3  in        ignored, every write writes the whole register
``pready``                  1     out       access complete
``prdata``                  32    out       read data
``pslverr``                 1     out       always 0
``irq``                     1     out       level interrupt
``s*_axi_ar*``              \-    in        AR: id, addr (39), len, size, burst, lock,
                                            cache, prot, qos, valid; ``arready`` out
``s*_axi_aw*``              \-    in        AW: the same fields; ``awready`` out
``s*_axi_w*``               \-    in        W: data (64), strb (8), last, valid;
                                            ``wready`` out
``s*_axi_b*``               \-    out       B: id, resp, valid; ``bready`` in
``s*_axi_r*``               \-    out       R: id, data (64), resp, last, valid;
                                            ``rready`` in
``m*_axi_*``                \-    \-        the same five channels in the other direction,
                                            with 56-bit addresses
``pte_axi_ar*``             \-    out       PTE reads: id (1), addr (56), len, size, burst,
                                            lock, cache, prot, valid; ``arready`` in
``pte_axi_r*``              \-    in        id, data (64), resp, last, valid; ``rready`` out
``qreq_n``                  1     in        Q-Channel request, asynchronous
``qaccept_n``, ``qdeny``    1     out       Q-Channel accept and deny
``qactive``                 1     out       Q-Channel activity, combinational
=========================== ===== ========= ===============================================

The PTE port is the TLB block's AXI read port (see Bluegrass-TLB interface, AXI read port):
single-beat 8-byte INCR reads with ARID equal to the walker index, at most one read
outstanding per ID, ``arcache`` 0010 (normal, non-cacheable) and ``arprot`` 001
(privileged, secure, data). Walker 0 reads for the display and walker 1 for the camera.

Address translation
-------------------

A transaction is accepted on an upstream AR or AW channel in a cycle where AxVALID and
AxREADY are both high. The block translates once per burst. An AXI burst never crosses a
4 KiB boundary and every page size is a multiple of 4 KiB, so one translation covers every
beat. Only AxADDR changes. AxID, AxLEN, AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT and AxQOS,
the W payload and the R and B payloads pass through unchanged. The physical address is 56
bits wide.

The device's settings are read in the acceptance cycle. A transaction is then checked in this
order, and the first rule that applies decides.

===== ================================================================= ==================
Order Condition                                                         Result
===== ================================================================= ==================
1     device MODE is Off (0) or reserved (3)                            error, cause 256
2     AxBURST is INCR and the last byte lies in another 4 KiB page      error, cause 260
3     device MODE is Bare (1)                                           AxADDR zero-extended
4     device MODE is Sv39 (2)                                           Sv39 translation
===== ================================================================= ==================

The last byte of an INCR burst is (AxADDR with its low AxSIZE bits cleared) + (AxLEN + 1)
x 2^AxSIZE - 1. FIXED and WRAP bursts never leave their page and are not checked.

Sv39 translation uses the device's context as the satp of the TLB block, with the PSCID in the
ASID field. The access is an instruction fetch for an AR with ARPROT[2] set, a read for any
other AR, and a write for an AW. The privilege is U or S from the device's PRIV_S bit, SUM is
the device's, and MXR is 0. The walk, the PTE checks (Svnapot, Svade, reserved encodings) and
the permission check are those of the TLB block. A page fault or an access fault (an AXI error
on a PTE read) makes the transaction an error transaction.

=================================== =============== =============== ================
Fault                               AR, ARPROT[2]=1 AR, ARPROT[2]=0 AW
=================================== =============== =============== ================
access fault (PTE read error)       1               5               7
page fault                          12              13              15
=================================== =============== =============== ================

PSCIDs are local to a device, as ASIDs are local to a hart in the TLB block. A translation is
cached for the devices whose context equals the context of the walk that read it. A walk that
starts from a walk-cache entry caches only for the devices of that entry, and only
transactions of those devices share that walk. The display and the camera may therefore use
one PSCID for different address spaces, and under one context they share every translation
that either of them walks from the root or from a walk-cache entry cached for both. A driver
that reuses a PSCID of a device for another address space invalidates it with a command (see
Mode and context changes).

Mode and context changes
~~~~~~~~~~~~~~~~~~~~~~~~

A register write takes effect at the edge that ends its APB access phase. A transaction
accepted in a later cycle uses the new settings, and one accepted in that cycle or earlier
finishes under the settings it was accepted with. The context is written as two words. The
low word goes to a shadow register, and the whole context takes effect on the write of the
high word, so no transaction is ever translated under half of an old context and half of a
new one. A driver that changes a live device's context, or unmaps a page, follows it with an
invalidation command.

Downstream issue
----------------

Each address channel keeps its transactions in acceptance order, faulted or not. A
translated transaction is presented on the downstream AR or AW channel and held there, with
AxVALID high and every field stable, until AxREADY. The block never lowers a presented
AxVALID. The latency is counted from the cycle of the upstream handshake to the first cycle
in which the downstream AxVALID is high.

=============================================================== =============
Case                                                            Cycle
=============================================================== =============
upstream handshake, micro-TLB looked up                         0
downstream AxVALID on a micro-TLB hit                           1
downstream AxVALID on a shared-TLB hit                          3
downstream AxVALID after a three-level walk, 20-cycle memory    within 70
the same, when the device's other channel missed just before    about 135
=============================================================== =============

A channel takes one transaction per cycle while it hits the micro-TLB and the downstream
AxREADY is high. A "20-cycle memory" returns each PTE R beat 20 cycles after its AR handshake.
Misses of the display and of the camera never wait for each other, because each device has
its own walker. A device whose AR and AW channels miss at once serves them one after the
other on its walker, so the second answers after the first walk, near 135 cycles. A channel
takes no further transaction while its newest one is untranslated, and an upstream AxREADY can
also fall while 16 transactions of the channel are open.

W, R and B each add at most one cycle and carry one beat per cycle.

Write data
----------

W beats are routed in AW order. The block forwards the W beats of a translated AW as soon as
the AW has been translated, without waiting for the downstream AWREADY, because a subordinate
may wait for WVALID before it raises AWREADY. Upstream WREADY stays low until the AW of the
next beat has been accepted and translated, as AXI allows. W beats may arrive before their AW.
The beats of an error AW are accepted and dropped. A burst's beats are counted against its
AWLEN, and the upstream WLAST must agree.

Errors
------

An error transaction is answered by the block itself with SLVERR:

- A read gets AxLEN + 1 beats with RRESP SLVERR, RDATA zero, the transaction's RID, and RLAST
  on the last beat.
- A write's W beats are accepted and dropped, and one B with BRESP SLVERR and its BID follows
  the last W beat.

An error transaction stops its channel. Its response is given only after the responses of
every earlier transaction of that channel have been given, and no later transaction of that
channel is issued downstream until the error response has been given. Per-ID order therefore
holds on every channel with error responses included. Error R beats never fall inside a
downstream burst. A downstream RRESP or BRESP of SLVERR or DECERR (or EXOKAY) passes through
unchanged. The read and write channels of a device do not wait for each other.

Each error writes one fault record into the fault queue in the cycle its translation leaves the
core, which is after every earlier transaction of its channel has been translated. Records
made in one cycle enter in channel order (display AR, display AW, camera AR, camera AW).

================= =====================================================================
Record field      Content
================= =====================================================================
CAUSE             256, 260, 1, 5, 7, 12, 13 or 15
DEVICE            0 display, 1 camera
WRITE             1 for an AW, 0 for an AR
ID                AxID, zero-extended
ADDRESS           the upstream AxADDR (39 bits)
================= =====================================================================

The queue holds 8 records. A record that finds it full is dropped and sets the overflow flag,
which stays set until software clears it. A pop in the same cycle makes room first.

Registers
---------

The registers are 32 bits wide at word offsets. Unlisted offsets read 0 and ignore writes,
and unlisted bits read 0. The write-only registers (CMD, FQ_POP) read 0. Every field resets
to 0. Read data is sampled in the setup phase (``psel`` high, ``penable`` low) and presented in
the access phase. ``pready`` is high in every access phase except while the Q-Channel has the
ports closed. Then it is held low and the access waits.

======== ================= ====== =========================================================
Offset   Register          Access Fields
======== ================= ====== =========================================================
0x000    STATUS            RO/W1C [0] CMD_BUSY, [1] CMD_ERROR (W1C), [2] DEV0_BUSY,
                                  [3] DEV1_BUSY
0x004    IRQ_ENABLE        RW     [2:0] one enable per IRQ_STATUS bit
0x008    IRQ_STATUS        RO/W1C [0] FQ_NOT_EMPTY (RO), [1] FQ_OVERFLOW (W1C), [2] CMD_DONE
                                  (W1C)
0x010    CMD_VADDR_LO      RW     [31:0] command address bits 31:0
0x014    CMD_VADDR_HI      RW     [6:0] command address bits 38:32
0x018    CMD_PSCID         RW     [15:0] command PSCID
0x01C    CMD               WO     [0] USE_VADDR, [1] USE_PSCID, a write starts a command
0x020    FQ_STATUS         RO/W1C [3:0] COUNT (0 to 8), [8] OVERFLOW (W1C)
0x024    FQ_HEAD_INFO      RO     [11:0] CAUSE, [16] DEVICE, [17] WRITE, [31:24] ID
0x028    FQ_HEAD_ADDR_LO   RO     [31:0] address bits 31:0
0x02C    FQ_HEAD_ADDR_HI   RO     [6:0] address bits 38:32
0x030    FQ_POP            WO     any write removes the head record
0x040    DEV0_MODE         RW     [1:0] MODE, [4] PRIV_S, [5] SUM
0x044    DEV0_CTX_LO       RW     context bits 31:0, written through the shadow
0x048    DEV0_CTX_HI       RW     context bits 63:32, makes the context take effect
0x050    DEV1_MODE         RW     as DEV0_MODE, for the camera
0x054    DEV1_CTX_LO       RW     as DEV0_CTX_LO
0x058    DEV1_CTX_HI       RW     as DEV0_CTX_HI
======== ================= ====== =========================================================

STATUS. CMD_BUSY is high from the cycle after a command is written up to and including the
cycle in which the command completes. CMD_ERROR is set by a write of CMD while CMD_BUSY is
high. DEVn_BUSY is high while the device has a transaction open, from its address handshake until its last R beat or its B
has been given upstream.

IRQ_STATUS. FQ_NOT_EMPTY follows the fault queue. FQ_OVERFLOW is the queue's overflow flag,
the same bit as FQ_STATUS[8], and a write of 1 to either clears it. CMD_DONE is set when a
command completes. ``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE, from a flop, so it follows
the status one cycle later.

DEVn_MODE. MODE is 0 for Off, 1 for Bare, 2 for Sv39, and 3 is reserved and acts as Off.
PRIV_S selects S-mode accesses (1) or U-mode accesses (0). SUM is the device's SUM bit.

DEVn_CTX_LO and DEVn_CTX_HI. The context has the satp format: MODE in bits 63:60, PSCID in bits
59:44 and the root PPN in bits 43:0. Its MODE field is stored and read back but not used, and
the device's MODE register decides. A write of CTX_LO goes to a shadow register. A write of
CTX_HI sets the context to the written word and the shadow in one edge. Reads return the
context in effect, never the shadow.

The fault queue's head registers read 0 while the queue is empty, and a pop of an empty queue
does nothing.

Invalidation commands
---------------------

A write of CMD while CMD_BUSY is clear starts a command with the SFENCE.VMA meaning of its
operands. USE_VADDR stands for rs1 other than x0 with CMD_VADDR as its value, and USE_PSCID
stands for rs2 other than x0 with CMD_PSCID as its value. The operands are taken from the
registers as they are at the CMD write. A command takes effect for both devices.

============ ============ ==================================================================
USE_VADDR    USE_PSCID    Invalidates
============ ============ ==================================================================
0            0            every cached translation, global ones included, and the walk cache
0            1            non-global translations and walk-cache entries of the PSCID
1            0            every leaf translation that covers the address, global ones included
1            1            non-global leaf translations of the PSCID that cover the address
============ ============ ==================================================================

The command is sent to the translation core as a fence. Let D be the cycle in which the core
reports the fence done. Every transaction whose translation left the core up to and including
cycle D is older than the command, and the command completes once every older transaction has
completed, that is once its last R beat or its B has been given upstream. Between D and the
completion, older transactions, queued or presented, issue as usual, and a presented AxVALID
stays high. Transactions translated after D wait in their channel without being issued until
the older transactions of their channel have completed. Completion therefore never waits for
a moment with nothing outstanding, and it cannot starve under steady DMA.

After completion no access translated from a PTE read before the command was started is
issued downstream or outstanding, so the driver may reuse the page. The command's completion
clears CMD_BUSY and sets CMD_DONE. Command latency is counted from the access phase of the CMD
write to the last cycle in which CMD_BUSY is high.

The core meets the TLB block's fence targets from the cycle after the CMD write: a global
command is done within 4 cycles after the walks in flight retire, and a PSCID-only command
within the number of shared-TLB sets plus 4 (12 cycles). The drain of older transactions
comes on top, and it depends on the downstream subordinates and on the devices' ready signals.

Ordering summary
----------------

Where transactions meet on one resource, the outcome is as follows.

- Two transactions on one channel: downstream issue, fault records and responses of one ID
  follow acceptance order. Responses of different IDs may be reordered by the subordinate
  downstream and are passed up as they come.
- The AR and AW channels of one device are independent. Nothing orders a read after a write
  of the same address, as in AXI.
- Two devices' transactions are independent, except that their fault records share the queue
  and their misses share the shared TLB and walk cache.
- A register write and a transaction accepted in the same cycle: the transaction uses the old
  settings.
- A command and a transaction: older and newer are decided by cycle D, as above.
- A CMD write while a command runs: ignored, CMD_ERROR set.
- A fault record and a pop in one cycle: the pop happens first.

Q-Channel
---------

The block is quiescent when no upstream transaction is open (from its address handshake until
its response has been given), no W beat is owed to an accepted AW, no address, W beat or
``psel`` is presented, no command runs, and the translation core is quiescent (no translation,
walk or invalidation in progress).

When the synchronized ``qreq_n`` falls, the address channels (ARREADY, AWREADY) and the
register port (``pready``) close. One cycle later the block accepts (``qaccept_n`` low) if it
is quiescent and denies (``qdeny`` high) otherwise. W, R and B stay open so that traffic in
flight can finish. After a deny the ports reopen when ``qreq_n`` rises again and the block
returns to running. After an accept the ports stay closed until ``qreq_n`` rises, and then
every cached translation is cleared before any port opens, because the clock may have been
stopped and the state lost. Registers and the fault queue keep their contents.

``qactive`` is high in any cycle in which an upstream AR, AW or W beat or ``psel`` is
presented, and in the cycle after one in which the block was not quiescent. It is
combinational, so it works with the clock stopped. The block leaves reset stopped if
``qreq_n`` is low and running if it is high, as the AMBA Low Power Interface Specification
requires. One transaction can still be accepted in the first cycle in which the synchronized
``qreq_n`` is low, and the block then denies.

Timing budgets
--------------

Every port but ``clk`` and ``qreq_n`` is timed with the TLB block's budgets (Bluegrass-TLB
interface, Clock and reset), against its port clock, the ``clk`` edge delayed by 211 ps: a
maximum input and output delay of 900 ps (0.3 of the period), a minimum input delay of 40 ps
and a minimum output delay of 50 ps. ``qreq_n`` is asynchronous and passes through the
``bg_sync`` synchronizer.
