import os
from collections import Counter
from itertools import product

import pyuvm
from cocotb.triggers import RisingEdge

from bg_model import sv39
from bg_model.sv39 import ACCESS_READ, FAULT_NONE, PAGE_1G
from bg_top_tb import metric
from fence_tests import (FORMS, GIGA_BASE, NUM_HARTS, FenceBase, Tables, asid_of, giga_vaddr,
                         hart_ports, mega_vaddr, small_vaddr, standard_setup)
from top_tests import SATP_BARE

TIMEOUT_MS = 20

ASID = 5
OTHER_ASID = 9

# Page V sits in a gigabyte of its own, so its walk reads three PTEs after Q's walk.
PAGE_V = GIGA_BASE | (0x15 << 21) | (0x33 << 12) | 0x2A8
PAGE_U = (2 << 30) | (0x07 << 21) | (0x09 << 12) | 0x130
PPN_A = 0x123450
PPN_U = 0x123460
PPN_B = 0x0ABCDE
PPN_B_GIGA = 0x30 << 18
GIGA_OFFSET = (1 << 30) - 1
PAGE_OFFSET = (1 << 12) - 1

FETCH_PORT = 0
DATA_PORT = 1


@pyuvm.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
class StaleSatpReplayTest(FenceBase):
    """A request replayed by a fence after its hart replaced satp keeps its own root.

    Port 1 holds Q translated and untaken and R to page V walking under root X. Hart 0
    then moves to root Y under the same ASID, fences, and fetches V on port 0, so that
    root Y's translation of V is cached while R waits to be translated again.
    """

    FORMS = ("asid", "global")
    LEVELS = (2, 1, 0)
    FETCH_OFFSETS = (0, 1, 3, 25, 60)     # F's transfer after the fence's
    FENCE_DELAYS = (1, 4)                 # fence after the satp write
    RISE_DELAYS = (0, 150)                # port 1 ready after F's response

    async def body(self):
        env = self.env
        sb = env.scoreboard

        # ADDRESS SPACES
        self.tables = Tables()
        old = self.tables.space(ASID)
        self.tables.map(old, PAGE_V, PPN_A)
        self.tables.map(old, PAGE_U, PPN_U)
        new_small = self.tables.space(ASID)
        self.tables.map(new_small, PAGE_V, PPN_B)
        new_giga = self.tables.space(ASID)
        self.tables.map(new_giga, PAGE_V & ~GIGA_OFFSET, PPN_B_GIGA, PAGE_1G)
        other = self.tables.space(OTHER_ASID)
        self.tables.map(other, PAGE_U, PPN_U + 1)
        await self.begin(self.tables.words, [old, other])

        expected_a = (PPN_A << 12) | (PAGE_V & PAGE_OFFSET)
        expected_u = (PPN_U << 12) | (PAGE_U & PAGE_OFFSET)
        expected_b = {new_small: (PPN_B << 12) | (PAGE_V & PAGE_OFFSET),
                      new_giga: (PPN_B_GIGA << 12) | (PAGE_V & GIGA_OFFSET)}
        old_path = dict(sv39.pte_path(self.now_reader(), old, PAGE_V))
        new_leaf = {space: sv39.pte_path(self.now_reader(), space, PAGE_V)[-1][1]
                    for space in (new_small, new_giga)}

        cases = list(product(self.FORMS, self.LEVELS, self.FETCH_OFFSETS))
        hazard = Counter()
        rewalks = Counter()
        fence_latency = Counter()
        replay_latency = 0

        for index, (form, level, offset) in enumerate(cases):
            new = (new_small, new_giga)[index % 2]
            fence_delay = self.FENCE_DELAYS[(index // 2) % 2]
            rise_delay = self.RISE_DELAYS[(index // 3) % 2]
            label = (f"{form} fence, R's level {level} read in flight, F {offset} cycles after "
                     f"the fence, root Y {'1 GiB' if new == new_giga else '4 KiB'}")
            await self.restart([old, other])
            start = env.cycle
            mark = len(env.fences[0].completed)
            state = {"fetch": None, "fence_at": None, "satp_at": None}

            # Q translated and held
            rise = {"cycle": None}
            env.ports[DATA_PORT].ready_override = lambda cycle, rise=rise: \
                rise["cycle"] is not None and cycle >= rise["cycle"]
            tag_q = self.send(DATA_PORT, PAGE_U)
            if not await self.wait_until(
                    lambda: (self.record(tag_q) is not None and
                             self.record(tag_q).first_valid is not None),
                    400, f"{label}: Q's response"):
                continue

            # Satp write, fence and fetch around R's walk
            def launch_fetch(bench, now, offset=offset, state=state, start=start):
                accepted = [f for f in bench.scoreboard.fences
                            if f.hart == 0 and f.accept >= start]
                if accepted:
                    bench.cycle_hooks.remove(launch_fetch)
                    state["fetch"] = self.send(FETCH_PORT, PAGE_V, at=accepted[0].accept + offset)

            def switch(bench, now, ar_cycle, form=form, new=new, fence_delay=fence_delay,
                       offset=offset, state=state):
                bench.satp[0] = new
                state["satp_at"] = now
                state["fence_at"] = now + fence_delay
                self.present(0, form, 0, ASID, at=state["fence_at"])
                if offset == 0:
                    state["fetch"] = self.send(FETCH_PORT, PAGE_V, at=state["fence_at"])
                else:
                    bench.cycle_hooks.append(launch_fetch)

            self.on_read(old_path[level], switch)
            tag_r = self.send(DATA_PORT, PAGE_V)

            fence = await self.finished(0, mark)
            if fence is None:
                continue
            fence_latency[form] = max(fence_latency[form],
                                      self.check_fence(fence, label) or 0)
            await self.wait_until(lambda: state["fetch"] is not None and
                                  self.answered(state["fetch"]), 1500, f"{label}: F's response")

            # Port 1 takes Q and R
            rise["cycle"] = env.cycle + rise_delay
            await self.wait_until(lambda: self.answered(tag_q) and self.answered(tag_r),
                                  rise_delay + 1500, f"{label}: responses to Q and R")
            record_q = self.record(tag_q)
            record_r = self.record(tag_r)
            record_f = self.record(state["fetch"]) if state["fetch"] is not None else None
            if None in (record_q, record_r, record_f) or not all(
                    hasattr(record, "delivered") for record in (record_q, record_r, record_f)):
                continue

            # Stimulus as intended
            if record_r.satp != old or record_r.accept >= state["satp_at"]:
                sb.error(f"{label}: R transferred in cycle {record_r.accept} with satp "
                         f"{record_r.satp:#x}, satp written in cycle {state['satp_at']}")
            if record_f.satp != new or record_f.accept < fence.accept:
                sb.error(f"{label}: F transferred in cycle {record_f.accept} with satp "
                         f"{record_f.satp:#x}, fence accepted in cycle {fence.accept}")
            if record_q.delivered <= fence.accept:
                sb.error(f"{label}: Q taken in cycle {record_q.delivered}, before the fence")
            in_flight = any(address == old_path[level] and issued <= fence.accept <= beat
                            for beat, _, address, issued, _ in env.r_log if issued >= start)
            if not in_flight:
                sb.error(f"{label}: R's level {level} read was not in flight at acceptance "
                         f"(cycle {fence.accept})")

            # R under root X, F under root Y
            if (record_r.paddr, record_r.fault) != (expected_a, FAULT_NONE):
                seen_root = "Y" if record_r.paddr == expected_b[new] else "neither root"
                sb.error(f"{label}: R got paddr {record_r.paddr:#x} fault {record_r.fault} in "
                         f"cycle {record_r.delivered}, expected {expected_a:#x} from root X "
                         f"(seen matches {seen_root})")
            if (record_f.paddr, record_f.fault) != (expected_b[new], FAULT_NONE):
                sb.error(f"{label}: F got paddr {record_f.paddr:#x} fault {record_f.fault} in "
                         f"cycle {record_f.delivered}, expected {expected_b[new]:#x}")
            if (record_q.paddr, record_q.fault) != (expected_u, FAULT_NONE):
                sb.error(f"{label}: Q got paddr {record_q.paddr:#x} fault {record_q.fault}, "
                         f"expected {expected_u:#x}")
            replay_latency = max(replay_latency, record_r.delivered - fence.done)

            # R walked again from root X
            after = [(cycle, address) for cycle, _, address in env.ar_log
                     if cycle >= fence.accept]
            missing = [lvl for lvl, address in old_path.items()
                       if not any(seen == address for _, seen in after)]
            if missing:
                sb.error(f"{label}: no read of root X's level {missing} PTE of V after the "
                         f"fence, so R was not walked from its own root")
            else:
                rewalks[form] += 1
                root_read = min(cycle for cycle, address in after
                                if address == old_path[2])
                fetch_beats = [beat for beat, _, address, issued, _ in env.r_log
                               if address == new_leaf[new] and issued >= fence.accept]
                if fetch_beats and min(fetch_beats) + 4 <= root_read:
                    hazard[form] += 1

            # Later requests see root Y
            await self.settle([(DATA_PORT, PAGE_V), (FETCH_PORT, PAGE_V ^ 0x40)])
            await self.wait_until(lambda: env.scoreboard.outstanding() == 0, 200,
                                  f"{label}: quiet after the follow-up requests")

        for form in self.FORMS:
            metric(f"satp_replay.{form}.cases", sum(1 for case in cases if case[0] == form))
            metric(f"satp_replay.{form}.root_x_rewalks", rewalks[form])
            metric(f"satp_replay.{form}.y_cached_before_r_walk", hazard[form])
            metric(f"satp_replay.{form}.fence_latency_max", fence_latency[form])
        metric("satp_replay.r_after_done_max", replay_latency)
        if not sum(hazard.values()):
            sb.error("no case had root Y's translation of V cached before R's walk began, so "
                     "the stale-satp hazard was never exercised")


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class AcceptanceHitTest(FenceBase):
    """A micro-TLB hit transferred next to a covering fence is answered from the new PTE.

    The port first caches page P, then P's leaf is moved without a fence. A request to P
    and a covering fence follow, the request up to two cycles before or after the fence,
    and the port takes the response only after fence_done.
    """

    PORTS = (DATA_PORT, FETCH_PORT, 3, 2)
    OFFSETS = (-2, -1, 0, 1, 2)          # request transfer after the fence's
    LEAD = 6                             # cycles from the leaf move to the fence
    RELEASE = 5                          # rsp_ready rises this long after fence_done
    IN_PAGE = 0x2A8

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, spaces = standard_setup()
        await self.begin(self.tables.words, spaces)
        pages = {"4 KiB": small_vaddr(13), "2 MiB": mega_vaddr(2) | (0x11 << 12)}

        cases = list(product(self.PORTS, FORMS, range(NUM_HARTS), self.OFFSETS))
        passed = Counter()
        withdrawn = 0
        replay_latency = 0

        for index, (port, form, hart, offset) in enumerate(cases):
            size = tuple(pages)[index % len(pages)]
            page = pages[size]
            space = spaces[port // 2]
            label = (f"port {port}, {size} page, {form} fence from hart {hart}, request "
                     f"{offset:+d} cycles from the fence")
            await self.restart()

            # P cached in the micro-TLB
            warm = await self.settle([(port, page)])
            if warm[0] is None:
                continue
            probe = (await self.settle([(port, page ^ 0x40)]))[0]
            if probe is None:
                continue
            if probe.first_valid != probe.accept + 1:
                sb.error(f"{label}: warm-up hit answered in cycle {probe.first_valid}, "
                         f"transferred {probe.accept}, so P is not in the micro-TLB")

            # Leaf moved without a fence
            vaddr = page | self.IN_PAGE
            old = self.translate_now(space, vaddr, port)
            self.move(space, page)
            moved_at = env.cycle
            new = self.translate_now(space, vaddr, port)
            if old.fault != FAULT_NONE or new.fault != FAULT_NONE or old.paddr == new.paddr:
                sb.error(f"{label}: leaf move gave old {old.paddr:#x} fault {old.fault}, "
                         f"new {new.paddr:#x} fault {new.fault}")
                continue

            # Request and fence around cycle t
            shown = []
            release = {"cycle": None}

            def watch(bench, seen, cycle, port=port, shown=shown):
                if seen["rsp_valid"][port]:
                    shown.append((cycle, seen["rsp_paddr"][port]))

            env.monitors.append(watch)
            env.ports[port].ready_override = lambda cycle, release=release: \
                release["cycle"] is not None and cycle >= release["cycle"]
            fence_at = moved_at + self.LEAD
            tag = self.send(port, vaddr, at=fence_at + offset)
            mark = self.present(hart, form, page, asid_of(space), at=fence_at)
            fence = await self.finished(hart, mark)
            if fence is None:
                env.monitors.remove(watch)
                continue
            self.check_fence(fence, label)
            release["cycle"] = fence.done + self.RELEASE
            answered = await self.wait_until(lambda: self.answered(tag), 1500,
                                             f"{label}: response")
            env.monitors.remove(watch)
            if not answered:
                continue
            record = self.record(tag)

            # Stimulus as intended
            if fence.accept != fence_at or record.accept != fence_at + offset:
                sb.error(f"{label}: fence transferred in cycle {fence.accept} and request in "
                         f"{record.accept}, intended {fence_at} and {fence_at + offset}")
                continue
            if record.delivered < fence.done + self.RELEASE:
                sb.error(f"{label}: response taken in cycle {record.delivered}, fence_done "
                         f"in {fence.done}")
            stale = [result for result in sb.candidates(record, record.delivered)
                     if result.matches(old.paddr, FAULT_NONE)]
            if stale:
                sb.error(f"{label}: the model still allows the old page {old.paddr:#x}")

            # New page delivered
            if (record.paddr, record.fault) != (new.paddr, FAULT_NONE):
                seen = "old page" if record.paddr == old.paddr else "neither page"
                sb.error(f"{label}: request transferred {record.accept} got paddr "
                         f"{record.paddr:#x} fault {record.fault} in cycle {record.delivered}, "
                         f"expected {new.paddr:#x} (seen is the {seen}), fence accepted "
                         f"{fence.accept} done {fence.done}")
            else:
                passed[form] += 1
            late = [cycle for cycle, paddr in shown if cycle >= fence.done and paddr == old.paddr]
            if late:
                sb.error(f"{label}: old page {old.paddr:#x} shown in cycles {late[:4]} after "
                         f"fence_done in cycle {fence.done}")
            if any(cycle <= fence.accept and paddr == old.paddr for cycle, paddr in shown):
                withdrawn += 1
            replay_latency = max(replay_latency, record.delivered - release["cycle"])
            await self.drain(500)

        metric("acceptance_hit.cases", len(cases))
        for form in FORMS:
            metric(f"acceptance_hit.{form}.new_page", passed[form])
        metric("acceptance_hit.old_page_withdrawn", withdrawn)
        metric("acceptance_hit.wait_after_release_max", replay_latency)
        if not withdrawn:
            sb.error("the old page was never shown before a fence, so no withdrawal was "
                     "exercised")


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class SatpSameCycleTest(FenceBase):
    """A satp write in the cycle of a request on the same hart.

    Both ports of one hart present a request one cycle before, in or one cycle after the
    cycle whose satp carries the new value, with the page cached under the old satp or not,
    while the other hart presents the same page under its own satp. The write comes from a
    cycle hook or from the test coroutine itself.
    """

    TRANSITIONS = (("x", "y"), ("y", "x"), ("x", "bare"), ("bare", "x"))
    OFFSETS = (-1, 0, 1)                  # request transfer after the first cycle of new satp
    WRITERS = ("hook", "coroutine")
    LEAD = 6                              # cycles from the case start to the satp write
    FOLLOW = 3                            # a later request on each port, under new satp

    async def write_satp(self, hart, value, cycle):
        # At an edge this coroutine resumes ahead of the cycle loop, so env.cycle still holds
        # the cycle before and the value is driven in `cycle`. The testbench flags a transfer
        # whose satp differs from the bench's, so a different order shows up as an error.
        env = self.env
        while env.cycle < cycle - 1:
            await RisingEdge(env.dut.clk)
        env.satp[hart] = value

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, spaces = standard_setup()
        named = {"x": spaces[0], "y": spaces[1], "bare": SATP_BARE}
        await self.begin(self.tables.words, [spaces[0], spaces[0]])
        pages = [small_vaddr(5), mega_vaddr(1) | (0x21 << 12), small_vaddr(17),
                 giga_vaddr(0) | (0x1A5 << 12)]

        cases = list(product(range(NUM_HARTS), self.TRANSITIONS, self.OFFSETS, (True, False),
                             self.WRITERS))
        passed = Counter()

        for index, (hart, (before, after), offset, warm, writer) in enumerate(cases):
            old, new = named[before], named[after]
            other = 1 - hart
            page = pages[index % len(pages)] | 0x3C8
            label = (f"hart {hart} satp {before} to {after} by {writer}, request {offset:+d} "
                     f"cycles from the write, page {'cached' if warm else 'not cached'}")
            satps = [spaces[0]] * NUM_HARTS
            satps[hart] = old
            await self.restart(satps)

            if warm:
                warmed = await self.settle([(port, page) for port in hart_ports(hart)])
                if None in warmed:
                    continue

            # Satp write and the requests around it
            switch = env.cycle + self.LEAD
            plan = {}
            for port in hart_ports(hart):
                plan[self.send(port, page, at=switch + offset)] = \
                    (port, new if offset >= 0 else old, switch + offset)
                plan[self.send(port, page ^ 0x40, at=switch + self.FOLLOW + 1)] = \
                    (port, new, None)
            plan[self.send(2 * other + 1, page, at=switch)] = (2 * other + 1, spaces[0], switch)
            if writer == "hook":
                def change(bench, now, hart=hart, new=new):
                    bench.satp[hart] = new
                self.at_cycle(switch, change)
            else:
                await self.write_satp(hart, new, switch)
            if not await self.wait_until(lambda: all(self.answered(tag) for tag in plan), 1500,
                                         f"{label}: responses"):
                continue

            # Stimulus as intended, then the model's translation under the intended satp
            failed = False
            for tag, (port, satp, accept) in plan.items():
                record = self.record(tag)
                expected = sv39.translate(self.now_reader(), satp, record.vaddr, record.access,
                                          record.priv, record.sum, record.mxr)
                what = f"{label}: port {port} request transferred in cycle {record.accept}"
                if accept is not None and record.accept != accept:
                    sb.error(f"{what}, intended {accept}")
                    failed = True
                    continue
                if record.satp != satp:
                    sb.error(f"{what} under satp {record.satp:#x}, intended {satp:#x}")
                    failed = True
                if (record.paddr, record.fault) != (expected.paddr, expected.fault):
                    sb.error(f"{what}: seen paddr {record.paddr:#x} fault {record.fault}, "
                             f"expected paddr {expected.paddr:#x} fault {expected.fault} under "
                             f"satp {satp:#x}")
                    failed = True
                hit = warm and accept is not None and accept < switch and \
                    sv39.satp_mode(old) == sv39.SATP_MODE_SV39
                passthrough = sv39.satp_mode(satp) != sv39.SATP_MODE_SV39
                if accept is not None and port // 2 == hart and (hit or passthrough) and \
                        record.first_valid != record.accept + 1:
                    sb.error(f"{what}: first valid in cycle {record.first_valid}, a "
                             f"{'micro-TLB hit' if hit else 'passthrough'} answers in 1")
                    failed = True
            if not failed:
                passed[writer] += 1

        metric("satp_same_cycle.cases", len(cases))
        for writer in self.WRITERS:
            metric(f"satp_same_cycle.{writer}.passed", passed[writer])
        if env.satp_late:
            sb.error(f"testbench: satp written after the inputs were driven in "
                     f"{len(env.satp_late)} cycles, first {env.satp_late[:4]}")


# SATP ROUND TRIP
ROUND_ASID = 7
ROUND_PAGE = 0x12345000
NEXT_PAGE = 0x12346000               # same 2 MiB region as ROUND_PAGE
ROUND_FRAMES = {"a": {ROUND_PAGE: 0x111, NEXT_PAGE: 0x112},
                "b": {ROUND_PAGE: 0x222, NEXT_PAGE: 0x223}}
FAR_VADDR = 0x7000000000
FAR_ASID = 99
FETCH_PORT_1 = 2
DATA_PORT_1 = 3


@pyuvm.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
class SatpReturnTest(FenceBase):
    """A held response withdrawn after its hart left its satp and wrote it back.

    Port 2 holds a translation of V made under root A. Hart 1 moves to root B of the same
    ASID with a global fence, port 3 caches root B's translation of V (or the pointers of
    its 2 MiB region), and hart 1 writes root A back without a fence. A fence from hart 0
    that covers nothing then withdraws port 2's response, which must again come from root A.
    In the second group port 3 also reads V under root A after the fence, so a walk from
    root B's cached pointers runs next to port 2's replay.
    """

    HELD_FORMS = ("vaddr_asid", "asid", "global")
    SHARED_FORMS = ("vaddr_asid", "asid")
    OFFSETS = range(7)                   # port 3's request after the fence
    SETTLE = 100                         # cycles before port 3's request under root B
    RETURN_DELAY = 20                    # root A written back after port 3's response
    FENCE_DELAY = 2                      # hart 0 fence after the write
    RELEASE = 100                        # port 2 ready after the fence

    def frame(self, root, vaddr):
        return ROUND_FRAMES[root][vaddr] << 12

    async def body(self):
        env = self.env
        sb = env.scoreboard
        sb.unfenced_reuse = True
        if os.environ.get("BG_PORTS_ONLY", "0") != "1":
            env.count_misses()

        # TWO ROOTS OF ONE ASID
        self.tables = Tables()
        self.roots = {}
        for root in ("a", "b"):
            self.roots[root] = self.tables.space(ROUND_ASID)
            for vaddr, ppn in ROUND_FRAMES[root].items():
                self.tables.map(self.roots[root], vaddr, ppn)
        await self.begin(self.tables.words, [SATP_BARE, self.roots["a"]])

        self.counts = Counter()
        for form in self.HELD_FORMS:
            await self.round_trip(form, None)
        for form, offset in product(self.SHARED_FORMS, self.OFFSETS):
            await self.round_trip(form, offset)

        for name, value in sorted(self.counts.items()):
            metric(f"satp_return.{name}", value)
        if not self.counts["withdrawn"]:
            sb.error("no fence withdrew port 2's held response, so no replay was exercised")
        # With one walker port 2's older replay keeps the walker, so port 3 can only join it.
        if self.build.num_walkers > 1 and not self.counts["shared.walk_cache_walks"]:
            sb.error("port 3 never walked V from root B's cached pointers next to port 2's "
                     "replay, so the shared walk was never exercised")

    async def round_trip(self, form, offset):
        env = self.env
        label = f"{form} fence from hart 0" + ("" if offset is None else
                                              f", port 3 reads V {offset} cycles after it")
        await self.restart([SATP_BARE, self.roots["a"]])

        # Port 2 holds V from root A
        shown = []
        release = {"cycle": None}

        def watch(bench, seen, cycle):
            if seen["rsp_valid"][FETCH_PORT_1]:
                shown.append((cycle, seen["rsp_paddr"][FETCH_PORT_1]))

        env.monitors.append(watch)
        env.ports[FETCH_PORT_1].ready_override = lambda cycle: \
            release["cycle"] is not None and cycle >= release["cycle"]
        held = self.send(FETCH_PORT_1, ROUND_PAGE, access=ACCESS_READ)
        try:
            await self.check_round_trip(label, form, offset, held, shown, release)
        finally:
            env.monitors.remove(watch)
        await self.drain(500)

    async def check_round_trip(self, label, form, offset, held, shown, release):
        env = self.env
        group = "held" if offset is None else "shared"
        sb = env.scoreboard
        root_a = self.roots["a"]
        root_b = self.roots["b"]
        if not await self.wait_until(lambda: self.record(held) is not None and
                                     self.record(held).first_valid is not None, 400,
                                     f"{label}: port 2's first response"):
            return
        if shown[-1][1] != self.frame("a", ROUND_PAGE):
            sb.error(f"{label}: port 2 first showed {shown[-1][1]:#x}, expected "
                     f"{self.frame('a', ROUND_PAGE):#x}")

        # Hart 1 moves to root B
        switch = env.cycle + 2
        self.at_cycle(switch, lambda bench, now: bench.satp.__setitem__(1, root_b))
        moved = await self.fence(1, "global", at=switch + 1)
        if moved is None:
            return
        self.check_fence(moved, label)
        again = self.frame("a", ROUND_PAGE)
        if not await self.wait_until(lambda: any(cycle > moved.accept and paddr == again
                                                 for cycle, paddr in shown), 500,
                                     f"{label}: port 2 showing {again:#x} after the global "
                                     f"fence"):
            return

        # Port 3 caches root B
        await env.wait_cycles(self.SETTLE)
        cached = NEXT_PAGE if group == "shared" else ROUND_PAGE
        record_b = (await self.settle([(DATA_PORT_1, cached)]))[0]
        if record_b is None or not hasattr(record_b, "delivered"):
            return
        if (record_b.satp, record_b.paddr, record_b.fault) != \
                (root_b, self.frame("b", cached), FAULT_NONE):
            sb.error(f"{label}: port 3 read {cached:#x} under satp {record_b.satp:#x} and got "
                     f"{record_b.paddr:#x} fault {record_b.fault}, expected "
                     f"{self.frame('b', cached):#x} from root B")

        # Root A back, then a fence that covers nothing of ASID 7
        back = env.cycle + self.RETURN_DELAY
        self.at_cycle(back, lambda bench, now: bench.satp.__setitem__(1, root_a))
        fence_at = back + self.FENCE_DELAY
        mark = self.present(0, form, FAR_VADDR, FAR_ASID, at=fence_at)
        live = None
        if offset is not None:
            live = self.send(DATA_PORT_1, ROUND_PAGE, at=fence_at + offset)
        release["cycle"] = fence_at + self.RELEASE
        fence = await self.finished(0, mark)
        if fence is None:
            return
        self.check_fence(fence, label)
        tags = [held] + ([live] if live is not None else [])
        if not await self.wait_until(lambda: all(self.answered(tag) for tag in tags), 1500,
                                     f"{label}: responses after the fence"):
            return

        # Stimulus as intended
        record = self.record(held)
        if fence.accept != fence_at:
            sb.error(f"{label}: hart 0 fence transferred in cycle {fence.accept}, intended "
                     f"{fence_at}")
        if record.satp != root_a:
            sb.error(f"{label}: port 2 request captured satp {record.satp:#x}")
        withdrawn = any(cycle == fence.accept and paddr == again for cycle, paddr in shown) and \
            not any(cycle == fence.accept + 1 and paddr == again for cycle, paddr in shown)
        self.counts["withdrawn"] += withdrawn

        # Port 2 answered from root A
        expected = sv39.translate(self.now_reader(), record.satp, record.vaddr, record.access,
                                  record.priv, record.sum, record.mxr)
        seen = (record.paddr, record.fault)
        if seen != (expected.paddr, expected.fault):
            source = "root B" if record.paddr == self.frame("b", ROUND_PAGE) else "neither root"
            sb.error(f"{label}: port 2 request of {ROUND_PAGE:#x} captured under root A, "
                     f"{'withdrawn' if withdrawn else 'not withdrawn'} by the fence in cycle "
                     f"{fence.accept}, handed over {record.paddr:#x} fault {record.fault} in "
                     f"cycle {record.delivered}, expected {expected.paddr:#x} (seen is from "
                     f"{source})")
        else:
            self.counts[f"{group}.{form}.root_a"] += 1

        # Port 3 next to the replay
        if live is None:
            return
        record_live = self.record(live)
        if record_live.accept != fence_at + offset or record_live.satp != root_a:
            sb.error(f"{label}: port 3 read of V transferred in cycle {record_live.accept} "
                     f"under satp {record_live.satp:#x}, intended {fence_at + offset} under "
                     f"root A")
        leaf_b = self.pte_address(root_b, ROUND_PAGE, 0)
        pointers_b = {self.pte_address(root_b, ROUND_PAGE, level) for level in (2, 1)}
        after = [address & ~0x7 for cycle, _, address in env.ar_log if cycle >= fence.accept]
        if leaf_b in after and not pointers_b & set(after):
            self.counts["shared.walk_cache_walks"] += 1
        if record_live.paddr == self.frame("b", ROUND_PAGE):
            self.counts["shared.port3_root_b"] += 1


# CROSS-HART WALK CACHE
CROSS_ASID = 0x33
PAGE_Q = 0x40601000
PAGE_P = 0x40605000                  # same 2 MiB region as PAGE_Q
CROSS_FRAMES = {"R1": {PAGE_Q: 0x11001, PAGE_P: 0x11000},
                "R2": {PAGE_Q: 0x22001, PAGE_P: 0x22000}}
CROSS_GROUPS = {FETCH_PORT_1: "fetch", DATA_PORT_1: "data"}


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class CrossHartWalkCacheTest(FenceBase):
    """A hart must not share a walk that started from another hart's walk-cache entry.

    Hart 0 runs root R1 and hart 1 root R2, both under one ASID. Port 3 reads Q, so R2's
    pointers of the 2 MiB region of Q and P are cached for hart 1. Hart 1 then writes R1's
    satp without a fence and reads P, on port 2 in the first group and on port 3 in the
    second, and port 1 reads P a set number of cycles later or after hart 1's answer. Port 0
    reads P once port 1 is answered, and hart 1 fences the ASID last. Hart 0 never ran R2,
    so ports 1 and 0 must get R1's frame, while hart 1 may get either root's.
    """

    SATP_DELAY = 10                      # hart 1's satp write after Q's response
    READ_DELAY = 3                       # hart 1's read of P after the satp write
    DELAYS = {FETCH_PORT_1: (*range(1, 31), None),     # None: after hart 1's answer
              DATA_PORT_1: tuple(range(7))}

    def frame(self, root, vaddr):
        return (CROSS_FRAMES[root][vaddr] << 12) | (vaddr & PAGE_OFFSET)

    def root_of(self, paddr):
        for root in CROSS_FRAMES:
            if paddr == self.frame(root, PAGE_P):
                return root
        return "neither"

    async def body(self):
        env = self.env
        sb = env.scoreboard
        sb.unfenced_reuse = True

        # TWO ROOTS OF ONE ASID
        self.tables = Tables()
        self.roots = {}
        for root, frames in CROSS_FRAMES.items():
            self.roots[root] = self.tables.space(CROSS_ASID)
            for vaddr, ppn in frames.items():
                self.tables.map(self.roots[root], vaddr, ppn)
        self.start_satp = [self.roots["R1"], self.roots["R2"]]
        await self.begin(self.tables.words, self.start_satp)

        self.counts = Counter()
        self.failed = {port: [] for port in self.DELAYS}
        for port, delays in self.DELAYS.items():
            for delay in delays:
                if not await self.cross(port, delay):
                    self.failed[port].append(delay)

        # RESULTS
        for port, delays in self.DELAYS.items():
            group = CROSS_GROUPS[port]
            failed = self.failed[port]
            metric(f"cross_hart.{group}.cases", len(delays))
            metric(f"cross_hart.{group}.failed", len(failed))
            metric(f"cross_hart.{group}.failed_delays",
                   ",".join("answer" if delay is None else str(delay) for delay in failed)
                   or "none")
            if not self.counts[f"{group}.walk_cache_walks"]:
                sb.error(f"port {port}'s walk of P never started from hart 1's walk-cache "
                         f"entry of R2, so the shared walk was never exercised")
            if not self.counts[f"{group}.overlapped"]:
                sb.error(f"port 1's read of P never came while port {port}'s walk of P was in "
                         f"flight, so no join was possible")
        for name, value in sorted(self.counts.items()):
            metric(f"cross_hart.{name}", value)

    async def cross(self, port, delay):
        env = self.env
        sb = env.scoreboard
        group = CROSS_GROUPS[port]
        root_one = self.roots["R1"]
        root_two = self.roots["R2"]
        when = f"after port {port}'s answer" if delay is None else \
            f"{delay} cycles after port {port}"
        label = (f"port {port} reads P {self.READ_DELAY} cycles after hart 1's satp write, "
                 f"port 1 reads P {when}")
        await self.restart(self.start_satp)

        # Hart 1 caches R2's pointers
        warm_tag = self.send(DATA_PORT_1, PAGE_Q)
        if not await self.wait_until(lambda: self.answered(warm_tag), 400,
                                     f"{label}: port 3's answer for Q"):
            return False
        warm = self.record(warm_tag)
        expected_q = self.translate_now(root_two, PAGE_Q, DATA_PORT_1)
        if (warm.satp, warm.paddr, warm.fault) != (root_two, expected_q.paddr, FAULT_NONE):
            sb.error(f"{label}: port 3 read Q in cycle {warm.accept} under satp "
                     f"{warm.satp:#x} and got {warm.paddr:#x} fault {warm.fault}, expected "
                     f"{expected_q.paddr:#x} from R2")
            return False
        pointers_two = {self.pte_address(root_two, PAGE_P, level) for level in (2, 1)}
        warm_reads = {address & ~0x7 for cycle, _, address in env.ar_log
                      if warm.accept <= cycle <= warm.delivered}
        if not pointers_two <= warm_reads:
            sb.error(f"{label}: port 3's walk of Q did not read R2's pointers of the region, "
                     f"so nothing was cached for hart 1")
            return False

        # Hart 1 moves to R1 without a fence and reads P
        switch = warm.delivered + self.SATP_DELAY
        self.at_cycle(switch, lambda bench, now: bench.satp.__setitem__(1, root_one))
        read_at = switch + self.READ_DELAY
        own = self.send(port, PAGE_P, at=read_at)

        # Hart 0 reads P on port 1, then on port 0
        if delay is None:
            if not await self.wait_until(lambda: self.answered(own), 600,
                                         f"{label}: port {port}'s answer for P"):
                return False
            data_at = self.record(own).delivered + 1
        else:
            data_at = read_at + delay
        data = self.send(DATA_PORT, PAGE_P, at=data_at)
        if not await self.wait_until(lambda: self.answered(data), 600,
                                     f"{label}: port 1's answer for P"):
            return False
        fetch_at = self.record(data).delivered + 1
        fetch = self.send(FETCH_PORT, PAGE_P, at=fetch_at)
        if not await self.wait_until(lambda: self.answered(fetch) and self.answered(own), 600,
                                     f"{label}: answers for P on ports 0 and {port}"):
            return False

        # Hart 1 fences the reused ASID
        fence = await self.fence(1, "asid", asid=CROSS_ASID)
        if fence is None:
            return False
        self.check_fence(fence, label)

        # Stimulus as intended
        changes = [(cycle, value) for cycle, value in sb.satp_history.get(1, [])
                   if cycle > warm.accept]
        if changes[:1] != [(switch, root_one)]:
            sb.error(f"{label}: hart 1's satp changed as {[(c, hex(v)) for c, v in changes]} "
                     f"after Q's transfer, intended R1's satp from cycle {switch}")
            return False
        records = {}
        for sent, tag, accept in ((port, own, read_at), (DATA_PORT, data, data_at),
                                  (FETCH_PORT, fetch, fetch_at)):
            record = self.record(tag)
            if record.accept != accept or record.satp != root_one:
                sb.error(f"{label}: port {sent}'s read of P transferred in cycle "
                         f"{record.accept} under satp {record.satp:#x}, intended {accept} "
                         f"under R1")
                return False
            records[sent] = record

        # First walk of P after the switch
        leaves = {self.pte_address(root_one, PAGE_P, 0): "R1",
                  self.pte_address(root_two, PAGE_P, 0): "R2"}
        reads = {address & ~0x7 for cycle, _, address in env.ar_log if cycle >= read_at}
        beats = sorted((beat, leaves[address & ~0x7]) for beat, _, address, issued, _
                       in env.r_log if issued >= read_at and address & ~0x7 in leaves)
        if not beats:
            sb.error(f"{label}: no leaf PTE of P was read after cycle {read_at}")
            return False
        walk_end, walk_root = beats[0]
        if walk_root == "R2" and not pointers_two & reads:
            self.counts[f"{group}.walk_cache_walks"] += 1
        if data_at + 2 <= walk_end:
            self.counts[f"{group}.overlapped"] += 1

        # Hart 0 from R1 alone
        passed = True
        expected = {sent: self.translate_now(root_one, PAGE_P, sent)
                    for sent in (DATA_PORT, FETCH_PORT)}
        for sent in (DATA_PORT, FETCH_PORT):
            record = records[sent]
            if (record.paddr, record.fault) != (expected[sent].paddr, expected[sent].fault):
                passed = False
                self.counts[f"{group}.port{sent}_{self.root_of(record.paddr)}"] += 1
        if not passed:
            seen = ", ".join(f"port {sent} {records[sent].paddr:#x} fault "
                             f"{records[sent].fault} in cycle {records[sent].delivered} "
                             f"({self.root_of(records[sent].paddr)}'s frame)"
                             for sent in (DATA_PORT, FETCH_PORT))
            sb.error(f"{label}: port 3 read Q under R2 in cycle {warm.accept}, hart 1 ran R1 "
                     f"from cycle {switch}, P was read on port {port} in cycle {read_at}, "
                     f"port 1 in cycle {data_at} and port 0 in cycle {fetch_at}. Expected "
                     f"{expected[DATA_PORT].paddr:#x} (R1's frame) on ports 1 and 0, seen "
                     f"{seen}. The first walk of P read {walk_root}'s leaf, beat in cycle "
                     f"{walk_end}")
        else:
            self.counts[f"{group}.hart0_R1"] += 1

        # Hart 1 from either root
        record = records[port]
        legal = {(self.translate_now(satp, PAGE_P, port).paddr, FAULT_NONE)
                 for satp in (root_one, root_two)}
        if (record.paddr, record.fault) not in legal:
            passed = False
            sb.error(f"{label}: port {port} read P under R1 in cycle {record.accept} and got "
                     f"{record.paddr:#x} fault {record.fault}, expected the frame of R1 or R2")
        else:
            self.counts[f"{group}.hart1_{self.root_of(record.paddr)}"] += 1

        # Both harts on R1 after the fence
        later = await self.settle([(DATA_PORT_1, PAGE_P | 0x40), (DATA_PORT, PAGE_P | 0x80)])
        for sent, record in zip((DATA_PORT_1, DATA_PORT), later):
            if record is None or not hasattr(record, "delivered"):
                passed = False
                continue
            expected = self.translate_now(root_one, record.vaddr, sent)
            if (record.paddr, record.fault) != (expected.paddr, expected.fault):
                passed = False
                sb.error(f"{label}: port {sent} read {record.vaddr:#x} after hart 1's fence "
                         f"and got {record.paddr:#x} fault {record.fault}, expected "
                         f"{expected.paddr:#x}")
        await self.drain(500)
        return passed
