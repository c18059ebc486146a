import random
from dataclasses import dataclass, field

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiRamRead, AxiReadBus

import sv39_model as model

CLOCK_PERIOD_NS = 10
PADDR_BITS = 56
LEAF_BITS = 95
WC_ENTRY_BITS = 80
LEVEL_BITS = 2
HART_BITS = 2


def slice_of(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class PteMemory(AxiRamRead):
    """AXI RAM holding the page tables, with a read latency and pages that answer SLVERR."""

    def __init__(self, dut, rng):
        super().__init__(AxiReadBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                         reset_active_level=False, size=1 << PADDR_BITS)
        self.rng = rng
        self.latency = (1, 1)
        self.error_pages = set()

    async def _read(self, address, length):
        delay = self.rng.randint(*self.latency)
        if delay:
            await ClockCycles(self.clock, delay)
        if (address >> model.PAGE_SHIFT) in self.error_pages:
            raise ValueError(f"error page at {address:#x}")
        return await super()._read(address, length)

    def read_pte(self, address):
        if (address >> model.PAGE_SHIFT) in self.error_pages:
            return None
        return int.from_bytes(self.read(address, model.PTE_BYTES), "little")

    def write_pte(self, table_ppn, index, pte):
        self.write_qword((table_ppn << model.PAGE_SHIFT) + index * model.PTE_BYTES, pte)


class TableAllocator:
    def __init__(self, memory, first_ppn=0x80000):
        self.memory = memory
        self.next_ppn = first_ppn

    def new_table(self):
        ppn = self.next_ppn
        self.next_ppn += 1
        return ppn


@dataclass
class WalkRequest:
    vpn: int
    asid: int = 0
    level: int = model.TOP_LEVEL
    ppn: int = 0
    is_global: bool = False
    harts: int = 1


@dataclass
class WalkRecord:
    walker: int
    request: WalkRequest
    expected: model.WalkResult
    start_cycle: int
    ar_visible: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    r_beats: list = field(default_factory=list)
    offers: list = field(default_factory=list)
    dones: list = field(default_factory=list)
    held: list = field(default_factory=list)
    installs: list = field(default_factory=list)
    accept_cycle: int | None = None
    accept_found_ar_held: bool = False
    end_cycle: int | None = None
    stale_missing: int = 0


class PtwHarness:
    def __init__(self, dut, num_walkers, seed):
        self.dut = dut
        self.num_walkers = num_walkers
        self.rng = random.Random(seed)
        self.memory = PteMemory(dut, self.rng)
        self.tables = TableAllocator(self.memory)
        self.errors = []
        self.finished = []
        self.open = [None] * num_walkers
        self.pending = [None] * num_walkers
        self.cycle = 0
        self.check_timing = False
        self.stlb_ready_probability = [1.0] * num_walkers
        self.contention = {}
        self.gate_active_cycles = 0

        self.inputs = {
            "walk_start": [0] * num_walkers,
            "walk_vpn": [0] * num_walkers,
            "walk_asid": [0] * num_walkers,
            "walk_level": [0] * num_walkers,
            "walk_ppn": [0] * num_walkers,
            "walk_is_global": [0] * num_walkers,
            "walk_install_harts": [0] * num_walkers,
            "stlb_ready": [1] * num_walkers,
        }
        self.widths = {
            "walk_start": 1,
            "walk_vpn": model.VPN_BITS,
            "walk_asid": model.ASID_BITS,
            "walk_level": LEVEL_BITS,
            "walk_ppn": model.PPN_BITS,
            "walk_is_global": 1,
            "walk_install_harts": HART_BITS,
            "stlb_ready": 1,
        }
        self.last = {}

    # DRIVERS

    def drive(self, name):
        value = 0
        for index in reversed(range(self.num_walkers)):
            value = (value << self.widths[name]) | self.inputs[name][index]
        getattr(self.dut, name).value = value

    def drive_all(self):
        for name in self.inputs:
            self.drive(name)

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.fence_accept.value = 0
        self.drive_all()
        # Hold reset before the first edge so that no checker samples random initial state
        await Timer(1, unit="ns")
        start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        start_soon(self.monitor())
        start_soon(self.drive_stlb_ready())
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for index in range(self.num_walkers):
            self.inputs["walk_start"][index] = 0
        self.drive("walk_start")
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def drive_stlb_ready(self):
        while True:
            await RisingEdge(self.dut.clk)
            for index in range(self.num_walkers):
                probability = self.stlb_ready_probability[index]
                self.inputs["stlb_ready"][index] = int(self.rng.random() < probability)
            self.drive("stlb_ready")

    async def wait_idle(self, walker):
        while True:
            await ReadOnly()
            busy = slice_of(int(self.dut.walk_busy.value), walker, 1)
            starting = self.inputs["walk_start"][walker]
            if not busy and not starting and self.dut.rst_n.value:
                break
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    def expect(self, request):
        return model.walk(self.memory.read_pte, request.vpn, request.asid, request.level,
                          request.ppn, request.is_global)

    async def start_walk(self, walker, request, wait=True):
        """Present start for one cycle; the caller is at a rising edge unless wait is set."""
        if wait:
            await self.wait_idle(walker)
        self.pending[walker] = (request, self.expect(request))
        self.inputs["walk_start"][walker] = 1
        self.inputs["walk_vpn"][walker] = request.vpn
        self.inputs["walk_asid"][walker] = request.asid
        self.inputs["walk_level"][walker] = request.level
        self.inputs["walk_ppn"][walker] = request.ppn
        self.inputs["walk_is_global"][walker] = int(request.is_global)
        self.inputs["walk_install_harts"][walker] = request.harts
        self.drive_all()
        await RisingEdge(self.dut.clk)
        self.inputs["walk_start"][walker] = 0
        self.drive("walk_start")

    async def pulse_accept(self, harts=1):
        self.dut.fence_accept.value = harts
        await RisingEdge(self.dut.clk)
        self.dut.fence_accept.value = 0

    async def wait_all_idle(self, limit=2000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if (int(self.dut.walk_busy.value) == 0
                    and not any(self.inputs["walk_start"])
                    and all(record is None for record in self.open)):
                await RisingEdge(self.dut.clk)
                return
        self.errors.append(f"walkers still busy after {limit} cycles")

    async def run_walk(self, walker, request):
        count = len(self.finished)
        await self.start_walk(walker, request)
        await self.wait_all_idle()
        if len(self.finished) == count:
            self.report()
            raise AssertionError(f"walk of vpn {request.vpn:#x} was not seen to end")
        return self.finished[-1]

    # MONITOR

    def read(self, name):
        return int(getattr(self.dut, name).value)

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not self.dut.rst_n.value:
                self.open = [None] * self.num_walkers
                self.last = {}
                continue
            try:
                self.sample()
            except Exception as error:  # keep the monitor alive and report
                self.errors.append(f"cycle {self.cycle}: monitor error {error!r}")

    def sample(self):
        cycle = self.cycle
        now = {name: self.read(name) for name in (
            "walk_start", "walk_busy", "walk_stale", "walk_done", "walk_held", "walk_fault",
            "walk_leaf",
            "walker_clock_enable", "walker_ar_valid", "walker_ar_ready", "stlb_valid",
            "stlb_ready", "stlb_leaf", "stlb_harts", "wc_valid", "wc_entry", "wc_harts",
            "fence_accept", "m_axi_arvalid", "m_axi_arready", "m_axi_arid", "m_axi_araddr",
            "m_axi_rvalid", "m_axi_rready", "m_axi_rid", "m_axi_rresp")}

        for walker in range(self.num_walkers):
            busy = slice_of(now["walk_busy"], walker, 1)
            start = slice_of(now["walk_start"], walker, 1)
            record = self.open[walker]

            # Walk ends when busy falls
            if record is not None and not busy and cycle > record.start_cycle:
                record.end_cycle = cycle
                self.open[walker] = None
                self.finished.append(record)
                self.verify(record)
                record = None

            if start:
                if record is not None:
                    self.errors.append(f"cycle {cycle}: walker {walker} started while busy")
                request, expected = self.pending[walker]
                record = WalkRecord(walker, request, expected, cycle)
                self.open[walker] = record

            enable = slice_of(now["walker_clock_enable"], walker, 1)
            if enable:
                self.gate_active_cycles += 1
            if enable and not busy and not start:
                self.errors.append(f"cycle {cycle}: walker {walker} clock enabled while idle")

            events = []
            if slice_of(now["walk_done"], walker, 1):
                events.append("done")
            if slice_of(now["walk_held"], walker, 1):
                events.append("held")
                if not busy:
                    self.errors.append(f"cycle {cycle}: walker {walker} holds a leaf while idle")
            if slice_of(now["wc_valid"], walker, 1):
                events.append("wc")
            if slice_of(now["stlb_valid"], walker, 1):
                events.append("stlb")
            if record is None:
                if events:
                    self.errors.append(f"cycle {cycle}: walker {walker} {events} while idle")
                continue

            if now["fence_accept"] and record.accept_cycle is None:
                record.accept_cycle = cycle
                record.accept_found_ar_held = bool(
                    slice_of(self.last.get("walker_ar_valid", 0), walker, 1)
                    and not slice_of(self.last.get("walker_ar_ready", 0), walker, 1))
            if (record.accept_cycle is not None and cycle > record.accept_cycle and busy
                    and not slice_of(now["walk_stale"], walker, 1)):
                record.stale_missing += 1

            if "done" in events:
                record.dones.append((cycle, slice_of(now["walk_fault"], walker, 2),
                                     slice_of(now["walk_leaf"], walker, LEAF_BITS)))
            if "held" in events:
                record.held.append((cycle, slice_of(now["walk_fault"], walker, 2),
                                    slice_of(now["walk_leaf"], walker, LEAF_BITS)))
            if "wc" in events:
                record.offers.append((cycle, slice_of(now["wc_entry"], walker, WC_ENTRY_BITS),
                                      slice_of(now["wc_harts"], walker, HART_BITS)))
            if "stlb" in events and slice_of(now["stlb_ready"], walker, 1):
                record.installs.append((cycle, slice_of(now["stlb_leaf"], walker, LEAF_BITS),
                                        slice_of(now["stlb_harts"], walker, HART_BITS)))

        self.sample_axi(cycle, now)
        self.check_age(cycle, now)
        self.last = now

    def sample_axi(self, cycle, now):
        previous_valid = self.last.get("m_axi_arvalid", 0)
        previous_taken = previous_valid and self.last.get("m_axi_arready", 0)
        if now["m_axi_arvalid"] and (not previous_valid or previous_taken):
            record = self.walker_record(now["m_axi_arid"], cycle, "AR")
            if record is not None:
                record.ar_visible.append((cycle, now["m_axi_araddr"]))
        if now["m_axi_arvalid"] and now["m_axi_arready"]:
            record = self.walker_record(now["m_axi_arid"], cycle, "AR handshake")
            if record is not None:
                record.reads.append(now["m_axi_araddr"])
        if now["m_axi_rvalid"] and now["m_axi_rready"]:
            record = self.walker_record(now["m_axi_rid"], cycle, "R")
            if record is not None:
                record.r_beats.append((cycle, now["m_axi_rresp"]))

    def walker_record(self, walker, cycle, what):
        if walker >= self.num_walkers or self.open[walker] is None:
            self.errors.append(f"cycle {cycle}: {what} for idle walker {walker}")
            return None
        return self.open[walker]

    def check_age(self, cycle, now):
        requests = [walker for walker in range(self.num_walkers)
                    if slice_of(now["walker_ar_valid"], walker, 1)]
        register_free = not now["m_axi_arvalid"] or now["m_axi_arready"]
        if len(requests) < 2 or not register_free:
            return
        ages = {walker: self.open[walker].start_cycle for walker in requests
                if self.open[walker] is not None}
        if len(ages) != len(requests):
            self.errors.append(f"cycle {cycle}: AR request from an idle walker")
            return
        oldest = min(requests, key=lambda walker: (ages[walker], walker))
        granted = [walker for walker in requests if slice_of(now["walker_ar_ready"], walker, 1)]
        self.contention[oldest] = self.contention.get(oldest, 0) + 1
        if granted != [oldest]:
            self.errors.append(f"cycle {cycle}: AR contention {requests} granted {granted}, "
                               f"oldest is walker {oldest}")

    # CHECKS AGAINST THE MODEL

    def verify(self, record):
        name = (f"walker {record.walker} walk from cycle {record.start_cycle} "
                f"vpn {record.request.vpn:#x} level {record.request.level}")
        expected = record.expected
        harts = record.request.harts
        cut = record.accept_cycle if record.accept_cycle is not None else record.end_cycle + 1

        def fail(message):
            self.errors.append(f"{name}: {message}")

        if record.reads != expected.reads[:len(record.reads)]:
            fail(f"reads {[hex(a) for a in record.reads]} expected "
                 f"{[hex(a) for a in expected.reads]}")

        for cycle, _, _ in record.dones + record.offers + record.installs:
            if cycle >= cut:
                fail(f"result or install at cycle {cycle} after fence acceptance at {cut}")

        dones = [item for item in record.dones if item[0] < cut]
        if record.accept_cycle is None or dones:
            if len(dones) != 1:
                fail(f"{len(dones)} done pulses")
            else:
                _, fault, leaf = dones[0]
                if fault != expected.fault:
                    fail(f"fault {fault} expected {expected.fault}")
                elif fault == model.FAULT_NONE and leaf != expected.leaf.pack():
                    fail(f"leaf {leaf:#x} expected {expected.leaf.pack():#x} ({expected.leaf})")
                if record.reads != expected.reads:
                    fail(f"read {len(record.reads)} PTEs, expected {len(expected.reads)}")
                if not record.r_beats or dones[0][0] != record.r_beats[-1][0]:
                    fail(f"done at cycle {dones[0][0]} is not the cycle of the last R beat")

        # The leaf stays on offer to the miss tracker from the cycle after done until the
        # cycle of its shared-TLB write or of the fence acceptance that drops it.
        held_cycles = [cycle for cycle, _, _ in record.held]
        install_cycles = [cycle for cycle, _, _ in record.installs]
        if record.held:
            release = install_cycles[0] if install_cycles else record.accept_cycle
            if not dones or held_cycles[0] != dones[0][0] + 1:
                fail(f"leaf held from cycle {held_cycles[0]}, done at "
                     f"{[cycle for cycle, _, _ in dones]}")
            elif held_cycles != list(range(held_cycles[0], held_cycles[-1] + 1)):
                fail(f"leaf held in cycles {held_cycles}, not in one run")
            elif release is None or held_cycles[-1] != release:
                fail(f"leaf held until cycle {held_cycles[-1]}, released at {release}")
            for cycle, fault, leaf in record.held:
                if fault != model.FAULT_NONE or leaf != expected.leaf.pack():
                    fail(f"held leaf {leaf:#x} fault {fault} at cycle {cycle}, expected "
                         f"{expected.leaf.pack():#x} without a fault")
                    break
        elif dones and harts and expected.fault == model.FAULT_NONE:
            fail("leaf was not held after done")

        offers = [item for item in record.offers if item[0] < cut]
        expected_offers = [entry.pack() for entry in expected.offers] if harts else []
        if record.accept_cycle is None and len(offers) != len(expected_offers):
            fail(f"{len(offers)} walk-cache offers, expected {len(expected_offers)}")
        for (cycle, entry, offer_harts), want in zip(offers, expected_offers):
            if entry != want or offer_harts != harts:
                fail(f"walk-cache offer {entry:#x} harts {offer_harts} at {cycle}, "
                     f"expected {want:#x} harts {harts}")

        installs = [item for item in record.installs if item[0] < cut]
        want_install = (harts != 0 and expected.fault == model.FAULT_NONE)
        if record.accept_cycle is None or installs:
            if len(installs) != int(want_install):
                fail(f"{len(installs)} shared-TLB installs, expected {int(want_install)}")
            elif installs:
                _, leaf, install_harts = installs[0]
                if leaf != expected.leaf.pack() or install_harts != harts:
                    fail(f"install {leaf:#x} harts {install_harts}, expected "
                         f"{expected.leaf.pack():#x} harts {harts}")

        if record.accept_cycle is not None:
            if record.stale_missing:
                fail(f"stale low for {record.stale_missing} busy cycles after acceptance")
            for visible, _ in record.ar_visible:
                if visible - 1 >= record.accept_cycle:
                    fail(f"AR taken at cycle {visible - 1}, after fence acceptance")
            accept = record.accept_cycle
            taken = len([cycle for cycle, _ in record.ar_visible if cycle - 1 < accept])
            beats = [cycle for cycle, _ in record.r_beats]
            returned = len([cycle for cycle in beats if cycle < accept])
            if taken > returned:
                want_end = beats[-1] + 1 if len(beats) > returned else None
            else:
                want_end = accept + 1
            if record.end_cycle != want_end:
                fail(f"stale walk ended at cycle {record.end_cycle}, expected {want_end} "
                     f"(acceptance at {accept}, R beats {beats})")

        if self.check_timing and record.accept_cycle is None:
            visible = [cycle for cycle, _ in record.ar_visible]
            if not visible or visible[0] != record.start_cycle + 1:
                fail(f"first AR at {visible[:1]}, start at {record.start_cycle}")
            beats = [cycle for cycle, _ in record.r_beats]
            for beat, next_ar in zip(beats, visible[1:]):
                if next_ar != beat + 1:
                    fail(f"R at cycle {beat}, next AR at {next_ar}")

    def report(self):
        assert not self.errors, "\n".join(self.errors[:40])
