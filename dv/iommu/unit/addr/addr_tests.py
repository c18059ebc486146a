import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from addr_model import (BURST_FIXED, BURST_INCR, BURST_WRAP, CAUSE_DISALLOWED,
                        CAUSE_TYPE_DISALLOWED, FAULT_ACCESS, FAULT_NONE, FAULT_PAGE, MAX_OPEN,
                        MODE_BARE, MODE_OFF, MODE_RESERVED, MODE_SV39, PRIV_M, ChannelModel,
                        Config, Inputs, Request, acceptance_check, fault_cause)

IS_WRITE = os.environ.get("ADDR_IS_WRITE", "0") == "1"
DEVICE = int(os.environ.get("ADDR_DEVICE", "0"))
ID_WIDTH = 4
VADDR_MASK = (1 << 39) - 1
WATCHDOG_CYCLES = 40000


def translate(vaddr, epoch):
    """The core model's page mapping, changed by every fence."""
    vpn = vaddr >> 12
    ppn = (vpn * 0x9E3779B1 + epoch * 0x51ED27 + 0x1234) & ((1 << 44) - 1)
    return (ppn << 12) | (vaddr & 0xFFF)


@dataclass
class CoreEntry:
    index: int
    vaddr: int
    priv: int
    done_at: int
    paddr: int = 0
    fault: int = FAULT_NONE


class CoreModel:
    """The translation core's port as the channel sees it: two entries, a request taken only
    when the newest is translated, responses in order from flops, and untaken responses
    withdrawn at a fence acceptance."""

    def __init__(self, rng, delays, fault_rate, stall_rate):
        self.rng = rng
        self.delays = delays  # [(weight, low, high)]
        self.fault_rate = fault_rate
        self.stall_rate = stall_rate
        self.entries = []
        self.ready_q = False
        self.epoch = 0
        self.count = 0

    def _delay(self):
        weights = [weight for weight, _, _ in self.delays]
        _, low, high = self.rng.choices(self.delays, weights)[0]
        return self.rng.randint(low, high)

    def _translate(self, entry):
        if entry.priv == PRIV_M:
            entry.paddr = entry.vaddr
            entry.fault = FAULT_NONE
            return
        entry.paddr = translate(entry.vaddr, self.epoch)
        roll = self.rng.random()
        if roll < self.fault_rate:
            entry.fault = FAULT_PAGE
        elif roll < self.fault_rate * 1.4:
            entry.fault = FAULT_ACCESS
        else:
            entry.fault = FAULT_NONE

    def response(self, cycle):
        if self.entries and self.entries[0].done_at <= cycle:
            head = self.entries[0]
            return True, head.paddr, head.fault
        return False, 0, 0

    def step(self, cycle, request, taken, fence_accept):
        """Advance past this cycle. request is (vaddr, priv) of a transferred request."""
        if taken:
            self.entries.pop(0)
        if fence_accept:
            self.epoch += 1
            for entry in self.entries:
                if entry.priv != PRIV_M:
                    entry.done_at = max(entry.done_at, cycle) + self._delay()
                    self._translate(entry)
        if request is not None:
            vaddr, priv = request
            delay = 1 if priv == PRIV_M else self._delay()
            entry = CoreEntry(self.count, vaddr, priv, cycle + delay)
            self.count += 1
            self._translate(entry)
            self.entries.append(entry)
        newest_done = not self.entries or self.entries[-1].done_at <= cycle + 1
        self.ready_q = (len(self.entries) < 2 and newest_done
                        and self.rng.random() >= self.stall_rate)

    def reset(self):
        self.entries = []
        self.ready_q = False


