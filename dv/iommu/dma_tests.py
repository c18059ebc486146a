import json
import os
import random
import struct
from pathlib import Path
from typing import Dict, List, Optional

import cocotb
import pyuvm
from pyuvm import uvm_test

from bg_iommu_model import model as iommu
from bg_iommu_model.model import (BURST_FIXED, BURST_INCR, BURST_WRAP, CAUSE_DISALLOWED,
                                  CAUSE_TYPE_DISALLOWED, MODE_BARE, MODE_OFF, MODE_RESERVED,
                                  MODE_SV39)
from bg_iommu_model.faultq import CHANNEL_ORDER
from bg_iommu_model.tables import SUPER_RW, USER_RW, USER_RX
from bg_iommu_tb import IommuEnv, burst_addresses, metric
from bg_model import sv39
from bg_model.sv39 import PTE_A, PTE_D, PTE_G, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X
from cocotbext.axi import AxiResp

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "iommu.json").read_text())
TIMEOUT_MS = 40

FRAME = 1 << 12
GIGA = 1 << 30
DISPLAY = 0
CAMERA = 1
DISPLAY_PSCID = 1
CAMERA_PSCID = 2
DATA_BASE = 0xC000_0000
PROT_FETCH = 0b110      # instruction, non-secure, unprivileged


def pattern(paddr: int) -> int:
    return (paddr * 0x9E37_79B9_7F4A_7C15 + 0x0123_4567) & (2 ** 64 - 1)


def pattern_frame(paddr: int, length: int = FRAME) -> bytes:
    return b"".join(struct.pack("<Q", pattern(paddr + offset))
                    for offset in range(0, length, 8))


def seeds_to_run(settings) -> List[int]:
    listed = os.environ.get("BG_SEEDS", "").strip()
    if not listed:
        return settings["seeds"]
    return [int(word) for word in listed.split(",")]


class Layout:
    """Virtual regions and physical frames of a test. Each fresh region has its own VPN[2],
    so its first access walks all three levels. Regions start at VPN[2] 256, so a device in
    Bare mode reaches no table or data frame."""

    def __init__(self, env: IommuEnv, rng: random.Random):
        self.env = env
        self.rng = rng
        self.next_region = 256
        self.next_frame = DATA_BASE
        self.pages: Dict[tuple, int] = {}      # (pscid, 4 KiB VPN) -> physical frame
        self.patterned = set()                  # PPNs filled with the read pattern

    def region(self) -> int:
        vaddr = self.next_region * GIGA
        self.next_region += 1
        return vaddr

    def frames(self, count: int, align: int = FRAME) -> int:
        self.next_frame = (self.next_frame + align - 1) // align * align
        paddr = self.next_frame
        self.next_frame += count * FRAME
        return paddr

    def map_pages(self, pscid: int, vaddr: int, pages: int, flags: int = USER_RW,
                  scatter: bool = False) -> List[int]:
        """Map pages at vaddr to fresh frames, in random order when scatter is set."""
        base = self.frames(pages)
        order = list(range(pages))
        if scatter:
            self.rng.shuffle(order)
        frames = []
        for page, slot in enumerate(order):
            paddr = base + slot * FRAME
            self.env.tables.map(pscid, vaddr + page * FRAME, paddr, "4k", flags)
            self.pages[(pscid, (vaddr >> 12) + page)] = paddr
            frames.append(paddr)
        return frames

    def map_napot(self, pscid: int, vaddr: int, flags: int = USER_RW) -> int:
        paddr = self.frames(16, align=1 << 16)
        self.env.tables.map(pscid, vaddr, paddr, "64k", flags)
        for page in range(16):
            self.pages[(pscid, (vaddr >> 12) + page)] = paddr + page * FRAME
        return paddr

    def fill_pattern(self, paddr: int, length: int = FRAME):
        self.env.fill(paddr, pattern_frame(paddr, length))
        self.patterned.update(range(paddr >> 12, (paddr + length) >> 12))

    def paddr(self, pscid: int, vaddr: int) -> Optional[int]:
        frame = self.pages.get((pscid, vaddr >> 12))
        return None if frame is None else frame | (vaddr & 0xFFF)


class IommuTest(uvm_test):
    def build_phase(self):
        self.env = IommuEnv("env", self)
        self.settings = CASES.get(type(self).__name__, {})

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.body()
            self.env.finish()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def error(self, text: str):
        self.env.scoreboard.error(text)

    def expect_pattern(self, layout: "Layout"):
        """Check every passed-through read beat of a full-width INCR burst that lands in a
        patterned frame. The downstream address itself is checked against the model."""
        def check(txn, index, data):
            if txn.size != 3 or txn.burst != BURST_INCR:
                return None
            paddr = (txn.downstream_addr & ~0x7) + 8 * index
            if paddr >> 12 not in layout.patterned:
                return None
            if data != pattern(paddr):
                return f"data {data:#x}, {pattern(paddr):#x} expected from {paddr:#x}"
            return None
        self.env.scoreboard.data_check = check

    async def check_fault_queue_empty(self, where: str, overflow_allowed: bool = False):
        """Read every record and check that each error transaction left one. Where the
        stimulus may make more than eight, an overflow drops the unread ones and is cleared."""
        env = self.env
        records, overflow = await env.read_fault_queue()
        unread = env.scoreboard.unread_records()
        if overflow and overflow_allowed:
            self.overflows = getattr(self, "overflows", 0) + 1
            for entry in unread:
                entry.matched = True
            unread = []
            await env.write_register(iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW)
            env.scoreboard.record_overflow_seen = False
        if unread:
            self.error(f"{where}: {len(unread)} error transactions left no record, first "
                       f"{unread[0].txn.name()} (read {[str(r) for r in records]}, overflow "
                       f"{overflow})")
        return records, overflow


def latency_report(label: str, values: List[int]):
    if values:
        metric(f"{label}_max", max(values))
        metric(f"{label}_mean", round(sum(values) / len(values), 2))
    else:
        metric(f"{label}_max", "none")


# STREAMING
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class StreamingTest(IommuTest):
    """The display reads a framebuffer of scattered 4 KiB pages and a 64 KiB Svnapot region
    while the camera writes its own buffer, with several IDs and backpressure everywhere."""

    async def body(self):
        settings = self.settings
        env = self.env
        rng = random.Random(settings["seed"])
        layout = Layout(env, rng)
        tables = env.tables
        display_context = tables.context(DISPLAY_PSCID)
        camera_context = tables.context(CAMERA_PSCID)

        frame_va = layout.region()
        frames = layout.map_pages(DISPLAY_PSCID, frame_va, settings["frame_pages"],
                                  scatter=True)
        napot_va = frame_va + (1 << 21)
        napot_pa = layout.map_napot(DISPLAY_PSCID, napot_va)
        camera_va = layout.region()
        camera_frames = layout.map_pages(CAMERA_PSCID, camera_va, settings["camera_pages"],
                                         scatter=True)
        await env.start(pte_latency=tuple(settings["pte_latency"]), seed=settings["seed"])
        for paddr in frames:
            layout.fill_pattern(paddr)
        layout.fill_pattern(napot_pa, 1 << 16)
        self.expect_pattern(layout)
        await env.program_device(DISPLAY, MODE_SV39, display_context)
        await env.program_device(CAMERA, MODE_SV39, camera_context)
        env.set_backpressure(**settings["backpressure"])

        beats = settings["burst_beats"]
        per_page = settings["bursts_per_page"]
        ids = settings["ids"]
        stride = FRAME // per_page
        start = env.cycle
        display_bytes = camera_bytes = 0
        display_pages = [frame_va + page * FRAME for page in range(len(frames))] + \
            [napot_va + page * FRAME for page in range(16)]
        for number, page in enumerate(display_pages):
            for burst in range(per_page):
                env.masters[DISPLAY].read(page + burst * stride, beats - 1,
                                          ident=ids[(number * per_page + burst) % len(ids)])
                display_bytes += beats * 8
        written = {}
        for number in range(len(camera_frames)):
            page = camera_va + number * FRAME
            for burst in range(per_page):
                vaddr = page + burst * stride
                data = [rng.getrandbits(64) for _ in range(beats)]
                written[vaddr] = data
                env.masters[CAMERA].write(vaddr, data,
                                          ident=ids[(number * per_page + burst) % len(ids)])
                camera_bytes += beats * 8
        await env.wait_idle(settings["limit"])
        cycles = env.cycle - start

        for vaddr, data in written.items():
            paddr = layout.paddr(CAMERA_PSCID, vaddr)
            seen = env.peek(paddr, len(data) * 8)
            if seen != b"".join(struct.pack("<Q", word) for word in data):
                self.error(f"camera write to {vaddr:#x} not found at {paddr:#x}")
        await self.check_fault_queue_empty("streaming")
        sb = env.scoreboard
        if sb.summary()["errors"]:
            self.error(f"{sb.summary()['errors']} error responses in streaming traffic")
        metric("streaming_cycles", cycles)
        metric("streaming_display_bytes_per_cycle", round(display_bytes / cycles, 3))
        metric("streaming_camera_bytes_per_cycle", round(camera_bytes / cycles, 3))
        metric("streaming_pte_reads", len(env.pte_reads))
        for device in (DISPLAY, CAMERA):
            for write in (False, True):
                values = [latency for _, latency in sb.latencies((device, write))]
                if values:
                    latency_report(f"streaming_latency_{('display', 'camera')[device]}_"
                                   f"{'aw' if write else 'ar'}", values)


