Bluegrass-TLB interface
=======================

Bluegrass-TLB translates Sv39 virtual addresses for two RISC-V harts. Each hart has a fetch
port and a data port, so the block has four translation ports. A hart also drives its satp
and a fence port that carries SFENCE.VMA. Page-table entries are read through one AXI4 read
manager, and a Q-Channel lets the power controller stop the block when it is idle.

Translation follows the RISC-V privileged specification (Sv39, Svnapot and Svade), and we only
restate it where the block chooses between legal behaviours.

Builds
------

Both builds come from one RTL top (``bg_tlb_top``) with different parameters.

============================== ======= =======
Parameter                      small   large
============================== ======= =======
``UTLB_ENTRIES`` (per port)    4       8
``STLB_SETS``                  32      128
``STLB_WAYS``                  4       4
``WC_ENTRIES``                 8       16
``NUM_WALKERS``                1       2
============================== ======= =======

The large build's values are the top's defaults.

Clock and reset
---------------

There is one clock (``clk``, 333 MHz) and one synchronous active-low reset (``rst_n``).
The reset is also the AXI ARESETn, so the AXI subordinate must be reset together with the
block. A read issued before a reset must never return after it.

Every ready output (``req_ready``, ``fence_ready``, ``m_axi_rready``) and every valid output
(``rsp_valid``, ``fence_done``, ``m_axi_arvalid``) is low in every cycle in which ``rst_n`` is
low, the first cycle of reset included. These outputs come from flops gated by ``rst_n``, so
nothing is transferred on any port while the block is in reset, whatever the hart presents.
A request or fence presented during reset is not transferred, and the block keeps no trace of
it. ``qaccept_n`` and ``qdeny`` are low from the first rising edge of ``clk`` with ``rst_n``
low until reset ends.

Reset clears every queue, every valid bit, every satp copy and the fence epoch. Nothing that
was transferred before a reset is answered after it, on any port. A request or fence
presented in the first cycle after reset is handled normally. It is accepted as soon as
``req_ready`` (or ``fence_ready``) is high, which is at most five cycles after reset ends when
``qreq_n`` is high.

The flops around the block are assumed to sit on its clock tree, clocked 211 ps after the
edge at the ``clk`` pin, which is the earliest clock arrival inside the block at the fast
corner. We call that edge the port clock. Every budget below is timed against it, for inputs
and outputs alike. Each is the delay outside the block, from the port clock edge that launches
an input, or from an output to the port clock edge that captures it, so the logic around the
block must stay within them. The setup uncertainty is 100 ps and the hold uncertainty 20 ps.

