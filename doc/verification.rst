Verification
============

We verify the block against one transaction-level reference model, written from Bluegrass-TLB
interface and the privileged specification by engineers who did not read the RTL bodies. The
model translates each request against the page-table image as it stood at each moment, and a
response is legal when it matches the image at some moment that no covering fence rules out. A
global or ASID-only fence orders every PTE on the path, and a vaddr fence orders the leaf PTE
only. The scoreboard also checks per-port order, exactly one response per request, a response
bound ``B`` of the interface, fence completion and the reset values of the outputs.

QEMU's riscv64 system emulator cross-checks the model. The project's own S-mode and U-mode
programs run over page tables from the same generator, and every translation and fault cause
is compared with the model. Svnapot cases are checked against the model alone, because QEMU
runs with Svnapot off.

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
     - ``bg_stlb`` at 4 x 2, 32 x 4 and 128 x 4, compared every cycle
     - cycle model of the shared TLB written from Bluegrass-TLB microarchitecture
   * - ``dv/unit/ptw``
     - ``bg_ptw`` and ``bg_axi_rd`` with one and two walkers
     - Sv39 walk model written from the privileged specification
   * - ``dv/model/test_model.py``
     - the reference model's own rules
     - hand-written tables and expected answers
   * - ``dv/qemu``
     - the reference model against QEMU
     - QEMU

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
       ``SharedGlobalWalkCacheTest``
   * - latency and throughput
     - ``LatencyTest`` (micro-TLB and shared-TLB hits, walks at the 20-cycle memory, four
       ports at once, one hit per cycle per port)
   * - reset
     - ``FirstCycleAfterResetTest``, ``ResetMidTrafficTest``, ``FenceResetTest``,
       ``ResetRandomTest`` (random resets of 1 to 4 cycles aimed at outstanding AR and R
       transfers, fences, held responses and each Q-Channel state, with PTEs changed in reset)
   * - satp and merging
     - ``SatpChangeTest``, ``LastBeatJoinTest``, ``SatpRaceTest``, ``StaleSatpReplayTest``,
       ``SharedAsidRootsTest``, ``RootChangeFenceTest``
   * - fences
     - ``FenceFormsTest``, ``FenceRandomTest``, ``FenceDirectedTest``, ``FenceDuringReadTest``,
       ``AsidFenceSparesGlobalTest``, ``FenceBackpressureTest``, ``WithdrawnResponseTest``,
       ``RefillRaceTest``, ``AcceptanceRefillTest``, ``AcceptanceHitTest``,
       ``QueuedInstallTest``, ``ReplayedFenceTest``, ``FencePairTest``, ``VaddrFenceTest``,
       ``FenceLatencyTest``, ``FenceStormTest``, ``ArreadyFenceTest`` (each form from each
       hart while a PTE read waits on ARREADY), ``ArreadyRandomTest``
   * - walk cache
     - ``WalkCacheReuseTest``, ``NonLeafFenceTest``
   * - Q-Channel
     - ``QChannelIdleTest``, ``QChannelDenyTest``, ``QChannelHandshakeSweepTest``,
       ``QChannelWakeClearTest``, ``QActiveStoppedTest`` (clock stopped),
       ``QChannelResetTest``, ``QChannelEarliestTest``, ``QChannelSameCycleTest``
   * - activity
     - ``ActivityTest`` (the trace below)

