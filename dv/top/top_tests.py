import json
import os
import random
from collections import Counter, deque
from pathlib import Path

import pyuvm
from pyuvm import uvm_test

from bg_model import pagetable, sv39
from bg_model.sv39 import (ACCESS_EXECUTE, ACCESS_READ, ACCESS_WRITE, FAULT_ACCESS, FAULT_NONE,
                           FAULT_PAGE, PRIV_M, PRIV_S, PRIV_U)
from bg_top_tb import NUM_HARTS, NUM_PORTS, BgTopEnv, current_build, metric

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "top.json").read_text())
PHYS_BASE = CASES["phys_base"]
PHYS_SIZE = CASES["phys_size"]
VADDR_MASK = (1 << sv39.VADDR_WIDTH) - 1
SATP_BARE = 0
TIMEOUT_MS = 20


def make_image(seed, **options):
    return pagetable.generate(seed, PHYS_BASE, PHYS_SIZE, **options)


def latency_range(value):
    return (value, value) if isinstance(value, int) else tuple(value)


def seeds_to_run(settings):
    """Seeds of a random test, replaced by the comma-separated list in BG_SEEDS if it is set."""
    listed = os.environ.get("BG_SEEDS", "").strip()
    if not listed:
        return settings["seeds"]
    return [int(word) for word in listed.split(",")]


def port_accesses(port):
    # Even ports fetch, odd ports load and store.
    if port % 2 == 0:
        return (ACCESS_EXECUTE,)
    return (ACCESS_READ, ACCESS_READ, ACCESS_WRITE)


def choose_access(read_pte, satp, vaddr, port, rng, allowed_rate=0.8, accesses=port_accesses):
    """Access, priv, SUM and MXR for vaddr, mostly ones the page allows."""
    options = [(access, priv, sum_bit, mxr) for access in set(accesses(port))
               for priv in (PRIV_U, PRIV_S) for sum_bit in (0, 1) for mxr in (0, 1)]
    rng.shuffle(options)
    preferred = rng.choice(accesses(port))
    options.sort(key=lambda option: option[0] != preferred)
    if rng.random() < allowed_rate:
        for option in options:
            if sv39.translate(read_pte, satp, vaddr, *option).fault == FAULT_NONE:
                return option
    return options[0]


def request(vaddr, access=ACCESS_READ, priv=PRIV_S, sum_bit=0, mxr=0, **extra):
    item = {"vaddr": vaddr & VADDR_MASK, "access": access, "priv": priv, "sum": sum_bit,
            "mxr": mxr}
    item.update(extra)
    return item


def allowed_request(image, satp, vaddr, port, rng, **extra):
    access, priv, sum_bit, mxr = choose_access(image.read_pte, satp, vaddr, port, rng, 1.0)
    return request(vaddr, access, priv, sum_bit, mxr, **extra)


class Traffic:
    """Random request source over the targets of each hart's current satp."""

    def __init__(self, env, image, rng, count, settings, hart_satps, accesses=port_accesses):
        self.env = env
        self.accesses = accesses
        self.image = image
        self.rng = rng
        self.count = count
        self.settings = settings
        self.hart_satps = hart_satps
        self.sent = [0] * NUM_PORTS
        self.recent = [deque(maxlen=4) for _ in range(NUM_PORTS)]
        self.by_root = {}
        for target in image.mapped + image.faulting:
            root = sv39.satp_ppn(target.satp)
            entry = self.by_root.setdefault(root, ([], []))
            entry[0 if target.kind in pagetable.MAPPED_KINDS else 1].append(target)

    def attach(self):
        for agent in self.env.ports:
            agent.source = self
            agent.withdrawn = 0
            agent.gap = self.settings.get("gap", 0.3)
            agent.ready_probability = self.settings.get("ready", 0.6)
            agent.withdraw = self.settings.get("withdraw", 0.0)
        self.env.cycle_hooks.append(self.switch_satp)

    def switch_satp(self, env, cycle):
        rate = self.settings.get("satp_switch", 0.0)
        for hart in range(NUM_HARTS):
            if self.rng.random() < rate:
                if self.rng.random() < self.settings.get("bare", 0.0):
                    env.satp[hart] = SATP_BARE
                else:
                    env.satp[hart] = self.rng.choice(self.hart_satps[hart])

    def finished(self, agent):
        return self.sent[agent.port] - agent.withdrawn >= self.count

    def done(self):
        return all(self.finished(agent) for agent in self.env.ports)

    def __call__(self, agent, cycle):
        port = agent.port
        if self.finished(agent):
            return None
        self.sent[port] += 1
        rng = self.rng
        satp = self.env.satp[agent.hart]
        mapped, faulting = self.by_root.get(sv39.satp_ppn(satp), ([], []))
        roll = rng.random()
        if rng.random() < self.settings.get("machine", 0.0):
            return request(rng.getrandbits(sv39.VADDR_WIDTH), rng.choice(self.accesses(port)),
                           PRIV_M)
        if self.recent[port] and roll < 0.5:
            vaddr = (rng.choice(self.recent[port]) & ~0xFFF) | rng.randrange(0x1000)
        elif mapped and roll < 0.85:
            vaddr = rng.choice(mapped).vaddr
        elif faulting and roll < 0.95:
            vaddr = rng.choice(faulting).vaddr
        else:
            vaddr = rng.getrandbits(sv39.VADDR_WIDTH)
        self.recent[port].append(vaddr)
        access, priv, sum_bit, mxr = choose_access(self.env.history.reader(cycle), satp, vaddr,
                                                   port, rng, accesses=self.accesses)
        return request(vaddr, access, priv, sum_bit, mxr)


