import os
import random
import sys
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import sv39_model as model
from ptw_env import LEAF_BITS, PtwHarness, WalkRequest, slice_of
from sv39_model import make_pte, vpn_part

HERE = Path(__file__).resolve().parent
SEED = int(os.environ.get("BG_SEED", "20250"))

FIRST_VPN = (0x1A5 << 18) | (0x0C3 << 9) | 0x047
LEAF_PPN = 0x123456
MEGA_PPN = 0x2A << 9
GIGA_PPN = 0x15 << 18


def leaf_pte(ppn=LEAF_PPN, **flags):
    bits = dict(r=1, w=1, x=0, u=0, g=0, a=1, d=1)
    bits.update(flags)
    return make_pte(ppn, **bits)


def pointer_pte(ppn, **flags):
    return make_pte(ppn, **flags)


def build_path(harness, vpn, level, pte, pointer_flags=None):
    """Root table and pointers down to `level`, where `pte` is placed; returns the root PPN."""
    pointer_flags = pointer_flags or {}
    root = harness.tables.new_table()
    table = root
    for current in range(model.TOP_LEVEL, level, -1):
        below = harness.tables.new_table()
        harness.memory.write_pte(table, vpn_part(vpn, current),
                                 pointer_pte(below, **pointer_flags.get(current, {})))
        table = below
    harness.memory.write_pte(table, vpn_part(vpn, level), pte)
    return root


async def new_harness(dut, seed_offset=0):
    walkers = len(dut.walk_busy)
    harness = PtwHarness(dut, walkers, SEED + seed_offset)
    await harness.start()
    return harness


# PTE CHECKS, IN THE ORDER OF THE TRANSLATION ALGORITHM
# Each case: name, level of the PTE under test, the PTE, pointer flags above it, and the
# outcome written down from the privileged specification.
def pte_cases():
    cases = []
    cases.append(("V clear on leaf", 0, leaf_pte(v=0), {}, "page"))
    cases.append(("V clear on pointer", 2, make_pte(0x99, v=0), {}, "page"))
    cases.append(("W without R", 0, leaf_pte(r=0, w=1, x=0), {}, "page"))
    cases.append(("W and X without R", 0, leaf_pte(r=0, w=1, x=1), {}, "page"))
    cases.append(("W without R on pointer level", 1, make_pte(0x99, w=1), {}, "page"))
    for bit in range(model.PTE_RESERVED_BITS):
        cases.append((f"reserved bit {54 + bit}", 0, leaf_pte(reserved=1 << bit), {}, "page"))
    cases.append(("reserved bit on pointer", 2, make_pte(0x99, reserved=0x40), {}, "page"))
    for pbmt in (1, 2, 3):
        cases.append((f"PBMT {pbmt} on leaf", 0, leaf_pte(pbmt=pbmt), {}, "page"))
    cases.append(("PBMT on pointer", 1, make_pte(0x99, pbmt=1), {}, "page"))
    cases.append(("pointer at level 0", 0, make_pte(0x99), {}, "page"))
    for level in (2, 1):
        for flag in ("n", "d", "a", "u"):
            cases.append((f"pointer with {flag.upper()} at level {level}", level,
                          make_pte(0x99, **{flag: 1}), {}, "page"))
    cases.append(("N on 2 MiB leaf", 1, leaf_pte(ppn=MEGA_PPN, n=1), {}, "page"))
    cases.append(("N on 2 MiB leaf with 1000 low", 1, leaf_pte(ppn=MEGA_PPN | 0x8, n=1), {},
                  "page"))
    cases.append(("N on 1 GiB leaf", 2, leaf_pte(ppn=GIGA_PPN, n=1), {}, "page"))
    for low in (0b0000, 0b0001, 0b0100, 0b1001, 0b1100, 0b1111):
        cases.append((f"N with PPN[3:0]={low:04b}", 0, leaf_pte(ppn=(LEAF_PPN & ~0xF) | low, n=1),
                      {}, "page"))
    cases.append(("Svnapot 64 KiB leaf", 0, leaf_pte(ppn=(LEAF_PPN & ~0xF) | 0x8, n=1), {},
                  model.PAGE_64K))
    cases.append(("Svnapot 64 KiB leaf, D clear", 0,
                  leaf_pte(ppn=(LEAF_PPN & ~0xF) | 0x8, n=1, d=0), {}, model.PAGE_64K))
    cases.append(("Svnapot 64 KiB leaf, A clear", 0,
                  leaf_pte(ppn=(LEAF_PPN & ~0xF) | 0x8, n=1, a=0), {}, "page"))
    for bit in (0, 8):
        cases.append((f"misaligned 2 MiB, PPN bit {bit}", 1, leaf_pte(ppn=MEGA_PPN | (1 << bit)),
                      {}, "page"))
    for bit in (0, 9, 17):
        cases.append((f"misaligned 1 GiB, PPN bit {bit}", 2, leaf_pte(ppn=GIGA_PPN | (1 << bit)),
                      {}, "page"))
    cases.append(("A clear on 4 KiB leaf", 0, leaf_pte(a=0), {}, "page"))
    cases.append(("A clear on 2 MiB leaf", 1, leaf_pte(ppn=MEGA_PPN, a=0), {}, "page"))
    cases.append(("A clear on 1 GiB leaf", 2, leaf_pte(ppn=GIGA_PPN, a=0), {}, "page"))
    cases.append(("A clear and misaligned", 1, leaf_pte(ppn=MEGA_PPN | 1, a=0), {}, "page"))
    cases.append(("D clear is installed", 0, leaf_pte(d=0), {}, model.PAGE_4K))
    cases.append(("execute-only leaf", 0, leaf_pte(r=0, w=0, x=1, d=0), {}, model.PAGE_4K))
    cases.append(("user leaf", 0, leaf_pte(u=1, x=1), {}, model.PAGE_4K))
    cases.append(("2 MiB leaf", 1, leaf_pte(ppn=MEGA_PPN, x=1), {}, model.PAGE_2M))
    cases.append(("1 GiB leaf", 2, leaf_pte(ppn=GIGA_PPN, w=0), {}, model.PAGE_1G))
    cases.append(("RSW bits ignored", 0, leaf_pte() | (0b11 << 8), {}, model.PAGE_4K))
    return cases


