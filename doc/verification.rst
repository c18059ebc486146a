Verification
============

We verify the block against one transaction-level reference model, written from Bluegrass-TLB
interface and the privileged specification by engineers who did not read the RTL bodies. The
model translates each request against the page-table image as it stood at each moment, and a
response is legal when it matches the image at some moment that no covering fence rules out. A
global or ASID-only fence orders every PTE on the path, and a vaddr fence orders the leaf PTE
only. The scoreboard also checks per-port order, exactly one response per request, a response
bound ``B`` of the interface, fence completion and the reset values of the outputs.

Every top-level test also reports each cycle's responses and live satp values to the model,
which then applies two narrower rules. The satp values, and the satp recorded with each request,
are read back from the ``satp`` input in the sampled cycle, so they are the values the block
takes at that cycle's closing edge. A request or fence transferred while the testbench holds
another satp for that hart than the one on the port is a testbench error, because the test
then wrote satp after the cycle's inputs were driven. A request that a fence sent back and that is answered
before that fence's ``fence_done`` must get a translation or a permission fault that the fence
does not cover, made from a leaf read no later than the fence's transfer. A stale non-global
leaf is legal for a hart only when that hart ran the walk's satp as the leaf was read, or a walk
of its own under that satp read it. A test may reuse an ASID for another root without a fence
(``SatpReturnTest`` does). A request of that ASID may then also get a translation under any root
its hart ran with the ASID since the last global or ASID fence of it, but only while the hart
has kept the request's satp from the transfer to the response, because a request whose hart
has changed satp since the transfer uses no cached translation. The scoreboard also judges
every pair of a global fence and the other hart's fence running in the global fence's transfer
cycle (any form, also when both are transferred in one cycle). The running fence must be done
by one cycle after that transfer or in the global fence's done cycle, and a pre-empted fence
still running at a reset or at the end of a test is an error.

Spike and QEMU's riscv64 system emulator cross-check the model. The project's own S-mode and
U-mode programs run on each of them over page tables from the same generator, and every
translation and fault cause is compared with the model. Spike runs with Svnapot, so it also
checks the 64 KiB pages and the reserved N encodings, and a hand-placed table checks that it
maps two 4 KiB pages of one 64 KiB region to their own frames. QEMU runs with Svnapot off and
leaves the 64 KiB pages out.

