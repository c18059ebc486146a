IOMMU verification
==================

We verify ``bg_iommu_top`` at its ports against one transaction-level reference model,
written from Bluegrass IOMMU interface and Bluegrass-TLB interface by engineers who did not
read the RTL bodies. The model lives in ``dv/iommu/model/bg_iommu_model`` and reuses the TLB
block's Sv39 walk (``bg_model.sv39``) and its page-table image over time
(``bg_model.scoreboard.ImageHistory``). Every simulation runs with the bound checkers and
assertions on and from random initial state, as the TLB block's do.

Reference model
---------------

For every upstream transaction the model gives the set of legal outcomes, either a downstream
transaction at a physical address or an error response with a fault cause.

- Device settings (mode, PRIV_S, SUM and context) are those in effect at the acceptance
  cycle. A register write whose access phase ends in cycle w is seen from cycle w + 1. The low
  context word goes to a shadow and the high word applies the whole context, so a transaction
  translated under half of an old and half of a new context fails the address check.
- The acceptance checks run in the order of the interface: mode Off or reserved gives cause
  256, an INCR burst whose last byte leaves its 4 KiB page gives 260, Bare zero-extends.
- Sv39 translates with the context's PSCID and root, the device's privilege and SUM, MXR 0,
  an instruction fetch for ARPROT[2]. Page faults give 12, 13 or 15 and an error on a PTE
  read gives 1, 5 or 7.
- A translation is legal when it is the walk of the page-table image as of some cycle T
  between the end of reset and the cycle the outcome is seen, and no invalidation command
  that covers it, written after T, had completed before that. A fault that no TLB may hold
  (a fault of the PTE encoding or an access fault) must also come from an image no older than
  a walk's length before acceptance.
- Each error transaction makes one fault record (cause, device, read or write, ID, address).

A command counts as completed at the STATUS read that first finds CMD_BUSY clear, which can
be later than the real completion, so the window rule is checked a little more loosely than
the interface allows.

Pointer changes
~~~~~~~~~~~~~~~

The model reads every PTE of one walk from the same image, while the block may read the
levels of a walk in different cycles or take a pointer from the walk cache. For leaf changes
the two agree because the leaf read decides. The random test also changes pointer PTEs, and
it does so in a way that keeps the one-image walk sound:

- Before it writes a pointer, it waits until no transaction of the device under that pointer
  is queued or open.
- It sends nothing under the pointer until a PSCID-only or global command, written after the
  change, has completed. These forms remove the device's walk-cache entries. The forms with
  an address remove only leaf translations and are never used for a pointer change.
- Each device has its own root, so no walk of the other device reads the pointer.

A walk that uses the pointer therefore ended before the write or was started by a
transaction accepted after the command completed, and then no walk-cache entry read before
the write is left. Every pointer that a walk uses holds one value from its read to the leaf
read, so the walk equals the walk of one image at the leaf read. A leaf translation cached
before the change stays legal until a command covers it, which the window rule already
allows (a global page after a PSCID-only command).

To see that the check notices a stale pointer, we ran the random test once on seed 301 with
the command after each pointer change replaced by one with USE_VADDR and USE_PSCID naming a
page under the pointer, a scratch change that was not kept. That form keeps the walk cache,
so the block may go on walking from the old pointer, while the model takes the named page as
covered. The scoreboard reported 17 issues through old tables, each on a page that a command
with an address had named after the pointer moved (the first a camera read of 0x4080012150
issued to 0x140011150 after its root pointer was moved, where the model allowed only
0x1c0011150), and the test failed.

Fault queue
~~~~~~~~~~~

The cycle in which a record is made is not seen at the ports, so the model gives each record
a window:

- A fault found at acceptance (cause 256 or 260) on a channel whose earlier transactions have
  all completed, with no command running, is made in the cycle after acceptance. The
  transaction passes the core as a passthrough, which Bluegrass-TLB interface answers in the
  next cycle, and the empty output queue takes it at once.
- Any other record is made between the cycle after acceptance and the first beat of its
  error response, because the error is known only once the translation has left the core.
  For an AW translated by the core the first W beat taken upstream also bounds it, since
  WREADY waits for the translation.

The records of one channel are made in acceptance order. The model replays the queue cycle
by cycle and keeps every state that the windows allow. At the edge that ends a cycle the pop
comes first, then the records of the cycle in channel order, each dropped when the queue is
full. A drop sets the overflow flag, and where a clear falls in the same cycle the flag may
end either way, because the interface does not order them. A register read whose setup phase
is in cycle s sees the state before the edge that ends s. Every read of FQ_STATUS,
IRQ_STATUS and the head registers must match one of the states, and the states that disagree
are removed. A read is exact when every state gives the same value, and bounded otherwise.
The replay stops with an error past 20,000 states.

Environment
-----------

``dv/iommu/bg_iommu_tb.py`` holds the environment (``IommuEnv``). Its docstring shows how a
test uses it.

.. list-table::
   :header-rows: 1

   * - Part
     - Job
   * - ``DmaMaster`` (x2)
     - upstream AXI4 master on cocotbext-axi's channel sources and sinks, several IDs
       outstanding, AW and W of each write delayed on their own, random valid gaps and ready
       low cycles
   * - ``DownstreamRam`` (x2)
     - cocotbext-axi ``AxiRam`` on each downstream port, with SLVERR, DECERR and EXOKAY
       regions, random ready and valid gaps, AxREADY held low on demand, an AWREADY that
       waits for WVALID, read bursts and B responses of different IDs out of order, and
       interleaved read beats of different IDs
   * - PTE memory
     - the TLB block's ``PageTableRam`` on ``pte_axi``, fixed or random latency, SLVERR words
   * - APB driver
     - cocotbext-axi ``ApbMaster``, with helpers for device set-up, commands and the fault
       queue
   * - monitor and scoreboard
     - every handshake of the five AXI ports and the register port, every cycle

The downstream memories and the PTE memory share one sparse memory, so the page tables live
in the same physical image as the DMA buffers. cocotbext-axi's ``AxiMaster`` is not used
upstream, because it splits every burst at a 4 KiB boundary (a crossing burst is the stimulus
of cause 260) and cannot hold W back from its AW.

The scoreboard checks:

- downstream issue in acceptance order per channel, each with the model's address and the
  upstream ID, length, size, burst, lock, cache, prot and QoS, and with AxVALID and its
  payload held until AxREADY
- W beats forwarded in AW order with their data, strobes and WLAST, and none for an error AW
- every R beat and B passed through unchanged from the downstream beat of its ID, and read
  data equal to the pattern at the physical address where the test filled one
- error responses with AxLEN + 1 beats, RRESP SLVERR, RDATA zero, RLAST on the last, or one
  B SLVERR after the last W beat, and the model's cause for each
