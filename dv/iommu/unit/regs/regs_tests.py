import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge

from regs_model import (CMD, CMD_PSCID, CMD_VADDR_HI, CMD_VADDR_LO, DEV_CTX_HI, DEV_CTX_LO,
                        DEV_MODE, FAULT_QUEUE_DEPTH, FQ_HEAD_ADDR_HI, FQ_HEAD_ADDR_LO,
                        FQ_HEAD_INFO, FQ_POP, FQ_STATUS, IRQ_ENABLE, IRQ_STATUS, MODE_BARE,
                        MODE_RESERVED, MODE_SV39, NUM_CHANNELS, NUM_DEVICES, STATUS, Inputs,
                        Record, RegsModel, dev_register)

SEED = int(os.environ.get("BG_SEED", "4242"))
CLOCK_PERIOD_NS = 3
ALL_CHANNELS = (1 << NUM_CHANNELS) - 1

LISTED = [STATUS, IRQ_ENABLE, IRQ_STATUS, CMD_VADDR_LO, CMD_VADDR_HI, CMD_PSCID, CMD, FQ_STATUS,
          FQ_HEAD_INFO, FQ_HEAD_ADDR_LO, FQ_HEAD_ADDR_HI, FQ_POP] + [
              dev_register(device, offset) for device in range(NUM_DEVICES)
              for offset in (DEV_MODE, DEV_CTX_LO, DEV_CTX_HI)]