# BASE TEST
class BgTest(uvm_test):
    counts_misses = False   # walks per page and satp, lookups per request

    def build_phase(self):
        self.env = BgTopEnv("env", self)
        self.settings = CASES.get(type(self).__name__, {})
        self.build = current_build()

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.body()
            self.env.finish()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    async def start(self, image, latency=20, seed=0, error_words=None):
        # A netlist keeps only the ports, so the lookup counter has nothing to sample there.
        if self.counts_misses and os.environ.get("BG_PORTS_ONLY", "0") != "1":
            self.env.count_misses()
        await self.env.start(image.words, error_words, latency_range(latency), seed,
                             out_of_order=self.settings.get("out_of_order", False),
                             r_gap=self.settings.get("r_gap", 0.0))

    def check_memory_order(self, label, overtakes_before, gaps_before):
        """Report how often R left out of AR order and RVALID was held back."""
        env = self.env
        overtakes = env.r_overtakes - overtakes_before
        metric(f"{label}_r_overtakes", overtakes)
        metric(f"{label}_r_gaps", env.ram.gaps - gaps_before)
        if env.ram.out_of_order and self.build.num_walkers > 1 and not overtakes:
            env.scoreboard.error(f"testbench: {label}: no R beat overtook an older read")

    async def restart(self, image=None, cycles=3):
        """Reset the block and the memory model, optionally with a new image."""
        env = self.env
        env.reset(cycles)
        await env.wait_cycles(cycles + 2)
        if image is not None:
            env.ram.mem.clear()
            env.ram.load(image.words)
            env.history.base = dict(image.words)
            env.history.changes.clear()

    async def drain(self, limit):
        if not await self.env.wait_quiet(limit):
            self.env.scoreboard.error(f"traffic not finished after {limit} cycles")

    async def single(self, port, item, limit=400):
        agent = self.env.ports[port]
        agent.keep_history = True
        count = len(agent.accepted)
        agent.items.append(item)
        await self.drain(limit)
        if len(agent.accepted) == count:
            raise AssertionError(f"port {port}: request {item['vaddr']:#x} never accepted")
        return agent.accepted[-1]


# PASSTHROUGH
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class PassthroughTest(BgTest):
    """Bare, other MODE values and M mode answer the next cycle with vaddr."""

    counts_misses = True

    async def body(self):
        rng = random.Random(self.settings["seed"])
        image = make_image(self.settings["seed"])
        env = self.env
        sv48 = sv39.satp_value(9, 1, sv39.satp_ppn(image.satps[0]))
        env.satp = [SATP_BARE, sv48]
        await self.start(image)
        for agent in env.ports:
            agent.keep_history = True
        count = self.settings["requests_per_port"]

        for phase in range(2):
            if phase == 1:
                env.satp = [image.satps[0], image.satps[1]]
            for agent in env.ports:
                agent.accepted.clear()
                for _ in range(count):
                    priv = PRIV_M if phase else rng.choice((PRIV_U, PRIV_S, PRIV_M))
                    agent.items.append(request(rng.getrandbits(sv39.VADDR_WIDTH),
                                               rng.choice(port_accesses(agent.port)), priv,
                                               rng.getrandbits(1), rng.getrandbits(1)))
            await self.drain(count * 10)

            for agent in env.ports:
                accepts = [r.accept for r in agent.accepted]
                gaps = Counter(b - a for a, b in zip(accepts, accepts[1:]))
                late = [r for r in agent.accepted if r.first_valid != r.accept + 1]
                if late:
                    env.scoreboard.error(
                        f"port {agent.port}: {len(late)} passthrough responses not valid in the "
                        f"cycle after acceptance, first vaddr {late[0].vaddr:#x} accepted "
                        f"{late[0].accept} valid {late[0].first_valid}")
                if not gaps or max(gaps) != 1:
                    env.scoreboard.error(f"port {agent.port}: back-to-back passthrough "
                                         f"requests not accepted every cycle, gaps {dict(gaps)}")
                metric(f"passthrough_phase{phase}_max_gap_port{agent.port}",
                       max(gaps) if gaps else "none")


# RESET
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class FirstCycleAfterResetTest(BgTest):
    """A request and a fence in the first cycle after each reset are handled."""

    counts_misses = True

    async def body(self):
        seed = self.settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed)
        env = self.env
        env.satp = [image.satps[0], image.satps[1]]
        within = self.settings["accept_within"]
        reset_cycles = 5

        first = reset_cycles + 1
        for round_index in range(self.settings["resets"] + 1):
            if round_index:
                first = env.reset(reset_cycles)
            for agent in env.ports:
                agent.keep_history = True
                target = rng.choice(image.targets(env.satp[agent.hart]))
                agent.items.append(allowed_request(image, env.satp[agent.hart], target.vaddr,
                                                   agent.port, rng, at=first))
            env.fences[round_index % NUM_HARTS].items.append({"at": first})
            if round_index == 0:
                await self.start(image)
            await self.drain(600)

            for agent in env.ports:
                accepted = agent.accepted[-1] if agent.accepted else None
                if accepted is None or accepted.presented != first or \
                        accepted.accept - accepted.presented > within:
                    env.scoreboard.error(
                        f"port {agent.port}: request presented in the first cycle after reset "
                        f"{round_index} accepted in cycle "
                        f"{accepted.accept if accepted else None}, first cycle {first}")
            fence_agent = env.fences[round_index % NUM_HARTS]
            if not fence_agent.completed or fence_agent.completed[-1].presented != first:
                env.scoreboard.error(f"hart {fence_agent.hart}: fence of the first cycle "
                                     f"after reset {round_index} did not complete")
            first = env.cycle + 1 + reset_cycles + 1


