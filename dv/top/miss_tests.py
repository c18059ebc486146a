import json
import random
from bisect import bisect_left
from collections import Counter
from itertools import permutations
from pathlib import Path

import pyuvm

from bg_model import sv39
from bg_model.sv39 import (ACCESS_EXECUTE, ACCESS_READ, FAULT_NONE, PRIV_S, PRIV_U, PTE_A,
                           PTE_D, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X)
from bg_top_tb import INSTALL_WAIT, LOOKUPS_IN_ALL, NUM_HARTS, NUM_PORTS, VPN_WIDTH, metric
from fence_tests import Tables
from top_tests import FORMS, TIMEOUT_MS, BgTest, Traffic, fence_item, make_image, request

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "miss.json").read_text())

# A lookup is granted in stage 0 and answered (hit or miss known) in stage 1, the next cycle.
# An idle port's request presented in cycle c is granted in c + 1.
ANSWER_AFTER_GRANT = 1
ANSWER_AFTER_PRESENT = 2
UTLB_HIT_LATENCY = 1
STLB_HIT_LATENCY = 3
PRIORITY_WAIT = 8   # a leaf that has waited this long for its write goes ahead of lookups
LEAF_PERMISSIONS = (PTE_R, PTE_R | PTE_W, PTE_R | PTE_X, PTE_X, PTE_R | PTE_W | PTE_X)


# BASE
class MissTest(BgTest):
    counts_misses = True

    def build_phase(self):
        super().build_phase()
        self.settings = CASES[type(self).__name__]

    async def open(self, contexts):
        settings = self.settings
        seed = settings["seed"]
        self.image = make_image(seed, contexts=contexts, pages_per_kind=settings["pages_per_kind"])
        self.satp = self.image.satps[0]
        env = self.env
        env.satp = [self.satp, self.satp]
        self.counters = env.count_misses()
        await self.start(self.image, settings["memory_latency"], seed)
        for agent in env.ports:
            agent.keep_history = True

    def pages(self):
        """4 KiB pages of the first context that fetch executes and data reads with MXR."""
        found = []
        for target in self.image.mapped:
            if target.satp != self.satp or target.kind != "4k":
                continue
            if not self.image.words[target.pte_addr] & sv39.PTE_X:
                continue
            if all(self.model(self.item(target, port)).fault == FAULT_NONE
                   for port in range(NUM_PORTS)):
                found.append(target)
        if len(found) < 2:
            raise AssertionError(f"image has {len(found)} usable 4 KiB pages, 2 needed")
        return found

    def model(self, item):
        return sv39.translate(self.image.read_pte, self.satp, item["vaddr"], item["access"],
                              item["priv"], item["sum"], item["mxr"])

    def item(self, page, port, offset=0, **extra):
        pte = self.image.words[page.pte_addr]
        priv = PRIV_U if pte & sv39.PTE_U else PRIV_S
        access = ACCESS_EXECUTE if port % 2 == 0 else ACCESS_READ
        return request((page.vaddr & ~0xFFF) | (offset & 0xFF8), access, priv, 0, 1, **extra)

    def key(self, page):
        return (page.vaddr >> 12, self.satp)

    def on_leaf_read(self, page, since, action):
        """Call action(beat) in the cycle after the leaf PTE's AR is taken, where beat is the
        cycle its R beat is due."""
        latency = self.settings["memory_latency"]

        def hook(bench, cycle):
            for ar_cycle, _arid, address in reversed(bench.ar_log[-4:]):
                if address == page.pte_addr and ar_cycle >= since:
                    bench.cycle_hooks.remove(hook)
                    action(ar_cycle + latency)
                    return
        self.env.cycle_hooks.append(hook)
        return hook

    def last_request(self, port, item):
        for record in reversed(self.env.ports[port].accepted):
            if record.vaddr == item["vaddr"]:
                return record
        raise AssertionError(f"port {port}: request {item['vaddr']:#x} was not accepted")

    def check_lookups(self, label, record, expected):
        cycles = getattr(record, "lookup_cycles", [])
        if len(cycles) != expected:
            self.env.scoreboard.error(f"{label}: port {record.port} request {record.vaddr:#x} "
                                      f"looked up the shared TLB in cycles {cycles}, "
                                      f"{expected} lookup expected")
        return cycles