def outcome_of(result):
    if result.fault == model.FAULT_PAGE:
        return "page"
    if result.fault == model.FAULT_ACCESS:
        return "access"
    return result.leaf.size


@cocotb.test()
async def pte_checks_in_order(dut):
    harness = await new_harness(dut)
    cases = pte_cases()
    for index, (name, level, pte, flags, outcome) in enumerate(cases):
        vpn = FIRST_VPN ^ (index << 3)
        root = build_path(harness, vpn, level, pte, flags)
        request = WalkRequest(vpn=vpn, asid=0x0A5A, ppn=root, harts=0b01)
        assert outcome_of(harness.expect(request)) == outcome, f"model disagrees on {name}"
        await harness.run_walk(0, request)
    dut._log.info("PTE cases run: %d", len(cases))
    harness.report()


@cocotb.test()
async def slverr_at_each_level(dut):
    harness = await new_harness(dut, 1)
    for error_level in (2, 1, 0):
        vpn = FIRST_VPN + error_level
        root = build_path(harness, vpn, 0, leaf_pte())
        table = root
        for current in range(model.TOP_LEVEL, error_level, -1):
            entry = harness.memory.read_pte((table << 12) + vpn_part(vpn, current) * 8)
            table = model.field_of(entry, model.PTE_PPN_SHIFT, model.PPN_BITS)
        harness.memory.error_pages.add(table)
        request = WalkRequest(vpn=vpn, ppn=root, harts=0b11)
        expected = harness.expect(request)
        assert expected.fault == model.FAULT_ACCESS
        assert len(expected.offers) == model.TOP_LEVEL - error_level
        record = await harness.run_walk(0, request)
        assert [resp for _, resp in record.r_beats][-1] == 2, "last beat was not SLVERR"
    harness.report()


@cocotb.test()
async def global_bit_along_path(dut):
    harness = await new_harness(dut, 2)
    variants = [
        ("G on level-2 pointer", {2: {"g": 1}}, leaf_pte(), False),
        ("G on level-1 pointer", {1: {"g": 1}}, leaf_pte(), False),
        ("G on leaf only", {}, leaf_pte(g=1), False),
        ("G from the start point", {}, leaf_pte(), True),
        ("no G anywhere", {}, leaf_pte(), False),
    ]
    for index, (name, flags, pte, start_global) in enumerate(variants):
        vpn = FIRST_VPN + 0x200 * index
        root = build_path(harness, vpn, 0, pte, flags)
        request = WalkRequest(vpn=vpn, asid=0x77, ppn=root, is_global=start_global, harts=0b10)
        expected = harness.expect(request)
        want_global = name != "no G anywhere"
        assert expected.leaf.is_global == want_global, name
        await harness.run_walk(0, request)
    harness.report()