# LATENCY TARGETS
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class LatencyTest(BgTest):
    """Hit latencies, walk latency at the 20-cycle memory and hit throughput."""

    counts_misses = True

    async def body(self):
        settings = self.settings
        seed = settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, contexts=2, pages_per_kind=40)
        env = self.env
        sb = env.scoreboard
        satp = image.satps[0]
        env.satp = [satp, satp]
        await self.start(image, settings["memory_latency"])

        def usable(target):
            # Fetch and data ports both need a permitted access to the page
            return any(all(sv39.translate(image.read_pte, satp, target.vaddr, access, priv, 1,
                                          0).fault == FAULT_NONE
                           for access in (ACCESS_EXECUTE, ACCESS_READ))
                       for priv in (PRIV_U, PRIV_S))
        four_k = [t for t in image.mapped if t.satp == satp and t.kind == "4k" and usable(t)]
        if len(four_k) < 11:
            raise AssertionError(f"image has {len(four_k)} usable 4 KiB pages, 11 needed")
        bound = settings["walk_bound"]

        def measured(name, record, limit, exact=False):
            value = record.first_valid - record.accept
            metric(name, value)
            if (value != limit) if exact else (value > limit):
                sb.error(f"{name}: {value} cycles, target {'=' if exact else '<='} {limit}")
            return value

        # Uncontended walk, then micro-TLB and shared-TLB hits of the same page
        page = four_k[0]
        walk = await self.single(0, allowed_request(image, satp, page.vaddr, 0, rng))
        measured("walk_uncontended", walk, bound)
        again = await self.single(0, allowed_request(image, satp, page.vaddr ^ 0x8, 0, rng))
        measured("utlb_hit_latency", again, settings["utlb_hit"], exact=True)
        await env.wait_cycles(10)
        shared = await self.single(1, allowed_request(image, satp, page.vaddr ^ 0x10, 1, rng))
        measured("stlb_hit_latency", shared, settings["stlb_hit"], exact=True)

        # One request per cycle per port on hits
        await self.restart()
        pages = four_k[1:1 + NUM_PORTS]
        for agent in env.ports:
            await self.single(agent.port, allowed_request(image, satp, pages[agent.port].vaddr,
                                                          agent.port, rng))
        start = env.cycle + 4
        for agent in env.ports:
            agent.gap = 0.0
            agent.ready_probability = 1.0
            base = allowed_request(image, satp, pages[agent.port].vaddr, agent.port, rng)
            for index in range(settings["burst"]):
                item = dict(base, vaddr=(base["vaddr"] & ~0xFFF) | (index * 8), at=start)
                agent.items.append(item)
        await self.drain(400)
        for agent in env.ports:
            burst = agent.accepted[-settings["burst"]:]
            span = burst[-1].accept - burst[0].accept + 1
            rate = settings["burst"] / span
            metric(f"hit_throughput_port{agent.port}", f"{rate:.2f}")
            if rate < 1.0:
                sb.error(f"port {agent.port}: {settings['burst']} micro-TLB hits took {span} "
                         f"cycles")

        # All four ports missing at once
        await self.restart()
        if self.build.num_walkers > 1:
            chosen = [four_k[5], four_k[6], four_k[5], four_k[6]]
        else:
            chosen = [four_k[5]] * NUM_PORTS
        start = env.cycle + 4
        for agent in env.ports:
            agent.items.append(allowed_request(image, satp, chosen[agent.port].vaddr, agent.port,
                                               rng, at=start))
        await self.drain(600)
        worst = max(measured(f"walk_contended_port{agent.port}", agent.accepted[-1], bound)
                    for agent in env.ports)
        metric("walk_contended_max", worst)

        # Four different pages at once, reported only
        await self.restart()
        start = env.cycle + 4
        for agent in env.ports:
            agent.items.append(allowed_request(image, satp, four_k[7 + agent.port].vaddr,
                                               agent.port, rng, at=start))
        await self.drain(800)
        values = sorted(a.accepted[-1].first_valid - a.accepted[-1].accept for a in env.ports)
        metric("walk_four_pages", " ".join(str(v) for v in values))
        first_round = values[:self.build.num_walkers]
        if max(first_round) > bound:
            sb.error(f"four pages at once: first walks answered after {first_round} cycles")