==================== ====================================== ===============================
Budget               Ports                                  Value
==================== ====================================== ===============================
maximum input delay  every input but ``clk`` and ``qreq_n`` 900 ps (0.3 of the period)
minimum input delay  every input but ``clk`` and ``qreq_n`` 40 ps (a flop's clock-to-output)
maximum output delay every output                           900 ps (0.3 of the period)
minimum output delay every output                           50 ps
input delay          ``qreq_n``                             false path, asynchronous (through
                                                            the two-flop synchronizer)
==================== ====================================== ===============================

Ports
-----

Per-port signals are packed vectors indexed by port. Port 0 is hart 0 fetch, port 1 hart 0
data, port 2 hart 1 fetch and port 3 hart 1 data. Per-hart signals are indexed by hart.
Every output is driven from a flop except ``qactive``, and the ready and valid outputs pass
through an AND gate with ``rst_n`` after their flop (see Clock and reset).

=================== ====== ========= ===================================================
Signal              Width  Direction Meaning
=================== ====== ========= ===================================================
``req_valid``       4x1    in        request presented
``req_ready``       4x1    out       port can take a request in this cycle
``req_vaddr``       4x39   in        virtual address (bits 38:0)
``req_access``      4x2    in        0 read, 1 write, 2 execute
``req_priv``        4x2    in        0 U, 1 S, 3 M
``req_sum``         4x1    in        mstatus.SUM of the hart
``req_mxr``         4x1    in        mstatus.MXR of the hart
``rsp_valid``       4x1    out       response presented
``rsp_ready``       4x1    in        hart takes the response
``rsp_paddr``       4x56   out       physical address
``rsp_fault``       4x2    out       0 none, 1 page fault, 2 access fault
``satp``            2x64   in        satp of each hart
``fence_valid``     2x1    in        SFENCE.VMA presented
``fence_ready``     2x1    out       fence can be accepted in this cycle
``fence_use_vaddr`` 2x1    in        rs1 is not x0
``fence_vaddr``     2x39   in        rs1 value (bits 38:0)
``fence_use_asid``  2x1    in        rs2 is not x0
``fence_asid``      2x16   in        rs2 value (bits 15:0)
``fence_done``      2x1    out       one-cycle pulse, fence complete
``m_axi_ar*``       \-     out       AXI4 read address channel (see AXI read port)
``m_axi_r*``        \-     in        AXI4 read data channel, ``m_axi_rready`` out
``qreq_n``          1      in        Q-Channel request, asynchronous
``qaccept_n``       1      out       Q-Channel accept
``qdeny``           1      out       Q-Channel deny
``qactive``         1      out       Q-Channel activity, combinational
=================== ====== ========= ===================================================

Values 3 of ``req_access`` and 2 of ``req_priv`` are never sent. Every port takes every
access type (read, write and execute), and each is checked in the same way on every port. The
harts send only execute on their fetch ports, but the block does not depend on it. The hart
checks that bits 63:39 of its virtual address equal bit 38 before it sends a request, so the
block sees only bits 38:0.

Requests
--------

A request is transferred in a cycle where ``req_valid`` and ``req_ready`` are both high.
The block keeps no state for a request that was not transferred, so the hart may change or
withdraw it. ``req_ready`` comes from a flop, so it never depends on ``req_valid`` in the same
cycle.

Each port holds at most two requests that have not yet been answered. A port also takes no
new request while its newest request is still being translated, so responses leave every port
in request order. While the Q-Channel keeps the ports open, ``req_ready`` is high in every
cycle in which the port holds at most one unanswered request and that request is translated.
Ports are independent. A micro-TLB hit on one port proceeds while another port waits for a
walk.

Every field of the request, together with the hart's ``satp`` in the transfer cycle, is
captured at transfer. The translation of that request uses exactly these values, whatever
the hart does to ``satp`` afterwards.

Passthrough
~~~~~~~~~~~

A request with ``req_priv`` equal to M, or transferred while the hart's satp MODE (bits
63:60) is not 8, is answered with ``rsp_paddr`` equal to the zero-extended ``req_vaddr`` and
``rsp_fault`` equal to 0. It touches no TLB and no memory. Any MODE other than 8 is treated
as Bare.

Responses
---------

A response is transferred in a cycle where ``rsp_valid`` and ``rsp_ready`` are both high.
Responses of one port are transferred in the order of their requests, and every transferred
request gets exactly one response. When ``rsp_fault`` is not 0, ``rsp_paddr`` carries no
meaning.

The payload of an untaken response is normally held until it is taken. There is one exception:
when a fence is accepted (``fence_valid`` and ``fence_ready`` high on either hart), every
response that has not been taken in that cycle may be withdrawn. In the following cycle
``rsp_valid`` may fall, or ``rsp_paddr`` and ``rsp_fault`` may change, without a transfer.
The withdrawn request is translated again after the fence and answered later. The hart may
therefore use the payload only in a cycle where both ``rsp_valid`` and ``rsp_ready`` are high.
This exception lets a fence complete without waiting for ``rsp_ready``, so a hart whose fetch
response waits on its own fence cannot deadlock.

Translation
-----------

A translated request follows the Sv39 algorithm of the privileged specification against the
page-table image in memory. The block implements Svnapot (64 KiB pages) and Svade, so it
never writes a PTE. A PTE with A clear raises a page fault for every access, and a store to a
page with D clear raises a page fault. ``rsp_fault`` carries the class of fault. The cause
code (instruction, load or store page fault) follows from ``req_access``.