UNLISTED = [0x00C, 0x034, 0x038, 0x03C, 0x04C, 0x05C, 0x060, 0x070, 0x100, 0x7FC, 0xFFC]


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Harness:
    """Drives every input of bg_iommu_regs_tb once per cycle and compares every output with
    the register-map model at the falling edge."""

    def __init__(self, dut, seed=SEED):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RegsModel()
        self.cycle = 0
        self.errors = []
        self.in_reset = True
        self.reset_cycles = 0

        # APB requester
        self.apb_queue = []  # (write, addr, data, future list)
        self.apb_current = None
        self.apb_phase = "idle"
        self.apb_gap = 0.0  # chance of an idle cycle between transfers
        self.closed = 0
        self.closed_chance = 0.0

        # Other units
        self.dev_busy_random = False
        self.fault_chance = 0.0
        self.fault_next = [None] * NUM_CHANNELS  # one cycle of records from a test
        self.ready_chance = 1.0
        self.done_delay = (1, 6)
        self.done_at = None
        self.old_zero_chance = 1.0
        self.old_zero_hold = 0  # cycles left with every old_zero low
        self.hold_after_drain = 0  # old_zero_hold loaded by each drain start
        self.tick = Event()  # set once the loop has finished a cycle

        # Records of what happened
        self.fence_accepts = []  # (cycle, operands)
        self.drain_starts = []
        self.done_cycles = []
        self.starts = []
        self.dropped_seen = 0

    # SETUP
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        self.reset_cycles = 3
        cocotb.start_soon(self._loop())
        await self.cycles(5)

    async def cycles(self, count):
        for _ in range(count):
            await self.tick.wait()

    def reset(self, cycles=3):
        """Hold rst_n low for this many cycles, starting with the next one."""
        self.reset_cycles = cycles

    def check(self):
        assert not self.errors, "\n".join(self.errors[:10])

    # APB TRANSFERS
    async def _transfer(self, write, addr, data=0):
        result = []
        self.apb_queue.append((write, addr, data, result))
        while not result:
            await self.tick.wait()
        return result[0]

    async def write(self, addr, data):
        await self._transfer(1, addr, data)

    async def read(self, addr):
        return await self._transfer(0, addr)

    def queue_write(self, addr, data):
        """Queue a write without waiting; the list fills when it completes."""
        result = []
        self.apb_queue.append((1, addr, data, result))
        return result

    # ONE CYCLE
    def _choose_inputs(self):
        rng = self.rng
        inputs = Inputs()
        if self.reset_cycles:
            self.reset_cycles -= 1
            self.in_reset = True
            self.apb_phase = "idle"
            if self.apb_current is not None:
                self.apb_current[3].append(None)
                self.apb_current = None
            self.done_at = None
            self.fault_next = [None] * NUM_CHANNELS
            return 0, inputs
        self.in_reset = False

        if self.closed_chance:
            self.closed = int(rng.random() < self.closed_chance)
        inputs.closed = self.closed

        # APB
        if self.apb_phase == "idle" and self.apb_queue and rng.random() >= self.apb_gap:
            self.apb_current = self.apb_queue.pop(0)
            self.apb_phase = "setup"
        elif self.apb_phase == "setup":
            self.apb_phase = "access"
        if self.apb_current is not None:
            write, addr, data, _ = self.apb_current
            inputs.psel = 1
            inputs.penable = int(self.apb_phase == "access")
            inputs.pwrite = write
            inputs.paddr = addr
            inputs.pwdata = data if write else rng.getrandbits(32)

        inputs.dev_busy = rng.getrandbits(2) if self.dev_busy_random else 0

        # Fault records
        for channel in range(NUM_CHANNELS):
            record = self.fault_next[channel]
            if record is None and self.fault_chance and rng.random() < self.fault_chance:
                record = random_record(rng, channel)
            if record is not None:
                inputs.fault_valid[channel] = 1
                inputs.fault_record[channel] = record
        self.fault_next = [None] * NUM_CHANNELS

        # Core fence port and drain counts
        inputs.fence_ready = int(rng.random() < self.ready_chance)
        inputs.fence_done = int(self.done_at == self.cycle)
        if self.old_zero_hold:
            self.old_zero_hold -= 1
            inputs.old_zero = 0
        else:
            inputs.old_zero = sum(1 << channel for channel in range(NUM_CHANNELS)
                                  if rng.random() < self.old_zero_chance)
        return 1, inputs

    def _drive(self, rst_n, inputs):
        dut = self.dut
        dut.rst_n.value = rst_n
        dut.psel.value = inputs.psel
        dut.penable.value = inputs.penable
        dut.pwrite.value = inputs.pwrite
        dut.paddr.value = inputs.paddr
        dut.pwdata.value = inputs.pwdata
        dut.pstrb.value = self.rng.getrandbits(4)
        dut.pprot.value = self.rng.getrandbits(3)
        dut.closed.value = inputs.closed
        dut.dev_busy.value = inputs.dev_busy
        dut.fault_valid.value = sum(valid << channel
                                    for channel, valid in enumerate(inputs.fault_valid))
        packed = 0
        for channel, record in enumerate(inputs.fault_record):
            word = record.pack() if record is not None else self.rng.getrandbits(61)
            packed |= word << (64 * channel)
        dut.fault_record.value = pack_records(packed)
        dut.fence_ready.value = inputs.fence_ready
        dut.fence_done.value = inputs.fence_done
        dut.drain_old_zero.value = inputs.old_zero

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def _expect(self, name, seen, expected):
        if seen != expected:
            self._error(f"{name} is {seen:#x}, expected {expected:#x}")

    def _compare(self, inputs):
        dut = self.dut
        model = self.model
        self._expect("pready", int(dut.pready.value), int(not inputs.closed))
        self._expect("pslverr", int(dut.pslverr.value), 0)
        if inputs.psel and inputs.penable and not inputs.pwrite:
            self._expect(f"prdata at {inputs.paddr:#05x}", int(dut.prdata.value), model.prdata)
        self._expect("irq", int(dut.irq.value), model.irq)

        config = int(dut.dev_config.value)
        satp = int(dut.dev_satp.value)
        for device in range(NUM_DEVICES):
            bits = field(config, 4 * device, 4)
            expected = model.dev_config(device)
            self._expect(f"dev_config[{device}].mode", field(bits, 2, 2), expected["mode"])
            self._expect(f"dev_config[{device}].priv_s", field(bits, 1, 1), expected["priv_s"])
            self._expect(f"dev_config[{device}].sum", field(bits, 0, 1), expected["sum"])
            self._expect(f"dev_satp[{device}]", field(satp, 64 * device, 64),
                         model.dev_satp(device))

        start = model.command_start(inputs)
        self._expect("cmd_start", int(dut.cmd_start.value), int(start is not None))
        if start is not None:
            seen = (int(dut.cmd_use_vaddr.value), int(dut.cmd_vaddr.value),
                    int(dut.cmd_use_pscid.value), int(dut.cmd_pscid.value))
            if seen != start:
                self._error(f"command operands {seen}, expected {start}")
            self.starts.append(self.cycle)

        fence_valid = int(dut.fence_valid.value)
        self._expect("fence_valid", fence_valid, int(model.state == 1))
        if fence_valid:
            seen = (int(dut.fence_use_vaddr.value), int(dut.fence_vaddr.value),
                    int(dut.fence_use_asid.value), int(dut.fence_asid.value))
            if seen != model.operands:
                self._error(f"fence operands {seen}, expected {model.operands}")
        self._expect("drain_start", int(dut.drain_start.value),
                     ALL_CHANNELS if model.drain_start(inputs) else 0)
        self._expect("cmd_busy", int(dut.cmd_busy.value), model.busy)
        self._expect("cmd_done", int(dut.cmd_done.value), model.done)

        self._expect("fq_count", int(dut.fq_count.value), len(model.queue))
        self._expect("fq_head_valid", int(dut.fq_head_valid.value), int(len(model.queue) > 0))
        self._expect("fq_overflow", int(dut.fq_overflow.value), model.overflow)
        if model.queue:
            self._expect("fq_head", int(dut.fq_head.value), model.queue[0].pack())

    def _react(self, inputs):
        """Requester and core responses to what was seen in this cycle."""
        dut = self.dut
        if self.apb_phase == "access" and not inputs.closed:
            write, addr, data, result = self.apb_current
            result.append(None if write else int(dut.prdata.value))
            self.apb_current = None
            self.apb_phase = "idle"
        if int(dut.fence_valid.value) and inputs.fence_ready:
            operands = (int(dut.fence_use_vaddr.value), int(dut.fence_vaddr.value),
                        int(dut.fence_use_asid.value), int(dut.fence_asid.value))
            self.fence_accepts.append((self.cycle, operands))
            self.done_at = self.cycle + self.rng.randint(*self.done_delay)
        if int(dut.drain_start.value):
            self.drain_starts.append(self.cycle)
            self.old_zero_hold = self.hold_after_drain
        if int(dut.cmd_done.value):
            self.done_cycles.append(self.cycle)

    async def _loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            rst_n, inputs = self._choose_inputs()
            self._drive(rst_n, inputs)
            await FallingEdge(self.dut.clk)
            if rst_n:
                self._compare(inputs)
                self._react(inputs)
                self.model.step(inputs)
            else:
                self.model.reset()
            tick = self.tick
            self.tick = Event()
            tick.set()