- that an error response follows every earlier response of its channel, that nothing later
  on the channel is issued before it, and that no error R beat falls inside a downstream burst
- fault records read through the registers against the error transactions, and every read
  of the fault queue against the replayed queue (in ``FaultTest`` and ``RandomTest``)
- that no transaction still open when a command is seen complete carries a translation that
  only an image from before the command explains
- PTE reads as single-beat 8-byte reads with ARCACHE 0010 and ARPROT 001, ARID 0 or 1,
  one outstanding per ID
- DEV0_BUSY and DEV1_BUSY in every STATUS read against the open transactions, where none
  opened or closed within a cycle of the setup phase
- that no handshake output is high while ``rst_n`` is low, and that every transaction is
  answered exactly once

Tests
-----

The tests are in ``dv/iommu/dma_tests.py`` with their settings in
``dv/tests/cases/iommu.json``, and ``dv/iommu/test_iommu.py`` runs them under pytest. Each
prints its figures as ``METRIC`` lines.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``StreamingTest``
     - the display reads a framebuffer of 16 scattered 4 KiB pages and a 64 KiB Svnapot
       region while the camera writes 16 pages, four IDs each, random backpressure on every
       channel, the written data checked in memory at the end
   * - ``LatencyTest``
     - per channel, micro-TLB hit, shared-TLB hit and a three-level walk at the 20-cycle
       memory, with and without downstream AxREADY held low, one address per cycle on hits,
       the cycles R, W and B add, a display walk hit by the camera under one context, and
       one PSCID over two roots kept apart
   * - ``MissTogetherTest``
     - three-level walks started in one cycle on the display AR and both camera channels, on
       both display channels, on both camera channels and on all four (review row I1)
   * - ``WriteOrderTest``
     - W before AW, AW before W, W held back upstream, an AWREADY that waits for WVALID, and
       an error AW between translated ones
   * - ``FaultTest``
     - causes 256 (Off and reserved), 260, 12, 13, 15 in U and S mode with SUM clear and
       set, and 1, 5, 7 at each level, errors among other IDs and the same ID with R gaps
       downstream, SLVERR, DECERR and EXOKAY passed through, the queue past 8 records with
       its overflow, clear and ``irq``, the record order of faults found at acceptance in one
       cycle on four and on two channels and in staggered cycles, four such records at a
       queue holding six, a pop in the cycle a record meets a full queue, and the order of
       four walk faults started in one cycle (a figure, because the length of a walk is not
       fixed to the cycle)
   * - ``ContextChangeTest``
     - context writes in both word orders with misses between them, contexts whose own MODE
       field differs, Bare, Off and Sv39 changes under traffic, and one PSCID naming another
       address space on each device (review row I3)
   * - ``RandomTest``
     - random INCR, FIXED and WRAP bursts of every size from both devices over 4 KiB (some
       global), 64 KiB, 2 MiB and 1 GiB pages, holes and PTE read errors, leaf PTE changes each
       followed by a command of a random form, pointer PTEs at levels 2 and 1 moved to copies
       that map other frames, made invalid or replaced by a megapage and restored, each fenced
       as in Pointer changes, mode changes, the fault queue read at random times and left
       unread across rounds so that it overflows, responses reordered and read beats
       interleaved downstream, on fixed seeds
   * - ``GateTest``
     - one short pass over the main paths for the gate-level runs: a three-level walk, a
       micro-TLB and a shared-TLB hit on the display, a read and a write that fault (the
       write's W beats dropped) with their records read back and ``irq``, and an address and
       PSCID command after the walked page is remapped

Commands, Q-Channel, reset, idle activity and the register map are tested in
``dv/iommu/command_tests.py``, ``dv/iommu/iommu_qchannel_tests.py``,
``dv/iommu/iommu_reset_tests.py``, ``dv/iommu/iommu_activity_tests.py`` and
``dv/iommu/iommu_register_tests.py``, run by ``dv/iommu/test_iommu_control.py`` with their
settings in ``dv/tests/cases/iommu_control.json``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``CommandFormsTest``
     - every command form on an idle block and under streaming DMA from both devices, with
       the completion time from the CMD write against the TLB block's fence targets plus the
       drain of older transactions
   * - ``CommandDrainTest``
     - reads taken from four cycles before to 22 cycles after the command's write with the
       downstream ARREADY low, and a command while the output queue holds two translations
       under backpressure (review rows I5 and I4)
   * - ``CommandBusyTest``
     - a CMD write while busy, CMD_ERROR and its clear, CMD_BUSY and CMD_DONE around the
       completion cycle, operands rewritten while a command runs
   * - ``RemapTest``
     - after each completion the page is unmapped or remapped (4 KiB, global and 2 MiB pages),
       and no access to the old frame follows at the downstream ports
   * - ``OrderingCounterexampleTest``
     - the five counterexamples of the channel model (see IOMMU channel ordering) as directed
       cases
   * - ``ContextReturnTest``
     - on each device, a read accepted under context A held in the core behind a full output
       queue while the device switches to B (its PSCID over another root), writes the page
       under B and returns to A with no command, then sent back by an address command on
       another page. It must still issue to A's frame.
   * - ``CrossDeviceWalkCacheTest``
     - the display runs PSCID 0x44 over root one and the camera over root two. The camera
       reads Q, so root two's pointers of the region are cached for it alone, then moves to
       root one and, before the command that follows, reads P. The display reads P 0 to 31
       cycles later and again after that read is answered. Both display reads must issue to
       root one's frame, and the camera's to either root's.
   * - ``QChannelTest``
     - requests with a read open, a W beat owed, a walk in flight and a command running
       (deny), and idle (accept), wake with fresh PTE reads, registers and records kept
   * - ``ResetTest``
     - resets under traffic with walks, downstream transactions and a command open,
       handshakes presented in the first reset cycle, and an access in the first cycle after
       reset ends
   * - ``IdleActivityTest``
     - no SRAM, walker, walk-cache or PTE read enable high or toggling in 1,000 idle cycles
       after traffic, a fault and a command (see Idle activity)
   * - ``RegisterMapTest``
     - every listed register after reset, each read-write field written with ones, two
       patterns and zeros, the context shadow, writes of ones to the read-only and write-only
       registers, 97 unlisted words (every one below 0x100, offsets that share their low bits
       with a listed register, 0xFFC and 24 drawn at random) read before and after a write of
       ones, and the overflow flag, CMD_ERROR and CMD_DONE kept by writes of 0 and of their
       other bits and cleared by a 1 in their own bit, with ``irq`` under one enable

The write-only CMD and FQ_POP read 0, as the interface's register section states. The expected
words of ``RegisterMapTest`` are written in the test from the register table, and the
scoreboard's fault queue replay checks the same reads.

``CornerCoverTest`` drives the situations of the cover points on purpose, with the same
scoreboard and model checks as every other test. It is in ``dv/iommu/iommu_corner_tests.py``,
run by ``dv/iommu/test_iommu_corner.py`` with its settings in
``dv/tests/cases/iommu_corner.json``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``CornerCoverTest``
     - causes 256 (on all four channels in one cycle), 260, 12, 13, 15 and 1, 5, 7 on every
       channel that can raise them, an error behind a held R or B on each channel, output
       queue and field FIFO full and 16 transactions open on each channel, a global command
       with an older translation in the core, queued, presented and downstream on each channel
       in turn and newer ones held behind them, micro-TLB hits streamed through the CMD write
       of each command form, W beats ahead of a late AW and of a walk, the W beats of an error
       AW dropped behind a presented AW and at the queue head behind a held B, pop races at
       one and at eight records, a CMD write while busy, a Q-Channel deny with a read open, W
       owed, a walk, a command, a W beat, an address or PSEL presented (the last two from the
       cycle the ports close), and a reset with a walk, a read and a W burst part-way and a
       command open, inputs presented in its first cycle and a read from the first cycle
       after it

Checkers and proofs
-------------------

Every top-level simulation binds these checkers (``rtl/bg_iommu_check.f``) besides each
IOMMU unit's own and the translation core's (see Translation core checkers):

- ``bg_axi_checker`` on all five AXI interfaces: handshake outputs low in reset, valid and
  payload stable until ready, W count against AWLEN with W allowed ahead of AW, B only after
  the last W of an open write, R only for an open read of its ID with RLAST on its last beat,
  and on the PTE port one read per ID with the fixed read fields,
- ``bg_apb_checker`` on the register port,
- ``bg_iommu_port_checker`` per channel: each downstream AxVALID matches the oldest pending
  upstream transaction of its ID with every pass-through field, responses are passed up in
  downstream arrival order, error responses follow every earlier response of the channel and
  nothing later issues before them, and no error beat falls inside a passed-through burst,
- ``bg_iommu_port_q_checker`` for the Q-Channel handshake at the ports,
- ``bg_iommu_order_checker`` and ``bg_iommu_write_order_checker``, the concurrent twins of the
  channel proofs below,
- ``bg_iommu_bound_checker`` per channel, the twin of the bound proofs below.

The channel proofs put one read channel (``bg_iommu_addr`` and the R path of
``bg_iommu_resp``) or one write channel (with ``bg_iommu_wdata`` and the B path) between
free neighbours: a core port that answers in order with any delay, address or fault and may
return a stale translation up to cycle D, an upstream master with IDs 0 and 1 and lengths 0
and 1, a downstream subordinate that answers per ID in order, and a command that starts the
drain in any cycle.

.. list-table::
   :header-rows: 1

   * - Job
     - Checks
     - Engine, depth
   * - ``iommu_read_order``
     - per-ID order, error hand-off after every issued transaction, error beats between
       bursts, no new translation presented or handed off during the hold, no older or stale
       translation open after completion, no response without an open transaction (three
       open)
     - abc pdr, unbounded
   * - ``iommu_read_order_deep``
     - the same with four open (outside CI)
     - abc pdr, unbounded
   * - ``iommu_write_order``
     - the same for a write channel
     - abc pdr, unbounded
   * - ``iommu_write_routing``
     - W beats only after their AW's outcome, forwarded in order with WLAST, and the error B
       after the dropped beats, with the proved checks assumed
     - smtbmc, 10 cycles
   * - ``iommu_wdata``, ``iommu_resp``, ``iommu_slice``, ``iommu_regs``
     - each unit's own checker against a free environment
     - bounded 20 cycles, bounded 20 cycles, k-induction, k-induction
   * - ``*_cover``
     - stale take in cycle D, a held translation issued after the drain, per-ID reordering,
       a multi-beat error burst, and the units' own covers
     - smtbmc, 8 steps
   * - ``iommu_read_bound_free``
     - a last R beat only for an ID with an open transaction, and each step of the oldest open
       transaction within 3 + (AxLEN + 1) cycles that no neighbour blocks, with every
       neighbour free (three open)
     - abc pdr, unbounded

Planted faults in scratch copies (an error handed off early, the hold released one
transaction early, a new entry issued from the queue or straight from the core during the
hold, a take in cycle D left out of the old count, an error B before the dropped beats,
dropped beats forwarded) each failed a channel proof. Removing the response unit's own
wait for the end of a downstream burst did not, because the address channel never hands
an error off while a read of its channel is issued.

Response bound
~~~~~~~~~~~~~~

We bound the wait of the oldest open transaction of a channel, counted from the cycle after it
became the oldest, which is the cycle after its acceptance or after the response of the last
older one. It waits for nothing older, so the bound does not grow with the number of open
transactions or IDs. Its wait falls into steps, and each step ends at one of its own events:
its translation taken, its address issued, its last R beat or its B received downstream, and for
a write its last W beat taken upstream and sent downstream. A read has at most 4 steps and a
write at most 6. ``bg_iommu_bound_checker`` keeps the open transactions in acceptance order,
and a response removes the oldest open transaction of its ID.

A cycle of the oldest transaction is blocked by a neighbour when

- its translation is not taken and the core presents no response,
- its address is presented downstream with AxREADY low,
- it is issued (for a write, with all its W beats sent), its response is not all received, and
  no R beat or B of its ID is presented downstream,
- RVALID or BVALID is high upstream with RREADY or BREADY low,
- it is a write whose W beats are not all taken upstream, and WVALID is low,
- it is a write whose W beats are not all sent downstream, and downstream WVALID is high with
  WREADY low.
- the cycle before was blocked by RREADY or BREADY low upstream or by WREADY low downstream,
  because the R, B and W register slices take no beat in the cycle after their output stalls.

The checker asserts two properties in the formal job and in every simulation:

- ``bound_open_response``: a last R beat or a B comes only for an ID with an open transaction.
- ``bound_step``: each step takes at most 3 + (AxLEN + 1) cycles that are not blocked.

Together they give exactly one response per transaction. A response removes one open
transaction and never comes for an ID with nothing open, so none is answered twice, and the
oldest is always answered within its steps, so none is lost. The error path falls in the same
steps, because the oldest error transaction has no issued transaction ahead of it and is handed
off at once, and its AxLEN + 1 SLVERR beats, or its B after its dropped W beats, follow. The
command needs no bound of its own. The drain holds a newer translation only while an older
transaction is open, so it never holds the oldest one, and the harness accepts fences and
raises cycle D in any cycle.

``iommu_read_bound_free`` proves both with every neighbour free, in the read channel harness
with the checker bound to it, and takes the assertions of ``iommu_read_order`` out of the
model. It took 368 s and 460 s in two runs with ``make formal-iommu_read_bound_free``, each
beside one other proof at a load average of 6 to 14 on 8 cores, and 792 s within
``make -j2 formal``. It is the longest job of ``make formal``, which starts it first. The
harness fixes the burst to
one that cannot cross its page, because the burst check only decides between an error
transaction and a translation, as the mode and a fault also do. At the proof sizes the oldest
read is therefore answered within 4 x (3 + 2 + 1) = 24 cycles that no neighbour blocks.

The sum of steps, and the extension to the build sizes, are arguments over the proved step
bound. At ID width 4, 16 open and AxLEN up to 255 the step bound of the oldest transaction stays
3 + (AxLEN + 1), because the number of open transactions and IDs does not enter it and each
further beat passes the one-beat-per-cycle R, W or B path in one cycle, as the proof shows for
AxLEN 0 and 1. The cycle after a slice's output stalls is the exception, and the checker counts
it as blocked. A first form of the checker counted it and fired in ``RandomTest`` on a 16-beat
read with several RREADY stalls, which the proof's bursts of at most two beats cannot show. The simulation checker therefore asserts ``bound_step`` with the proof's figure
and the sum over the steps, at most 4 x (AxLEN + 5) unblocked cycles for a read and
6 x (AxLEN + 5) for a write. At the end of every simulation it prints the transaction with the
least slack against that sum as ``BOUND iommu <channel> worst N of M``, with the longest wait
of any oldest transaction in cycles. A transaction with j older open ones waits for at most
j + 1 oldest transactions in turn.

What the bound proofs leave out:

- No proof bounds the wait in cycles of any kind. A job that assumed every neighbour answers
  within 2 cycles and bounded each step at 8 + 4 x (AxLEN + 1) cycles ran for 20 minutes in
  abc pdr without a result, and it was not kept.
- No write bound job is in the project. ``iommu_write_bound_free``, the write channel harness
  with the same checker, ran for 22 minutes in abc pdr without a result, and a BMC of it
  (abc bmc3) found no counterexample to step 12. The write channels' bound is checked in
  simulation only.
- We did not find whether 3 is the least step bound. With 2, a BMC of the read job (abc bmc3)
  found no counterexample to step 11, where it was stopped.

Planted faults in scratch copies each failed ``iommu_read_bound_free`` in a BMC (abc bmc3): the
error response started only while a downstream R beat was presented (``bound_step``, step 8),
a second error burst sent after every error response (``bound_open_response``, step 7), and a
newer translation held after the drain had ended (``bound_step``, step 10). In ``FaultTest``,
a read error response that started only with a downstream R beat presented, and an error B that
started only with a downstream B presented, each failed ``bound_step`` of its channel's
checker.

Translation core checkers
~~~~~~~~~~~~~~~~~~~~~~~~~

The IOMMU check list also binds the translation block's checkers (see Bluegrass-TLB
verification), so they run on the IOMMU's instances of the core units in every top-level
simulation:

- the unit checkers ``bg_port_checker`` and ``bg_utlb_checker`` on each of the four ports,
  ``bg_miss_tracker_checker`` with ``WALKER_PER_HART`` set, ``bg_stlb_checker``,
  ``bg_walk_cache_checker``, ``bg_ptw_checker`` on both walkers, ``bg_axi_rd_checker`` on the
  PTE port, ``bg_fence_checker`` and ``bg_qchannel_checker``. They hold the no multi-hit and
  fence order properties of the micro-TLBs, the shared TLB and the walk cache.
- ``bg_bound_checker`` (``u_bound_checker``), the concurrent twins of the response-bound jobs,
  on the core's own request and response handshakes and the PTE port.
- ``bg_activity_checker`` (``u_activity_checker``), which asserts that the shared-TLB SRAM
  enables, the walker clock-gate enables, the walk-cache probe and install and the PTE ARVALID
  stay low while the core is idle or the block is stopped.
- ``bg_cover`` (``u_cover``), the core's cover points. Commands use the first fence port only,
  so the 16 points of the second one and ``cp_fence_both_harts`` cannot be hit here.

The IOMMU has two walkers, as the large build does, so every limit that does not depend on
the tie of walkers to devices is the large build's. The miss tracker runs with
``WALKER_PER_HART`` set, and the twins of its queued stage and the fill window do depend on
it. The bound checker takes the parameter and uses these figures in the tied mode:

- A queued slot of device d waits for walker d only, and only the device's other slot can be
  queued ahead of it (``miss_tracker_tied`` proves the tie, and the miss tracker counts only
  the slots of the same device as queued ahead). This is the
  one-walker job with two active ports, so walker d starts at most one walk while the slot is
  queued, and the cycles with walker d free and no fence running fall in at most two retry
  rounds. A round is the two-walker grant wait of 13 cycles and the ``SLOT_WAIT`` and
  ``SLOT_LOOKUP`` cycles, 15 cycles, so the limit is 30 cycles.
- With the two-walker stage limits, the fill comes within 15 + 30 + 21 + 2 x 27 + 10 = 130
  cycles: the fresh stage, the free cycles, fences, two walks on walker d (the one in flight
  when the slot queued and one start, each 10 + 17 cycles from start to release) and the
  attached stage. The port then answers within 3 x 129 + 4 = 391 cycles.

.. list-table::
   :header-rows: 1

   * - Twin
     - Tied limit
   * - ``a_tied_queue_starts_bound``
     - 1 start on walker d while the slot is queued
   * - ``a_tied_free_total_bound``
     - 30 cycles with walker d free and no fence running while queued
   * - ``a_response_bound``
     - 391 cycles for the head request, fill waits past 130 cycles left out

These tied figures rest on an argument over the proved two-walker limits. No bound job runs
with the walkers tied. With the start limit set to 0 in a scratch copy,
``a_tied_queue_starts_bound`` fired in ``RandomTest``, and with the free-cycle limit set to 0,
``a_tied_free_total_bound`` fired in ``MissTogetherTest`` and ``RandomTest``. With a scratch
copy of the walker that opened its clock gate once every 1,024 cycles, ``a_idle_enables_low``
fired in ``IdleActivityTest``.

Cover points
~~~~~~~~~~~~

