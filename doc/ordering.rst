Ordering and replay
===================

Every translation in flight carries the two-bit epoch in which its PTE or
SRAM word was read. A fence is accepted in one cycle, the epoch advances at
the edge that ends that cycle, and every result of an older epoch is thrown
away. Port queue entries keep their request, so a fence can send a translated
entry back to pending instead of waiting for the hart to take it. The fence
completes once the shared TLB has applied it and no stale walk is
outstanding.

We checked these rules in two Murphi models. The
message model covers fences, satp writes, walks, installs and replay across
both harts. The pipeline model follows one shared-TLB set cycle by cycle.
The rules below are the ones the models were run with.

Fence acceptance
----------------

In the acceptance cycle:

- the epoch advances at the closing edge,
- every micro-TLB drops the entries the fence covers, and no micro-TLB
  refill, shared-TLB install or walk-cache install is written,
- every translated queue entry that is not handed over in that cycle goes
  back to pending, and every pending entry counts one replay,
- every miss-tracker slot detaches and starts again from its port's oldest
  pending entry,
- a walk in flight becomes stale, finishes its read, installs nothing and
  answers nothing,
- every leaf a walker holds for its shared-TLB write is dropped, a write in
  stage 1 in that cycle is cancelled, and so is an install granted in
  stage 0 in that cycle.

No walk starts while a fence runs. Both harts can have a fence accepted in the
same cycle, in which case the epoch advances once.

Fence completion
----------------

The fence is done when the shared TLB has reported ``stlb_done`` for its hart
and no stale walk is outstanding. Done is a one-cycle pulse on the hart's
``fence_done``. Nothing waits on response ready.

The shared TLB must pulse ``stlb_done`` no earlier than the cycle after the
edge that cleared the last covered valid bit. A lookup granted in the clearing
cycle has read the old valid bits. In the cycle after, it is in stage 1 while
the fence still runs, so its hit on a covered way is reported as a miss. If
done came at the clearing edge, that lookup would reach stage 1 after
completion and hit a translation that was read before the fence.

Replay bound
------------

A pending entry counts the fences that replayed it, saturating at two. While
any pending entry has a count of two, ``fence_hold`` is asserted and no fence
is accepted on either hart. The entry is translated without further
interruption, and the fill clears the count. Every request is therefore
replayed at most twice, and at most two acceptances pass any tagged item.
This is what makes a two-bit epoch sufficient.

Assertions
----------

In simulation the fence guarantee is checked by a chain of assertions in the bound checker
modules, each on the unit that keeps its part of it:

- the port holds no translated entry from before an acceptance after it (passthrough
  entries aside), and takes no fill in an acceptance cycle,
- every micro-TLB entry a fence covers is gone at the edge after its acceptance, and no
  refill is written in that cycle,
- the miss tracker fills only with results of the current epoch and starts no walk while a
  fence runs,
- the shared TLB writes nothing in an acceptance cycle and reports ``stlb_done`` only for a
  running fence,
- a stale walk installs nothing.

Fence port timing
-----------------

``fence_ready`` is a flop. It is high in a cycle when, in the cycle before,
the ports were not closed, ``fence_hold`` was low, no fence was accepted on
either hart and that hart had no fence running after that edge. A fence is
accepted when ``fence_valid`` and ``fence_ready`` are both high, and
``inval.accept`` carries it in that cycle. Because ready is computed a cycle
ahead, a fence can still be accepted in the first cycle that ``closed`` is
high. The Q-Channel tests quiescence one cycle later, so that fence is seen.

The hart's ``fence_done`` pulses in the cycle after the fence completes, and
``fence_ready`` can be high in that same cycle. With no walk in flight and
``stlb_done`` one cycle after acceptance, a global fence presented in cycle 0
is done in cycle 2.

Address-space changes
---------------------

A satp write is not a fence. The hart's micro-TLBs drop every entry at the
next edge and take the new satp. A micro-TLB refill is written only if the
satp captured with the request equals the micro-TLB's copy at the write edge.

A walk installs into the shared TLB and the walk cache only for the harts
whose live satp still equals the satp captured with an attached slot's
request. Shared entries carry a two-bit hart mask, and a lookup from hart h
hits only entries with bit h set. An install identical to a valid entry ORs
its mask into that entry.

