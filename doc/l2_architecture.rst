L2 microarchitecture
====================

The L2 is built around one three-stage pipeline that owns the tag and directory SRAM, a table
of transaction entries that owns every line with a transaction in flight, and a data array with
the line buffers that move data between the links, the array and memory. Each core's TileLink
link has its own client unit. This note describes how those units work together. The ports,
messages and ordering rules seen from outside are in the L2 interface specification.

Units and interfaces
--------------------

.. code-block:: text

     core 0 link        core 1 link              memory port (AXI4 manager)
         |                   |                          ^
   +-----v-----+       +-----v-----+              +-----+-----+
   | client 0  |       | client 1  |              | bg_l2_mem |
   | A C E in  |       | A C E in  |              +--^-----+--+
   | B D out   |       | B D out   |     requests    |     | R beats, W beats
   +--+--+--+--+       +--+--+--+--+   completions   |     |
      |A |C |B,D          |  |  |                    |     |
   +--v--v--------------------v--------+  alloc   +--+-----v--+
   | bg_l2_pipe: arbiter, busy check,  |--------->| bg_l2_entry|
   | tag SRAM, compare, directory,     |<---------| table      |
   | victim, PLRU, counters            |  retire  +-----+------+
   +----------------+------------------+   busy         | moves
                    | array operation                   |
             +------v-------------------------------------v-----+
             | bg_l2_data: data SRAM, fill and writeback buffers |
             +---------------------------------------------------+

.. list-table::
   :header-rows: 1

   * - interface
     - between
     - carries
   * - ``bg_l2_a_if``
     - client, pipeline, data array
     - the head of a core's A queue, its verdict, and a Put's bytes
   * - ``bg_l2_c_if``
     - client, pipeline, entries, data array
     - a complete C message with its line, and GrantAcks
   * - ``bg_l2_b_if``
     - entries, client
     - probe requests to one core
   * - ``bg_l2_d_if``
     - pipeline, entries, client
     - pushed and requested D messages, D room and its reservations
   * - ``bg_l2_entry_if``
     - pipeline, entries
     - allocation, busy lines and ways, absorbed Releases, retirement
   * - ``bg_l2_array_if``
     - pipeline, data array, clients
     - one data array operation a cycle, and the line a read returns
   * - ``bg_l2_buffer_if``
     - entries, memory port, clients, data array
     - buffer moves, refill beats in, writeback beats out, fill beats to D
   * - ``bg_l2_mem_if``
     - entries, memory port
     - memory requests and their completions

Sizes
-----

.. list-table::
   :header-rows: 1

   * - parameter
     - build
     - stress
   * - ``SETS`` x ``WAYS``
     - 512 x 8
     - 16 x 4
   * - ``ENTRIES``
     - 8
     - 4
   * - tag bits per way
     - 25
     - 30
   * - way in the tag row (tag, valid, dirty, poison, two presence bits, trunk)
     - 31 bits
     - 36 bits
   * - tag SRAM
     - two macros of 256 rows x 248 bits, one per half of the sets
     - one array of 16 x 144 bits
   * - data SRAM
     - 16 banks of 256 lines x 512 bits, two macros each
     - one array of 64 lines x 512 bits

A line of way ``w`` in set ``s`` is stored at index ``{w, s}`` of the data array. In the build
the top four index bits choose the bank and the low eight the row, so a line read or write
enables the two macros of one bank. Replacement state is a tree PLRU of ``WAYS - 1`` bits per set
in flops, so a hit that changes no directory state writes no tag row.

Pipeline
--------

Every request passes three stages. One operation can be in each stage.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0
     - arbitration, busy-line check, room checks, tag row read
   * - S1
     - tag compare, directory decision, victim choice, new row, entry choice
   * - S2
     - tag row write, data array operation, D push, entry allocation, verdict

Arbitration priority in S0 is retirement requests of the entries, then Releases of the two
cores in turn, then A requests of the two cores in turn, then the I/O port and maintenance. A
candidate is picked only if it is eligible in this cycle, so a blocked request never holds up
another port. A candidate is eligible when all of these hold:

- The operation in S2 does not write the tag row in this cycle, because the tag SRAM has one
  port.
- No operation in S1 or S2 has the same set. This set-conflict stall replaces a bypass. An
  operation reads a row only after every earlier operation on that set has written it.