PTEs are checked in this order. The first check that fails decides the outcome.

===== ========================================================== ==============
Order Condition                                                  Result
===== ========================================================== ==============
1     RRESP other than OKAY on the PTE read                      access fault
2     V clear, or W set with R clear                             page fault
3     any of bits 60:54 set, or PBMT (bits 62:61) not zero       page fault
4     non-leaf (R, W, X clear) at level 0                        page fault
5     non-leaf with N, D, A or U set                             page fault
6     leaf at level 2 or 1 with N set                            page fault
7     leaf at level 0 with N set and PPN[3:0] not 1000           page fault
8     superpage leaf whose low PPN bits are not zero             page fault
9     leaf with A clear                                          page fault
10    permission check below fails                               page fault
===== ========================================================== ==============

A valid non-leaf PTE above level 0 makes the walk descend. A leaf at level 0 with N set and
PPN[3:0] equal to 1000 maps a 64 KiB page, whose physical address takes VPN[3:0] in place of
PPN[3:0]. A 2 MiB page takes VPN[0] in place of PPN[8:0], and a 1 GiB page VPN[1:0] in place
of PPN[17:0]. The G bit of a leaf is the OR of the G bits on its path.

The permission check uses the leaf's R, W, X, U and D bits with the request's access,
privilege, SUM and MXR.

=========== ==========================================================================
Access      Allowed when
=========== ==========================================================================
execute     X set, and U set for a U-mode request or U clear for an S-mode request
read        R set (or X set with MXR), and U set for U mode, or U clear or SUM for S mode
write       W set and D set, and U set for U mode, or U clear or SUM for S mode
=========== ==========================================================================

A structural fault (orders 1 to 9) leaves no entry in any TLB, so the next request to that
page reads the page table again. A permission fault (order 10) may be answered from a cached
leaf.

Caching
~~~~~~~

The block caches leaf translations and non-leaf PTEs. It may answer a request from a cached
translation as long as no covering fence has completed since that translation's PTEs were
read. A page-table change without a fence may therefore be seen late or not at all, exactly
as the privileged specification allows. No lookup of any cached structure finds two matching
entries for one page.

ASIDs are local to a hart, as in the privileged specification. A walk runs under one satp (the
satp captured with the request that started it), and it caches its leaf for the harts whose
live ``satp`` equals that satp in the cycle of the leaf's R beat. Each non-leaf PTE that it
reads is cached for the harts whose live ``satp`` equals that satp in the cycle after that
PTE's R beat. A walk that starts from a walk-cache entry caches its leaf and its PTEs only for
those of these harts that the entry was cached for when the walk started. A cached translation
is used only by the harts it was cached for, or by a hart whose own walk later read an
identical translation. The two harts may therefore use one ASID for different address spaces,
and two harts that run under one satp share every translation that either of them walks from
the root or from a walk-cache entry cached for both. A global translation read by both harts'
walks is identical whatever ASID each hart runs under. Once a request's hart has changed satp
since the transfer, the request uses no shared-TLB entry, probes no walk-cache entry and joins
or takes only a walk that started from the root, even after the hart has written the captured
satp back. A walk that the request joined or started before the change still answers it (see
Misses).

A satp write on one hart takes effect for that hart's requests transferred from the next
cycle on. It is not acknowledged and it orders nothing else. Software issues SFENCE.VMA after
changing page tables or reusing an ASID, as the privileged specification requires.

Misses
~~~~~~

A request that misses its micro-TLB looks up the shared TLB. If that misses too, it is
translated by a walk. Requests with equal keys (the same 4 KiB virtual page and the same
captured satp) share one walk, except that a walk that started from a walk-cache entry is
shared only by requests of the harts that the entry was cached for when the walk started. A
request whose lookup misses while a walk it may share is in flight joins that walk. It also
takes that walk's result directly, without a walk of its own, if its lookup misses in the cycle
of the walk's last R beat or at any time after it until the walk's leaf is written into the
shared TLB. The leaf is written at most 12 cycles after that R beat, unless a fence is accepted
first, which drops it. So no walk of a page under a satp starts while a walk of that page under
that satp is in flight, or has ended with a leaf that is cached for some hart and not yet
written. The exceptions are a request of a hart that the walk's starting walk-cache entry was
not cached for, and a request whose hart has changed satp since its transfer, which joins or
takes the result only of a walk that started from the root. Either request's own walk may
therefore run beside a walk of its key that started from a walk-cache entry. A walk that ended
in a fault, or that caches its leaf for no hart, leaves nothing, and the next miss on its key
walks again.