def pack_records(packed):
    """Records sit in 64-bit slots in Python and in 61-bit slots on the port."""
    result = 0
    for channel in range(NUM_CHANNELS):
        result |= field(packed, 64 * channel, 61) << (61 * channel)
    return result


def random_record(rng, channel):
    causes = [1, 5, 7, 12, 13, 15, 256, 260]
    return Record(cause=rng.choice(causes), device=channel // 2, write=channel % 2,
                  axi_id=rng.getrandbits(4), addr=rng.getrandbits(39))


async def new_harness(dut, seed_offset=0):
    harness = Harness(dut, SEED + seed_offset)
    await harness.start()
    return harness


# REGISTERS
@cocotb.test()
async def reset_values(dut):
    """Every listed register reads 0 after reset, and so does every unlisted offset."""
    h = await new_harness(dut, 1)
    for addr in LISTED + UNLISTED:
        value = await h.read(addr)
        assert value == 0, f"{addr:#05x} reads {value:#x} after reset"
    assert int(dut.dev_config.value) == 0 and int(dut.dev_satp.value) == 0
    assert int(dut.irq.value) == 0
    h.check()


@cocotb.test()
async def read_write(dut):
    """Read/write fields keep exactly their bits, read-only and unlisted offsets ignore writes."""
    h = await new_harness(dut, 2)
    rng = h.rng
    writable = {IRQ_ENABLE: 0x7, CMD_VADDR_LO: 0xFFFF_FFFF, CMD_VADDR_HI: 0x7F,
                CMD_PSCID: 0xFFFF, dev_register(0, DEV_MODE): 0x33,
                dev_register(1, DEV_MODE): 0x33}
    for _ in range(6):
        for addr, mask in writable.items():
            data = rng.getrandbits(32)
            await h.write(addr, data)
            value = await h.read(addr)
            assert value == data & mask, f"{addr:#05x}: wrote {data:#x}, read {value:#x}"
    for addr in [FQ_HEAD_INFO, FQ_HEAD_ADDR_LO, FQ_HEAD_ADDR_HI] + UNLISTED:
        await h.write(addr, 0xFFFF_FFFF)
        assert await h.read(addr) == 0
    assert await h.read(CMD) == 0

    # Every mode value, with the reserved one handed on as Off
    for mode in (MODE_BARE, MODE_SV39, MODE_RESERVED, 0):
        for device in range(NUM_DEVICES):
            await h.write(dev_register(device, DEV_MODE), mode | 0x30)
            await h.cycles(1)
            bits = field(int(dut.dev_config.value), 4 * device, 4)
            expected_mode = 0 if mode == MODE_RESERVED else mode
            assert field(bits, 2, 2) == expected_mode
            assert field(bits, 0, 2) == 0b11
    h.check()