class Harness:
    """Drives bg_iommu_addr_tb as the upstream master, the translation core, the downstream
    subordinate, the response unit and the command sequencer would, and compares every output
    with the channel model in every cycle."""

    def __init__(self, dut, seed=1, delays=((6, 1, 1), (3, 3, 3), (1, 8, 40)), fault_rate=0.0,
                 core_stall=0.0, ready_rate=1.0, gap_rate=0.0, complete_delay=(1, 20),
                 error_delay=(1, 6)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.core = CoreModel(self.rng, list(delays), fault_rate, core_stall)
        self.model = ChannelModel(IS_WRITE, DEVICE)
        self.ready_rate = ready_rate
        self.ready_script = None  # function of the cycle, overrides ready_rate
        self.gap_rate = gap_rate
        self.complete_delay = complete_delay
        self.error_delay = error_delay
        self.config = Config()
        self.config_script = None  # function of the cycle returning a Config or None
        self.closed_script = None
        self.cycle_count = 0
        # Upstream
        self.pending = []  # requests still to send
        self.current = None
        self.accepted = []  # Request by index
        self.accept_cycle = []
        self.accept_config = []
        # Core results by index
        self.core_result = {}
        self.take_cycle = {}
        # Downstream and responses
        self.issued = []  # (index, due)
        self.issue_cycle = {}
        self.first_valid_cycle = {}
        self.error_seen_at = None
        self.error_due = None
        self.completed = {}
        self.leave_order = []
        self.next_leave = 0
        self.fault_records = []
        self.err_handoffs = []  # (index, first err_valid cycle)
        self.wout_pushes = []
        self.aw_accepts = 0
        # Commands
        self.fence_plan = {}  # cycle -> "accept" or "done"
        self.drain_snapshot = None  # indices old at the latest D
        self.drain_cycle = None
        self.drain_starts = []
        self.drain_ends = []
        self.command_busy = False
        self.command_rate = 0.0
        self.overlap_rate = 0.0
        self.hold_takes = 0
        self.max_open = 0
        self.reset_base = 0  # first index accepted after the latest reset
        self.core_base = 0  # core request count at that reset

    # SETUP
    async def reset(self, cycles=4):
        await self.apply_reset(cycles)

    async def apply_reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self._drive_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model = ChannelModel(IS_WRITE, DEVICE)
        self.core.reset()
        self.current = None
        self.issued = []
        self.error_seen_at = None
        self.error_due = None
        self.fence_plan = {}
        self.drain_snapshot = None
        self.command_busy = False
        # Nothing accepted before the reset is answered, so the scoreboard restarts.
        self.next_leave = len(self.accepted)
        self.reset_base = len(self.accepted)
        self.core_base = self.core.count

    def _drive_idle(self):
        dut = self.dut
        for name in ("s_axvalid", "s_axid", "s_axaddr", "s_axlen", "s_axsize", "s_axburst",
                     "s_axlock", "s_axcache", "s_axprot", "s_axqos", "m_axready",
                     "core_req_ready", "core_rsp_valid", "core_rsp_paddr", "core_rsp_fault",
                     "dev_mode", "dev_priv_s", "dev_sum", "closed", "err_done", "complete",
                     "drain_start"):
            getattr(dut, name).value = 0

    def send(self, request):
        self.pending.append(request)

    def plan_command(self, accept_cycle, done_cycle):
        self.fence_plan[accept_cycle] = "accept"
        self.fence_plan[done_cycle] = "done"

    def random_request(self, page_end_rate=0.2):
        rng = self.rng
        page = rng.choice([rng.getrandbits(27), rng.randint(0, 15),
                           (1 << 27) - 1 - rng.randint(0, 3)])
        size = rng.choice([0, 1, 2, 3, 3, 3])
        length = rng.choice([0, 0, 1, 3, 7, 15, rng.randint(0, 255)])
        if rng.random() < page_end_rate:
            offset = 4096 - rng.randint(1, 64)
        else:
            offset = rng.getrandbits(12)
        burst = rng.choice([BURST_INCR] * 8 + [BURST_FIXED, BURST_WRAP])
        return Request(id=rng.getrandbits(ID_WIDTH), addr=(page << 12) | offset, len=length,
                       size=size, burst=burst, lock=rng.getrandbits(1),
                       cache=rng.getrandbits(4), prot=rng.getrandbits(3), qos=rng.getrandbits(4))

    # ONE CYCLE
    async def cycle(self):
        dut = self.dut
        cycle = self.cycle_count

        # Upstream master holds a presented request until its handshake.
        if self.current is None and self.pending and self.rng.random() >= self.gap_rate:
            self.current = self.pending.pop(0)
        request = self.current if self.current is not None else Request(0, 0)

        if self.config_script is not None:
            config = self.config_script(cycle)
            if config is not None:
                self.config = config
        closed = bool(self.closed_script(cycle)) if self.closed_script else False
        if self.ready_script is not None:
            m_ready = bool(self.ready_script(cycle))
        else:
            m_ready = self.rng.random() < self.ready_rate
        rsp_valid, rsp_paddr, rsp_fault = self.core.response(cycle)

        # Response unit: an error first, then issued transactions whose response is due.
        err_done = self.error_due is not None and cycle >= self.error_due
        complete_index = None
        if err_done:
            complete_index = self.err_handoffs[-1][0]
        else:
            due = [entry for entry in self.issued if entry[1] <= cycle]
            if due:
                choice = self.rng.choice(due)
                self.issued.remove(choice)
                complete_index = choice[0]
        complete = complete_index is not None

        # Command sequencer
        event = self.fence_plan.pop(cycle, None)
        if event is None and self.command_rate and self.rng.random() < self.command_rate:
            done = cycle + self.rng.randint(1, 6)
            free = all(key not in self.fence_plan for key in range(cycle, done + 1))
            if free and (not self.command_busy or self.rng.random() < self.overlap_rate):
                self.command_busy = True
                self.plan_command(cycle, done)
                event = self.fence_plan.pop(cycle)
        fence_accept = event == "accept"
        drain_start = event == "done"

        inputs = Inputs(self.current is not None, request, m_ready, self.core.ready_q, rsp_valid,
                        rsp_paddr, rsp_fault, self.config, closed, err_done, complete,
                        drain_start)
        self._drive(inputs)
        await ReadOnly()
        expected, events = self.model.evaluate(inputs)
        self._compare(expected)
        self.max_open = max(self.max_open, self.model.open_count)

        await RisingEdge(dut.clk)
        self._advance(inputs, expected, events, complete_index, fence_accept)
        self.cycle_count += 1

    def _drive(self, inputs):
        dut = self.dut
        request = inputs.s_request
        dut.s_axvalid.value = int(inputs.s_valid)
        dut.s_axid.value = request.id
        dut.s_axaddr.value = request.addr
        dut.s_axlen.value = request.len
        dut.s_axsize.value = request.size
        dut.s_axburst.value = request.burst
        dut.s_axlock.value = request.lock
        dut.s_axcache.value = request.cache
        dut.s_axprot.value = request.prot
        dut.s_axqos.value = request.qos
        dut.m_axready.value = int(inputs.m_ready)
        dut.core_req_ready.value = int(inputs.core_req_ready)
        dut.core_rsp_valid.value = int(inputs.core_rsp_valid)
        dut.core_rsp_paddr.value = inputs.core_rsp_paddr
        dut.core_rsp_fault.value = inputs.core_rsp_fault
        dut.dev_mode.value = inputs.config.mode
        dut.dev_priv_s.value = inputs.config.priv_s
        dut.dev_sum.value = inputs.config.sum
        dut.closed.value = int(inputs.closed)
        dut.err_done.value = int(inputs.err_done)
        dut.complete.value = int(inputs.complete)
        dut.drain_start.value = int(inputs.drain_start)

    def _compare(self, expected):
        dut = self.dut
        where = f"cycle {self.cycle_count}"

        def check(name, value):
            actual = int(getattr(dut, name).value)
            assert actual == int(value), f"{where}: {name} is {actual:#x}, model {int(value):#x}"

        for name, value in (("s_axready", expected.s_ready),
                            ("core_req_valid", expected.core_req_valid),
                            ("core_rsp_ready", expected.core_rsp_ready),
                            ("m_axvalid", expected.m_valid),
                            ("err_valid", expected.err_valid),
                            ("fault_valid", expected.fault_valid),
                            ("wout_aw_accept", expected.wout_aw_accept),
                            ("wout_push", expected.wout_push),
                            ("old_zero", expected.old_zero),
                            ("open", expected.open)):
            check(name, value)
        if expected.core_req_valid:
            vaddr, access, priv, sum_bit, mxr = expected.core_request
            check("core_req_vaddr", vaddr)
            check("core_req_access", access)
            check("core_req_priv", priv)
            check("core_req_sum", sum_bit)
            check("core_req_mxr", mxr)
        if expected.m_valid:
            request = expected.m_request
            check("m_axaddr", expected.m_addr)
            for field in ("id", "len", "size", "burst", "lock", "cache", "prot", "qos"):
                check(f"m_ax{field}", getattr(request, field))
        if expected.err_valid:
            check("err_id", expected.err_id)
            check("err_len", expected.err_len)
        if expected.fault_valid:
            cause, device, write, identifier, addr = expected.fault_record
            check("fault_cause", cause)
            check("fault_device", device)
            check("fault_write", write)
            check("fault_id", identifier)
            check("fault_addr", addr)
        if IS_WRITE:
            if expected.wout_push:
                check("wout_drop", expected.wout_drop)
                check("wout_len", expected.wout_len)
        else:
            check("wout_drop", 0)
            check("wout_len", 0)

    def _advance(self, inputs, expected, events, complete_index, fence_accept):
        cycle = self.cycle_count
        dut_request = None
        if events["accept"]:
            index = len(self.accepted)
            request = self.current
            request.index = index
            self.accepted.append(request)
            self.accept_cycle.append(cycle)
            self.accept_config.append(inputs.config)
            self.current = None
            dut_request = (expected.core_request[0], expected.core_request[2])
            if IS_WRITE:
                self.aw_accepts += 1
        if events["take"]:
            index = self.reset_base + self.core.entries[0].index - self.core_base
            self.core_result[index] = (inputs.core_rsp_paddr, inputs.core_rsp_fault)
            self.take_cycle[index] = cycle
            if events["take_new"]:
                self.hold_takes += 1
            if expected.fault_valid:
                self.fault_records.append((index, expected.fault_record))
            if IS_WRITE:
                self.wout_pushes.append((index, expected.wout_drop, expected.wout_len))
        self.core.step(cycle, dut_request, events["take"], fence_accept)

        # Downstream order, against acceptance order
        if expected.m_valid and expected.m_request.index not in self.first_valid_cycle:
            self.first_valid_cycle[expected.m_request.index] = cycle
        if events["issue"]:
            index = expected.m_request.index
            self._leave(index, error=False)
            self.issue_cycle[index] = cycle
            low, high = self.complete_delay
            self.issued.append((index, cycle + self.rng.randint(low, high)))
        if expected.err_valid and self.error_seen_at is None:
            index = self.next_leave
            self.error_seen_at = cycle
            low, high = self.error_delay
            self.error_due = cycle + self.rng.randint(low, high)
            self.err_handoffs.append((index, cycle))
        if inputs.err_done:
            self._leave(self.err_handoffs[-1][0], error=True)
            self.error_seen_at = None
            self.error_due = None
        if complete_index is not None:
            self.completed[complete_index] = cycle

        # Drain: everything taken up to D must be complete when old_zero is seen after D.
        if inputs.drain_start:
            self.drain_cycle = cycle
            self.drain_starts.append(cycle)
            self.drain_snapshot = {index for index, taken in self.take_cycle.items()
                                   if taken <= cycle and index not in self.completed
                                   and index >= self.reset_base}
        elif self.drain_snapshot is not None and expected.old_zero:
            left = [index for index in self.drain_snapshot if index not in self.completed]
            assert not left, f"cycle {cycle}: old_zero with older transactions open: {left}"
            self.drain_ends.append(cycle)
            self.drain_snapshot = None
            self.command_busy = False

    def _leave(self, index, error):
        assert index == self.next_leave, (
            f"cycle {self.cycle_count}: transaction {index} left before {self.next_leave}")
        request = self.accepted[index]
        paddr, fault = self.core_result[index]
        check = acceptance_check(request, self.accept_config[index])
        cause = fault_cause(request, check, fault, IS_WRITE)
        assert error == (cause is not None), f"transaction {index}: error {error}, cause {cause}"
        self.leave_order.append(index)
        self.next_leave += 1

    # RUNS
    async def run_until_idle(self, limit=WATCHDOG_CYCLES):
        start = self.cycle_count
        while self.pending or self.current is not None or self.model.open_count or \
                self.fence_plan or self.model.hold:
            await self.cycle()
            assert self.cycle_count - start < limit, (
                f"watchdog: channel did not drain: open {self.model.open_count} hold "
                f"{self.model.hold} old {self.model.old_left} queue {len(self.model.queue)} "
                f"issued {self.issued} plan {self.fence_plan} pending {len(self.pending)}")
        for _ in range(4):
            await self.cycle()

    async def run_cycles(self, count):
        for _ in range(count):
            await self.cycle()

    def check_end(self):
        """Every accepted transaction left in order and completed, with its record."""
        assert self.next_leave == len(self.accepted)
        for index in range(self.reset_base, len(self.accepted)):
            assert index in self.completed, f"transaction {index} never completed"
        errors = [index for index, _ in self.fault_records if index >= self.reset_base]
        handed = [index for index, _ in self.err_handoffs if index >= self.reset_base]
        assert errors == handed, "fault records and error hand-offs differ"
        for index, record in self.fault_records:
            request = self.accepted[index]
            check = acceptance_check(request, self.accept_config[index])
            cause = fault_cause(request, check, self.core_result[index][1], IS_WRITE)
            assert record == (cause, DEVICE, int(IS_WRITE), request.id, request.addr)
        if IS_WRITE:
            assert self.aw_accepts == len(self.accepted)
            pushed = [index for index, _, _ in self.wout_pushes if index >= self.reset_base]
            assert pushed == list(range(self.reset_base, len(self.accepted)))


def _harness(dut, **kwargs):
    return Harness(dut, **kwargs)


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())


