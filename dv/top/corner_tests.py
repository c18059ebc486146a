import json
from collections import Counter
from itertools import count
from pathlib import Path

import pyuvm

from bg_model import sv39
from bg_model.sv39 import FAULT_ACCESS, FAULT_NONE, FAULT_PAGE, PTE_G, PTE_N, PTE_V
from bg_top_tb import NUM_HARTS, current_build, find_net, metric
from fence_tests import (FORMS, LEAF_FLAGS, NAPOT_PTES, FenceBase, FenceEnv, Flood, Tables,
                         asid_of, giga_vaddr, global_mega_vaddr, mega_vaddr, napot_vaddr,
                         small_vaddr, standard_setup)
from qchannel_tests import ANSWER_CYCLES, QBase

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "corner.json").read_text())
TIMEOUT_MS = 20

PPN_FIELD = sv39.PTE_PPN_MASK << sv39.PTE_PPN_SHIFT
SATP_BARE = 0


def with_ppn(pte, ppn):
    return (pte & ~PPN_FIELD) | ((ppn & sv39.PTE_PPN_MASK) << sv39.PTE_PPN_SHIFT)


class CornerBase(FenceBase):
    def build_phase(self):
        self.env = FenceEnv("env", self)
        self.build = current_build()
        self.settings = CASES.get(type(self).__name__, {})
        self.sets = self.build.stlb_sets
        self.tags = count(1)
        self.tables = None

    def latency(self):
        return self.settings["memory_latency"]

    def reads_of(self, address, first, last=None):
        """AR transfers of one PTE address in cycles first..last."""
        return [cycle for cycle, _, read in self.env.ar_log
                if read & ~0x7 == address and cycle >= first and (last is None or cycle <= last)]

    def beat_of(self, address, issued):
        for beat, _, read, ar_cycle, _ in self.env.r_log:
            if read & ~0x7 == address and ar_cycle == issued:
                return beat
        return None

    def expect(self, record, expected, label):
        """The delivered answer equals one translation of the model."""
        if record is None or not hasattr(record, "delivered"):
            self.env.scoreboard.error(f"{label}: no answer")
            return False
        if not expected.matches(record.paddr, record.fault):
            self.env.scoreboard.error(
                f"{label}: answered paddr {record.paddr:#x} fault {record.fault} in cycle "
                f"{record.delivered}, expected paddr {expected.paddr:#x} fault {expected.fault}")
            return False
        return True

    def no_reads_while_running(self, fence, label):
        """No walk starts while a fence runs, so no AR is taken after the acceptance edge."""
        if fence is None:
            return
        late = [cycle for cycle, _, _ in self.env.ar_log if fence.accept + 1 < cycle <= fence.done]
        if late:
            self.env.scoreboard.error(f"{label}: AR in cycles {late} while the fence accepted in "
                                      f"{fence.accept} ran (done {fence.done})")


