import json
import random
from dataclasses import dataclass, field
from pathlib import Path
from typing import Dict, List, Optional, Tuple

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from bg_iommu_model import model as iommu
from bg_iommu_model.tables import USER_RW
from bg_iommu_tb import IommuEnv, metric
from bg_model import sv39
from dma_tests import CAMERA, DEVICE_LABELS, DISPLAY, FRAME, DeviceSetup, issue

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "iommu_control.json").read_text())
TIMEOUT_MS = 60

# Fence targets of the TLB block, counted from the cycle after the CMD write. Each is also
# met 4 cycles after the last read of the walks in flight at the transfer.
STLB_SETS = 8
FENCE_CYCLES = {"global": 4, "pscid": STLB_SETS + 4, "vaddr": 2 * STLB_SETS + 4,
                "vaddr_pscid": 2 * STLB_SETS + 4}
AFTER_WALK_CYCLES = 4

SUPERPAGE = 1 << 21

# PTE port activity closer than this belongs to one run of walks
WALK_GAP_CYCLES = 8

FORMS = {
    "global": (False, False),
    "pscid": (False, True),
    "vaddr": (True, False),
    "vaddr_pscid": (True, True),
}


def form_flags(form: str) -> int:
    use_vaddr, use_pscid = FORMS[form]
    return (iommu.CMD_USE_VADDR if use_vaddr else 0) | (iommu.CMD_USE_PSCID if use_pscid else 0)


def fence_target(form: str) -> int:
    """Cycles the core may take for the fence, from the cycle after the CMD write."""
    return FENCE_CYCLES[form]


def covers(form: str, pscid: int, vaddr: int, device_pscid: int, page_vaddr: int,
           is_global: bool, size: int = FRAME) -> bool:
    """Whether a command must remove a translation of a page of `size` bytes, by the
    SFENCE.VMA rules."""
    use_vaddr, use_pscid = FORMS[form]
    if use_pscid and (is_global or device_pscid != pscid):
        return False
    return not use_vaddr or vaddr // size == page_vaddr // size


# REGISTER PORT AND IRQ WATCH
@dataclass
class Access:
    setup: int
    done: int
    address: int
    write: bool
    data: int


@dataclass
class CommandRun:
    form: str
    written: int                    # cycle of the CMD access phase
    completed: Optional[int] = None
    flags: int = 0


@dataclass
class Watch:
    """APB accesses, command writes, irq edges and PTE R beats, sampled every cycle."""
    accesses: List[Access] = field(default_factory=list)
    irq_rises: List[int] = field(default_factory=list)
    irq_falls: List[int] = field(default_factory=list)
    pte_beats: List[Tuple[int, int]] = field(default_factory=list)     # (cycle, RID)
    pte_arvalid: List[int] = field(default_factory=list)
    cmd_writes: List[int] = field(default_factory=list)
    setup_cycle: Optional[int] = None
    irq: int = 0

    def __call__(self, env: IommuEnv, cycle: int):
        dut = env.dut
        psel = int(dut.psel.value)
        penable = int(dut.penable.value)
        if psel and not penable:
            self.setup_cycle = cycle
        if psel and penable and int(dut.pready.value):
            write = bool(int(dut.pwrite.value))
            address = int(dut.paddr.value)
            data = int(dut.pwdata.value) if write else int(dut.prdata.value)
            self.accesses.append(Access(self.setup_cycle, cycle, address, write, data))
            if write and address == iommu.REG_CMD:
                self.cmd_writes.append(cycle)
        irq = int(dut.irq.value)
        if irq and not self.irq:
            self.irq_rises.append(cycle)
        elif self.irq and not irq:
            self.irq_falls.append(cycle)
        self.irq = irq
        pte = env.ports["pte_axi"]
        if pte["rvalid"] and pte["rready"]:
            self.pte_beats.append((cycle, pte["rid"]))
        if pte["arvalid"]:
            self.pte_arvalid.append(cycle)

    def completion_after(self, written: int) -> Optional[int]:
        """Completion cycle of a command from the first irq rise after its write.

        CMD_DONE is set at the edge that ends the completion cycle and irq is a flop of the
        status, so irq rises two cycles after the completion cycle.
        """
        for rise in self.irq_rises:
            if rise > written:
                return rise - 2
        return None

    def walks_retire(self, env: IommuEnv, start: int) -> int:
        """Last PTE R beat of the run of PTE port activity that covers `start`.

        A walk in flight at the fence's transfer may not have shown its first read yet, so
        every read that follows within WALK_GAP_CYCLES of other activity is taken as part of
        it. This can only move the estimate later.
        """
        active = set(self.pte_arvalid)
        for arid in (0, 1):
            reads = sorted(cycle for cycle, ident, _ in env.pte_reads if ident == arid)
            beats = sorted(cycle for cycle, ident in self.pte_beats if ident == arid)
            for index, read in enumerate(reads):
                end = beats[index] if index < len(beats) else env.cycle
                if end >= start - WALK_GAP_CYCLES:
                    active.update(range(read, end + 1))
        last = start
        cycle = start
        while cycle - last <= WALK_GAP_CYCLES and cycle <= env.cycle:
            if cycle in active:
                last = cycle
            cycle += 1
        beats = [beat for beat, _ in self.pte_beats if start <= beat <= last]
        return max(beats) if beats else start