# WALK END
@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class WalkEndLookupTest(MissTest):
    """A second port looks a page up in the cycle its walk ends and in each of the 12 after."""

    async def body(self):
        await self.open(contexts=1)
        env = self.env
        sb = env.scoreboard
        pages = self.pages()
        low, high = self.settings["offsets"]
        reached = {}
        helped = 0
        number = 0

        for fenced in (False, True):
            for second in range(NUM_PORTS):
                others = [port for port in range(NUM_PORTS) if port != second]
                for offset in range(low, high + 1):
                    number += 1
                    first = others[(offset + second) % len(others)]
                    case = dict(fenced=fenced, first=first, second=second, offset=offset,
                                page=pages[number % len(pages)], hart=number % NUM_HARTS,
                                form=FORMS[number % len(FORMS)])
                    value = await self.meet(**case)

                    # The leaf's install can hold the SRAM in the planned cycle. Another port's
                    # hit in the cycle before keeps the install waiting, since lookups go first.
                    if value != offset:
                        helped += 1
                        helper = next(port for port in others if port != first)
                        value = await self.meet(**case, helper=(helper, pages[(number + 1) %
                                                                             len(pages)]))
                    if value is not None:
                        reached.setdefault((second, fenced), set()).add(value)

        wanted = set(range(low, high + 1))
        for (second, fenced), offsets in sorted(reached.items()):
            metric(f"walk_end_offsets_port{second}{'_fenced' if fenced else ''}",
                   " ".join(str(value) for value in sorted(offsets)))
        for second in range(NUM_PORTS):
            for fenced in (False, True):
                missing = wanted - reached.get((second, fenced), set())
                if missing:
                    sb.error(f"testbench: port {second}{' with fences' if fenced else ''}: no "
                             f"lookup answered at offsets {sorted(missing)} from the leaf beat")
        metric("walk_end_cases", number)
        metric("walk_end_cases_with_helper", helped)

    async def meet(self, fenced, first, second, offset, page, hart, form, helper=None):
        """One case; returns the cycle the second lookup was answered, from the leaf beat."""
        env = self.env
        sb = env.scoreboard
        asid = sv39.satp_asid(self.satp)
        label = (f"port {first} then port {second}, answered {offset} cycles after the leaf "
                 f"beat" + (f", {form} fence from hart {hart}" if fenced else "") +
                 (f", port {helper[0]} hit before" if helper else ""))
        await self.restart()
        if helper is not None:
            await self.single(first, self.item(helper[1], first, 0x40))
            await env.wait_cycles(INSTALL_WAIT)
        start = env.cycle + 3
        first_item = self.item(page, first, 0x10, at=start)
        second_item = self.item(page, second, 0x20)
        helper_item = self.item(helper[1], helper[0], 0x48) if helper else None
        env.ports[first].items.append(first_item)
        plan = {}

        def plan_meeting(beat):
            plan["beat"] = beat
            second_item["at"] = beat + offset - ANSWER_AFTER_PRESENT
            env.ports[second].items.append(second_item)
            if helper_item is not None:
                helper_item["at"] = second_item["at"] - 1
                env.ports[helper[0]].items.append(helper_item)
            if fenced:
                env.fences[hart].items.append(fence_item(form, page.vaddr, asid, beat + offset))
        self.on_leaf_read(page, start, plan_meeting)
        await self.drain(800)

        # Timing reached
        if "beat" not in plan:
            sb.error(f"{label}: the leaf PTE was never read")
            return None
        walks = self.counters.walks_of(self.key(page), since=start)
        if not walks or walks[0].end != plan["beat"]:
            sb.error(f"testbench: {label}: leaf R beat in cycle "
                     f"{walks[0].end if walks else None}, expected {plan['beat']}")
            return None
        records = [self.last_request(first, first_item), self.last_request(second, second_item)]
        if helper_item is not None:
            self.check_lookups(label, self.last_request(helper[0], helper_item), 1)
        cycles = getattr(records[1], "lookup_cycles", [])

        # One walk, one lookup each
        if fenced:
            completed = env.fences[hart].completed
            fence = completed[-1] if completed else None
            if fence is None or fence.accept != plan["beat"] + offset:
                sb.error(f"testbench: {label}: fence accepted in cycle "
                         f"{fence.accept if fence else None}, planned for "
                         f"{plan['beat'] + offset}")
            if len(walks) > 2:
                sb.error(f"{label}: {len(walks)} walks of the page, at most one before and one "
                         f"after the fence expected")
        else:
            if len(walks) != 1:
                sb.error(f"{label}: {len(walks)} walks of the page from cycles "
                         f"{[walk.shown for walk in walks]}, one expected")
            for record in records:
                self.check_lookups(label, record, 1)
        return cycles[0] + ANSWER_AFTER_GRANT - plan["beat"] if cycles else None