Each request looks up the shared TLB at most twice between two fence acceptances, where an
acceptance is a cycle in which one or both harts' fences are accepted. A lookup granted in the
cycle of an acceptance counts towards the interval that this acceptance ends. Before it is
translated, a request is sent back by at most two acceptances (see Fences), so it makes at most
six lookups for one translation. A translated response that the hart has not yet taken can be
withdrawn by a later fence (see Responses), and the request is then translated again under the
same limits. With ``rsp_ready`` high a translated response is never withdrawn, so a request
makes at most six lookups in all. Lookups are not visible at the ports. They are counted at the
lookup handshake of the shared TLB, which Verification names as an observation point. A second
lookup happens only when the first missed and the request could neither join nor start a walk,
because a fence was running or every walker was busy or kept for an older waiting request. The
request then waits until it may start a walk and looks up once more.

Latency
~~~~~~~

Latency is counted from the cycle the request is presented with ``req_ready`` high (cycle 0)
to the first cycle ``rsp_valid`` is high for it. The "20-cycle memory" returns the R beat 20
cycles after the AR transfer.

=============================================== ==================================
Case                                            Response valid in cycle
=============================================== ==================================
passthrough or micro-TLB hit                    1
shared-TLB hit                                  3
three-level walk, 20-cycle memory, uncontended  at most 70
same, four ports missing in one cycle           at most 70 for every request that
                                                finds a free walker or an equal walk
                                                it may join (see Misses)
=============================================== ==================================

A request that finds every walker busy with other pages waits for one. With four different
pages missed in one cycle, the requests beyond the number of walkers therefore answer one or
more walks later.

Such a request has no latency limit of its own beyond the bound below. The latencies that
``LatencyTest`` measures in each build are given in Verification, Walk latency.

On micro-TLB hits, with ``rsp_ready`` held high, every port takes one request per cycle.

The shared TLB serves one lookup per cycle. When several ports miss their micro-TLBs in one
cycle, their lookups are granted in round-robin order, starting at the first requesting port
at or after the one that follows the port granted last (port 0 after reset). With four ports,
shared-TLB hits are therefore answered in cycles 3, 4, 5 and 6, in port order rotated to that
start. This holds while no fence is running and no walk's leaf waits for its shared-TLB write.
A waiting leaf takes two SRAM cycles, ahead of lookups once it has waited 8 cycles, so with one
or two waiting leaves the worst hit latency is 8 or 10 cycles. While a fence runs, its scan of
the shared TLB also takes SRAM cycles (see Fences).

Bound
~~~~~

Every transferred request is answered. With a memory that returns every R beat within
``L`` cycles of the AR transfer, ``rsp_ready`` high, and the Q-Channel in the run state, the
response of a request comes within ``B = 3 * 8 * (3 * L + 20) + 2 * (2 * STLB_SETS + L + 8)``
cycles of its transfer. Each request is translated again at most twice because of fences
(see Fences), and a port holds two requests, so the bound covers eight walks three times over
and two fences. For the 20-cycle memory ``B`` is 2,104 cycles in the small build and 2,488 in
the large one.

Fences
------

The fence port of a hart carries SFENCE.VMA. A fence is transferred in a cycle where
``fence_valid`` and ``fence_ready`` are both high. The hart holds ``fence_valid`` and the
operands until then. ``fence_done`` pulses for one cycle to the issuing hart when the fence
is complete. A hart's ``fence_ready`` stays low until its previous fence is done, and the two
harts' fences may be transferred in the same cycle.