@cocotb.test()
async def start_from_walk_cache(dut):
    harness = await new_harness(dut, 3)
    vpn = FIRST_VPN
    root = build_path(harness, vpn, 0, leaf_pte(), {2: {"g": 1}})
    full = harness.expect(WalkRequest(vpn=vpn, ppn=root))
    assert len(full.reads) == 3 and len(full.offers) == 2
    for offer in full.offers:
        request = WalkRequest(vpn=vpn, asid=0x1234, level=offer.level - 1, ppn=offer.ppn,
                              is_global=offer.is_global, harts=0b01)
        expected = harness.expect(request)
        assert len(expected.reads) == offer.level
        assert expected.leaf == replace(full.leaf, asid=0x1234)
        record = await harness.run_walk(0, request)
        assert len(record.reads) == offer.level
    harness.report()


@cocotb.test()
async def walk_cache_offers_and_harts(dut):
    harness = await new_harness(dut, 4)
    for index, harts in enumerate((0b01, 0b10, 0b11, 0b00)):
        vpn = FIRST_VPN + 0x40000 * index
        root = build_path(harness, vpn, 0, leaf_pte())
        record = await harness.run_walk(0, WalkRequest(vpn=vpn, asid=index, ppn=root,
                                                       harts=harts))
        if harts == 0:
            assert not record.installs and not record.offers, "zero mask installed"
            assert record.end_cycle == record.dones[0][0] + 1, "busy after done with no install"
        else:
            assert len(record.offers) == 2 and len(record.installs) == 1
    harness.report()


@cocotb.test()
async def install_held_until_ready(dut):
    harness = await new_harness(dut, 5)
    vpn = FIRST_VPN
    root = build_path(harness, vpn, 1, leaf_pte(ppn=MEGA_PPN))
    harness.stlb_ready_probability[0] = 0.0
    await harness.start_walk(0, WalkRequest(vpn=vpn, ppn=root, harts=0b01))
    for _ in range(30):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert slice_of(int(dut.walk_busy.value), 0, 1), "walker idle with install held"
    assert slice_of(int(dut.stlb_valid.value), 0, 1), "install request dropped"
    assert slice_of(int(dut.walk_held.value), 0, 1), "leaf no longer held for the miss tracker"
    expected = harness.expect(WalkRequest(vpn=vpn, ppn=root, harts=0b01))
    assert slice_of(int(dut.walk_leaf.value), 0, LEAF_BITS) == expected.leaf.pack()
    assert slice_of(int(dut.walk_fault.value), 0, 2) == model.FAULT_NONE
    await RisingEdge(dut.clk)
    harness.stlb_ready_probability[0] = 0.25
    await harness.wait_all_idle()
    record = harness.finished[-1]
    assert len(record.installs) == 1
    harness.report()


def accept_phase(record):
    """Name the walker phase that a fence acceptance hit, from the recorded events."""
    accept = record.accept_cycle
    beats = [cycle for cycle, _ in record.r_beats]
    issued = [cycle for cycle, _ in record.ar_visible if cycle <= accept]
    if record.accept_found_ar_held:
        return "AR held"
    if accept in beats:
        return "R beat"
    if record.dones and record.dones[0][0] < accept:
        return "install held"
    if accept - 1 in beats:
        return "walk-cache offer"
    if len(issued) > len([cycle for cycle in beats if cycle < accept]):
        return "read outstanding"
    return "other"


async def accept_while_ar_held(harness, dut, wait):
    """Walker 1 fills the AR register, so walker 0 holds its AR when the fence arrives."""
    vpn = FIRST_VPN + 0x5000 + wait
    roots = [build_path(harness, vpn + walker, 0, leaf_pte()) for walker in range(2)]
    harness.memory.ar_channel.pause = True
    await harness.start_walk(1, WalkRequest(vpn=vpn + 1, ppn=roots[1]))
    await harness.start_walk(0, WalkRequest(vpn=vpn, ppn=roots[0]), wait=False)
    await ClockCycles(dut.clk, wait)
    await harness.pulse_accept(0b01)
    harness.memory.ar_channel.pause = False
    await harness.wait_all_idle()