# PTE ENCODINGS
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class PteFaultTest(BgTest):
    """Every faulting PTE encoding, and every mapped page, for each access and privilege."""

    counts_misses = True

    async def body(self):
        seed = self.settings["seed"]
        image = make_image(seed)
        env = self.env
        sb = env.scoreboard
        env.satp = [image.satps[0], image.satps[1]]
        await self.start(image, self.settings["memory_latency"], seed)
        for agent in env.ports:
            agent.keep_history = True
            agent.ready_probability = 0.7

        # Model sanity: every listed encoding faults
        for target in image.faulting:
            for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE):
                priv = PRIV_U if image.read_pte(target.pte_addr)[0] & sv39.PTE_U else PRIV_S
                result = sv39.translate(image.read_pte, target.satp, target.vaddr, access, priv)
                faults = not target.stores_only or access == ACCESS_WRITE
                if faults and result.fault != FAULT_PAGE:
                    sb.error(f"model: {target.kind} at {target.vaddr:#x} access {access} gives "
                             f"fault {result.fault}")

        for first in range(0, len(image.satps), NUM_HARTS):
            contexts = image.satps[first:first + NUM_HARTS]
            env.satp = (contexts * NUM_HARTS)[:NUM_HARTS]
            for hart in range(NUM_HARTS):
                targets = image.targets(env.satp[hart])
                for target in targets:
                    for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE):
                        port = hart * 2 + (0 if access == ACCESS_EXECUTE else 1)
                        for priv in (PRIV_U, PRIV_S):
                            env.ports[port].items.append(request(target.vaddr, access, priv,
                                                                 sum_bit=1, mxr=0,
                                                                 tag=target.kind))
            await self.drain(20000)

        seen = Counter()
        for agent in env.ports:
            for record in agent.accepted:
                if getattr(record, "fault", None) == FAULT_PAGE:
                    seen[record.tag] += 1
        for kind in pagetable.FAULT_KINDS:
            metric(f"pte_fault_responses.{kind}", seen[kind])
            if not seen[kind]:
                sb.error(f"no page fault seen for {kind}")


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class SlverrTest(BgTest):
    """An AXI error on the PTE read of each level gives an access fault."""

    counts_misses = True

    async def body(self):
        seed = self.settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed)
        env = self.env
        sb = env.scoreboard
        env.satp = [image.satps[0], image.satps[1]]
        await self.start(image, self.settings["memory_latency"], seed)
        for agent in env.ports:
            agent.keep_history = True

        for level in (2, 1, 0):
            await self.restart()
            chosen = []
            for hart in range(NUM_HARTS):
                satp = env.satp[hart]
                pages = [t for t in image.mapped if t.satp == satp and t.kind in ("4k", "64k")]
                rng.shuffle(pages)
                for target in pages[:self.settings["targets_per_level"]]:
                    path = dict(sv39.pte_path(image.read_pte, satp, target.vaddr))
                    env.history.error_words.add(path[level])
                    chosen.append((hart, target))
            for hart, target in chosen:
                for port in (hart * 2, hart * 2 + 1):
                    env.ports[port].items.append(allowed_request(image, env.satp[hart],
                                                                 target.vaddr, port, rng,
                                                                 tag=level))
            await self.drain(3000)
            errors = sum(1 for agent in env.ports for r in agent.accepted
                         if r.tag == level and getattr(r, "fault", None) == FAULT_ACCESS)
            metric(f"slverr_access_faults.level{level}", errors)
            if not errors:
                sb.error(f"no access fault for an AXI error at level {level}")
            env.history.error_words.clear()


# DESIGN-REVIEW CASES
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class SatpChangeTest(BgTest):
    """Hart 0 changes satp between a miss and its shared-TLB hit or walk end."""

    counts_misses = True

    async def body(self):
        seed = self.settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, contexts=2)
        env = self.env
        sb = env.scoreboard
        old, new = image.satps
        await self.start(image, self.settings["memory_latency"])

        # Same vaddr, different outcome in the two address spaces, three-level walks first
        pairs = []
        for target in sorted(image.mapped, key=lambda t: t.kind != "4k"):
            if target.satp == old and not target.is_global:
                here = sv39.translate(image.read_pte, old, target.vaddr, ACCESS_READ, PRIV_S, 1,
                                      1)
                other = sv39.translate(image.read_pte, new, target.vaddr, ACCESS_READ, PRIV_S, 1,
                                       1)
                if here.fault == FAULT_NONE and here.response() != other.response():
                    pairs.append(target.vaddr)
        if not pairs:
            raise AssertionError("image has no vaddr mapped differently in two contexts")
        pairs = pairs[:4]

        def read(vaddr, at=0, port=1):
            access = ACCESS_EXECUTE if port % 2 == 0 else ACCESS_READ
            return request(vaddr, access, PRIV_S, 1, 1, at=at)

        async def switch_case(vaddr, delay, warm):
            await self.restart()
            env.satp = [old, old]
            if warm:
                await self.single(0, read(vaddr, port=0))
                await env.wait_cycles(10)
            start = env.cycle + 3
            env.ports[1].items.append(read(vaddr, start))
            env.ports[3].items.append(read(vaddr ^ 0x20, start + 1))

            def hook(bench, cycle):
                if cycle == start + delay:
                    bench.satp[0] = new
            env.cycle_hooks.append(hook)
            await self.drain(400)
            env.cycle_hooks.remove(hook)
            for port in (1, 0, 1, 3):
                await self.single(port, read(vaddr, port=port))
            env.satp[0] = old
            await self.single(1, read(vaddr))

        for delay in (1, 2):
            await switch_case(rng.choice(pairs), delay, warm=True)
        for delay in self.settings["walk_delays"]:
            await switch_case(rng.choice(pairs), delay, warm=False)
        metric("satp_change_cases", 2 + len(self.settings["walk_delays"]))


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class LastBeatJoinTest(BgTest):
    """A second port misses the same page around the cycle the walk's leaf R arrives."""

    counts_misses = True

    async def body(self):
        seed = self.settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, contexts=1)
        env = self.env
        satp = image.satps[0]
        env.satp = [satp, satp]
        await self.start(image, self.settings["memory_latency"])
        pages = [t for t in image.mapped if t.kind == "4k"]
        low, high = self.settings["offsets"]
        leaf_offsets = []
        for offset in range(low, high):
            await self.restart()
            page = rng.choice(pages)
            second = 1 if offset % 2 else 2
            start = env.cycle + 3
            env.ports[0].items.append(allowed_request(image, satp, page.vaddr, 0, rng, at=start))
            env.ports[second].items.append(allowed_request(image, satp, page.vaddr ^ 0x40, second,
                                                           rng, at=start + offset))
            env.ports[3].items.append(allowed_request(image, satp, page.vaddr ^ 0x80, 3, rng,
                                                      at=start + offset + 1))
            await self.drain(600)
            beats = [c for c, *_ in env.r_log if c > start]
            if len(beats) >= 3:
                leaf_offsets.append(beats[2] - start)
        metric("leaf_r_offsets_seen", " ".join(str(v) for v in sorted(set(leaf_offsets))))
        metric("join_offsets_swept", f"{low}..{high - 1}")


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class HartLocalAsidTest(BgTest):
    """Both harts use the same ASIDs for different address spaces."""

    counts_misses = True

    async def body(self):
        seed = self.settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, contexts=2)
        env = self.env
        first, second = image.satps
        mode = sv39.SATP_MODE_SV39
        crossed = [sv39.satp_value(mode, sv39.satp_asid(first), sv39.satp_ppn(second)),
                   sv39.satp_value(mode, sv39.satp_asid(second), sv39.satp_ppn(first))]
        hart_satps = [[first, second], crossed]
        env.satp = [first, crossed[0]]
        await self.start(image, self.settings["memory_latency"], seed)
        traffic = Traffic(env, image, rng, self.settings["requests_per_port"],
                          {"gap": 0.2, "ready": 0.8, "satp_switch": 0.01}, hart_satps)
        traffic.attach()
        await self.drain(self.settings["requests_per_port"] * 200)
        self.check_memory_order("hart_local_asid", 0, 0)