# LATENCY
DEVICE_LABELS = ("display", "camera")
CHANNEL_LABELS = {(DISPLAY, False): "display_ar", (DISPLAY, True): "display_aw",
                  (CAMERA, False): "camera_ar", (CAMERA, True): "camera_aw"}


def issue(env: IommuEnv, device: int, write: bool, vaddr: int, length: int = 0,
          ident: int = 0, **options):
    master = env.masters[device]
    if write:
        return master.write(vaddr, [pattern(vaddr + 8 * beat) for beat in range(length + 1)],
                            ident=ident, **options)
    return master.read(vaddr, length, ident=ident, **options)


class DeviceSetup(IommuTest):
    """Both devices in Sv39 under their own PSCID, with fresh regions handed out by a
    Layout."""

    async def setup(self, seed: int, pte_latency=(20, 20)):
        env = self.env
        self.rng = random.Random(seed)
        self.layout = Layout(env, self.rng)
        self.contexts = [env.tables.context(DISPLAY_PSCID), env.tables.context(CAMERA_PSCID)]
        self.pscids = [DISPLAY_PSCID, CAMERA_PSCID]
        await env.start(pte_latency=pte_latency, seed=seed)

    async def enable(self):
        for device in (DISPLAY, CAMERA):
            await self.env.program_device(device, MODE_SV39, self.contexts[device])

    def fresh_page(self, device: int, pages: int = 1, flags: int = USER_RW) -> int:
        """A page in a region no walk has touched; the PTEs are written now, which is safe
        because no walk has read them yet."""
        vaddr = self.layout.region()
        before = set(self.env.tables.words)
        self.layout.map_pages(self.pscids[device], vaddr, pages, flags)
        words = {address: value for address, value in self.env.tables.words.items()
                 if address not in before}
        for address, value in words.items():
            self.env.write_pte(address, value)
        return vaddr

    async def measure(self, device, write, vaddr, hold=False, hold_cycles=8, length=0):
        """Latency from the upstream handshake to the first downstream AxVALID."""
        env = self.env
        if hold:
            env.rams[device].hold_address(write, True)
        burst = issue(env, device, write, vaddr, length)
        txn = await env.wait_for(burst, presented=True)
        if hold:
            await env.wait_cycles(hold_cycles)
            env.rams[device].hold_address(write, False)
        await env.wait_for(burst)
        if txn is None or txn.presented is None:
            self.error(f"{txn.name() if txn else burst.fields}: not issued downstream")
            return None
        return txn.presented - txn.accept


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class LatencyTest(DeviceSetup):
    """Micro-TLB hit, shared-TLB hit and three-level walk per channel at a 20-cycle PTE
    memory, with and without downstream backpressure, one address per cycle on hits, and a
    translation shared by two devices under one context but not under one PSCID alone."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup(settings["seed"], (settings["memory_latency"],) * 2)
        await self.enable()
        limits = {"walk": settings["walk_bound"], "utlb_hit": settings["utlb_hit"],
                  "stlb_hit": settings["stlb_hit"]}
        hit_pages = {}

        for hold in (False, True):
            suffix = "_held" if hold else ""
            for (device, write), label in CHANNEL_LABELS.items():
                page = self.fresh_page(device)
                walk = await self.measure(device, write, page, hold)
                utlb = await self.measure(device, write, page + 0x40, hold)

                # The other channel of the device walks a page, so this one finds it only in
                # the shared TLB.
                shared = self.fresh_page(device)
                await self.measure(device, not write, shared)
                stlb = await self.measure(device, write, shared + 0x80, hold)
                hit_pages[(device, write)] = page

                for name, value in (("walk", walk), ("utlb_hit", utlb), ("stlb_hit", stlb)):
                    metric(f"latency_{label}_{name}{suffix}", value)
                    if value is None or value > limits[name]:
                        self.error(f"{label}: {name}{suffix} latency {value}, target "
                                   f"{limits[name]}")

        # One address per cycle while hitting
        burst_count = settings["burst"]
        for (device, write), label in CHANNEL_LABELS.items():
            sb = env.scoreboard
            before = len(sb.txns[(device, write)])
            for index in range(burst_count):
                issue(env, device, write, hit_pages[(device, write)] + 8 * (index % 64))
            await env.wait_idle(20 * burst_count + 200)
            txns = sb.txns[(device, write)][before:]
            accepts = [txn.accept for txn in txns]
            shown = [txn.presented for txn in txns if txn.presented is not None]
            accept_gap = max(b - a for a, b in zip(accepts, accepts[1:]))
            issue_gap = max(b - a for a, b in zip(shown, shown[1:])) if len(shown) > 1 else None
            metric(f"latency_{label}_hit_accept_gap_max", accept_gap)
            metric(f"latency_{label}_hit_issue_gap_max", issue_gap)
            if accept_gap != 1 or issue_gap != 1:
                self.error(f"{label}: hits not taken one per cycle, largest gaps: accept "
                           f"{accept_gap}, downstream issue {issue_gap}")

        # One PSCID over two roots keeps translations apart, and one context shares them. The
        # camera takes PSCID 1 with another root before the display's walk, so the walk's leaf
        # is cached for the display alone, and a command comes before the camera reuses the
        # PSCID for the display's address space, as the driver rule asks.
        limit = settings["stlb_hit"]
        key = settings["other_root_key"]
        page = self.fresh_page(DISPLAY)
        before = set(env.tables.words)
        other_root = sv39.satp_value(sv39.SATP_MODE_SV39, DISPLAY_PSCID,
                                     sv39.satp_ppn(env.tables.context(key)))
        self.layout.map_pages(key, page, 1)
        for address, value in env.tables.words.items():
            if address not in before:
                env.write_pte(address, value)
        await env.program_device(CAMERA, MODE_SV39, other_root)
        await self.measure(DISPLAY, False, page)
        reads = len(env.pte_reads)
        separate = await self.measure(CAMERA, False, page + 0x80)
        walked = len(env.pte_reads) - reads
        metric("latency_camera_same_pscid_other_root", separate)
        metric("latency_camera_pte_reads_same_pscid_other_root", walked)
        if not walked:
            self.error("camera under the display's PSCID with another root took the display's "
                       "translation without a walk")

        await env.command(use_pscid=True, pscid=DISPLAY_PSCID)
        await env.program_device(CAMERA, MODE_SV39, self.contexts[DISPLAY])
        page = self.fresh_page(DISPLAY)
        await self.measure(DISPLAY, False, page)
        reads = len(env.pte_reads)
        shared = await self.measure(CAMERA, False, page + 0x40)
        walked = len(env.pte_reads) - reads
        metric("latency_camera_hit_on_display_walk_one_context", shared)
        metric("latency_camera_pte_reads_one_context", walked)
        if shared is None or shared > limit or walked:
            self.error(f"camera under the display's context: latency {shared} with {walked} "
                       f"PTE reads, a shared-TLB hit within {limit} and no walk expected")
        await env.program_device(CAMERA, MODE_SV39, self.contexts[CAMERA])

        # R, W and B with every ready high
        for kind in ("r", "w", "b"):
            delays = [delay for _, delay in env.scoreboard.delays[kind]]
            metric(f"latency_{kind}_added_max", max(delays) if delays else "none")
            if not delays or max(delays) > 1:
                self.error(f"{kind.upper()} beats delayed by up to "
                           f"{max(delays) if delays else 'none'} cycles, at most 1 allowed")
        await self.check_fault_queue_empty("latency")


# MISSES TOGETHER
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class MissTogetherTest(DeviceSetup):
    """Three-level walks started in one cycle on several channels: a device's channels share
    its walker, and the two devices never wait for each other."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup(settings["seed"], (settings["memory_latency"],) * 2)
        await self.enable()
        cases = {
            "display_ar_camera_both": [(DISPLAY, False), (CAMERA, False), (CAMERA, True)],
            "display_both": [(DISPLAY, False), (DISPLAY, True)],
            "camera_both": [(CAMERA, False), (CAMERA, True)],
            "all_four": list(CHANNEL_LABELS),
        }
        first_bound = settings["walk_bound"]
        second_bound = settings["second_walk_bound"]
        for case, channels in cases.items():
            pages = {channel: self.fresh_page(channel[0]) for channel in channels}
            bursts = {channel: issue(env, channel[0], channel[1], pages[channel])
                      for channel in channels}
            await env.wait_idle(2000)
            txns = {channel: burst.txn for channel, burst in bursts.items()}
            accepts = {txn.accept for txn in txns.values() if txn is not None}
            if len(accepts) != 1:
                self.error(f"{case}: addresses accepted in cycles {sorted(accepts)}, one cycle "
                           f"intended")
            for device in (DISPLAY, CAMERA):
                own = sorted((txn.presented - txn.accept, channel)
                             for channel, txn in txns.items()
                             if channel[0] == device and txn is not None and
                             txn.presented is not None)
                if not own and any(channel[0] == device for channel in channels):
                    self.error(f"{case}: device {device} issued nothing")
                for rank, (latency, channel) in enumerate(own):
                    bound = first_bound if rank == 0 else second_bound
                    metric(f"miss_together_{case}_{CHANNEL_LABELS[channel]}", latency)
                    if latency > bound:
                        self.error(f"{case}: {CHANNEL_LABELS[channel]} walk latency {latency}, "
                                   f"target {bound} ({'first' if rank == 0 else 'second'} "
                                   f"miss of its device)")
        await self.check_fault_queue_empty("misses together")