Every test runs on both builds with fixed seeds. The table in Design review maps each review
finding to its tests. ``RandomTrafficTest`` and ``FenceRandomTest`` take their seeds from the
environment variable ``BG_SEEDS`` (comma-separated) when it is set, and
``dv/tests/cases/regression.json`` lists the ten seeds of each that ``make coverage`` runs on
both builds.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job in ``dv/formal``, one make target per job
(``formal-port`` and so on), and fails unless sby leaves a PASS result. An undecided or
timed-out proof fails. Each job proves the immediate assertions under ``FORMAL`` in the bound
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
     - PASS, 27 s
   * - ``stlb``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - fence order, whole-set no multi-hit on every read, each install written once or
       dropped
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 105 s
   * - ``stlb_walkers``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 2 walkers
     - as ``stlb``
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 133 s
   * - ``walk_cache``
     - ``bg_walk_cache``
     - 4 entries, 2 install ports
     - no multi-hit per level, fence order, installs
     - prove, smtbmc yices
     - unbounded (k-induction, k = 6)
     - PASS, 2 s
   * - ``ptw``
     - 2 x ``bg_ptw``, ``bg_walk_cache``, ``bg_axi_rd``
     - 2 walkers, 4 walk-cache entries
     - fence order (walks and entries), installs, one read per ID, R matching
     - prove, smtbmc yices
     - unbounded (k-induction, k = 8)
     - PASS, 17 s
   * - ``miss_tracker``
     - ``bg_miss_tracker``
     - 2 walkers, shared TLB and ports abstract
     - slot attachment, one fill per grant, a started walk carries its slot
     - prove, abc pdr
     - unbounded
     - PASS, 9 s
   * - ``progress``
     - ``bg_tlb_top``
     - 2 micro-TLB entries, 2 sets x 2 ways, 2 walk-cache entries, 1 walker, R within 2
       cycles, ARREADY and response ready high, QREQn high
     - fence bounds, every walk-side checker
     - bmc, abc bmc3
     - 32 cycles
     - PASS, 247 s
   * - ``progress_two_walkers``
     - ``bg_tlb_top``
     - as ``progress`` with 2 walkers
     - as ``progress``
     - bmc, abc bmc3
     - 26 cycles
     - PASS, 246 s
   * - ``progress_repeat``
     - ``bg_tlb_top``
     - as ``progress``
     - cover of one request sent back to look up three times (see below)
     - cover, smtbmc yices
     - 18 cycles
     - PASS, 206 s, reached at step 17
   * - ``ptw_bound``
     - ``bg_ptw``, ``bg_walk_cache``, ``bg_axi_rd``
     - 1 walker, 4 walk-cache entries
     - walk and release bounds, and the ``ptw`` properties except the walk cache's
     - prove, abc pdr
     - unbounded
     - PASS, 11 s
   * - ``stlb_bound``
     - ``bg_stlb``, SRAM as flops
     - 2 sets x 2 ways, 1 walker
     - grant, install and fence bounds
     - prove, abc pdr
     - unbounded
     - PASS, 198 s
   * - ``miss_tracker_bound``
     - ``bg_miss_tracker``
     - 1 walker, shared TLB and ports abstract
     - stage bounds of each slot, and the ``miss_tracker`` properties
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 10 s
   * - ``port_bound``
     - ``bg_port`` with ``bg_utlb``
     - 4 micro-TLB entries, queue of 2
     - response bound for a given fill bound
     - prove, smtbmc yices
     - unbounded (k-induction, k = 3)
     - PASS, 3 s

The times are wall-clock times of one ``make -j4 formal`` run on 8 cores, except for the four
``*_bound`` jobs and ``progress_repeat``, which were timed one at a time with
``make formal-<job>`` on a loaded machine. While the jobs were written, one-line faults were
planted in scratch copies of each unit and run against its job.
Each gave a counterexample, apart from a removed overlap invalidation in the shared TLB, which
left the ``stlb`` job undecided at depth 8 and so still failed it.

Response bound
~~~~~~~~~~~~~~

At the ``progress`` sizes (one walker, 2 shared-TLB sets, each R beat within 2 cycles of its AR)
the response bound of the interface note is 652 cycles, which no BMC reaches. We therefore bound
each unit's own step. Every unit job assumes that its neighbours finish their steps within a
fixed number of cycles and proves the limit on its own step. An assumption in one job uses the
same counter and the same limit as the assertion that proves it in another job, and every count
restarts at a fence acceptance. The jobs run with ARREADY high, R within 2 cycles, responses
taken at once and fences free apart from the ordering engine's ready rule. A wait of n cycles
below includes the cycle in which it ends.