# DIRECTED TESTS
@cocotb.test()
async def latency_and_rate(dut):
    """Downstream valid 1 cycle after the handshake on a micro-TLB hit and 3 on a shared-TLB
    hit, one address per cycle while hitting, and a stalled address held unchanged."""
    start_clock(dut)
    harness = _harness(dut, delays=((1, 1, 1),))
    await harness.reset()
    for _ in range(24):
        harness.send(Request(id=harness.rng.getrandbits(4),
                             addr=harness.rng.getrandbits(27) << 12))
    await harness.run_until_idle()
    harness.check_end()
    latencies = {harness.first_valid_cycle[i] - harness.accept_cycle[i]
                 for i in range(len(harness.accepted))}
    assert latencies == {1}, f"micro-TLB hit latencies {latencies}"
    issues = sorted(harness.issue_cycle.values())
    assert issues == list(range(issues[0], issues[0] + len(issues))), "not one address per cycle"

    base = len(harness.accepted)
    harness.core.delays = [(1, 3, 3)]
    harness.send(Request(id=1, addr=0x1000))
    await harness.run_until_idle()
    assert harness.first_valid_cycle[base] - harness.accept_cycle[base] == 3

    # Backpressure: every address waits, and the model checks it is held.
    base = len(harness.accepted)
    harness.core.delays = [(1, 1, 1)]
    harness.ready_script = lambda cycle: cycle % 5 == 0
    for index in range(12):
        harness.send(Request(id=index % 16, addr=(index + 7) << 12 | 0x40))
    await harness.run_until_idle()
    harness.check_end()
    assert all(harness.first_valid_cycle[i] - harness.accept_cycle[i] >= 1
               for i in range(base, len(harness.accepted)))