- For A and I/O requests, no active entry holds the request's line, either as its line or as the
  victim it is evicting. A Release whose line an active entry holds is not blocked. It is handed
  to that entry in S0 (absorbed) under the same tag-port and set-conflict conditions, and never
  enters S1. It waits while that entry's answer is being sent from the fill buffer, because its
  data would otherwise replace beats the answer has not sent yet.
- For requests that can take an entry, more entries are free than operations in S1 and S2 that
  can take one, so allocation in S2 never fails. The requests of one core, counting its active
  entries and its operations in S1 and S2, hold at most ``ENTRIES - 1`` entries. A core that
  holds D back keeps its entries, and the other core must still find one.
- For requests that can push a D message to a core, that core has more free D header positions
  (and, for an A request, more free line slots) than the pipeline has reserved for operations
  in S1 and S2. An operation that turns out not to push (it allocates an entry without
  answering, or is retried) gives its room back in S2.

With a one-port tag SRAM, an operation that writes its row keeps the next operation out of S0
in its S2 cycle. Operations on different sets therefore enter at least every second cycle even
when every one writes, and every cycle when none does. Operations on one set enter every third
cycle.

Directory decision
~~~~~~~~~~~~~~~~~~

The decision in S1 follows the directory table of the interface specification. The result is
one of:

- Done in one pass. A Get hit that needs no probe pushes AccessAckData with its beats from a line
  slot. A Release of a line no entry holds rewrites the way, writes a ReleaseData line into the
  array from the C line buffer, and pushes ReleaseAck. An atomic or hint pushes its denied
  answer.
- An entry. Every Acquire, every Get or Put hit that needs a probe or a merge, and every miss
  takes one. An AcquireBlock hit that needs no probe also pushes its GrantData from a line slot
  in S2, so only the GrantAck is left to the entry. A hit reads its line into the entry's fill
  buffer when the answer needs the L2's data or a Put is merged.
- Retry. A miss whose set has no way free of active entries returns to its port and is
  presented again. With no more entries than ways, as in both configurations, a set can only
  be full of active entries when the entry table is full, and then no A request enters, so a
  retry needs a configuration with more entries than ways.

Victim choice on a miss: an invalid way, else the PLRU choice among ways no core holds, else the
PLRU choice among all ways, always leaving out the ways of active entries in the set. A dirty
victim is read into the entry's writeback buffer in S2, before anything can overwrite the way.

Only a Release that changes its way's state and a retirement write a row. An A hit changes
nothing in the row, because its directory change is written by its entry's retirement.

The present and dirty line counters change only when a row is written, by the difference
between the old and new state of the one way written.

Init sweep
~~~~~~~~~~

After reset, and again on every wake from the Q-Channel's stopped state, the pipeline writes
every tag row invalid, both macros in parallel, and resets the PLRU flops and the line
counters. No port takes anything until the sweep is over, which takes ``SETS / 2`` cycles in
the build plus a few cycles of synchronizer and handshake.

Transaction entries
-------------------

An entry holds one line from allocation to retirement, and its victim line when a miss evicts a
valid line. Both are in the busy-line table for the whole transaction. The entry owns the
directory state of both lines while it is active, and tracks it:

- A probe answer's param gives the core's new permission. A core left at N loses its presence
  bit, and a core that leaves T clears the trunk bit.
- An absorbed Release changes the same bits by its param. The entry sends ReleaseAck to that core
  as soon as the D sender takes it, without waiting for anything else.
- Probe or Release data for the entry's line goes into the fill buffer and makes the line dirty.
  Data for the victim goes into the writeback buffer and makes the victim need a writeback. A
  move from a C line buffer wins over an array read landing in the same buffer in the same cycle,
  because the C data is newer.

The entry sends its probes through each core's B sender, at most one per line per core. It asks
the memory port for a refill at allocation, and for the victim's writeback once every probe of
the victim is answered and the victim is dirty in the L2 or came back dirty. A poisoned victim
is never written back.

The answer goes to the requesting core's D sender once every probe of the line is answered. Its
beats come from the fill buffer, each as soon as it is valid, so GrantData and AccessAckData of a
miss stream while the refill arrives. The client reports when the last beat has left.

An entry asks to retire once its answer has left, its GrantAck has come (Acquires), its
ReleaseAcks have been sent, every probe is answered, and every memory transfer it started has
completed (a writeback or write-around holds its line until B). The retirement passes the
pipeline, rewrites the entry's way with the line's final directory state and, where the data
changed, writes the fill buffer into the way. The refill of a miss is therefore written into
its way only after the victim has left it, and the victim's data never enters the way.