# 1. FENCE, LEAF R BEAT AND SATP WRITE IN ONE CYCLE
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class FenceSatpLeafBeatTest(CornerBase):
    """Both harts run one satp and hart 0 walks a page whose leaf is moved once its AR is
    taken. A covering fence and hart 0's satp write land one cycle before, in or after the
    cycle of the leaf's R beat, each combination for every form, also with both harts' fences
    in one cycle. Hart 0 moves to a space of another ASID, to Bare, or (global and ASID-only
    fences) to a new root under the same ASID. Afterwards each hart asks for the page under
    the old satp, which must give the moved leaf."""

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, spaces = standard_setup()
        home, away = spaces
        reused = self.tables.standard(asid_of(home), 2)
        await self.begin(self.tables.words, [home, home], self.latency())
        offsets = self.settings["offsets"]
        cases = [(satp_at, fence_at, (form,), away if number % 2 == 0 else SATP_BARE)
                 for number, (satp_at, fence_at, form) in enumerate(
                     (satp_at, fence_at, form) for satp_at in offsets for fence_at in offsets
                     for form in FORMS)]
        cases += [(satp_at, 0, pair, away) for satp_at in offsets
                  for pair in (("global", "asid"), ("vaddr", "vaddr_asid"))]
        cases += [(satp_at, fence_at, (form,), reused) for satp_at in offsets
                  for fence_at in offsets for form in ("global", "asid")]
        reached = Counter()

        for index, (satp_at, fence_at, forms, target) in enumerate(cases):
            await self.restart([home, home])
            page = small_vaddr(index % 40) | 0x238
            leaf = self.pte_address(home, page, 0)
            # The fencing hart alternates along each form's offsets
            harts = [(index + index // len(FORMS)) % NUM_HARTS] if len(forms) == 1 else [0, 1]
            moved_to = {away: "another ASID", SATP_BARE: "Bare", reused: "a new root"}[target]
            label = (f"satp {satp_at:+d}, {'+'.join(forms)} fence {fence_at:+d} from harts "
                     f"{harts} at the leaf beat, hart 0 to {moved_to}")
            plan = {}
            marks = [len(agent.completed) for agent in env.fences]

            def arrange(bench, now, ar_cycle, plan=plan, page=page, target=target,
                        satp_at=satp_at, fence_at=fence_at, forms=forms, harts=harts):
                beat = ar_cycle + self.latency()
                plan["beat"] = beat
                plan["issued"] = ar_cycle
                self.at_cycle(ar_cycle + 2, lambda bench, now: self.move(home, page))

                def write_satp(bench, now):
                    bench.satp[0] = target
                self.at_cycle(beat + satp_at, write_satp)
                for hart, form in zip(harts, forms):
                    self.present(hart, form, page, asid_of(home), at=beat + fence_at)

            self.on_read(leaf, arrange)
            tag = self.send(1, page)
            fences = [await self.finished(hart, marks[hart]) for hart in harts]
            await self.drain(1000)
            if "beat" not in plan or None in fences:
                sb.error(f"{label}: the case did not run")
                continue

            # Timing reached
            beat = self.beat_of(leaf, plan["issued"])
            changed = next((cycle for cycle, value in sb.satp_history.get(0, ())
                            if value == target and cycle > plan["issued"]), None)
            planned = (plan["beat"], plan["beat"] + satp_at, plan["beat"] + fence_at)
            seen = (beat, changed, fences[0].accept)
            if seen != planned or any(fence.accept != fences[0].accept for fence in fences):
                sb.error(f"testbench: {label}: leaf beat, satp write and acceptance in cycles "
                         f"{seen} (harts {[fence.accept for fence in fences]}), planned "
                         f"{planned}")
                continue
            reached[(satp_at, fence_at, moved_to)] += 1
            for fence in fences:
                self.check_fence(fence, label)
                self.no_reads_while_running(fence, label)
            if self.record(tag) is None or not self.answered(tag):
                sb.error(f"{label}: the walking request was never answered")

            # Every covering fence is done, so only the moved leaf may be seen under home
            moved = self.translate_now(home, page | 0x40, 3)
            done = max(fence.done for fence in fences)
            record = (await self.settle([(3, page | 0x40)]))[0]
            self.expect(record, moved, f"{label}: hart 1 under the old satp")
            if not self.reads_of(leaf, done + 1):
                sb.error(f"{label}: hart 1 got the page after done without reading the moved "
                         f"leaf")
            record = (await self.settle([(0, page | 0x80)]))[0]
            if target == reused:
                self.expect(record, self.translate_now(reused, page | 0x80, 0),
                            f"{label}: hart 0 under the new root")
            env.satp[0] = home
            await env.wait_cycles(2)
            if target == reused:
                await self.fence(0, "asid", asid=asid_of(home))
            record = (await self.settle([(1, page | 0xC0)]))[0]
            self.expect(record, self.translate_now(home, page | 0xC0, 1),
                        f"{label}: hart 0 back under the old satp")

        for (satp_at, fence_at, moved_to), number in sorted(reached.items()):
            metric(f"fence_satp_beat.satp{satp_at:+d}.fence{fence_at:+d}."
                   f"{moved_to.replace(' ', '_')}", number)
        wanted = {(satp_at, fence_at, moved_to) for satp_at in offsets for fence_at in offsets
                  for moved_to in ("another ASID", "Bare", "a new root")}
        if set(reached) != wanted:
            sb.error(f"testbench: combinations not reached: {sorted(wanted - set(reached))}")


# 2. AXI ERROR ON A WALK'S READ WHILE A FENCE IS ACCEPTED
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class FenceErrorBeatTest(CornerBase):
    """Hart 0 walks a page whose PTE read at one level answers SLVERR or DECERR, while hart 1
    walks another page (on the second walker in the large build). Fences of every form, from
    either hart or both at once, are accepted from two cycles before to two cycles after the
    error beat. Only hart 0's request gets an access fault, the error is never cached, and
    the fences finish within their bound."""

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, spaces = standard_setup()
        await self.begin(self.tables.words, spaces, self.latency())
        settings = self.settings
        # Along each form's offsets the fencing hart and the error response both alternate,
        # so every form meets each pair of them
        cases = [(0, offset, (form,), (step + number) % NUM_HARTS, (step // 2 + number) % 2)
                 for step, offset in enumerate(settings["offsets"])
                 for number, form in enumerate(FORMS)]
        cases += [(0, offset, pair, None, step % 2)
                  for step, offset in enumerate(settings["pair_offsets"])
                  for pair in (("global", "asid"), ("asid", "vaddr"), ("vaddr_asid", "global"))]
        cases += [(level, 0, (form,), (number + 1) % NUM_HARTS, number // 2)
                  for level in settings["upper_levels"] for number, form in enumerate(FORMS)]
        outcomes = Counter()
        overlapped = 0

        for index, (level, offset, forms, hart, decode) in enumerate(cases):
            await self.restart()
            page = small_vaddr(index % 24) | 0x148
            other = small_vaddr(24 + index % 24) | 0x2F0
            word = self.pte_address(spaces[0], page, level)
            env.history.error_words.clear()
            env.ram.decode_error_words.clear()
            env.history.error_words.add(word)
            if decode:
                env.ram.decode_error_words.add(word)
            harts = [hart] if hart is not None else [0, 1]
            label = (f"{'DECERR' if decode else 'SLVERR'} at level {level}, "
                     f"{'+'.join(forms)} fence from harts {harts} {offset:+d} from its beat")
            plan = {}
            marks = [len(agent.completed) for agent in env.fences]

            def arrange(bench, now, ar_cycle, plan=plan, offset=offset, forms=forms,
                        harts=harts, page=page):
                plan["issued"] = ar_cycle
                plan["beat"] = ar_cycle + self.latency()
                for fence_hart, form in zip(harts, forms):
                    self.present(fence_hart, form, page, asid_of(spaces[0]),
                                 at=plan["beat"] + offset)

            self.on_read(word, arrange)
            start = env.cycle + 1
            tags = [self.send(1, page, start), self.send(3, other, start)]
            fences = [await self.finished(fence_hart, marks[fence_hart])
                      for fence_hart in harts]
            await self.drain(1500)
            if "beat" not in plan or None in fences:
                sb.error(f"{label}: the case did not run")
                env.history.error_words.clear()
                env.ram.decode_error_words.clear()
                continue
            beat = self.beat_of(word, plan["issued"])
            if beat != plan["beat"] or fences[0].accept != beat + offset or \
                    any(fence.accept != fences[0].accept for fence in fences):
                sb.error(f"testbench: {label}: error beat {beat}, acceptance "
                         f"{[fence.accept for fence in fences]}, planned beat {plan['beat']}")
            for fence in fences:
                self.check_fence(fence, label)
                self.no_reads_while_running(fence, label)
            overlapped += any(arid != self.failing_arid(word, plan["issued"]) and
                              issued < plan["beat"] <= returned
                              for returned, arid, _, issued, _ in env.r_log)

            # Only the failed walk's request gets the access fault
            failed, healthy = [self.record(tag) for tag in tags]
            if failed is None or getattr(failed, "fault", None) != FAULT_ACCESS:
                sb.error(f"{label}: hart 0's request answered with fault "
                         f"{getattr(failed, 'fault', None)}, expected an access fault")
            self.expect(healthy, self.translate_now(spaces[1], other, 3),
                        f"{label}: hart 1's walk of another page")
            outcomes[(level, "answered before acceptance" if failed is not None and
                      getattr(failed, "delivered", 0) <= fences[0].accept else
                      "answered after acceptance")] += 1

            # The error is never cached: a later request reads the PTE again
            done = max(fence.done for fence in fences)
            again = (await self.settle([(0, page | 0x400)]))[0]
            if again is None or getattr(again, "fault", None) != FAULT_ACCESS:
                sb.error(f"{label}: later fetch answered with fault "
                         f"{getattr(again, 'fault', None)}, expected an access fault")
            if not self.reads_of(word, done + 1):
                sb.error(f"{label}: later fetch answered without reading the failing PTE")
            env.history.error_words.clear()
            env.ram.decode_error_words.clear()

        for (level, outcome), number in sorted(outcomes.items()):
            metric(f"fence_error_beat.level{level}.{outcome.replace(' ', '_')}", number)
        metric("fence_error_beat.other_walker_read_at_error_beat", overlapped)
        if self.build.num_walkers > 1 and not overlapped:
            sb.error("testbench: the other walker never had a read in flight at the error beat")

    def failing_arid(self, word, issued):
        for cycle, arid, address in self.env.ar_log:
            if cycle == issued and address & ~0x7 == word:
                return arid
        return None


# 3. SVNAPOT AND SUPERPAGE ENCODINGS
ENCODING_SLOT = 16      # first gigabyte of the directed encodings


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class SuperpageEncodingTest(CornerBase):
    """Every low-PPN value of a level-0 leaf with N set, N on level-1 and level-2 leaves and
    pointers, every single misaligned PPN bit of 2 MiB and 1 GiB leaves, and each reserved bit
    and PBMT value on a leaf and a pointer. A reserved encoding faults for both harts, is read
    again by the next request, and once repaired without a fence the next request gets the
    repaired translation. A legal 64 KiB page is checked on each of its 4 KiB pages."""

    async def body(self):
        env = self.env
        self.tables = Tables()
        space = self.tables.space(1)
        self.root = sv39.satp_ppn(space) << 12
        self.slot = ENCODING_SLOT
        cases = self.cases()
        await self.begin(self.tables.words, [space, space], self.latency())
        outcomes = Counter()
        for name, vaddrs, word, repaired in cases:
            outcome = await self.check_case(space, name, vaddrs, word, repaired)
            outcomes[outcome] += 1
        for outcome, number in sorted(outcomes.items()):
            metric(f"superpage_encoding.{outcome}", number)
        metric("superpage_encoding.cases", len(cases))

    # LAYOUT
    def next_giga(self):
        vaddr = self.slot << 30
        self.slot += 1
        return vaddr

    def leaf(self, vaddr, level, pte, group=1):
        """Write a leaf (or pointer) PTE at a level, over a fresh gigabyte, and return its
        first address."""
        first = None
        for sub in range(group):
            address = self.tables.entry(self.root, vaddr | (sub << 12), level)
            self.tables.words[address] = pte
            first = address if first is None else first
        return first

    def cases(self):
        """(name, vaddrs, PTE address, repaired PTE or None for a legal encoding)."""
        cases = []
        flags = LEAF_FLAGS

        # Level-0 leaves with N, every PPN[3:0]
        for low in range(16):
            vaddr = self.next_giga() | (0x15 << 21) | (0x30 << 12)
            ppn = 0x123450 | low
            pte = sv39.make_pte(ppn, flags | PTE_N)
            address = self.leaf(vaddr, 0, pte, NAPOT_PTES)
            if low == sv39.NAPOT_64K_LOW:
                pages = [vaddr | (sub << 12) | (sub * 0x48) for sub in range(NAPOT_PTES)]
                cases.append(("napot_legal", pages, address, None))
            else:
                cases.append((f"napot_low{low:x}", [vaddr | 0x5000 | 0x128], address + 5 * 8,
                              pte & ~PTE_N))

        # N on superpage leaves and on pointers
        vaddr = self.next_giga() | (0x44 << 21) | 0x1234
        pte = sv39.make_pte(0x2A0 << 9, flags | PTE_N)
        cases.append(("napot_2m_leaf", [vaddr], self.leaf(vaddr, 1, pte), pte & ~PTE_N))
        vaddr = self.next_giga() | 0x2345678
        pte = sv39.make_pte(0x7 << 18, flags | PTE_N)
        cases.append(("napot_1g_leaf", [vaddr], self.leaf(vaddr, 2, pte), pte & ~PTE_N))
        for level in (2, 1):
            vaddr = self.next_giga() | (0x21 << 21) | (0x1F << 12) | 0x88
            leaf = self.tables.entry(self.root, vaddr, 0)
            self.tables.words[leaf] = sv39.make_pte(0x150000 + level, flags)
            address = self.tables.entry(self.root, vaddr, level)
            pte = self.tables.words[address] | PTE_N
            self.tables.words[address] = pte
            cases.append((f"napot_pointer_l{level}", [vaddr], address, pte & ~PTE_N))

        # Misaligned superpages, one PPN bit at a time
        for bit in range(9):
            vaddr = self.next_giga() | (0x33 << 21) | 0x1A2B8
            pte = sv39.make_pte((0x2C0 << 9) | (1 << bit), flags)
            cases.append((f"misaligned_2m_bit{bit}", [vaddr], self.leaf(vaddr, 1, pte),
                          with_ppn(pte, 0x2C0 << 9)))
        for bit in range(18):
            vaddr = self.next_giga() | 0x3456789 & ~0x7
            pte = sv39.make_pte((0x9 << 18) | (1 << bit), flags)
            cases.append((f"misaligned_1g_bit{bit}", [vaddr], self.leaf(vaddr, 2, pte),
                          with_ppn(pte, 0x9 << 18)))
        vaddr = self.next_giga() | 0x0ABCDE8
        pte = sv39.make_pte(0xFFFFC0000 | (0x5 << 18), flags)
        cases.append(("aligned_1g_high_ppn", [vaddr, vaddr ^ 0x3FFF000],
                      self.leaf(vaddr, 2, pte), None))

        # Reserved bits and PBMT on a leaf and on a level-1 pointer
        extras = [(f"reserved_bit{bit}", 1 << bit) for bit in range(54, 61)]
        extras += [(f"pbmt{value}", value << 61) for value in (1, 2, 3)]
        for name, extra in extras:
            vaddr = self.next_giga() | (0x12 << 21) | (0x34 << 12) | 0x10
            pte = sv39.make_pte(0x160000 + len(cases), flags | extra)
            cases.append((f"{name}_leaf", [vaddr], self.leaf(vaddr, 0, pte), pte & ~extra))
            vaddr = self.next_giga() | (0x56 << 21) | (0x78 << 12) | 0x20
            leaf = self.tables.entry(self.root, vaddr, 0)
            self.tables.words[leaf] = sv39.make_pte(0x170000 + len(cases), flags)
            address = self.tables.entry(self.root, vaddr, 1)
            pte = self.tables.words[address] | extra
            self.tables.words[address] = pte
            cases.append((f"{name}_pointer_l1", [vaddr], address, pte & ~extra))
        return cases

    # CHECKS
    async def check_case(self, space, name, vaddrs, word, repaired):
        env = self.env
        sb = env.scoreboard
        if repaired is None:
            records = await self.settle([(1 + 2 * (index % 2), vaddr)
                                         for index, vaddr in enumerate(vaddrs)])
            for vaddr, record in zip(vaddrs, records):
                expected = self.translate_now(space, vaddr, 1)
                if expected.fault != FAULT_NONE:
                    sb.error(f"testbench: {name}: the model faults {vaddr:#x}")
                self.expect(record, expected, f"{name}: {vaddr:#x}")
            return "legal"

        vaddr = vaddrs[0]
        expected = self.translate_now(space, vaddr, 1)
        if expected.fault != FAULT_PAGE:
            sb.error(f"testbench: {name}: the model gives fault {expected.fault}")
        for port in (1, 3, 0):
            start = env.cycle
            record = (await self.settle([(port, vaddr)]))[0]
            self.expect(record, self.translate_now(space, vaddr, port),
                        f"{name}: port {port}")
            if not self.reads_of(word, start):
                sb.error(f"{name}: port {port} got the fault again without reading the PTE, so "
                         f"the reserved encoding was cached")

        # Repaired without a fence: nothing was cached, so the next request reads it
        words = [word]
        if name.startswith("napot_low"):
            group = word & ~(NAPOT_PTES * sv39.PTE_BYTES - 1)
            words = [group + sub * sv39.PTE_BYTES for sub in range(NAPOT_PTES)]
        env.load_words({address: repaired for address in words})
        await env.wait_cycles(2)
        fixed = self.translate_now(space, vaddr | 0x8, 3)
        if fixed.fault != FAULT_NONE:
            sb.error(f"testbench: {name}: the repaired PTE faults in the model")
        start = env.cycle
        record = (await self.settle([(3, vaddr | 0x8)]))[0]
        self.expect(record, fixed, f"{name}: after the repair without a fence")
        if not self.reads_of(word, start):
            sb.error(f"{name}: repaired PTE not read again")
        return "reserved"


# 4. GLOBAL BY THE PATH, AND ASIDS ACROSS THE FULL WIDTH
KERNEL_SLOT = 300        # root slot of the global level-2 pointer, shared by every root
MIXED_SLOT = 301         # root slot of hart 0's space with a global level-1 pointer
HIGH_ASID = 0x8001


def kernel_page(index):
    return (KERNEL_SLOT << 30) | (3 << 21) | (index << 12)


def kernel_mega():
    return (KERNEL_SLOT << 30) | (9 << 21)


def mixed_global(index):
    return (MIXED_SLOT << 30) | (5 << 21) | (index << 12)


def mixed_local(index):
    return (MIXED_SLOT << 30) | (6 << 21) | (index << 12)


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class GlobalPathAsidTest(CornerBase):
    """G set only on a pointer makes every leaf below it global. Hart 0 runs ASID 1 and hart 1
    ASID 0x8001. A kernel level-1 table hangs below a G root pointer in every root, and hart
    0's space has a G level-1 pointer next to a plain one. Every leaf has G clear.

    ASID-only and ASID-and-vaddr fences of either ASID, from either hart, keep every
    translation that is global by its path (no PTE read afterwards, from the micro-TLB or the
    shared TLB), also when its walk started from a cached pointer, and remove hart 0's own
    pages walked right after a global one. vaddr and global fences remove a global page. Hart 0
    also switches between ASID 1 and ASID 0x8001 on two roots without a fence."""

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.layout()
        await self.begin(self.tables.words, [self.home, self.hart1], self.latency())
        await self.asid_width()
        results = Counter()
        for form in ("asid", "vaddr_asid"):
            for hart in range(NUM_HARTS):
                for asid in (1, HIGH_ASID):
                    results[await self.spare_case(form, hart, asid)] += 1
        for form in ("vaddr", "global"):
            for hart in range(NUM_HARTS):
                await self.remove_case(form, hart)
        for name, number in sorted(results.items()):
            metric(f"global_path.{name}", number)
        metric("global_path.stale_answers", sb.stats.stale_allowed)

    def layout(self):
        tables = Tables()
        self.tables = tables
        self.home = tables.space(1)
        self.high = tables.space(HIGH_ASID)
        self.hart1 = tables.space(HIGH_ASID)
        flags = LEAF_FLAGS

        # Kernel subtree, reached through a G root pointer
        kernel_l1 = tables.frame()
        for satp in (self.home, self.high, self.hart1):
            root = sv39.satp_ppn(satp) << 12
            tables.words[root + KERNEL_SLOT * 8] = sv39.make_pte(kernel_l1 >> 12, PTE_V | PTE_G)
        kernel_l0 = tables.frame()
        tables.words[kernel_l1 + 3 * 8] = sv39.make_pte(kernel_l0 >> 12, PTE_V)
        for index in range(8):
            tables.words[kernel_l0 + index * 8] = sv39.make_pte(0x180000 + index, flags)
        tables.words[kernel_l1 + 9 * 8] = sv39.make_pte(0x3A0 << 9, flags)

        # Hart 0's own gigabyte: a G level-1 pointer and a plain one
        root = sv39.satp_ppn(self.home) << 12
        mixed_l1 = tables.frame()
        tables.words[root + MIXED_SLOT * 8] = sv39.make_pte(mixed_l1 >> 12, PTE_V)
        global_l0 = tables.frame()
        local_l0 = tables.frame()
        tables.words[mixed_l1 + 5 * 8] = sv39.make_pte(global_l0 >> 12, PTE_V | PTE_G)
        tables.words[mixed_l1 + 6 * 8] = sv39.make_pte(local_l0 >> 12, PTE_V)
        for index in range(8):
            tables.words[global_l0 + index * 8] = sv39.make_pte(0x190000 + index, flags)
            tables.words[local_l0 + index * 8] = sv39.make_pte(0x1A0000 + index, flags)

        # Plain pages at one vaddr in ASID 1 and ASID 0x8001
        for index in range(8):
            tables.map(self.home, small_vaddr(index), 0x1B0000 + index)
            tables.map(self.high, small_vaddr(index), 0x1C0000 + index)
            tables.map(self.hart1, small_vaddr(index), 0x1D0000 + index)

    async def asid_width(self):
        """Hart 0 alternates between ASID 1 and 0x8001, which differ only in bit 15."""
        env = self.env
        await self.restart([self.home, self.hart1])
        for round_index in range(3):
            for satp in (self.home, self.high):
                env.satp[0] = satp
                await env.wait_cycles(2)
                pairs = [(1, small_vaddr(index) | 0x18) for index in range(3)]
                pairs += [(0, small_vaddr(round_index) | 0x30)]
                for (port, vaddr), record in zip(pairs, await self.settle(pairs)):
                    self.expect(record, self.translate_now(satp, vaddr, port),
                                f"ASID {asid_of(satp):#x} round {round_index}")
        mark = self.present(1, "asid", asid=HIGH_ASID)
        self.check_fence(await self.finished(1, mark), "ASID 0x8001 fence")
        env.satp[0] = self.home
        await env.wait_cycles(2)
        records = await self.settle([(1, small_vaddr(1) | 0x40)])
        self.expect(records[0], self.translate_now(self.home, small_vaddr(1) | 0x40, 1),
                    "ASID 1 after the ASID 0x8001 fence")

    async def warm(self):
        """Walk every global-by-path kind, then hart 0's plain pages right after global
        ones, on one walker."""
        pairs = [(1, kernel_page(0)), (1, kernel_mega() | 0x1000), (1, mixed_global(0)),
                 (3, kernel_page(1)), (1, mixed_global(1)), (1, mixed_local(0)),
                 (1, kernel_page(2)), (1, small_vaddr(4))]
        for port, vaddr in pairs:
            await self.settle([(port, vaddr)])
        await self.env.wait_cycles(20)

    def spared(self):
        return [(1, kernel_page(0) | 0x10), (1, kernel_mega() | 0x1020),
                (1, mixed_global(0) | 0x18), (1, mixed_global(1) | 0x20),
                (1, kernel_page(2) | 0x28), (3, kernel_page(1) | 0x30)]

    async def spare_case(self, form, hart, asid):
        env = self.env
        sb = env.scoreboard
        label = f"{form} fence of ASID {asid:#x} from hart {hart}"
        await self.restart([self.home, self.hart1])
        await self.warm()
        moved = [mixed_local(0), small_vaddr(4)]
        covering = form == "asid" and asid == 1
        if covering:
            for vaddr in moved:
                self.move(self.home, vaddr)
        fence = await self.fence(hart, form, kernel_page(0), asid)
        self.check_fence(fence, label)
        if fence is None:
            return "not run"

        # From the micro-TLBs, then from the shared TLB
        reads = []
        for phase in ("micro", "shared"):
            if phase == "shared":
                await self.drop_micro_tlbs()
            start = len(env.ar_log)
            pairs = self.spared()
            for (port, vaddr), record in zip(pairs, await self.settle(pairs)):
                satp = env.satp[port // 2]
                self.expect(record, self.translate_now(satp, vaddr, port), f"{label}: {vaddr:#x}")
            reads.append([hex(address) for _, _, address in env.ar_log[start:]])
        if any(reads):
            sb.error(f"{label}: translations global by their path read PTEs again, from the "
                     f"micro-TLB phase {reads[0]} and the shared-TLB phase {reads[1]}")

        # Hart 0's plain pages are covered by an ASID-only fence of ASID 1
        for vaddr in moved:
            records = await self.settle([(1, vaddr | 0x48)])
            if covering:
                self.expect(records[0], self.translate_now(self.home, vaddr | 0x48, 1),
                            f"{label}: non-global {vaddr:#x} walked after a global page")
        return "spared" if not any(reads) else "read again"

    async def remove_case(self, form, hart):
        env = self.env
        label = f"{form} fence from hart {hart} on a global-by-path page"
        await self.restart([self.home, self.hart1])
        await self.warm()
        for vaddr in (kernel_page(0), mixed_global(0)):
            self.move(self.home, vaddr)
        for vaddr in (kernel_page(0), mixed_global(0)):
            fence = await self.fence(hart, form, vaddr, 1)
            self.check_fence(fence, label)
            pairs = [(1, vaddr | 0x50), (0, vaddr | 0x58)]
            if vaddr == kernel_page(0):
                pairs.append((3, vaddr | 0x60))
            for (port, address), record in zip(pairs, await self.settle(pairs)):
                satp = env.satp[port // 2]
                self.expect(record, self.translate_now(satp, address, port),
                            f"{label}: {address:#x} on port {port}")

    async def drop_micro_tlbs(self):
        """A satp change empties a hart's micro-TLBs, and the shared TLB keeps its entries."""
        env = self.env
        saved = list(env.satp)
        spare = [sv39.satp_value(sv39.SATP_MODE_SV39, 0x7777, sv39.satp_ppn(satp))
                 for satp in saved]
        start = env.cycle + 1
        self.at_cycle(start, lambda bench, now: setattr(bench, "satp", list(spare)))
        self.at_cycle(start + 2, lambda bench, now: setattr(bench, "satp", list(saved)))
        await env.wait_cycles(6)


# 5. ONE SUPERPAGE IN SEVERAL SHARED-TLB SETS
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class SuperpageSetsFenceTest(CornerBase):
    """A 64 KiB, 2 MiB, 1 GiB and global 2 MiB page is walked through two of its 4 KiB pages
    that index different shared-TLB sets, by both harts under one satp, and sits in two
    micro-TLBs. Its leaf is moved, and a vaddr fence names a third 4 KiB page of it in another
    set while port 2 keeps looking the three pages up. After done every port gets the moved
    leaf on all three pages."""

    KINDS = {
        "napot": (napot_vaddr(1), (0x1, 0x6, 0xB)),
        "mega": (mega_vaddr(2), (0x011, 0x0A7, 0x15C)),
        "giga": (giga_vaddr(1), (0x00011, 0x2A0A7, 0x3015C)),
        "global_mega": (global_mega_vaddr(), (0x013, 0x0A9, 0x15E)),
    }

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.tables, spaces = standard_setup()
        space = spaces[0]
        await self.begin(self.tables.words, [space, space], self.latency())
        latencies = Counter()

        for kind, (base, subpages) in self.KINDS.items():
            forms = ("vaddr",) if kind.startswith("global") else ("vaddr", "vaddr_asid")
            first, second, named = [base | (page << 12) for page in subpages]
            sets = {(vaddr >> 12) % self.sets for vaddr in (first, second, named)}
            if len(sets) != 3:
                sb.error(f"testbench: {kind}: the three pages share a set")
            for form in forms:
                for hart in range(NUM_HARTS):
                    label = f"{form} fence from hart {hart} inside a {kind} page"
                    await self.restart([space, space])
                    await self.settle([(1, first | 0x10)])
                    await self.settle([(3, second | 0x18)])
                    await self.settle([(1, second | 0x20), (0, first | 0x28)])
                    await env.wait_cycles(20)
                    old = self.translate_now(space, named, 3)
                    self.move(space, first)
                    if self.translate_now(space, named, 3).response() == old.response():
                        sb.error(f"testbench: {label}: the move left the page in place")
                    env.ports[2].source = Flood([first | 0x30, second | 0x38, named | 0x40])
                    fence = await self.fence(hart, form, named | 0x48, asid_of(space))
                    env.ports[2].source = None
                    env.ports[2].current = None
                    latency = self.check_fence(fence, label)
                    if latency is not None:
                        latencies[(kind, form)] = max(latencies[(kind, form)], latency)
                    self.no_reads_while_running(fence, label)
                    await self.drain(1000)
                    pairs = [(port, vaddr | 0x50) for vaddr in (first, second, named)
                             for port in range(4)]
                    for (port, vaddr), record in zip(pairs, await self.settle(pairs)):
                        self.expect(record, self.translate_now(space, vaddr, port),
                                    f"{label}: port {port} {vaddr:#x} after done")
        for (kind, form), value in sorted(latencies.items()):
            metric(f"superpage_sets_fence.{kind}.{form}_latency_max", value)


# 6. Q-CHANNEL STOP AROUND A WALK'S END
SRAM_ENABLE = "u_stlb.u_sram.enable"
SRAM_WRITE = "u_stlb.u_sram.write_enable"


class StoppedSramMonitor:
    """The shared-TLB SRAM stays disabled from an accepted stop until qaccept_n rises."""

    def __init__(self, dut):
        self.enable = find_net(dut, SRAM_ENABLE)
        self.write = find_net(dut, SRAM_WRITE)
        self.writes = []
        self.stopped_at = None
        self.was_accept_n = None
        self.violations = []

    def __call__(self, env, seen, cycle):
        if env.in_reset:
            self.stopped_at = None
            self.was_accept_n = None
            return
        if int(self.enable.value) and int(self.write.value):
            self.writes.append(cycle)
        accept_n = seen["qaccept_n"]
        if self.was_accept_n and not accept_n:
            self.stopped_at = cycle
        elif accept_n:
            self.stopped_at = None
        self.was_accept_n = accept_n
        if self.stopped_at is not None and int(self.enable.value):
            self.violations.append((self.stopped_at, cycle))
            env.scoreboard.error(f"cycle {cycle}: shared-TLB SRAM enabled after the stop "
                                 f"accepted in cycle {self.stopped_at}")


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class QChannelLeafWaitTest(QBase):
    """qreq_n falls in each cycle from 6 before to 14 after the leaf R beat of a walk. The walk
    runs alone, with three ports streaming shared-TLB hits that keep its leaf waiting for the
    SRAM until the stream stops one cycle before qreq_n falls, or (large build) next to a
    second walk whose leaf comes in the same cycle or the next one. An accept may come only
    once the block is quiescent, and the SRAM stays disabled from the accept until the exit,
    so a leaf still waiting for its write must lead to a deny. The pages are translated
    correctly afterwards."""

    def build_phase(self):
        super().build_phase()
        self.settings = CASES.get(type(self).__name__, {})

    async def body(self):
        env = self.env
        sb = env.scoreboard
        self.sram = StoppedSramMonitor(env.dut)
        env.monitors.append(self.sram)
        self.tables, spaces = standard_setup()
        self.home = spaces[0]
        await self.begin(self.tables.words, [self.home, self.home],
                         self.settings["memory_latency"])
        low, high = self.settings["offsets"]
        modes = ["alone", "hits"] + (["two walks"] if self.build.num_walkers > 1 else [])
        self.outcomes = Counter()
        for mode in modes:
            for offset in range(low, high + 1):
                await self.stop_case(mode, offset, low)
        for (mode, outcome), number in sorted(self.outcomes.items()):
            metric(f"qchannel_leaf_wait.{mode.replace(' ', '_')}.{outcome}", number)
        for mode in modes:
            if not self.outcomes[(mode, "accept")] or not self.outcomes[(mode, "deny")]:
                sb.error(f"testbench: the {mode} sweep did not reach both outcomes")
        metric("qchannel_leaf_wait.sram_enabled_while_stopped", len(self.sram.violations))

    async def stop_case(self, mode, offset, low):
        env = self.env
        sb = env.scoreboard
        home = self.home
        latency = self.settings["memory_latency"]
        label = f"{mode}, qreq_n {offset:+d} from the leaf beat"
        await self.restart([home, home])
        streaming = (0, 2, 3)
        if mode == "hits":
            stream = [small_vaddr(24 + index) for index in range(2 * self.build.utlb_entries + 1)]
            await self.settle([(1, page) for page in stream])
            for port in streaming:
                env.ports[port].source = Flood(stream)
        page = small_vaddr((offset - low) % 20) | 0x3C0
        other = small_vaddr(20 + (offset - low) % 4) | 0x1C8
        leaf = self.pte_address(home, page, 0)
        plan = {}

        def arrange(bench, now, ar_cycle):
            plan["beat"] = ar_cycle + latency
            fall = plan["beat"] + offset

            def stop_stream(bench, now):
                for port in streaming:
                    bench.ports[port].source = None
                    bench.ports[port].current = None

            def lower(bench, now):
                bench.qreq_n = 0
                plan["fall"] = now
            if mode == "hits":
                self.at_cycle(fall - 1, stop_stream)
            self.at_cycle(fall, lower)

        self.on_read(leaf, arrange)
        start = env.cycle + 1
        tags = [self.send(1, page, start)]
        if mode == "two walks":
            tags.append(self.send(3, other, start + offset % 2))
        if not await self.wait_until(lambda: "fall" in plan, 400, f"{label}: fall"):
            return
        if not await self.wait_until(lambda: not self.seen("qaccept_n") or self.seen("qdeny"),
                                     ANSWER_CYCLES, f"{label}: answer"):
            return
        outcome = "accept" if not self.seen("qaccept_n") else "deny"
        decided = env.cycle
        if outcome == "accept":
            await env.wait_cycles(8)
        for port in streaming:
            env.ports[port].source = None
        await self.request_run(label)
        await self.drain(1000)
        if not all(self.answered(tag) for tag in tags):
            sb.error(f"{label}: a walking request was never answered")
        pairs = [(3, page | 0x8)] + ([(1, other | 0x10)] if mode == "two walks" else [])
        for (port, vaddr), record in zip(pairs, await self.settle(pairs)):
            CornerBase.expect(self, record, self.translate_now(home, vaddr, port),
                              f"{label}: {vaddr:#x} after the handshake")

        # Leaf writes against the decision
        writes = [cycle - plan["beat"] for cycle in self.sram.writes
                  if plan["beat"] < cycle <= decided]
        self.outcomes[(mode, outcome)] += 1
        if writes and writes[-1] >= decided - plan["beat"] - 2:
            self.outcomes[(mode, "write_in_the_two_cycles_before_the_answer")] += 1
        metric(f"qchannel_leaf_wait.{mode.replace(' ', '_')}.offset{offset:+d}",
               f"{outcome} answered {decided - plan['beat']:+d} writes {writes}")