# ACCESS TYPES ON EVERY PORT
def any_access(port):
    return (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE)


def swapped_accesses(port):
    # Fetch ports load and store, data ports fetch.
    if port % 2 == 0:
        return (ACCESS_READ, ACCESS_WRITE)
    return (ACCESS_EXECUTE,)


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class AccessTypePortTest(BgTest):
    """Reads and writes on the fetch ports and execute on the data ports, through walks,
    shared-TLB hits and micro-TLB hits, then every access type on every port at random."""

    counts_misses = True

    def pick(self, image, satp, vaddr, access, rng):
        """Privilege, SUM and MXR under which the page allows access, if there is one."""
        options = [(priv, sum_bit, mxr) for priv in (PRIV_U, PRIV_S) for sum_bit in (0, 1)
                   for mxr in (0, 1)]
        rng.shuffle(options)
        for priv, sum_bit, mxr in options:
            if sv39.translate(image.read_pte, satp, vaddr, access, priv, sum_bit,
                              mxr).fault == FAULT_NONE:
                return request(vaddr, access, priv, sum_bit, mxr)
        return request(vaddr, access, *options[0])

    async def body(self):
        settings = self.settings
        seed = settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, pages_per_kind=settings["pages_per_kind"])
        env = self.env
        sb = env.scoreboard
        env.satp = [image.satps[0], image.satps[0]]
        await self.start(image, settings["memory_latency"], seed)
        limits = {"utlb": settings["utlb_hit"], "stlb": settings["stlb_hit"]}

        # Pages that allow every access type, taken in turn from each page size
        def allows_all(target):
            return all(any(sv39.translate(image.read_pte, target.satp, target.vaddr, access,
                                          priv, 1, 0).fault == FAULT_NONE
                           for priv in (PRIV_U, PRIV_S))
                       for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE))
        by_kind = [[t for t in image.mapped if t.kind == kind and allows_all(t)]
                   for kind in pagetable.MAPPED_KINDS]
        pages = [kind[index] for index in range(max(map(len, by_kind))) for kind in by_kind
                 if index < len(kind)]
        groups = settings["rounds"] * NUM_PORTS
        if len(pages) < groups:
            raise AssertionError(f"image has {len(pages)} pages that allow every access, "
                                 f"{groups} needed")

        # Each page is first walked from one port, hit again there, and then taken from the
        # shared TLB by every other port. Both harts run under the page's satp, so they share
        # its entry.
        seen = Counter()
        allowed = Counter()
        for group in range(groups):
            await self.restart()
            page = pages[group]
            satp = page.satp
            env.satp = [satp, satp]
            first = group % NUM_PORTS
            order = [first] + [port for port in range(NUM_PORTS) if port != first]
            for index, port in enumerate(order):
                accesses = list(swapped_accesses(port))
                if group // NUM_PORTS:
                    accesses.reverse()
                for step in range(2):
                    path = ("walk" if index == 0 else "stlb") if step == 0 else "utlb"
                    access = accesses[step % len(accesses)]
                    vaddr = page.vaddr ^ (8 * rng.randrange(1, 64))
                    record = await self.single(port, self.pick(image, satp, vaddr, access, rng))
                    latency = record.first_valid - record.accept
                    if path == "walk":
                        if not limits["stlb"] < latency <= settings["walk_bound"]:
                            sb.error(f"port {port}: walk of {page.kind} page {page.vaddr:#x} "
                                     f"answered after {latency} cycles")
                        await env.wait_cycles(10)
                    elif latency != limits[path]:
                        sb.error(f"port {port}: {path} hit of {page.kind} page {page.vaddr:#x} "
                                 f"answered after {latency} cycles, {limits[path]} expected")
                    seen[port, access, path] += 1
                    if getattr(record, "fault", None) == FAULT_NONE:
                        allowed[port, access, path] += 1

        names = {ACCESS_READ: "read", ACCESS_WRITE: "write", ACCESS_EXECUTE: "execute"}
        for port in range(NUM_PORTS):
            for access in swapped_accesses(port):
                for path in ("walk", "stlb", "utlb"):
                    key = (port, access, path)
                    metric(f"access_port{port}_{names[access]}_{path}",
                           f"{seen[key]} {allowed[key]}")
                    if not allowed[key]:
                        sb.error(f"port {port}: no permitted {names[access]} answered by "
                                 f"{path}")

        # Every access type on every port, with backpressure and satp changes
        await self.restart()
        hart_satps = [image.satps[:2], image.satps[1:]]
        env.satp = [hart_satps[0][0], hart_satps[1][0]]
        traffic = Traffic(env, image, rng, settings["requests_per_port"], settings, hart_satps,
                          accesses=any_access)
        traffic.attach()
        responses_before = sb.stats.responses
        await self.drain(settings["requests_per_port"] * 200)
        env.cycle_hooks.clear()
        metric("access_random_responses", sb.stats.responses - responses_before)