@cocotb.test()
async def acceptance_checks(dut):
    """Mode Off and reserved, page crossing, the bursts that are not checked, Bare and the
    access type and privilege sent to the core."""
    start_clock(dut)
    harness = _harness(dut, delays=((1, 1, 2),))
    await harness.reset()
    cases = [
        (Config(MODE_OFF), Request(1, 0x1000)),
        (Config(MODE_RESERVED, 1, 1), Request(2, 0x2000)),
        (Config(MODE_SV39), Request(3, 0xFF8, len=1, size=3)),  # last byte 0x1007
        (Config(MODE_SV39), Request(4, 0xFF8, len=0, size=3)),
        (Config(MODE_SV39), Request(5, 0xFFF, len=0, size=3)),  # aligned down to 0xFF8
        (Config(MODE_SV39), Request(6, 0x800, len=255, size=3)),  # 2 KiB, last byte 0xFFF
        (Config(MODE_SV39), Request(7, 0x0, len=255, size=4)),  # exactly 4 KiB
        (Config(MODE_SV39), Request(8, 0x10, len=255, size=4)),
        (Config(MODE_SV39), Request(9, 0xFF8, len=15, size=3, burst=BURST_FIXED)),
        (Config(MODE_SV39), Request(10, 0xFF8, len=15, size=3, burst=BURST_WRAP)),
        (Config(MODE_SV39), Request(11, 0x7FFFFFFFF8, len=1, size=3)),  # top page, wraps
        (Config(MODE_BARE, 1, 1), Request(12, 0x3000, prot=0b100)),
        (Config(MODE_SV39, 1, 0), Request(13, 0x4000, prot=0b100)),
        (Config(MODE_SV39, 0, 1), Request(14, 0x5000, prot=0b011)),
        (Config(MODE_OFF), Request(15, 0xFF8, len=1, size=3)),  # Off wins over crossing
    ]
    # One request at a time, each under its own setting, which changes right after acceptance.
    for config, request in cases:
        harness.config = config
        harness.send(request)
        while request.index < 0:
            await harness.cycle()
        harness.config = Config(MODE_SV39 if config.mode == MODE_OFF else MODE_OFF)
    await harness.run_until_idle()
    harness.check_end()
    expected_causes = {0: CAUSE_DISALLOWED, 1: CAUSE_DISALLOWED, 2: CAUSE_TYPE_DISALLOWED,
                       7: CAUSE_TYPE_DISALLOWED, 10: CAUSE_TYPE_DISALLOWED,
                       14: CAUSE_DISALLOWED}
    recorded = {index: record[0] for index, record in harness.fault_records}
    assert recorded == expected_causes, f"causes {recorded}"


