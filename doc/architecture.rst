Bluegrass-TLB microarchitecture
===============================

Each of the four ports has a private micro-TLB that answers in the cycle after the request.
Micro-TLB misses go to one shared set-associative TLB held in a single-port SRAM. Shared-TLB
misses go to a miss tracker, which merges identical misses and hands them to one or two
page-table walkers. A walker reads PTEs over the AXI read port, starting from the deepest
non-leaf PTE held in the walk cache. The ordering engine applies fences to every structure,
and the Q-Channel unit lets the power controller stop the block.

Units
-----

===================== =====================================================================
Unit                  Job
===================== =====================================================================
``bg_tlb_top``        flat ports, unit instances, interfaces between units
``bg_port`` (x4)      request handshake, micro-TLB lookup, passthrough, two-entry queue
``bg_utlb`` (x4)      fully associative micro-TLB in flops, satp copy, refill, PLRU
``bg_miss_tracker``   one slot per port, merge, walker allocation, result fan-out
``bg_stlb``           shared TLB pipeline, SRAM wrapper, valid and PLRU flops, fence scan
``bg_walk_cache``     non-leaf PTE cache in flops, probed once per walk start
``bg_ptw`` (x1, x2)   one Sv39 walk, PTE checks, install requests
``bg_axi_rd``         AR arbitration between walkers, R routing by ID
``bg_fence``          fence arbitration, epoch, completion and done
``bg_qchannel``       Q-Channel device side, port closing, wake clear
===================== =====================================================================

Units talk through SystemVerilog interfaces with modports: ``bg_slot_if`` (port queue to
miss tracker), ``bg_lookup_if`` (miss tracker to shared TLB), ``bg_wc_probe_if`` (miss
tracker to walk cache), ``bg_walk_if`` (miss tracker to walker), ``bg_install_if`` (walker to
shared TLB and walk cache), ``bg_inval_if`` (ordering engine to every structure) and
``bg_axi_rd_if`` (walker to AXI port). Library pieces are ``bg_rr_arbiter``,
``bg_plru_logic``, and the wrappers ``bg_sram_sp``, ``bg_sync`` and ``bg_clock_gate``.

Match rule
----------

Every structure uses one match rule. An entry covers a virtual page number when the VPN bits
above its page size are equal. It applies to a context when it is global or its ASID equals
the context's ASID. Shared-TLB and walk-cache entries also carry a two-bit hart mask, and a
lookup from a port of hart ``h`` hits only entries with bit ``h`` set. ASIDs are local to a
hart in the privileged specification, so the mask keeps one hart from using a translation
that only the other hart's page tables produced.

Every install first invalidates the entries of the same structure that overlap the new one
(same ASID or either global, equal VPN bits above the larger of the two sizes), ignoring the
hart mask. An install identical to a valid entry only ORs its hart bit into that entry. Two
entries are identical when they have the same size (level in the walk cache), VPN bits above
that size, G bit, PPN and permission bits, and the same ASID unless both are global. No match
reads the ASID of a global entry, so the two harts share one copy of a global page although
they run under different ASIDs. The entry keeps the ASID field of the latest install. The new
entry takes the first overlapping way, else an invalid way, else the PLRU victim. This keeps
every lookup free of multiple hits even when page tables change without a fence.

Port queue and micro-TLB
------------------------

A port holds its requests in a two-entry in-order shift queue. The head's flops drive the
response outputs. An entry keeps its request and the satp at transfer until its response is
taken, and holds the result once translated. A micro-TLB hit enters the queue translated. A
miss enters it pending, and the miss tracker translates the oldest pending entry of each
port. A port whose newest entry is pending takes no new request.

The micro-TLB is compared against the incoming address in the request cycle. Its entries are
not ASID-tagged. Replacement is tree PLRU, touched by every hit and every refill. A refill
takes the first entry that overlaps it, else the lowest invalid entry, else the PLRU victim.
The micro-TLB holds the satp it was filled under, and an entry hits only when the live satp
equals that copy. When the live satp differs, the micro-TLBs of that hart drop every entry at
the next edge and take the new satp. A refill is written only if the satp captured with the
request equals the copy, the live satp equals the copy in the write cycle (so a satp change at
the same edge wins over the refill), the translation is of the current epoch, and no fence is
accepted in that cycle.

Shared TLB
----------

Every entry is indexed by the low VPN bits of the 4 KiB page that was walked, whatever its
page size. A superpage or 64 KiB entry therefore sits in the set of the access that walked it,
with a size field that masks the low tag bits. Another page of the same superpage that indexes
a different set misses and walks again, usually reading one PTE because of the walk cache.
Every lookup is one SRAM read.

One SRAM word holds a whole set. Per way it holds the tag, ASID, G, size, PPN, R, W, X, U, D
and the hart mask (92 bits in the small build and 90 in the large one). Valid bits, tree PLRU
bits and a per-set "holds a superpage" flag are flops. The SRAM has one port and no write
mask, so an install reads the set, merges the new way and writes the word back. The shared TLB
keeps no copy of an install. The walker holds its leaf until the cycle of the write, which is
also the install handshake's ready, so a leaf waiting for its write is still known to the miss
tracker (see Miss tracker and walkers).

The pipeline has two stages behind arbitration. In stage 0 one requester wins the SRAM and
the set's valid bits are read. Lookups are served round-robin over the ports and go ahead of
installs. An install that has waited 8 cycles takes the next two free SRAM cycles. Global and
ASID fence work takes the SRAM ahead of everything. In stage 1 the ways are compared, the hit
way is selected and PLRU is updated. In the same stage the miss tracker runs the permission
check, compares the slot's key with the walks in flight, probes the walk cache and starts a
walker, so the first AR leaves in cycle 3.