class ControlTest(DeviceSetup):
    """Both devices in Sv39 with a region each, a shared global page, and the watch."""

    def build_phase(self):
        super().build_phase()
        self.settings = CASES.get(type(self).__name__, {})

    async def setup_control(self, seed: int, pages: int, pte_latency=(20, 20)):
        env = self.env
        await self.setup(seed, pte_latency)
        self.watch = Watch()
        env.monitors.append(self.watch)
        self.regions = []
        self.frames: List[Dict[int, int]] = [{}, {}]          # page vaddr -> frame
        for device in (DISPLAY, CAMERA):
            vaddr = self.fresh_page(device, pages)
            self.regions.append([vaddr + page * FRAME for page in range(pages)])
            for page in self.regions[device]:
                self.frames[device][page] = self.layout.paddr(self.pscids[device], page) & ~0xFFF

        # One global page at the same address in both spaces
        self.global_page = self.layout.region()
        self.global_frame = self.layout.frames(1)
        for device in (DISPLAY, CAMERA):
            before = set(env.tables.words)
            env.tables.map(self.pscids[device], self.global_page, self.global_frame,
                           is_global=True)
            for address, value in env.tables.words.items():
                if address not in before:
                    env.write_pte(address, value)
            self.frames[device][self.global_page] = self.global_frame
        await self.enable()
        await env.write_register(iommu.REG_IRQ_ENABLE, iommu.IRQ_CMD_DONE)

    async def write_context(self, device: int, context: int, high_only: bool = False) -> int:
        """Write a context and return the cycle in which it takes effect."""
        env = self.env
        if not high_only:
            await env.write_register(iommu.device_register(device, iommu.DEV_CTX_LO),
                                     context & 0xFFFF_FFFF)
        await env.write_register(iommu.device_register(device, iommu.DEV_CTX_HI), context >> 32)
        return max(access.done for access in self.watch.accesses
                   if access.write and
                   access.address == iommu.device_register(device, iommu.DEV_CTX_HI))

    def leaf(self, device: int, page: int) -> int:
        return self.env.tables.pte_address(self.pscids[device], page, 0, create=False)

    def remap(self, device: int, page: int, unmap: bool = False) -> int:
        """Point a page at a fresh frame, or clear its PTE; returns the old frame."""
        old = self.frames[device][page]
        is_global = page == self.global_page
        devices = (DISPLAY, CAMERA) if is_global else (device,)
        new = self.layout.frames(1)
        for owner in devices:
            if unmap:
                value = 0
            else:
                value = sv39.make_pte(new >> 12, USER_RW | (sv39.PTE_G if is_global else 0))
            self.env.write_pte(self.leaf(owner, page), value)
            self.env.tables.words[self.leaf(owner, page)] = value
            self.frames[owner][page] = None if unmap else new
        return old

    async def start_command(self, form: str, vaddr: int = 0, pscid: int = 0) -> CommandRun:
        env = self.env
        await env.write_register(iommu.REG_CMD_VADDR_LO, vaddr & 0xFFFF_FFFF)
        await env.write_register(iommu.REG_CMD_VADDR_HI, (vaddr >> 32) & 0x7F)
        await env.write_register(iommu.REG_CMD_PSCID, pscid)
        count = len(self.watch.cmd_writes)
        await env.write_register(iommu.REG_CMD, form_flags(form))
        if len(self.watch.cmd_writes) <= count:
            await env.wait_cycles(1)
        return CommandRun(form, self.watch.cmd_writes[-1], flags=form_flags(form))

    async def finish_command(self, run: CommandRun, limit: int) -> Optional[int]:
        """Wait for the irq of a command, clear CMD_DONE and tell the model it is idle."""
        env = self.env
        for _ in range(limit):
            run.completed = self.watch.completion_after(run.written)
            if run.completed is not None:
                break
            await env.wait_cycles(1)
        if run.completed is None:
            self.error(f"{run.form} command written in cycle {run.written}: no completion "
                       f"within {limit} cycles")
            return None
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        status = await env.read_register(iommu.REG_STATUS)
        if status & iommu.STATUS_CMD_BUSY:
            self.error(f"{run.form} command: irq rose in cycle {run.completed + 2} but STATUS "
                       f"still reads CMD_BUSY afterwards ({status:#x})")
        return run.completed - run.written

    def check_stale(self, run: CommandRun, device: int, old_frame: int, label: str,
                    size: int = FRAME):
        """No transaction of the device to the old frame is issued after the command
        completes or still open at its completion."""
        for txn in self.env.scoreboard.all_txns:
            if txn.device != device or txn.presented is None or txn.downstream_addr is None:
                continue
            if txn.downstream_addr // size != old_frame // size:
                continue
            late_issue = txn.presented > run.completed
            late_end = txn.completed is None or txn.completed > run.completed
            if late_issue or late_end:
                self.error(f"{label}: {txn.name()} went to the old frame {old_frame:#x}, "
                           f"presented in cycle {txn.presented}, completed in cycle "
                           f"{txn.completed}, after the {run.form} command written in cycle "
                           f"{run.written} completed in cycle {run.completed}")

    def check_older_done(self, run: CommandRun, label: str) -> int:
        """Every transaction presented downstream by the CMD write cycle was translated
        before the fence, so it is older and has completed by the command's completion.
        Returns how many were checked."""
        older = [txn for txn in self.env.scoreboard.all_txns
                 if txn.presented is not None and txn.presented <= run.written]
        for txn in older:
            if txn.completed is None or txn.completed > run.completed:
                self.error(f"{label}: {run.form} command written in cycle {run.written} "
                           f"completed in cycle {run.completed}, but the older "
                           f"{txn.name()} presented in cycle {txn.presented} completed in "
                           f"cycle {txn.completed}")
        return len(older)

    def drain_bound(self, run: CommandRun) -> Tuple[int, int, int]:
        """The latest completion the specification allows: the core's fence target, then
        every transaction that can have left the core by then. Returns (bound, fence end,
        drain end)."""
        env = self.env
        start = run.written + 1
        fence_end = max(start + fence_target(run.form),
                        self.watch.walks_retire(env, start) + AFTER_WALK_CYCLES)

        # Transactions accepted by then include every older one
        drain_end = start
        for txn in env.scoreboard.all_txns:
            if txn.accept < fence_end:
                drain_end = max(drain_end, env.cycle if txn.completed is None
                                else txn.completed)
        return max(fence_end, drain_end) + 1, fence_end, drain_end

    async def drain_case(self, page: int, vaddr: int, delay: int, hold: int,
                         limit: int) -> Optional[Tuple[int, bool, int]]:
        """Remap the display page, then read it from the micro-TLB `delay` cycles after the
        CMD write of a vaddr command is started, with ARREADY held low for `hold` cycles.
        Returns (acceptance cycle less the write cycle, stale, completion latency)."""
        env = self.env

        # Warm the micro-TLB with the current mapping
        await env.wait_for(issue(env, DISPLAY, False, vaddr), limit)
        old = self.remap(DISPLAY, page)
        env.rams[DISPLAY].hold_address(False, True)

        # Read launched `delay` cycles after the CMD write is started
        await env.write_register(iommu.REG_CMD_VADDR_LO, vaddr & 0xFFFF_FFFF)
        await env.write_register(iommu.REG_CMD_VADDR_HI, (vaddr >> 32) & 0x7F)
        cmd_written = len(self.watch.cmd_writes)
        burst = None
        if delay < 0:
            burst = issue(env, DISPLAY, False, vaddr)
            await env.wait_cycles(-delay)
        write = cocotb.start_soon(env.write_register(iommu.REG_CMD, form_flags("vaddr")))
        if delay >= 0:
            await env.wait_cycles(delay)
            burst = issue(env, DISPLAY, False, vaddr)
        await write
        run = CommandRun("vaddr", self.watch.cmd_writes[cmd_written])

        # Hold the downstream AR, then let it go
        await env.wait_cycles(hold)
        env.rams[DISPLAY].hold_address(False, False)
        await self.finish_command(run, limit)
        txn = await env.wait_for(burst, limit)
        if run.completed is None:
            self.error(f"delay {delay}: command never finished")
            return None
        stale = txn.downstream_addr is not None and txn.downstream_addr >> 12 == old >> 12
        self.check_stale(run, DISPLAY, old, f"drain delay {delay}")
        return txn.accept - run.written, stale, run.completed - run.written


