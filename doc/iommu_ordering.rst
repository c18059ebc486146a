IOMMU channel ordering
======================

Each of the four upstream address channels (display AR, display AW, camera AR,
camera AW) has its own front end, ``bg_iommu_addr``, and its own share of
``bg_iommu_resp`` (the R slice for an AR channel, the B slice for an AW
channel). The front end talks to one port of the translation core, which keeps
a two-entry in-order queue per port. The rules below keep every transaction in
its place on the channel, errors included, and make an invalidation command
wait for the DMA that may still use a translation from before it.

We fixed these rules first and then wrote a Murphi model of one channel and
the RTL of the front end and the response unit from them side by side. The
first model run ended a few minutes after the front end's first RTL was
committed, so the model did not run ahead of that RTL as planned. It found no
counterexample to the rules, and the RTL was not changed because of it. The
rules below are the ones the model was run with.

Acceptance and take
-------------------

An upstream AxVALID/AxREADY handshake sends the request to the core port in
the same cycle and pushes the other AXI fields into a two-entry field FIFO
beside the core's port queue. AxREADY is high when the core port is ready, the
field FIFO is not full, the open count is below its limit and the Q-Channel
has not closed the ports.

A transaction that fails the acceptance checks (device mode Off, or an INCR
burst that leaves its 4 KiB page) still goes to the core, as an M-mode request
that is answered in the next cycle and touches no TLB. Its error cause waits in
the field FIFO. Every transaction therefore passes the core in acceptance
order.

The front end holds ``rsp_ready`` high whenever its output queue has room, so
a translation it can take is never withdrawn by the core. The core's response
joined with the head of the field FIFO is taken at the ``rsp`` handshake. A
page fault or access fault from the core, or an acceptance error, makes the
taken entry an error entry, and its fault record goes to the fault queue in
the take cycle.

Issue
-----

The output queue is a two-entry FIFO. When it is empty, the taken entry is not
an error entry and issue is allowed, the downstream AxVALID is driven from the
core's response flops in the take cycle. If AxREADY is low, the entry is
written into the queue and presented from the queue head from the next cycle,
unchanged, until AxREADY. In every other case entries are presented from the
queue head in order. A presented AxVALID is never lowered.

Errors
------

An error entry stops at the queue head, and nothing behind it issues. It is
handed to the response unit only when the channel's issued count (issued
downstream and not yet completed) is zero. The response unit then sends the
error response:

- a read gets AxLEN + 1 beats with RRESP SLVERR and RLAST on the last,
- a write gets one B with BRESP SLVERR, after every W beat of its AW has been
  accepted and dropped.

The entry leaves the queue when its error response has completed, and only
then can the next entry issue. Downstream SLVERR and DECERR responses pass
through unchanged.

A transaction completes at the upstream handshake of its last R beat or of
its B, whether the response was passed through or made by the block.

Invalidation commands
---------------------

A command is sent to the core's fence port. Let D be the cycle in which the
core pulses ``done`` for that fence. Between the fence's acceptance and D the
core can still return translations from a PTE read before acceptance, and
after D it returns none. We therefore call every transaction taken up to and
including cycle D old, and every transaction taken after D new.

- At D each channel latches ``old_left``, the number of its old transactions
  not yet completed. A completion in cycle D is already left out of it.
- From D + 1 until the channel's ``old_left`` is zero, a new entry is neither
  issued downstream nor handed off as an error. It waits in the output queue,
  and so does every entry behind it.
- Old entries, queued or already presented, issue as usual.
- Every completion after D, while the channel holds, is an old one and
  decrements ``old_left``.
- A channel's hold is released at the closing edge of the cycle in which its
  own ``old_left`` reaches zero. The command completes in the first cycle in
  which ``old_left`` is zero on every channel, at D + 1 at the earliest.

A channel that has drained may issue new entries while another channel still
holds, because every translation it takes after D is from after the fence.

Completion never waits for the channel to be idle, so steady DMA cannot starve
a command.

Guarantees
----------

With these rules, on every channel:

- the responses of one ID, error responses included, complete in the order in
  which their transactions were accepted upstream,
- after a command completes, no old transaction is issued, presented or
  outstanding, and no translation from a PTE read before the command's fence
  was accepted is issued or outstanding,
- with a downstream subordinate that eventually answers and an upstream
  master that eventually takes its responses, every transaction and every
  command completes.

Model checking
--------------

The model is ``model/bg_iommu_channel.m`` and runs with ``make model``
(rumur, generated C compiled with ``-O2 -mcx16``, two threads). It must finish
within five minutes.

Every rule of the model is one clock cycle with freely chosen inputs:
upstream acceptance with its ID and error, the core's answer (fresh, or stale
while the fence window allows it), downstream AxREADY, a downstream response
for either ID, upstream response ready, and the command's acceptance, ``done``
and the other channels' drain. Decisions read the state at the start of the
cycle, and updates happen at the closing edge.

.. list-table::
   :header-rows: 1

   * - Model
     - Scope
     - States
     - Time
   * - ``bg_iommu_channel``
     - one read channel, four upstream transactions of two IDs, core port
       queue and field FIFO of two entries, output queue of two entries with
       the bypass, one-entry response slice, at most one error transaction,
       one command, and one flag for the other channels' old transactions
     - 104,943
     - 59 s