# WRITE ORDER
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class WriteOrderTest(DeviceSetup):
    """W before AW, AW before W, W held back upstream, an error AW among translated ones,
    and a downstream subordinate that waits for WVALID before AWREADY."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup(settings["seed"], tuple(settings["pte_latency"]))
        await self.enable()
        rng = self.rng
        expected = {}      # physical address -> data word
        delay = settings["delay"]
        phases = [
            ("w_before_aw", {"aw_delay": delay}, False),
            ("aw_before_w", {"w_delay": delay}, False),
            ("w_held_back", None, False),
            ("aw_waits_for_w", {}, True),
        ]
        for phase, options, aw_waits in phases:
            env.set_backpressure(down_ready_low=settings["down_ready_low"],
                                 aw_waits_for_w=aw_waits)
            start = env.cycle
            for device in (DISPLAY, CAMERA):
                hot = self.fresh_page(device, pages=2)
                await self.measure(device, True, hot)
                pages = [hot, hot + FRAME, self.fresh_page(device)]
                for index in range(settings["writes"]):
                    page = pages[index % len(pages)]
                    vaddr = page + 128 * (index // len(pages))
                    length = rng.choice((0, 3, 7, 15))
                    data = [rng.getrandbits(64) for _ in range(length + 1)]
                    if options is None:
                        extra = {"w_delay": delay * 3} if index == 2 else {}
                    else:
                        extra = dict(options)
                    if index == settings["writes"] // 2:
                        # A burst that crosses its page takes the error path between the others
                        env.masters[device].write(page + FRAME - 16, data[:4] + [0] * 4,
                                                  ident=index % 4, **extra)
                    env.masters[device].write(vaddr, data, ident=index % 4, **extra)
                    paddr = self.layout.paddr(self.pscids[device], vaddr)
                    for beat, word in enumerate(data):
                        expected[paddr + 8 * beat] = word
            await env.wait_idle(settings["limit"])
            metric(f"write_order_{phase}_cycles", env.cycle - start)
        env.set_backpressure()

        wrong = [paddr for paddr, word in expected.items()
                 if env.peek(paddr, 8) != struct.pack("<Q", word)]
        metric("write_order_words_checked", len(expected))
        if wrong:
            self.error(f"{len(wrong)} written words not found at their physical address, first "
                       f"{wrong[0]:#x}")
        records, _ = await self.check_fault_queue_empty("write order")
        causes = {record.cause for record in records}
        if causes != {CAUSE_TYPE_DISALLOWED}:
            self.error(f"write order: fault causes {causes}, only 260 expected")


# FAULTS
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class FaultTest(DeviceSetup):
    """Every fault cause, error responses among other IDs and the same ID, downstream
    SLVERR and DECERR passed through, and the fault queue's overflow and clear."""

    def page(self, device: int, flags: int) -> int:
        return self.fresh_page(device, flags=flags)

    async def expect_records(self, where: str, causes: List[int]):
        records, overflow = await self.check_fault_queue_empty(where)
        seen = [record.cause for record in records]
        metric(f"fault_{where}_causes", ",".join(str(cause) for cause in seen) or "none")
        if sorted(seen) != sorted(causes):
            self.error(f"{where}: fault causes {seen}, expected {causes}")
        if overflow:
            self.error(f"{where}: overflow set with {len(records)} records")

    async def faults_together(self, case: str, channels: Dict[tuple, dict],
                              stagger: Dict[tuple, int] = None):
        """Send one faulting transaction on each listed channel, all in one cycle or
        staggered by the given cycles, and check the queue's record order. Each channel
        must be idle and no command may run, so every record is made in the cycle after
        its acceptance."""
        env = self.env
        stagger = stagger or {}
        bursts = {}
        for delay in sorted(set(stagger.get(channel, 0) for channel in channels)):
            for channel, options in channels.items():
                if stagger.get(channel, 0) == delay:
                    bursts[channel] = issue(env, channel[0], channel[1], **options)
            await env.wait_cycles(1)
        await env.wait_idle(500)
        sb = env.scoreboard
        txns = [burst.txn for burst in bursts.values()]
        if any(txn is None for txn in txns):
            self.error(f"{case}: a burst was never accepted")
            return
        exact = [txn for txn in txns if sb.exact_record_cycle(txn)]
        if len(exact) != len(txns):
            self.error(f"{case}: {len(txns) - len(exact)} records not certainly made in the "
                       f"cycle after acceptance, so the order cannot be checked")
        order = sorted(txns, key=lambda txn: (txn.accept, CHANNEL_ORDER.index(txn.channel)))
        expected = [env.model.record(txn, env.model.acceptance_cause(txn)) for txn in order]
        records, overflow = await self.check_fault_queue_empty(case)
        metric(f"fault_{case}_accept_cycles",
               ",".join(str(txn.accept - min(t.accept for t in txns)) for txn in txns))
        metric(f"fault_{case}_record_order",
               ",".join(f"{record.device}{'w' if record.write else 'r'}" for record in records))
        if records != expected:
            self.error(f"{case}: records {[str(r) for r in records]}, expected "
                       f"{[str(r) for r in expected]} from acceptance cycles "
                       f"{[txn.accept for txn in order]}")
        if overflow:
            self.error(f"{case}: overflow set with {len(records)} records")

    async def one_cycle_records(self):
        env = self.env
        off = {"vaddr": 0x5000}
        crossing = {"vaddr": 0x7000 + FRAME - 64, "length": 15}
        all_four = list(CHANNEL_LABELS)
        await env.program_device(DISPLAY, MODE_OFF)
        await env.program_device(CAMERA, MODE_OFF)
        await self.faults_together("one_cycle_off",
                                   {channel: dict(off, ident=index + 1)
                                    for index, channel in enumerate(all_four)})
        await env.program_device(DISPLAY, MODE_SV39, self.contexts[DISPLAY])
        await env.program_device(CAMERA, MODE_BARE)
        await self.faults_together("one_cycle_crossing",
                                   {channel: dict(crossing, ident=index + 5)
                                    for index, channel in enumerate(reversed(all_four))})
        await env.program_device(DISPLAY, MODE_OFF)
        await self.faults_together("one_cycle_mixed",
                                   {(CAMERA, True): dict(crossing, ident=9),
                                    (DISPLAY, True): dict(off, ident=10),
                                    (CAMERA, False): dict(crossing, ident=11),
                                    (DISPLAY, False): dict(off, ident=12)})
        await self.faults_together("one_cycle_pair",
                                   {(CAMERA, False): dict(crossing, ident=13),
                                    (DISPLAY, True): dict(off, ident=14)})
        await self.faults_together("staggered",
                                   {channel: dict(off if channel[0] == DISPLAY else crossing,
                                                  ident=15)
                                    for channel in all_four},
                                   stagger={(CAMERA, True): 0, (DISPLAY, False): 1,
                                            (CAMERA, False): 1, (DISPLAY, True): 2})

        # Six records queued, then four made in one cycle: the first two in channel order
        # fill the queue and the camera's two are dropped.
        await env.program_device(CAMERA, MODE_OFF)
        for index in range(6):
            await env.wait_for(issue(env, DISPLAY, False, 0x5000 + 8 * index, ident=index))
        bursts = [issue(env, channel[0], channel[1], 0x6000, ident=7) for channel in all_four]
        await env.wait_idle(500)
        txns = [burst.txn for burst in bursts]
        sb = env.scoreboard
        if any(txn is None for txn in txns) or len({txn.accept for txn in txns}) != 1 or \
                not all(sb.exact_record_cycle(txn) for txn in txns):
            self.error("full queue: the four faults were not certainly recorded in one cycle")
        pending = sb.unread_records()
        expected = [env.model.record(entry.txn, min(entry.causes)) for entry in pending
                    if entry.txn not in txns] + \
            [env.model.record(txn, CAUSE_DISALLOWED) for txn in txns if not txn.device]
        records, overflow = await env.read_fault_queue(check=False)
        for entry in pending:
            entry.matched = True
        metric("fault_one_cycle_full_record_order",
               ",".join(f"{record.device}{'w' if record.write else 'r'}" for record in records))
        metric("fault_one_cycle_full_overflow", int(overflow))
        if records != expected or not overflow:
            self.error(f"full queue: records {[str(r) for r in records]} with overflow "
                       f"{int(overflow)}, expected {[str(r) for r in expected]} with overflow")
        await env.write_register(iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW)
        await self.pop_race()

    async def pop_race(self):
        """A full queue popped in the cycle a record is made takes the record. The pop's
        write and the fault are started at several offsets, and at least one must meet."""
        env = self.env
        sb = env.scoreboard
        met = 0
        for offset in range(8):
            for index in range(8):
                await env.wait_for(issue(env, DISPLAY, False, 0x5000 + 8 * index, ident=index))
            pop = cocotb.start_soon(env.write_register(iommu.REG_FQ_POP, 0))
            await env.wait_cycles(offset)
            burst = issue(env, CAMERA, True, 0x6000, ident=offset)
            await pop
            await env.wait_idle(500)
            txn = burst.txn
            if txn is not None and sb.exact_record_cycle(txn) and \
                    txn.accept + 1 in sb.fault_queue.pops:
                met += 1
            await env.read_fault_queue(check=False)
            await env.write_register(iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW)
            for entry in sb.unread_records():
                entry.matched = True
        metric("fault_pop_race_met", met)
        if not met:
            self.error("pop race: no pop fell in the cycle of a record made at a full queue")

    async def walk_fault_order(self):
        """Four walks that fault, started in one cycle. The walks' lengths are not fixed to
        the cycle, so the record order is a figure."""
        env = self.env
        await env.program_device(DISPLAY, MODE_SV39, self.contexts[DISPLAY])
        await env.program_device(CAMERA, MODE_SV39, self.contexts[CAMERA])
        regions = {channel: self.layout.region() for channel in CHANNEL_LABELS}
        for channel, region in regions.items():
            issue(env, channel[0], channel[1], region, ident=3)
        await env.wait_idle(2000)
        records, _ = await self.check_fault_queue_empty("walks_one_cycle")
        metric("fault_walks_one_cycle_record_order",
               ",".join(f"{record.device}{'w' if record.write else 'r'}" for record in records))

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup(settings["seed"], tuple(settings["pte_latency"]))
        rng = self.rng
        user_ro = PTE_V | PTE_R | PTE_U | PTE_A | PTE_D
        user_xo = PTE_V | PTE_X | PTE_U | PTE_A
        await env.write_register(iommu.REG_IRQ_ENABLE, iommu.IRQ_FQ_NOT_EMPTY)

        # Modes Off and reserved
        await env.program_device(DISPLAY, MODE_SV39, self.contexts[DISPLAY])
        env.masters[CAMERA].read(0x1000, 3, ident=5)
        env.masters[CAMERA].write(0x2000, [1, 2], ident=6)
        await env.wait_idle(500)
        await env.program_device(CAMERA, MODE_RESERVED, self.contexts[CAMERA])
        env.masters[CAMERA].read(0x3000, 0, ident=7)
        env.masters[CAMERA].write(0x4000, [3], ident=8)
        await env.wait_idle(500)
        irq = int(env.dut.irq.value)
        await self.expect_records("mode_off", [CAUSE_DISALLOWED] * 4)
        await env.wait_cycles(3)
        metric("fault_irq_with_records", irq)
        metric("fault_irq_after_pops", int(env.dut.irq.value))
        if not irq or int(env.dut.irq.value):
            self.error(f"irq {irq} with records queued and {int(env.dut.irq.value)} after "
                       f"they were popped, FQ_NOT_EMPTY enabled")
        info = await env.read_register(iommu.REG_FQ_HEAD_INFO)
        if info:
            self.error(f"FQ_HEAD_INFO {info:#x} with the queue empty")

        # Records made in one cycle, from faults found at acceptance
        await self.one_cycle_records()
        await self.walk_fault_order()
        await env.program_device(DISPLAY, MODE_SV39, self.contexts[DISPLAY])
        await env.program_device(CAMERA, MODE_SV39, self.contexts[CAMERA])

        # Bursts that cross a page, and ones that only reach its end
        for device in (DISPLAY, CAMERA):
            page = self.page(device, USER_RW)
            for write in (False, True):
                issue(env, device, write, page + FRAME - 64, 15)           # crosses
                issue(env, device, write, page + FRAME - 128, 15)          # ends at the edge
                issue(env, device, write, page + FRAME - 8, 7, size=1)     # 2-byte beats cross
                issue(env, device, write, page + FRAME - 8, 3, burst=BURST_FIXED)
        await env.wait_idle(2000)
        await self.expect_records("crossing", [CAUSE_TYPE_DISALLOWED] * 8)

        # Page faults for each access type, a few at a time so the queue never fills
        for device in (DISPLAY, CAMERA):
            rw = self.page(device, USER_RW)
            ro = self.page(device, user_ro)
            xo = self.page(device, user_xo)
            rx = self.page(device, USER_RX)
            a_clear = self.page(device, USER_RW & ~PTE_A)
            d_clear = self.page(device, USER_RW & ~PTE_D)
            supervisor = self.page(device, SUPER_RW)
            unmapped = self.layout.region()
            cases = [
                (False, rw, 0b010, None), (False, rw, PROT_FETCH, 12),
                (False, rx, PROT_FETCH, None), (False, xo, PROT_FETCH, None),
                (False, xo, 0b010, 13), (True, ro, 0b010, 15), (False, ro, 0b010, None),
                (False, a_clear, 0b010, 13), (True, a_clear, 0b010, 15),
                (False, a_clear, PROT_FETCH, 12),
                (False, d_clear, 0b010, None), (True, d_clear, 0b010, 15),
                (False, supervisor, 0b010, 13), (True, supervisor, 0b010, 15),
                (False, unmapped, 0b010, 13), (True, unmapped, 0b010, 15),
                (False, unmapped, PROT_FETCH, 12),
            ]
            for batch in range(0, len(cases), 6):
                expected = []
                for write, vaddr, prot, cause in cases[batch:batch + 6]:
                    issue(env, device, write, vaddr + 8 * rng.randrange(32), rng.randrange(4),
                          ident=rng.randrange(16), prot=prot)
                    if cause is not None:
                        expected.append(cause)
                await env.wait_idle(4000)
                await self.expect_records(f"page_{DEVICE_LABELS[device]}_{batch // 6}",
                                          expected)

        # S-mode devices, with SUM clear and set
        super_rx = PTE_V | PTE_R | PTE_X | PTE_A | PTE_D
        for device in (DISPLAY, CAMERA):
            user = self.page(device, USER_RW | PTE_X)
            supervisor = self.page(device, SUPER_RW)
            supervisor_code = self.page(device, super_rx)
            for sum_bit, cases in (
                    (0, [(False, supervisor, 0b010, None), (True, supervisor, 0b010, None),
                         (False, supervisor_code, PROT_FETCH, None),
                         (False, user, 0b010, 13), (True, user, 0b010, 15),
                         (False, user, PROT_FETCH, 12)]),
                    (1, [(False, user, 0b010, None), (True, user, 0b010, None),
                         (False, user, PROT_FETCH, 12), (False, supervisor, 0b010, None)])):
                await env.program_device(device, MODE_SV39, priv_s=1, sum_bit=sum_bit)
                expected = []
                for write, vaddr, prot, cause in cases:
                    issue(env, device, write, vaddr + 8 * rng.randrange(32), rng.randrange(4),
                          ident=rng.randrange(16), prot=prot)
                    if cause is not None:
                        expected.append(cause)
                await env.wait_idle(2000)
                await self.expect_records(f"supervisor_{DEVICE_LABELS[device]}_sum{sum_bit}",
                                          expected)
            await env.program_device(device, MODE_SV39)

        # Access faults from an error on a PTE read, at each level
        for device in (DISPLAY, CAMERA):
            for level in (2, 1, 0):
                expected = []
                for write, prot, cause in ((False, 0b010, 5), (True, 0b010, 7),
                                           (False, PROT_FETCH, 1)):
                    vaddr = self.page(device, USER_RX | PTE_W)
                    env.pte_error(env.tables.pte_address(self.pscids[device], vaddr, level,
                                                         False))
                    issue(env, device, write, vaddr, 1, ident=3, prot=prot)
                    expected.append(cause)
                await env.wait_idle(2000)
                await self.expect_records(f"access_{DEVICE_LABELS[device]}_level{level}",
                                          expected)

        # Errors among other IDs and the same ID, and between downstream bursts
        env.set_backpressure(down_valid_gap=0.3, down_ready_low=0.2, up_ready_low=0.2)
        for device in (DISPLAY, CAMERA):
            expected = []
            good = self.fresh_page(device, pages=4)
            bad = self.layout.region()
            self.layout.fill_pattern(self.layout.paddr(self.pscids[device], good), 4 * FRAME)
            self.expect_pattern(self.layout)
            for index in range(settings["mixed_bursts"]):
                write = bool(index % 2) and device == CAMERA
                if index % 3 == 2:
                    issue(env, device, write, bad + 64 * index, rng.randrange(8),
                          ident=rng.choice((1, 2)))
                    expected.append(15 if write else 13)
                else:
                    issue(env, device, write, good + 128 * index, 15, ident=rng.choice((1, 2, 3)))
            await env.wait_idle(settings["limit"])
            await self.expect_records(f"mixed_ids_{DEVICE_LABELS[device]}", expected)
        env.set_backpressure()

        # Downstream SLVERR, DECERR and EXOKAY pass through with no record
        answers = ((AxiResp.SLVERR, 0), (AxiResp.DECERR, 0), (AxiResp.EXOKAY, 1))
        for device in (DISPLAY, CAMERA):
            vaddr = self.fresh_page(device, pages=len(answers))
            for page, (resp, lock) in enumerate(answers):
                paddr = self.layout.paddr(self.pscids[device], vaddr + page * FRAME)
                env.rams[device].error_regions.append((paddr, paddr + FRAME, resp))
                for write in (False, True):
                    issue(env, device, write, vaddr + page * FRAME, 3, ident=4, lock=lock)
        await env.wait_idle(2000)
        passed = sorted(txn.resp for txn in env.scoreboard.all_txns[-4 * len(answers):])
        expected = sorted(int(resp) for resp, _ in answers for _ in range(4))
        metric("fault_downstream_resps", ",".join(str(resp) for resp in passed))
        if passed != expected:
            self.error(f"downstream responses gave {passed} upstream, {expected} expected")
        await self.expect_records("downstream_error", [])

        # Fault queue past full, overflow and its clear
        await env.write_register(iommu.REG_IRQ_ENABLE,
                                 iommu.IRQ_FQ_NOT_EMPTY | iommu.IRQ_FQ_OVERFLOW)
        key = (DISPLAY, False)
        before = len(env.scoreboard.expected_records[key])
        unmapped = self.layout.region()
        for index in range(settings["overflow_faults"]):
            burst = issue(env, DISPLAY, False, unmapped + 8 * index, 0, ident=index % 16)
            await env.wait_for(burst)
        made = [env.model.record(entry.txn, min(entry.causes))
                for entry in env.scoreboard.expected_records[key][before:]]
        status = await env.read_register(iommu.REG_FQ_STATUS)
        irq_status = await env.read_register(iommu.REG_IRQ_STATUS)
        records, overflow = await env.read_fault_queue(check=False)
        for entry in env.scoreboard.expected_records[key][before:]:
            entry.matched = True
        metric("fault_overflow_count", status & 0xF)
        metric("fault_overflow_flag", int(overflow))
        if status & 0xF != 8 or not overflow or not irq_status & iommu.IRQ_FQ_OVERFLOW:
            self.error(f"after {len(made)} faults: FQ_STATUS {status:#x}, IRQ_STATUS "
                       f"{irq_status:#x}, count 8 and overflow expected")
        if records != made[:8]:
            self.error(f"queue kept {[str(r) for r in records]}, expected the first eight "
                       f"{[str(r) for r in made[:8]]}")
        await env.wait_cycles(2)
        if not int(env.dut.irq.value):
            self.error("irq low with the overflow flag set and enabled")
        await env.write_register(iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW)
        await env.wait_cycles(2)
        status = await env.read_register(iommu.REG_FQ_STATUS)
        irq_status = await env.read_register(iommu.REG_IRQ_STATUS)
        if status & iommu.FQ_OVERFLOW or irq_status & iommu.IRQ_FQ_OVERFLOW or \
                int(env.dut.irq.value):
            self.error(f"after the overflow clear: FQ_STATUS {status:#x}, IRQ_STATUS "
                       f"{irq_status:#x}, irq {int(env.dut.irq.value)}")
        burst = issue(env, DISPLAY, True, unmapped, 0, ident=9)
        await env.wait_for(burst)
        await self.expect_records("after_overflow", [15])

        # Every read of the queue in this test against the replayed queue
        await env.wait_cycles(2)
        sb = env.scoreboard
        sb.check_fault_queue(env.cycle)
        for name in ("exact_windows", "bounded_windows", "exact_reads", "bounded_reads"):
            metric(f"fault_queue_{name}", sb.fault_queue.stats[name])