@cocotb.test()
async def core_fault_causes(dut):
    """Page and access faults from the core give the causes of the access type."""
    start_clock(dut)
    harness = _harness(dut, delays=((1, 1, 3),), fault_rate=0.5)
    await harness.reset()
    for index in range(60):
        harness.send(Request(index % 16, (index + 1) << 12, prot=harness.rng.getrandbits(3)))
    await harness.run_until_idle()
    harness.check_end()
    causes = {record[0] for _, record in harness.fault_records}
    expected = {15, 7} if IS_WRITE else {12, 13, 1, 5}
    assert causes == expected, f"causes {causes}"


@cocotb.test()
async def error_waits_for_issued(dut):
    """An error entry is handed off only when every issued transaction has completed, and
    nothing behind it issues before its error response."""
    start_clock(dut)
    harness = _harness(dut, delays=((1, 1, 1),), complete_delay=(30, 40), error_delay=(3, 3))
    await harness.reset()
    for index in range(3):
        harness.send(Request(index, (index + 1) << 12))
    harness.send(Request(3, 0xFF8, len=1))  # crossing
    for index in range(4, 8):
        harness.send(Request(index, (index + 1) << 12))
    await harness.run_until_idle()
    harness.check_end()
    (error_index, handoff), = harness.err_handoffs
    assert error_index == 3
    assert handoff > max(harness.completed[index] for index in range(3))
    assert min(harness.issue_cycle[index] for index in range(4, 8)) > harness.completed[3]