================ ================ ==================================================
use_vaddr        use_asid         Cached translations removed
================ ================ ==================================================
0                0                every translation and every cached non-leaf PTE
0                1                every non-global translation and non-global non-leaf
                                  PTE of ``fence_asid``
1                0                every translation covering ``fence_vaddr``, global ones
                                  included
1                1                every non-global translation of ``fence_asid`` covering
                                  ``fence_vaddr``
================ ================ ==================================================

The forms with ``use_vaddr`` order only leaf PTEs, so they keep cached non-leaf PTEs, which
the privileged specification allows. A fence takes effect for both harts, whichever hart
issued it. A cached translation covers ``fence_vaddr`` when its page (4 KiB, 64 KiB, 2 MiB or
1 GiB) contains it.

The guarantee is this. From the cycle of ``fence_done`` on, no port ever receives a
translation covered by the fence that was made from a PTE read before the fence was
transferred. This holds for requests transferred before the fence as well, because those are
translated again (see Responses). Faults are translations in this sense.

``fence_ready`` is low while the Q-Channel has closed the ports. It is also low while some
request of any port has been sent back by two acceptances (cycles in which one or both harts'
fences are accepted) and is still not translated. Such a request is translated before the next
fence is taken, so no request is sent back more than twice, which keeps the bound above.

Fence latency is counted from the cycle the fence is presented with ``fence_ready`` high.

====================================== ==============================================
Form                                   ``fence_done`` within
====================================== ==============================================
``use_vaddr`` = 0, ``use_asid`` = 0    4 cycles, or 4 cycles after the last walk in
                                       flight at transfer has finished its read
``use_vaddr`` = 0, ``use_asid`` = 1    ``STLB_SETS`` + 4 cycles, or 4 cycles after that
                                       walk, whichever is later
forms with ``use_vaddr``               2 x (1 + sets holding a superpage or 64 KiB
                                       entry) + 4 cycles, at most 2 x ``STLB_SETS`` +
                                       4, or 4 cycles after that walk, whichever is
                                       later
====================================== ==============================================

A fence with ``use_vaddr`` that runs while the other hart's fence with ``use_asid`` or
``use_vaddr`` is running shares that fence's scan of the shared TLB, so only its bound of
2 x ``STLB_SETS`` + 4 cycles applies. Fence completion never waits for ``rsp_ready``.

AXI read port
-------------

The block is a read-only AXI4 manager with a 64-bit data bus and a one-bit ID. The walker
index is the ARID, so the small build only uses ID 0. Every read fetches one PTE.

================== ===== ========= =========================================
Signal             Width Direction Value
================== ===== ========= =========================================
``m_axi_arvalid``  1     out       read address valid
``m_axi_arready``  1     in        read address ready
``m_axi_arid``     1     out       walker index
``m_axi_araddr``   56    out       PTE address, 8-byte aligned
``m_axi_arlen``    8     out       0 (one beat)
``m_axi_arsize``   3     out       3 (8 bytes)
``m_axi_arburst``  2     out       1 (INCR)
``m_axi_arlock``   1     out       0
``m_axi_arcache``  4     out       0010 (normal, non-cacheable)
``m_axi_arprot``   3     out       001 (privileged, secure, data)
``m_axi_rvalid``   1     in        read data valid
``m_axi_rready``   1     out       1 (0 while ``rst_n`` is low)
``m_axi_rid``      1     in        ID of the read it answers
``m_axi_rdata``    64    in        PTE
``m_axi_rresp``    2     in        response (see below)
``m_axi_rlast``    1     in        must be high on every beat
================== ===== ========= =========================================

At most one read per ID is outstanding. The subordinate may return the two IDs in either order.
An R beat with RRESP SLVERR or DECERR ends that walk with an access fault. EXOKAY is not
expected and is treated as an error.

Q-Channel
---------

The block is the device side of an AMBA Q-Channel (AMBA Low Power Interface Specification).
``qreq_n`` passes through a two-flop synchronizer, so every response to it comes at least two
cycles later.