Only the shared TLB and the walker have unit testbenches. Every unit has a bound checker
module with concurrent assertions, and every simulation runs with them on and from random
initial state.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Scope
     - Expected values from
   * - ``dv/top`` (pyuvm, cocotb, cocotbext-axi)
     - ``bg_tlb_top`` in both builds, four port agents with random gaps and response
       backpressure, satp and fence drivers, a PTE memory on cocotbext-axi with fixed or random
       latency, SLVERR and DECERR words, held ARREADY, and in the random tests R beats of the
       two IDs out of order with RVALID gaps, Q-Channel controllers that answer one cycle after
       each device output or within its cycle
     - reference model ``dv/model/bg_model``
   * - ``dv/unit/stlb``
     - ``bg_stlb`` at 4 x 2, 32 x 4 and 128 x 4, compared every cycle, with walkers that hold
       each install on offer until it is written or a fence is accepted
     - cycle model of the shared TLB written from Bluegrass-TLB microarchitecture
   * - ``dv/unit/ptw``
     - ``bg_ptw`` and ``bg_axi_rd`` with one and two walkers and a random ``stlb_ready``, with
       the held leaf checked until its write or the fence acceptance
     - Sv39 walk model written from the privileged specification
   * - ``dv/model/test_model.py``
     - the reference model's own rules
     - hand-written tables and expected answers
   * - ``dv/qemu``
     - the reference model against Spike and QEMU
     - Spike and QEMU

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - translation and faults
     - ``PassthroughTest``, ``PteFaultTest`` (every PTE encoding), ``SlverrTest`` (each level),
       ``DecerrPointerTest`` (levels 2 and 1), ``GigapageAccessClearTest``,
       ``RandomTrafficTest`` (random tables and streams, backpressure, satp switches, Bare and
       M requests), ``HartLocalAsidTest``, ``SharedGlobalPageTest``,
       ``SharedGlobalWalkCacheTest``, ``AccessTypePortTest`` (reads and writes on both fetch
       ports and execute on both data ports, each through a walk, a shared-TLB hit and a
       micro-TLB hit with the hit latencies checked, then every access type on every port at
       random)
   * - latency and throughput
     - ``LatencyTest`` (micro-TLB and shared-TLB hits, walks at the 20-cycle memory, four
       ports at once, one hit per cycle per port)
   * - reset
     - ``FirstCycleAfterResetTest``, ``ResetMidTrafficTest``, ``FenceResetTest``,
       ``ResetHandshakeTest`` (resets of 1, 2 or 4 cycles while a read is in flight, an AR
       waits, an R beat is offered or a fence runs, with a request on every port, a fence from
       each hart and ``rsp_ready`` presented from the first reset cycle), ``ResetRandomTest``
       (random resets of 1 to 4 cycles aimed at outstanding AR and R transfers, fences, held
       responses and each Q-Channel state, with PTEs changed in reset and, in about a third of
       the resets, every handshake presented from the first reset cycle)
   * - ordering
     - ``ReplayBeforeDoneTest`` (a held response sent back by an ASID-only fence that does or
       does not cover it), ``GlobalPreemptTest`` (a global fence inside the other hart's
       ASID-only scan, both fences in one cycle, and a global fence from two cycles before to
       two cycles after the other hart's ASID-only or vaddr fence would be done on its own, with
       and without walks), ``LookupRotationTest`` (four shared-TLB hits in one cycle after
       reset, after each port is granted last and after random traffic)
   * - misses
     - ``WalkEndLookupTest``, ``WaitingInstallTest``, ``SharedProcessTest``,
       ``ReadyHeldFenceTest``, ``MicroTlbReplacementTest``, ``SharedTlbFillTest`` (see Miss
       tests)
   * - satp and merging
     - ``SatpChangeTest``, ``LastBeatJoinTest``, ``SatpRaceTest``, ``StaleSatpReplayTest``,
       ``SharedAsidRootsTest``, ``RootChangeFenceTest``, ``SatpSameCycleTest`` (both ports of
       a hart transferred one cycle before, in or after the first cycle of a new satp, between
       two Sv39 roots and to and from Bare, written by a cycle hook or by the test coroutine),
       ``SatpReturnTest`` (a held response of hart 1 under root A, withdrawn by a fence of
       hart 0 that covers nothing after hart 1 moved to root B of the same ASID and wrote
       root A back without a fence, alone or beside a read of the same page that walks from
       root B's cached pointers 0 to 6 cycles after that fence), ``CrossHartWalkCacheTest``
       (hart 0 runs root R1 and hart 1 root R2, both with ASID 0x33, and port 3 reads Q so
       that R2's pointers are cached for hart 1. Hart 1 writes R1's satp without a fence 10
       cycles after that answer, and 3 cycles later port 2 reads P from R2's cached pointer.
       Port 1 reads P 1 to 30 cycles later or after port 2's answer, then port 0 reads P, and
       both must get R1's frame. A second group reads P through port 3, with port 1 following
       0 to 6 cycles later)
   * - fences
     - ``FenceFormsTest``, ``FenceRandomTest``, ``FenceDirectedTest``, ``FenceDuringReadTest``,
       ``AsidFenceSparesGlobalTest``, ``FenceBackpressureTest``, ``WithdrawnResponseTest``,
       ``RefillRaceTest``, ``AcceptanceRefillTest``, ``AcceptanceHitTest``,
       ``QueuedInstallTest``, ``ReplayedFenceTest``, ``FencePairTest``, ``VaddrFenceTest``,
       ``FenceLatencyTest``, ``FenceStormTest``, ``ArreadyFenceTest`` (each form from each
       hart while a PTE read waits on ARREADY), ``ArreadyRandomTest``,
       ``SuperpageSetsFenceTest`` (a 64 KiB, 2 MiB or 1 GiB page cached in two sets, a vaddr
       fence naming a third set, lookups during the scan)
   * - walk cache
     - ``WalkCacheReuseTest``, ``NonLeafFenceTest``
   * - Q-Channel
     - ``QChannelIdleTest``, ``QChannelDenyTest``, ``QChannelHandshakeSweepTest``,
       ``QChannelWakeClearTest``, ``QActiveStoppedTest`` (clock stopped),
       ``QChannelResetTest``, ``QChannelEarliestTest``, ``QChannelSameCycleTest``,
       ``QChannelLeafWaitTest`` (QREQn falling from 6 cycles before to 14 after a leaf's R
       beat, alone, behind shared-TLB hits or next to a second walk's leaf, with the SRAM
       watched while stopped)
   * - activity
     - ``ActivityTest`` (the trace below)
   * - corner case: a fence arrives while a PTE read is in flight
     - ``FenceDuringReadTest`` (leaf and pointer reads, checked to be in flight at
       acceptance), ``FenceLatencyTest`` and ``ArreadyFenceTest`` (each level, each form),
       ``FenceDirectedTest``, ``FenceErrorBeatTest`` (fences from two cycles before to two
       after a SLVERR or DECERR beat, from either hart or both in one cycle, with a second
       walk in flight in the large build), ``FenceSatpLeafBeatTest``
   * - corner case: an ASID-only flush spares global entries
     - ``AsidFenceSparesGlobalTest`` (G on the leaf), ``FenceDirectedTest``,
       ``ReplayBeforeDoneTest``, ``GlobalPathAsidTest`` (G only on a level-2 or level-1
       pointer, walks that start from a cached pointer, ASIDs 1 and 0x8001, no PTE read after
       the fence from either TLB)
   * - corner case: a NAPOT PTE has a reserved encoding
     - ``PteFaultTest`` (one random PPN[3:0] per image, N on superpage leaves and a level-1
       pointer), ``SuperpageEncodingTest`` (all 16 PPN[3:0] values, N on leaves and pointers of
       levels 1 and 2, each misaligned PPN bit of 2 MiB and 1 GiB leaves, each reserved bit and
       PBMT value, read again by every request and seen at once when repaired without a fence)
   * - corner case: both harts miss one page while one changes satp
     - ``SatpChangeTest``, ``SatpRaceTest``, ``SharedProcessTest``, ``FenceSatpLeafBeatTest``
       (satp write and a covering fence each one cycle before, in or after the leaf's R beat,
       to another ASID, to Bare or to a new root of the same ASID)
   * - corner case: reset under traffic with walks outstanding
     - ``ResetMidTrafficTest`` (a read outstanding at each reset), ``FenceResetTest``,
       ``ResetHandshakeTest``, ``ResetRandomTest``

Every test runs on both builds with fixed seeds. The table in Design review maps each review
finding to its tests. ``RandomTrafficTest`` and ``FenceRandomTest`` take their seeds from the
environment variable ``BG_SEEDS`` (comma-separated) when it is set, and
``dv/tests/cases/regression.json`` lists the ten seeds of each that ``make coverage`` runs on
both builds. A fault planted in a scratch copy of the port, which checked every micro-TLB hit
on a fetch port as an execute, failed ``AccessTypePortTest`` on the small build with 28
mismatches against the model.

Macro-model builds
~~~~~~~~~~~~~~~~~~

The flow reads the RTL with ``BG_ASAP7`` defined. ``bg_sram_sp`` then tiles the shared TLB's
word from ``fakeram_32x46`` macros in the small build (8 slices) and ``fakeram7_128x64`` macros
in the large one (6 slices, the top one padded), and ``bg_clock_gate`` instantiates the
library's ICG cell. We build ``bg_tlb_top`` of both builds that way as well, with our own macro
models from ``rtl/asap7``, the ICG model from ``dv/gates`` and the bound checkers, and
``dv/top/test_asap7.py`` runs three tests on them in ``make test`` and ``make coverage``:

- ``LatencyTest`` needs each shared-TLB hit in 3 cycles, so a tiling whose read data never
  reaches the lookup fails it at the ports.
- ``SharedTlbFillTest`` reads back every way of every set as a 3-cycle hit with no walk, so a
  missing slice or a lost address bit fails it at the ports.
- ``RandomTrafficTest`` compares every translation with the reference model.

In all three, the shared TLB's checker compares every RAM read with the writes before it
(``a_read_matches_writes``). These builds are compiled without coverage, because they take
other branches of ``bg_sram_sp`` and ``bg_clock_gate`` than the builds that the coverage rows
count. The macro models have the macros' pins and a one-cycle read, and the flow keeps the
macros themselves as black boxes.

As deliberate test bugs, one-line faults were planted in scratch copies of each tiling branch
and of the ICG branch, and the three tests were run on the build that takes the branch. The
table counts them with the checkers bound and, for the faults caught, with the checkers left
out so that only the ports are watched.

.. list-table::
   :header-rows: 1

   * - Branch
     - Faults
     - Caught with checkers
     - Caught at the ports
     - Not caught
   * - ``fakeram7_128x64`` tiling (large)
     - 17, and one that did not build
     - 13
     - 13
     - 3 equivalent (slice width 46, pad of ones, inverted address), ``ce_in`` tied high
   * - ``fakeram_32x46`` tiling (small)
     - 18
     - 13
     - 13
     - 4 equivalent (the pad is zero bits wide), ``ce_in`` tied high
   * - ICG cell (both)
     - 8
     - 5
     - not run
     - ``SE`` tied to the enable (equivalent), ``ENA`` or ``SE`` tied high

Each fault caught with checkers fired ``a_read_matches_writes`` (the tilings) or the activity
and bound checkers (the clock gate). At the ports, most tiling faults only turn hits into walks,
which ``LatencyTest`` and ``SharedTlbFillTest`` see as latency and as PTE reads. A dropped
address bit and a missing slice, and in the small build an inverted macro clock, are seen at the
ports by ``SharedTlbFillTest`` alone. A ``ce_in`` tied high makes the macros read in idle cycles, and an ``ENA`` or ``SE`` tied
high keeps the walker's clock running. Both change power only, and no test sees them, because
``ActivityTest`` samples the enables ahead of the macros and the ICG cell.

Walk latency
~~~~~~~~~~~~

``LatencyTest`` gave these walk latencies on both builds with ``make test``, in cycles from the
presentation of the request, with the 20-cycle memory of the interface note. The test fails when
a request of the first two rows, or one of the first ``NUM_WALKERS`` responses of the last row,
takes more than 70 cycles. The later responses of the last row have no limit of their own
beyond the response bound.

.. list-table::
   :header-rows: 1

   * - Case
     - small
     - large
   * - uncontended
     - 66
     - 66
   * - four ports missing in one cycle, requests that find a walker or an equal walk
     - 66
     - 67
   * - four different pages missed in one cycle, each response
     - 66, 134, 181, 228
     - 66, 67, 114, 115

Reset and ordering checks
~~~~~~~~~~~~~~~~~~~~~~~~~

In every reset cycle, the first one included, the testbench checks that ``req_ready``,
``fence_ready``, ``rsp_valid``, ``fence_done``, ``m_axi_arvalid`` and ``m_axi_rready`` are low
and that nothing is transferred on any port. The PTE memory is reset with the block, either at
the first reset edge or when ``rst_n`` falls. Requests and fences presented in reset must be
accepted within five cycles after reset and answered from the page tables as changed in reset.

We measured the following on both builds with ``make test``.

.. list-table::
   :header-rows: 1

   * - Case
     - small
     - large
   * - four shared-TLB hits in one cycle, latency by service position
     - 3, 4, 5, 6
     - 3, 4, 5, 6
   * - global fence during an ASID-only scan, no walk, cycles to both ``fence_done``
     - 2
     - 2
   * - held response, uncovered fence, answered before ``fence_done``
     - 8 of 8
     - 8 of 8
   * - held response, covering fence, answered after ``fence_done``
     - 4 of 4
     - 4 of 4

Walk and lookup counters
~~~~~~~~~~~~~~~~~~~~~~~~

Every test in ``top_tests.py`` and ``miss_tests.py``, and ``ActivityTest``, also checks the
Misses rules of the interface note. The walk counter reads the AXI port, and the lookup counter
reads the lookup handshake inside ``bg_tlb_top`` (``lookup_bus.req_grant``,
``lookup_bus.req_vpn``).

- The reads of one ARID form a walk, from its first AR to the R beat that ends it (a leaf, a
  fault or an error). A read continues the walk when the last beat pointed to its table and no
  fence was accepted since the walk started.
- A walk is given the keys (4 KiB VPN and captured satp) of the requests outstanding at its
  start whose walk reads the same PTE addresses in the image at some time since reset. We take
  the cycle before its first ARVALID as its start.
- A walk fails when it starts while a walk of its key is in flight, or within 12 cycles of the
  last R beat of one that ended with a leaf cached for some hart, unless a fence was accepted
  or the block was reset in between. When the request may miss the written leaf, because its
  hart was under another satp at the leaf's R beat or has changed satp since the transfer, the
  window ends at the first shared-TLB write after that beat.
- A request whose hart has changed satp since its transfer joins only a walk that started at
  the root. Its own walk from the root therefore does not fail against a walk of its key
  that started from a walk-cache entry, whether that walk is in flight or its leaf waits.
- A walk that started from a walk-cache entry is shared only by the harts that the entry was
  cached for. The walk of a request of any other hart therefore does not fail against it,
  whether it is in flight or its leaf waits. We bound those harts by every hart whose live
  satp equalled the satp of a walk that read the pointer to the first table, in the cycle
  after that read's R beat. Reads on either ARID count from the last reset or global fence,
  or from the last ASID-only fence of the key's ASID when the reader walked from the root and
  no PTE on its path has G set. A walk whose pointer read was not seen is not excused at all.
  A read stops counting once a later pointer read under another walk-cache key (level, VPN
  bits down to that level, ASID or global) may have replaced the entry, which needs at least
  ``WC_ENTRIES`` other keys read since a reset, covering fence or Q-Channel wake last emptied
  them. A later walk from the same table shows that the entry survived, unless the pointer was
  read again before that walk. The bound is narrower than the real harts only when such a
  replacement was possible and did not happen, so a duplicate walk in that window can pass.
- A test that reuses an ASID for another root without a fence also lets a walk of a request
  start in a table of any root that its hart ran with that ASID, as long as the hart has kept
  the request's satp since the transfer.
- A walk that fits several keys (two 4 KiB pages of one gigapage, two ASIDs on one root) is
  never taken as the earlier walk, and it fails only when every one of its keys conflicts. A
  read that follows the pointer of a walk made stale by a fence opens a walk that is not
  checked.
- Each grant goes to the oldest request of its port that is not on the response port, and its
  VPN must match. A request fails with more than 2 lookups between two fence acceptances (a
  lookup in an acceptance cycle counts in the interval that this acceptance ends), more than 6
  for one translation (a translation begins at the transfer and again after a shown, untaken
  response is withdrawn), or more than 6 in all when its port held ``rsp_ready`` high from the
  transfer to the response.
- A request queued behind a head on the response port can be translated and sent back by a
  fence without any sign at the ports. Its translation count starts again at every acceptance
  in that state, so only the interval limit applies to it there.

Miss tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``WalkEndLookupTest``
     - Both harts run one satp. One port walks a page and each other port looks it up so that
       the lookup is answered 0 to 12 cycles after the leaf's R beat, without and with a fence
       accepted in that cycle (every form, either hart). Where the leaf's install holds the SRAM
       in the planned cycle, a hit from the fourth port one cycle earlier keeps the install
       waiting.
     - Responses against the model. Without a fence, one walk and one lookup per request. With
       a fence, at most one walk on each side of it. Every offset is reached.
   * - ``WaitingInstallTest``
     - Three ports stream shared-TLB hits over more pages than a micro-TLB holds. One of them
       walks a new page, and the fourth port looks it up from 2 cycles before to 14 cycles after
       the leaf's R beat.
     - One walk and one lookup per request. Each port has a lookup answered while the leaf
       waited 8 or more cycles for its write.
   * - ``SharedProcessTest``
     - Both harts run one satp and touch one page, the second 0 to 30 cycles after the first
       response, for every pairing of one hart's port with the other's. Then hart 1 takes the
       satp 5 cycles before, in, or 1 cycle after the cycle of the leaf's R beat.
     - One walk and one lookup each, and a shared-TLB hit in 3 cycles once the leaf is written.
       A hart that takes the satp after the leaf's R beat walks the page again.
   * - ``ReadyHeldFenceTest``
     - Random misses under frequent fences from both harts, with ``rsp_ready`` always high.
     - At most 6 lookups in all for every request.
   * - ``MicroTlbReplacementTest``
     - For one port, 15 touch orders (7 fixed, 8 from a fixed seed): fill the micro-TLB by
       walks, hit some entries, miss new pages, then request every page again.
     - Each latency (1 for a micro-TLB hit, 3 for a shared-TLB hit) against a separate tree-PLRU
       model, and each page walked once per order.
   * - ``SharedTlbFillTest``
     - One satp over hand-built tables with exactly ``STLB_WAYS`` non-global 4 KiB pages in
       every shared-TLB set, with random tags, frames and permissions. Every page is walked once
       through one of the four ports, then looked up from another port, one lookup per cycle.
     - Each leaf PTE read exactly once during the fill. Every lookup a shared-TLB hit in 3
       cycles with no PTE read, which the ports alone show.

Formal proofs
-------------

Every SymbiYosys job in ``dv/formal`` has a make target of its own (``formal-port`` and so
on), which fails unless sby leaves a PASS result. An undecided or timed-out proof fails.
``make formal`` runs every job but seven in CI, and ``make formal-extra`` runs those seven
(the six named below the table and the IOMMU's ``iommu_read_order_deep``). Each job proves the immediate assertions under ``FORMAL`` in the bound
checkers of its units, and every one of those properties is also a concurrent assertion that
Verilator checks in every simulation. Unit jobs wrap the unit in a harness (``bg_*_formal``)
whose assumptions hold its neighbours to their documented interface rules, and the top-level
jobs run ``bg_tlb_top`` at reduced sizes.

The properties fall into four groups:

- Fence order. A ghost tag is set on every micro-TLB entry, shared-TLB way, walk-cache entry,
  queued translation and walk that a read before a fence's acceptance fed, and only its
  invalidation clears it. No tagged entry may hit, and no tagged translation may be delivered,
  installed or answered once the fence is done.
- No multi-hit. No two valid entries of a micro-TLB, of one shared-TLB set (the whole set, on
  every SRAM read, and every set in every cycle) or of one walk-cache level overlap.
- Nothing lost or duplicated. Responses leave each port in acceptance order, one per request.
  A slot is attached to at most one walk, a started walk carries its own slot, and every
  install offered by a walker is written once or dropped at a fence acceptance or wake clear.
  One read is outstanding per AXI ID, and every R beat matches a waiting walker.
- Progress. Every fence is done within the bound for its form in the interface note, counted
  from presentation or from the last walk's end.
- Response bound. Every request is answered within the bound of the interface note, proved in
  pieces by the ``*_bound`` jobs and added up below.

.. list-table::
   :header-rows: 1

   * - Job
     - Units
     - Configuration
     - Properties
     - Mode and engine
     - Depth
     - Result and time
   * - ``port``
     - ``bg_port`` with ``bg_utlb``
     - 4 micro-TLB entries, queue of 2
     - fence order (micro-TLB and queue), no multi-hit, response order and count
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 17 s
   * - ``stlb``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - fence order, whole-set no multi-hit on every read, each install held by its walker
       until it is written or dropped, and written within 11 cycles of its first offer
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 77 s
   * - ``stlb_walkers``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 2 walkers
     - as ``stlb``
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 110 s
   * - ``walk_cache``
     - ``bg_walk_cache``
     - 4 entries, 2 install ports
     - no multi-hit per level, fence order, installs
     - prove, smtbmc yices
     - unbounded (k-induction, k = 6)
     - PASS, 3 s
   * - ``ptw``
     - 2 x ``bg_ptw``, ``bg_walk_cache``, ``bg_axi_rd``
     - 2 walkers, 4 walk-cache entries
     - fence order (walks and entries), installs held until taken, the leaf of a finished
       walk held for the miss tracker until its write, one read per ID, R matching
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 12 s
   * - ``miss_tracker``
     - ``bg_miss_tracker``
     - 2 walkers, shared TLB and ports abstract
     - slot attachment, one fill per grant, a started walk carries its slot, no second walk
       for one key (apart from the walk of a slot whose hart is outside the first walk's start
       entry, or the root walk of a slot whose hart left its satp), no cached translation for
       such a slot, no join or take outside the start entry's harts, a result taken only when
       ready
     - prove, abc pdr
     - unbounded
     - PASS, 8 s
   * - ``miss_tracker_lookups``
     - ``bg_miss_tracker``
     - 2 walkers, shared TLB and ports abstract
     - two lookups per request, the ``miss_tracker`` properties, and the lookup lemmas of the
       harness
     - prove, smtbmc yices
     - unbounded (k-induction, k = 2)
     - PASS, 5 s
   * - ``miss_tracker_tied``
     - ``bg_miss_tracker`` with ``WALKER_PER_HART``
     - 2 walkers tied to the harts, shared TLB and ports abstract
     - the ``miss_tracker`` properties, two lookups per request, and the tie: a slot of hart
       ``d`` starts walks only on walker ``d``, never while walker ``d`` is busy, and records
       walker ``d`` as its own
     - prove, abc pdr
     - unbounded
     - PASS, 15 s
   * - ``progress``
     - ``bg_tlb_top``
     - 2 micro-TLB entries, 2 sets x 2 ways, 2 walk-cache entries, 1 walker, R within 2
       cycles, ARREADY and response ready high, QREQn high
     - fence bounds, every walk-side checker
     - bmc, abc bmc3
     - 32 cycles
     - PASS, 1,162 s
   * - ``progress_two_walkers``
     - ``bg_tlb_top``
     - as ``progress`` with 2 walkers
     - as ``progress``
     - bmc, abc bmc3
     - 26 cycles
     - PASS, 799 s
   * - ``progress_repeat``
     - ``bg_tlb_top``
     - as ``progress``
     - covers of a lookup that takes a walk's result in the cycle the walk ends and while the
       leaf waits for its write, with the ``progress`` assertions checked on the way
     - cover, smtbmc yices
     - 18 cycles
     - PASS, 105 s, reached at steps 10 and 11
   * - ``progress_reach``
     - ``bg_tlb_top``
     - as ``progress``, with reset only in the first cycle
     - covers of a response after a three-level walk on each port and on two ports, a fence
       from each hart that waits for a stale walk, and at or after step 24 a response from a
       walk, a response after a three-level walk and a fence that waited for a stale walk,
       with the ``progress`` assertions checked on the way
     - cover, smtbmc yices
     - 32 cycles
     - PASS, 6,667 s, all 10 reached: fences at step 12, walk responses at step 15, the
       three late covers at step 24
   * - ``ptw_bound``
     - ``bg_ptw``, ``bg_walk_cache``, ``bg_axi_rd``
     - 1 walker, 4 walk-cache entries
     - walk and release bounds, and the ``ptw`` properties except the walk cache's
     - prove, abc pdr
     - unbounded
     - PASS, 32 s
   * - ``stlb_bound_fence``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - fence bound
     - prove, abc pdr
     - unbounded
     - PASS, 37 s
   * - ``stlb_bound_install``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - install bound
     - prove, abc pdr
     - unbounded
     - PASS, 21 s
   * - ``stlb_bound_grant01``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - grant bounds of ports 0 and 1
     - prove, abc pdr
     - unbounded
     - PASS, 100 s
   * - ``stlb_bound_grant23``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - grant bounds of ports 2 and 3
     - prove, abc pdr
     - unbounded
     - PASS, 88 s
   * - ``miss_tracker_bound``
     - ``bg_miss_tracker``
     - 1 walker, shared TLB and ports abstract
     - stage bounds of each slot, two lookups per request, and the ``miss_tracker``
       properties
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 8 s
   * - ``port_bound``
     - ``bg_port`` with ``bg_utlb``
     - 4 micro-TLB entries, queue of 2
     - response bound for a given fill bound
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 4 s
   * - ``ptw_bound_walkers``
     - ``bg_ptw``, ``bg_walk_cache``, ``bg_axi_rd``
     - 2 walkers, 4 walk-cache entries
     - as ``ptw_bound``
     - prove, abc pdr
     - unbounded
     - PASS, 87 s
   * - ``stlb_bound_walkers``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 2 walkers
     - as the four ``stlb_bound_*`` jobs together
     - prove, abc pdr
     - unbounded
     - PASS, 3,986 s
   * - ``miss_tracker_bound_walkers``
     - ``bg_miss_tracker``
     - 2 walkers, shared TLB and ports abstract
     - as ``miss_tracker_bound``
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 15 s
   * - ``miss_tracker_bound_tied``
     - ``bg_miss_tracker`` with ``WALKER_PER_HART``
     - 2 walkers tied to the harts, shared TLB and ports abstract
     - as ``miss_tracker_bound``, counted per hart's walker
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 6 s
   * - ``port_bound_walkers``
     - ``bg_port`` with ``bg_utlb``
     - 4 micro-TLB entries, queue of 2
     - response bound for the two-walker fill bound
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 3 s

``make formal`` runs every job but ``progress``, ``progress_two_walkers``, ``progress_repeat``,
``progress_reach``, ``stlb_walkers`` and ``stlb_bound_walkers``, which take most of the proof
time and run with ``make formal-extra`` outside CI. Every invariant keeps a proof in ``make
formal``: fence order in ``port``, ``stlb``, ``ptw`` and ``walk_cache``, no multi-hit in
``port``, ``stlb`` and ``walk_cache``, and the response bound in ``miss_tracker`` and the
``*_bound`` jobs. The response bound with two walkers also rests on ``stlb_walkers`` and
``stlb_bound_walkers``, which run outside CI.

The shared-TLB bounds were proved by one job, ``stlb_bound``, which took 436 s on its own at a
load average of 1 to 14 and ended last in the formal stage of CI. We split it into four jobs that
keep its harness, sizes, limits and assumed ``stlb`` properties, and each job proves one group of
its six assertions and removes the others (it does not assume them). On the same machine, two
jobs at a time at a load average of about 14, they took 37 s (``stlb_bound_fence``), 21 s
(``stlb_bound_install``), 100 s (``stlb_bound_grant01``) and 88 s (``stlb_bound_grant23``).
The grant bounds of all four ports in one job took 248 s. Below, ``stlb_bound`` stands for the
four jobs together.

The times above were taken one job at a time, or two at a time, with ``make formal-<job>`` on
a machine with a load average of 15 to 23 on 8 cores. The ``stlb`` and ``miss_tracker_bound``
times were taken again on the current RTL, the two jobs side by side at a load average of
about 9. While the jobs were written, one-line faults were planted in scratch copies of each
unit and run against its job. Each gave a counterexample, apart from a removed overlap
invalidation in the shared TLB, which left the ``stlb`` job undecided at depth 8 and so still
failed it. A planted fault that gave the held leaf the R data's fault and leaf failed ``ptw``
at step 4. With the install write bound set to 10 cycles, a BMC run of the ``stlb_walkers``
harness (depth 14) gave a counterexample at step 12, so 11 cycles is exact for two walkers.
The install write bound counts from the first offer and is held while a fence runs in the
shared TLB, which never happens in the block because no walk starts while a fence runs.

Response bound
~~~~~~~~~~~~~~

At the ``progress`` sizes (one walker, 2 shared-TLB sets, each R beat within 2 cycles of its AR)
the response bound of the interface note is 652 cycles, which no BMC reaches. We therefore bound
each unit's own step. Every unit job assumes that its neighbours finish their steps within a
fixed number of cycles and proves the limit on its own step. An assumption in one job uses the
same counter as the assertion that proves it in another job, with the same limit or a looser
one, and every count restarts at a fence acceptance. The jobs run with ARREADY high, R within 2
cycles, responses taken at once and fences free apart from the ordering engine's ready rule. A
wait of n cycles below includes the cycle in which it ends.

.. list-table::
   :header-rows: 1

   * - Job
     - Assumes
     - Proves
   * - ``ptw_bound``
     - R within 2 cycles of AR, an offered install is written within 15 cycles
     - a walk waits at most 9 cycles for its leaf, and the walker stays busy at most 15 cycles
       after the leaf or after the last acceptance
   * - ``stlb_bound``
     - a walk stays stale at most 16 cycles after the last acceptance
     - a lookup request waits at most 11 cycles for its grant, an offered install is written
       within 15 cycles, and fences run at most 19 cycles after the last acceptance
   * - ``miss_tracker_bound``
     - the bounds proved by the two jobs above
     - for each port's oldest pending entry: at most 13 cycles before it is queued for a
       walker, attached or filled, at most 3 walk starts and 52 cycles with the walker free and
       no fence running while queued, at most 9 cycles attached
   * - ``port_bound``
     - the oldest pending entry waits at most 189 cycles for its fill, counted from the cycle
       it became the oldest pending one or after the last acceptance
     - the response is transferred at most 568 cycles after the request

The walker holds its leaf until the shared TLB writes it, and the write is the install
handshake, so the walker's release bound is the install bound. The stale assumption of
``stlb_bound`` (16 cycles) is looser than the 15 cycles that ``ptw_bound`` proves, which keeps
the chain sound. ``port_bound`` and ``stlb_bound`` take the assertions that the ``port`` and
``stlb`` jobs prove at the same sizes as assumptions, and prove only their own bounds.
``ptw_bound`` also proves that a walker delivers its leaf only in the phase that the
miss-tracker harness calls walking, so the walker phases of the two harnesses match. The
walker job and the shared-TLB job depend on each other (stale walks, installs). Each of those
assumptions constrains a signal that the other unit drives from its registers and the
acceptance, so the usual induction over cycles closes the loop.

A lookup that misses while a walk with an equal key ends, or while that walk's leaf waits for
its write, takes the walk's result. A waiting slot retries only when a walker is kept free for
it and no walk has its key, so its second lookup starts, joins or takes a walk. The
miss-tracker harness therefore restricts no lookup, and the response bound at the ``progress``
sizes with one walker is proved whole. ``miss_tracker_bound`` also proves three properties of
the miss-tracker checker:

- A request is granted at most two lookups between two fence acceptances. A grant in an
  acceptance cycle counts towards the interval that the acceptance ends.
- No walk starts whose key (VPN and satp) equals the record of a walk in flight, ending in
  this cycle or held for its write.
- A result is taken only from a walker whose result is ready.

The ``miss_tracker`` job (two walkers) proves the last two. abc pdr did not settle the first
at two walkers within 15 minutes, so that job leaves it out, and ``miss_tracker_lookups`` proves
it at two walkers by k-induction, with no bound assumed of the neighbours. Its lemmas are
proved in the same job and hold for any number of walkers. The main one says that a slot that
retries has fewer slots queued ahead of it than walkers free, and sees no fence running, so
its second lookup starts, joins or takes a walk. A fault planted in a scratch copy of the miss
tracker, which let a waiting slot retry without a walker kept for it, gave a counterexample to
the two-lookup property in a BMC of the same harness at step 10.

With the walkers tied to the harts, abc pdr settles the two-lookup limit as well, so
``miss_tracker_tied`` keeps it. Three faults planted in scratch copies of the tied miss tracker
each failed that job: a start on the first free walker, a start allowed by the free count of
both walkers, and the first free walker recorded as the slot's own.

The miss-tracker stages add up to the fill bound. A queued slot waits in cycles with the walker
free and no fence running (at most 52), cycles with a fence running (at most 19 after the last
acceptance) and cycles with the walker busy. At most 4 walks occupy the walker in that time,
the one in flight when the slot was queued and 3 starts, each at most 9 + 15 = 24 cycles from
start to release. The fill therefore comes within 13 + 52 + 19 + 4 x 24 + 9 = 189 cycles,
which is the fill window of ``port_bound``. A pending entry is replayed by at most two fences,
so the port gets three windows and answers within 3 x 188 + 4 = 568 cycles. This is inside the
652 cycles of the interface note.

The interface note gives the same 652 cycles for two walkers at the ``progress`` sizes. The
``*_bound_walkers`` jobs run the same harnesses with two walkers and the limits below, each
assumption again equal to or looser than the assertion that proves it. ``stlb_bound_walkers``
takes the assertions that ``stlb_walkers`` proves at the same sizes as assumptions.

.. list-table::
   :header-rows: 1

   * - Job
     - Assumes
     - Proves
   * - ``ptw_bound_walkers``
     - R within 2 cycles of AR, an offered install is written within 17 cycles
     - a walk waits at most 10 cycles for its leaf, and a walker stays busy at most 17 cycles
       after the leaf or after the last acceptance
   * - ``stlb_bound_walkers``
     - a walk stays stale at most 18 cycles after the last acceptance
     - a lookup request waits at most 13 cycles for its grant, an offered install is written
       within 17 cycles, and fences run at most 21 cycles after the last acceptance
   * - ``miss_tracker_bound_walkers``
     - the bounds proved by the two jobs above
     - for each port's oldest pending entry: at most 15 cycles before it is queued for a
       walker, attached or filled, at most 4 walk starts in cycles where it waits in
       ``SLOT_WAIT`` and 60 cycles with a walker free and no fence running while queued, at
       most 10 cycles attached
   * - ``port_bound_walkers``
     - the oldest pending entry waits at most 187 cycles for its fill
     - the response is transferred at most 562 cycles after the request

With two walkers a slot that is not the oldest can retry, and a slot that is not queued can
start a walk while the oldest retries, so the queued stage is counted differently. The job
proves that a retrying slot has a free walker kept for it, so every cycle of a queued slot with
no walker free falls while it waits in ``SLOT_WAIT``. In such a cycle both walkers are busy
with walks that were in flight when the slot was queued (at most 2) or that started while it
waited (at most 4), each at most 10 + 17 = 27 cycles from start to release, so there are at
most 6 x 27 / 2 = 81 such cycles. The fill therefore comes within
15 + 60 + 21 + 81 + 10 = 187 cycles, and the port answers within 3 x 186 + 4 = 562 cycles,
inside the 652 cycles of the interface note.

The IOMMU runs the miss tracker with ``WALKER_PER_HART``, in which walker d serves only the
two ports of hart d. A queued slot then waits only behind queued slots of its own hart and only
for its own walker, and it can still join or take a walk on the other walker.
``miss_tracker_bound_tied`` runs the miss-tracker harness in that mode with the neighbour
bounds of the two-walker jobs, and the harness counts, per slot, the cycles with its own walker
free and no fence running and the starts on its own walker. It proves at most 15 cycles fresh,
at most 1 start and 30 cycles with the own walker free while queued, and at most 10 cycles
attached. The own walker is busy with at most 2 walks in that time (the one in flight when the
slot was queued and 1 start), each at most 10 + 17 = 27 cycles, so the fill comes within
15 + 30 + 21 + 2 x 27 + 10 = 130 cycles. This is inside the 187-cycle fill window that
``port_bound_walkers`` assumes, so its 562 cycles hold in the tied mode too. The walker and
shared-TLB jobs start walks and offer installs on any walker freely, so ``ptw_bound_walkers``
and ``stlb_bound_walkers`` cover every allocation, the tied one included, and need no tied
variant. A fault planted in a scratch copy of the tied miss tracker, which let queued slots of
the other hart hold a slot back, failed a lemma of the job at step 6 (BMC, abc bmc3).

We checked how tight the limits are:

- The walk bound is exact. With 8 cycles ``ptw_bound`` fails at step 10. At two walkers it is
  10 cycles, and with 9 cycles ``ptw_bound_walkers`` fails at step 34.
- The release bound is exact for the install bound used. With 14 cycles it fails at step 18,
  and at two walkers with 16 cycles it fails at step 27.
- The first miss-tracker stage is exact for the grant bound. It is 2 cycles longer than the
  grant wait, and one cycle less failed at step 11 (checked at a grant wait of 8 cycles). At
  two walkers and a grant wait of 13 cycles, one cycle less than 15 failed at step 16 (abc
  bmc3).
- The port bound is exact. With a fill window of 6 cycles the port harness proves a response
  bound of 19 cycles, and a bound of 18 fails in the base case at step 21.
- The shared-TLB limits are not tight. A BMC found no counterexample to an install written
  within 10 cycles, but abc pdr did not settle the shorter limits within 15 minutes, so the sum
  above uses the proved ones.

What the proofs leave out:

- The response bound is proved only by adding up unit proofs, at the ``progress`` sizes with
  one and two walkers, and with the fixed memory, ARREADY and response-ready behaviour above.
  The count of cycles with no walker free at two walkers is an argument over proved limits,
  as is the count of walks at one walker. The build sizes and slower subordinates remain
  checked in simulation only (see Simulation twins).
- ``progress`` is bounded at 32 cycles. ``progress_reach`` shows under the ``progress``
  assumptions, with reset also held off after the first cycle, that its assertions meet real
  traffic up to step 24. A fence from each hart that was accepted while a PTE read was on the
  bus completes at step 12, two cycles after that read returned. A response after a
  three-level walk is reached at step 15 on every port, and ports 2 and 3 get it from one
  merged walk in one trace. At step 24 a port gets a response from a walk, a port gets a
  response after a three-level walk, and a fence accepted during a PTE read of a second walk
  completes. No trace asserts reset after the first cycle. The late covers only ask for the
  event at or after step 24, so a trace can leave the block idle for its first cycles.
  Covers beyond step 24 were not run. ``make formal-progress_reach`` took 6,667 s on one core
  at a load average of 2 to 19 on 8 cores.
- ``ptw_bound`` leaves out the walk-cache checker assertions, which abc pdr did not settle at
  one walker within 10 minutes. They do not enter the bound, and the ``ptw`` and
  ``walk_cache`` jobs prove them at their own sizes.
- The vaddr fences are checked against the upper bound of 2 x sets + 4 cycles, not against
  the exact count of flagged sets.
- The unit proofs take their neighbours' outputs as fresh under the neighbours' interface
  rules (a fill outside an acceptance cycle, an install held until its write or an
  acceptance). Those rules are asserted in the neighbours' own checkers, and no proof joins
  the units.
- The port proof runs with 4 micro-TLB entries. With 8 entries the job did not finish in 10
  minutes, and abc pdr had no result when it was stopped after 15 minutes. At depth 12 the
  k-induction base case passed after 166 s, and the induction step was still open when it was
  stopped at 900 s.
- The walker jobs replace ``bg_clock_gate`` by a free-running stand-in, because sby cannot
  take a gated clock. The same jobs prove that the walker's state only changes while its gate
  is open.

Simulation twins
~~~~~~~~~~~~~~~~

Every property of the ``*_bound`` jobs has a concurrent twin in ``bg_bound_checker``, which is
bound into the top level, so every top-level test checks it. The jobs' neighbour assumptions do
not hold in simulation, so each twin counts only the cycles that its job counts, and its limit
is the job's limit plus what a second walker can add.

- A walker's cycles leave out an AR that waits behind the other walker or ARREADY, and a read
  after its first 2 cycles except its R cycle. A first AR that is not taken in the start cycle
  also leaves out the cycle in which it is taken.
- Shared-TLB and first-stage waits leave out cycles in which a fence scan takes the SRAM.
  Fence waits leave out cycles with a scan step pending or a stale walk.
- A second walker's urgent install can take 2 more SRAM cycles ahead of a lookup or of the
  other walker's install, so those limits grow by 2 x (``NUM_WALKERS`` - 1).
- The head request of a port ages from the cycle it becomes the head. Cycles with the
  response refused, and fill waits past the 189-cycle window, are left out. A fence that
  withdraws a refused response starts the head's age again, because the proof takes every
  response at once and never sees a withdrawal.
- The queued stage has its own pair of twins for each job. The one-walker pair runs in the
  small build and counts every walk start while the slot is queued, as ``miss_tracker_bound``
  does. The two-walker pair runs in the large build and counts only the starts in cycles where
  the slot waits in ``SLOT_WAIT``, as ``miss_tracker_bound_walkers`` does. No twin follows the
  queued stage at more than two walkers.
- The number of walk starts does not depend on timing, so the start limits are the jobs' own.
  Both jobs prove that the free cycles of a queued slot fall in at most four retry rounds, one
  for each port. A round is the grant wait of ``a_grant_bound`` and the ``SLOT_WAIT`` and
  ``SLOT_LOOKUP`` cycles, 13 + 2 x (``NUM_WALKERS`` - 1) cycles, so the limit is 52 cycles with
  one walker and 60 with two. A counted cycle has no fence running, so it never holds the scan
  cycles that the grant twin leaves out. The build sizes therefore add nothing to the jobs'
  limits.

.. list-table::
   :header-rows: 1

   * - Twin
     - Job property
     - Limit
   * - ``a_walking_busy``, ``a_walking_live``, ``a_done_walking``
     - walker phases of ``ptw_bound``
     - none
   * - ``a_walk_bound``
     - walk to leaf
     - 9 cycles
   * - ``a_release_bound``
     - walker release
     - 15 + 2 x (``NUM_WALKERS`` - 1) cycles
   * - ``a_grant_bound``
     - lookup grant
     - 11 + 2 x (``NUM_WALKERS`` - 1) cycles
   * - ``a_install_bound``
     - install write
     - 15 + 2 x (``NUM_WALKERS`` - 1) cycles
   * - ``a_fence_bound``
     - fences after the last acceptance
     - 19 cycles
   * - ``a_fresh_bound``
     - first miss-tracker stage
     - 13 + 2 x (``NUM_WALKERS`` - 1) cycles
   * - ``a_attached_bound``
     - attached stage
     - 9 cycles
   * - ``a_queue_starts_bound``, ``a_free_total_bound``
     - queued stage of ``miss_tracker_bound``, small build only
     - 3 starts, 52 cycles
   * - ``a_wait_starts_bound``, ``a_walkers_free_total_bound``
     - queued stage of ``miss_tracker_bound_walkers``, large build only
     - 4 starts in ``SLOT_WAIT`` cycles, 60 cycles
   * - ``a_response_held``, ``a_request_room``, ``a_response_bound``
     - ``port_bound``
     - 568 cycles for the head request

Each twin fired on at least one fault planted in a scratch copy of the RTL and run against
``RandomTrafficTest``, ``FenceRandomTest`` or ``FenceDirectedTest`` on the small build. A frozen
lookup arbiter pointer and an install age limit of 15 cycles fired no twin and failed no test,
because they only cost cycles within the limits.

The two-walker queued-stage twins were checked the same way on the large build:

- A waiting slot that retries only when one more walker is free than there are slots ahead of
  it fired ``a_walkers_free_total_bound`` in ``RandomTrafficTest`` and ``FenceRandomTest``.
- Port 0 left out of the other slots' queue count while it waits in ``SLOT_WAIT``, with its
  retry held back while another slot is queued, requests a lookup or is in ``SLOT_LOOKUP``,
  fired ``a_wait_starts_bound`` in the same two tests. ``FenceDirectedTest`` passed with it.
- A reversed queue order was caught first by the miss-tracker checker's limit of two lookups
  per request, in both random tests, so it did not reach the twins.

Activity trace
--------------

``ActivityTest`` measures the read fraction of the shared TLB and walk cache on a fixed
two-hart trace, and then checks that nothing toggles while the block is idle. The settings
are in ``dv/tests/cases/activity.json``, and ``dv/tests/cases/activity_trace.py`` builds the
page tables and the four request streams from them. The trace was written down here before
its first run against the design, and it is not tuned to the results.

Both harts run at once, each in its own user process. The two processes share one virtual
layout and map it to different frames, as two copies of one program would. The page tables
follow a rich OS:

- User pages are non-global and carry the process's ASID. The kernel's level-1 table is
  linked from both roots, and every kernel leaf is global.
- Non-leaf PTEs carry V only. Every leaf has A set, and every writable leaf has D set.

Each fetch port sends one U-mode execute request per 16-byte fetch block. It runs an inner
loop that calls a function in a second text page, inside an outer loop. Each data port makes
U-mode loads and stores as it walks its own array, first storing and then loading every
element, so consecutive accesses advance by one element. It touches its stack at a fixed
element interval, and at a longer interval it runs a timer-tick handler in the kernel. The
handler makes S-mode accesses with SUM and MXR clear. It loads and stores a word in the shared
kernel data page and in its hart's per-CPU page (kernel data page 1 for hart 0, page 2 for
hart 1), then loads a word from the first kernel image page.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ASIDs
     - 1 for hart 0, 2 for hart 1
   * - user text
     - 8 pages of 4 KiB from 0x10000, R X U
   * - array
     - 256 KiB from 0x408000 (64 pages of 4 KiB), R W U
   * - stack
     - 2 pages of 4 KiB from 0x3F_FFFF_E000, R W U
   * - kernel image
     - 8 global pages of 2 MiB from 0x7F_8000_0000, R X
   * - kernel data
     - 16 global pages of 4 KiB from 0x7F_8100_0000, R W, page 0 shared by both harts
   * - inner loop
     - 4 blocks from 0x10400, a call to 3 blocks from 0x13800, then 2 blocks from 0x10440
   * - outer loop
     - 2 blocks from 0x10380 before every 64th inner iteration
   * - loop count
     - 8,192 inner iterations per fetch port
   * - array passes
     - 2 with 8-byte elements, stores in the first and loads in the second
   * - stack accesses
     - after every 256 elements a store and a load of one word, stepping through a
       256-byte frame at the top of the upper stack page
   * - timer ticks
     - after every 4,096 elements, five accesses as described above
   * - request gaps
     - in every cycle a port without a request waiting presents none with probability 0.25
   * - response backpressure
     - ``rsp_ready`` is high in a cycle with probability 0.8
   * - memory
     - every R beat 20 cycles after its AR transfer, in order
   * - seed
     - 61 for the page-frame placement and the gap and ready draws

The reference model checks every response of the trace, and any fault fails the test,
because every access of the trace is permitted.

We count from the testbench side, without counters in the design. A translation is a response
transferred on any port between the first request of the trace and the end of the drain. Over
the same span the testbench samples, in every cycle, the enable and write enable of the
shared-TLB SRAM wrapper (``u_stlb.u_sram``) and the walk-cache probe valid
(``wc_probe_bus``). The attribution is deliberately pessimistic:

- Every cycle with the SRAM enabled and write enable low counts as one translation that read
  the shared TLB, whether the read served a lookup, the read half of an install or a fence
  scan.
- Every cycle with the probe valid counts as one more translation, even though the same
  translation was already counted for its SRAM read one cycle before.

The read fraction is the sum of the two counts divided by the number of translations, and
the test fails above 0.15. The test also reports, without a limit, the SRAM writes, the
lookup grants of each port (``lookup_bus.req_grant``), the walker clock-enable cycles, the AR
transfers, and the leaf PTE reads of each region of the trace, with the reads of a PTE that
was already read counted apart.

After the drain the test waits 20 cycles for the last install to finish and then holds every
request and fence port idle for 1,000 cycles. It then lowers ``qreq_n``, and once the block
has accepted, keeps it in Q_STOPPED with the clock running for another 1,000 cycles before
it raises ``qreq_n`` and waits for the exit. From the start of the idle window until
``qaccept_n`` is high again, none of these signals may be high in any cycle:

- the SRAM enable and write enable,
- the clock-gate enable of every walker (``g_walker[i].u_ptw.u_clock_gate``),
- the walk-cache probe valid and the walk-cache install valid of every walker
  (``install_bus[i].wc_valid``),
- ``m_axi_arvalid``.

Every one of these signals must also have been high at least once during the trace, which shows
that the testbench samples live nets. Each port then sends the first 16 requests of its stream
again, which checks that the block translates after the exit. These are not counted in the read
fraction.

``make test`` gave these figures on the current RTL, and both builds passed every idle check.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Small
     - Large
   * - translations
     - none
     - 280,224
     - 280,224
   * - SRAM read cycles
     - none
     - 551
     - 469
   * - walk-cache probe cycles
     - none
     - 157
     - 140
   * - read fraction
     - at most 0.15
     - 0.0025
     - 0.0022
   * - cycles with a watched signal high, idle to exit
     - 0
     - 0
     - 0

The first runs of the trace showed the leaf PTEs of the two kernel pages that both harts use
read again on 30 of the 32 timer ticks in the small build and 26 in the large one. An install
of a global page by one hart invalidated the other hart's copy, because the identical-install
compare included the ASID field. The compare now ignores the ASID of two global entries (see
Match rule in Bluegrass-TLB microarchitecture), and each of those leaves is read once by each
hart. The remaining repeated reads are all in the small build, whose shared TLB holds 128
entries, fewer than the two harts' arrays alone. Nine array pages of hart 0 and 6 of hart 1 are
read again in the second pass, and hart 0's upper stack page and its per-CPU page are each read
once more.

Coverage
--------

``make coverage`` is the test run that CI counts and the coverage measurement in one pass. It
runs the whole pytest suite with every Verilator model but the macro-model builds built with
line and user coverage (``--coverage-line --coverage-user``), with assertions on and from random
initial state as in ``make test``, and adds the random regression: ``RandomTrafficTest`` and ``FenceRandomTest``
on both builds, one simulation per seed listed in ``dv/tests/cases/regression.json``
(``dv/top/regression_random.py``, which ``make test`` does not collect). The items are spread
over ``JOBS`` pytest-xdist workers, by default the number of cores that ``nproc`` reports. The
JUnit file goes to ``build/coverage/results.xml``. ``make test`` stays as the developers' run
without coverage builds.

Every simulation writes its data file into its own run folder under ``build/cov``, and the
folder decides which rows of the report the file feeds.

.. list-table::
   :header-rows: 1

   * - Row
     - RTL counted
     - Runs
     - Target
   * - small
     - ``rtl/*.sv``
     - top-level tests of the small build, the 32 x 4 shared-TLB and one-walker unit
       configurations
     - 90 %
   * - large
     - ``rtl/*.sv``
     - top-level tests of the large build, the 128 x 4 shared-TLB and two-walker unit
       configurations
     - 90 %
   * - merged
     - ``rtl/*.sv``
     - both of the above and the 4 x 2 shared TLB
     - 90 %
   * - iommu
     - ``rtl/iommu/*.sv``
     - every IOMMU top-level test, and the unit testbenches of the address channel (AR and AW),
       register file, W router and response unit
     - 90 %
   * - iommu core
     - ``rtl/*.sv``
     - every IOMMU top-level test
     - none

The iommu core row shows the TLB block's units as the IOMMU instantiates them. It is given for
information only, because those units are held to the target in the first three rows. Checkers,
binds and ``rtl/asap7`` are never counted, and the macro-model builds are compiled without
coverage. The report also gives the figures of each IOMMU unit
and names the files that hold no line or branch point (``bg_iommu_top``, ``bg_iommu_pkg`` and
the interfaces, which contain only declarations and continuous assignments).

``verilator_coverage`` merges each row's data and exports it as lcov. Its line records give the
line figures, and its branch records (the arms of an if, case or conditional operator) give the
branch figures. A point is counted by its source position, summed over instances, parameter sets
and testbenches, because Verilator names a copy of each module per parameter set and the lcov
export would report those copies as branches.

The target fails when any of these holds:

- lines or branches of a row with a target are under 90 %,
- a test fails or is skipped, pytest stops with an error, or the run records no results,
- a row gets no data, a data file comes from a run folder that no row claims, or a data file or
  an lcov record cannot be parsed,
- a cover point of ``bg_cover`` is not hit in a build that has it,
- the IOMMU's data holds no ``cp_`` point under ``u_iommu_cover``, or one of them is not hit.

A known failure listed in ``dv/known_issues.py`` is counted apart and does not fail the target.
``COVERAGE_ARGS`` hands paths or ``--ignore`` options to the script for a partial run, and the
rows that then get no data fail.

Exclusions are listed in ``dv/coverage/exclusions.csv`` with the file, the line range, the rows
they apply to (``small``, ``large``, ``all`` for the TLB block's rows, ``iommu`` for the IOMMU's
rows) and the reason. Only code that cannot be reached in those rows, or that is kept as a safe
value and is never meant to run, may be listed. Code that a test merely misses stays in the
count. The report is printed and written to ``build/coverage/report.txt``, the uncovered lines
and branches go to ``build/coverage/missed.txt``, and annotated sources of the merged and iommu
rows go to ``build/coverage/annotated_merged`` and ``build/coverage/annotated_iommu``.

Cover points
~~~~~~~~~~~~

The TLB block's cover points are ``cover property`` statements in ``bg_cover``, which is bound
into ``bg_tlb_top`` and reads the units through the bind's connections. Verilator counts them
as user coverage, and the script reads the counts from each row's merged database. The IOMMU's
are read in the same way, as every ``cp_`` point in the hierarchy under ``u_iommu_cover``, the
instance of ``bg_iommu_cover`` bound into ``bg_iommu_top``. The script takes whatever points
it finds there, so the list follows that module (see IOMMU verification, Coverage).

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
   * - ``cp_fence_h<hart>_<form>_<state>`` (32)
     - a fence of each form (``global``, ``asid``, ``vaddr``, ``vaddr_asid``) from each hart
       is accepted while some walker is in each state: AR held (``ar_held``), read
       outstanding (``read``), leaf held by its walker until its shared-TLB write
       (``leaf_held``), or idle with no walker busy (``idle``). An AR counts as held until the
       subordinate takes it, also while it waits in the AXI port's register.
   * - ``cp_fence_both_harts``
     - fences of both harts run at once
   * - ``cp_fence_at_replay_limit``
     - a fence is presented while a port entry at the replay limit holds it back
   * - ``cp_withdrawn_response_held``
     - a fence is accepted while a translated response waits on ``rsp_ready``
   * - ``cp_merge_both_harts``
     - slots of both harts are attached to one walk
   * - ``cp_both_walkers_busy``
     - both walkers are busy (large build only)
   * - ``cp_wc_hit_level2``, ``cp_wc_hit_level1``
     - a walk starts from a level-2 or a level-1 walk-cache entry
   * - ``cp_fault_<cause>_l<level>`` (14)
     - a live PTE read at that level fails, counted under the first failing check: reserved
       encoding, non-leaf PTE at level 0 or with N, D, A or U, Svnapot, misaligned superpage
       (levels 2 and 1 only), A clear
   * - ``cp_slverr_l<level>``, ``cp_decerr_l<level>``
     - a PTE read at each level answers SLVERR or DECERR
   * - ``cp_utlb_hit_<size>``, ``cp_stlb_hit_<size>``
     - a micro-TLB and a shared-TLB hit on a 4 KiB, 64 KiB, 2 MiB and 1 GiB entry
   * - ``cp_qchannel_accept``, ``cp_qchannel_deny``, ``cp_qchannel_wake_clear``
     - QACCEPTn falls, QDENY rises, and the wake clear after an accepted stop

Results
~~~~~~~

We ran ``make coverage`` on the current RTL inside ``.ci/run``, with two pytest workers on two
cores. All 425 items ran in 35.9 minutes: 419 passed and 6 are the L2's known failures. The
target passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - small
     - large
     - merged
     - iommu
   * - lines
     - 848/855 (99.2 %)
     - 855/862 (99.2 %)
     - 855/862 (99.2 %)
     - 339/339 (100.0 %)
   * - branches
     - 354/354 (100.0 %)
     - 358/358 (100.0 %)
     - 358/358 (100.0 %)
     - 139/140 (99.3 %)
   * - cover points hit
     - 69 of 69
     - 70 of 70
     - 70 of 70
     - none measured

The iommu core row, which has no target, gave 851/862 lines (98.7 %) and 356/358 branches
(99.4 %).

Known limits of the figures:

- Verilator 5.052 generates no counter increment for the case arms of ``vpn_mask`` in
  ``bg_pkg`` and ``vpn_part`` in ``bg_ptw``, so these seven lines read zero in every run. We
  count them as missed rather than exclude them, because the hits on every page size and the
  walks at every level show that they run.
- Toggle, expression and FSM coverage are not measured.

Gate-level simulation
---------------------

``make gates`` runs two checks on the netlist that ``make synth`` leaves for each build, at the
build's own sizes. Icarus Verilog runs the netlist from X with the flow's cell models and our
own macro models, once with ``qreq_n`` high as reset ends and once with it low. Each run checks
that every handshake and Q-Channel output is known at the end of a 4-cycle reset and in each
of the 16 cycles after it.

With ``qreq_n`` low the block must stay stopped in each of those cycles, as the interface note
specifies it: ``qaccept_n``, ``qdeny``, ``qactive`` and every ready and valid output low, and
``m_axi_rready`` high. Requests on all four ports and fences from both harts are then presented
for 4 cycles, in which ``qactive`` must be high and every other output must keep its stopped
value. They are withdrawn as ``qreq_n`` rises, and the outputs must stay known for 16 more
cycles.

Both runs must end in the run state: ``qaccept_n`` and every ``req_ready`` and ``fence_ready``
high, and ``qdeny``, ``qactive`` and every valid output low. ``GATES_CHECK=reset`` runs the two
Icarus runs alone, and ``GATES_CHECK=test`` runs only the Verilator test.

Yosys then flattens the netlist against the cells' Liberty functions, and Verilator runs
``LatencyTest`` on it from random initial state.
The testbench reads only the top-level ports there and no bound checker is bound, so the walk
and lookup counters and the assertions are off.

Both synthesized netlists of the current RTL pass both checks, and ``LatencyTest`` gives the
RTL's figures on each of them. The routed netlists of both builds pass both checks as well,
with the RTL's ``LatencyTest`` figures (``make gates-routed``).

Equivalence with release 1.0
----------------------------

Release 1.0 passed ``make pnr`` and ``make gates-routed``. Since then the miss tracker has
gained the ``WALKER_PER_HART`` parameter, which ``bg_tlb_top`` leaves off, and ``bg_sram_sp``
a flop branch for arrays of at most 4,096 bits, which neither build takes. ``make
equiv-release`` checks with eqy that ``bg_tlb_top`` of this tree is equivalent to that of the
release, once per build (``equiv-release-small`` and ``equiv-release-large``). It runs outside
CI.

- The release RTL is taken from git at the commit that the Makefile names
  (``RELEASE_COMMIT``), so the target needs a clone with history. Both sides are read by
  ``read_slang`` with ``BG_ASAP7`` defined, as the flow reads them, and with the top parameters
  of ``rtl/bg_small.f`` or ``rtl/bg_large.f``. The script is ``dv/equiv/release.eqy``.
- The fakeram macros are the same black box on both sides, as in the flow. eqy then requires
  every macro pin to sit on matched nets, so the tiling and padding in ``bg_sram_sp`` are
  compared bit by bit, and the macro contents are not modelled.
- The ICG cell is the gate-level model from ``dv/gates`` on both sides. Yosys folds it into
  enables on the walker flops (``formalff -declockgate``), because the sat strategy ignores
  clock pins, and the script stops unless every flop is then clocked by ``clk``. The enable of
  ``bg_clock_gate`` is compared as part of each walker flop's next state.
- Every partition must be proved by the sat strategy (depth 5, 600 s per partition). A
  difference, an undecided partition, an error or the two-hour limit on each build's run fails
  the target.

Both builds pass. The figures below are from ``make equiv-release-small`` and ``make
equiv-release-large`` on this RTL, with two eqy jobs on a shared machine (load averages of
about 15 to 22 on 8 cores). The run time is eqy's wall clock, and the peak memory is the largest
resident set of any process in the run, which is the partitioning step.

.. list-table::
   :header-rows: 1

   * - Build
     - Partitions
     - Result
     - Run time
     - Peak memory
   * - small
     - 12,496
     - every partition proved
     - 1,084 s
     - 284 MB
   * - large
     - 15,784
     - every partition proved
     - 1,478 s
     - 415 MB

We planted faults in scratch copies of the RTL and ran eqy with the sat strategy on the unit
alone, not on ``bg_tlb_top``: ``bg_sram_sp`` at 32 x 360 against this tree's wrapper, and
``bg_ptw`` against the release's walker with the clock-gate steps of the script. The macro
slices wired in reverse order on the write data or on the read data, and the chip enable ORed
with the write enable, each stopped eqy at partitioning with conflicting matches on the macro
pins. The ICG enable tied high failed 19 of the 636 partitions of ``bg_ptw`` (18 walker state
bits and the enable net). A difference at a macro pin therefore shows as an eqy error before any
partition runs, not as a failed partition, and the target fails either way.

Not yet done
------------

- Every gate-level run is zero-delay. No SDF is annotated, so timing rests on the flow's
  static timing analysis alone.
- The response bound is proved in pieces at the ``progress`` sizes, with one and with two
  walkers. At the build sizes it is checked in simulation only, by the concurrent twins of the
  bound properties (see Simulation twins) and by the interface's end-to-end bound in every
  top-level test.