# INSTALL HELD BY LOOKUPS
class BusyStream:
    """Shared-TLB hits without end on the busy ports, and one injected request each."""

    def __init__(self, items):
        self.items = items
        self.running = False
        self.sent = [0] * NUM_PORTS
        self.injected = {}

    def finished(self, agent):
        return not self.running and agent.port not in self.injected

    def __call__(self, agent, cycle):
        port = agent.port
        if port in self.injected and self.injected[port][0] <= cycle:
            return self.injected.pop(port)[1]
        if not self.running or port not in self.items:
            return None
        items = self.items[port]
        item = dict(items[self.sent[port] % len(items)])
        self.sent[port] += 1
        return item


@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class WaitingInstallTest(MissTest):
    """A lookup meets a walk's leaf that waits for its write behind three ports' hits."""

    async def body(self):
        settings = self.settings
        await self.open(contexts=1)
        env = self.env
        sb = env.scoreboard
        counters = self.counters
        pages = self.pages()

        # More pages per port than micro-TLB entries, so every busy request looks up
        stream_count = 2 * self.build.utlb_entries + 2
        if len(pages) < stream_count + NUM_PORTS:
            raise AssertionError(f"image has {len(pages)} usable 4 KiB pages, "
                                 f"{stream_count + NUM_PORTS} needed")
        stream_pages = pages[:stream_count]
        targets = pages[stream_count:stream_count + NUM_PORTS]
        for page in stream_pages:
            await self.single(1, self.item(page, 1, 0x8))

        low, high = settings["offsets"]
        met = {port: [] for port in range(NUM_PORTS)}
        for second in range(NUM_PORTS):
            busy = [port for port in range(NUM_PORTS) if port != second]
            stream = BusyStream({port: [self.item(page, port, 8 * port) for page in
                                        stream_pages[index:] + stream_pages[:index]]
                                 for index, port in enumerate(busy)})
            for port in range(NUM_PORTS):
                env.ports[port].source = stream if port in busy else None
            target = targets[second]

            for offset in range(low, high + 1):
                first = busy[offset % len(busy)]
                label = f"port {first} then port {second}, {offset} cycles from the leaf beat"
                stream.running = True
                inject = env.cycle + settings["warm_up"]
                first_item = self.item(target, first, 0x30)
                second_item = self.item(target, second, 0x38)
                stream.injected[first] = (inject, first_item)
                plan = {}

                def meet(beat, second=second, offset=offset, second_item=second_item,
                         plan=plan):
                    plan["beat"] = beat
                    second_item["at"] = beat + offset - ANSWER_AFTER_PRESENT
                    env.ports[second].items.append(second_item)
                self.on_leaf_read(target, inject, meet)
                for _ in range(600):
                    await env.wait_cycles(1)
                    if "beat" in plan and env.cycle > plan["beat"] + offset + 40:
                        break
                stream.running = False
                await self.drain(800)

                if "beat" not in plan:
                    sb.error(f"{label}: the leaf PTE was never read")
                    continue
                walks = counters.walks_of(self.key(target), since=inject)
                if len(walks) != 1:
                    sb.error(f"{label}: {len(walks)} walks of the page from cycles "
                             f"{[walk.shown for walk in walks]}, one expected")
                records = [self.last_request(first, first_item),
                           self.last_request(second, second_item)]
                for record in records:
                    self.check_lookups(label, record, 1)

                # Where the lookup fell against the leaf's write
                beat = walks[0].end if walks else plan["beat"]
                write = counters.first_write(beat)
                cycles = getattr(records[1], "lookup_cycles", [])
                if write is not None and cycles:
                    answered = cycles[0] + ANSWER_AFTER_GRANT
                    if beat < answered <= write:
                        met[second].append((answered - beat, write - beat))

                # Drop the page from every TLB so the next case walks it again
                env.fences[0].items.append(fence_item("vaddr", target.vaddr, 0, env.cycle + 2))
                await self.drain(400)

        for port in range(NUM_PORTS):
            env.ports[port].source = None
            waits = sorted(set(met[port]))
            metric(f"waiting_install_port{port}",
                   " ".join(f"{answered}/{write}" for answered, write in waits) or "none")
            if not any(write >= PRIORITY_WAIT for _answered, write in waits):
                sb.error(f"testbench: port {port}: no lookup was answered while a leaf waited "
                         f"{PRIORITY_WAIT} or more cycles for its write")