``bg_iommu_cover`` is bound into ``bg_iommu_top`` as ``u_iommu_cover`` and reads the units
through the bind's connections. Its points are ``cover property`` statements, which Verilator
counts as user coverage (``--coverage-user``). Channels are named ``display_ar``,
``display_aw``, ``camera_ar`` and ``camera_aw``, and devices ``display`` and ``camera``. Cycle
D is the cycle of the core's ``fence_done`` for a command.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
   * - ``cp_<channel>_fault_<cause>`` (20)
     - the channel writes a fault record with that cause: 256, 260, 1, 5, 12 and 13 on each AR
       channel (1 and 12 with ARPROT[2] set), 256, 260, 7 and 15 on each AW channel
   * - ``cp_<channel>_queue_full``
     - the output queue holds two entries
   * - ``cp_<channel>_field_full``
     - the field FIFO holds two entries
   * - ``cp_<channel>_bypass_stalled``
     - AxVALID is driven from the core's response flops and AxREADY is low
   * - ``cp_<channel>_error_behind_issued``
     - an error entry at the head of the output queue waits for issued transactions of its
       channel
   * - ``cp_error_read_burst``
     - a read error of more than one beat is handed to the response unit
   * - ``cp_<device>_w_before_aw``
     - WVALID is presented while no AW owes beats
   * - ``cp_<device>_w_before_translation``
     - WVALID is presented while its AW is accepted but not yet translated
   * - ``cp_<device>_w_drop_behind_head``
     - a W beat is dropped while a translated AW heads the AW output queue, so the error AW is
       still behind it
   * - ``cp_<device>_w_drop_at_head``
     - a W beat is dropped while an error AW heads the AW output queue
   * - ``cp_<device>_w_ahead_of_aw``
     - downstream WVALID is high while the downstream AW waits for AWREADY
   * - ``cp_command_boundary_core``
     - a channel takes a translation from the core in cycle D
   * - ``cp_command_boundary_queued``
     - a translation waits in an output queue in cycle D
   * - ``cp_command_boundary_presented``
     - a downstream AxVALID waits for AxREADY in cycle D
   * - ``cp_command_boundary_outstanding``
     - a transaction is outstanding downstream in cycle D
   * - ``cp_command_newer_held``
     - a translation taken after cycle D is held at the head of its output queue
   * - ``cp_command_while_busy``
     - CMD is written while a command runs
   * - ``cp_fq_arrival_at_pop``
     - a record arrives in the cycle of a pop of a valid head
   * - ``cp_fq_arrivals_several``, ``cp_fq_arrivals_all``
     - two or more, or all four, channels write a record in one cycle
   * - ``cp_fq_overflow``
     - a record is dropped by a full queue
   * - ``cp_qdeny_<cause>`` (9)
     - QDENY rises after a decision taken with that cause of busy: ``read_open``,
       ``write_open``, ``w_owed``, ``walk`` (a walker busy), ``command``, ``presented`` (an
       address, a W beat or PSEL), ``core_port`` (a core port queue not empty), ``stlb`` (the
       shared TLB busy) or ``fence`` (the ordering engine not idle)
   * - ``cp_reset_walk``, ``cp_reset_downstream``, ``cp_reset_w_burst``, ``cp_reset_command``
     - ``rst_n`` falls while a walker is busy, a transaction is outstanding downstream, W beats
       are owed or a command runs
   * - ``cp_reset_presented``
     - something is presented in the first reset cycle
   * - ``cp_reset_first_access``
     - something is presented in the first cycle after reset

``make coverage`` does not yet build the IOMMU, so the hit counts of these points are not
recorded here.

We ran every IOMMU top-level test once in a coverage build (``BG_COVERAGE=1``, which adds
``--coverage-user``) and read the counts of the points from the ``coverage.dat`` of each run.
Every one of the 72 points was hit, and ``CornerCoverTest`` hits each of them. Two are hit by
that test alone (``cp_display_w_drop_behind_head`` and ``cp_qdeny_presented``), and
``cp_camera_w_drop_behind_head`` by it and once by ``RandomTest``.

Idle activity
-------------

``IdleActivityTest`` checks the idle rule of the interface, that with all channels idle no
SRAM, walker or probe enable toggles. Both devices are set up as in the command tests, with
four pages each. The test walks and then hits every page with a 4-beat read and a 2-beat
write on each device, makes one page fault on the camera AR channel, and runs a PSCID command
while both devices stream 8-beat reads. Once every transaction is answered, the fault queue is
read and STATUS shows no command and neither device busy. The test then waits 20 cycles, since
the last install may follow the last response, and holds every channel and the register port
idle for 1,000 cycles.

In every cycle of that window it samples these nets of ``bg_iommu_top``:

- the SRAM wrapper's enable and write enable (``u_stlb.u_sram``),
- the clock-gate enable of both walkers (``g_walker[i].u_ptw.u_clock_gate``),
- the walk-cache probe valid and the walk-cache install valid of both walkers,
- ``pte_axi_arvalid``.

Each of them must have been high during the traffic, which shows that the testbench samples
live nets. The test prints the toggles and high cycles in the window as ``METRIC`` lines and
fails on any. Each device then reads once more, which shows that the block still translates.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - idle cycles watched
     - none
     - 1,000
   * - toggles of a watched net in the window
     - 0
     - 0
   * - cycles with a watched net high in the window
     - 0
     - 0

The figures are from ``make test-iommu`` at ``JOBS=2``.

Targets
-------

The targets are those of the interface. "About 135" for the second walk of a device is
checked as within 140 cycles, two walk bounds of 70.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - micro-TLB hit, per channel
     - 1 cycle
   * - shared-TLB hit, per channel
     - 3 cycles
   * - three-level walk, 20-cycle memory, per channel
     - within 70 cycles
   * - second walk of a device whose channels missed together
     - about 135 cycles, checked as within 140
   * - addresses taken per cycle while hitting
     - 1
   * - cycles added by R, W and B
     - at most 1

Results
-------

These figures come from one run of every test on the seeds in ``dv/tests/cases/iommu.json``,
from random initial state with the checkers bound, with the DMA tests of ``make test-iommu``
(``dv/iommu/test_iommu.py``). All seven tests pass, and every latency figure meets its
target. ``GateTest``
passes on the RTL with the checkers bound, with the figures of its gate-level run (see
Gate-level simulation).

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - three-level walk, each channel, with and without AxREADY held low
     - 66 cycles
   * - micro-TLB hit and shared-TLB hit, each channel, both cases
     - 1 and 3 cycles
   * - addresses taken and issued per cycle while hitting, each channel
     - 1
   * - cycles added by R, W and B, at most
     - 1, 1 and 1
   * - camera access to a page the display walked, one context on both
     - 3 cycles, no PTE read
   * - the same with the display's PSCID over another root
     - 66 cycles, 3 PTE reads
   * - walks started in one cycle, first walk of each device
     - 66 to 68 cycles
   * - the same, second walk of a device
     - 134 to 136 cycles
   * - streaming, 16 KiB read and 8 KiB written under backpressure
     - 2,986 cycles (display 5.49 and camera 2.74 bytes per cycle)
   * - random test, three seeds of 960 transactions
     - 269 error responses, 79 commands (longest 231 cycles from the CMD write to the
       STATUS read that found it done), 26 pointer changes (11 moved, 7 made invalid
       and restored, 8 made a megapage and restored), 4 outcomes legal only from an image
       before a change
   * - random test, fault queue
     - 252 records read and 17 dropped, overflow seen 9 times, 5 records with an exact
       window and the widest window 199 cycles, 822 reads exact and 93 bounded, at most
       748 queue states
   * - fault test, fault queue
     - 108 records with an exact window and 85 bounded, 535 reads exact and 45 bounded