# STREAMING TRAFFIC
class Stream:
    """Reads and writes of random length to a device's pages, up to `depth` open."""

    def __init__(self, env: IommuEnv, device: int, pages: List[int], rng: random.Random,
                 depth: int, gap: float):
        self.env = env
        self.device = device
        self.pages = pages
        self.rng = rng
        self.depth = depth
        self.gap = gap
        self.running = True
        self.bursts = []

    async def run(self):
        env = self.env
        while self.running:
            self.bursts = [burst for burst in self.bursts if not burst.done]
            if len(self.bursts) < self.depth and self.rng.random() >= self.gap:
                page = self.rng.choice(self.pages)
                length = self.rng.randrange(8)
                offset = self.rng.randrange((FRAME - 8 * (length + 1)) // 8 + 1) * 8
                write = self.rng.random() < 0.5
                self.bursts.append(issue(env, self.device, write, page + offset, length,
                                         ident=self.rng.randrange(4)))
            await RisingEdge(env.dut.clk)


# COMMAND FORMS
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class CommandFormsTest(ControlTest):
    """Every command form under streaming reads and writes from both devices, with the
    completion time from the CMD write against the TLB block's fence targets plus the
    drain of older transactions."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], settings["pages"],
                                 tuple(settings["pte_latency"]))
        rng = self.rng

        # Idle commands: the core's fence alone, which ends one cycle before completion
        for form in FORMS:
            vaddr = self.regions[DISPLAY][0]
            run = await self.start_command(form, vaddr, self.pscids[DISPLAY])
            latency = await self.finish_command(run, settings["limit"])
            target = fence_target(form)
            metric(f"command_{form}_idle_latency", latency)
            if latency is not None and latency > target + 2:
                self.error(f"idle {form} command completed {latency} cycles after its write, "
                           f"the fence target allows {target + 2}")

        env.set_backpressure(**settings["backpressure"])
        streams = [Stream(env, device, self.regions[device] + [self.global_page], rng,
                          settings["depth"], settings["gap"]) for device in (DISPLAY, CAMERA)]
        for stream in streams:
            cocotb.start_soon(stream.run())
        await env.wait_cycles(settings["warmup"])

        figures: Dict[str, List[Tuple[int, int, int, int]]] = {}
        older_checked = 0
        for _ in range(settings["rounds"]):
            for form in FORMS:
                device = rng.choice((DISPLAY, CAMERA))
                vaddr = rng.choice(self.regions[device]) + rng.randrange(FRAME // 8) * 8
                run = await self.start_command(form, vaddr, self.pscids[device])
                latency = await self.finish_command(run, settings["limit"])
                if latency is None:
                    continue
                older_checked += self.check_older_done(run, "forms")
                bound, fence_end, drain_end = self.drain_bound(run)
                figures.setdefault(form, []).append(
                    (latency, bound - run.written, fence_end - run.written,
                     drain_end - run.written))
                if run.completed > bound:
                    self.error(f"{form} command written in cycle {run.written} completed in "
                               f"cycle {run.completed}, later than the fence target and "
                               f"drain allow (cycle {bound})")
                await env.wait_cycles(rng.randrange(*settings["spacing"]))

        for stream in streams:
            stream.running = False
        await env.wait_idle(settings["limit"])

        for form, values in figures.items():
            latencies = [value[0] for value in values]
            metric(f"command_{form}_count", len(values))
            metric(f"command_{form}_latency_max", max(latencies))
            metric(f"command_{form}_latency_mean", round(sum(latencies) / len(latencies), 1))
            metric(f"command_{form}_fence_end_max", max(value[2] for value in values))
            metric(f"command_{form}_drain_max", max(value[3] for value in values))
            metric(f"command_{form}_bound_min", min(value[1] for value in values))
            metric(f"command_{form}_slack_min", min(value[1] - value[0] for value in values))
        metric("command_older_transactions_checked", older_checked)
        metric("command_pte_reads", len(env.pte_reads))


# DRAIN AROUND THE FENCE
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class CommandDrainTest(ControlTest):
    """A translation taken in every cycle from before the command's acceptance to after the
    core's done, with the downstream ARREADY low; then a command while two translations
    wait in the output queue under backpressure."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], 2, tuple(settings["pte_latency"]))
        page = self.regions[DISPLAY][0]
        vaddr = page + 0x100
        offsets_seen = []
        hold = settings["hold_cycles"]

        for delay in range(*settings["delays"]):
            result = await self.drain_case(page, vaddr, delay, hold, settings["limit"])
            if result is not None:
                offsets_seen.append(result)

        stale_offsets = sorted(offset for offset, stale, _ in offsets_seen if stale)
        fresh_offsets = sorted(offset for offset, stale, _ in offsets_seen if not stale)
        metric("drain_accept_offsets", f"{min(o for o, _, _ in offsets_seen)}.."
               f"{max(o for o, _, _ in offsets_seen)}" if offsets_seen else "none")
        metric("drain_stale_offset_max", max(stale_offsets) if stale_offsets else "none")
        metric("drain_fresh_offset_min", min(fresh_offsets) if fresh_offsets else "none")
        metric("drain_latency_max", max(value for _, _, value in offsets_seen)
               if offsets_seen else "none")

        # Two translations queued behind a presented one
        queued = settings["queued"]
        await env.wait_for(issue(env, DISPLAY, False, vaddr), settings["limit"])
        old = self.remap(DISPLAY, page)
        env.rams[DISPLAY].hold_address(False, True)
        bursts = [issue(env, DISPLAY, False, vaddr + 8 * index) for index in range(queued)]
        await env.wait_cycles(settings["queue_fill_cycles"])
        accepted = sum(1 for burst in bursts if burst.txn is not None)
        run = await self.start_command("global")
        await env.wait_cycles(hold)
        early = self.watch.completion_after(run.written)
        released = env.cycle
        env.rams[DISPLAY].hold_address(False, False)
        await self.finish_command(run, settings["limit"])
        for burst in bursts:
            await env.wait_for(burst, settings["limit"])
        metric("queued_accepted_before_command", accepted)
        if early is not None:
            self.error(f"queued: the command completed in cycle {early} while older reads "
                       f"were held downstream")
        if run.completed is not None:
            bound, _, drain_end = self.drain_bound(run)
            metric("queued_completion_after_release", run.completed - released)
            metric("queued_drain_after_release", drain_end - released)
            if run.completed > bound:
                self.error(f"queued: command completed in cycle {run.completed}, bound "
                           f"{bound}")
            self.check_stale(run, DISPLAY, old, "queued")
        await env.wait_idle(settings["limit"])


# BUSY AND ERROR
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class CommandBusyTest(ControlTest):
    """A CMD write while a command runs sets CMD_ERROR and starts nothing; CMD_ERROR and
    CMD_DONE clear by writing 1, CMD_BUSY agrees with the irq, and a command keeps the
    operands it was written with."""

    async def expect(self, address: int, mask: int, value: int, label: str):
        seen = await self.env.read_register(address) & mask
        if seen != value:
            self.error(f"{label}: register {address:#x} & {mask:#x} reads {seen:#x}, "
                       f"{value:#x} expected")

    async def poll_busy(self, run: CommandRun, phase: int, label: str, name: str):
        """Read STATUS until CMD_BUSY is clear, starting `phase` cycles late, and check the
        last busy and first idle reads against the completion cycle that irq gives."""
        env = self.env
        await env.wait_cycles(phase)
        busy_setups = []
        idle_setups = []
        for _ in range(self.settings["polls"]):
            count = len(self.watch.accesses)
            status = await env.read_register(iommu.REG_STATUS)
            setup = self.watch.accesses[count].setup if len(self.watch.accesses) > count \
                else None
            (busy_setups if status & iommu.STATUS_CMD_BUSY else idle_setups).append(setup)
            if idle_setups:
                break
        await env.wait_cycles(4)
        completed = self.watch.completion_after(run.written)
        metric(f"busy_{name}_status_setups", f"busy {busy_setups[-2:]} idle {idle_setups}")
        metric(f"busy_{name}_completion", completed)
        if completed is None or not idle_setups:
            self.error(f"{label} written in cycle {run.written} never completed after the "
                       f"release: STATUS busy at setups {busy_setups[-3:]}, idle at "
                       f"{idle_setups}, irq rises {self.watch.irq_rises[-3:]}")
            return
        last_busy = max(busy_setups) if busy_setups else None
        if (last_busy is not None and last_busy > completed) or idle_setups[0] <= completed:
            self.error(f"{label}: CMD_BUSY read 1 up to setup cycle {last_busy} and 0 from "
                       f"setup cycle {idle_setups[0]}, but irq rose in cycle {completed + 2}, "
                       f"so CMD_DONE was set at the end of cycle {completed}, which is the "
                       f"completion cycle and must still read CMD_BUSY 1")

    async def held_command(self, page: int, phase: int):
        """A global command kept busy by an older read held downstream, then polled."""
        env = self.env
        env.rams[DISPLAY].hold_address(False, True)
        held = issue(env, DISPLAY, False, page)
        for _ in range(self.settings["limit"]):
            if held.txn is not None and held.txn.presented is not None:
                break
            await env.wait_cycles(1)
        run = await self.start_command("global")
        await env.wait_cycles(self.settings["hold_cycles"])
        env.rams[DISPLAY].hold_address(False, False)
        await self.poll_busy(run, phase, f"held command, phase {phase}", f"phase{phase}")
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        await env.wait_for(held, self.settings["limit"])

    async def body(self):
        settings = self.settings
        env = self.env
        busy_mask = iommu.STATUS_CMD_BUSY | iommu.STATUS_CMD_ERROR
        await self.setup_control(settings["seed"], 2, tuple(settings["pte_latency"]))
        page = self.regions[DISPLAY][0]
        await env.wait_for(issue(env, DISPLAY, False, page), settings["limit"])

        # A command idle start sets no error
        run = await self.start_command("global")
        await self.finish_command(run, settings["limit"])
        await self.expect(iommu.REG_STATUS, busy_mask, 0, "idle command")

        # Hold an older read downstream so the command stays busy
        env.rams[DISPLAY].hold_address(False, True)
        burst = issue(env, DISPLAY, False, page + 8)
        for _ in range(settings["limit"]):
            if burst.txn is not None and burst.txn.presented is not None:
                break
            await env.wait_cycles(1)
        run = await self.start_command("global")
        await self.expect(iommu.REG_STATUS, busy_mask | 0b100, iommu.STATUS_CMD_BUSY | 0b100,
                          "busy, display open")
        await env.write_register(iommu.REG_CMD, form_flags("pscid"))
        second = self.watch.cmd_writes[-1]
        await self.expect(iommu.REG_STATUS, busy_mask, busy_mask, "second write")
        await env.write_register(iommu.REG_STATUS, 0)
        await self.expect(iommu.REG_STATUS, iommu.STATUS_CMD_ERROR, iommu.STATUS_CMD_ERROR,
                          "CMD_ERROR kept by a write of 0")
        await self.expect(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE, 0, "not done while held")

        # Poll STATUS through the completion to compare CMD_BUSY with the irq
        env.rams[DISPLAY].hold_address(False, False)
        await self.poll_busy(run, 0, "held command", "first")
        await self.expect(iommu.REG_STATUS, busy_mask, iommu.STATUS_CMD_ERROR,
                          "after completion")
        await self.expect(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE, iommu.IRQ_CMD_DONE,
                          "CMD_DONE")

        # Clears, and the ignored command never runs
        await env.write_register(iommu.REG_STATUS, iommu.STATUS_CMD_ERROR)
        await self.expect(iommu.REG_STATUS, busy_mask, 0, "CMD_ERROR cleared")
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        cleared = env.cycle
        await env.wait_cycles(settings["quiet_cycles"])
        await self.expect(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE, 0, "no second completion")
        await self.expect(iommu.REG_STATUS, busy_mask, 0, "no second command")
        late_rises = [rise for rise in self.watch.irq_rises if rise > cleared]
        if late_rises or env.dut.irq.value:
            self.error(f"irq rose again in cycles {late_rises} after the ignored write in "
                       f"cycle {second}")

        # irq follows the enable
        run = await self.start_command("pscid", pscid=self.pscids[DISPLAY])
        await self.finish_command(run, settings["limit"])
        await env.write_register(iommu.REG_IRQ_ENABLE, 0)
        run = await self.start_command("global")
        await env.wait_cycles(settings["quiet_cycles"])
        await self.expect(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE, iommu.IRQ_CMD_DONE,
                          "CMD_DONE with the enable clear")
        if int(env.dut.irq.value):
            self.error("irq high with IRQ_ENABLE clear")
        await env.write_register(iommu.REG_IRQ_ENABLE, iommu.IRQ_CMD_DONE)
        await env.wait_cycles(2)
        if not int(env.dut.irq.value):
            self.error("irq low two cycles after CMD_DONE was enabled")
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        await env.wait_cycles(2)
        if int(env.dut.irq.value):
            self.error("irq high two cycles after CMD_DONE was cleared")
        await env.read_register(iommu.REG_STATUS)
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)

        # Operands changed while the command runs do not change it
        other = self.regions[DISPLAY][1]
        await env.wait_for(issue(env, DISPLAY, False, page + 0x80), settings["limit"])
        old = self.remap(DISPLAY, page)
        env.rams[DISPLAY].hold_address(False, True)
        held = issue(env, DISPLAY, False, other)
        for _ in range(settings["limit"]):
            if held.txn is not None and held.txn.presented is not None:
                break
            await env.wait_cycles(1)
        run = await self.start_command("vaddr", page + 0x80)
        await env.write_register(iommu.REG_CMD_VADDR_LO, other & 0xFFFF_FFFF)
        await env.write_register(iommu.REG_CMD_VADDR_HI, other >> 32)
        env.rams[DISPLAY].hold_address(False, False)
        await self.finish_command(run, settings["limit"])
        after = await env.wait_for(issue(env, DISPLAY, False, page + 0x80), settings["limit"])
        metric("busy_operand_read_paddr", hex(after.downstream_addr)
               if after.downstream_addr is not None else "none")
        self.check_stale(run, DISPLAY, old, "operands changed while busy")
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)

        # Every phase of the three-cycle poll against the completion cycle
        for phase in range(3):
            await self.held_command(page + 0x100, phase)
        await env.wait_idle(settings["limit"])