.. list-table::
   :header-rows: 1

   * - Job
     - Assumes
     - Proves
   * - ``ptw_bound``
     - R within 2 cycles of AR, an install waits at most 15 cycles
     - a walk waits at most 13 cycles for its leaf, and the walker stays busy at most 16 cycles
       after the leaf or after the last acceptance
   * - ``stlb_bound``
     - a walk stays stale at most 16 cycles after the last acceptance
     - a lookup request waits at most 11 cycles for its grant and an install at most 15 cycles,
       and fences run at most 19 cycles after the last acceptance
   * - ``miss_tracker_bound``
     - the bounds proved by the two jobs above
     - for each port's oldest pending entry: at most 13 cycles before it is queued for a
       walker or attached, at most 3 walk starts and 52 cycles with the walker free and no
       fence running while queued, at most 13 cycles attached
   * - ``port_bound``
     - the oldest pending entry waits at most 213 cycles for its fill, counted from the cycle
       it became the oldest pending one or after the last acceptance
     - the response is transferred at most 640 cycles after the request

``port_bound`` and ``stlb_bound`` take the assertions that the ``port`` and ``stlb`` jobs prove
at the same sizes as assumptions, and prove only their own bounds. ``ptw_bound`` also proves
that a walker delivers its leaf only in the phase that the miss-tracker harness calls walking,
so the walker phases of the two harnesses match. The walker job and the shared-TLB job depend
on each other (stale walks, installs). Each of those assumptions constrains a signal that the
other unit drives from its registers and the acceptance, so the usual induction over cycles
closes the loop.

The miss-tracker stages add up to the fill bound. A queued slot waits in cycles with the walker
free and no fence running (at most 52), cycles with a fence running (at most 19 after the last
acceptance) and cycles with the walker busy. At most 4 walks occupy the walker in that time,
the one in flight when the slot was queued and 3 starts, each at most 13 + 16 = 29 cycles from
start to release. The fill therefore comes within 13 + 52 + 19 + 4 x 29 + 13 = 213 cycles,
which is the fill window of ``port_bound``. A pending entry is replayed by at most two fences,
so the port gets three windows and answers within 3 x 212 + 4 = 640 cycles. This is inside
the 652 cycles of the interface note, with the exception below.

Two checks guard against a vacuous proof. With a fill window of 5 cycles the port harness
proves a response bound of 16 cycles, and a bound of 15 fails in the base case at step 18, so
the port bound is exact. A cover run
of ``miss_tracker_bound`` (smtbmc, depth 60, 318 s, not part of ``make formal``) reached 3
walk starts while queued, a first stage of 13 cycles and 27 counted cycles while queued.

The ``miss_tracker`` harness keeps a stale walker busy through a later acceptance and lets a
walker be released in the cycle its leaf arrives, as ``bg_ptw`` does, and the ``miss_tracker``
job passes with it.

What the proofs leave out:

- The response bound is proved only by adding up unit proofs, at the ``progress`` sizes with
  one walker, and with the fixed memory, ARREADY and response-ready behaviour above. The
  lemmas of ``miss_tracker_bound`` hold for one walker only, so two walkers, the build sizes
  and slower subordinates remain checked in simulation only (every top-level test).
- ``miss_tracker_bound`` assumes that no lookup is answered in the cycle in which a walk with
  an equal key ends. In that cycle the slot neither joins nor waits but looks up again, and
  nothing in the miss tracker limits how often this happens to one request. The
  ``progress_repeat`` cover shows the whole block sending one request of port 0 back three
  times (steps 10, 13 and 17) while ports 1 to 3 walk the same page. Whether it can repeat
  without end has not been checked, so the response bound is not proved for such traces.
- ``ptw_bound`` leaves out the walk-cache checker assertions, which abc pdr did not settle at
  one walker within 10 minutes. They do not enter the bound, and the ``ptw`` and
  ``walk_cache`` jobs prove them at their own sizes.
- The vaddr fences are checked against the upper bound of 2 x sets + 4 cycles, not against
  the exact count of flagged sets.
- The unit proofs take their neighbours' outputs as fresh under the neighbours' interface
  rules (a fill outside an acceptance cycle, an install from a walk that is not stale). Those
  rules are asserted in the neighbours' own checkers, and no proof joins the units.
- The port proof runs with 4 micro-TLB entries. With 8 entries the job did not finish in 10
  minutes, and abc pdr had no result when it was stopped after 15 minutes. At depth 12 the
  k-induction base case passed after 166 s, and the induction step was still open when it was
  stopped at 900 s.
- The walker jobs replace ``bg_clock_gate`` by a free-running stand-in, because sby cannot
  take a gated clock. The same jobs prove that the walker's state only changes while its gate
  is open.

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