Every fault cause came back as the model predicted, the queue kept the first eight of twelve
records and set its overflow flag, and downstream SLVERR, DECERR and EXOKAY passed through
with no record. Faults found at acceptance in one cycle left their records in channel order
in all four cases, staggered ones in cycle order, and at a queue holding six the two camera
records were dropped. Four walk faults started in one cycle left display AR, camera AR,
display AW, camera AW.

Two scratch runs, not kept, showed that the fault queue checks notice a wrong rule. With the
model's channel order reversed, ``FaultTest`` failed with 47 errors, and with the pop taken
after the records of its cycle it failed on the pop race. ``RandomTest`` on seed 301 passed
with the reversed order, because few of its records have an exact window.

The bound checkers passed in all 17 top-level tests (``test_iommu.py``,
``test_iommu_control.py`` and ``test_iommu_corner.py``), run once more with the checker's
stall rule. The figures are the oldest transaction's cycles not blocked by a neighbour against
the sum of its step bounds, for the transaction with the least slack of each test, over those
17 tests.

.. list-table::
   :header-rows: 1

   * - Channel
     - Least slack
     - Most unblocked cycles
     - Longest wait as the oldest, in cycles
   * - display AR
     - 3 of 20
     - 16 of 80
     - 459
   * - display AW
     - 4 of 30
     - 5 of 36
     - 377
   * - camera AR
     - 3 of 20
     - 3 of 20
     - 609
   * - camera AW
     - 4 of 30
     - 16 of 120
     - 377

What the tests leave out:

- Command completion is taken from polled STATUS reads, a few cycles after it happens, so
  the drain rule of commands (review rows I4 and I5) is checked a little loosely here.
- Pointer changes are always fenced before use by a PSCID-only or global command, so a walk
  racing a pointer write is not exercised, and the one-image walk relies on it.
- Most random-test records can be made anywhere in a window (5 of 269 exact), so the order of
  records of different channels there is checked only where windows and reads fix it.

Coverage
--------

``make coverage`` measures the IOMMU's own RTL (``rtl/iommu/*.sv``) in its iommu row, from
every IOMMU top-level test and the unit testbenches of the address channel (AR and AW
configurations), the register file, the W router and the response unit, in the same pass that
runs and counts the tests (see Verification, Coverage). The target is 90 % of lines and 90 % of
branches. The TLB block's units, as the IOMMU instantiates them, are reported apart in the
iommu core row for information only, because those units are held to the target in the TLB
block's own rows. ``bg_iommu_top``, ``bg_iommu_pkg`` and the interfaces contain no procedural
code, so they hold no line or branch point.

These figures come from ``make coverage`` on the current RTL, run with two pytest workers and
with the QEMU and Spike cross-checks left out, which feed no row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``bg_iommu_addr``
     - 97/97 (100.0 %)
     - 40/40 (100.0 %)
   * - ``bg_iommu_cmd``
     - 33/33 (100.0 %)
     - 12/12 (100.0 %)
   * - ``bg_iommu_faultq``
     - 25/25 (100.0 %)
     - 11/11 (100.0 %)
   * - ``bg_iommu_regs``
     - 97/97 (100.0 %)
     - 27/27 (100.0 %)
   * - ``bg_iommu_resp``
     - 54/54 (100.0 %)
     - 25/26 (96.2 %)
   * - ``bg_iommu_slice``
     - 13/13 (100.0 %)
     - 6/6 (100.0 %)
   * - ``bg_iommu_wdata``
     - 20/20 (100.0 %)
     - 18/18 (100.0 %)
   * - all IOMMU units
     - 339/339 (100.0 %)
     - 139/140 (99.3 %)

Three lines are excluded in ``dv/coverage/exclusions.csv``, each a default arm kept as the safe
value that no state encoding can reach.

.. list-table::
   :header-rows: 1

   * - Line
     - Reason
   * - ``bg_iommu_cmd.sv`` 85
     - the four encodings of the 2-bit command state are all named arms
   * - ``bg_iommu_resp.sv`` 124
     - the read error state is reset to ``ERROR_IDLE`` and never assigned its fourth encoding
   * - ``bg_iommu_resp.sv`` 188
     - the same for the write error state

One branch is missed and stays in the count. In ``bg_iommu_resp.sv`` line 183 the write error
state waits in ``ERROR_SEND`` while the B slice is full. The address channel raises
``err_valid`` only once every issued transaction of its channel has completed, so at the top
level the B slice should be empty whenever an error B is due. We did not prove this. A unit test
of the response unit that raises ``err_valid`` with two B beats held in the slice would reach
the branch.

The iommu core row gave 840/851 lines (98.7 %) and 353/355 branches (99.4 %). It misses the
seven lines of ``bg_pkg`` and ``bg_ptw`` that Verilator never counts (see Verification,
Coverage), two walkers starting in one cycle in ``bg_axi_rd`` (lines 74 and 75), the default
arm of the Q-Channel state in ``bg_qchannel`` (lines 70 and 71), and the saturated install and
scan ages in ``bg_stlb`` (the else branches of lines 527 and 590).

Cover points
~~~~~~~~~~~~

The IOMMU's cover points are the ``cover property`` items named ``cp_*`` in
``bg_iommu_cover``, which is bound into ``bg_iommu_top`` as ``u_iommu_cover``. ``make coverage``
lists each of them with its count and fails when one is missed or when the IOMMU's data holds
none.

Gate-level simulation
---------------------

``make gates-iommu`` runs two checks on the netlist that ``make synth-iommu`` leaves, and
``make gates-routed-iommu`` runs the same two on the netlist that ``make pnr-iommu`` leaves.
Neither target starts a synthesis or a layout. ``GATES_CHECK=reset`` or ``GATES_CHECK=test``
runs one of the two alone. Every run is zero-delay with no SDF, so timing rests on the flow's
static timing analysis alone.

Reset from X
~~~~~~~~~~~~

