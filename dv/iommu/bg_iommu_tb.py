import random
from collections import deque
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.apb import ApbBus, ApbMaster
from cocotbext.axi.axi_channels import (AxiARSource, AxiAWSource, AxiBSink, AxiRSink,
                                        AxiWSource)
from cocotbext.axi.axi_ram import AxiRam
from cocotbext.axi.sparse_memory import SparseMemory
from pyuvm import uvm_env

from bg_iommu_model import model as iommu
from bg_iommu_model.model import FaultRecord, IommuModel
from bg_iommu_model.scoreboard import DmaScoreboard
from bg_iommu_model.tables import TableBuilder
from bg_model.scoreboard import ImageHistory
from bg_top_tb import PageTableRam

NUM_DEVICES = 2
DEVICE_NAMES = ("display", "camera")
PADDR_WIDTH = 56
DATA_BYTES = 8
CLOCK_NS = 10

# PTE reads: ARLEN, ARSIZE, ARBURST, ARLOCK, ARCACHE, ARPROT
PTE_READ_FIELDS = (0, 3, 1, 0, 0b0010, 0b001)

# Physical memory plan of the tests
TABLE_BASE = 0x8000_0000
TABLE_SIZE = 0x0040_0000


def metric(name: str, value):
    line = f"METRIC iommu.{name} {value}"
    print(line, flush=True)
    with open("metrics.txt", "a") as stream:
        stream.write(line + "\n")


def random_pause(rng: random.Random, probability: float):
    while True:
        yield rng.random() < probability


# UPSTREAM MASTER
@dataclass
class Burst:
    """One upstream burst as queued by a test; txn is set when its address is accepted."""
    write: bool
    fields: dict
    data: List[int] = field(default_factory=list)
    strb: List[int] = field(default_factory=list)
    aw_delay: int = 0
    w_delay: int = 0
    txn: Optional[iommu.Transaction] = None

    @property
    def done(self) -> bool:
        return self.txn is not None and self.txn.completed is not None


