import json
import random
from collections import Counter
from itertools import count
from pathlib import Path

import pyuvm

from bg_top_tb import NUM_HARTS, NUM_PORTS, metric
from fence_tests import (FenceBase, FenceEnv, asid_of, bank_vaddr, global_vaddr, small_vaddr,
                         standard_setup)
from top_tests import Traffic, current_build

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "order.json").read_text())
TIMEOUT_MS = 40

STLB_HIT = 3        # first shared-TLB hit answers in this cycle
LEAF_SETTLE = 20    # cycles for every walk's leaf to reach the shared TLB


class OrderBase(FenceBase):
    def build_phase(self):
        self.env = FenceEnv("env", self)
        self.build = current_build()
        self.settings = CASES.get(type(self).__name__, {})
        self.sets = self.build.stlb_sets
        self.tags = count(1)
        self.tables = None
        self.spaces = None

    def final_showing(self, record):
        """First cycle of the unbroken run of valid cycles that ended in the handshake."""
        cycles = set(getattr(record, "valid_cycles", ()))
        start = record.delivered
        while start - 1 in cycles:
            start -= 1
        return start

    def reads_between(self, first, last):
        return [(cycle, address) for cycle, _, address in self.env.ar_log
                if first < cycle <= last]


# 1. RESPONSE SENT BACK BY A FENCE
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class ReplayBeforeDoneTest(OrderBase):
    """A response held by rsp_ready low when an ASID-only fence is accepted, for a global page
    and a page of another ASID that the fence does not cover, and for a page it covers. The
    leaf is moved before the fence, so an answer read after the fence can be told apart."""

    TARGETS = (
        ("global page", "uncovered"),
        ("other asid", "uncovered"),
        ("own asid", "covered"),
    )

    def target(self, kind, index):
        """A page of hart 0 that no earlier case touched, and the fence ASID."""
        if kind == "global page":
            return global_vaddr(index), asid_of(self.spaces[0])
        if kind == "other asid":
            return small_vaddr(24 + index), asid_of(self.spaces[1])
        return small_vaddr(36 + index), asid_of(self.spaces[0])

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, self.spaces = standard_setup()
        await self.begin(self.tables.words, self.spaces)
        space = self.spaces[0]
        outcomes = Counter()

        for kind, coverage in self.TARGETS:
            pages = count()
            for hart in range(NUM_HARTS):
                for rise in self.settings["rises"]:
                    vaddr, asid = self.target(kind, next(pages))
                    label = f"{kind}, fence from hart {hart}, rsp_ready {rise}"
                    await self.settle([(1, vaddr)])
                    old = self.translate_now(space, vaddr | 0x100, 1)

                    # Hold a hit on port 1, move its leaf, then fence
                    state = {"from": None}
                    env.ports[1].ready_override = \
                        lambda cycle, state=state: state["from"] is not None and \
                        cycle >= state["from"]
                    tag = self.send(1, vaddr | 0x100)
                    await self.wait_until(lambda: env.seen["rsp_valid"][1], 50,
                                          f"{label}: held response")
                    self.move(space, vaddr)
                    new = self.translate_now(space, vaddr | 0x100, 1)
                    start = env.cycle + 2
                    mark = self.present(hart, "asid", asid=asid, at=start)
                    if rise == "after accept":
                        state["from"] = start + 1
                    fence = await self.finished(hart, mark)
                    if rise == "after done":
                        state["from"] = env.cycle + 2
                    await self.wait_until(lambda: self.answered(tag), 1000,
                                          f"{label}: answer")
                    record = self.record(tag)
                    env.ports[1].ready_override = None
                    if fence is None or record is None or not hasattr(record, "delivered"):
                        continue
                    self.check_fence(fence, label)
                    outcome = self.judge(label, coverage, fence, record, old, new)
                    outcomes[f"{coverage}.{outcome}"] += 1
                    await env.wait_cycles(4)

        for name, value in sorted(outcomes.items()):
            metric(f"replay_before_done.{name.replace(' ', '_')}", value)
        metric("replay_before_done.replayed_answers_checked", sb.replay_checked)
        if not outcomes["covered.sent back, answered after done"]:
            sb.error("testbench: no covered response was sent back and answered after "
                     "fence_done")

    def judge(self, label, coverage, fence, record, old, new):
        """Outcome of one case against the Where requests meet table."""
        sb = self.env.scoreboard
        shown = self.final_showing(record)
        reads = self.reads_between(fence.accept + 1, fence.done)
        if reads:
            sb.error(f"{label}: AR in cycles {[cycle for cycle, _ in reads]} while the fence "
                     f"accepted in {fence.accept} ran (done {fence.done})")
        seen = (record.paddr, record.fault)
        if shown <= fence.accept:
            return "kept"
        if shown <= fence.done:
            if coverage == "covered":
                sb.error(f"{label}: sent back by a covering fence (accepted {fence.accept}, "
                         f"done {fence.done}) and answered in cycle {shown}, before "
                         f"fence_done")
            elif seen != old.response():
                sb.error(f"{label}: answered in cycle {shown} before fence_done {fence.done} "
                         f"with {record.paddr:#x}, expected the cached {old.paddr:#x}")
            return "sent back, answered before done"
        if coverage == "covered" and seen != new.response():
            sb.error(f"{label}: answered after fence_done with {record.paddr:#x}, expected "
                     f"the moved leaf {new.paddr:#x}")
        return "sent back, answered after done"