@cocotb.test()
async def drain_with_queued_old(dut):
    """A command done while the output queue holds two older translations under backpressure:
    the older ones issue, newer ones wait until the older ones complete."""
    start_clock(dut)
    for offset in range(8):
        harness = _harness(dut, seed=offset, delays=((1, 1, 1),), complete_delay=(5, 12))
        await harness.reset()
        stall_until = 12 + offset
        harness.ready_script = lambda cycle, until=stall_until: cycle >= until
        for index in range(8):
            harness.send(Request(index, (index + 1) << 12))
        harness.plan_command(3 + offset, 5 + offset)
        await harness.run_until_idle()
        harness.check_end()
        done = harness.drain_starts[0]
        old = [i for i, taken in harness.take_cycle.items() if taken <= done]
        new = [i for i, taken in harness.take_cycle.items() if taken > done]
        assert old and harness.drain_ends, "no older transaction or no drain end"
        last_old = max(harness.completed[i] for i in old)
        for index in new:
            assert harness.issue_cycle[index] > last_old, f"offset {offset}: {index} early"
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)


@cocotb.test()
async def drain_take_in_every_cycle(dut):
    """A take in the cycle of D and in each cycle around it, with downstream ready low and the
    fence accepted one to four cycles before D, so the older side includes exactly what was
    taken up to D."""
    start_clock(dut)
    for gap, offset in [(gap, offset) for gap in (1, 4) for offset in range(-2, 5)]:
        harness = _harness(dut, seed=20 + offset, delays=((1, 1, 1),), complete_delay=(2, 9))
        await harness.reset()
        harness.ready_script = lambda cycle: cycle >= 16 or cycle < 6
        for index in range(10):
            harness.send(Request(index, (index + 1) << 12))
        harness.plan_command(6 + offset - gap, 6 + offset)
        await harness.run_until_idle()
        harness.check_end()
        assert harness.drain_ends, "drain never ended"
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)