class DmaMaster:
    """Upstream AXI4 master of one device, on cocotbext-axi's channel sources and sinks.

    Unlike cocotbext-axi's AxiMaster it sends each burst exactly as given, including bursts
    that cross a 4 KiB page, and it can hold a write's AW or W beats back. Several IDs may be
    outstanding. The environment's monitor, not this class, checks the responses.
    """

    def __init__(self, dut, prefix: str, clock, reset, seed: int):
        bus = AxiBus.from_prefix(dut, prefix)
        self.ar = AxiARSource(bus.read.ar, clock, reset, False)
        self.aw = AxiAWSource(bus.write.aw, clock, reset, False)
        self.w = AxiWSource(bus.write.w, clock, reset, False)
        self.r = AxiRSink(bus.read.r, clock, reset, False)
        self.b = AxiBSink(bus.write.b, clock, reset, False)
        self.clock = clock
        self.rng = random.Random(seed)
        self.sent = {False: deque(), True: deque()}    # bursts awaiting address acceptance
        self.writes_aw = deque()
        self.writes_w = deque()
        self.busy = 0
        self.aw_feeding = False
        self.w_feeding = False
        cocotb.start_soon(self.drain(self.r))
        cocotb.start_soon(self.drain(self.b))
        cocotb.start_soon(self.feed_aw())
        cocotb.start_soon(self.feed_w())

    @staticmethod
    async def drain(sink):
        while True:
            await sink.recv()

    def set_backpressure(self, valid_gap: float = 0.0, ready_low: float = 0.0):
        for source in (self.ar, self.aw, self.w):
            source.set_pause_generator(random_pause(self.rng, valid_gap) if valid_gap else None)
            source.pause = False
        for sink in (self.r, self.b):
            sink.set_pause_generator(random_pause(self.rng, ready_low) if ready_low else None)
            sink.pause = False

    @staticmethod
    def fields(addr, length, size, ident, burst, lock, cache, prot, qos) -> dict:
        return {"id": ident, "addr": addr, "len": length, "size": size, "burst": burst,
                "lock": lock, "cache": cache, "prot": prot, "qos": qos}

    def read(self, addr: int, length: int = 0, size: int = 3, ident: int = 0,
             burst: int = iommu.BURST_INCR, lock: int = 0, cache: int = 0b0010,
             prot: int = 0b010, qos: int = 0) -> Burst:
        """Queue one AR; length is AxLEN."""
        item = Burst(False, self.fields(addr, length, size, ident, burst, lock, cache, prot,
                                        qos))
        beat = self.ar._transaction_obj()
        beat.arid, beat.araddr, beat.arlen, beat.arsize = ident, addr, length, size
        beat.arburst, beat.arlock, beat.arcache, beat.arprot, beat.arqos = \
            burst, lock, cache, prot, qos
        self.sent[False].append(item)
        self.ar.send_nowait(beat)
        return item

    def write(self, addr: int, data: Sequence[int], size: int = 3, ident: int = 0,
              burst: int = iommu.BURST_INCR, strb: Optional[Sequence[int]] = None,
              lock: int = 0, cache: int = 0b0010, prot: int = 0b010, qos: int = 0,
              aw_delay: int = 0, w_delay: int = 0) -> Burst:
        """Queue one AW with a W beat per data word. The AW leaves aw_delay cycles and the
        W beats w_delay cycles after the write reaches the head of its own queue, so W can
        run ahead of AW or be held back while AW and W order stay the same."""
        item = Burst(True, self.fields(addr, len(data) - 1, size, ident, burst, lock, cache,
                                       prot, qos),
                     list(data), list(strb) if strb else [0xFF] * len(data), aw_delay, w_delay)
        self.busy += 1
        # An undelayed write with nothing ahead of it goes out now, so its AW can share a
        # cycle with an AR queued at the same time.
        if not self.writes_aw and not self.aw_feeding and not aw_delay:
            self.send_aw(item)
        else:
            self.writes_aw.append(item)
        if not self.writes_w and not self.w_feeding and not w_delay:
            self.send_w(item)
        else:
            self.writes_w.append(item)
        return item

    async def wait_cycles(self, count: int):
        for _ in range(count):
            await RisingEdge(self.clock)

    def send_aw(self, item: Burst):
        fields = item.fields
        beat = self.aw._transaction_obj()
        beat.awid, beat.awaddr, beat.awlen, beat.awsize = \
            fields["id"], fields["addr"], fields["len"], fields["size"]
        beat.awburst, beat.awlock, beat.awcache, beat.awprot, beat.awqos = \
            fields["burst"], fields["lock"], fields["cache"], fields["prot"], fields["qos"]
        self.sent[True].append(item)
        self.aw.send_nowait(beat)

    def send_w(self, item: Burst):
        for index, (data, strb) in enumerate(zip(item.data, item.strb)):
            beat = self.w._transaction_obj()
            beat.wdata, beat.wstrb, beat.wlast = data, strb, int(index == len(item.data) - 1)
            self.w.send_nowait(beat)
        self.busy -= 1

    async def feed_aw(self):
        while True:
            while not self.writes_aw:
                await RisingEdge(self.clock)
            self.aw_feeding = True
            item = self.writes_aw.popleft()
            await self.wait_cycles(item.aw_delay)
            self.send_aw(item)
            self.aw_feeding = False

    async def feed_w(self):
        while True:
            while not self.writes_w:
                await RisingEdge(self.clock)
            self.w_feeding = True
            item = self.writes_w.popleft()
            await self.wait_cycles(item.w_delay)
            self.send_w(item)
            self.w_feeding = False

    def accepted(self, write: bool, txn: iommu.Transaction):
        if self.sent[write]:
            item = self.sent[write].popleft()
            item.txn = txn
            txn.tag = item

    def idle(self) -> bool:
        return (not self.busy and self.ar.idle() and self.aw.idle() and self.w.idle()
                and not self.writes_aw)

    def clear(self):
        self.sent[False].clear()
        self.sent[True].clear()
        self.writes_aw.clear()
        self.writes_w.clear()
        self.busy = 0
        self.aw_feeding = False
        self.w_feeding = False