@cocotb.test()
async def context_shadow(dut):
    """The low word waits in a shadow and the whole context changes on the high write."""
    h = await new_harness(dut, 3)
    rng = h.rng

    async def expect_context(device, context):
        await h.cycles(1)
        satp = field(int(dut.dev_satp.value), 64 * device, 64)
        assert satp == (8 << 60) | (context & ((1 << 60) - 1)), f"satp {satp:#x}"
        assert await h.read(dev_register(device, DEV_CTX_LO)) == context & 0xFFFF_FFFF
        assert await h.read(dev_register(device, DEV_CTX_HI)) == context >> 32

    for device in range(NUM_DEVICES):
        await h.write(dev_register(device, DEV_MODE), MODE_SV39)
        context = 0
        shadow = 0
        for order in ("low then high", "high then low", "high only", "low twice then high"):
            low = rng.getrandbits(32)
            high = rng.getrandbits(32)
            if order == "low then high":
                await h.write(dev_register(device, DEV_CTX_LO), low)
                shadow = low
                await expect_context(device, context)
                await h.write(dev_register(device, DEV_CTX_HI), high)
                context = (high << 32) | shadow
            elif order == "high then low":
                await h.write(dev_register(device, DEV_CTX_HI), high)
                context = (high << 32) | shadow
                await expect_context(device, context)
                await h.write(dev_register(device, DEV_CTX_LO), low)
                shadow = low
            elif order == "high only":
                await h.write(dev_register(device, DEV_CTX_HI), high)
                context = (high << 32) | shadow
            else:
                await h.write(dev_register(device, DEV_CTX_LO), rng.getrandbits(32))
                await h.write(dev_register(device, DEV_CTX_LO), low)
                shadow = low
                await h.write(dev_register(device, DEV_CTX_HI), high)
                context = (high << 32) | shadow
            await expect_context(device, context)
        await h.write(dev_register(device, DEV_MODE), MODE_BARE)
        await h.cycles(1)
        satp = field(int(dut.dev_satp.value), 64 * device, 64)
        assert satp == context & ((1 << 60) - 1), "MODE must be 0 outside Sv39"
    h.check()


# COMMANDS
async def run_command(h, use_vaddr, use_pscid, vaddr, pscid):
    await h.write(CMD_VADDR_LO, vaddr & 0xFFFF_FFFF)
    await h.write(CMD_VADDR_HI, vaddr >> 32)
    await h.write(CMD_PSCID, pscid)
    before = len(h.done_cycles)
    await h.write(CMD, use_vaddr | (use_pscid << 1))
    status = await h.read(STATUS)
    assert status & 1, "CMD_BUSY clear after a command write"
    while len(h.done_cycles) == before:
        await h.cycles(1)
    status = await h.read(STATUS)
    assert not status & 1, "CMD_BUSY still set after done"