Install gating is needed because a request accepted before a satp write can
be replayed after the fence that software issues for the reused ASID. The
replayed request still walks the old root. Without the gate, its leaf would be
installed under the reused ASID and the next request of the new address space
would hit it.

Q-Channel
---------

The device side follows the AMBA Low Power Interface Specification,
Q-Channel chapter. QREQn passes through a two-flop synchronizer whose reset
value reads as a held request. The block therefore leaves reset in Q_STOPPED
with QACCEPTn and QDENY low, and moves to Q_EXIT only when a high QREQn has
come through. This is the state the interface is in for either level of
QREQn at reset release.

.. list-table::
   :header-rows: 1

   * - State
     - QACCEPTn
     - QDENY
     - Ports
     - Next
   * - Q_RUN
     - 1
     - 0
     - open while the synchronized QREQn is high
     - Q_REQUEST when it is low
   * - Q_REQUEST
     - 1
     - 0
     - closed
     - Q_STOPPED if quiescent, else Q_DENIED
   * - Q_STOPPED
     - 0
     - 0
     - closed
     - Q_EXIT when the synchronized QREQn is high
   * - Q_EXIT
     - 0
     - 0
     - closed, wake clear asserted
     - Q_RUN
   * - Q_DENIED
     - 1
     - 1
     - closed
     - Q_RUN when the synchronized QREQn is high

QACCEPTn and QDENY are flops that take the value of the next state. QACTIVE
is the OR of a request or fence presented in this cycle and a flop holding
"not quiescent" from the cycle before, so it rises while the clock is stopped.
The ports reopen in the second cycle after the wake clear, and no port is
ready in a cycle where the previous cycle had ``closed`` high.

Model checking
--------------

Both models run with ``make model`` (rumur, generated C compiled with
``-O2 -mcx16``, two threads). Each must finish within five minutes.

.. list-table::
   :header-rows: 1

   * - Model
     - Scope
     - States
     - Time
   * - ``bg_fence_msg``
     - two harts with one port each, two-entry port queues, one micro-TLB
       entry per port, one shared-TLB set of two ways, one walker that holds
       its leaf until the write, one page under two roots of one ASID
     - 1,377,288
     - 46 s
   * - ``bg_stlb_pipe``
     - one shared-TLB set of two ways, three 4 KiB pages and a 2 MiB page
       over two of them, two ports with one-entry queues, one micro-TLB
       entry on port 0, one walker (small build) or two (large build) with
       held leaves and walk faults, global, ASID and vaddr fences
     - 332,352
     - 143 s

Both models check that no translation read before a fence's acceptance
survives, at the fence's completion, anywhere a port can still receive it
(queue entries, micro-TLBs, shared-TLB ways, held leaves, walk results,
lookup answers of the current epoch). They also check that no two valid
ways overlap, that every message arrives in a state that expects it, that
no walk of a key starts while a walk of that key is in flight or its leaf
is held, and (as a rumur liveness property) that from every state all
requests can drain and all fences complete together. The pipeline model
also checks that a request makes at most two shared-TLB lookups between
two fence acceptances.

The message model additionally checks that a request accepted under a satp
that has been fenced since it was written, and not rewritten since, never
receives a translation of the other root.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The message model has one port per hart. The second port of a hart only
  adds interleavings of the same rules.
- The message model has one walker, as in the small build, and lets a
  waiting slot look up again whenever the walker is idle and no fence runs.
  Second walks and the lookup bound are checked with one and two walkers in
  the pipeline model.
- Each hart writes satp once (from root 0 to root 1), and the PTEs are not
  rewritten. Either one takes the message model past the time limit.
- With one page and one ASID, every fence form covers every entry in the
  message model. The forms are told apart only in the pipeline model.
- Permission checks, the walk cache, global entries, Svnapot and the
  per-set superpage flags are not modelled. The walk cache follows the same
  install and drop rules as the shared TLB.
- The pipeline model has a single set, so a scan is one pipeline pass and a
  second fence joining a running scan is not modelled. The install age limit
  is cut from 8 to 2 cycles, and the scan age limit is 2 against 1 in the RTL.