# CONTEXT CHANGES
class Background:
    """Reads of a device over a set of pages, a few queued at a time, until stopped."""

    def __init__(self, env: IommuEnv, device: int, pages: List[int], rng: random.Random,
                 depth: int = 3):
        self.env = env
        self.device = device
        self.pages = pages
        self.rng = rng
        self.depth = depth
        self.running = True
        self.sent = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        master = self.env.masters[self.device]
        while self.running:
            if len(master.sent[False]) < self.depth:
                page = self.rng.choice(self.pages)
                master.read(page + 64 * self.rng.randrange(63), self.rng.randrange(8),
                            ident=self.rng.randrange(4))
                self.sent += 1
            await self.env.wait_cycles(1)

    def stop(self):
        self.running = False


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class ContextChangeTest(DeviceSetup):
    """Context writes in both word orders with misses between them, mode changes, and one
    PSCID naming a different address space on each device, under DMA traffic. The model
    applies the low word through the shadow register, so a result from half of an old and
    half of a new context fails the address check. The contexts' own MODE fields are 8, 0
    and 9, which the device mode overrides."""

    def map_both(self, vaddr: int, pages: int):
        for pscid in (DISPLAY_PSCID, self.pscid_y):
            for paddr in self.layout.map_pages(pscid, vaddr, pages):
                self.layout.fill_pattern(paddr)

    def spare(self) -> int:
        """A region mapped in both address spaces, written to memory now and never read."""
        vaddr = self.layout.region()
        before = set(self.env.tables.words)
        self.map_both(vaddr, 2)
        for address, value in self.env.tables.words.items():
            if address not in before:
                self.env.write_pte(address, value)
        return vaddr

    async def misses(self, count: int = 2):
        env = self.env
        bursts = []
        for _ in range(count):
            region = self.spare()
            bursts += [issue(env, DISPLAY, False, region + page * FRAME + 64, 3, ident=5)
                       for page in (0, 1)]
        for burst in bursts:
            await env.wait_for(burst)

    async def write_word(self, high: bool, context: int):
        offset = iommu.DEV_CTX_HI if high else iommu.DEV_CTX_LO
        value = context >> 32 if high else context & 0xFFFF_FFFF
        await self.env.write_register(iommu.device_register(DISPLAY, offset), value)

    async def camera_mode(self, step: int):
        """Bare, Sv39 and a short Off period with two reads in it, so the queue never fills."""
        env = self.env
        mode = (MODE_BARE, MODE_SV39, MODE_OFF)[step % 3]
        if mode != MODE_OFF:
            await env.program_device(CAMERA, mode)
            return
        depth, self.camera.depth = self.camera.depth, 0
        await env.wait_device_idle(CAMERA, self.settings["limit"])
        await env.program_device(CAMERA, MODE_OFF)
        bursts = [env.masters[CAMERA].read(self.camera.pages[0], 1, ident=index)
                  for index in range(2)]
        for burst in bursts:
            await env.wait_for(burst)
        await env.program_device(CAMERA, MODE_SV39)
        self.camera.depth = depth

    async def body(self):
        settings = self.settings
        env = self.env
        tables = env.tables
        self.pscid_y = settings["pscid_y"]
        pscid_z = settings["pscid_z"]
        await self.setup(settings["seed"], tuple(settings["pte_latency"]))
        rng = self.rng
        context_x = self.contexts[DISPLAY]
        low_bits = (1 << 60) - 1
        context_y = tables.context(self.pscid_y) & low_bits
        context_z = 9 << 60 | tables.context(pscid_z, root=tables.roots[self.pscid_y]) & low_bits
        metric("context_x", hex(context_x))
        metric("context_y", hex(context_y))

        shared = self.layout.region()
        self.map_both(shared, settings["pages"])
        camera_region = self.fresh_page(CAMERA, pages=4)
        env.load_tables()
        self.expect_pattern(self.layout)
        await self.enable()
        env.set_backpressure(**settings["backpressure"])
        pages = [shared + page * FRAME for page in range(settings["pages"])]
        display = Background(env, DISPLAY, pages, rng)
        camera = Background(env, CAMERA, [camera_region + page * FRAME for page in range(4)],
                            rng)
        self.camera = camera

        # Low word then high word, with misses between the writes
        step = 0
        for target in [context_y, context_x] * settings["rounds"]:
            await self.write_word(False, target)
            await self.misses()
            await self.camera_mode(step)
            step += 1
            await self.write_word(True, target)
            await env.wait_cycles(settings["settle"])
            await self.misses()

        # High word then low word: the high write applies the old low word from the shadow
        await self.write_word(True, context_z)
        await self.misses()
        await self.write_word(False, context_z)
        await self.misses()
        await self.camera_mode(step)
        display.stop()
        await env.wait_device_idle(DISPLAY, settings["limit"])
        await env.command(use_pscid=True, pscid=pscid_z)
        display = Background(env, DISPLAY, pages, rng)
        await self.write_word(True, context_z)
        await env.wait_cycles(settings["settle"])
        await self.misses()
        await env.wait_cycles(settings["settle"])

        # One PSCID naming another address space on each device
        context_w = sv39.satp_value(sv39.SATP_MODE_SV39, DISPLAY_PSCID,
                                    tables.roots[self.pscid_y] >> 12)
        await env.program_device(DISPLAY, MODE_SV39, context_x)
        camera.stop()
        await env.wait_device_idle(CAMERA, settings["limit"])
        await env.program_device(CAMERA, MODE_SV39, context_w)
        camera = Background(env, CAMERA, pages, rng)
        await env.wait_cycles(settings["shared_cycles"])

        display.stop()
        camera.stop()
        await env.wait_idle(settings["limit"])
        env.set_backpressure()
        sb = env.scoreboard
        roots = {}
        for txn in sb.txns[(DISPLAY, False)]:
            if txn.downstream_addr is not None:
                frame = txn.downstream_addr >> 12
                owner = "x" if self.layout.pages.get((DISPLAY_PSCID, txn.addr >> 12), -1) >> 12 \
                    == frame else "y"
                roots[owner] = roots.get(owner, 0) + 1
        metric("context_display_reads_space_x", roots.get("x", 0))
        metric("context_display_reads_space_y", roots.get("y", 0))
        metric("context_camera_reads_shared_pscid", camera.sent)
        metric("context_camera_errors", sum(1 for txn in sb.txns[(CAMERA, False)]
                                            if txn.outcome and txn.outcome.error))
        records, _ = await self.check_fault_queue_empty("context")
        causes = {record.cause for record in records}
        if causes - {CAUSE_DISALLOWED}:
            self.error(f"context: fault causes {causes}, only 256 of the camera's Off periods "
                       f"expected")