# TWO HARTS, ONE PROCESS
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class SharedProcessTest(MissTest):
    """Both harts run one satp and touch one page one after the other."""

    PAIRS = [(0, 2), (1, 3), (0, 3), (1, 2), (2, 0), (3, 1), (2, 1), (3, 0)]

    async def body(self):
        settings = self.settings
        await self.open(contexts=2)
        env = self.env
        sb = env.scoreboard
        pages = self.pages()
        other = self.image.satps[1]
        number = 0

        # Second request after the first one's response
        hit_latencies = set()
        for first, second in self.PAIRS:
            for delay in settings["delays"]:
                number += 1
                page = pages[number % len(pages)]
                label = f"port {first} then port {second}, {delay} cycles after the response"
                await self.restart()
                start = env.cycle + 3
                first_item = self.item(page, first, 0x18, at=start)
                second_item = self.item(page, second, 0x28)
                env.ports[first].items.append(first_item)
                plan = {}

                def after(beat, second=second, delay=delay, second_item=second_item, plan=plan):
                    plan["beat"] = beat
                    second_item["at"] = beat + 1 + delay
                    env.ports[second].items.append(second_item)
                self.on_leaf_read(page, start, after)
                await self.drain(600)
                if "beat" not in plan:
                    sb.error(f"{label}: the leaf PTE was never read")
                    continue

                walks = self.counters.walks_of(self.key(page), since=start)
                if len(walks) != 1:
                    sb.error(f"{label}: {len(walks)} walks of the page from cycles "
                             f"{[walk.shown for walk in walks]}, one expected")
                records = [self.last_request(first, first_item),
                           self.last_request(second, second_item)]
                for record in records:
                    self.check_lookups(label, record, 1)
                later = records[1]
                if later.presented > plan["beat"] + INSTALL_WAIT:
                    latency = later.first_valid - later.accept
                    hit_latencies.add(latency)
                    if latency != STLB_HIT_LATENCY:
                        sb.error(f"{label}: response {latency} cycles after the request, a "
                                 f"shared-TLB hit ({STLB_HIT_LATENCY}) expected")
        metric("shared_process_hit_latency", " ".join(str(v) for v in sorted(hit_latencies)))

        # The second hart takes the process's satp around the leaf beat
        for switch in settings["switches"]:
            for first, second in self.PAIRS[:4]:
                number += 1
                page = pages[number % len(pages)]
                later_hart = second // 2
                label = (f"port {first} then port {second}, hart {later_hart} on the satp "
                         f"{switch} cycles from the leaf beat")
                await self.restart()
                env.satp = [self.satp, self.satp]
                env.satp[later_hart] = other
                start = env.cycle + 3
                first_item = self.item(page, first, 0x18, at=start)
                second_item = self.item(page, second, 0x28)
                env.ports[first].items.append(first_item)
                plan = {}

                def around(beat, second=second, switch=switch, later_hart=later_hart,
                           second_item=second_item, plan=plan):
                    plan["beat"] = beat

                    def take_satp(bench, cycle):
                        if cycle == beat + switch:
                            bench.satp[later_hart] = self.satp
                            bench.cycle_hooks.remove(take_satp)
                    env.cycle_hooks.append(take_satp)
                    second_item["at"] = beat + INSTALL_WAIT + 8
                    env.ports[second].items.append(second_item)
                self.on_leaf_read(page, start, around)
                await self.drain(600)
                if "beat" not in plan:
                    sb.error(f"{label}: the leaf PTE was never read")
                    continue

                # Cached for the hart only when its satp matched in the cycle of the beat
                expected = 1 if switch <= 0 else 2
                walks = self.counters.walks_of(self.key(page), since=start)
                if len(walks) != expected:
                    sb.error(f"{label}: {len(walks)} walks of the page from cycles "
                             f"{[walk.shown for walk in walks]}, {expected} expected")
                later = self.last_request(second, second_item)
                self.check_lookups(label, later, 1)
                if expected == 1 and later.first_valid - later.accept != STLB_HIT_LATENCY:
                    sb.error(f"{label}: response {later.first_valid - later.accept} cycles "
                             f"after the request, a shared-TLB hit ({STLB_HIT_LATENCY}) "
                             f"expected")
        metric("shared_process_cases", number)