# DOWNSTREAM MEMORY
class DownstreamRam(AxiRam):
    """AxiRam on one downstream port, with regions that answer SLVERR or DECERR.

    Every downstream port and the PTE port share one SparseMemory, so a DMA access and a
    walk see the same physical memory. With reorder set, read bursts and B responses of
    different IDs are given in random order, every ID in its own order, and with interleave
    set the beats of up to three read bursts of different IDs are mixed, as AXI4 allows.
    """

    def __init__(self, dut, prefix: str, clock, reset, mem, seed: int):
        super().__init__(AxiBus.from_prefix(dut, prefix), clock, reset,
                         reset_active_level=False, mem=mem)
        self.dut = dut
        self.prefix = prefix
        self.rng = random.Random(seed)
        self.error_regions: List[tuple] = []    # (start, end, AxiResp)
        self.pending_write_resp = None
        # Deep address and W queues, so AxREADY falls only when a test asks for it.
        for sink in (self.read_if.ar_channel, self.write_if.aw_channel, self.write_if.w_channel):
            sink.queue_occupancy_limit = 64
        self.reorder = False
        self.interleave = False
        self.reordered = 0
        self.interleaved = 0
        self.read_if._process_read = self.answer_reads
        self.write_if._write = self.checked_write
        self.held_b = []
        self.wrap_b()

    async def answer_reads(self):
        # Replaces AxiRamRead's own loop, which answers strictly in AR order.
        port = self.read_if
        waiting = []
        active = []     # bursts being answered, each a list of beats still to send
        while True:
            while not port.ar_channel.empty():
                waiting.append(port.ar_channel.recv_nowait())
            limit = 3 if self.interleave else 1
            while waiting and len(active) < limit and not (
                    self.reorder and len(waiting) == 1 and not active and
                    self.rng.random() < 0.5):
                busy = {beats[0].rid for beats in active}
                heads = [ar for index, ar in enumerate(waiting)
                         if int(ar.arid) not in busy and
                         all(int(other.arid) != int(ar.arid) for other in waiting[:index])]
                if not heads:
                    break
                ar = self.rng.choice(heads) if self.reorder else heads[0]
                self.reordered += ar is not waiting[0]
                waiting.remove(ar)
                active.append(self.read_beats(ar))
            if not active:
                await RisingEdge(port.clock)
                continue
            beats = self.rng.choice(active) if self.interleave else active[0]
            self.interleaved += self.interleave and beats is not active[0]
            await port.r_channel.send(beats.pop(0))
            if not beats:
                active.remove(beats)

    def read_beats(self, ar) -> list:
        length = int(ar.arlen)
        beats = []
        for index, address in enumerate(burst_addresses(int(ar.araddr), length,
                                                        int(ar.arsize), int(ar.arburst))):
            beat = self.read_if.r_channel._transaction_obj()
            beat.rid = int(ar.arid)
            beat.rlast = int(index == length)
            word = address & ~(DATA_BYTES - 1)
            resp = self.region_resp(word)
            beat.rresp = int(resp) if resp is not None else 0
            beat.rdata = 0 if resp is not None else \
                int.from_bytes(self.read(word % self.size, DATA_BYTES), "little")
            beats.append(beat)
        return beats

    def region_resp(self, address: int):
        for start, end, resp in self.error_regions:
            if start <= address < end:
                return resp
        return None

    async def checked_write(self, address, data):
        resp = self.region_resp(address)
        if resp is not None:
            self.pending_write_resp = resp
            raise IOError("error region")
        self.write(address % self.size, data)

    def wrap_b(self):
        # B responses wait in held_b; with reorder set they leave in random order across IDs.
        channel = self.write_if.b_channel
        original = channel.send

        async def send(beat):
            if self.pending_write_resp is not None:
                beat.bresp = int(self.pending_write_resp)
                self.pending_write_resp = None
            self.held_b.append(beat)

        async def release():
            while True:
                await RisingEdge(self.write_if.clock)
                if not int(self.dut.rst_n.value):
                    self.held_b.clear()
                    continue
                if not self.held_b or (self.reorder and len(self.held_b) == 1 and
                                       self.rng.random() < 0.5):
                    continue
                heads = [beat for index, beat in enumerate(self.held_b)
                         if all(int(other.bid) != int(beat.bid)
                                for other in self.held_b[:index])]
                beat = self.rng.choice(heads) if self.reorder else heads[0]
                self.reordered += beat is not self.held_b[0]
                self.held_b.remove(beat)
                await original(beat)

        channel.send = send
        cocotb.start_soon(release())

    def set_backpressure(self, ready_low: float = 0.0, valid_gap: float = 0.0,
                         aw_waits_for_w: bool = False, reorder: bool = False,
                         interleave: bool = False):
        self.reorder = reorder
        self.interleave = interleave
        for sink in (self.read_if.ar_channel, self.write_if.aw_channel,
                     self.write_if.w_channel):
            sink.set_pause_generator(random_pause(self.rng, ready_low) if ready_low else None)
            sink.pause = False
        for source in (self.read_if.r_channel, self.write_if.b_channel):
            source.set_pause_generator(random_pause(self.rng, valid_gap) if valid_gap else None)
            source.pause = False
        if aw_waits_for_w:
            wvalid = getattr(self.dut, f"{self.prefix}_wvalid")

            def after_wvalid():
                while True:
                    yield not int(wvalid.value)

            self.write_if.aw_channel.set_pause_generator(after_wvalid())

    def hold_address(self, write: bool, hold: bool):
        """Hold AxREADY low on one address channel, or let it go."""
        sink = self.write_if.aw_channel if write else self.read_if.ar_channel
        sink.clear_pause_generator()
        sink.pause = hold