@cocotb.test()
async def command_sequence(dut):
    """Fence handshake with random ready delays, core done, drain wait, done and CMD_DONE."""
    h = await new_harness(dut, 4)
    rng = h.rng
    h.ready_chance = 0.3
    h.old_zero_chance = 0.7
    await h.write(IRQ_ENABLE, 0b100)
    for number in range(12):
        use_vaddr = number & 1
        use_pscid = (number >> 1) & 1
        vaddr = rng.getrandbits(39)
        pscid = rng.getrandbits(16)
        await run_command(h, use_vaddr, use_pscid, vaddr, pscid)
        cycle, operands = h.fence_accepts[-1]
        assert operands == (use_vaddr, vaddr, use_pscid, pscid)
        assert h.drain_starts[-1] > cycle
        assert h.done_cycles[-1] > h.drain_starts[-1] + 1
        assert await h.read(IRQ_STATUS) & 0b100
        assert int(dut.irq.value) == 1
        await h.write(IRQ_STATUS, 0b100)
        await h.cycles(2)
        assert int(dut.irq.value) == 0
    assert len(h.fence_accepts) == 12
    h.check()


@cocotb.test()
async def command_drain_wait(dut):
    """Completion waits for every old_zero from the cycle after the core's done, and old_zero
    in the cycle of done is not looked at."""
    h = await new_harness(dut, 5)
    for hold in (0, 1, 3, 9):
        h.hold_after_drain = hold
        before = len(h.done_cycles)
        await h.write(CMD, 0)
        while len(h.done_cycles) == before:
            await h.cycles(1)
        drain_cycle = h.drain_starts[-1]
        assert h.done_cycles[-1] == drain_cycle + hold + 2, \
            f"hold {hold}: drain {drain_cycle}, done {h.done_cycles[-1]}"
    h.check()


@cocotb.test()
async def command_while_busy(dut):
    """A command written while busy is ignored and sets CMD_ERROR until it is cleared."""
    h = await new_harness(dut, 6)
    h.ready_chance = 0.0
    await h.write(CMD, 3)
    await h.write(CMD, 0)
    await h.write(CMD, 1)
    status = await h.read(STATUS)
    assert status & 0b11 == 0b11
    h.ready_chance = 0.5
    while int(dut.cmd_busy.value):
        await h.cycles(1)
    assert len(h.fence_accepts) == 1 and h.fence_accepts[0][1][0] == 1
    assert await h.read(STATUS) & 0b10, "CMD_ERROR lost at completion"
    await h.write(STATUS, 0b1111)  # read-only bits ignore the write
    assert await h.read(STATUS) == 0
    # The next command can be written in the cycle done is high.
    h.ready_chance = 1.0
    h.done_delay = (2, 2)
    before = len(h.done_cycles)
    await h.write(CMD, 0)
    while len(h.done_cycles) == before:
        await h.cycles(1)
    assert int(dut.cmd_busy.value) == 0
    assert len(h.starts) == 2
    h.check()


@cocotb.test()
async def command_back_to_back(dut):
    """A command write in the cycle of done starts the next command."""
    h = await new_harness(dut, 7)
    h.done_delay = (1, 4)
    h.ready_chance = 0.5
    await h.write(CMD, 0)
    while not int(dut.cmd_busy.value):
        await h.cycles(1)
    # Writes back to back: with random delays some access phase meets the done cycle.
    for _ in range(40):
        h.queue_write(CMD, 1)
    while h.apb_queue or h.apb_current is not None:
        await h.cycles(1)
    await h.cycles(20)
    back_to_back = [cycle for cycle in h.starts if cycle in h.done_cycles]
    assert back_to_back, f"no start in a done cycle: starts {h.starts}, done {h.done_cycles}"
    assert await h.read(STATUS) & 0b10
    h.check()


# FAULT QUEUE
async def push(h, records):
    """Drive up to one record per channel in the next cycle."""
    h.fault_next = list(records)
    await h.cycles(1)