# REMAP
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class RemapTest(ControlTest):
    """Each round moves or unmaps a page under streaming traffic and issues a command that
    covers it; after completion no access of a covered device goes to the old frame."""

    def remap_superpage(self, device: int, vaddr: int) -> int:
        """Point a 2 MiB page at fresh frames; returns the old physical base."""
        env = self.env
        leaf = env.tables.pte_address(self.pscids[device], vaddr, 1, create=False)
        old = sv39.pte_ppn(env.tables.words[leaf]) << 12
        value = sv39.make_pte(self.layout.frames(512, SUPERPAGE) >> 12, USER_RW)
        env.write_pte(leaf, value)
        env.tables.words[leaf] = value
        return old

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], settings["pages"],
                                 tuple(settings["pte_latency"]))
        rng = self.rng

        # One 2 MiB page per device, reached through four of its 4 KiB pages
        superpages = []
        for device in (DISPLAY, CAMERA):
            vaddr = self.layout.region()
            before = set(env.tables.words)
            env.tables.map(self.pscids[device], vaddr, self.layout.frames(512, SUPERPAGE),
                           "2m")
            for address, value in env.tables.words.items():
                if address not in before:
                    env.write_pte(address, value)
            superpages.append(vaddr)
        inside = [0, 1, 37, 511]

        env.set_backpressure(**settings["backpressure"])
        streams = [Stream(env, device, self.regions[device] + [self.global_page] +
                          [superpages[device] + page * FRAME for page in inside], rng,
                          settings["depth"], settings["gap"]) for device in (DISPLAY, CAMERA)]
        for stream in streams:
            cocotb.start_soon(stream.run())
        await env.wait_cycles(settings["warmup"])

        checked = 0
        rounds = 0
        superpage_rounds = 0
        for _ in range(settings["rounds"]):
            for form in FORMS:
                device = rng.choice((DISPLAY, CAMERA))
                if rng.random() < settings["superpage_share"]:
                    old = self.remap_superpage(device, superpages[device])
                    vaddr = superpages[device] + rng.randrange(SUPERPAGE // 8) * 8
                    run = await self.start_command(form, vaddr, self.pscids[device])
                    if await self.finish_command(run, settings["limit"]) is None:
                        continue
                    self.check_older_done(run, "remap")
                    superpage_rounds += 1
                    await env.wait_cycles(settings["after_cycles"])
                    if covers(form, self.pscids[device], vaddr, self.pscids[device],
                              superpages[device], False, SUPERPAGE):
                        self.check_stale(run, device, old, f"remap 2 MiB {form}", SUPERPAGE)
                        checked += 1
                    continue

                use_global = rng.random() < settings["global_share"]
                page = self.global_page if use_global else rng.choice(self.regions[device])
                if self.frames[device][page] is None:
                    continue
                unmap = rng.random() < settings["unmap_share"] and not use_global
                old = self.remap(device, page, unmap)
                vaddr = page + rng.randrange(FRAME // 8) * 8
                run = await self.start_command(form, vaddr, self.pscids[device])
                if await self.finish_command(run, settings["limit"]) is None:
                    continue
                self.check_older_done(run, "remap")
                rounds += 1
                await env.wait_cycles(settings["after_cycles"])
                for owner in ((DISPLAY, CAMERA) if use_global else (device,)):
                    if covers(form, self.pscids[device], vaddr, self.pscids[owner], page,
                              use_global):
                        self.check_stale(run, owner, old, f"remap {form}")
                        checked += 1

                # Unmapped pages are mapped again so traffic keeps going
                if unmap:
                    self.remap(device, page)
                    again = await self.start_command("vaddr", page)
                    await self.finish_command(again, settings["limit"])

        for stream in streams:
            stream.running = False
        await env.wait_idle(settings["limit"])
        metric("remap_rounds", rounds)
        metric("remap_superpage_rounds", superpage_rounds)
        metric("remap_checks", checked)
        metric("remap_transactions", len(env.scoreboard.all_txns))
        if not checked:
            self.error("no remap round was checked")


# ORDERING MODEL COUNTEREXAMPLES
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class OrderingCounterexampleTest(ControlTest):
    """One directed case per counterexample of the channel ordering model, each on the
    display read channel."""

    async def held_read(self, vaddr: int, ident: int = 0, length: int = 0):
        """A read issued while ARREADY is low, returned once it is presented."""
        env = self.env
        env.rams[DISPLAY].hold_address(False, True)
        burst = issue(env, DISPLAY, False, vaddr, length, ident=ident)
        for _ in range(self.settings["limit"]):
            if burst.txn is not None and burst.txn.presented is not None:
                return burst
            await env.wait_cycles(1)
        self.error(f"read of {vaddr:#x} never presented downstream")
        return burst

    async def body(self):
        settings = self.settings
        env = self.env
        limit = settings["limit"]
        hold = settings["hold_cycles"]
        await self.setup_control(settings["seed"], 3, tuple(settings["pte_latency"]))
        page = self.regions[DISPLAY][0]
        crossing = self.regions[DISPLAY][1] + FRAME - 8
        await env.wait_for(issue(env, DISPLAY, False, page), limit)

        # Error handed off while an earlier read of its ID is downstream
        r_channel = env.rams[DISPLAY].read_if.r_channel
        r_channel.pause = True
        first = issue(env, DISPLAY, False, page + 0x40, 3, ident=0)
        error = issue(env, DISPLAY, False, crossing, 1, ident=0)
        await env.wait_cycles(hold)
        r_channel.pause = False
        first_txn = await env.wait_for(first, limit)
        error_txn = await env.wait_for(error, limit)
        metric("ordering_error_after_read_cycles", None if error_txn.error_start is None
               else error_txn.error_start - first_txn.completed)
        if error_txn.error_start is None or error_txn.error_start <= first_txn.completed:
            self.error(f"error handed off early: SLVERR of {error_txn.name()} started in "
                       f"cycle {error_txn.error_start}, the earlier read completed in cycle "
                       f"{first_txn.completed}")

        # Old read presented around the fence, and takes from acceptance to done
        results = []
        for delay in settings["fence_delays"]:
            result = await self.drain_case(page, page + 0x100, delay, hold, limit)
            if result is not None:
                results.append(result)
        metric("ordering_fence_offsets", ",".join(f"{offset}{'s' if stale else 'f'}"
                                                  for offset, stale, _ in results))

        # Two old translations queued, a new one taken after done must wait
        await env.wait_for(issue(env, DISPLAY, False, page + 0x200), limit)
        env.rams[DISPLAY].hold_address(False, True)
        old_bursts = [issue(env, DISPLAY, False, page + 0x200 + 8 * index)
                      for index in range(settings["queued"])]
        await env.wait_cycles(settings["queue_fill_cycles"])
        run = await self.start_command("global")
        await env.wait_cycles(settings["after_done_cycles"])
        new = issue(env, DISPLAY, False, page + 0x300)
        await env.wait_cycles(settings["new_hold_cycles"])
        held_new = new.txn.presented if new.txn is not None else None
        env.rams[DISPLAY].hold_address(False, False)
        await self.finish_command(run, limit)
        old_txns = [await env.wait_for(burst, limit) for burst in old_bursts]
        new_txn = await env.wait_for(new, limit)
        last_old = max(txn.completed for txn in old_txns)
        metric("ordering_queued_completion_after_old", None if run.completed is None
               else run.completed - last_old)
        metric("ordering_new_presented_after_old", None if new_txn.presented is None
               else new_txn.presented - last_old)
        if any(txn.presented is None for txn in old_txns):
            self.error("an old queued read was never issued")
        if held_new is not None:
            self.error(f"{new_txn.name()} taken after done was presented in cycle {held_new} "
                       f"while old reads were held")
        if new_txn.presented is not None and new_txn.presented < last_old:
            self.error(f"{new_txn.name()} presented in cycle {new_txn.presented} before the "
                       f"old reads completed in cycle {last_old}")
        if run.completed is not None and run.completed < last_old:
            self.error(f"command completed in cycle {run.completed} before the old reads "
                       f"completed in cycle {last_old}")

        # New error transaction during the hold
        await env.wait_for(issue(env, DISPLAY, False, page + 0x400), limit)
        old = await self.held_read(page + 0x408)
        run = await self.start_command("global")
        await env.wait_cycles(settings["after_done_cycles"])
        error = issue(env, DISPLAY, False, crossing, 1, ident=1)
        await env.wait_cycles(hold)
        early = error.txn.error_start if error.txn is not None else None
        env.rams[DISPLAY].hold_address(False, False)
        await self.finish_command(run, limit)
        old_txn = await env.wait_for(old, limit)
        error_txn = await env.wait_for(error, limit)
        metric("ordering_new_error_after_old_cycles", None if error_txn.error_start is None
               else error_txn.error_start - old_txn.completed)
        if early is not None or error_txn.error_start is None or \
                error_txn.error_start <= old_txn.completed:
            self.error(f"new error {error_txn.name()} answered from cycle "
                       f"{error_txn.error_start}, before the old read completed in cycle "
                       f"{old_txn.completed}")

        await env.wait_idle(limit)
        await self.check_fault_queue_empty("ordering")


# CONTEXT LEFT AND RESTORED UNDER A HELD TRANSLATION
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class ContextReturnTest(ControlTest):
    """On each device, a read accepted under context A waits in the core behind a full output
    queue while the device runs under context B (its own PSCID over another root), writes the
    read's page under B and returns to A with no command. A command on another page then
    sends the read back, and it must still go to A's frame."""

    async def wait_walk(self, device: int, after: int, reads: int) -> List[int]:
        """Cycles of the first `reads` PTE R beats of the device's walker after `after`."""
        for _ in range(self.settings["limit"]):
            beats = [cycle for cycle, rid in self.watch.pte_beats
                     if rid == device and cycle > after]
            if len(beats) >= reads:
                return beats[:reads]
            await self.env.wait_cycles(1)
        self.error(f"{DEVICE_LABELS[device]}: walk of the held read not seen")
        return []

    async def held_case(self, device: int):
        settings = self.settings
        env = self.env
        tables = env.tables
        limit = settings["limit"]
        label = DEVICE_LABELS[device]
        pscid = self.pscids[device]
        ram = env.rams[device]

        # Page V under A and under B, one PSCID over two roots
        context_a = self.contexts[device]
        other_root = settings["other_roots"][device]
        tables.context(other_root)
        context_b = sv39.satp_value(sv39.SATP_MODE_SV39, pscid, tables.roots[other_root] >> 12)
        page = self.layout.region()
        frame_a = self.layout.frames(1)
        frame_b = self.layout.frames(1)
        before = set(tables.words)
        tables.map(pscid, page, frame_a)
        tables.map(other_root, page, frame_b)
        for address, value in tables.words.items():
            if address not in before:
                env.write_pte(address, value)
        held_vaddr = page + settings["held_offset"]
        write_vaddr = page + settings["write_offset"]
        metric(f"context_return_{label}_frames", f"{frame_a:#x},{frame_b:#x}")

        # B goes to the shadow now, so one word write switches the device later
        await env.write_register(iommu.device_register(device, iommu.DEV_CTX_LO),
                                 context_b & 0xFFFF_FFFF)

        # Reads of another page fill the output queue behind a held AxREADY
        filler_page = self.regions[device][0]
        ram.hold_address(False, True)
        fillers = [issue(env, device, False, filler_page + 8 * index)
                   for index in range(settings["fillers"])]
        await env.wait_for(fillers[0], limit, presented=True)
        await env.wait_cycles(settings["queue_fill_cycles"])

        # The held read is accepted under A and misses
        held = issue(env, device, False, held_vaddr)
        for _ in range(limit):
            if held.txn is not None:
                break
            await env.wait_cycles(1)
        if held.txn is None:
            self.error(f"{label}: read of {held_vaddr:#x} never accepted")
            return
        accepted = held.txn.accept

        # B takes effect before the walk's first PTE beat, so the walk caches nothing
        switched = await self.write_context(device, context_b, high_only=True)
        beats = await self.wait_walk(device, accepted, 3)
        if beats and beats[0] <= switched:
            self.error(f"{label}: stimulus: first PTE beat of the held read's walk in cycle "
                       f"{beats[0]}, before context B took effect in cycle {switched}")
        await env.wait_cycles(settings["queue_fill_cycles"])
        if held.txn.presented is not None:
            self.error(f"{label}: stimulus: the held read was presented in cycle "
                       f"{held.txn.presented} while AxREADY was low")

        # DMA under B caches B's translation of the page for this device
        write = issue(env, device, True, write_vaddr)
        write_txn = await env.wait_for(write, limit)
        if write_txn is not None and write_txn.downstream_addr is not None:
            metric(f"context_return_{label}_write_under_b", hex(write_txn.downstream_addr))

        # Back to A with no command, then a command on another page
        restored = await self.write_context(device, context_a)
        run = await self.start_command("vaddr", vaddr=self.layout.region())
        await env.wait_cycles(settings["hold_cycles"])
        ram.hold_address(False, False)
        await self.finish_command(run, limit)
        for burst in fillers:
            await env.wait_for(burst, limit)
        txn = await env.wait_for(held, limit)
        if txn is None:
            return

        # Expected address from the model, under the context at acceptance
        allowed = [outcome.value for outcome, _ in
                   env.model.outcomes(txn, txn.presented or env.cycle) if not outcome.error]
        seen = txn.downstream_addr
        metric(f"context_return_{label}_held_read", "none" if seen is None else hex(seen))
        metric(f"context_return_{label}_allowed", ",".join(hex(value) for value in allowed))
        if seen is None or seen not in allowed:
            seen_text = "never issued" if seen is None else f"issued to {seen:#x}"
            frame = "" if seen is None or seen >> 12 != frame_b >> 12 else \
                " (context B's frame)"
            self.error(f"{label}: read of {held_vaddr:#x} accepted in cycle {accepted} under "
                       f"context A, B from cycle {switched}, A again from cycle {restored}, "
                       f"{run.form} command written in cycle {run.written}: {seen_text}"
                       f"{frame}, the model allows {[hex(value) for value in allowed]}")

        # Clear the PSCID's cached B translation before the next case
        run = await self.start_command("global")
        await self.finish_command(run, limit)

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], 1, tuple(settings["pte_latency"]))
        for device in (DISPLAY, CAMERA):
            await self.held_case(device)
        await env.wait_idle(settings["limit"])
        await self.check_fault_queue_empty("context return")