def burst_addresses(addr: int, length: int, size: int, burst: int) -> List[int]:
    """Byte address of every beat of an AXI burst."""
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == iommu.BURST_FIXED:
        return [addr] * (length + 1)
    if burst == iommu.BURST_WRAP:
        span = step * (length + 1)
        low = addr // span * span
        return [low + (aligned - low + step * beat) % span for beat in range(length + 1)]
    return [addr] + [aligned + step * beat for beat in range(1, length + 1)]


# SIGNAL ACCESS
class Port:
    def __init__(self, dut, prefix: str):
        self.dut = dut
        self.prefix = prefix
        self.handles: Dict[str, object] = {}

    def __getitem__(self, name: str) -> int:
        handle = self.handles.get(name)
        if handle is None:
            handle = getattr(self.dut, f"{self.prefix}_{name}")
            self.handles[name] = handle
        return int(handle.value)


ADDRESS_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")


def address_fields(port: Port, kind: str) -> dict:
    return {name: port[kind + name] for name in ADDRESS_FIELDS}


def address_payload(port: Port, kind: str) -> tuple:
    return (port[kind + "addr"],) + tuple(port[kind + name] for name in ADDRESS_FIELDS
                                          if name != "addr")


# ENVIRONMENT
class IommuEnv(uvm_env):
    """Clock, reset, agents, memories, model and scoreboard of bg_iommu_top.

    Usage from a pyuvm test:

        env = IommuEnv("env", self)                 # in build_phase
        tables = env.tables                         # TableBuilder at TABLE_BASE
        context = tables.context(pscid=1)
        tables.map(1, vaddr, paddr)                 # before start, or write_pte later
        await env.start(pte_latency=(20, 20))       # loads tables, resets, runs the monitor
        await env.program_device(0, iommu.MODE_SV39, context)
        burst = env.masters[0].read(vaddr, length=3, ident=2)
        env.masters[1].write(vaddr, [1, 2, 3], ident=1)
        await env.wait_idle(5000)
        records, overflow = await env.read_fault_queue()
        await env.command(use_vaddr=True, vaddr=vaddr)
        env.finish()                                # raises with every error found

    masters[d] drives s{d}_axi, rams[d] answers m{d}_axi, pte_memory answers pte_axi, and
    all three share memory. apb is cocotbext-axi's ApbMaster; write_register and
    read_register wrap it. set_backpressure puts random valid gaps and ready-low cycles on
    every channel. The monitor runs every cycle, feeds the scoreboard and keeps cycle counts
    in env.cycle; hooks in env.monitors are called as hook(env, cycle) after it.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.cycle = 0
        self.in_reset = True
        self.reset_window = (0, 0)
        self.reset_ends: List[int] = []
        self.memory = SparseMemory(2 ** PADDR_WIDTH)
        self.history = ImageHistory({})
        self.model = IommuModel(self.history)
        self.scoreboard = DmaScoreboard(self.model, log=self.logger)
        self.tables = TableBuilder(TABLE_BASE, TABLE_SIZE)
        self.monitors = []
        self.reset_output_errors = 0
        self.irq_seen: List[int] = []
        self.pte_reads: List[tuple] = []    # (cycle, ARID, address) of every PTE read
        self.pte_open = set()
        self.pte_field_errors = 0
        self.apb_setup = 0
        self.seed = 0

    # SET-UP
    async def start(self, pte_latency=(20, 20), seed: int = 0, reset_cycles: int = 5):
        dut = self.dut
        self.seed = seed
        clock, reset = dut.clk, dut.rst_n
        dut.rst_n.value = 0
        dut.qreq_n.value = 1
        dut.clk.value = 0
        self.masters = [DmaMaster(dut, f"s{d}_axi", clock, reset, seed * 8 + d)
                        for d in range(NUM_DEVICES)]
        self.rams = [DownstreamRam(dut, f"m{d}_axi", clock, reset, self.memory, seed * 8 + 2 + d)
                     for d in range(NUM_DEVICES)]
        self.pte_memory = PageTableRam(dut, clock, reset, seed=seed * 8 + 4, prefix="pte_axi",
                                       mem=self.memory)
        self.pte_memory.set_latency(*pte_latency)
        self.model.walk_window = 3 * (pte_latency[1] + 10)
        self.apb = ApbMaster(ApbBus.from_entity(dut), clock, reset, reset_active_level=False)
        self.load_tables()
        self.ports = {name: Port(dut, name) for name in
                      ("s0_axi", "s1_axi", "m0_axi", "m1_axi", "pte_axi")}
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        self.reset_window = (1, 1 + reset_cycles)
        cocotb.start_soon(self.monitor())
        while self.in_reset:
            await RisingEdge(dut.clk)

    def load_tables(self, words: Optional[Dict[int, int]] = None):
        """Put page-table words into memory and into the image the model reads."""
        words = self.tables.words if words is None else words
        for address, value in words.items():
            self.memory[address:address + 8] = value.to_bytes(8, "little")
            self.history.base[address & ~0x7] = value

    def write_pte(self, address: int, value: int):
        """Change a PTE now."""
        self.memory[address:address + 8] = value.to_bytes(8, "little")
        self.history.write(self.cycle, address, value)

    def pte_error(self, address: int):
        """Answer every later read of this PTE with SLVERR, in memory and in the model."""
        self.pte_memory.error_words.add(address & ~0x7)
        self.history.error_words.add(address & ~0x7)

    def fill(self, paddr: int, data: bytes):
        self.memory[paddr:paddr + len(data)] = data

    def peek(self, paddr: int, length: int) -> bytes:
        return bytes(self.memory[paddr:paddr + length])

    def set_backpressure(self, up_valid_gap=0.0, up_ready_low=0.0, down_ready_low=0.0,
                         down_valid_gap=0.0, aw_waits_for_w=False, pte_ready_low=0.0,
                         pte_out_of_order=False, pte_r_gap=0.0, down_reorder=False,
                         down_interleave=False):
        """Random valid gaps and ready-low cycles; no argument turns them all off."""
        for master in self.masters:
            master.set_backpressure(up_valid_gap, up_ready_low)
        for ram in self.rams:
            ram.set_backpressure(down_ready_low, down_valid_gap, aw_waits_for_w, down_reorder,
                                 down_interleave)
        ar = self.pte_memory.ar_channel
        ar.set_pause_generator(random_pause(self.pte_memory.rng, pte_ready_low)
                               if pte_ready_low else None)
        ar.pause = False
        self.pte_memory.set_order(pte_out_of_order, pte_r_gap)

    def reset(self, cycles: int) -> int:
        """Assert rst_n for `cycles` cycles from the next one; returns the first cycle after."""
        start = self.cycle + 1
        self.reset_window = (start, start + cycles)
        return start + cycles

    # REGISTERS
    async def write_register(self, address: int, value: int):
        await self.apb.write(address, (value & 0xFFFF_FFFF).to_bytes(4, "little"))

    async def read_register(self, address: int) -> int:
        response = await self.apb.read(address, 4)
        return int.from_bytes(bytes(response.data), "little")

    async def program_device(self, device: int, mode: int, context: Optional[int] = None,
                             priv_s: int = 0, sum_bit: int = 0, high_first: bool = False):
        """Write a device's context (low word then high word, or the reverse) and mode."""
        if context is not None:
            low = iommu.device_register(device, iommu.DEV_CTX_LO)
            high = iommu.device_register(device, iommu.DEV_CTX_HI)
            words = [(low, context & 0xFFFF_FFFF), (high, context >> 32)]
            for address, value in (reversed(words) if high_first else words):
                await self.write_register(address, value)
        await self.write_register(iommu.device_register(device, iommu.DEV_MODE),
                                  iommu.mode_value(mode, priv_s, sum_bit))

    async def command(self, use_vaddr=False, vaddr=0, use_pscid=False, pscid=0,
                      limit: int = 2000, wait: bool = True) -> Optional[int]:
        """Start an invalidation command and, with wait, poll until it completes; returns the
        cycles from the CMD write to the STATUS read that found it idle."""
        await self.write_register(iommu.REG_CMD_VADDR_LO, vaddr & 0xFFFF_FFFF)
        await self.write_register(iommu.REG_CMD_VADDR_HI, (vaddr >> 32) & 0x7F)
        await self.write_register(iommu.REG_CMD_PSCID, pscid)
        await self.write_register(iommu.REG_CMD, (iommu.CMD_USE_VADDR if use_vaddr else 0) |
                                  (iommu.CMD_USE_PSCID if use_pscid else 0))
        written = self.cycle
        if not wait:
            return None
        while self.cycle - written < limit:
            if not await self.read_register(iommu.REG_STATUS) & iommu.STATUS_CMD_BUSY:
                return self.cycle - written
        self.scoreboard.error(f"invalidation command written in cycle {written} still busy "
                              f"after {limit} cycles")
        return None

    async def read_fault_queue(self, check: bool = True):
        """Read and pop every record; returns (records, overflow flag as read first)."""
        status = await self.read_register(iommu.REG_FQ_STATUS)
        count = status & 0xF
        overflow = bool(status & iommu.FQ_OVERFLOW)
        records = []
        for _ in range(count):
            info = await self.read_register(iommu.REG_FQ_HEAD_INFO)
            low = await self.read_register(iommu.REG_FQ_HEAD_ADDR_LO)
            high = await self.read_register(iommu.REG_FQ_HEAD_ADDR_HI)
            records.append(FaultRecord(cause=info & 0xFFF, device=info >> 16 & 1,
                                       write=info >> 17 & 1, id=info >> 24 & 0xFF,
                                       addr=(high & 0x7F) << 32 | low))
            await self.write_register(iommu.REG_FQ_POP, 0)
        if check:
            self.scoreboard.check_records(records, overflow, self.cycle)
        return records, overflow

    # WAITING
    async def wait_cycles(self, count: int):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def quiet(self) -> bool:
        return all(master.idle() for master in self.masters) and \
            self.scoreboard.outstanding() == 0

    async def wait_idle(self, limit: int) -> bool:
        """Wait until every queued burst is answered; records an error after `limit` cycles."""
        for _ in range(limit):
            if self.scoreboard.flooded():
                raise AssertionError("stopped after 200 errors, first ones:\n" +
                                     "\n".join(self.scoreboard.errors[:20]))
            if self.quiet():
                await self.wait_cycles(2)
                return True
            await RisingEdge(self.dut.clk)
        if self.quiet():
            return True
        self.scoreboard.error(f"traffic not answered after {limit} cycles: "
                              f"{self.scoreboard.outstanding()} transactions open")
        return False

    async def wait_device_idle(self, device: int, limit: int) -> bool:
        """Wait until one device has nothing queued or open."""
        sb = self.scoreboard
        for _ in range(limit):
            open_count = sum(1 for write in (False, True) for txn in sb.txns[(device, write)]
                             if txn.completed is None)
            if self.masters[device].idle() and not open_count:
                return True
            await RisingEdge(self.dut.clk)
        sb.error(f"{DEVICE_NAMES[device]} traffic not answered after {limit} cycles")
        return False

    async def wait_for(self, burst: Burst, limit: int = 2000,
                       presented: bool = False) -> Optional[iommu.Transaction]:
        """Wait until a burst is answered, or with presented set until it is issued
        downstream or answered; records an error and returns None after `limit` cycles."""
        for _ in range(limit):
            txn = burst.txn
            if txn is not None and (txn.completed is not None or
                                    (presented and txn.presented is not None)):
                return txn
            await RisingEdge(self.dut.clk)
        state = "never accepted" if burst.txn is None else burst.txn.name()
        self.scoreboard.error(f"burst {burst.fields} not answered after {limit} cycles "
                              f"({state})")
        return None

    def finish(self):
        """Final checks of a test; raises with every error found."""
        sb = self.scoreboard
        sb.check_drained()
        if self.pte_field_errors > 3:
            sb.error(f"{self.pte_field_errors} PTE reads in all with other fields than "
                     f"{PTE_READ_FIELDS}")
        for name, value in sb.summary().items():
            metric(f"scoreboard_{name}", value)
        metric("downstream_reads_reordered", sum(ram.reordered for ram in self.rams))
        metric("downstream_beats_interleaved", sum(ram.interleaved for ram in self.rams))
        if sb.errors:
            shown = "\n".join(sb.errors[:20])
            raise AssertionError(f"{len(sb.errors)} errors, first ones:\n{shown}")

    # MONITOR
    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if self.reset_window[0] <= cycle < self.reset_window[1]:
                if not self.in_reset:
                    for master in self.masters:
                        master.clear()
                self.in_reset = True
                dut.rst_n.value = 0
            else:
                if self.in_reset:
                    self.in_reset = False
                    self.reset_ends.append(cycle)
                    self.scoreboard.reset(cycle)
                    self.pte_open.clear()
                dut.rst_n.value = 1
            await ReadOnly()
            if self.in_reset:
                self.check_reset_outputs(cycle)
                continue
            self.sample(cycle)
            for hook in list(self.monitors):
                hook(self, cycle)

    HANDSHAKE_OUTPUTS = {
        "s0_axi": ("arready", "awready", "wready", "rvalid", "bvalid"),
        "s1_axi": ("arready", "awready", "wready", "rvalid", "bvalid"),
        "m0_axi": ("arvalid", "awvalid", "wvalid", "rready", "bready"),
        "m1_axi": ("arvalid", "awvalid", "wvalid", "rready", "bready"),
        "pte_axi": ("arvalid", "rready"),
    }

    def check_reset_outputs(self, cycle: int):
        high = [f"{prefix}_{name}" for prefix, names in self.HANDSHAKE_OUTPUTS.items()
                for name in names if self.ports[prefix][name]]
        if int(self.dut.pready.value) and int(self.dut.psel.value):
            high.append("pready")
        if high and self.reset_output_errors < 5:
            self.scoreboard.error(f"cycle {cycle}: {high} high with rst_n low")
        self.reset_output_errors += bool(high)

    def check_device_busy(self, status: int, cycle: int):
        """DEVn_BUSY against the open transactions. Read data is sampled in the setup phase,
        and a transaction that opened or closed within a cycle of it may count either way."""
        setup = cycle - 1
        for device in range(NUM_DEVICES):
            spans = [(txn.accept, txn.completed) for write in (False, True)
                     for txn in self.scoreboard.txns[(device, write)]]
            busy = any(accept < setup - 1 and (done is None or done > setup + 1)
                       for accept, done in spans)
            idle = not any(accept <= setup + 1 and (done is None or done >= setup - 1)
                           for accept, done in spans)
            seen = status >> (iommu.STATUS_DEV_BUSY + device) & 1
            if (busy and not seen) or (idle and seen):
                self.scoreboard.error(f"cycle {cycle}: STATUS reads DEV{device}_BUSY {seen} "
                                      f"with the {DEVICE_NAMES[device]} "
                                      f"{'busy' if busy else 'idle'}")

    def fault_queue_write(self, cycle: int, address: int, value: int):
        queue = self.scoreboard.fault_queue
        if address == iommu.REG_FQ_POP:
            queue.pop(cycle)
        elif (address == iommu.REG_FQ_STATUS and value & iommu.FQ_OVERFLOW) or \
                (address == iommu.REG_IRQ_STATUS and value & iommu.IRQ_FQ_OVERFLOW):
            queue.clear_overflow(cycle)

    def check_pte_port(self, cycle: int):
        """Single-beat 8-byte reads with the TLB block's ARCACHE and ARPROT, ARID a walker
        index, one read outstanding per ID."""
        pte = self.ports["pte_axi"]
        sb = self.scoreboard
        if pte["arvalid"] and pte["arready"]:
            arid, address = pte["arid"], pte["araddr"]
            fields = tuple(pte["ar" + name] for name in
                           ("len", "size", "burst", "lock", "cache", "prot"))
            if fields != PTE_READ_FIELDS or address & 0x7:
                self.pte_field_errors += 1
                if self.pte_field_errors <= 3:
                    sb.error(f"cycle {cycle}: PTE read of {address:#x} with (len, size, burst, "
                             f"lock, cache, prot) {fields}, {PTE_READ_FIELDS} expected")
            if arid >= NUM_DEVICES:
                sb.error(f"cycle {cycle}: PTE read on ARID {arid}, which names no walker")
            if arid in self.pte_open:
                sb.error(f"cycle {cycle}: second PTE read outstanding on ARID {arid}")
            self.pte_open.add(arid)
            self.pte_reads.append((cycle, arid, address))
        if pte["rvalid"] and pte["rready"]:
            self.pte_open.discard(pte["rid"])

    def sample(self, cycle: int):
        sb = self.scoreboard
        dut = self.dut

        # Registers
        if int(dut.psel.value) and not int(dut.penable.value):
            self.apb_setup = cycle
        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
            address = int(dut.paddr.value)
            if int(dut.pwrite.value):
                value = int(dut.pwdata.value)
                self.model.register_write(cycle, address, value)
                self.fault_queue_write(cycle, address, value)
            else:
                sb.fault_queue.read(self.apb_setup, address, int(dut.prdata.value))
            if not int(dut.pwrite.value) and address == iommu.REG_STATUS:
                status = int(dut.prdata.value)
                if not status & iommu.STATUS_CMD_BUSY and self.model.command_idle(cycle):
                    self.scoreboard.command_done(cycle)
                self.check_device_busy(status, cycle)
            if int(dut.pslverr.value):
                sb.error(f"cycle {cycle}: PSLVERR on {address:#x}")
        if int(dut.irq.value):
            self.irq_seen.append(cycle)
        self.check_pte_port(cycle)

        for device in range(NUM_DEVICES):
            up = self.ports[f"s{device}_axi"]
            down = self.ports[f"m{device}_axi"]
            master = self.masters[device]

            # Upstream addresses and W
            for write, kind in ((False, "ar"), (True, "aw")):
                if up[kind + "valid"] and up[kind + "ready"]:
                    txn = sb.up_address(device, write, address_fields(up, kind), cycle)
                    master.accepted(write, txn)
            if up["wvalid"] and up["wready"]:
                sb.up_w(device, up["wdata"], up["wstrb"], up["wlast"], cycle)

            # Downstream
            for write, kind in ((False, "ar"), (True, "aw")):
                valid = down[kind + "valid"]
                ready = down[kind + "ready"] if valid else 0
                payload = address_payload(down, kind) if valid else None
                sb.down_address(device, write, valid, ready, payload, cycle)
            if down["wvalid"] and down["wready"]:
                sb.down_w(device, down["wdata"], down["wstrb"], down["wlast"], cycle)
            if down["rvalid"] and down["rready"]:
                sb.down_r_beat(device, down["rid"], down["rdata"], down["rresp"], down["rlast"],
                               cycle)
            if down["bvalid"] and down["bready"]:
                sb.down_b_beat(device, down["bid"], down["bresp"], cycle)

            # Upstream responses
            if up["rvalid"] and up["rready"]:
                sb.up_r(device, up["rid"], up["rdata"], up["rresp"], up["rlast"], cycle)
            if up["bvalid"] and up["bready"]:
                sb.up_b(device, up["bid"], up["bresp"], cycle)