The block is quiescent when every port queue is empty, no walk or PTE read is in flight, no
walk's leaf waits for its shared-TLB write, no fence is running, and no request or fence is
presented. When the synchronized ``qreq_n``
falls, every request and fence port closes (ready low). One cycle later the block accepts
(``qaccept_n`` low) if it is quiescent and denies (``qdeny`` high) otherwise. A walk in
flight therefore always leads to a deny. After a deny the ports stay closed until the
controller raises ``qreq_n`` again and the block lowers ``qdeny``.

After an accept the block is stopped, and the clock may be stopped. The ports stay closed and
no memory is read. When ``qreq_n`` rises, the block clears every cached translation, cached
non-leaf PTE, satp copy and replacement bit in one cycle, because the SRAM may have lost its
contents, then raises ``qaccept_n`` and reopens the ports.

``qactive`` is the OR of every ``req_valid``, every ``fence_valid`` and a registered busy flag
that is high while the block is not quiescent. It is combinational, so it rises while the
clock is stopped when a hart presents a request or fence, and the controller can then restart
the clock and raise ``qreq_n``.

In reset ``qaccept_n`` and ``qdeny`` are low. When reset ends with ``qreq_n`` low, the block
stays stopped. When reset ends with ``qreq_n`` high, it performs the exit sequence above and
opens its ports.

Where requests meet
-------------------

=============================================== ================================================
Case                                            Outcome
=============================================== ================================================
several ports look up the shared TLB in one     The shared TLB serves one lookup per cycle,
cycle                                           round-robin over the ports (see Latency).
two ports miss the same page                    Their order is free. Identical misses under
                                                equal satp share one walk, but a walk from a
                                                walk-cache entry only among the harts of that
                                                entry (see Misses).
a miss meets the end of a walk of its page      It takes that walk's result, and no second
                                                walk starts, unless the walk started from the
                                                walk cache and the miss's hart has changed
                                                satp or is not among the harts of the entry
                                                (see Misses).
two harts miss one page under different satp    They never share a walk. Each gets its own
                                                hart's translation.
hart changes satp while its miss is in flight   The request is answered under the satp
                                                captured at transfer. Nothing is cached for
                                                that hart (see Caching).
both walkers want the AR channel in one cycle   The older walk's read goes first.
fence while a PTE read is in flight             The read completes and is discarded. The
                                                request is translated again after the fence.
fence while a response waits for ready          The response may be withdrawn and comes back
                                                after the fence (see Responses).
fence and request transferred in one cycle      The request is translated after the fence.
both harts' fences in one cycle                 Both are accepted, and each gets its own done.
global fence accepted in cycle ``a`` while the  The global fence pre-empts that fence. Its
other hart's fence runs (any form, an           ``fence_done`` comes in the same cycle as the
ASID-only scan for example)                     global fence's, unless it comes by cycle
                                                ``a`` + 1 (it had already finished).
request sent back by a fence, or transferred    It may be answered before that fence's
while it runs                                   ``fence_done``, but only from a cached
                                                translation the fence does not cover. A
                                                request that needs a walk is answered after
                                                ``fence_done``, because no walk starts while
                                                a fence runs.
fence while another fence is running            It is accepted unless held (see Fences), and
                                                each completes on its own.
request or fence while the Q-Channel is closing One may still be transferred in the first cycle
                                                the synchronized ``qreq_n`` is low, and the
                                                block then denies. Later ones wait until the
                                                ports reopen.
AXI error on one walk, other walk in flight     Only the requests of the failed walk get an
                                                access fault.
reset with walks in flight                      Everything is dropped. The subordinate is reset
                                                too, so no R beat of the old walk arrives after
                                                reset.
page table changed without a fence              Either the old or the new translation may be
                                                returned, never a mix of the two PTEs.
=============================================== ================================================

Activity
--------

The shared TLB is read only for a request that missed its micro-TLB, and the walk cache only
for one that also missed the shared TLB. With every port idle and no fence running, no SRAM
enable, walk-cache probe or walker clock enable is asserted, and no valid, replacement or
satp-copy flop changes.