Four transactions is the smallest number that can fill the output queue
while one transaction is downstream and one waits at the core. Each
transaction records, as ghost state, its acceptance order (its index), whether
its translation is stale (PTE read before the fence's acceptance) and whether
it was taken after D.

The model checks that:

- each upstream completion has no earlier accepted transaction of its ID still
  open,
- a presented AxVALID is never lowered, and AxVALID is only presented for a
  queued translation that is not an error entry,
- no new transaction completes while the command holds, and ``old_left``
  always equals the number of old transactions open,
- when the command completes no old transaction is open and no stale
  translation is open or held by the core,
- the output queue, the core queue and the response slice never overflow,
- no state stutters, which is rumur's default deadlock check.

Every transition except the restart of a finished run moves a transaction
forward, moves the command forward or changes a presented AxVALID or a core
answer in one direction only. Apart from the restart, the state graph is
therefore acyclic, and a state from which the run cannot finish leads to a
state whose only transitions return to itself. The stutter check then reports
it as a deadlock. A finished run (every transaction complete and no command
running) is checked to be quiescent and starts again, so it is not reported.
A run of the model with a rumur liveness property (every transaction and the
command complete) in place of its cover statements explored the same 104,943
states in 251 s. That is too close to the limit, so the committed model relies
on the stutter check.

Cover statements confirm that the run reaches an old entry queued behind a
presented one during the hold, an old error entry waiting for the issued
count during the hold, a held new error entry, a stale translation open during
the hold, a later downstream response of the other ID overtaking an earlier
one, and every structure occupied at once.

Decisions taken in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``rsp_ready`` is computed from the output queue count at the start of the
  cycle, so a take never depends on downstream AxREADY in the same cycle.
- The bypass is used only when the output queue is empty at the start of the
  cycle. An entry taken in the cycle that empties the queue is queued and
  presented from the next cycle.
- The error hand-off needs the issued count to be zero at the start of the
  cycle. Its response is in the slice from the next cycle, so no downstream
  response can meet it there.
- The response slice takes a downstream beat when it is empty or is emptied
  in the same cycle.
- The hold is released at the closing edge of the completion cycle. A variant
  that releases it within the completion cycle was also run, with no error
  (104,609 states, 63 s).
- The core answers its oldest pending entry at any closing edge from the
  request's acceptance cycle on. An answer presented in a cycle from A + 1
  (A being the fence's acceptance cycle) to D may be stale. At acceptance the
  core sends every untaken translated entry back to pending, as it does in
  its own design, and at D it sends back any untaken stale one, so nothing
  stale is presented after D.
- Every translation held at acceptance, taken or not, is marked stale.
- Acceptance errors and core faults are one fault bit, chosen at acceptance.
  At most one transaction of a run is an error transaction.
- The other channels are one flag, set or not at D and cleared by the
  environment in any later cycle. The model holds the channel until the
  command completes. The design releases each channel's hold when its own
  ``old_left`` reaches zero, which is the model's case of the flag cleared in
  the same cycle.

Planted faults
~~~~~~~~~~~~~~

Each fault was planted in a scratch copy of the model. Steps are the cycles in
rumur's counterexample. Each case becomes a directed test of the RTL.

.. list-table::
   :header-rows: 1

   * - Fault
     - Steps
     - Counterexample
     - Directed test
   * - Error entry handed off without waiting for the issued count to be zero
     - 5
     - An ID 0 error response completes while an earlier ID 0 read is still
       downstream.
     - Accept an ID 0 read, then an ID 0 read with an acceptance error, and
       hold back the first read's R. The SLVERR must follow the first read's
       last R beat.
   * - Hold applied to old entries too, lowering a presented AxVALID
     - 3
     - ARVALID of an old read, presented in cycle D with ARREADY low, is
       lowered in D + 1.
     - Accept a command in the cycle a read is accepted, with done in the
       next cycle and ARREADY low. ARVALID must stay high until ARREADY, and
       the command completes after the read's response.
   * - Takes from the acceptance cycle on counted as new (boundary at
       acceptance instead of D)
     - 3
     - A stale translation taken at D is held as new, the command completes,
       and the stale read is still queued.
     - Answer a read with a translation from before the command and take it
       in every cycle from acceptance to done, with ARREADY low. The command
       must not complete before that read has completed.
   * - Every issue stopped from D until the old transactions drain, presented
       AxVALID kept
     - 6
     - Deadlock. An old read queued behind the presented one never issues,
       so ``old_left`` stays at one.
     - Fill the output queue with two translations, the first presented with
       ARREADY low, then let done arrive and raise ARREADY. Both old reads
       must issue, a read taken after done must wait, and the command must
       complete once both old reads have responded.
   * - New error entry handed off during the hold
     - 5
     - A new error response completes during the hold and is counted as old.
     - Let done arrive while the channel still has old transactions, and
       accept a transaction with an acceptance error in that cycle or later.
       Its SLVERR must wait until the channel's old transactions have
       completed.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Every transaction is one beat. Multi-beat error responses, and the rule
  that error R beats never split a downstream burst, are not modelled.
- The model is a read channel. For a write channel the wait for the W beats
  of an error AW only delays its B, which the model already covers with
  upstream ready held low. W routing is not modelled beyond that.
- The open count limit, the Q-Channel and reset are not modelled. The
  transaction count bounds the open count.
- A run has at most one error transaction and one command. Two errors in the
  output queue and a command accepted while another runs are not covered.
- The other three channels are one flag, and the fault queue is not
  modelled.
- The core is an in-order port whose answers take any number of cycles. Its
  own ordering and replay rules are covered by its own models (see Ordering
  and replay).