# FENCES WITH RESPONSES TAKEN AT ONCE
@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class ReadyHeldFenceTest(MissTest):
    """Random misses under back-to-back fences from both harts, with rsp_ready always high."""

    async def body(self):
        settings = self.settings
        await self.open(contexts=1)
        env = self.env
        sb = env.scoreboard
        counters = self.counters
        rng = random.Random(settings["seed"])
        asid = sv39.satp_asid(self.satp)
        targets = [target for target in self.image.mapped if target.satp == self.satp]

        traffic = Traffic(env, self.image, rng, settings["requests_per_port"], settings,
                          [[self.satp], [self.satp]])
        traffic.attach()

        def fence_storm(bench, cycle):
            if traffic.done():
                return
            for agent in bench.fences:
                if agent.idle() and rng.random() < settings["fence_rate"]:
                    form = rng.choice(FORMS)
                    agent.items.append(fence_item(form, rng.choice(targets).vaddr, asid,
                                                  cycle + rng.randint(*settings["fence_delay"])))
        env.cycle_hooks.append(fence_storm)
        await self.drain(settings["requests_per_port"] * 200)
        env.cycle_hooks.remove(fence_storm)

        # Requests sent back while rsp_ready was high
        answered = [record for record in counters.requests
                    if getattr(record, "delivered", None) is not None]
        held = [record for record in answered if counters.ready_held(record)]
        spans = [len({bisect_left(counters.boundaries, cycle) for cycle in record.lookup_cycles})
                 for record in held]
        widest = max(spans, default=0)
        metric("ready_held_fences", len(sb.fences))
        metric("ready_held_requests_with_lookups", len(held))
        metric("ready_held_lookups_max",
               max((len(record.lookup_cycles) for record in held), default=0))
        metric("ready_held_lookup_intervals_max", widest)
        metric("ready_held_sent_back", sum(1 for span in spans if span > 1))
        if len(held) < len(answered):
            sb.error(f"testbench: {len(answered) - len(held)} answered requests with lookups "
                     f"saw rsp_ready low")
        if widest < settings["intervals_wanted"]:
            sb.error(f"testbench: no request with rsp_ready high looked up in "
                     f"{settings['intervals_wanted']} intervals between fence acceptances "
                     f"(widest {widest}), so the limit of {LOOKUPS_IN_ALL} was not stressed")