Miss tracker and walkers
------------------------

A slot first asks for a shared-TLB lookup. A shared-TLB entry only describes the live satp
of the harts in its mask, so a slot whose hart has changed satp since the request was
transferred treats a hit as a miss and makes no walk-cache probe. Each port queue entry keeps a
bit that is set in any cycle in which the hart's satp differs from the captured one, because a
hart that writes the captured satp back compares equal again while the shared TLB and the walk
cache may hold another table's entries under that ASID. Such a slot's walk starts from the
captured root, and it joins or takes only a walk with an equal key that also started from the
root. Each walker's record keeps that flag, and the hart mask that the walk-cache probe
returned with the walk's start point (the hit entry's mask, or both harts for a walk from the
root). Another hart's pointers under the same ASID may come from another root, so a walk from
a walk-cache entry serves only the harts of that entry. On a miss the slot compares its key
(VPN, satp MODE, ASID and root PPN) with the record of each walker, from registers and the
hart's live satp. A record matches when the keys are equal, the slot's hart is in its mask
and, for a slot whose hart has left its satp, the walk started from the root. A record stays
valid from the walk's start until the walk's leaf has been written into the shared TLB, or
until a fence is accepted.

- A matching walk that is still in flight is joined.
- A matching walk that ends in this cycle (its last R beat arrives), or whose leaf
  waits for its shared-TLB write, gives its result to the slot at once. The walker holds that
  leaf and stays busy until the write, so the record cannot be overwritten by a new walk.
- Otherwise the slot starts a walk on a free walker, if no older waiting slot needs it and no
  fence is running.
- Otherwise the slot waits. It joins or takes a result as soon as a matching one appears,
  and it looks the shared TLB up again only once a walker is kept for it.

The miss tracker's ``WALKER_PER_HART`` parameter ties walker ``d`` to the two ports of hart
``d``, for a block in which one hart must never wait for walks of the other. It is legal only
with one walker per hart, and elaboration stops with an error otherwise. With it set, a slot
starts a walk only on its own hart's walker and only when that walker is free, and a waiting
slot counts only the waiting slots of its own hart ahead of it. A slot still joins or takes
the result of a matching walk on either walker. Two misses of different pages on one
hart are then walked one after the other. ``bg_tlb_top`` leaves the parameter clear, and the
allocation above is unchanged.

A waiting slot goes back to the lookup only when it is sure to start a walk, join one or take
a result there, so a request makes at most two lookups between two fence acceptances. The
same rules mean that no second walk of a key starts while a walk of that key is in flight or
its leaf waits for its write, which matters most when both harts run one process. The
exceptions are a slot of a hart outside the record's mask, which starts from its own
walk-cache entry or the root, and a slot whose hart has left its satp, which starts from the
root. Both run beside a walk of their key that started from the walk cache. When a walk
ends, every attached slot gets the leaf with its own permission check, its micro-TLB is
offered a refill, and the walker holds one shared-TLB install.

A walk installs into the shared TLB and the walk cache for every hart in its record's mask
whose live satp equals the walk's satp, sampled in the cycle of the leaf's R beat for the
shared TLB and in the cycle after a non-leaf PTE's R beat for the walk cache. A request
replayed after a fence under an old satp therefore never leaves the old address space's page
under a reused ASID, and two harts that run one process share each other's walks from the
root and from walk-cache entries held for both.

A walker issues one single-beat read per level with ARID equal to its index. When both walkers
want the AR channel in one cycle, the older walk goes first. R data is checked in the cycle it
arrives and the next AR is registered at that edge, unless a fence is accepted in that cycle,
which stops the AR of a new walk or of the next level. Walker registers sit behind
``bg_clock_gate``.

Ordering engine
---------------

When a fence is accepted, the two-bit epoch advances and every structure reacts in that cycle.

- Every micro-TLB drops the covered entries, and no refill or install is written.
- Every install held by a walker for the shared TLB or walk cache is dropped, and no walk's
  result is given to a slot any more.
- Walks in flight become stale. A stale walk finishes its outstanding read and then answers
  and installs nothing.
- Every translated queue entry that has not been taken goes back to pending, and every slot
  restarts from its port's oldest pending entry.
- No walk starts until the fence completes.
- The shared TLB applies the fence. The global form clears every valid bit in one cycle. The
  ASID-only form scans every set, one per cycle, at top priority. The vaddr forms read the
  vaddr's own set and every set flagged as holding a superpage. A vaddr scan step that has
  waited one cycle behind lookups takes the next SRAM cycle, so a set costs at most two cycles.
  A lookup hit that a running fence covers is treated as a miss. The walk cache clears in one
  cycle for the global and ASID-only forms.

The fence completes once the shared TLB reports its invalidation finished and no stale walk
is outstanding. Nothing waits for response ready. Each queue entry counts the acceptance
cycles that sent it back, one per cycle even when both harts' fences are accepted in it. A
fence is held while an entry with a count of two is still pending, so no request is sent back
by more than two acceptances. A request that is transferred while a fence runs and needs a
walk waits for that fence to complete, which the response bound of the interface allows for.

The protocol between fences, walks, installs and responses is model-checked. The models and
their findings are described in Ordering and replay, under Model checking.

Activity
--------

Power is spent mostly on SRAM reads and walks, so both are gated on real work. The shared TLB
is read only after a micro-TLB miss and the walk cache only after a shared-TLB miss. With
every port idle the SRAM chip enable, the walk-cache probe enable and each walker's clock-gate
enable stay low, and no valid, PLRU or satp-copy flop changes.