Registers and Q-Channel
-----------------------

The register file (``bg_l2_regs``) sits on the APB port. Its ``pready`` passes the top's reset
gate like every other handshake output, and ``irq`` comes straight from its flop. The
maintenance unit is not built yet, so the register file sees it as never busy and never done,
and a MAINT_CMD write starts nothing. MAINT_BUSY still rises at that write and stays high,
because the register file clears it only at the unit's done.

The error record takes one event per source and cycle. When several sources report in one
cycle, the lowest-numbered one is recorded and the others are counted.

.. list-table::
   :header-rows: 1

   * - source
     - event (unit)
     - cause
     - address
   * - 0
     - refill with an error response (entry table)
     - 1 refill
     - the entry's line
   * - 1
     - writeback with an error response (entry table)
     - 2 writeback
     - the victim line
   * - 2
     - poisoned victim dropped (entry table)
     - 3 poison drop
     - the victim line
   * - 3
     - atomic or Intent answered in S2 (pipeline)
     - 4 unsupported
     - the request's byte address
   * - 4
     - Release from a core the directory does not show holding the line (pipeline)
     - 5 protocol
     - the Release's address
   * - 5, 6
     - probe answer or absorbed Release from core 0 or 1 that no entry expects (entry table)
     - 5 protocol
     - the message's address
   * - 7, 8
     - GrantAck from core 0 or 1 that no entry waits for (entry table)
     - 5 protocol
     - 0, because E carries no address

The pipeline counts lookups and misses in S2 of the pass that completes an A request. A
retried request is therefore counted once, with the hit or miss of its last pass. Atomics and
Intent are not counted. Probes are counted when the B senders take them, up to one per link
per cycle, and writebacks when the memory port takes the request.

The Q-Channel is the TLB block's ``bg_qchannel``. The L2 is quiescent when all of these hold:

- no entry is active and the pipeline holds no operation,
- both clients are idle (no A or C message held or being received, no D header queued or beat
  in flight, no probe waiting for B),
- no APB access is open (``psel`` low),
- the present and dirty line counters are both 0.

Quiescence does not wait for the init sweep. The sweep runs again on every wake, so a stop
request during the sweep can be accepted without losing anything.

Once the synchronized ``qreq_n`` falls, both A channels and the register port close. The B, C,
D and E channels and the memory port stay open, so that transactions already in an entry can
finish. Each client therefore has one open input for its A channel and one for C and E.
Requests already complete in a client's A queue still enter the pipeline, and the L2 then
denies because the client is not idle.

The exit from the stopped state (``wake_clear``) restarts the init sweep. The sweep flag rises
at the same edge at which the Q-Channel returns to run, so no port opens in between.
``bg_qchannel`` leaves reset in the stopped state and exits only once a high ``qreq_n`` has
passed its synchronizer. With ``qreq_n`` high at reset, the sweep that reset started is
restarted a few cycles later, and the ports open 4 cycles after the last sweep row (260
cycles after reset in the build, 20 in the stress configuration). With ``qreq_n`` low the L2
stays stopped, with ``qaccept_n`` low, until ``qreq_n`` rises.

``qactive`` is the OR of every A, C and E valid of both links, ``psel`` and the registered
negation of quiescence. The I/O port's valids are left out while that port is closed.

Line buffers
------------

.. list-table::
   :header-rows: 1

   * - buffer
     - where
     - holds
   * - A line buffer, two per core
     - client
     - a Put's bytes and byte mask until its verdict
   * - C line buffer, one per core
     - client
     - a ProbeAckData or ReleaseData line until it is taken
   * - line slot, two per core
     - client
     - a hit's line for the D sender
   * - fill buffer, one per entry
     - data array
     - the entry's line: refill beats, a hit's line, probe and Release data, a merged Put
   * - writeback buffer, one per entry
     - data array
     - the victim's line, or a Put's bytes and mask

Latency
-------

A hit with no probe is taken from the A queue in the cycle after its handshake, reads its tags in
S0, reads its data in S2, and its line is in a slot two cycles later, so the first D beat is
valid five cycles after the A handshake. A ReleaseData reaches S0 in the cycle after its last
beat, and its ReleaseAck is valid four cycles after that beat.