# RANDOM TRAFFIC
@pyuvm.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
class RandomTrafficTest(BgTest):
    """Random page tables and streams with backpressure on every port."""

    counts_misses = True

    async def body(self):
        settings = self.settings
        env = self.env
        responses_before = 0
        for index, seed in enumerate(seeds_to_run(settings)):
            rng = random.Random(seed)
            image = make_image(seed)
            hart_satps = [image.satps[:2], image.satps[1:]]
            env.satp = [hart_satps[0][0], hart_satps[1][0]]
            if index == 0:
                await self.start(image, settings["memory_latency"], seed)
            else:
                await self.restart(image)

            # A few PTE words below the root answer with an AXI error
            env.history.error_words.clear()
            env.ram.decode_error_words.clear()
            for number in range(settings.get("error_words", 0)):
                target = rng.choice([t for t in image.mapped if t.kind in ("4k", "64k")])
                path = dict(sv39.pte_path(image.read_pte, target.satp, target.vaddr))
                word = path[0]
                env.history.error_words.add(word)
                if number % 2:
                    env.ram.decode_error_words.add(word)

            traffic = Traffic(env, image, rng, settings["requests_per_port"], settings,
                              hart_satps)
            traffic.attach()
            order_before = (env.r_overtakes, env.ram.gaps)
            await self.drain(settings["requests_per_port"] * 200)
            env.cycle_hooks.clear()
            self.check_memory_order(f"random_seed{seed}", *order_before)
            stats = env.scoreboard.stats
            metric(f"random_seed{seed}_responses", stats.responses - responses_before)
            metric(f"random_seed{seed}_max_latency", stats.max_latency)
            responses_before = stats.responses


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class ResetMidTrafficTest(BgTest):
    """Reset with walks outstanding, then traffic again from the first cycle."""

    counts_misses = True

    async def body(self):
        settings = self.settings
        seed = settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed)
        env = self.env
        hart_satps = [image.satps[:2], image.satps[1:]]
        env.satp = [hart_satps[0][0], hart_satps[1][0]]
        await self.start(image, settings["memory_latency"], seed)
        traffic = Traffic(env, image, rng, settings["requests_per_port"],
                          dict(settings, gap=0.2, ready=0.7), hart_satps)
        traffic.attach()
        resets_done = 0
        for cycles in settings["reset_cycles"][:settings["resets"]]:
            await env.wait_cycles(rng.randrange(100, 300))
            for _ in range(2000):
                if env.reads:
                    break
                await env.wait_cycles(1)
            if not env.reads:
                env.scoreboard.error("no walk outstanding to reset under")
                break
            first = env.reset(cycles)
            resets_done += 1

            # Every port presents a request in the first cycle after reset
            for agent in env.ports:
                agent.keep_history = True
                satp = env.satp[agent.hart]
                agent.items.append(allowed_request(image, satp, rng.choice(
                    image.targets(satp)).vaddr, agent.port, rng, at=first, tag="first"))
            await env.wait_cycles(cycles + 8)
            for agent in env.ports:
                record = agent.accepted[-1] if agent.accepted else None
                if record is None or record.tag != "first" or record.accept - first > 5:
                    env.scoreboard.error(f"port {agent.port}: request of the first cycle after "
                                         f"the reset ending in cycle {first} not accepted "
                                         f"within 5 cycles")
        metric("resets_under_walk", resets_done)
        await self.drain(settings["requests_per_port"] * 200)
        self.check_memory_order("reset_mid_traffic", 0, 0)


# FENCES
def covering_forms(target):
    if target.is_global:
        return ["global", "vaddr"]
    return ["global", "asid", "vaddr", "vaddr_asid"]


def fence_item(form, vaddr, asid, at):
    return {"use_vaddr": int(form.startswith("vaddr")), "vaddr": vaddr & VADDR_MASK,
            "use_asid": int(form in ("asid", "vaddr_asid")), "asid": asid, "at": at}