Icarus Verilog runs the netlist with the flow's ASAP7 cell models under
``dv/gates/bg_iommu_reset_x_tb.sv``, once with ``qreq_n`` high as reset ends and once with it
low. Every input is driven from time zero. No valid or ``psel`` is presented during reset, and
every ready that the block receives is high. The bench checks that:

- ``qaccept_n`` and ``qdeny`` are still unknown before the first clock edge, so the run
  starts from X,
- every handshake output named in Bluegrass IOMMU interface, Clock and reset, is low before
  the first edge and in each of the 4 reset cycles, and ``qaccept_n`` and ``qdeny`` are low at the end of reset,
- every control output is known at the end of reset and in each of the 64 cycles after it.
  These are ``pready``, ``pslverr``, ``irq``, ``qaccept_n``, ``qdeny``, ``qactive`` and every
  valid and ready of the five AXI interfaces, as in the TLB block's check,
- ``s*_axi_rlast`` and ``s*_axi_rresp`` are known whenever ``s*_axi_rvalid`` is high,
  ``s*_axi_bresp`` whenever ``s*_axi_bvalid`` is high and ``m*_axi_wlast`` whenever
  ``m*_axi_wvalid`` is high. They come from payload flops of the register slices, which have
  no reset, like the data they travel with, so they count as payload and not as control,
- with ``qreq_n`` low the block stays stopped for 16 cycles, with the address readies,
  ``wready``, ``rvalid``, ``bvalid``, ``qaccept_n``, ``qdeny`` and ``qactive`` low. An AR, an
  AW and its single W beat on each device and a STATUS read are then presented for 4 cycles,
  in which ``qactive`` must be high and nothing may be taken, and then ``qreq_n`` rises,
- with ``qreq_n`` high the same transfers are presented in the first cycle after reset, and
  every address and the register read must be taken within 5 cycles,
- both devices are Off after reset, so every transfer ends as an error transaction. Each read
  gets one R beat with SLVERR, RLAST and zero data, each W beat is taken and dropped, and one
  B with SLVERR follows it. Nothing appears on the downstream or PTE ports, and every
  transfer is taken exactly once,
- both runs end in the run state, with the address readies and ``qaccept_n`` high and
  ``qdeny``, ``qactive``, ``irq``, ``wready``, ``rvalid`` and ``bvalid`` low.

The TLB block keeps its own bench (``dv/gates/bg_reset_x_tb.sv``), because the two tops share
no port but the clock, reset and Q-Channel.

Top-level test
~~~~~~~~~~~~~~

Yosys flattens the netlist against the cells' Liberty functions. Verilator builds it at -O1
with two build jobs, together with our model of the ASAP7 clock-gate cell
(``dv/gates/bg_icg_model.sv``), and runs ``GateTest`` from random initial state. The IOMMU
has no SRAM macro, because its shared TLB is held in flops.

The IOMMU's testbench reads the top-level ports only, so the monitor, the reference model and
the scoreboard all run on the netlist and nothing of the testbench is switched off there. The
bound checkers of ``rtl/bg_iommu_check.f`` and the units' own assertions are not part of the
netlist, so they do not run in this test. They run with ``GateTest`` on the RTL in
``make test``.

Results
~~~~~~~

Both netlists are of the current RTL: the synthesized one with 65,637 cells and the routed one
of ``make pnr-iommu`` with 69,020 cells besides fill, tap and tie cells. One run of
``make gates-iommu`` took 6.5 minutes on a shared machine, 17 s for the two Icarus runs and
375 s to flatten, build and run ``GateTest``, and no process of it used more than 2.2 GB. One
run of ``make gates-routed-iommu`` took 17 s for the Icarus runs and 268 s for ``GateTest``.

.. list-table::
   :header-rows: 1

   * - Check
     - Synthesized netlist (``make gates-iommu``)
     - Routed netlist (``make gates-routed-iommu``)
   * - reset from X, ``qreq_n`` high
     - passes. The addresses were taken in cycle 5 after reset and the register read in
       cycle 4.
     - passes, with the same cycles
   * - reset from X, ``qreq_n`` low
     - passes. The stopped state, the presented transfers and the wake pass. The addresses
       were taken 5 cycles after ``qreq_n`` rose and the register read 4 cycles after it.
     - passes, with the same cycles
   * - ``GateTest``
     - passes with the RTL's figures: a three-level walk in 66 cycles with 3 PTE reads, a
       micro-TLB hit in 1 cycle and a shared-TLB hit in 3, neither with a PTE read, records
       with causes 13 and 15, ``irq`` high with them queued and low after the pops, the
       command seen done 9 cycles after the CMD write, and the read after it sent to the new
       frame after 1 PTE read (294 cycles of traffic)
     - passes with the same figures

A first form of the bench also counted RLAST, WLAST and the response codes as control
outputs and failed on them until the first beat of each. The interface gives them no value
while their valid is low, and the TLB block's check counts only handshakes and the Q-Channel
as control, so the bench now checks them under their valid instead. The RTL was not changed.

Mutants
-------

The IOMMU's mutant table (``dv/mutants/iommu_mutants.csv``) lists deliberate test bugs. Each of
its 30 rows is a one-line fault drawn over the IOMMU's units (15 in control logic and 15 in
data) and planted in a copy of the RTL, never in the product. Each row names the unit
testbench that catches it, and ``make mutants`` runs those in CI. The table records 28 rows
killed there and rows 20 and 28 waived, as reset values that are never read.

Outside CI, ``make mutants-top-iommu`` (which ``make mutants-top`` also runs) applies every
row, the waived ones included, to a copy and runs the 15 top-level tests on it until one
fails. They run in this order, quick and broad ones first: ``RegisterMapTest``,
``StreamingTest``, ``FaultTest``,
``WriteOrderTest``, ``LatencyTest``, ``MissTogetherTest``, ``CommandFormsTest``,
``CommandBusyTest``, ``CommandDrainTest``, ``OrderingCounterexampleTest``, ``QChannelTest``,
``ResetTest``, ``ContextChangeTest``, ``RemapTest`` and ``RandomTest``.

A row is killed only by a failing test, that is by an assertion of a bound checker, a
scoreboard or register mismatch, or the testbench's watchdog (a transaction or command not
answered within its cycle limit). A build error or a wall-clock time-out of 900 s is no kill,
and any other failure is recorded as it is. The unmutated copy must pass every test first.
The outcome is kept beside the unit result, in the table's ``top_test`` and ``top_status``
columns.

