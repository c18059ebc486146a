Bluegrass IOMMU microarchitecture
=================================

The IOMMU puts the translation units of Bluegrass-TLB behind four AXI address channels. Each
upstream AR or AW channel has a front end that checks the transaction, asks one of the core's
translation ports for the physical address, and issues the translated transaction downstream
in order. W beats follow their AW through a router per device, and R and B return through a
response unit per device that also makes the block's own error responses. A register file on
APB holds the device settings, the fault queue and the invalidation commands.

Units
-----

======================= ====================================================================
Unit                    Job
======================= ====================================================================
``bg_iommu_top``        flat ports, unit instances, translation core, reset gate, quiescence
``bg_iommu_addr`` (x4)  one address channel: acceptance checks, core request, field FIFO,
                        output queue, downstream issue, error hand-off, drain hold
``bg_iommu_wdata`` (x2) W beats in AW order, forwarded or dropped
``bg_iommu_resp`` (x2)  R and B slices, error responses, completions
``bg_iommu_regs``       APB4 register file, context shadow, interrupt
``bg_iommu_cmd``        command sequencing: fence to the core, drain of older transactions
``bg_iommu_faultq``     8 fault records, four writes per cycle, overflow flag
``bg_qchannel``         the TLB block's Q-Channel unit, with the IOMMU's quiescence
======================= ====================================================================

The units talk through ``bg_iommu_chan_if`` (address channel to response unit: error hand-off
and completions), ``bg_iommu_wout_if`` (AW channel to W router: outcome of each AW in order),
``bg_iommu_drain_if`` (command unit to address channels) and ``bg_iommu_fault_if`` (address
channel to fault queue).

Translation core
----------------

The top instantiates the TLB block's units directly, with the sizes of the IOMMU: four
``bg_port`` with 4 micro-TLB entries, ``bg_miss_tracker``, ``bg_stlb`` with 8 sets of 4 ways,
``bg_walk_cache`` with 8 entries, two ``bg_ptw``, ``bg_axi_rd`` and ``bg_fence``. Core port n
serves channel n (display AR, display AW, camera AR, camera AW), and the two "harts" of the
core are the two devices. The shared TLB's 2,880 bits stay below the flow's memory limit, so
``bg_sram_sp`` keeps them in flops.

We did not factor the units into a core module shared with ``bg_tlb_top``. Such a module puts
every unit one level further down, which changes the hierarchical names that the TLB block's
bound checkers, cover points, formal harnesses, testbench probes and mutant proofs read, so
the released block's tests and proofs would have had to change with it.

The miss tracker's ``WALKER_PER_HART`` parameter is set in the IOMMU. It ties walker d to the
ports of device d, so the camera's two channels never hold both walkers while the display
misses. A device whose AR and AW miss at once is served one walk after the other.

The core sees each device's context as the satp of a hart. Its MODE field is 8 when the
device's mode is Sv39 and 0 otherwise, so a Bare device passes through the core untouched.
Commands use the first fence port of ``bg_fence``, and the second is tied off.

Address channel
---------------

An upstream handshake sends the request to the core port in the same cycle and pushes the
other AXI fields into a two-entry field FIFO beside the core's two-entry port queue. AxREADY
is the AND of the core port's ready, room in the field FIFO, an open count below 16 and the
Q-Channel's open ports, all from flops. The acceptance checks run in the acceptance cycle. A
transaction that fails them still goes to the core, as an M-mode request that touches no TLB,
and its check result travels in the field FIFO, so every transaction keeps its place.

The core's response is taken whenever the two-entry output queue has room, so ``rsp_ready``
never lets a fence withdraw a translation the channel could take. A taken translation that is
not an error, with an empty queue, drives the downstream AxVALID straight from the core's
response flops in the take cycle. If AxREADY is low it is written into the queue and presented
from there, unchanged. This keeps the downstream valid at cycle 1 on a micro-TLB hit.

An error entry (a fault from the core, or a failed acceptance check) stops at the queue head.
The channel counts the transactions it has issued downstream and not yet completed. The error
is handed to the response unit once that count is zero, and it leaves the queue when the
response unit reports its error response done. Faults are rare, so the stall costs nothing
that matters, and it makes per-ID order hold without tracking IDs.

Each channel also keeps an open count, from the upstream handshake to the upstream handshake
of the last R beat or the B, for AxREADY, the device's busy status and the Q-Channel.

Commands and the drain
----------------------

``bg_iommu_cmd`` holds the fence on the core's first fence port until it is accepted, then
waits for the core's done (cycle D). In cycle D every channel latches how many of the
transactions it took from the core up to and including D are still open. From D + 1 a channel
marks every newly taken translation as new and holds it in its output queue while its count
of older transactions is not zero. Older entries, queued or already presented, issue as
usual, and every completion decrements the count because nothing newer has been issued. The
command completes in the first cycle in which every channel's count is zero. The ordering of
one channel under this rule is model-checked in Murphi (see IOMMU channel ordering).

W routing and responses
-----------------------

The W router keeps the outcome of every translated AW in a FIFO of 16 entries, pushed when the
AW leaves the core. It passes upstream W beats only while the head outcome is known, forwards
them through a register slice for a translated AW, and accepts and drops them for an error
AW, pulsing ``drop_done`` at the last dropped beat. It counts beats against AWLEN.

The response unit passes R and B through two-entry register slices, one beat per cycle. For
an error AR it sends AxLEN + 1 SLVERR beats with zero data once the address channel hands the
error over. For an error AW it sends one SLVERR B once the error is handed over and its W
beats have been dropped. Every last R beat and every B taken upstream pulses the channel's
completion.

Q-Channel and reset
-------------------

The top's quiescence is the AND of: no upstream valid or ``psel``, no open transaction, no W
beat owed, no command running, every core port queue empty, no walker busy, the shared TLB
idle and the ordering engine idle. ``bg_qchannel`` closes the address channels, the core's
ports and fence port, and the register port. On wake it clears every valid bit of the core
through the ordering engine before the ports open.

Every handshake output passes through an AND with ``rst_n`` at the top, so nothing is
transferred in any cycle of reset, the first one included.