# RANDOM
def lane_strobe(addr: int, size: int) -> int:
    step = 1 << size
    lane = addr % DATA_LANES
    first = lane & ~(step - 1)
    return ((1 << step) - 1) << first & ~((1 << lane) - 1) & 0xFF


DATA_LANES = 8


@pyuvm.test(timeout_time=TIMEOUT_MS * 6, timeout_unit="ms")
class RandomTest(DeviceSetup):
    """Random bursts of every kind from both devices over 4 KiB (some global), 64 KiB, 2 MiB
    and 1 GiB pages, with leaf PTE changes each followed by a command of a random form (a
    PSCID-only command leaves a global page's old translation legal), pointer PTE changes
    each followed by a PSCID-only or global command, mode changes, and the fault queue read
    at random times, on fixed seeds."""

    async def body(self):
        for seed in seeds_to_run(self.settings):
            await self.run_seed(seed)

    def build_space(self, device: int):
        """Pages that allow every access, and pages that fault for some or every access."""
        settings = self.settings
        layout = self.layout
        pscid = self.pscids[device]
        region = layout.region()
        self.regions[device] = region
        rng = self.rng
        user_ro = PTE_V | PTE_R | PTE_U | PTE_A | PTE_D
        partial = [user_ro, USER_RX, SUPER_RW, USER_RW & ~PTE_A, USER_RW & ~PTE_D]
        good, bad = [], []
        for page in range(settings["pages"]):
            vaddr = region + page * FRAME
            if page % 6 == 5:
                if rng.random() < 0.5:
                    layout.map_pages(pscid, vaddr, 1, rng.choice(partial))
                bad.append(vaddr)
                continue
            layout.map_pages(pscid, vaddr, 1, USER_RW | PTE_X | (PTE_G if page % 4 == 3 else 0))
            good.append(vaddr)
            self.remappable.append((device, vaddr))
        napot = region + (1 << 21)
        layout.map_napot(pscid, napot, USER_RW | PTE_X)
        good += [napot + page * FRAME for page in rng.sample(range(16), 4)]
        mega = region + (4 << 21)
        paddr = layout.frames(512, align=1 << 21)
        self.env.tables.map(pscid, mega, paddr, "2m", USER_RW | PTE_X)
        good += [mega + rng.randrange(512) * FRAME for _ in range(4)]
        giga = layout.region()
        self.env.tables.map(pscid, giga, layout.frames(1 << 18, align=1 << 30), "1g",
                            USER_RW | PTE_X)
        good += [giga + rng.randrange(1 << 18) * FRAME for _ in range(4)]
        broken = region + (8 << 21)
        layout.map_pages(pscid, broken, 1, USER_RW)
        self.env.pte_error(self.env.tables.pte_address(pscid, broken, 0, False))
        bad.append(broken)
        return good, bad

    def blocked(self, device: int, vaddr: int) -> bool:
        span = self.unused[device]
        return span is not None and span[0] <= vaddr < span[1]

    def random_burst(self, device: int, pools):
        rng = self.rng
        settings = self.settings
        write = rng.random() < settings["write_share"] and not (
            device == DISPLAY and rng.random() < 0.5)
        good, bad = ([page for page in pool if not self.blocked(device, page)]
                     for pool in pools)
        pool = bad if bad and (rng.random() < settings["fault_share"] or not good) else good
        if not pool:
            return None
        page = rng.choice(pool)
        size = 3 if rng.random() < 0.7 else rng.randrange(3)
        roll = rng.random()
        if roll < settings["fixed_share"]:
            burst, length = BURST_FIXED, rng.randrange(8)
        elif roll < settings["fixed_share"] + settings["wrap_share"]:
            burst, length = BURST_WRAP, rng.choice((1, 3, 7, 15))
        else:
            burst, length = BURST_INCR, rng.randrange(16)
        span = (length + 1) << size
        if burst == BURST_INCR and length and rng.random() < settings["crossing_share"]:
            offset = FRAME - rng.randrange(1, length + 1) * (1 << size)
        else:
            offset = rng.randrange(max(1, (FRAME - span) >> size)) << size
        vaddr = page + offset
        ident = rng.randrange(settings["ids"])
        if write:
            data = [rng.getrandbits(64) for _ in range(length + 1)]
            strobes = [lane_strobe(addr, size) for addr in
                       burst_addresses(vaddr, length, size, burst)]
            return self.env.masters[device].write(vaddr, data, size=size, ident=ident,
                                                  burst=burst, strb=strobes)
        prot = PROT_FETCH if rng.random() < settings["fetch_share"] else 0b010
        return self.env.masters[device].read(vaddr, length, size=size, ident=ident,
                                             burst=burst, prot=prot)

    async def traffic(self, device: int, pools, count: int):
        master = self.env.masters[device]
        for _ in range(count):
            while len(master.sent[False]) + len(master.writes_aw) >= 4:
                await self.env.wait_cycles(1)
            self.random_burst(device, pools)
            await self.env.wait_cycles(self.rng.randrange(3))

    async def events(self, rounds_done):
        """Page-table changes, each followed by a covering command, and mode flips."""
        env = self.env
        rng = self.rng
        settings = self.settings
        while not rounds_done[0]:
            await env.wait_cycles(rng.randrange(*settings["event_gap"]))
            if rounds_done[0]:
                return
            if rng.random() < settings["mode_flip_share"]:
                device = rng.randrange(2)
                await env.program_device(device, rng.choice((MODE_BARE, MODE_OFF)))
                await env.wait_cycles(rng.randrange(20, 80))
                await env.program_device(device, MODE_SV39)
                self.flips += 1
                continue
            if rng.random() < settings["pointer_share"]:
                await self.pointer_change(rng.randrange(2))
                continue
            # Write protection is taken back as often as it is given, so the share of
            # faulting writes stays low.
            if self.protected and rng.random() < 0.5:
                device, vaddr = self.protected.pop()
            else:
                device, vaddr = rng.choice(self.remappable)
            pscid = self.pscids[device]
            try:
                address = env.tables.pte_address(pscid, vaddr, 0, False)
            except KeyError:
                continue        # a pointer above the page is invalid or a leaf for now
            old = env.tables.words[address]
            if not old & PTE_W:
                value = old | PTE_W
            elif rng.random() < 0.7:
                value = sv39.make_pte(self.layout.frames(1) >> 12, old & 0x3FF)
            else:
                value = old & ~PTE_W
                self.protected.append((device, vaddr))
            env.tables.words[address] = value
            env.write_pte(address, value)
            form = rng.choice(("vaddr_pscid", "vaddr", "pscid", "global"))
            cycles = await env.command(use_vaddr="vaddr" in form, vaddr=vaddr,
                                       use_pscid="pscid" in form, pscid=pscid)
            self.commands.append((form, cycles))

    # POINTER CHANGES
    def copy_table(self, table: int, level: int) -> int:
        """A new table with the entries of `table`, 4 KiB and 2 MiB leaves moved to fresh
        frames. Below level 2 only the pointer to the 4 KiB pages is copied in depth, and the
        other pointers are shared."""
        tables = self.env.tables
        copy = tables.new_table()
        words = {}
        for slot in range(512):
            pte = tables.words.get(table + slot * sv39.PTE_BYTES)
            if pte is None:
                continue
            flags = pte & 0x3FF
            if pte & PTE_V and pte & (PTE_R | PTE_X) and not pte & sv39.PTE_N:
                frames = 1 if level == 0 else 512
                pte = sv39.make_pte(self.layout.frames(frames, align=frames * FRAME) >> 12,
                                    flags)
            elif pte & PTE_V and level == 1 and slot == 0:
                pte = sv39.make_pte(self.copy_table(sv39.pte_ppn(pte) << 12, 0) >> 12, flags)
            words[copy + slot * sv39.PTE_BYTES] = pte
        # The new table is reachable only once its pointer is written, so it goes in as
        # part of the base image.
        tables.words.update(words)
        self.env.load_tables(words)
        return copy

    async def wait_unused(self, device: int, start: int, end: int) -> bool:
        """Wait until no transaction of the device under [start, end) is queued or open."""
        env = self.env
        master = env.masters[device]
        for _ in range(self.settings["limit"]):
            queued = [item.fields["addr"] for item in
                      list(master.sent[False]) + list(master.sent[True]) +
                      list(master.writes_aw)]
            open_txns = [txn.addr for write in (False, True)
                         for waiting in env.scoreboard.open[(device, write)].values()
                         for txn in waiting]
            if not any(start <= addr < end for addr in queued + open_txns):
                return True
            await env.wait_cycles(1)
        self.error(f"{DEVICE_LABELS[device]} traffic under {start:#x} still open after "
                   f"{self.settings['limit']} cycles")
        return False

    async def pointer_change(self, device: int):
        """Change a pointer PTE of the device's region: point it at a copy that maps other
        frames, or mark it invalid or make it a megapage for a while and then restore it."""
        tables = self.env.tables
        rng = self.rng
        region = self.regions[device]
        kind = rng.choice(("repoint", "invalid", "megapage"))
        level = 1 if kind == "megapage" else rng.choice((1, 2))
        address = tables.pte_address(self.pscids[device], region, level, False)
        old = tables.words[address]
        if kind == "repoint":
            copy = self.copy_table(sv39.pte_ppn(old) << 12, level - 1)
            await self.fenced_pointer_write(device, address, level,
                                            sv39.make_pte(copy >> 12, old & 0x3FF))
        else:
            if kind == "invalid":
                value = old & ~PTE_V
            else:
                value = sv39.make_pte(self.layout.frames(512, align=1 << 21) >> 12,
                                      USER_RW | PTE_X)
            await self.fenced_pointer_write(device, address, level, value)
            await self.env.wait_cycles(rng.randrange(*self.settings["pointer_hold"]))
            await self.fenced_pointer_write(device, address, level, old)
        name = f"{kind}_{level}"
        self.pointer_changes[name] = self.pointer_changes.get(name, 0) + 1

    async def fenced_pointer_write(self, device: int, address: int, level: int, value: int):
        """Write a pointer PTE of the device's region once nothing under it is queued or open,
        and hold those pages back until a PSCID-only or global command after it has
        completed, since the forms with an address keep the walk cache."""
        env = self.env
        region = self.regions[device]
        span = 1 << (12 + sv39.VPN_PART_BITS * level)
        self.unused[device] = (region, region + span)
        await self.wait_unused(device, region, region + span)
        env.tables.words[address] = value
        env.write_pte(address, value)
        form = self.rng.choice(("pscid", "global"))
        cycles = await env.command(use_pscid=form == "pscid", pscid=self.pscids[device])
        self.unused[device] = None
        self.commands.append((form, cycles))

    # FAULT QUEUE
    async def drain(self, overflow_clear: float):
        """Read and pop every record, and clear a set overflow flag with a chance."""
        env = self.env
        records, overflow = await env.read_fault_queue(check=False)
        self.records_read += len(records)
        if self.rng.random() < 0.3:
            await env.read_register(iommu.REG_IRQ_STATUS)
        if overflow:
            self.overflows += 1
            if self.rng.random() < overflow_clear:
                register, bit = self.rng.choice(((iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW),
                                                 (iommu.REG_IRQ_STATUS,
                                                  iommu.IRQ_FQ_OVERFLOW)))
                await env.write_register(register, bit)

    async def drains(self, rounds_done):
        while not rounds_done[0]:
            gap = self.rng.randrange(*self.settings["drain_gap"])
            for _ in range(gap):
                if rounds_done[0]:
                    return
                await self.env.wait_cycles(1)
            await self.drain(0.5)

    async def run_seed(self, seed: int):
        settings = self.settings
        env = self.env
        if not hasattr(self, "rng"):
            await self.setup(seed, tuple(settings["pte_latency"]))
        else:
            self.rng = random.Random(seed)
        self.remappable = []
        self.protected = []
        self.commands = []
        self.regions = [0, 0]
        self.unused = [None, None]
        self.pointer_changes = {}
        self.flips = 0
        self.overflows = 0
        self.records_read = 0
        sb = env.scoreboard
        queue_stats = dict(sb.fault_queue.stats)
        records_before = sb.fault_queue.made()
        first = len(sb.all_txns)
        stale_before = env.model.stale_outcomes
        before = dict(env.tables.words)
        pools = [self.build_space(device) for device in (DISPLAY, CAMERA)]
        for address, value in env.tables.words.items():
            if before.get(address) != value:
                env.write_pte(address, value)
        await self.enable()
        env.set_backpressure(**settings["backpressure"])
        start = env.cycle
        for round_number in range(settings["rounds"]):
            done = [False]
            events = cocotb.start_soon(self.events(done))
            drains = cocotb.start_soon(self.drains(done))
            tasks = [cocotb.start_soon(self.traffic(device, pools[device],
                                                   settings["per_round"]))
                     for device in (DISPLAY, CAMERA)]
            for task in tasks:
                await task
            done[0] = True
            await events
            await drains
            await env.wait_idle(settings["limit"])

            # Records left unread carry over to the next round, so the queue can fill.
            if round_number == settings["rounds"] - 1 or \
                    self.rng.random() < settings["round_drain_share"]:
                await self.drain(1.0)
            await env.read_register(iommu.REG_FQ_STATUS)
            await env.wait_cycles(2)
            sb.check_fault_queue(env.cycle)
        env.set_backpressure()
        txns = sb.all_txns[first:]
        errors = [txn for txn in txns if txn.outcome and txn.outcome.error]
        metric(f"random_{seed}_cycles", env.cycle - start)
        metric(f"random_{seed}_transactions", len(txns))
        metric(f"random_{seed}_error_responses", len(errors))
        metric(f"random_{seed}_stale_outcomes", env.model.stale_outcomes - stale_before)
        metric(f"random_{seed}_commands", len(self.commands))
        metric(f"random_{seed}_command_cycles_max",
               max((cycles for _, cycles in self.commands if cycles is not None), default=0))
        metric(f"random_{seed}_pointer_changes",
               ",".join(f"{name}:{count}" for name, count in
                        sorted(self.pointer_changes.items())) or "none")
        metric(f"random_{seed}_mode_flips", self.flips)
        metric(f"random_{seed}_fault_queue_overflows", self.overflows)
        metric(f"random_{seed}_fault_records_read", self.records_read)
        stats = sb.fault_queue.stats
        for name in ("exact_windows", "bounded_windows", "exact_reads", "bounded_reads"):
            metric(f"random_{seed}_fault_queue_{name}", stats[name] - queue_stats[name])
        metric(f"random_{seed}_fault_queue_widest_window", stats["widest_window"])
        metric(f"random_{seed}_fault_queue_most_states", stats["most_states"])
        made = sb.fault_queue.made() - records_before
        low, high = sb.fault_queue.queued()
        metric(f"random_{seed}_fault_records_made", made)
        metric(f"random_{seed}_fault_records_dropped",
               made - self.records_read - low if low == high else "unknown")
        causes = {}
        for txn in errors:
            causes[txn.outcome.value] = causes.get(txn.outcome.value, 0) + 1
        metric(f"random_{seed}_causes", ",".join(f"{cause}:{count}" for cause, count in
                                                  sorted(causes.items())) or "none")


