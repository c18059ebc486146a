Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and read only
the requirements and the plan. They worked concrete cases through it and reported the faults
they could show. A second reading of the plan later added the cases marked S1 to S5, and a
read-through of the translation-path RTL added the cases marked T1 to T4. The change that
hands a walk's result to equal misses, holds each leaf in its walker until its shared-TLB
write and gates the handshake outputs in reset was reviewed in the same way (M1 to M8), and
the tests written for it found M9 and M10 in the interface note. Every row below held for the
plan, the interface note or the RTL as it stood, and it was changed as stated. The plan is the
microarchitecture note (Bluegrass-TLB microarchitecture), which now states every fix below that
names the plan.

Top-level tests are the cocotb tests in ``dv/top``, run on both builds by ``make test``. Unit
tests are in ``dv/unit``. The Murphi models are in ``model`` and run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A shared-TLB hit or walk leaf refills a micro-TLB in the cycle a covering fence is
       accepted. The drop acts on the old contents, so the new entry survives and is hit
       after done.
     - serious
     - No micro-TLB refill, shared-TLB install or walk-cache install is written in the
       acceptance cycle, and only current-epoch translations refill.
     - ``RefillRaceTest``, ``AcceptanceRefillTest``, port and micro-TLB checkers,
       ``bg_stlb_pipe`` model
   * - R2
     - Port 0 misses under satp A, the hart switches to B, and the shared-TLB hit of A is
       refilled into the micro-TLB that now holds B's copy.
     - serious
     - Every refill is written only if the request's captured satp equals the micro-TLB's
       copy at the write edge.
     - ``SatpChangeTest``, micro-TLB checker
   * - R3
     - An install of epoch 0 waits behind a scan, the fence completes, a second fence
       returns a one-bit epoch to 0, and the install writes a pre-fence PTE.
     - serious
     - Every queued install is dropped at acceptance, and the epoch is two bits.
     - ``QueuedInstallTest``, ``bg_fence_msg`` model
   * - R4
     - Fence done waits for an old-epoch response held by response ready low. A hart whose
       fetch response waits on its own fence deadlocks.
     - serious
     - Queue entries keep their request. At acceptance translated entries go back to
       pending and are translated again, so completion never waits on response ready.
     - ``FenceBackpressureTest``, ``WithdrawnResponseTest``, ``bg_fence_msg`` model
   * - R5
     - A non-leaf PTE with A, D or U set is walked through and cached, though these bits are
       reserved on non-leaf PTEs.
     - serious
     - A non-leaf PTE with N, D, A or U set is a page fault and is installed nowhere.
     - ``PteFaultTest``, walker unit test ``pte_checks_in_order``, QEMU cross-check
   * - R6
     - ASID-only tags let hart 1 (ASID 3, root R1) hit hart 0's entry (ASID 3, root R0).
     - serious
     - Superseded by S3. Shared entries carry a hart mask, so ASIDs are local to a hart.
     - ``HartLocalAsidTest``, ``SharedAsidRootsTest``
   * - R7
     - A slot joins a walk in the cycle the walk's last R beat arrives and is left attached
       to an idle walker or to the next walk's page.
     - serious
     - No join in the cycle a walk receives its last R beat.
     - ``LastBeatJoinTest``, miss-tracker checker
   * - R8
     - Walk-cache overlap invalidation across levels evicts the level-2 parent when a
       level-1 child is installed.
     - serious
     - Overlap invalidation only within a level, and no-multi-hit is stated per level.
     - ``WalkCacheReuseTest`` (a new 2 MiB region under a cached level-2 entry reads two
       PTEs), walk-cache checker and the ``walk_cache`` proof (no two matching entries of one
       level), ``ActivityTest`` (read fraction on the two-hart trace)
   * - R9
     - With installs ahead of lookups and the walk-cache probe in its own cycle, a contended
       three-level walk answers at 71 to 75 cycles.
     - serious
     - Lookups go ahead of installs, and merge check, walk-cache probe and walker start run
       in stage 1, so the first AR leaves in cycle 3.
     - ``LatencyTest``, ``make synth``
   * - R10
     - "A replayed slot finishes its next walk before the next fence" holds a fence presented
       with no walk in flight for a whole walk.
     - serious
     - A fence is held only by a request already delayed by two fences (see S4).
     - ``ReplayedFenceTest``, ``FenceLatencyTest``
   * - R11
     - Hart 1's global fence waits behind hart 0's ASID-only scan, and two ASID fences take
       twice the scan time.
     - serious
     - A global fence pre-empts a running scan and completes both, and a second scan fence
       joins the running scan.
     - ``FencePairTest``, shared-TLB unit test ``fences_join_and_preempt``
   * - R12
     - A Q-Channel decision taken in a cycle where ports reopen accepts a request and stops
       with its response buffered.
     - minor
     - Ports stay closed from the synchronized QREQn fall until the deny is withdrawn or the
       wake clear is done. Quiescence is tested one cycle after closing.
     - ``QChannelHandshakeSweepTest``
   * - R13
     - Every vaddr fence scans all sets and blocks lookups.
     - minor
     - Per-set superpage flags limit the scan, and lookups keep priority except that a scan
       step waits at most one cycle.
     - ``VaddrFenceTest``, shared-TLB unit test ``fence_vaddr_forms``
   * - S1
     - A request replayed after a fence walks the old root of a reused ASID and installs the
       old address space's page, which the new process then hits.
     - serious
     - A walk installs only for harts whose live satp equals the satp captured with an
       attached request.
     - ``RootChangeFenceTest``, ``bg_fence_msg`` model
   * - S2
     - QACTIVE comes from a flop, so it cannot rise once the clock is stopped, and a hart
       waiting on a closed port hangs.
     - serious
     - QACTIVE is the OR of the request and fence valids and a registered busy flag.
     - ``QActiveStoppedTest`` (clock stopped)
   * - S3
     - Shared entries keyed by ASID alone break hart-local ASIDs (two harts with ASID 0 on
       different roots).
     - serious
     - Shared-TLB and walk-cache entries carry a two-bit hart mask. A hit needs the hart's
       bit, overlap invalidation ignores the mask, and an identical install ORs its bit.
     - ``SharedAsidRootsTest``, ``HartLocalAsidTest``, shared-TLB unit test ``hart_mask``
   * - S4
     - Overlapping fences from both harts can keep a miss waiting without bound.
     - serious
     - Each queue entry counts the fences that delayed it. No fence is accepted while an
       entry with a count of two is pending.
     - ``FenceStormTest``, ``bg_fence_msg`` model
   * - S5
     - A fence withdraws a response that is valid and waiting for ready, which a hart reading
       valid and payload as held until ready would use after done.
     - serious
     - The interface states that an accepted fence may withdraw or change an untaken
       response, and that the payload counts only when valid and ready are both high.
     - ``WithdrawnResponseTest``, port checker
   * - T1
     - A request transferred under satp A is replayed after its hart moved to A' with the
       same ASID, and hits A''s shared-TLB and walk-cache entries.
     - serious
     - A lookup or walk-cache hit counts only while the slot's captured satp equals its
       hart's live satp. Otherwise the request walks from its own root.
     - ``RootChangeFenceTest``
   * - T2
     - Under lookups on every cycle a vaddr fence scan gets one SRAM cycle in nine.
     - serious
     - A scan step waits at most one cycle behind lookups, and the interface states the
       vaddr fence bound.
     - ``VaddrFenceTest``
   * - T3
     - The walk cache was probed, and its replacement state touched, on shared-TLB hits.
     - minor
     - The probe is asserted only on a shared-TLB miss that can start a walk.
     - ``ActivityTest`` (walk-cache probes counted on the two-hart trace)
   * - T4
     - The latency row for four ports missing in one cycle cannot hold for four different
       pages with two walkers.
     - minor
     - The interface gives the 70-cycle figure for requests that find a free walker or an
       equal walk.
     - ``LatencyTest``
   * - M1
     - The changed plan no longer said that a slot whose hart changed satp ignores shared-TLB
       hits, so a request captured under (ASID 5, root A) would hit the entry walked under
       (ASID 5, root B) after the hart moved there.
     - serious
     - The RTL already had the rule (T1). The plan states it again, for lookups and for the
       walk-cache probe.
     - ``RootChangeFenceTest``, ``StaleSatpReplayTest``
   * - M2
     - The changed plan gave the vaddr fence scan no share of the SRAM, so lookups in every
       cycle would hold ``fence_done`` back without end.
     - serious
     - The RTL already had the one-cycle age limit of T2. The plan states it again.
     - ``VaddrFenceTest``, ``FenceLatencyTest``
   * - M3
     - Both harts' fences accepted in one cycle, or a request transferred while a fence runs,
       looked like a third fence on one request.
     - minor
     - The replay count counts acceptance cycles, and the interface counts acceptances the
       same way. A fence running at transfer only delays the request, which the bound allows.
     - lookup counters of ``FenceRandomTest`` and ``ReadyHeldFenceTest``,
       ``miss_tracker_bound``, ``miss_tracker_lookups``, ``a_two_lookups_per_request``
   * - M4
     - Without the install buffer, the quiescence rule no longer named a leaf waiting for its
       write, so the block could accept a Q-Channel request and write the SRAM afterwards.
     - minor
     - Walker busy covers a held leaf, and the interface names it in the quiescence rule.
     - activity checker (no SRAM enable while stopped) in every Q-Channel test
   * - M5
     - The plan did not say that a fence accepted in the cycle of a non-leaf R beat stops the
       next AR, which AXI would not let the block withdraw later.
     - minor
     - The RTL already stopped it. The plan states it.
     - ``FenceDuringReadTest``, ``ptw`` proof
   * - M6
     - A refill and a satp change at one edge: the plan read the refill rule against the old
       satp copy.
     - minor
     - The refill also needs the live satp to equal the copy in the write cycle, as the RTL
       has it. The plan states it.
     - ``SatpChangeTest``, ``SatpRaceTest``, micro-TLB checker
   * - M7
     - The plan and the interface note sampled the hart mask at different times (at the
       install, at the leaf's R beat).
     - minor
     - Both say the leaf's R beat for the shared TLB and the cycle after a non-leaf R beat for
       the walk cache, and a hart that changes satp gets nothing cached further.
     - ``SharedProcessTest`` (satp taken before, in and after the leaf's R beat)
   * - M8
     - The interface note gave ``m_axi_rready`` as 1 in the AXI table although reset drives it
       low, and promised never to answer from two cached translations of one page, which two
       ports' micro-TLBs can do after a PTE change without a fence.
     - minor
     - Both lines were corrected. The multi-hit promise is stated per lookup.
     - read-through, ``ResetHandshakeTest``
   * - M9
     - The note promised at most six lookups per request in all, but a translated response
       that the hart holds can be withdrawn by a later fence, and the request then looks up
       again.
     - minor
     - The note gives six lookups per translation, and six in all only with ``rsp_ready``
       high.
     - ``FenceRandomTest`` (seven lookups seen before the fix), ``ReadyHeldFenceTest``
   * - M10
     - The note said that a global fence and the other hart's pre-empted fence complete in one
       cycle, but a fence that finished in the cycle before the global fence's acceptance is
       done one cycle earlier.
     - minor
     - The note gives that boundary. The design was not changed.
     - ``GlobalPreemptTest`` (global fence from two cycles before to two cycles after the
       other fence would be done), ``ArreadyRandomTest``

satp departure repair
---------------------

The repair that keeps a request whose hart has left its satp off cached translations, even
after the hart writes that satp back, was reviewed in the same way by a reviewer who read the
requirements, the plan, the interface note and the microarchitecture note. Rows D2 to D4 were
fixed in the notes, and row D1 in the miss tracker and the notes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - Hart 1 runs root R2 and hart 0 runs root R1, both with ASID a. Hart 1 caches R2's
       pointers in the walk cache, writes hart 0's satp and reads page P before its fence, so
       its walk starts from R2's pointer. Hart 0's request for P joins that walk by its equal
       key and gets R2's frame, which is also cached for hart 0.
     - serious
     - Each walker's record keeps the hart mask of the walk-cache entry that its walk started
       from (every hart for a walk from the root), and only those harts join the walk, take
       its result or are installed for.
     - ``CrossHartWalkCacheTest`` (both builds), ``CrossDeviceWalkCacheTest`` (IOMMU, display
       and camera), miss-tracker checker ``a_own_start_point``, ``a_probe_own_entry`` and the
       widened ``a_no_duplicate_walk``
   * - D2
     - A slot whose hart left its satp starts a root walk beside a walk of its key that
       started from the walk cache, which the notes' rule of one walk per key forbids.
     - moderate
     - The interface, the microarchitecture note and the ordering note state the exception,
       and the checker allows a second walk of a key only in that case and for a hart outside
       the first walk's start entry (row D1).
     - ``SatpReturnTest`` (large build), the walk counter of every top-level test
   * - D3
     - The latency row for four ports missing together promises 70 cycles to a request that
       finds an equal walk it may not join.
     - minor
     - The row counts only an equal walk the request may join.
     - ``LatencyTest`` unchanged
   * - D4
     - The hart writes another satp and the first one back while the request's own walk from
       the walk cache is in flight. The interface said such a request uses no cached
       translation and the walk caches nothing for that hart, yet the walk answers it and
       caches its leaf.
     - minor
     - The interface states that a walk joined or started before the change still answers
       the request, and the caching rule by the live satp at the R beat stands alone.
     - No directed test. The case changes only the interface's wording.

IOMMU plan
----------

The IOMMU's plan was reviewed in the same way by a reviewer who read the requirements, the
translation block's plan and interface note, and the IOMMU plan. The rows below held for the
plan and were fixed in it before any IOMMU RTL was written, except row I7, which the top-level
mutant run found later and which was fixed in the interface note. IOMMU top-level tests are in
``dv/iommu``, and the TLB block's tests in ``dv/top``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - I1
     - The camera's AR and AW miss in one cycle and take both walkers, so a display AR miss
       waits for a whole walk and answers near cycle 135 against 70.
     - serious
     - The miss tracker's ``WALKER_PER_HART`` parameter ties walker d to the ports of device
       d (off in the TLB block). A device whose two channels miss at once is served one walk
       after the other, and the latency table states that case.
     - ``MissTogetherTest`` (IOMMU), ``miss_tracker_tied`` proof, the TLB block's tests
       unchanged
   * - I2
     - A micro-TLB hit's response is valid in cycle 1 and the front end registers it, so the
       downstream AxVALID rises in cycle 2, one cycle over every row of the latency table.
     - serious
     - With an empty output queue the downstream address is driven from the core's response
       flops in the response cycle and queued only when AxREADY is low. ``rsp_ready`` stays
       high while the queue has room, so nothing is withdrawn.
     - ``LatencyTest`` (IOMMU, with and without downstream backpressure), the AXI
       stability checkers
   * - I3
     - A driver moves the display from one ASID and root to another with two 32-bit writes,
       and a miss between them walks the new root under the old ASID and caches it.
     - serious
     - The context's low word goes to a shadow register, and the whole context takes effect
       on the write of the high word.
     - ``ContextChangeTest`` (misses between the two writes, in both orders)
   * - I4
     - Downstream issue stops at a command's acceptance until older transactions drain, but
       an older translation queued behind a presented one is never issued, so the command
       never completes and the channel stops.
     - serious
     - Only translations taken after the boundary are held back. Older ones, queued or
       presented, issue as usual, and a presented AxVALID is never lowered.
     - ``CommandDrainTest``, the channel model's planted fault (deadlock),
       ``iommu_read_order`` and ``iommu_write_order`` proofs
   * - I5
     - A response taken in the acceptance cycle of an address command still carries the
       stale translation. Counted as newer, it waits in the output queue while the command
       completes and then issues to the freed page.
     - serious
     - Every translation taken up to and including the cycle of the core's done counts as
       older than the command, and completion waits for all of them.
     - ``CommandDrainTest`` (take in the acceptance cycle and in every cycle up to done),
       the channel model's planted fault, ``iommu_read_order`` and ``iommu_write_order`` proofs
   * - I6
     - The core's interface said that fetch ports carry only execute, but the IOMMU sends
       reads on ports 0 and 2.
     - minor
     - The TLB block's interface note states that every port takes every access type.
     - ``AccessTypePortTest`` (TLB block, both builds)
   * - I7
     - The interface gave no read value for the write-only CMD and FQ_POP, and no top-level
       test read an unlisted offset or wrote 0 to a write-1-to-clear bit, so a read mux that
       returns ones there and an overflow flag cleared by any FQ_STATUS write passed every
       top-level test (mutant rows 12 and 26).
     - minor
     - The interface states that the write-only registers read 0.
     - ``RegisterMapTest``, ``make mutants-top-iommu``

L2 plan
-------

The L2's plan was reviewed in the same way by one reviewer who read the requirements and the L2
plan and worked cases through it in ordinary operation, at its limits, on errors and against its
budgets. The rows below held for the plan and were fixed in it before any L2 RTL was written.
The pipeline model later found one more case in the first form of the pipeline rules, row L6.
L2 top-level tests are in ``dv/l2`` and run in the build and in the stress configuration.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - Every way of a set is held. Core 0's AcquireBlock Y evicts X, which core 1 holds at T
       and which is clean in the L2. Y's refill is written into the way near cycle 34, and
       core 1's ProbeAckData for X (or a crossing ReleaseData) arrives near cycle 40. It either
       overwrites Y or is dropped, and memory keeps stale X.
     - serious
     - A refill is written into its way only by its entry's retirement, after every probe of
       the victim is answered and a dirty victim's data is in the writeback buffer. Victim
       probe data and crossing Releases go to the writeback buffer, never into the way. The
       refill's beats still go to the core from the fill buffer.
     - ``HeldEvictionTest`` (victim at T in core 1, ProbeAckData and separately a crossing
       ReleaseData after the refill's last beat, memory checked after the writeback),
       ``VictimProbeAfterRefillTest`` and ``VictimReleaseDataTest`` (the message model's
       counterexample replayed), the message model's planted fault
   * - L2
     - A DMA master sends AW1 (ID 0, line X, a miss that writes around) and AW2 (ID 0, line Y,
       a hit). AW2 merges in one pass and its B leaves before AW1's, against AXI's per-ID
       order.
     - serious
     - I/O writes return B in order of AW acceptance. A burst's B waits for its own last line
       operation and every earlier burst.
     - Not covered yet, because the I/O port is not built (see the README's known issues).
   * - L3
     - A miss forwards GrantData beats 0 to 2 with denied low, and R beat 3 returns SLVERR.
       Setting denied from beat 3 on breaks the rule that denied is the same on every beat of
       a message.
     - serious
     - A refill error sets corrupt on the failed beat and every later beat and keeps denied
       low. The line is kept with its presence bit and poisoned.
     - ``ErrorTest`` (an error on the first, a middle and the last beat, for AcquireBlock and
       Get, with the TileLink checker bound)
   * - L4
     - X is poisoned by a failed refill, the I/O master merges 8 bytes into it with OKAY, X is
       evicted or flushed and dropped, and a later I/O read gets the old bytes with OKAY. The
       acknowledged write is lost and nothing reports it.
     - serious
     - Dropping a poisoned line records its address in the error record and raises the
       interrupt.
     - ``ErrorRecordTest`` (a poisoned line evicted and dropped records cause 3 with its
       address and raises the interrupt). The I/O merge of the case is not covered, because the
       I/O port is not built.
   * - L5
     - Flush all at one line operation at a time takes at least 4 cycles per set (2,048 at 512
       sets), or 8,192 cycles by set and way, against the 1,056-cycle target.
     - serious
     - Flush all issues one set operation per set at the pipeline's rate, each reading its row
       and starting line operations only for its valid ways.
     - ``RegisterMapTest`` starts a flush all on an empty L2 and checks it against the
       target. It fails, and is listed as a known failure, because maintenance is not built.
   * - L6
     - An entry's retirement is in S1 when core 0's Release of its line arrives. The entry
       takes the Release and clears core 0's presence, but the retirement carries the
       directory it read in S0, so S2 writes core 0 back as present.
     - serious
     - A Release is handed to its line's entry only under the set-conflict stall, so it waits
       while a retirement of its set is in S1 or S2 and then enters the pipeline as a normal
       Release.
     - The pipeline model's planted fault, ``ReleaseAfterGrantAckTest`` (a Release 0 to 8
       cycles after the GrantAck, then an Acquire and an eviction that must probe nobody)