# MICRO-TLB REPLACEMENT
class TreePlru:
    """Tree pseudo-LRU over a power-of-two number of ways, one pointer bit per inner node."""

    def __init__(self, ways):
        self.levels = ways.bit_length() - 1
        self.pointers = [0] * (ways - 1)   # 1: the next victim is in the upper half

    def touch(self, way):
        node = 0
        for level in reversed(range(self.levels)):
            upper = (way >> level) & 1
            self.pointers[node] = 1 - upper
            node = 2 * node + 1 + upper

    def victim(self):
        node = 0
        way = 0
        for _ in range(self.levels):
            upper = self.pointers[node]
            way = 2 * way + upper
            node = 2 * node + 1 + upper
        return way


class MicroTlbModel:
    """Entries of one micro-TLB, refilled into the lowest invalid way, else the PLRU victim.

    The interface note does not say which invalid way a refill takes. The highest one gives
    the same victims, because the tree is symmetric.
    """

    def __init__(self, entries, touch_hits=True):
        self.pages = [None] * entries
        self.plru = TreePlru(entries)
        self.touch_hits = touch_hits

    def access(self, page):
        """True on a hit, else refill and return False and the page evicted (or None)."""
        if page in self.pages:
            if self.touch_hits:
                self.plru.touch(self.pages.index(page))
            return True, None
        if None in self.pages:
            way = self.pages.index(None)
        else:
            way = self.plru.victim()
        evicted = self.pages[way]
        self.pages[way] = page
        self.plru.touch(way)
        return False, evicted