@cocotb.test()
async def command_during_hold(dut):
    """A second command done while the first one's older transactions are still open, with a
    take into the empty queue in its cycle D. That take is older than the second command, so
    it goes out in the same cycle."""
    start_clock(dut)
    harness = _harness(dut, delays=((1, 1, 1),), complete_delay=(40, 50))
    await harness.reset()
    for index in range(4):
        harness.send(Request(index, (index + 1) << 12))
    await harness.run_cycles(10)
    harness.plan_command(10, 12)
    await harness.run_cycles(14)
    assert not harness.model.queue and harness.model.hold
    harness.plan_command(harness.cycle_count, 25)
    harness.send(Request(9, 0x9000))
    await harness.cycle()
    index = len(harness.accepted) - 1
    assert harness.accept_cycle[index] == 24
    await harness.run_until_idle()
    harness.check_end()
    assert harness.take_cycle[index] == 25 and harness.issue_cycle[index] == 25
    assert len(harness.drain_starts) == 2


@cocotb.test()
async def open_limit(dut):
    """The channel holds at most MAX_OPEN transactions, and AxREADY stays low at the limit
    until one completes."""
    start_clock(dut)
    harness = _harness(dut, delays=((1, 1, 1),), complete_delay=(60, 60))
    await harness.reset()
    for index in range(MAX_OPEN + 4):
        harness.send(Request(index % 16, (index + 1) << 12))
    await harness.run_until_idle()
    harness.check_end()
    assert harness.max_open == MAX_OPEN
    first_complete = min(harness.completed.values())
    assert harness.accept_cycle[MAX_OPEN] > first_complete