- In the pipeline model one request is transferred and one response is taken
  per cycle, and only port 0 has a micro-TLB entry. A walk reads no PTE. It
  takes any number of cycles, and its leaf (or fault) is chosen at the last
  R beat.
- With two ports, a walk of a waiting slot's key starts only while that slot
  is looking up again, so the join from the wait state is not exercised.

Decisions taken in the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The epoch is kept relative to the current one, so the models hold no
  global counter. A tagged item ages by one at each acceptance and wraps
  after four, as the two-bit field does.
- A PTE read is sampled at any time between AR and R. A read issued before
  acceptance and sampled after it counts as read after acceptance.
- A walk whose leaf is held drops it at acceptance and frees the walker.
- In the pipeline model a write and a drop at the same edge resolve as the
  flops do, with the write winning. Only the valid bits of the install's own
  way and of the overlapping ways are written, so a clear at the same edge is
  not undone for other ways.

Findings
~~~~~~~~

Each counterexample below is also a test of the RTL.

.. list-table::
   :header-rows: 1

   * - Case
     - Model
     - Outcome
     - Test
   * - Lookup granted in the cycle a global clear or scan clears the valid
       bits, done at that edge
     - pipeline
     - Stale hit after done. Fixed by pulsing ``stlb_done`` in the cycle
       after the clearing edge.
     - shared-TLB unit tests ``fence_global`` and ``fenced_hit_is_miss``
   * - Install granted in stage 0 in the acceptance cycle, written in the next
       cycle at the global clear edge
     - pipeline
     - Pre-fence leaf survives. Fixed by dropping that install as well.
     - shared-TLB unit test ``installs_dropped_at_accept``
   * - Refill written in the acceptance cycle
     - pipeline
     - Pre-fence leaf survives in the micro-TLB. The rule against it is
       required.
     - ``AcceptanceRefillTest``, ``RefillRaceTest``
   * - Held install kept across acceptance
     - both
     - Pre-fence leaf installed after the clear. The drop is required.
     - ``QueuedInstallTest``, shared-TLB unit test
       ``installs_dropped_at_accept``
   * - Translated entries not sent back at acceptance
     - message
     - Pre-fence response delivered after done. The replay is required.
     - ``FenceBackpressureTest``, ``WithdrawnResponseTest``
   * - Install written for every attached hart instead of the live-satp ones
     - message
     - Old root's leaf hit by the new address space after the ASID fence.
       The gate is required.
     - ``RootChangeFenceTest``
   * - Lookup ignoring the hart mask
     - message
     - Hart 0 hits hart 1's leaf of another root under the same ASID.
     - ``SharedAsidRootsTest``, ``HartLocalAsidTest``, shared-TLB unit test
       ``hart_mask``
   * - Micro-TLB refill without the satp comparison
     - message
     - Old root's leaf refilled after the satp write.
     - ``SatpChangeTest``
   * - No fence hold
     - message
     - A lookup answer held across four acceptances aliases its epoch. In the
       RTL an answer lives one cycle, but the hold is also what bounds
       replays.
     - ``FenceStormTest``, ``ReplayedFenceTest``
   * - Stage 1 install written in the acceptance cycle
     - pipeline
     - Harmless, since the fence's own clear follows. The rule is kept.
     - no counterexample
   * - Epoch check on shared-TLB lookup answers removed
     - both
     - Harmless, since the covered-hit-as-miss rule already rejects them.
       The check is kept as a second guard.
     - no counterexample
   * - Held leaf not on offer until its write
     - pipeline
     - A second walk of the key starts while the first one's leaf waits. The
       offer window is required.
     - ``miss_tracker`` checker (no start for a live or held key, apart from a
       start of a slot whose hart is outside the walk's start entry, or a root
       start of a slot whose hart left its satp, beside a walk of its key from
       the walk cache), walk counts of ``RandomTrafficTest``
   * - Waiting slot retries without a walker kept for its lookup
     - pipeline
     - A newer miss takes the only walker during the retry, and the request
       makes a third lookup. The queue order of waiting slots is required.
     - ``miss_tracker`` checker (two lookups between acceptances)
   * - Completion without waiting for stale walks
     - message
     - Harmless for ordering. The wait is kept so that a walker is free
       again when done is seen.
     - no counterexample