@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class MicroTlbReplacementTest(MissTest):
    """Fill one port's micro-TLB, hit some entries, miss new pages, then find the victims
    from the latency of every later request."""

    async def body(self):
        settings = self.settings
        await self.open(contexts=1)
        env = self.env
        sb = env.scoreboard
        entries = self.build.utlb_entries
        rng = random.Random(settings["seed"])
        pool = self.pages()

        # Touch orders, as indices into the fill order
        orders = [dict(order, name=f"directed{index}")
                  for index, order in enumerate(settings["orders"])]
        for index in range(settings["random_orders"]):
            hits = [rng.randrange(entries) for _ in range(rng.randint(*settings["random_hits"]))]
            orders.append({"name": f"random{index}", "hits": hits,
                           "new": rng.randint(*settings["random_new"]), "shuffle": True})

        moved_by_hits = 0
        for number, order in enumerate(orders):
            port = number % NUM_PORTS
            pages = self.spread(pool, entries + order["new"], rng)
            names = {page.vaddr: chr(ord("A") + index) for index, page in enumerate(pages)}
            fill = pages[:entries]
            hits = [fill[index] for index in order["hits"]]
            new = pages[entries:]
            probes = fill + new
            if order.get("shuffle"):
                rng.shuffle(probes)
            sequence = fill + hits + new + probes
            label = (f"port {port}, {order['name']}: " +
                     " ".join(names[page.vaddr] for page in sequence))

            # First victim with and without hit updates
            victims = []
            for touch_hits in (True, False):
                model = MicroTlbModel(entries, touch_hits)
                for page in fill + hits:
                    model.access(page.vaddr)
                victims.append(model.access(new[0].vaddr)[1])
            if victims[0] != victims[1]:
                moved_by_hits += 1
            metric(f"utlb_replacement_{order['name']}_victim", names[victims[0]])

            await self.restart()
            start = env.cycle
            model = MicroTlbModel(entries)
            walked = set()
            wrong = []
            for step, page in enumerate(sequence):
                record = await self.single(port, self.item(page, port, 8 * step))
                await env.wait_cycles(INSTALL_WAIT)
                hit, _evicted = model.access(page.vaddr)
                if hit:
                    kind, expected, lookups = "micro-TLB hit", UTLB_HIT_LATENCY, 0
                elif page.vaddr in walked:
                    kind, expected, lookups = "shared-TLB hit", STLB_HIT_LATENCY, 1
                else:
                    kind, expected, lookups = "walk", None, 1
                walked.add(page.vaddr)
                latency = None if record.first_valid is None else \
                    record.first_valid - record.accept
                if expected is None:
                    if latency is None or latency <= STLB_HIT_LATENCY:
                        wrong.append(f"step {step} {names[page.vaddr]}: {latency} cycles, "
                                     f"a walk expected")
                elif latency != expected:
                    wrong.append(f"step {step} {names[page.vaddr]}: {latency} cycles, "
                                 f"{kind} ({expected}) expected")
                self.check_lookups(f"{label}, step {step}", record, lookups)

            # One walk per page
            for page in pages:
                walks = self.counters.walks_of(self.key(page), since=start)
                if len(walks) != 1:
                    wrong.append(f"page {names[page.vaddr]} walked {len(walks)} times")
            if wrong:
                sb.error(f"{label}: " + "; ".join(wrong))

        metric("utlb_replacement_orders", len(orders))
        metric("utlb_replacement_moved_by_hits", moved_by_hits)
        if moved_by_hits < settings["moved_wanted"]:
            sb.error(f"testbench: hits moved the first victim in {moved_by_hits} orders, "
                     f"{settings['moved_wanted']} wanted")

    def spread(self, pool, count, rng):
        """count pages in random order, at most one set's ways of them in a shared-TLB set."""
        build = self.build
        chosen = []
        per_set = Counter()
        for page in rng.sample(pool, len(pool)):
            index = (page.vaddr >> 12) % build.stlb_sets
            if per_set[index] < build.stlb_ways:
                per_set[index] += 1
                chosen.append(page)
            if len(chosen) == count:
                return chosen
        raise AssertionError(f"image has {len(chosen)} usable 4 KiB pages, {count} needed")