We ran all 30 rows once on the RTL of this commit, two at a time on a shared eight-core
machine, in 26 minutes, with the 14 tests that came before ``RegisterMapTest``. Row 24 was then
run alone once more, after command time-outs were counted as watchdog kills rather than
scoreboard mismatches, and failed with the same test and message. No row hit a build error or
a time-out. Rows 12 and 26 survived that run and were run again, one at a time, with
``scripts/mutants.py --block iommu run 12 26 --top --jobs 1 --record`` and its default
wall-clock limit of 1,800 s, once ``RegisterMapTest`` had been added. The unmutated copy passed
all 15 tests in 134 s, and ``RegisterMapTest`` killed both rows. The other 28 rows were not run
again with it, so their first failing test is still the one of the 14-test run.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed by an assertion
     - 20 (1, 3, 4, 5, 6, 9, 10, 13, 14, 15, 16, 17, 19, 21, 22, 23, 25, 27, 29, 30)
   * - killed by a scoreboard or register mismatch
     - 7 (2, 7, 8, 11, 12, 18, 26)
   * - killed by the watchdog
     - 1 (24)
   * - survived, waived in the table
     - 2 (20, 28)

``StreamingTest`` was the first failure of 13 rows, ``FaultTest`` of 8 and ``RegisterMapTest``
of 2. ``LatencyTest``, ``CommandFormsTest``, ``CommandBusyTest``,
``OrderingCounterexampleTest`` and ``ResetTest`` each took one row. Of the 20 assertion kills,
3 came from the port checkers (AXI, APB and ``bg_iommu_port_checker``), 6 from the channel
order checkers and 11 from a unit's own checker bound inside the top level. For those 11 the first sign was internal, and we did not measure
whether the scoreboard would have failed later.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - First failing test
     - How
   * - 1
     - ``bg_iommu_faultq``
     - ``FaultTest``
     - ``u_faultq_checker.records_in_arrival_order``
   * - 2
     - ``bg_iommu_regs``
     - ``FaultTest``
     - fault record read with address bits 38:32 zero
   * - 3
     - ``bg_iommu_cmd``
     - ``LatencyTest``
     - ``u_cmd_checker.one_fence_per_command``
   * - 4
     - ``bg_iommu_wdata``
     - ``StreamingTest``
     - ``u_camera_write_order.w_path_depth``
   * - 5
     - ``bg_iommu_addr``
     - ``StreamingTest``
     - ``u_addr_checker.a_rsp_ready_with_room``
   * - 6
     - ``bg_iommu_wdata``
     - ``StreamingTest``
     - ``u_wdata_checker.outcome_after_accept``
   * - 7
     - ``bg_iommu_addr``
     - ``FaultTest``
     - fault record cause 1 where 5 was expected
   * - 8
     - ``bg_iommu_addr``
     - ``FaultTest``
     - fault record cause 1 where 12 was expected
   * - 9
     - ``bg_iommu_resp``
     - ``StreamingTest``
     - ``u_resp_checker.rd_err_done_while_valid``
   * - 10
     - ``bg_iommu_addr``
     - ``StreamingTest``
     - ``u_addr_checker.a_old_zero``
   * - 11
     - ``bg_iommu_addr``
     - ``FaultTest``
     - fault record cause 7 where 5 was expected
   * - 12
     - ``bg_iommu_regs``
     - ``RegisterMapTest``
     - CMD read 0xFFFFFFFF after reset, 0 expected
   * - 13
     - ``bg_iommu_wdata``
     - ``FaultTest``
     - ``u_wdata_checker.wlast_matches_count``
   * - 14
     - ``bg_iommu_addr``
     - ``StreamingTest``
     - ``u_port1_write_checker.down_for_waiting_transaction``
   * - 15
     - ``bg_iommu_regs``
     - ``CommandBusyTest``
     - ``u_regs_checker.start_on_write_when_idle``
   * - 16
     - ``bg_iommu_resp``
     - ``StreamingTest``
     - ``u_resp_checker.error_b_fields``
   * - 17
     - ``bg_iommu_addr``
     - ``OrderingCounterexampleTest``
     - ``u_display_order.issue_in_order``
   * - 18
     - ``bg_iommu_regs``
     - ``ResetTest``
     - CMD_VADDR_HI read 0x7F after reset, 0 expected
   * - 19
     - ``bg_iommu_regs``
     - ``StreamingTest``
     - ``u_apb_checker.pslverr_never_set``
   * - 20
     - ``bg_iommu_cmd``
     - none
     - survived (waived)
   * - 21
     - ``bg_iommu_addr``
     - ``StreamingTest``
     - ``u_m1_axi_checker.aw_payload_stable_until_ready``
   * - 22
     - ``bg_iommu_resp``
     - ``FaultTest``
     - ``u_camera_write_order.aw_error_done_on_b``
   * - 23
     - ``bg_iommu_faultq``
     - ``FaultTest``
     - ``u_faultq_checker.records_in_arrival_order``
   * - 24
     - ``bg_iommu_addr``
     - ``CommandFormsTest``
     - watchdog, global command not complete within 5,000 cycles
   * - 25
     - ``bg_iommu_addr``
     - ``StreamingTest``
     - ``u_camera_order.old_zero_exact``
   * - 26
     - ``bg_iommu_regs``
     - ``RegisterMapTest``
     - overflow flag cleared by a write of 0 to FQ_STATUS
   * - 27
     - ``bg_iommu_addr``
     - ``StreamingTest``
     - ``u_display_order.error_after_issued_complete``
   * - 28
     - ``bg_iommu_addr``
     - none
     - survived (waived)
   * - 29
     - ``bg_iommu_cmd``
     - ``StreamingTest``
     - ``u_cmd_checker.done_after_drain``
   * - 30
     - ``bg_iommu_wdata``
     - ``StreamingTest``
     - ``u_camera_write_order.w_path_depth``

Rows 12 and 26, which the register file's unit testbench kills, passed the other 14 top-level
tests, because those read only listed registers and write FQ_STATUS only with bit 8 set.
``RegisterMapTest`` was written for them and kills both:

- Row 12 (``bg_iommu_regs``, default arm of the read mux) makes every unlisted offset and the
  write-only CMD and FQ_POP read 0xFFFFFFFF. The first mismatch was CMD after reset. The same run also failed on every unlisted word it
  read (0x00C first).
- Row 26 (``bg_iommu_regs``, overflow clear) clears the fault queue's overflow flag on every
  write of FQ_STATUS, whatever bit 8 holds. After a write of 0 to FQ_STATUS with the queue
  overflowed, IRQ_STATUS read 0x1 and FQ_STATUS 0x8 where 0x3 and 0x108 were expected, and
  ``irq`` was low with only the FQ_OVERFLOW enable set.

Rows 20 and 28 survived every top-level test, as their waivers expect, since the reset value
they change is overwritten before anything reads it. Their survival is consistent with
the waivers but is no proof, and no equivalence proof was run for either row. Both stay
waived in the table.