@cocotb.test()
async def fault_queue_fill_and_overflow(dut):
    """Eight records fit, the ninth is dropped and sets the overflow flag until it is cleared."""
    h = await new_harness(dut, 8)
    rng = h.rng
    pushed = []
    for number in range(10):
        channel = number % NUM_CHANNELS
        record = random_record(rng, channel)
        slots = [None] * NUM_CHANNELS
        slots[channel] = record
        await push(h, slots)
        pushed.append(record)
    await h.cycles(1)
    status = await h.read(FQ_STATUS)
    assert status == FAULT_QUEUE_DEPTH | 0x100, f"FQ_STATUS {status:#x}"
    assert await h.read(IRQ_STATUS) == 0b011
    await h.write(FQ_STATUS, 0x100)
    assert await h.read(FQ_STATUS) == FAULT_QUEUE_DEPTH
    await h.write(IRQ_STATUS, 0b010)
    for record in pushed[:FAULT_QUEUE_DEPTH]:
        info = await h.read(FQ_HEAD_INFO)
        assert info == record.cause | (record.device << 16) | (record.write << 17) | \
            (record.axi_id << 24), f"head info {info:#x} for {record}"
        assert await h.read(FQ_HEAD_ADDR_LO) == record.addr & 0xFFFF_FFFF
        assert await h.read(FQ_HEAD_ADDR_HI) == record.addr >> 32
        await h.write(FQ_POP, 0)
    assert await h.read(FQ_STATUS) == 0
    assert await h.read(FQ_HEAD_INFO) == 0
    await h.write(FQ_POP, 0xFFFF_FFFF)  # empty: no effect
    assert await h.read(FQ_STATUS) == 0
    # Overflow cleared through IRQ_STATUS
    for _ in range(3):
        await push(h, [random_record(rng, channel) for channel in range(NUM_CHANNELS)])
    assert await h.read(FQ_STATUS) == FAULT_QUEUE_DEPTH | 0x100
    await h.write(IRQ_STATUS, 0b010)
    assert await h.read(FQ_STATUS) == FAULT_QUEUE_DEPTH
    h.check()


@cocotb.test()
async def fault_queue_four_in_one_cycle(dut):
    """Four records in one cycle are stored in channel order, and a full queue keeps the
    earlier channels of a cycle."""
    h = await new_harness(dut, 9)
    rng = h.rng
    records = [random_record(rng, channel) for channel in range(NUM_CHANNELS)]
    await push(h, records)
    await h.cycles(1)
    assert await h.read(FQ_STATUS) == 4
    for record in records:
        assert await h.read(FQ_HEAD_ADDR_LO) == record.addr & 0xFFFF_FFFF
        await h.write(FQ_POP, 0)
    # Six queued, then four arrive: channels 0 and 1 are kept, 2 and 3 dropped.
    for _ in range(3):
        await push(h, [random_record(rng, 0), None, random_record(rng, 2), None])
    late = [random_record(rng, channel) for channel in range(NUM_CHANNELS)]
    await push(h, late)
    await h.cycles(1)
    assert await h.read(FQ_STATUS) == FAULT_QUEUE_DEPTH | 0x100
    for _ in range(6):
        await h.write(FQ_POP, 0)
    for record in late[:2]:
        assert await h.read(FQ_HEAD_INFO) == record.info()
        await h.write(FQ_POP, 0)
    assert await h.read(FQ_STATUS) == 0x100
    h.check()


@cocotb.test()
async def fault_queue_pop_with_arrivals(dut):
    """A pop in the cycle of arrivals makes room first, so a full queue takes one record."""
    h = await new_harness(dut, 10)
    rng = h.rng
    for _ in range(2):
        await push(h, [random_record(rng, channel) for channel in range(NUM_CHANNELS)])
    await h.cycles(1)
    assert int(dut.fq_count.value) == FAULT_QUEUE_DEPTH
    # Time the arrivals to the access phase of the pop.
    result = h.queue_write(FQ_POP, 0)
    while h.apb_phase != "setup":
        await h.cycles(1)
    await push(h, [random_record(rng, channel) for channel in range(NUM_CHANNELS)])
    assert result, "pop did not complete in its access cycle"
    await h.cycles(1)
    assert int(dut.fq_count.value) == FAULT_QUEUE_DEPTH
    assert int(dut.fq_overflow.value) == 1
    h.check()


