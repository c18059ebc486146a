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

The model reads every PTE of one walk from the same image. This holds because the tests
change only leaf PTEs. A command counts as completed at the STATUS read that first finds
CMD_BUSY clear, which can be later than the real completion, so the window rule is checked a
little more loosely than the interface allows.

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
- fault records read through the registers against the error transactions, in channel order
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
       its overflow, clear and ``irq``, and the record order of four channels faulting in one
       cycle (a figure, because the records need not be made in one cycle)
   * - ``ContextChangeTest``
     - context writes in both word orders with misses between them, contexts whose own MODE
       field differs, Bare, Off and Sv39 changes under traffic, and one PSCID naming another
       address space on each device (review row I3)
   * - ``RandomTest``
     - random INCR, FIXED and WRAP bursts of every size from both devices over 4 KiB (some
       global), 64 KiB, 2 MiB and 1 GiB pages, holes and PTE read errors, leaf PTE changes each
       followed by a command of a random form, mode changes, responses reordered and read
       beats interleaved downstream, on fixed seeds

Commands, Q-Channel and reset are tested in ``dv/iommu/command_tests.py``,
``dv/iommu/iommu_qchannel_tests.py`` and ``dv/iommu/iommu_reset_tests.py``, run by
``dv/iommu/test_iommu_control.py`` with their settings in ``dv/tests/cases/iommu_control.json``.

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
   * - ``QChannelTest``
     - requests with a read open, a W beat owed, a walk in flight and a command running
       (deny), and idle (accept), wake with fresh PTE reads, registers and records kept
   * - ``ResetTest``
     - resets under traffic with walks, downstream transactions and a command open,
       handshakes presented in the first reset cycle, and an access in the first cycle after
       reset ends

Checkers and proofs
-------------------

Every top-level simulation binds these checkers (``rtl/bg_iommu_check.f``) besides each
unit's own:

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
       neighbour free (three open, outside CI)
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
``make -j2 formal``. That is longer than a CI job may take, so it runs with ``make
formal-extra``. The harness fixes the burst to
one that cannot cross its page, because the burst check only decides between an error
transaction and a translation, as the mode and a fault also do. At the proof sizes the oldest
read is therefore answered within 4 x (3 + 2 + 1) = 24 cycles that no neighbour blocks.

The sum of steps, and the extension to the build sizes, are arguments over the proved step
bound. At ID width 4, 16 open and AxLEN up to 255 the step bound of the oldest transaction stays
3 + (AxLEN + 1), because the number of open transactions and IDs does not enter it and each
further beat passes the one-beat-per-cycle R, W or B path in one cycle, as the proof shows for
AxLEN 0 and 1. The simulation checker therefore asserts ``bound_step`` with the proof's figure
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
from random initial state with the checkers bound. All seven tests pass, and every latency
figure meets its target.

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
     - 189 error responses, 56 commands (longest 165 cycles from the CMD write to the
       STATUS read that found it done), 4 outcomes legal only from an image before a change

Every fault cause came back as the model predicted, the queue kept the first eight of twelve
records and set its overflow flag, and downstream SLVERR, DECERR and EXOKAY passed through
with no record. Four channels faulting in one cycle left their records in channel order.

The bound checkers passed in all 14 top-level tests of ``make test`` (``test_iommu.py`` and
``test_iommu_control.py``). The figures are the oldest transaction's cycles not blocked by a
neighbour against the sum of its step bounds, over those 14 tests.

.. list-table::
   :header-rows: 1

   * - Channel
     - Least slack
     - Most unblocked cycles
     - Longest wait as the oldest, in cycles
   * - display AR
     - 3 of 20
     - 18 of 80
     - 453
   * - display AW
     - 4 of 30
     - 4 of 30
     - 178
   * - camera AR
     - 3 of 20
     - 3 of 20
     - 609
   * - camera AW
     - 4 of 30
     - 18 of 120
     - 302

What the tests leave out:

- Command completion is taken from polled STATUS reads, a few cycles after it happens, so
  the drain rule of commands (review rows I4 and I5) is checked a little loosely here.
- The random test changes leaf PTEs only, and the model's one-image walk relies on it.
- An overflowed fault queue drops records that the random test then cannot check (3 rounds of
  36).