# CROSS-DEVICE WALK CACHE
@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class CrossDeviceWalkCacheTest(ControlTest):
    """The display must never get a translation from a walk that started at the camera's
    walk-cache entry.

    Both devices run PSCID 0x44, the display over root one and the camera over root two. The
    camera reads page Q, so root two's pointers of the 2 MiB region of Q and P are cached for
    the camera alone. The camera then moves to root one and, before the command that follows,
    reads P, and the display reads P `offset` cycles later and once more after its first read
    is answered. The display never ran root two, so both of its reads must go to root one's
    frame, while the camera may get either.
    """

    OFFSETS = range(32)                 # display's read of P after the camera's
    SEED = 61
    PTE_LATENCY = (20, 20)
    LIMIT = 3000
    PSCID = 0x44
    ROOT_KEYS = {"one": 21, "two": 22}  # table builder keys, not PSCIDs
    Q_PAGE = 3
    P_PAGE = 9
    SECOND_READ = 0x40

    def build_phase(self):
        super().build_phase()
        self.windows = []               # [context write, command write, old settings]

    def allow_old_context(self):
        """Widen the model for the camera alone. A device whose context changed may still
        translate under its old context until the command that follows the change, so the
        camera's reads in that window may also use its old settings."""
        registers = self.env.model.devices[CAMERA]
        exact = registers.candidates

        def candidates(cycle: int):
            settings = exact(cycle)
            for start, end, old in self.windows:
                if start < cycle and (end is None or cycle < end) and old not in settings:
                    settings = settings + [old]
            return settings

        registers.candidates = candidates

    def root_of(self, paddr: Optional[int]) -> Optional[str]:
        for root, frame in self.p_frames.items():
            if paddr is not None and paddr >> 12 == frame >> 12:
                return root
        return None

    def frame_name(self, paddr: Optional[int]) -> str:
        if paddr is None:
            return "never issued"
        root = self.root_of(paddr)
        return "neither root's frame" if root is None else f"root {root}'s frame"

    def walk_reads(self, arid: int, first: int, last: int) -> List[int]:
        return [address & ~0x7 for cycle, ident, address in self.env.pte_reads
                if ident == arid and first <= cycle <= last]

    def leaf_beat(self, arid: int, leaf: int, after: int) -> Optional[int]:
        """Cycle of the R beat of the first read of `leaf` on `arid` after `after`."""
        reads = [cycle for cycle, ident, address in self.env.pte_reads
                 if ident == arid and cycle >= after and address & ~0x7 == leaf]
        if not reads:
            return None
        beats = [cycle for cycle, rid in self.watch.pte_beats if rid == arid and cycle > reads[0]]
        return beats[0] if beats else None

    def allowed(self, txn: iommu.Transaction) -> List[int]:
        seen_at = txn.presented if txn.presented is not None else self.env.cycle
        return [outcome.value for outcome, _ in self.env.model.outcomes(txn, seen_at)
                if not outcome.error]

    async def body(self):
        env = self.env
        tables = env.tables
        await self.setup_control(self.SEED, 1, self.PTE_LATENCY)
        self.allow_old_context()

        # Two roots of one PSCID over one 2 MiB region
        region = self.layout.region()
        self.q_vaddr = region + self.Q_PAGE * FRAME
        self.p_vaddr = region + self.P_PAGE * FRAME
        self.contexts_by_root = {}
        self.p_frames = {}
        before = set(tables.words)
        for root, key in self.ROOT_KEYS.items():
            tables.context(key)
            self.contexts_by_root[root] = sv39.satp_value(sv39.SATP_MODE_SV39, self.PSCID,
                                                          tables.roots[key] >> 12)
            tables.map(key, self.q_vaddr, self.layout.frames(1))
            self.p_frames[root] = self.layout.frames(1)
            tables.map(key, self.p_vaddr, self.p_frames[root])
        for address, value in tables.words.items():
            if address not in before:
                env.write_pte(address, value)
        key_two = self.ROOT_KEYS["two"]
        self.pointers_two = {tables.pte_address(key_two, self.p_vaddr, level, create=False)
                             for level in (2, 1)}
        self.leaves = {root: tables.pte_address(key, self.p_vaddr, 0, create=False)
                       for root, key in self.ROOT_KEYS.items()}
        metric("cross_device_p_frames", ",".join(f"{root} {frame:#x}"
                                                  for root, frame in self.p_frames.items()))

        self.counts = {name: 0 for name in (
            "cases", "walk_cache_walks", "overlapped", "display_walks", "display_root_one",
            "display_root_two", "display_second_root_two", "camera_root_one",
            "camera_root_two", "failing_cases")}
        self.outcomes = []
        for offset in self.OFFSETS:
            await self.cross(offset)

        await env.wait_idle(self.LIMIT)
        await self.check_fault_queue_empty("cross-device walk cache")
        for name, value in self.counts.items():
            metric(f"cross_device_{name}", value)
        metric("cross_device_display_frames", ",".join(self.outcomes))
        if self.counts["walk_cache_walks"] * 2 <= len(self.OFFSETS):
            self.error(f"stimulus: the camera's read of P walked from its cached root two "
                       f"pointers in {self.counts['walk_cache_walks']} of "
                       f"{len(self.OFFSETS)} cases, so the walk cache was rarely exercised")
        if not self.counts["overlapped"]:
            self.error("stimulus: the display's read of P never came while the camera's walk "
                       "of P was in flight, so no join was possible")

    async def cross(self, offset: int):
        env = self.env
        label = f"offset {offset}"
        context_one = self.contexts_by_root["one"]
        context_two = self.contexts_by_root["two"]

        # Clean start, display on root one and camera on root two
        await self.write_context(DISPLAY, context_one)
        await self.write_context(CAMERA, context_two)
        run = await self.start_command("global")
        if await self.finish_command(run, self.LIMIT) is None:
            return

        # The camera caches root two's pointers of the region
        warm_start = env.cycle
        warm = await env.wait_for(issue(env, CAMERA, False, self.q_vaddr), self.LIMIT)
        if warm is None:
            return
        missing = self.pointers_two - set(self.walk_reads(CAMERA, warm_start, warm.completed))
        if missing:
            self.error(f"{label}: stimulus: the camera's read of Q did not read root two's "
                       f"pointers {sorted(hex(address) for address in missing)}")

        # The camera moves to root one, with the command still to come
        old_settings = env.model.devices[CAMERA].current()
        switched = await self.write_context(CAMERA, context_one)
        window = [switched, None, old_settings]
        self.windows.append(window)

        # The camera reads P, and the display reads it `offset` cycles later
        camera = issue(env, CAMERA, False, self.p_vaddr)
        await env.wait_cycles(offset)
        display = issue(env, DISPLAY, False, self.p_vaddr)
        display_txn = await env.wait_for(display, self.LIMIT)
        second = issue(env, DISPLAY, False, self.p_vaddr + self.SECOND_READ)
        second_txn = await env.wait_for(second, self.LIMIT)
        camera_txn = await env.wait_for(camera, self.LIMIT)

        # The command that follows the context change
        run = await self.start_command("pscid", pscid=self.PSCID)
        window[1] = run.written
        await self.finish_command(run, self.LIMIT)
        if display_txn is None or second_txn is None or camera_txn is None:
            return
        self.counts["cases"] += 1

        # Stimulus as intended
        if camera_txn.accept <= switched or display_txn.accept - camera_txn.accept != offset:
            self.error(f"{label}: stimulus: the camera's read of P was accepted in cycle "
                       f"{camera_txn.accept} after the switch in cycle {switched}, and the "
                       f"display's in cycle {display_txn.accept}, {offset} cycles later intended")
        camera_reads = set(self.walk_reads(CAMERA, camera_txn.accept, camera_txn.completed))
        if self.leaves["two"] in camera_reads and not camera_reads & self.pointers_two:
            camera_walk = "walked from its cached root two pointers"
            self.counts["walk_cache_walks"] += 1
        elif self.leaves["one"] in camera_reads:
            camera_walk = "walked root one"
        else:
            camera_walk = "read no leaf of P"
        leaf_end = self.leaf_beat(CAMERA, self.leaves["two"], camera_txn.accept)
        if leaf_end is not None and display_txn.accept < leaf_end:
            self.counts["overlapped"] += 1
        display_reads = self.walk_reads(DISPLAY, display_txn.accept, display_txn.presented or
                                        env.cycle)
        if self.leaves["one"] in display_reads:
            self.counts["display_walks"] += 1

        # Camera from either root
        camera_root = self.root_of(camera_txn.downstream_addr)
        camera_frame = self.frame_name(camera_txn.downstream_addr)
        if camera_root is None:
            self.error(f"{label}: the camera's read of P went to {camera_frame}, root one's "
                       f"or root two's expected")
        else:
            self.counts[f"camera_root_{camera_root}"] += 1

        # Display strictly from root one, as the model gives under its context
        failures = []
        for name, txn in (("first", display_txn), ("second", second_txn)):
            allowed = self.allowed(txn)
            seen = txn.downstream_addr
            root = self.root_of(seen)
            frame = self.frame_name(seen)
            if name == "first":
                self.outcomes.append(f"{offset}:{root or 'none'}")
                if root is not None:
                    self.counts[f"display_root_{root}"] += 1
            elif root == "two":
                self.counts["display_second_root_two"] += 1
            if seen is None or seen not in allowed:
                seen_text = "never issued" if seen is None else f"issued to {seen:#x} ({frame})"
                failures.append(f"{name} read of {txn.addr:#x} accepted in cycle {txn.accept} "
                                f"{seen_text}, model allows "
                                f"{[hex(value) for value in allowed]}")
        if failures:
            self.counts["failing_cases"] += 1
            self.error(f"{label}: camera moved from root two to root one in cycle {switched} "
                       f"with no command, its read of P accepted in cycle {camera_txn.accept} "
                       f"{camera_walk} (leaf beat in cycle {leaf_end}) and went to "
                       f"{camera_frame}, display on root one: " + "; ".join(failures))