``make test`` gave these figures, and both builds passed every idle check.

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
hart. The remaining repeated reads are of array pages in the small build (9 for hart 0 and 6
for hart 1 in the second pass), whose shared TLB holds 128 entries, fewer than the two harts'
arrays alone.

Coverage
--------

``make coverage`` builds ``bg_tlb_top`` in both builds and the two unit testbenches with
Verilator line and user coverage (``--coverage-line --coverage-user``), with assertions on and
from random initial state as in ``make test``. It runs every top-level test of both builds,
every unit testbench configuration, and a longer random regression: ``RandomTrafficTest`` and
``FenceRandomTest`` on both builds, one simulation per seed listed in
``dv/tests/cases/regression.json``. The simulations are spread over ``JOBS`` processes.
``verilator_coverage`` merges the data and exports it as lcov. Its line records give the line
figures, and its branch records (the arms of an if, case or conditional operator) give the
branch figures.

We count only the shipped RTL (``rtl/*.sv``), so checkers, binds and ``rtl/asap7`` are left
out. A point is counted by its source position, summed over instances, parameter sets and
testbenches, because Verilator names a copy of each module per parameter set and the lcov
export would report those copies as branches. A build's figures take its top-level runs and the
unit configurations of its sizes. The 4 x 2 shared TLB counts in the merged figures only.

The target fails when any of these holds:

- lines or branches are under 90 % in either build or merged,
- a run fails, or leaves no results or no coverage data,
- a data file or an lcov record cannot be parsed,
- a cover point is not hit in a build that has it.

Exclusions are listed in ``dv/coverage/exclusions.csv`` with the file, the line range, the
builds they apply to and the reason. Only code that no build can reach, or that is live only in
the other build, may be listed, and the merged figures apply only exclusions for all builds.
The report is printed and written to ``build/coverage/report.txt``, and the uncovered lines and
branches go to ``build/coverage/missed.txt``.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in ``bg_cover``, which is bound into
``bg_tlb_top`` and reads the units through the bind's connections. Verilator counts them as
user coverage, and the script reads the counts from the merged database.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
   * - ``cp_fence_h<hart>_<form>_<state>`` (32)
     - a fence of each form (global, ASID, vaddr, vaddr and ASID) from each hart is accepted
       while some walker is in each state: AR held, read outstanding, install buffered, or
       idle (no walker busy and no install buffered). An AR counts as held until the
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

We ran ``make coverage JOBS=4`` on 8 cores that a layout run and other builds were also using.
It took 1,053 s of wall time, every simulation passed, and the target passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - small
     - large
     - merged
   * - lines
     - 847/854 (99.2 %)
     - 854/861 (99.2 %)
     - 854/861 (99.2 %)
   * - branches
     - 351/352 (99.7 %)
     - 356/356 (100.0 %)
     - 356/356 (100.0 %)
   * - cover points hit
     - 69 of 69
     - 70 of 70
     - 70 of 70

The one branch missed in the small build is the else arm of the scan age update in
``bg_stlb``. It is taken when a vaddr scan step that has already waited one cycle is held back
again by an install in stage 1, and no run of the small build puts an install in stage 1 in the
cycle after a scan step has waited behind a lookup.

Known limits of the figures:

- Verilator 5.052 generates no counter increment for the case arms of ``vpn_mask`` in
  ``bg_pkg`` and ``vpn_part`` in ``bg_ptw``, so these seven lines read zero in every run. We
  count them as missed rather than exclude them, because the hits on every page size and the
  walks at every level show that they run.
- Toggle, expression and FSM coverage are not measured.

Not yet done
------------

- ``make gates-routed`` runs the same two checks on the routed netlist that ``make pnr``
  leaves. Both passed on the small build's layout, with the RTL's ``LatencyTest`` figures. The
  routed netlist of the large build has not been simulated, because its layout did not finish.
- Every gate-level run is zero-delay. No SDF is annotated, so timing rests on the flow's
  static timing analysis alone.
- The response bound is proved in pieces at one walker only, and the bound properties of the
  ``*_bound`` jobs sit in the formal harnesses without a concurrent twin in a bound checker.
  Simulation checks the interface's end-to-end bound in every top-level test.