# 2. GLOBAL FENCE DURING THE OTHER HART'S FENCE
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class GlobalPreemptTest(OrderBase):
    """A global fence from one hart accepted while the other hart's fence runs, with and
    without walks in flight. The other fence is done with the global fence, or by one cycle
    after the global fence's transfer when it had already finished. The scoreboard judges
    each pair, and the test checks that it did."""

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, self.spaces = standard_setup()
        await self.begin(self.tables.words, self.spaces)
        self.outcomes = Counter()
        await self.mid_scan()
        await self.near_finish()
        for name, value in sorted(self.outcomes.items()):
            metric(f"global_preempt.{name}", value)
        metric("global_preempt.model_pairs", sb.preemptions)

    def judged(self, clear, running, label):
        """Outcome the scoreboard gave the pair, or None when the other fence did not run
        in the global fence's transfer cycle."""
        sb = self.env.scoreboard
        if not running.accept <= clear.accept <= running.done:
            return None
        for entry in sb.preempted:
            if entry[0] is clear and entry[1] is running:
                return entry[2]
        sb.error(f"testbench: {label}: pair not judged by the scoreboard")
        return None

    # GLOBAL FENCE INSIDE AN ASID SCAN
    async def mid_scan(self):
        env = self.env
        sb = env.scoreboard
        offsets = sorted({0, 1, 2, 5, self.sets // 2})
        page = 0

        for walks in (False, True):
            for scan_hart in range(NUM_HARTS):
                for offset in offsets:
                    clear_hart = 1 - scan_hart
                    label = (f"hart {scan_hart} ASID scan, hart {clear_hart} global fence "
                             f"{offset} cycles later, {'walks' if walks else 'no walk'} "
                             f"in flight")
                    warm = [(port, small_vaddr(page + port)) for port in range(NUM_PORTS)]
                    await self.settle(warm)
                    page = (page + 4) % 24
                    if walks:
                        for port in range(NUM_PORTS):
                            self.send(port, small_vaddr(24 + (page + port) % 24) | 0x8)
                        await self.wait_until(lambda: bool(env.reads), 100,
                                              f"{label}: read in flight")
                    start = env.cycle + 2
                    scan_mark = self.present(scan_hart, "asid",
                                             asid=asid_of(self.spaces[scan_hart]), at=start)
                    clear_mark = self.present(clear_hart, "global", at=start + offset)
                    scan = await self.finished(scan_hart, scan_mark)
                    clear = await self.finished(clear_hart, clear_mark)
                    await self.drain(1000)
                    if scan is None or clear is None:
                        continue
                    outcome = self.judged(clear, scan, label)
                    if outcome is None:
                        sb.error(f"testbench: {label}: ASID fence accepted {scan.accept} done "
                                 f"{scan.done}, global fence accepted {clear.accept}, so the "
                                 f"global fence did not meet a running scan")
                        continue
                    self.outcomes[f"mid_scan.{outcome.replace(' ', '_')}"] += 1
                    self.check_fence(clear, label)
                    self.check_fence(scan, label)
                    metric(f"global_preempt.{'walks' if walks else 'idle'}.hart{scan_hart}."
                           f"offset{offset}", f"{scan.done - scan.accept} "
                           f"{clear.done - clear.accept}")

    # GLOBAL FENCE AROUND THE NATURAL FINISH
    async def near_finish(self):
        """Each case first runs the other hart's fence alone after a reset, then repeats the
        same stimulus with the global fence placed from two cycles before that fence's own
        done to two cycles after it."""
        for form in ("asid", "vaddr"):
            for walks in (False, True):
                for other_hart in range(NUM_HARTS):
                    label = (f"hart {other_hart} {form} fence, "
                             f"{'walks' if walks else 'no walk'} in flight")
                    alone = await self.replayed(form, walks, other_hart, None, label)
                    if alone is None:
                        continue
                    for shift in (-2, -1, 0, 1, 2):
                        await self.replayed(form, walks, other_hart, (alone, shift),
                                            f"{label}, global fence {shift:+d} from its done")

    async def replayed(self, form, walks, other_hart, timing, label):
        """Reset, warm four pages, optionally start walks, then fence. Returns the other
        fence's (presentation delay, duration) when it runs alone."""
        env = self.env
        sb = env.scoreboard
        clear_hart = 1 - other_hart
        await self.restart()
        await self.settle([(port, small_vaddr(port)) for port in range(NUM_PORTS)])
        if walks:
            for port in range(NUM_PORTS):
                self.send(port, small_vaddr(24 + port) | 0x8)
            await self.wait_until(lambda: bool(env.reads), 100, f"{label}: read in flight")
        start = env.cycle + 2
        if form == "asid":
            mark = self.present(other_hart, "asid", asid=asid_of(self.spaces[other_hart]),
                                at=start)
        else:
            mark = self.present(other_hart, "vaddr", vaddr=small_vaddr(2 * other_hart),
                                at=start)
        clear_mark = None
        if timing is not None:
            (delay, duration), shift = timing
            clear_mark = self.present(clear_hart, "global", at=start + delay + duration + shift)
        running = await self.finished(other_hart, mark)
        clear = await self.finished(clear_hart, clear_mark) if timing is not None else None
        await self.drain(1000)
        if running is None:
            return None
        self.check_fence(running, label)
        if timing is None:
            return running.accept - start, running.done - running.accept
        if clear is None:
            return None
        self.check_fence(clear, label)
        if running.accept - start != delay:
            sb.error(f"testbench: {label}: the {form} fence was accepted {running.accept - start} "
                     f"cycles after presentation, {delay} when it ran alone, so the replay "
                     f"did not repeat")
            return None
        seen_shift = clear.accept - (running.accept + duration)
        outcome = self.judged(clear, running, label) or "after it"
        if shift <= 0 and seen_shift != shift:
            sb.error(f"testbench: {label}: global fence accepted {seen_shift:+d} from the "
                     f"natural done, so the boundary case was not reached")
        self.outcomes[f"near_finish.{form}.shift{seen_shift:+d}.{outcome.replace(' ', '_')}"] += 1
        metric(f"global_preempt.{form}.{'walks' if walks else 'idle'}.hart{other_hart}."
               f"shift{shift:+d}", f"alone {duration} seen {running.done - running.accept} "
               f"global {clear.done - clear.accept} {outcome}")
        return None


# 3. FOUR SHARED-TLB HITS IN ONE CYCLE
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class LookupRotationTest(OrderBase):
    """All four ports miss their micro-TLBs in one cycle and hit the shared TLB. Each port's
    page is walked by the next port, so it sits in the shared TLB and in no micro-TLB of the
    port that asks for it. The last walk sets the port granted last."""

    async def body(self):
        env = self.env
        settings = self.settings
        rng = random.Random(settings["seed"])
        self.tables, self.spaces = standard_setup()
        # Both harts run one satp, so every walk is cached for both.
        shared = self.spaces[0]
        await self.begin(self.tables.words, [shared, shared])
        pages = iter([bank_vaddr(index) for index in range(16)] +
                     [small_vaddr(index) for index in range(24, 48)])
        rotations = Counter()

        # Right after reset, the last walk on port 3 leaves port 0 first
        await self.restart()
        await self.measure("after reset", pages, [0, 1, 2, 3], rotations)

        # Each port granted last
        for last in range(NUM_PORTS):
            order = [(last + 1 + step) % NUM_PORTS for step in range(NUM_PORTS)]
            await self.measure(f"port {last} granted last", pages, order, rotations)

        # After random traffic, with the walks in random order
        image_satps = [[shared], [shared]]
        for round_index in range(settings["traffic_rounds"]):
            traffic = Traffic(env, SmallPageImage(shared), rng, settings["requests"],
                              {"gap": 0.3, "ready": 0.7}, image_satps)
            traffic.attach()
            await self.drain(settings["traffic_limit"])
            for agent in env.ports:
                agent.source = None
                agent.gap = 0.0
                agent.ready_probability = 1.0
            env.cycle_hooks.remove(traffic.switch_satp)
            order = list(range(NUM_PORTS))
            rng.shuffle(order)
            await self.measure(f"after traffic {round_index}", pages, order, rotations)

        for start, value in sorted(rotations.items()):
            metric(f"lookup_rotation.start_port{start}", value)

    async def measure(self, label, pages, walk_order, rotations):
        """Walk each port's page from the port after it, in walk_order of the walking ports,
        then miss on all four ports in one cycle."""
        env = self.env
        sb = env.scoreboard
        try:
            chosen = {port: next(pages) for port in range(NUM_PORTS)}
        except StopIteration:
            sb.error(f"testbench: {label}: out of fresh pages")
            return
        for walker in walk_order:
            owner = (walker - 1) % NUM_PORTS
            await self.settle([(walker, chosen[owner])])
        await env.wait_cycles(LEAF_SETTLE)
        last = walk_order[-1]
        expected_start = (last + 1) % NUM_PORTS

        start = env.cycle + 3
        tags = {port: self.send(port, chosen[port] | 0x10, at=start) for port in range(NUM_PORTS)}
        await self.wait_until(lambda: all(self.answered(tag) for tag in tags.values()), 200,
                              f"{label}: four hits")
        records = {port: self.record(tag) for port, tag in tags.items()}
        if any(record is None or not hasattr(record, "delivered") for record in records.values()):
            return
        late = [port for port, record in records.items() if record.accept != record.presented]
        if late:
            sb.error(f"testbench: {label}: ports {late} not accepted in the cycle presented")
            return
        latency = {port: record.first_valid - record.accept for port, record in records.items()}
        if any(value < STLB_HIT for value in latency.values()):
            sb.error(f"testbench: {label}: micro-TLB hit among {latency}, so a page was not "
                     f"kept out of its port's micro-TLB")
            return
        served = sorted(range(NUM_PORTS), key=lambda port: latency[port])
        first = served[0]
        rotations[first] += 1
        expected = {(expected_start + step) % NUM_PORTS: STLB_HIT + step
                    for step in range(NUM_PORTS)}
        metric(f"lookup_rotation.{label.replace(' ', '_')}",
               " ".join(f"p{port}:{latency[port]}" for port in range(NUM_PORTS)))
        if sorted(latency.values()) != [STLB_HIT + step for step in range(NUM_PORTS)]:
            sb.error(f"{label}: shared-TLB hit latencies {latency}, expected cycles 3, 4, 5 "
                     f"and 6")
        elif served != [(first + step) % NUM_PORTS for step in range(NUM_PORTS)]:
            sb.error(f"{label}: service order {served} is not a rotation of port order")
        if latency != expected:
            sb.error(f"{label}: last lookup granted to port {last}, so port {expected_start} "
                     f"goes first with {expected}, seen {latency}")


class SmallPageImage:
    """Image view for random traffic over the first small pages of one address space."""

    def __init__(self, satp):
        self.mapped = [PageTarget(satp, small_vaddr(index)) for index in range(24)]
        self.faulting = []


class PageTarget:
    kind = "4k"

    def __init__(self, satp, vaddr):
        self.satp = satp
        self.vaddr = vaddr
