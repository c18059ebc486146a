import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from stlb_model import (NUM_HARTS, NUM_PORTS, PAGE_1G, PAGE_2M, PAGE_4K, PAGE_64K,
                        VPN_WIDTH, ASID_WIDTH, Fence, Inputs, Leaf, StlbModel, leaf_with)

LEAF_WIDTH = 95
PERM_ALL = 0b11111
IDLE_FENCE = Fence(0, 0)
WATCHDOG_CYCLES = 20000
# After a write or a drop a walker is idle for a cycle, and its next leaf needs a start and a
# PTE read, so its install port stays low for at least two cycles.
INSTALL_GAP = 2
INSTALL_WRITE_BOUND = 11


def pack(values, width):
    total = 0
    for position, value in enumerate(values):
        total |= (value & ((1 << width) - 1)) << (position * width)
    return total


class Harness:
    """Drives bg_stlb_tb like the miss tracker, walkers and ordering engine would, and
    checks every output against the cycle model in every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.sets = int(os.environ["STLB_SETS"])
        self.ways = int(os.environ["STLB_WAYS"])
        self.walkers = int(os.environ["STLB_WALKERS"])
        self.model = None
        self.cycle_count = 0
        self.lookups = [None] * NUM_PORTS  # (vpn, asid, hold)
        self.install_queue = [[] for _ in range(self.walkers)]
        self.fence_queue = [[] for _ in range(NUM_HARTS)]
        self.fence_open = [False] * NUM_HARTS
        self.fence_accepted_at = [None] * NUM_HARTS
        self.done_at = [[] for _ in range(NUM_HARTS)]
        self.clear_all_next = False
        self.responses = []  # (cycle, port, vpn, asid, hit, leaf)
        self.granted_vpn = [None] * NUM_PORTS
        self.install_gap = [0] * self.walkers
        self.offered_at = [None] * self.walkers  # first offer of the head install
        self.offered_in_fence = [False] * self.walkers
        self.installs_written = []  # (first offer, write, walker, leaf)
        self.installs_dropped = []  # (first offer, acceptance, walker, leaf)
        self.grant_cycles = []
        self.sram_reads = 0

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        self.dut.rst_n.value = 0
        self._drive_idle()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model = StlbModel(self.sets, self.ways, self.walkers)

    def _drive_idle(self):
        dut = self.dut
        dut.req_valid.value = 0
        dut.req_vpn.value = 0
        dut.req_asid.value = 0
        dut.install_valid.value = 0
        dut.install_leaf.value = 0
        dut.install_harts.value = 0
        dut.fence_accept.value = 0
        dut.fence_use_vaddr.value = 0
        dut.fence_use_asid.value = 0
        dut.fence_vpn.value = 0
        dut.fence_asid.value = 0
        dut.fence_running.value = 0
        dut.clear_all.value = 0

    # STIMULUS
    def lookup(self, port, vpn, asid, hold=False):
        self.lookups[port] = (vpn, asid, hold)

    def install(self, walker, leaf, harts):
        # A walk whose hart mask is empty ends without an install, so nothing is offered.
        if harts:
            self.install_queue[walker % self.walkers].append((leaf, harts))

    def fence(self, hart, fence):
        self.fence_queue[hart].append(fence)

    def clear_all(self):
        self.clear_all_next = True

    # ONE CYCLE
    async def cycle(self):
        dut = self.dut
        req_valid = [self.lookups[p] is not None for p in range(NUM_PORTS)]
        req_vpn = [self.lookups[p][0] if req_valid[p] else 0 for p in range(NUM_PORTS)]
        req_asid = [self.lookups[p][1] if req_valid[p] else 0 for p in range(NUM_PORTS)]
        accept = [bool(self.fence_queue[h]) and not self.fence_open[h] for h in range(NUM_HARTS)]
        # The walker masks its offer in an acceptance cycle and drops it at that edge.
        offering = [bool(queue) and gap == 0
                    for queue, gap in zip(self.install_queue, self.install_gap)]
        install_valid = [offer and not any(accept) for offer in offering]
        install_leaf = [queue[0][0] if queue else Leaf(0, 0, 0, 0, 0, 0)
                        for queue in self.install_queue]
        install_harts = [queue[0][1] if queue else 0 for queue in self.install_queue]
        fences = [self.fence_queue[h][0] if accept[h] else IDLE_FENCE for h in range(NUM_HARTS)]
        clear_all = self.clear_all_next

        dut.req_valid.value = pack(req_valid, 1)
        dut.req_vpn.value = pack(req_vpn, VPN_WIDTH)
        dut.req_asid.value = pack(req_asid, ASID_WIDTH)
        dut.install_valid.value = pack(install_valid, 1)
        dut.install_leaf.value = pack([leaf.pack() for leaf in install_leaf], LEAF_WIDTH)
        dut.install_harts.value = pack(install_harts, 2)
        dut.fence_accept.value = pack(accept, 1)
        dut.fence_use_vaddr.value = pack([f.use_vaddr for f in fences], 1)
        dut.fence_use_asid.value = pack([f.use_asid for f in fences], 1)
        dut.fence_vpn.value = pack([f.vpn for f in fences], VPN_WIDTH)
        dut.fence_asid.value = pack([f.asid for f in fences], ASID_WIDTH)
        dut.fence_running.value = int(any(self.fence_open))
        dut.clear_all.value = int(clear_all)

        await ReadOnly()
        inputs = Inputs(req_valid, req_vpn, req_asid, install_valid, install_leaf,
                        install_harts, accept, fences, clear_all)
        expected = self.model.step(inputs)
        self.check(expected)

        # Bookkeeping from what was seen in this cycle
        cycle = self.cycle_count
        grant = expected.req_grant
        if expected.sram_enable:
            self.sram_reads += 1
        if expected.rsp_valid:
            port = expected.rsp_port
            vpn, asid = self.granted_vpn[port]
            self.responses.append((cycle, port, vpn, asid, expected.rsp_hit, expected.rsp_leaf))
        for port in range(NUM_PORTS):
            if (grant >> port) & 1:
                self.grant_cycles.append((cycle, port))
                vpn, asid, hold = self.lookups[port]
                self.granted_vpn[port] = (vpn, asid)
                if not hold:
                    self.lookups[port] = None
        for walker in range(self.walkers):
            if offering[walker] and self.offered_at[walker] is None:
                self.offered_at[walker] = cycle
                self.offered_in_fence[walker] = False
            if offering[walker]:
                self.offered_in_fence[walker] |= expected.busy
            written = install_valid[walker] and expected.install_ready[walker]
            dropped = offering[walker] and any(accept)
            if written or dropped:
                leaf, _ = self.install_queue[walker].pop(0)
                offered = self.offered_at[walker]
                if written:
                    self.installs_written.append((offered, cycle, walker, leaf))
                    # Installs that wait behind a fence scan are outside the bound.
                    if not self.offered_in_fence[walker]:
                        assert cycle - offered <= INSTALL_WRITE_BOUND, (
                            f"cycle {cycle}: install of walker {walker} offered at {offered} "
                            f"written {cycle - offered} cycles later")
                else:
                    self.installs_dropped.append((offered, cycle, walker, leaf))
                self.offered_at[walker] = None
                self.install_gap[walker] = INSTALL_GAP
            elif self.install_gap[walker]:
                self.install_gap[walker] -= 1
        for hart in range(NUM_HARTS):
            if expected.stlb_done[hart]:
                self.fence_open[hart] = False
                self.done_at[hart].append(cycle)
            if accept[hart]:
                self.fence_queue[hart].pop(0)
                self.fence_open[hart] = True
                self.fence_accepted_at[hart] = cycle
        self.clear_all_next = False

        await RisingEdge(dut.clk)
        self.cycle_count += 1
        assert self.cycle_count < WATCHDOG_CYCLES, "watchdog"

    def check(self, expected):
        dut = self.dut
        where = f"cycle {self.cycle_count}"
        assert int(dut.req_grant.value) == expected.req_grant, (
            f"{where}: req_grant {int(dut.req_grant.value):04b}, expected {expected.req_grant:04b}")
        assert bool(dut.rsp_valid.value) == expected.rsp_valid, f"{where}: rsp_valid"
        if expected.rsp_valid:
            assert int(dut.rsp_port.value) == expected.rsp_port, f"{where}: rsp_port"
            assert bool(dut.rsp_hit.value) == expected.rsp_hit, (
                f"{where}: rsp_hit {int(dut.rsp_hit.value)}, expected {expected.rsp_hit}")
            if expected.rsp_hit:
                seen = Leaf.unpack(int(dut.rsp_leaf.value))
                assert seen == expected.rsp_leaf, (
                    f"{where}: rsp_leaf {seen}, expected {expected.rsp_leaf}")
        ready = int(dut.install_ready.value)
        for walker in range(self.walkers):
            assert bool((ready >> walker) & 1) == expected.install_ready[walker], (
                f"{where}: install_ready[{walker}]")
        done = int(dut.stlb_done.value)
        for hart in range(NUM_HARTS):
            assert bool((done >> hart) & 1) == expected.stlb_done[hart], (
                f"{where}: stlb_done[{hart}]")
        assert bool(dut.busy.value) == expected.busy, f"{where}: busy"
        assert bool(dut.u_stlb.sram_enable.value) == expected.sram_enable, f"{where}: sram_enable"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def settle(self, limit=2000):
        """Run until nothing is queued, offered or running."""
        for _ in range(limit):
            idle = (not any(self.lookups) and not any(self.install_queue)
                    and not any(self.fence_queue) and not any(self.fence_open)
                    and not self.model.busy())
            if idle:
                await self.run(2)
                return
            await self.cycle()
        raise AssertionError("harness did not settle")

    async def probe(self, port, vpn, asid):
        """Look up one address and return (hit, leaf)."""
        count = len(self.responses)
        first_cycle = self.cycle_count
        self.lookup(port, vpn, asid)
        for _ in range(200):
            await self.cycle()
            for response in self.responses[count:]:
                if response[1:4] == (port, vpn, asid) and response[0] > first_cycle:
                    return response[4], response[5]
        raise AssertionError("lookup got no response")


def leaf(vpn, size=PAGE_4K, asid=1, is_global=0, ppn=None, perm=PERM_ALL):
    if ppn is None:
        ppn = (vpn * 7 + 0x1000) & ((1 << 44) - 1)
    return Leaf(vpn, asid, is_global, size, ppn, perm)


async def start(dut):
    harness = Harness(dut)
    await harness.reset()
    return harness


async def install_now(harness, walker, entry, harts):
    harness.install(walker, entry, harts)
    await harness.settle()


# DIRECTED TESTS

@cocotb.test()
async def page_sizes_by_set_index(dut):
    """Every entry sits in the set of the 4 KiB page that was walked."""
    harness = await start(dut)
    sets = harness.sets
    base = 0x123 << 18

    # 4 KiB: only its own page
    small = leaf(base | 0x5)
    await install_now(harness, 0, small, 0b01)
    assert (await harness.probe(0, small.vpn, 1)) == (True, small)
    hit, _ = await harness.probe(0, small.vpn ^ 0x1, 1)
    assert not hit

    # 2 MiB walked at page 0x40: same set hits across the megapage, other sets miss
    mega_vpn = (0x77 << 18) | (0x3 << 9) | 0x40
    mega = leaf(mega_vpn, PAGE_2M, ppn=0x200)
    await install_now(harness, 0, mega, 0b01)
    same_set_other_page = mega_vpn ^ sets if sets < 512 else None
    if same_set_other_page is not None:
        assert (await harness.probe(1, same_set_other_page, 1)) == (True, mega)
    hit, _ = await harness.probe(1, mega_vpn ^ 0x1, 1)
    assert not hit, "a megapage must miss from another set"
    hit, _ = await harness.probe(1, mega_vpn ^ (1 << 9), 1)
    assert not hit, "outside the megapage"

    # 1 GiB
    giga_vpn = (0x1 << 18) | (0x155 << 9) | 0x22
    giga = leaf(giga_vpn, PAGE_1G, ppn=0x40000)
    await install_now(harness, 1, giga, 0b01)
    assert (await harness.probe(0, giga_vpn ^ (0x1aa << 9) ^ sets, 1)) == (True, giga)
    hit, _ = await harness.probe(0, giga_vpn ^ (1 << 18), 1)
    assert not hit

    # 64 KiB: with fewer than 16 sets a second page of the range shares the set
    napot_vpn = (0x9 << 18) | (0x31 << 9) | 0x27
    napot = leaf(napot_vpn, PAGE_64K, ppn=0x88)
    await install_now(harness, 0, napot, 0b01)
    assert (await harness.probe(0, napot_vpn, 1)) == (True, napot)
    if sets < 16:
        assert (await harness.probe(0, napot_vpn ^ sets, 1)) == (True, napot)
    hit, _ = await harness.probe(0, napot_vpn ^ 0x10, 1)
    assert not hit, "outside the 64 KiB range"


@cocotb.test()
async def overlap_invalidation(dut):
    harness = await start(dut)
    sets = harness.sets
    vpn = (0x40 << 18) | (0x10 << 9) | 0x3
    small = leaf(vpn, ppn=0x111)
    await install_now(harness, 0, small, 0b01)

    # A megapage over the same page in the same set replaces the 4 KiB entry
    mega = leaf(vpn ^ sets if sets < 512 else vpn, PAGE_2M, ppn=0x400)
    await install_now(harness, 0, mega, 0b01)
    assert (await harness.probe(0, vpn, 1)) == (True, mega)
    assert sum(1 for e in harness.model.valid_entries(harness.model.index(vpn))) == 1

    # A global 4 KiB page overlaps every ASID
    glob = leaf(vpn, asid=9, is_global=1, ppn=0x999)
    await install_now(harness, 1, glob, 0b01)
    assert (await harness.probe(0, vpn, 1)) == (True, glob)
    assert (await harness.probe(0, vpn, 5)) == (True, glob)

    # A non-global entry of any ASID replaces the global one
    other = leaf(vpn, asid=2, ppn=0x222)
    await install_now(harness, 0, other, 0b01)
    assert (await harness.probe(1, vpn, 2)) == (True, other)
    assert not (await harness.probe(1, vpn, 9))[0]

    # Two ASIDs on non-global entries live side by side
    third = leaf(vpn, asid=3, ppn=0x333)
    await install_now(harness, 1, third, 0b01)
    assert (await harness.probe(0, vpn, 2)) == (True, other)
    assert (await harness.probe(0, vpn, 3)) == (True, third)


@cocotb.test()
async def hart_mask(dut):
    harness = await start(dut)
    vpn = (0x55 << 18) | 0x6
    entry = leaf(vpn, asid=3)
    await install_now(harness, 0, entry, 0b01)
    assert (await harness.probe(0, vpn, 3)) == (True, entry)
    hit, _ = await harness.probe(2, vpn, 3)
    assert not hit, "hart 1 must not hit an entry installed for hart 0"
    hit, _ = await harness.probe(3, vpn, 3)
    assert not hit

    # The identical install ORs the mask and takes no new way
    await install_now(harness, 1, entry, 0b10)
    assert (await harness.probe(2, vpn, 3)) == (True, entry)
    assert (await harness.probe(1, vpn, 3)) == (True, entry)
    assert len(harness.model.valid_entries(harness.model.index(vpn))) == 1

    # A differing install for hart 1 replaces it for both harts
    changed = leaf(vpn, asid=3, ppn=0x777)
    await install_now(harness, 0, changed, 0b10)
    hit, _ = await harness.probe(0, vpn, 3)
    assert not hit
    assert (await harness.probe(3, vpn, 3)) == (True, changed)


@cocotb.test()
async def global_entry_both_harts(dut):
    """Both harts install one global page under their own ASIDs and keep one shared copy."""
    harness = await start(dut)
    sets = harness.sets
    vpn = (0x1fe << 18) | (0x8 << 9) | 0x5
    first = leaf(vpn, asid=1, is_global=1, ppn=0x80123, perm=0b10011)
    second = leaf_with(first, asid=2)
    await install_now(harness, 0, first, 0b01)
    assert (await harness.probe(0, vpn, 1)) == (True, first)
    assert not (await harness.probe(2, vpn, 2))[0]

    # The second install only adds hart 1, and the way takes its ASID field
    await install_now(harness, 1, second, 0b10)
    assert len(harness.model.valid_entries(harness.model.index(vpn))) == 1
    assert (await harness.probe(1, vpn, 1)) == (True, second)
    assert (await harness.probe(3, vpn, 2)) == (True, second)
    assert (await harness.probe(0, vpn, 7)) == (True, second)
    assert (await harness.probe(2, vpn, 7)) == (True, second)

    # Same for a megapage, installed in the other order
    mega_vpn = (0x1fe << 18) | (0x3 << 9) | 0xa
    mega_hart1 = leaf(mega_vpn, PAGE_2M, asid=2, is_global=1, ppn=0x80200, perm=0b00101)
    mega_hart0 = leaf_with(mega_hart1, asid=1)
    await install_now(harness, 0, mega_hart1, 0b10)
    await install_now(harness, 0, mega_hart0, 0b01)
    assert len(harness.model.valid_entries(harness.model.index(mega_vpn))) == 1
    assert (await harness.probe(2, mega_vpn, 2)) == (True, mega_hart0)
    assert (await harness.probe(0, mega_vpn, 1)) == (True, mega_hart0)
    if sets < 512:
        assert (await harness.probe(1, mega_vpn ^ sets, 1)) == (True, mega_hart0)

    # A global install with another PPN still replaces the entry for both harts
    moved = leaf_with(second, asid=1, ppn=0x80777)
    await install_now(harness, 0, moved, 0b01)
    assert (await harness.probe(0, vpn, 1)) == (True, moved)
    assert not (await harness.probe(2, vpn, 2))[0]

    # Non-global copies under two ASIDs stay apart and keep their own masks
    user_vpn = (0x10 << 9) | 0x7
    user_hart0 = leaf(user_vpn, asid=1, ppn=0x90000)
    user_hart1 = leaf_with(user_hart0, asid=2)
    await install_now(harness, 0, user_hart0, 0b01)
    await install_now(harness, 0, user_hart1, 0b10)
    assert len(harness.model.valid_entries(harness.model.index(user_vpn))) == 2
    assert (await harness.probe(0, user_vpn, 1)) == (True, user_hart0)
    assert (await harness.probe(2, user_vpn, 2)) == (True, user_hart1)
    assert not (await harness.probe(2, user_vpn, 1))[0]
    assert not (await harness.probe(0, user_vpn, 2))[0]


@cocotb.test()
async def plru_victim(dut):
    harness = await start(dut)
    sets = harness.sets
    ways = harness.ways
    entries = [leaf((way + 1) * sets * 4 + 2, ppn=0x100 + way) for way in range(ways)]
    for entry in entries:
        await install_now(harness, 0, entry, 0b01)

    # Touch every way but way 1, oldest first, so way 1 is the least recently used
    for way in [w for w in range(ways) if w != 1]:
        assert (await harness.probe(0, entries[way].vpn, 1))[0]
    extra = leaf((ways + 1) * sets * 4 + 2, ppn=0x555)
    await install_now(harness, 0, extra, 0b01)
    hit, _ = await harness.probe(0, entries[1].vpn, 1)
    assert not hit, "the least recently used way is the victim"
    for way in [w for w in range(ways) if w != 1]:
        assert (await harness.probe(0, entries[way].vpn, 1))[0]
    assert (await harness.probe(0, extra.vpn, 1)) == (True, extra)


@cocotb.test()
async def install_age_limit(dut):
    """Lookups go ahead of installs until the install has waited 8 cycles."""
    harness = await start(dut)
    for port in range(NUM_PORTS):
        harness.lookup(port, 0x1000 + port, 1, hold=True)
    await harness.run(3)
    entry = leaf(0x2000)
    harness.install(0, entry, 0b01)
    await harness.run(20)
    offered, written, _, _ = harness.installs_written[0]
    idle = [c for c in range(offered, offered + 20)
            if c not in {g[0] for g in harness.grant_cycles}]
    assert idle == [offered + 8, offered + 9], f"install slots {idle}, offered at {offered}"
    assert written == offered + 9, f"written at {written}, offered at {offered}"
    for port in range(NUM_PORTS):
        harness.lookups[port] = None
    assert (await harness.probe(0, entry.vpn, 1)) == (True, entry)


@cocotb.test()
async def install_write_bound(dut):
    """Two installs offered together under full lookup load are both written in 11 cycles."""
    harness = await start(dut)
    for port in range(NUM_PORTS):
        harness.lookup(port, 0x1100 + port, 2, hold=True)
    await harness.run(3)
    entries = [leaf(0x2100 + walker, ppn=0x500 + walker) for walker in range(harness.walkers)]
    for walker, entry in enumerate(entries):
        harness.install(walker, entry, 0b11)
    await harness.run(20)
    delays = sorted(written - offered for offered, written, _, _ in harness.installs_written)
    assert delays == [9, 11][:harness.walkers], f"write delays {delays}"
    for port in range(NUM_PORTS):
        harness.lookups[port] = None
    for entry in entries:
        assert (await harness.probe(2, entry.vpn, 1)) == (True, entry)


@cocotb.test()
async def fence_global(dut):
    harness = await start(dut)
    entries = [leaf(0x100 + i, asid=1 + (i % 2), is_global=int(i == 3)) for i in range(6)]
    for entry in entries:
        await install_now(harness, 0, entry, 0b11)
    harness.fence(0, Fence(0, 0))
    await harness.settle()
    accepted = harness.fence_accepted_at[0]
    assert harness.done_at[0][-1] == accepted + 1
    for entry in entries:
        hit, _ = await harness.probe(0, entry.vpn, entry.asid)
        assert not hit


@cocotb.test()
async def fence_asid_only(dut):
    harness = await start(dut)
    sets = harness.sets
    kept_global = leaf(0x300, asid=4, is_global=1)
    flushed = leaf(0x301, asid=4)
    other_asid = leaf(0x302, asid=5)
    for entry in (kept_global, flushed, other_asid):
        await install_now(harness, 0, entry, 0b11)
    harness.fence(1, Fence(0, 1, 0, 4))
    await harness.settle()
    assert harness.done_at[1][-1] - harness.fence_accepted_at[1] <= sets + 2
    assert (await harness.probe(0, kept_global.vpn, 4)) == (True, kept_global)
    assert not (await harness.probe(0, flushed.vpn, 4))[0]
    assert (await harness.probe(2, other_asid.vpn, 5)) == (True, other_asid)


@cocotb.test()
async def fence_vaddr_forms(dut):
    harness = await start(dut)
    sets = harness.sets
    target = (0x12 << 18) | (0x34 << 9) | 0x21
    small_global = leaf(target, asid=1, is_global=1)
    await install_now(harness, 0, small_global, 0b01)
    # A megapage covering the target, walked from a page in another set
    mega = leaf(target ^ 0x1, PAGE_2M, asid=2, ppn=0x800)
    await install_now(harness, 0, mega, 0b01)
    unrelated = leaf(target ^ (1 << 9), asid=1)
    await install_now(harness, 1, unrelated, 0b01)

    # vaddr only flushes global entries too, and finds the megapage by its flag
    harness.fence(0, Fence(1, 0, target, 0))
    await harness.settle()
    assert not (await harness.probe(0, target, 1))[0]
    assert not (await harness.probe(0, target ^ 0x1, 2))[0]
    assert (await harness.probe(0, unrelated.vpn, 1)) == (True, unrelated)

    # vaddr and ASID spares global entries and other ASIDs
    await install_now(harness, 0, small_global, 0b01)
    await install_now(harness, 0, mega, 0b01)
    harness.fence(1, Fence(1, 1, target, 2))
    await harness.settle()
    assert (await harness.probe(0, target, 1)) == (True, small_global)
    assert not (await harness.probe(0, mega.vpn, 2))[0]
    assert harness.done_at[1][-1] - harness.fence_accepted_at[1] <= sets + 2


@cocotb.test()
async def fences_join_and_preempt(dut):
    harness = await start(dut)
    sets = harness.sets
    entries = [leaf(0x500 + i, asid=1 + (i % 3)) for i in range(2 * sets)]
    for index, entry in enumerate(entries):
        harness.install(index % harness.walkers, entry, 0b11)
    await harness.settle()

    # Two ASID fences, the second joining the running scan
    harness.fence(0, Fence(0, 1, 0, 1))
    await harness.run(1 + sets // 2)
    harness.fence(1, Fence(0, 1, 0, 2))
    await harness.settle()
    first = harness.done_at[0][-1] - harness.fence_accepted_at[0]
    second = harness.done_at[1][-1] - harness.fence_accepted_at[1]
    assert first <= sets + 2, f"first fence took {first}"
    assert second <= sets + 2, f"joining fence took {second}"
    for entry in entries:
        hit, _ = await harness.probe(0, entry.vpn, entry.asid)
        assert hit == (entry.asid == 3)

    # A global fence pre-empts a running scan and completes both
    harness.fence(0, Fence(0, 1, 0, 3))
    await harness.run(3)
    harness.fence(1, Fence(0, 0))
    await harness.settle()
    assert harness.done_at[0][-1] == harness.fence_accepted_at[1] + 1
    assert harness.done_at[1][-1] == harness.fence_accepted_at[1] + 1

    # Both harts fence in one cycle
    for entry in entries[:4]:
        await install_now(harness, 0, entry, 0b11)
    harness.fence(0, Fence(1, 0, entries[0].vpn, 0))
    harness.fence(1, Fence(0, 1, 0, entries[1].asid))
    await harness.settle()
    assert harness.fence_accepted_at[0] == harness.fence_accepted_at[1]


@cocotb.test()
async def fenced_hit_is_miss(dut):
    """During a vaddr scan lookups keep priority, and a covered hit reads as a miss."""
    harness = await start(dut)
    sets = harness.sets
    target = 0x6a0 + 1
    entry = leaf(target, asid=1)
    await install_now(harness, 0, entry, 0b11)
    # Flag every set so the scan has work in each
    for index in range(sets):
        await install_now(harness, 1, leaf(0x4000 * (index + 1) + index, PAGE_64K, asid=7), 0b01)
    for port in range(NUM_PORTS):
        harness.lookup(port, target, 1, hold=True)
    await harness.run(2)
    harness.fence(0, Fence(1, 0, target, 0))
    await harness.run(1)
    accepted = harness.fence_accepted_at[0]
    await harness.run(12)
    during = [r for r in harness.responses if r[0] > accepted + 1]
    assert during and not any(r[4] for r in during), "covered hit reported as a hit"
    for port in range(NUM_PORTS):
        harness.lookups[port] = None
    await harness.settle()
    assert not (await harness.probe(0, target, 1))[0]


@cocotb.test()
async def clear_all_drops_everything(dut):
    harness = await start(dut)
    entries = [leaf(0x700 + i, size=(PAGE_4K, PAGE_64K, PAGE_2M, PAGE_1G)[i % 4]) for i in range(4)]
    for entry in entries:
        await install_now(harness, 0, entry, 0b11)
    harness.clear_all()
    await harness.run(2)
    for entry in entries:
        assert not (await harness.probe(0, entry.vpn, 1))[0]
    assert all(not any(s.superpage for s in [tlb_set]) for tlb_set in harness.model.sets)


@cocotb.test()
async def installs_dropped_at_accept(dut):
    harness = await start(dut)
    # Install offered in the acceptance cycle
    first = leaf(0x800)
    harness.install(0, first, 0b01)
    harness.fence(0, Fence(1, 1, 0x1, 3))
    await harness.settle()
    assert not (await harness.probe(0, first.vpn, 1))[0]

    # Install held on offer behind lookups, then a fence
    for port in range(NUM_PORTS):
        harness.lookup(port, 0x900 + port, 1, hold=True)
    await harness.run(2)
    second = leaf(0x810)
    harness.install(harness.walkers - 1, second, 0b01)
    await harness.run(4)
    harness.fence(1, Fence(1, 1, 0x2, 3))
    await harness.run(16)
    for port in range(NUM_PORTS):
        harness.lookups[port] = None
    await harness.settle()
    assert harness.installs_dropped[-1][3] == second
    assert not (await harness.probe(0, second.vpn, 1))[0]

    # Install in its write cycle when the fence is accepted
    third = leaf(0x820)
    harness.install(0, third, 0b01)
    await harness.run(1)
    harness.fence(0, Fence(0, 1, 0, 3))
    await harness.settle()
    assert not (await harness.probe(0, third.vpn, 1))[0]

    # A walk with an empty hart mask offers nothing and installs nothing
    await install_now(harness, 0, leaf(0x830), 0)
    assert not (await harness.probe(0, 0x830, 1))[0]


@cocotb.test()
async def idle_sram_quiet(dut):
    harness = await start(dut)
    await install_now(harness, 0, leaf(0x40), 0b01)
    reads = harness.sram_reads
    await harness.run(50)
    assert harness.sram_reads == reads, "SRAM enabled with every port idle"


# RANDOM TRAFFIC

def random_vpn(rng, sets):
    region = rng.choice([0x0, 0x1])
    middle = rng.choice([0x0, 0x1, 0x2])
    low = rng.choice([0, 1, 2, 3, sets, sets + 1, 2 * sets, 0x10, 0x11]) & 0x1ff
    return (region << 18) | (middle << 9) | low


def random_leaf(rng, sets):
    size = rng.choice([PAGE_4K, PAGE_4K, PAGE_4K, PAGE_64K, PAGE_2M, PAGE_1G])
    return Leaf(random_vpn(rng, sets), rng.choice([1, 2]), int(rng.random() < 0.2), size,
                rng.getrandbits(44), rng.choice([0b11111, 0b01011, 0b00001]))


@cocotb.test()
async def random_traffic(dut):
    harness = await start(dut)
    rng = random.Random(20240617 + harness.sets * 10 + harness.ways)
    sets = harness.sets
    for _ in range(6000):
        for port in range(NUM_PORTS):
            if harness.lookups[port] is None and rng.random() < 0.3:
                harness.lookup(port, random_vpn(rng, sets) ^ rng.choice([0, 0, 4, 0x200]),
                               rng.choice([1, 2]))
        for walker in range(harness.walkers):
            if not harness.install_queue[walker] and rng.random() < 0.08:
                harts = rng.choice([1, 2, 3, 3, 0]) if rng.random() < 0.95 else 0
                harness.install(walker, random_leaf(rng, sets), harts)
        for hart in range(NUM_HARTS):
            if not harness.fence_queue[hart] and not harness.fence_open[hart] and \
                    rng.random() < 0.006:
                form = rng.choice([(0, 0), (0, 1), (1, 0), (1, 1), (1, 0), (1, 1)])
                harness.fence(hart, Fence(form[0], form[1], random_vpn(rng, sets),
                                          rng.choice([1, 2])))
        if rng.random() < 0.0005:
            harness.clear_all()
        await harness.cycle()
    hits = sum(1 for r in harness.responses if r[4])
    dut._log.info("random: %d responses, %d hits, %d fences", len(harness.responses), hits,
                  sum(len(d) for d in harness.done_at))
    assert hits > 50