# RANDOM TESTS
async def random_run(dut, seed, cycles, **kwargs):
    rates = kwargs.pop("rates", {})
    harness = _harness(dut, seed=seed, **kwargs)
    harness.command_rate = rates.get("command", 0.01)
    harness.overlap_rate = rates.get("overlap", 0.05)
    config_rate = rates.get("config", 0.02)
    closed_rate = rates.get("closed", 0.0)
    rng = harness.rng
    modes = [MODE_SV39] * 6 + [MODE_BARE, MODE_OFF, MODE_RESERVED]

    def config_script(cycle):
        if rng.random() < config_rate:
            return Config(rng.choice(modes), rng.getrandbits(1), rng.getrandbits(1))
        return None

    closed_until = [0]

    def closed_script(cycle):
        if cycle >= closed_until[0] and rng.random() < closed_rate:
            closed_until[0] = cycle + rng.randint(1, 20)
        return cycle < closed_until[0]

    harness.config_script = config_script
    harness.closed_script = closed_script
    await harness.reset()
    for _ in range(cycles // 2):
        harness.send(harness.random_request())
    await harness.run_cycles(cycles)
    harness.command_rate = 0.0
    harness.config_script = None
    harness.closed_script = None
    await harness.run_until_idle()
    harness.check_end()
    return harness


@cocotb.test()
async def random_traffic(dut):
    """Fixed seeds over mixes of downstream backpressure, core delays, faults and commands."""
    start_clock(dut)
    mixes = [
        dict(ready_rate=1.0, gap_rate=0.0, fault_rate=0.02),
        dict(ready_rate=0.5, gap_rate=0.3, fault_rate=0.05, core_stall=0.1),
        dict(ready_rate=0.2, gap_rate=0.0, fault_rate=0.05, complete_delay=(1, 60),
             rates=dict(command=0.03, closed=0.01)),
        dict(ready_rate=0.8, gap_rate=0.5, fault_rate=0.1, error_delay=(1, 20),
             delays=((3, 1, 1), (2, 3, 3), (1, 20, 70)), rates=dict(command=0.02, overlap=0.3)),
    ]
    totals = dict(issued=0, errors=0, drains=0, hold_takes=0, max_open=0)
    for seed, mix in enumerate(mixes):
        harness = await random_run(dut, seed + 100, 1500, **mix)
        totals["issued"] += len(harness.issue_cycle)
        totals["errors"] += len(harness.err_handoffs)
        totals["drains"] += len(harness.drain_ends)
        totals["hold_takes"] += harness.hold_takes
        totals["max_open"] = max(totals["max_open"], harness.max_open)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
    dut._log.info("random totals %s", totals)
    assert totals["issued"] > 1000 and totals["errors"] > 20
    assert totals["drains"] > 10 and totals["hold_takes"] > 10


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with transactions at every stage, then a request in the first cycle after it."""
    start_clock(dut)
    harness = _harness(dut, seed=7, ready_rate=0.3, fault_rate=0.05)
    await harness.reset()
    harness.command_rate = 0.02
    for _ in range(200):
        harness.send(harness.random_request())
    for round_index in range(3):
        await harness.run_cycles(150 + 37 * round_index)
        dropped = harness.pending
        harness.pending = []
        await harness.apply_reset(2 + round_index)
        # In odd rounds the core is ready at once, so the first request is taken in the first
        # cycle after reset.
        harness.core.ready_q = round_index % 2 == 1
        harness.pending = dropped
        harness.current = harness.pending.pop(0)
        await harness.cycle()
        assert harness.accepted[-1].index == len(harness.accepted) - 1
        if round_index % 2 == 1:
            assert harness.accept_cycle[-1] == harness.cycle_count - 1
    harness.command_rate = 0.0
    await harness.run_until_idle()
    harness.check_end()