@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class FenceRandomTest(BgTest):
    """PTE changes under traffic, each followed by a covering fence from either hart."""

    counts_misses = True

    async def body(self):
        settings = self.settings
        env = self.env
        sb = env.scoreboard
        sets = self.build.stlb_sets
        for index, seed in enumerate(seeds_to_run(settings)):
            rng = random.Random(seed)
            image = make_image(seed)
            hart_satps = [image.satps[:2], image.satps[1:]]
            env.satp = [hart_satps[0][0], hart_satps[1][0]]
            if index == 0:
                await self.start(image, settings["memory_latency"], seed)
            else:
                await self.restart(image)
            traffic = Traffic(env, image, rng, settings["requests_per_port"], settings,
                              hart_satps)
            traffic.attach()
            mutable = [t for t in image.mapped if not (t.is_global and t.kind == "1g")]
            same_kind = {kind: [t for t in image.mapped if t.kind == kind]
                         for kind in pagetable.MAPPED_KINDS}
            forms_seen = Counter()
            next_change = [env.cycle + settings["mutation_every"]]

            def mutate(bench, cycle):
                if cycle < next_change[0] or traffic.done():
                    return
                next_change[0] = cycle + rng.randrange(settings["mutation_every"] // 2,
                                                       settings["mutation_every"] * 3 // 2)
                target = rng.choice(mutable)
                pte = bench.history.value(target.pte_addr, cycle)
                original = image.words[target.pte_addr]
                choice = rng.random()
                if choice < 0.2:
                    value = pte & ~sv39.PTE_V
                elif choice < 0.5:
                    donor = rng.choice(same_kind[target.kind])
                    donor_pte = image.words[donor.pte_addr]
                    value = (pte & ~(sv39.PTE_PPN_MASK << sv39.PTE_PPN_SHIFT)) | \
                        (donor_pte & (sv39.PTE_PPN_MASK << sv39.PTE_PPN_SHIFT))
                elif choice < 0.7:
                    value = pte ^ rng.choice((sv39.PTE_W, sv39.PTE_X, sv39.PTE_U))
                    # Keep it a leaf with a legal R/W pair
                    if not value & (sv39.PTE_R | sv39.PTE_X) or \
                            value & sv39.PTE_W and not value & sv39.PTE_R:
                        value |= sv39.PTE_R
                else:
                    value = original
                if target.kind == "64k":
                    group = target.pte_addr & ~(16 * 8 - 1)
                    bench.load_words({group + 8 * sub: value for sub in range(16)})
                else:
                    bench.load_words({target.pte_addr: value})
                hart = rng.randrange(NUM_HARTS)
                form = rng.choice(covering_forms(target))
                at = cycle + rng.randint(*settings["fence_delay"])
                bench.fences[hart].items.append(fence_item(
                    form, target.vaddr, sv39.satp_asid(target.satp), at))
                forms_seen[(hart, form)] += 1
                if rng.random() < settings["extra_fence"]:
                    other = rng.choice(image.mapped)
                    hart = rng.randrange(NUM_HARTS)
                    form = rng.choice(["global", "asid", "vaddr", "vaddr_asid"])
                    bench.fences[hart].items.append(fence_item(
                        form, other.vaddr, sv39.satp_asid(other.satp), at))
                    forms_seen[(hart, form)] += 1

            env.cycle_hooks.append(mutate)
            order_before = (env.r_overtakes, env.ram.gaps)
            await self.drain(settings["requests_per_port"] * 150)
            env.cycle_hooks.clear()
            self.check_memory_order(f"fence_random_seed{seed}", *order_before)

            for hart in range(NUM_HARTS):
                for form in ("global", "asid", "vaddr", "vaddr_asid"):
                    metric(f"fences_seed{seed}.hart{hart}.{form}", forms_seen[(hart, form)])
                    if not forms_seen[(hart, form)]:
                        sb.error(f"fence form {form} never sent from hart {hart}")
            metric(f"fence_stale_answers_seed{seed}", sb.stats.stale_allowed)

        # Completion targets, counted from transfer
        worst = Counter()
        for agent in env.fences:
            for fence in agent.completed:
                retire = max([c for c, rid, addr, issued, resp in env.r_log
                              if rid in fence.reads_outstanding and c >= fence.accept
                              and issued <= fence.accept] or [fence.accept])
                scan = 0 if fence.form == "global" else sets
                limit = max(fence.accept + scan, retire) + 4
                worst[fence.form] = max(worst[fence.form], fence.done - fence.accept)
                if fence.done > limit:
                    sb.error(f"hart {agent.hart}: {fence.form} fence accepted {fence.accept} "
                             f"done {fence.done}, last walk read returned {retire}, "
                             f"target {limit}")
        for form in ("global", "asid", "vaddr", "vaddr_asid"):
            metric(f"fence_{form}_latency_max", worst[form])


FORMS = ("global", "asid", "vaddr", "vaddr_asid")


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class FenceDirectedTest(BgTest):
    """Fence latency per form and hart, both harts at once, and fences racing walks."""

    counts_misses = True

    def last_fence(self, hart):
        completed = self.env.fences[hart].completed
        if not completed:
            raise AssertionError(f"no fence from hart {hart} completed\n" +
                                 "\n".join(self.env.scoreboard.errors[:10]))
        return completed[-1]

    def fence_limit(self, form):
        return 4 if form == "global" else self.build.stlb_sets + 4

    def check_latency(self, fence, limit, what):
        latency = fence.done - fence.accept
        if latency > limit:
            self.env.scoreboard.error(f"{what}: {fence.form} fence from hart {fence.hart} done "
                                      f"{latency} cycles after transfer, target {limit}")
        return latency

    async def body(self):
        seed = self.settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, contexts=2)
        env = self.env
        sb = env.scoreboard
        satp = image.satps[0]
        env.satp = [satp, image.satps[1]]
        await self.start(image, self.settings["memory_latency"], seed)
        asid = sv39.satp_asid(satp)
        pages = [t for t in image.mapped if t.satp == satp and t.kind == "4k"]

        # Each form from each hart on an idle block, with micro-TLB entries to drop
        worst = Counter()
        for hart in range(NUM_HARTS):
            for form in FORMS:
                for port in range(NUM_PORTS):
                    env.ports[port].items.append(allowed_request(
                        image, env.satp[port // 2], rng.choice(image.targets(
                            env.satp[port // 2])).vaddr, port, rng))
                await self.drain(800)
                page = rng.choice(pages)
                env.fences[hart].items.append(fence_item(form, page.vaddr, asid, env.cycle + 2))
                await self.drain(400)
                fence = self.last_fence(hart)
                worst[form] = max(worst[form], self.check_latency(
                    fence, self.fence_limit(form), "idle"))
        for form in FORMS:
            metric(f"fence_idle_latency.{form}", worst[form])

        # Both harts in one cycle, every pair of forms
        for first in FORMS:
            for second in FORMS:
                at = env.cycle + 3
                env.fences[0].items.append(fence_item(first, rng.choice(pages).vaddr, asid, at))
                env.fences[1].items.append(fence_item(second, rng.choice(pages).vaddr, asid, at))
                await self.drain(600)
                pair = [self.last_fence(h) for h in range(NUM_HARTS)]
                if pair[0].accept != pair[1].accept:
                    sb.error(f"fences {first} and {second} presented together accepted in "
                             f"cycles {pair[0].accept} and {pair[1].accept}")
                for fence in pair:
                    self.check_latency(fence, self.fence_limit(fence.form), "pair")

        # An ASID-only fence keeps global micro-TLB entries
        global_pages = [t for t in image.mapped if t.satp == satp and t.is_global]
        page = rng.choice(global_pages)
        await self.single(1, allowed_request(image, satp, page.vaddr, 1, rng))
        env.fences[0].items.append(fence_item("asid", 0, asid, env.cycle + 2))
        await self.drain(400)
        again = await self.single(1, allowed_request(image, satp, page.vaddr ^ 0x28, 1, rng))
        metric("global_hit_after_asid_fence", again.first_valid - again.accept)
        if again.first_valid - again.accept != 1:
            sb.error(f"global page not a micro-TLB hit after an ASID-only fence: "
                     f"{again.first_valid - again.accept} cycles")

        # A response held by rsp_ready low must not hold the fence
        for form in FORMS:
            page = rng.choice(pages)
            await self.single(1, allowed_request(image, satp, page.vaddr, 1, rng))
            env.ports[1].ready_override = lambda cycle: 0
            env.ports[1].items.append(allowed_request(image, satp, page.vaddr ^ 0x18, 1, rng))
            await env.wait_cycles(6)
            env.fences[0].items.append(fence_item(form, page.vaddr, asid, env.cycle + 2))
            for _ in range(self.fence_limit(form) + 40):
                if env.fences[0].idle() and not sb.open_fence:
                    break
                await env.wait_cycles(1)
            env.ports[1].ready_override = None
            await self.drain(800)
            fence = self.last_fence(0)
            self.check_latency(fence, self.fence_limit(form), "response held")

        # A fence while a PTE read is in flight, at every point of the walk
        for offset in range(2, 70, 7):
            await self.restart()
            page = rng.choice(pages)
            start = env.cycle + 3
            env.ports[0].items.append(allowed_request(image, satp, page.vaddr, 0, rng, at=start))
            form = FORMS[offset % len(FORMS)]
            env.fences[offset % NUM_HARTS].items.append(
                fence_item(form, page.vaddr, asid, start + offset))
            await self.drain(800)
            fence = self.last_fence(offset % NUM_HARTS)
            retire = max([c for c, rid, addr, issued, resp in env.r_log
                          if issued <= fence.accept <= c] or [fence.accept])
            limit = max(fence.accept + (0 if form == "global" else self.build.stlb_sets),
                        retire) + 4
            if fence.done > limit:
                sb.error(f"{form} fence accepted {fence.accept} during a walk (read returned "
                         f"{retire}) done {fence.done}, target {limit}")


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class RefillRaceTest(BgTest):
    """A covering fence accepted around the cycle a changed page refills a micro-TLB."""

    counts_misses = True

    async def body(self):
        settings = self.settings
        seed = settings["seed"]
        rng = random.Random(seed)
        image = make_image(seed, contexts=2)
        env = self.env
        satp = image.satps[0]
        env.satp = [satp, satp]
        await self.start(image, settings["memory_latency"], seed)
        asid = sv39.satp_asid(satp)
        pages = [t for t in image.mapped if t.satp == satp and t.kind == "4k"]
        donors = [t for t in image.mapped if t.kind == "4k" and t.paddr != pages[0].paddr]
        ppn_field = sv39.PTE_PPN_MASK << sv39.PTE_PPN_SHIFT
        cases = [("stlb", offset) for offset in range(*settings["stlb_offsets"])]
        cases += [("walk", offset) for offset in range(*settings["walk_offsets"])]

        for source, offset in cases:
            await self.restart()
            page = rng.choice(pages)
            item = allowed_request(image, satp, page.vaddr, 0, rng)
            if source == "stlb":
                await self.single(1, dict(item, access=ACCESS_READ))
                await env.wait_cycles(10)

            # New PPN without a fence, then a request and a covering fence
            pte = env.history.value(page.pte_addr, env.cycle)
            donor = rng.choice(donors)
            env.load_words({page.pte_addr: (pte & ~ppn_field) |
                            (image.words[donor.pte_addr] & ppn_field)})
            start = env.cycle + 3
            env.ports[0].items.append(dict(item, at=start))
            form = rng.choice(("vaddr", "vaddr_asid", "asid", "global"))
            hart = rng.randrange(NUM_HARTS)
            env.fences[hart].items.append(fence_item(form, page.vaddr, asid, start + offset))
            await self.drain(600)

            # After done only the new page may be seen
            for port in (0, 1, 0):
                await self.single(port, allowed_request(image, satp, page.vaddr ^ 0x30, port,
                                                        rng))
            env.load_words({page.pte_addr: image.words[page.pte_addr]})
            env.fences[hart].items.append(fence_item("global", 0, 0, env.cycle + 2))
            await self.drain(400)
        metric("refill_race_cases", len(cases))