@cocotb.test()
async def stale_walk_after_accept(dut):
    harness = await new_harness(dut, 6)
    latency = 3
    harness.memory.latency = (latency, latency)
    phases = {}
    for offset in range(1, 3 * (latency + 4) + 6):
        for stall in (False, True):
            vpn = FIRST_VPN + 0x1000 * offset + stall
            root = build_path(harness, vpn, 0, leaf_pte())
            harness.stlb_ready_probability[0] = 0.0 if stall else 1.0
            if stall:
                harness.memory.ar_channel.set_pause_generator(
                    iter([1] * (offset // 2) + [0] * 1000))
            await harness.start_walk(0, WalkRequest(vpn=vpn, ppn=root, harts=0b01))
            await ClockCycles(dut.clk, offset - 1)
            await harness.pulse_accept(0b10 if offset % 2 else 0b01)
            harness.stlb_ready_probability[0] = 1.0
            await harness.wait_all_idle()
            harness.memory.ar_channel.clear_pause_generator()
            harness.memory.ar_channel.pause = False

    if harness.num_walkers > 1:
        for wait in range(1, 4):
            await accept_while_ar_held(harness, dut, wait)

    for record in harness.finished:
        if record.accept_cycle is not None:
            phase = accept_phase(record)
            phases[phase] = phases.get(phase, 0) + 1
    dut._log.info("fence acceptance hit: %s", phases)
    wanted = ["read outstanding", "R beat", "walk-cache offer", "install held"]
    if harness.num_walkers > 1:
        wanted.append("AR held")
    for phase in wanted:
        assert phases.get(phase), f"no acceptance during {phase}"

    vpn = FIRST_VPN ^ 0x5555
    root = build_path(harness, vpn, 0, leaf_pte())
    record = await harness.run_walk(0, WalkRequest(vpn=vpn, ppn=root, harts=0b01))
    assert record.dones, "walker did not recover after stale walks"
    harness.report()


@cocotb.test()
async def first_ar_and_r_to_next_ar(dut):
    harness = await new_harness(dut, 7)
    harness.check_timing = True
    for latency in (1, 4, 20):
        harness.memory.latency = (latency, latency)
        for level in (2, 1, 0):
            vpn = FIRST_VPN + 0x10 * latency + level
            root = build_path(harness, vpn, level, leaf_pte(ppn=LEAF_PPN << (9 * level)))
            record = await harness.run_walk(0, WalkRequest(vpn=vpn, ppn=root, harts=0b11))
            assert record.ar_visible[0][0] == record.start_cycle + 1
    harness.report()


@cocotb.test()
async def two_walkers_older_first(dut):
    harness = await new_harness(dut, 8)
    latency = 4
    harness.memory.latency = (latency, latency)
    for older, younger in ((0, 1), (1, 0)):
        for delay in range(1, 3 * (latency + 3)):
            vpn_older = FIRST_VPN + 0x100 * delay
            vpn_younger = vpn_older ^ (0x3 << 18)
            root_older = build_path(harness, vpn_older, 0, leaf_pte())
            root_younger = build_path(harness, vpn_younger, 0, leaf_pte(ppn=LEAF_PPN + 1))
            await harness.start_walk(older, WalkRequest(vpn=vpn_older, ppn=root_older))
            await ClockCycles(dut.clk, delay - 1)
            await harness.start_walk(younger, WalkRequest(vpn=vpn_younger, ppn=root_younger),
                                     wait=False)
            await harness.wait_all_idle()
    dut._log.info("AR contention won by the older walk: %s", harness.contention)
    assert harness.contention.get(0) and harness.contention.get(1), "no AR contention seen"
    harness.report()


@cocotb.test()
async def clock_gate_closed_when_idle(dut):
    harness = await new_harness(dut, 9)
    await ClockCycles(dut.clk, 50)
    assert harness.gate_active_cycles == 0, "walker clock enabled with no walk"
    vpn = FIRST_VPN
    root = build_path(harness, vpn, 0, leaf_pte())
    await harness.run_walk(0, WalkRequest(vpn=vpn, ppn=root))
    active = harness.gate_active_cycles
    assert active > 0
    await ClockCycles(dut.clk, 50)
    assert harness.gate_active_cycles == active, "walker clock enabled after the walk"
    harness.report()


@cocotb.test()
async def reset_mid_walk(dut):
    harness = await new_harness(dut, 10)
    harness.memory.latency = (6, 6)
    for walker in range(harness.num_walkers):
        vpn = FIRST_VPN + walker
        root = build_path(harness, vpn, 0, leaf_pte())
        await harness.start_walk(walker, WalkRequest(vpn=vpn, ppn=root))
    await ClockCycles(dut.clk, 9)
    await harness.reset(cycles=3)

    # A walk presented in the first cycle after reset
    vpn = FIRST_VPN ^ 0x777
    root = build_path(harness, vpn, 0, leaf_pte())
    await harness.start_walk(0, WalkRequest(vpn=vpn, ppn=root), wait=False)
    await harness.wait_all_idle()
    record = harness.finished[-1]
    assert record.dones and record.dones[0][1] == model.FAULT_NONE
    harness.report()


# RANDOM PAGE TABLES

DEFECTS = ("v", "w_no_r", "reserved", "pbmt", "pointer_flag", "napot", "misaligned", "a_clear")


def random_leaf(rng, level, napot=False):
    ppn = rng.getrandbits(model.PPN_BITS)
    if level:
        ppn &= ~((1 << (9 * level)) - 1)
    elif napot:
        ppn = (ppn & ~0xF) | model.NAPOT_64K_LOW_PPN
    perms = rng.choice(((1, 0, 0), (1, 1, 0), (1, 0, 1), (1, 1, 1), (0, 0, 1)))
    return make_pte(ppn, r=perms[0], w=perms[1], x=perms[2], u=rng.randint(0, 1),
                    g=int(rng.random() < 0.1), a=int(rng.random() < 0.95),
                    d=rng.randint(0, 1), n=int(napot))


def damage(rng, pte, level, is_leaf):
    defect = rng.choice(DEFECTS)
    if defect == "v":
        return pte & ~1
    if defect == "w_no_r":
        return (pte | (1 << model.PTE_W)) & ~(1 << model.PTE_R)
    if defect == "reserved":
        return pte | (1 << rng.randint(54, 60))
    if defect == "pbmt":
        return pte | (rng.randint(1, 3) << model.PTE_PBMT_SHIFT)
    if defect == "pointer_flag" and not is_leaf:
        return pte | (1 << rng.choice((model.PTE_N, model.PTE_D, model.PTE_A, model.PTE_U)))
    if defect == "napot" and is_leaf:
        return pte | (1 << model.PTE_N)
    if defect == "misaligned" and is_leaf and level:
        return pte | (1 << (model.PTE_PPN_SHIFT + rng.randint(0, 9 * level - 1)))
    if defect == "a_clear" and is_leaf:
        return pte & ~(1 << model.PTE_A)
    return pte | (1 << model.PTE_U) if not is_leaf else pte & ~(1 << model.PTE_A)


def random_tables(harness, rng):
    """One random Sv39 tree; returns its root and the (VPN[2], VPN[1], VPN[0]) it populates."""
    root = harness.tables.new_table()
    paths = []
    tables = []
    for vpn2 in rng.sample(range(512), 6):
        kind = rng.random()
        if kind < 0.12:
            pte = random_leaf(rng, 2)
            harness.memory.write_pte(root, vpn2, damage(rng, pte, 2, True)
                                     if rng.random() < 0.2 else pte)
            paths.append((vpn2, rng.randrange(512), rng.randrange(512)))
            continue
        middle = harness.tables.new_table()
        tables.append(middle)
        pointer = make_pte(middle, g=int(rng.random() < 0.1))
        if kind > 0.92:
            pointer = damage(rng, pointer, 2, False)
        harness.memory.write_pte(root, vpn2, pointer)
        for vpn1 in rng.sample(range(512), 5):
            kind = rng.random()
            if kind < 0.15:
                pte = random_leaf(rng, 1)
                harness.memory.write_pte(middle, vpn1, damage(rng, pte, 1, True)
                                         if rng.random() < 0.2 else pte)
                paths.append((vpn2, vpn1, rng.randrange(512)))
                continue
            bottom = harness.tables.new_table()
            tables.append(bottom)
            pointer = make_pte(bottom, g=int(rng.random() < 0.1))
            if kind > 0.92:
                pointer = damage(rng, pointer, 1, False)
            harness.memory.write_pte(middle, vpn1, pointer)
            group = rng.randrange(32) * 16
            for vpn0 in range(group, group + 16):
                napot = rng.random() < 0.3
                pte = random_leaf(rng, 0, napot)
                if rng.random() < 0.15:
                    pte = damage(rng, pte, 0, True) if rng.random() < 0.8 else make_pte(0x55)
                harness.memory.write_pte(bottom, vpn0, pte)
                paths.append((vpn2, vpn1, vpn0))

    # A few tables below the root answer every read with SLVERR
    for table in rng.sample(tables, 3):
        harness.memory.error_pages.add(table)
    return root, paths


@cocotb.test()
async def random_walks(dut):
    harness = await new_harness(dut, 11)
    rng = random.Random(SEED + 100)
    harness.memory.latency = (0, 12)
    harness.memory.ar_channel.set_pause_generator(
        iter(lambda: int(rng.random() < 0.2), None))
    harness.memory.r_channel.set_pause_generator(
        iter(lambda: int(rng.random() < 0.2), None))
    harness.stlb_ready_probability = [0.6] * harness.num_walkers

    roots = [random_tables(harness, rng) for _ in range(3)]
    target = 250 * harness.num_walkers
    started = 0
    outcomes = {}
    start_last = [False] * harness.num_walkers

    while started < target:
        await ReadOnly()
        busy = int(dut.walk_busy.value)
        await RisingEdge(dut.clk)
        for walker in range(harness.num_walkers):
            harness.inputs["walk_start"][walker] = 0
        dut.fence_accept.value = 0

        if rng.random() < 0.012:
            dut.fence_accept.value = rng.choice((1, 2, 3))
            harness.drive("walk_start")
            start_last = [False] * harness.num_walkers
            continue

        for walker in range(harness.num_walkers):
            idle = not slice_of(busy, walker, 1) and not start_last[walker]
            start_last[walker] = False
            if not idle or rng.random() < 0.4:
                continue
            root, paths = rng.choice(roots)
            vpn2, vpn1, vpn0 = rng.choice(paths)
            if rng.random() < 0.1:
                vpn0 = rng.randrange(512)
            vpn = (vpn2 << 18) | (vpn1 << 9) | vpn0
            request = WalkRequest(vpn=vpn, asid=rng.getrandbits(16), ppn=root,
                                  harts=rng.choice((0, 1, 2, 3, 3)))
            full = harness.expect(request)
            if full.offers and rng.random() < 0.3:
                offer = rng.choice(full.offers)
                request.level = offer.level - 1
                request.ppn = offer.ppn
                request.is_global = offer.is_global
            harness.pending[walker] = (request, harness.expect(request))
            harness.inputs["walk_start"][walker] = 1
            harness.inputs["walk_vpn"][walker] = request.vpn
            harness.inputs["walk_asid"][walker] = request.asid
            harness.inputs["walk_level"][walker] = request.level
            harness.inputs["walk_ppn"][walker] = request.ppn
            harness.inputs["walk_is_global"][walker] = int(request.is_global)
            harness.inputs["walk_install_harts"][walker] = request.harts
            start_last[walker] = True
            started += 1
            fault = harness.pending[walker][1].fault
            outcomes[fault] = outcomes.get(fault, 0) + 1
        harness.drive_all()

    await RisingEdge(dut.clk)
    for walker in range(harness.num_walkers):
        harness.inputs["walk_start"][walker] = 0
    harness.drive("walk_start")
    dut.fence_accept.value = 0
    await harness.wait_all_idle(limit=5000)

    stale = sum(1 for record in harness.finished if record.accept_cycle is not None)
    held = sum(1 for record in harness.finished if len(record.held) > 1)
    dut._log.info("random walks: %d finished, %d hit by a fence, %d held a leaf for more than "
                  "a cycle, expected outcomes %s", len(harness.finished), stale, held, outcomes)
    for fault in (model.FAULT_NONE, model.FAULT_PAGE, model.FAULT_ACCESS):
        assert outcomes.get(fault), f"fault code {fault} never expected"
    assert stale > 0
    assert held > 0
    harness.report()


# PYTEST ENTRY POINTS

ONE_WALKER_TESTS = [
    "pte_checks_in_order", "slverr_at_each_level", "global_bit_along_path",
    "start_from_walk_cache", "walk_cache_offers_and_harts", "install_held_until_ready",
    "stale_walk_after_accept", "first_ar_and_r_to_next_ar", "clock_gate_closed_when_idle",
    "reset_mid_walk", "random_walks"]


def run_ptw(num_walkers, testcases=None):
    sys.path.insert(0, str(HERE.parents[1]))
    from bg_runner import run_unit

    run_unit("ptw", f"walkers_{num_walkers}", "test_ptw", HERE, {"NUM_WALKERS": num_walkers},
             testcases=testcases, seed=SEED, verilator_seed=SEED, timescale=("1ns", "1ps"))


def test_ptw_two_walkers():
    run_ptw(2)


def test_ptw_one_walker():
    run_ptw(1, testcases=ONE_WALKER_TESTS)