# INTERRUPT
@cocotb.test()
async def interrupt(dut):
    """irq follows the enabled status bits one cycle after the status."""
    h = await new_harness(dut, 11)
    rng = h.rng
    await push(h, [random_record(rng, 0), None, None, None])
    await h.cycles(3)
    assert int(dut.irq.value) == 0, "irq without an enable"
    # The enable lands at the end of the access phase and irq follows one cycle later.
    await h.write(IRQ_ENABLE, 0b001)
    await h.cycles(1)
    assert int(dut.irq.value) == 0
    await h.cycles(1)
    assert int(dut.irq.value) == 1
    await h.write(FQ_POP, 0)
    await h.cycles(2)
    assert int(dut.irq.value) == 0
    await h.write(IRQ_ENABLE, 0b010)
    for _ in range(3):
        await push(h, [random_record(rng, channel) for channel in range(NUM_CHANNELS)])
    await h.cycles(2)
    assert int(dut.irq.value) == 1
    await h.write(IRQ_STATUS, 0b111)
    await h.cycles(2)
    assert int(dut.irq.value) == 0
    assert await h.read(IRQ_STATUS) == 0b001
    h.check()


# Q-CHANNEL
@cocotb.test()
async def closed_holds_access(dut):
    """While the ports are closed an access waits with pready low, and a write takes effect
    only when it completes."""
    h = await new_harness(dut, 12)
    h.closed = 1
    result = h.queue_write(CMD_PSCID, 0x1234)
    await h.cycles(8)
    assert not result and int(dut.pready.value) == 0
    h.closed = 0
    await h.cycles(2)
    assert result
    assert await h.read(CMD_PSCID) == 0x1234
    h.check()


# RANDOM TRAFFIC
@cocotb.test()
async def random_traffic(dut):
    """Random register traffic, commands, records and closed cycles against the model."""
    h = await new_harness(dut, 13)
    rng = h.rng
    h.apb_gap = 0.3
    h.closed_chance = 0.15
    h.fault_chance = 0.04
    h.ready_chance = 0.4
    h.old_zero_chance = 0.75
    h.dev_busy_random = True
    addresses = LISTED + UNLISTED[:3]
    for _ in range(1500):
        addr = rng.choice(addresses)
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            if addr == CMD:
                data = rng.getrandbits(2)
            h.queue_write(addr, data)
        else:
            h.apb_queue.append((0, addr, 0, []))
        if len(h.apb_queue) > 4:
            await h.cycles(4)
    while h.apb_queue:
        await h.cycles(1)
    await h.cycles(50)
    assert h.model.commands_started > 5, f"{h.model.commands_started} commands"
    assert h.model.records_dropped > 0
    h.check()


# RESET
@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-command and under records clears everything, and the first access after
    reset is served."""
    h = await new_harness(dut, 14)
    rng = h.rng
    h.ready_chance = 0.3
    h.fault_chance = 0.3
    for round_number in range(4):
        await h.write(IRQ_ENABLE, 0b111)
        await h.write(dev_register(1, DEV_CTX_LO), rng.getrandbits(32))
        await h.write(dev_register(1, DEV_CTX_HI), rng.getrandbits(32))
        await h.write(CMD, 3)
        await h.cycles(rng.randint(0, 6))
        h.reset(2 + round_number)
        status = []
        h.queue_write(CMD_PSCID, 0xBEEF)
        h.apb_queue.append((0, STATUS, 0, status))
        await h.cycles(1)
        h.fault_chance = 0.0
        # The queued transfers start in the first cycle out of reset.
        while not status:
            await h.cycles(1)
        assert status[0] == 0, f"STATUS {status[0]:#x} after reset"
        assert await h.read(CMD_PSCID) == 0xBEEF
        assert await h.read(FQ_STATUS) == 0
        assert await h.read(dev_register(1, DEV_CTX_HI)) == 0
        assert int(dut.fence_valid.value) == 0 and int(dut.irq.value) == 0
        h.fault_chance = 0.3
    h.check()