# GATE-LEVEL
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class GateTest(DeviceSetup):
    """One short pass over the main paths, sized for the synthesized netlist: a three-level
    walk, a micro-TLB and a shared-TLB hit, a read and a write that fault with their records
    and irq, and an address command after a remap. Only the top-level ports are read."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup(settings["seed"], (settings["memory_latency"],) * 2)
        await self.enable()
        await env.write_register(iommu.REG_IRQ_ENABLE,
                                 iommu.IRQ_FQ_NOT_EMPTY | iommu.IRQ_CMD_DONE)
        start = env.cycle
        limits = {"walk": settings["walk_bound"], "utlb_hit": settings["utlb_hit"],
                  "stlb_hit": settings["stlb_hit"]}
        latencies = {}
        pte_reads = {}

        # Walk, micro-TLB hit and shared-TLB hit on the display
        page = self.fresh_page(DISPLAY)
        self.layout.fill_pattern(self.layout.paddr(DISPLAY_PSCID, page))
        self.expect_pattern(self.layout)
        shared = self.fresh_page(DISPLAY)
        steps = (("walk", False, page, 3), ("utlb_hit", False, page + 0x40, 3),
                 ("shared_walk", True, shared, 1), ("stlb_hit", False, shared + 0x80, 0))
        for name, write, vaddr, length in steps:
            reads = len(env.pte_reads)
            latencies[name] = await self.measure(DISPLAY, write, vaddr, length=length)
            pte_reads[name] = len(env.pte_reads) - reads
        for name, limit in limits.items():
            metric(f"gate_{name}", latencies[name])
            metric(f"gate_{name}_pte_reads", pte_reads[name])
            if latencies[name] is None or latencies[name] > limit:
                self.error(f"{name} latency {latencies[name]}, target {limit}")
        expected_reads = {"walk": 3, "utlb_hit": 0, "stlb_hit": 0}
        if any(pte_reads[name] != count for name, count in expected_reads.items()):
            self.error(f"PTE reads {pte_reads}, {expected_reads} expected")
        paddr = self.layout.paddr(DISPLAY_PSCID, shared)
        written = b"".join(struct.pack("<Q", pattern(shared + 8 * beat)) for beat in range(2))
        if env.peek(paddr, len(written)) != written:
            self.error(f"display write to {shared:#x} not found at {paddr:#x}")

        # A read and a write that fault, the write's W beats dropped
        hole = self.layout.region()
        bad_read = issue(env, DISPLAY, False, hole + 0x100, 3, ident=2)
        bad_write = issue(env, CAMERA, True, hole + 0x200, 3, ident=3)
        await env.wait_idle(settings["limit"])
        await env.wait_cycles(2)
        irq_with_records = int(env.dut.irq.value)
        records, _ = await self.check_fault_queue_empty("gate")
        await env.wait_cycles(2)
        irq_after_pops = int(env.dut.irq.value)
        causes = [record.cause for record in records]
        metric("gate_error_causes", ",".join(str(cause) for cause in causes) or "none")
        metric("gate_irq_with_records", irq_with_records)
        metric("gate_irq_after_pops", irq_after_pops)
        for burst in (bad_read, bad_write):
            txn = burst.txn
            beats = None if txn is None else len(txn.w_beats) if txn.write else txn.beats
            if txn is None or txn.outcome is None or not txn.outcome.error or beats != 4:
                self.error(f"{txn.name() if txn else burst.fields}: an error response with "
                           f"4 beats expected, {beats} seen")
        if sorted(causes) != [13, 15]:
            self.error(f"fault causes {causes}, 13 for the read and 15 for the write expected")
        if env.scoreboard.down_w_bursts[CAMERA]:
            self.error("the camera's faulted write sent W beats downstream")
        if not irq_with_records or irq_after_pops:
            self.error(f"irq {irq_with_records} with records queued and {irq_after_pops} after "
                       f"they were popped, FQ_NOT_EMPTY enabled")

        # Remap the walked page and invalidate it by address and PSCID
        new_frame = self.layout.frames(1)
        self.layout.fill_pattern(new_frame)
        address = env.tables.pte_address(DISPLAY_PSCID, page, 0, False)
        value = sv39.make_pte(new_frame >> 12, env.tables.words[address] & 0x3FF)
        env.tables.words[address] = value
        env.write_pte(address, value)
        cycles = await env.command(use_vaddr=True, vaddr=page, use_pscid=True,
                                   pscid=DISPLAY_PSCID)
        irq_status = await env.read_register(iommu.REG_IRQ_STATUS)
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        reads = len(env.pte_reads)
        burst = issue(env, DISPLAY, False, page + 0x40, 3, ident=1)
        txn = await env.wait_for(burst)
        remap_reads = len(env.pte_reads) - reads
        metric("gate_command_cycles", cycles)
        metric("gate_remap_pte_reads", remap_reads)
        metric("gate_cycles", env.cycle - start)
        if cycles is None or not irq_status & iommu.IRQ_CMD_DONE:
            self.error(f"command not seen done, IRQ_STATUS {irq_status:#x}")
        if txn is None or txn.downstream_addr is None or \
                txn.downstream_addr >> 12 != new_frame >> 12:
            seen = None if txn is None or txn.downstream_addr is None else \
                hex(txn.downstream_addr)
            self.error(f"read after the command issued at {seen}, frame {new_frame:#x} "
                       f"expected")
        if not remap_reads:
            self.error("read after the command took its translation without a PTE read")