# SHARED-TLB FILL
@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class SharedTlbFillTest(MissTest):
    """Fill every way of every shared-TLB set by walks, then hit every page from another port."""

    async def body(self):
        settings = self.settings
        env = self.env
        sb = env.scoreboard
        build = self.build
        rng = random.Random(settings["seed"])
        tables = Tables()
        self.satp = tables.space(settings["asid"])
        root = sv39.satp_ppn(self.satp) << 12

        def read_pte(address):
            return tables.words.get(address & ~0x7, 0), True

        # Exactly STLB_WAYS pages per set, with random tags, frames and flags
        pages = []
        vpns = set()
        frames = set()
        for index in range(build.stlb_sets):
            placed = 0
            while placed < build.stlb_ways:
                vpn = rng.getrandbits(VPN_WIDTH) // build.stlb_sets * build.stlb_sets + index
                frame = rng.getrandbits(sv39.PTE_PPN_MASK.bit_length())
                if vpn in vpns or frame in frames:
                    continue
                placed += 1
                vpns.add(vpn)
                frames.add(frame)
                flags = PTE_V | PTE_A | rng.choice(LEAF_PERMISSIONS)
                flags |= rng.choice((0, PTE_U)) | rng.choice((0, PTE_D))
                leaf = tables.entry(root, vpn << 12, 0)
                tables.words[leaf] = sv39.make_pte(frame, flags)
                priv = PRIV_U if flags & PTE_U else PRIV_S
                pages.append({"vaddr": vpn << 12, "set": index, "leaf": leaf, "priv": priv})

        # Reads with MXR set are allowed on every leaf above
        for page in pages:
            if sv39.translate(read_pte, self.satp, page["vaddr"], ACCESS_READ, page["priv"], 0,
                              1).fault != FAULT_NONE:
                raise AssertionError(f"model faults the read of {page['vaddr']:#x}")

        env.satp = [self.satp, self.satp]
        await self.start(tables, settings["memory_latency"], settings["seed"])
        for agent in env.ports:
            agent.keep_history = True

        # Fill through all four ports
        rng.shuffle(pages)
        fill_start = env.cycle
        for number, page in enumerate(pages):
            page["fill_port"] = number % NUM_PORTS
            env.ports[page["fill_port"]].items.append(self.read(page, rng))
        await self.drain(len(pages) * settings["cycles_per_walk"])
        await env.wait_cycles(INSTALL_WAIT)
        fill_reads = [address for cycle, _arid, address in env.ar_log if cycle >= fill_start]
        leaf_reads = Counter(fill_reads)
        rewalked = [page for page in pages if leaf_reads[page["leaf"]] != 1]
        metric("stlb_fill_pages", len(pages))
        metric("stlb_fill_reads", len(fill_reads))
        metric("stlb_fill_cycles", env.cycle - fill_start)
        if rewalked:
            sb.error(f"{len(rewalked)} pages had their leaf read other than once while the shared "
                     f"TLB was filled, first " +
                     ", ".join(f"{page['vaddr']:#x} ({leaf_reads[page['leaf']]})"
                               for page in rewalked[:4]))

        # One lookup per cycle. Each block of four takes one page filled through each port and
        # sends it to another port, so no lookup can hit its own micro-TLB.
        pools = [[page for page in pages if page["fill_port"] == port]
                 for port in range(NUM_PORTS)]
        derangements = [order for order in permutations(range(NUM_PORTS))
                        if all(order[port] != port for port in range(NUM_PORTS))]
        lookup_start = env.cycle + 4
        lookups = []
        for block in range(len(pages) // NUM_PORTS):
            order = rng.choice(derangements)
            for port in range(NUM_PORTS):
                page = pools[order[port]].pop()
                item = self.read(page, rng, at=lookup_start + NUM_PORTS * block + port)
                env.ports[port].items.append(item)
                lookups.append((port, page, item))
        await self.drain(len(pages) * settings["cycles_per_walk"])

        # Every lookup a shared-TLB hit
        counters = env.miss_counters
        latencies = Counter()
        wrong = []
        for port, page, item in lookups:
            record = self.last_request(port, item)
            latency = None if record.first_valid is None else record.first_valid - record.accept
            latencies[latency] += 1
            if latency != STLB_HIT_LATENCY:
                wrong.append(f"set {page['set']} page {page['vaddr']:#x} on port {port}, filled "
                             f"through port {page['fill_port']}: {latency} cycles")
            if counters is not None:
                self.check_lookups(f"set {page['set']}", record, 1)
        lookup_reads = [(cycle, address) for cycle, _arid, address in env.ar_log
                        if cycle >= lookup_start]
        metric("stlb_fill_lookups", len(lookups))
        metric("stlb_fill_lookups_not_hit", len(wrong))
        metric("stlb_fill_lookup_reads", len(lookup_reads))
        metric("stlb_fill_lookup_latency",
               " ".join(f"{latency}:{count}" for latency, count in
                        sorted(latencies.items(), key=lambda pair: (pair[0] is None, pair[0]))))
        if wrong:
            sb.error(f"{len(wrong)} of {len(lookups)} lookups of a full shared TLB were not "
                     f"{STLB_HIT_LATENCY}-cycle hits, first " + "; ".join(wrong[:6]))
        if lookup_reads:
            sb.error(f"{len(lookup_reads)} PTE reads while every page was held in the shared TLB, "
                     f"first at {lookup_reads[0][1]:#x} in cycle {lookup_reads[0][0]}")

    def read(self, page, rng, **extra):
        vaddr = page["vaddr"] | (rng.randrange(0x1000) & ~0x7)
        return request(vaddr, ACCESS_READ, page["priv"], 0, 1, **extra)
