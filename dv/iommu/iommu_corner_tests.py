import json
from pathlib import Path
from typing import List, Optional

import cocotb
import pyuvm

from bg_iommu_model import model as iommu
from bg_iommu_model.model import CAUSE_DISALLOWED, CAUSE_TYPE_DISALLOWED, MODE_OFF
from bg_iommu_model.faultq import CHANNEL_ORDER
from bg_iommu_tb import IommuEnv, metric
from command_tests import TIMEOUT_MS, CommandRun, form_flags
from dma_tests import CAMERA, DISPLAY, FRAME, PROT_FETCH, issue
from iommu_qchannel_tests import QChannelBase, QWatch
from iommu_reset_tests import (clear_sources, present_first_cycle_read,
                               present_in_first_reset_cycle)

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "iommu_corner.json").read_text())

CHANNELS = list(CHANNEL_ORDER)
LABELS = {(DISPLAY, False): "display_ar", (DISPLAY, True): "display_aw",
          (CAMERA, False): "camera_ar", (CAMERA, True): "camera_aw"}

# Command boundary cases, rotated over the channels
IN_CORE = 0
IN_QUEUE = 1
PRESENTED = 2
DOWNSTREAM = 3
BOUNDARY_NAMES = ("core", "queue", "presented", "downstream")


class CloseWatch:
    """Cycle in which QREQn is first seen low and the first cycle after it with the display
    ARREADY low. With `unpause` set, the listed sources and the APB master are let go so
    that their first valid or PSEL falls in the cycle the ports close."""

    def __init__(self):
        self.fell: Optional[int] = None
        self.closed: Optional[int] = None
        self.offset: Optional[int] = None
        self.unpause: List[object] = []
        self.release_at: Optional[int] = None

    def __call__(self, env: IommuEnv, cycle: int):
        dut = env.dut
        if int(dut.qreq_n.value):
            self.fell = None
            self.closed = None
            return
        if self.fell is None:
            self.fell = cycle
            if self.unpause and self.offset is not None:
                self.release_at = cycle + self.offset - 1
        if self.closed is None and not int(dut.s0_axi_arready.value):
            self.closed = cycle
            if self.offset is None:
                self.offset = cycle - self.fell

        # A source let go now drives its first valid in the next cycle
        if self.release_at is not None and cycle >= self.release_at:
            for target in self.unpause:
                target.pause = False
            self.unpause = []
            self.release_at = None


@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class CornerCoverTest(QChannelBase):
    """Each corner of the test plan's cover list driven on purpose: every fault cause on
    every channel, error hand-off behind open transactions, full queues, the command
    boundary, W routing around errors, fault queue races, Q-Channel denies and a reset with
    everything open."""

    def build_phase(self):
        super().build_phase()
        self.settings = CASES[type(self).__name__]

    # HELPERS
    async def until(self, condition, what: str, limit: Optional[int] = None) -> bool:
        limit = limit or self.settings["limit"]
        for _ in range(limit):
            if condition():
                return True
            await self.env.wait_cycles(1)
        self.error(f"{what}: not seen within {limit} cycles")
        return False

    @staticmethod
    def presented(burst) -> bool:
        return burst.txn is not None and burst.txn.presented is not None

    @staticmethod
    def issued(burst) -> bool:
        return burst.txn is not None and burst.txn.issued is not None

    def hold_address(self, channel, hold: bool):
        device, write = channel
        self.env.rams[device].hold_address(write, hold)

    def hold_response(self, channel, hold: bool):
        device, write = channel
        ram = self.env.rams[device]
        source = ram.write_if.b_channel if write else ram.read_if.r_channel
        source.pause = hold

    async def wait_all(self, bursts):
        for burst in bursts:
            await self.env.wait_for(burst, self.settings["limit"])

    async def expect_causes(self, label: str, expected: List[tuple], ordered: bool = False):
        """Read the queue and compare (device, write, cause) of its records."""
        records, overflow = await self.check_fault_queue_empty(label)
        seen = [(record.device, bool(record.write), record.cause) for record in records]
        metric(f"corner_{label}_records", len(seen))
        if (seen if ordered else sorted(seen)) != (expected if ordered else sorted(expected)):
            self.error(f"{label}: records {seen}, expected {expected}")
        if overflow:
            self.error(f"{label}: overflow set with {len(records)} records")

    # FAULT CAUSES
    async def fault_causes(self):
        env = self.env
        regions = self.regions

        # Off on all four channels, accepted in one cycle
        for device in (DISPLAY, CAMERA):
            await env.program_device(device, MODE_OFF)
        bursts = [issue(env, device, write, 0x5000 + 0x40 * index, ident=index + 1)
                  for index, (device, write) in enumerate(CHANNELS)]
        await env.wait_idle(self.settings["limit"])
        accepts = {burst.txn.accept for burst in bursts if burst.txn is not None}
        if len(accepts) != 1:
            self.error(f"mode Off: four faults accepted in cycles {sorted(accepts)}, one "
                       f"cycle intended")
        await self.expect_causes("off", [(device, write, CAUSE_DISALLOWED)
                                         for device, write in CHANNELS], ordered=True)
        await self.enable()

        # Crossing bursts on all four channels
        for index, (device, write) in enumerate(CHANNELS):
            issue(env, device, write, regions[device][0] + FRAME - 64, 15, ident=index)
        await env.wait_idle(self.settings["limit"])
        await self.expect_causes("crossing", [(device, write, CAUSE_TYPE_DISALLOWED)
                                              for device, write in CHANNELS])

        # Page faults by access type
        expected = []
        for device in (DISPLAY, CAMERA):
            unmapped = self.layout.region()
            issue(env, device, False, unmapped, 1, ident=1)
            issue(env, device, False, unmapped + 0x100, 1, ident=2, prot=PROT_FETCH)
            issue(env, device, True, unmapped + 0x200, 1, ident=3)
            expected += [(device, False, 13), (device, False, 12), (device, True, 15)]
        await env.wait_idle(self.settings["limit"])
        await self.expect_causes("page", expected)

        # Access faults from an error on the leaf PTE read
        expected = []
        for device in (DISPLAY, CAMERA):
            for write, prot, cause in ((False, 0b010, 5), (False, PROT_FETCH, 1),
                                       (True, 0b010, 7)):
                vaddr = self.fresh_page(device)
                env.pte_error(env.tables.pte_address(self.pscids[device], vaddr, 0, False))
                issue(env, device, write, vaddr, 1, ident=4, prot=prot)
                expected.append((device, write, cause))
        await env.wait_idle(self.settings["limit"])
        await self.expect_causes("access", expected)

    # ERROR HAND-OFF BEHIND OPEN TRANSACTIONS
    async def error_behind_open(self):
        env = self.env
        hold = self.settings["hold_cycles"]
        expected = []
        for channel in CHANNELS:
            device, write = channel
            page = self.regions[device][1]
            self.hold_response(channel, True)
            first = issue(env, device, write, page + 0x40, 3, ident=2)
            error = issue(env, device, write, page + FRAME - 16, 3, ident=2)
            later = issue(env, device, write, page + 0x80, 0, ident=3)
            await self.until(lambda: self.issued(first), f"{LABELS[channel]} first issue")
            await env.wait_cycles(hold)
            early = error.txn.error_start if error.txn is not None else None
            self.hold_response(channel, False)
            await self.wait_all([first, error, later])
            expected.append((device, write, CAUSE_TYPE_DISALLOWED))
            if early is not None:
                self.error(f"{LABELS[channel]}: error response from cycle {early} while the "
                           f"earlier transaction's response was held downstream")
            if error.txn is not None and first.txn is not None and \
                    error.txn.error_start is not None and first.txn.completed is not None:
                metric(f"corner_handoff_{LABELS[channel]}_after_earlier",
                       error.txn.error_start - first.txn.completed)
        await self.expect_causes("handoff", expected)

    # FULL QUEUES
    async def full_queues(self):
        """Downstream AxREADY low on every channel with a burst of micro-TLB hits, then the
        responses held with 16 and more transactions sent per channel."""
        env = self.env
        settings = self.settings
        for channel in CHANNELS:
            await env.wait_for(issue(env, channel[0], channel[1], self.regions[channel[0]][0]),
                               settings["limit"])

        # Output queue and field FIFO full
        for channel in CHANNELS:
            self.hold_address(channel, True)
        bursts = {channel: [issue(env, channel[0], channel[1],
                                  self.regions[channel[0]][0] + 8 * index, ident=index % 4)
                            for index in range(settings["queue_burst"])]
                  for channel in CHANNELS}
        await env.wait_cycles(settings["hold_cycles"])
        for channel, sent in bursts.items():
            accepted = sum(1 for burst in sent if burst.txn is not None)
            presented = sum(1 for burst in sent if self.presented(burst))
            metric(f"corner_full_{LABELS[channel]}_accepted", accepted)
            if presented != 1:
                self.error(f"{LABELS[channel]}: {presented} transactions presented with "
                           f"AxREADY held low, the oldest alone expected")
        for channel in CHANNELS:
            self.hold_address(channel, False)
        await self.wait_all([burst for sent in bursts.values() for burst in sent])

        # Sixteen open per channel
        for channel in CHANNELS:
            self.hold_response(channel, True)
        bursts = {channel: [issue(env, channel[0], channel[1],
                                  self.regions[channel[0]][0] + 8 * index, ident=index % 4)
                            for index in range(settings["open_burst"])]
                  for channel in CHANNELS}
        await env.wait_cycles(settings["hold_cycles"] * 2)
        for channel, sent in bursts.items():
            accepted = sum(1 for burst in sent if burst.txn is not None)
            metric(f"corner_open_{LABELS[channel]}_accepted", accepted)
        for channel in CHANNELS:
            self.hold_response(channel, False)
        await self.wait_all([burst for sent in bursts.values() for burst in sent])

    # COMMAND BOUNDARY
    async def command_boundary(self, round_number: int):
        """Each channel holds an older translation in one place when a global command is
        written: in the core (a walk), in the output queue, presented, or downstream."""
        env = self.env
        settings = self.settings
        cases = {channel: (index + round_number) % 4 for index, channel in enumerate(CHANNELS)}
        older = {}
        walk = None
        for channel, case in cases.items():
            device, write = channel
            page = self.regions[device][2] + 0x200 * round_number
            await env.wait_for(issue(env, device, write, page), settings["limit"])
        for channel, case in cases.items():
            device, write = channel
            page = self.regions[device][2] + 0x200 * round_number
            if case == IN_QUEUE:
                self.hold_address(channel, True)
                older[channel] = [issue(env, device, write, page + 8 * index, ident=index)
                                  for index in range(3)]
            elif case == PRESENTED:
                self.hold_address(channel, True)
                older[channel] = [issue(env, device, write, page + 8)]
            elif case == DOWNSTREAM:
                self.hold_response(channel, True)
                older[channel] = [issue(env, device, write, page + 8, 3)]
        for channel, bursts in older.items():
            await self.until(lambda: self.presented(bursts[0]),
                             f"boundary {LABELS[channel]} presentation")
            if cases[channel] == DOWNSTREAM:
                await self.until(lambda: self.issued(bursts[0]),
                                 f"boundary {LABELS[channel]} issue")

        # The walk starts just before the command's write
        core_channel = next(channel for channel, case in cases.items() if case == IN_CORE)
        reads = len(env.pte_reads)
        walk = issue(env, core_channel[0], core_channel[1], self.fresh_page(core_channel[0]))
        await self.until(lambda: len(env.pte_reads) > reads, "boundary walk")
        run = await self.start_command("global")
        walk_pending = walk.txn is not None and walk.txn.presented is None
        await self.until(lambda: self.presented(walk), "boundary walk result")

        # Taken well after the core's done, so newer than the command
        await env.wait_cycles(settings["after_done_cycles"])
        newer = {channel: issue(env, channel[0], channel[1],
                                self.regions[channel[0]][3] + 0x40 * round_number)
                 for channel in older}
        await env.wait_cycles(settings["new_hold_cycles"])
        early = self.watch.completion_after(run.written)
        for channel in CHANNELS:
            self.hold_address(channel, False)
            self.hold_response(channel, False)
        await self.finish_command(run, settings["limit"])
        await self.wait_all([burst for bursts in older.values() for burst in bursts] +
                            list(newer.values()) + [walk])

        label = f"boundary round {round_number}"
        metric(f"corner_boundary_{round_number}_cases",
               ",".join(f"{LABELS[channel]}={BOUNDARY_NAMES[case]}"
                        for channel, case in cases.items()))
        metric(f"corner_boundary_{round_number}_walk_in_core_at_write", int(walk_pending))
        if not walk_pending:
            self.error(f"{label}: the walk of {LABELS[core_channel]} ended before the command "
                       f"was written")
        if early is not None:
            self.error(f"{label}: command completed in cycle {early} while older "
                       f"transactions were held")
        if run.completed is not None:
            self.check_older_done(run, label)
        for channel, burst in newer.items():
            txn = burst.txn
            older_done = [old.txn.completed for old in older[channel]
                          if old.txn is not None and old.txn.presented is not None and
                          old.txn.presented <= run.written]
            if txn is None or txn.presented is None or not older_done or \
                    None in older_done:
                continue
            if txn.presented <= max(older_done):
                self.error(f"{label}: {txn.name()} taken after the core's done was presented "
                           f"in cycle {txn.presented}, before the older transactions of "
                           f"{LABELS[channel]} completed in cycle {max(older_done)}")

    # TAKE IN THE CYCLE OF DONE
    async def boundary_take(self):
        """Micro-TLB hits on every channel, one per cycle, with the CMD write falling at
        several points of the stream, so that a take can meet the core's done."""
        env = self.env
        settings = self.settings
        pages = {channel: self.regions[channel[0]][3] + 0x800 for channel in CHANNELS}
        forms = (("pscid", 0, settings["other_pscid"]), ("vaddr", settings["other_vaddr"], 0),
                 ("global", 0, 0))
        for form, vaddr, pscid in forms:
            for delay in range(*settings["take_delays"]):
                for channel, page in pages.items():
                    await env.wait_for(issue(env, channel[0], channel[1], page),
                                       settings["limit"])
                await env.write_register(iommu.REG_CMD_VADDR_LO, vaddr & 0xFFFF_FFFF)
                await env.write_register(iommu.REG_CMD_VADDR_HI, vaddr >> 32)
                await env.write_register(iommu.REG_CMD_PSCID, pscid)
                bursts = [issue(env, channel[0], channel[1], page + 8 * index, ident=index % 4)
                          for channel, page in pages.items()
                          for index in range(settings["take_stream"])]
                await env.wait_cycles(delay)
                count = len(self.watch.cmd_writes)
                await env.write_register(iommu.REG_CMD, form_flags(form))
                if len(self.watch.cmd_writes) <= count:
                    await env.wait_cycles(1)
                run = CommandRun(form, self.watch.cmd_writes[-1], flags=form_flags(form))
                await self.finish_command(run, settings["limit"])
                await self.wait_all(bursts)
                if run.completed is not None:
                    self.check_older_done(run, f"take {form} delay {delay}")

    # W BEFORE ITS AW
    async def early_w(self):
        env = self.env
        settings = self.settings
        bursts = []
        for device in (DISPLAY, CAMERA):
            page = self.regions[device][1]
            bursts.append(issue(env, device, True, page + 0x300, 3, ident=5,
                                aw_delay=settings["aw_delay"]))
            bursts.append(issue(env, device, True, self.fresh_page(device) + 0x40, 7,
                                ident=6))
        await self.wait_all(bursts)
        for burst, label in zip(bursts, ("display_late_aw", "display_walk",
                                         "camera_late_aw", "camera_walk")):
            txn = burst.txn
            if txn is not None and txn.w_beats:
                metric(f"corner_early_w_{label}_first_beat_after_accept",
                       txn.w_beats[0][3] - txn.accept)

    # W DROPPED AROUND THE QUEUE HEAD
    async def dropped_w(self):
        env = self.env
        settings = self.settings
        expected = []
        for device in (DISPLAY, CAMERA):
            channel = (device, True)
            page = self.regions[device][1]
            crossing = page + FRAME - 16

            # Dropped while an older AW is still presented ahead of the error
            self.hold_address(channel, True)
            good = issue(env, device, True, page + 0x400, 3, ident=1)
            await self.until(lambda: self.presented(good), "drop before head: presentation")
            error = issue(env, device, True, crossing, 3, ident=2)
            await env.wait_cycles(settings["hold_cycles"])
            dropped = len(error.txn.w_beats) if error.txn is not None else 0
            metric(f"corner_drop_before_head_{device}_beats_taken", dropped)
            self.hold_address(channel, False)
            await self.wait_all([good, error])

            # Dropped while the error waits at the head for an older B
            self.hold_response(channel, True)
            good = issue(env, device, True, page + 0x480, 1, ident=1)
            await self.until(lambda: self.issued(good), "drop after head: issue")
            error = issue(env, device, True, crossing, 3, ident=2,
                          w_delay=settings["w_delay"])
            await env.wait_cycles(settings["w_delay"] + settings["hold_cycles"])
            if error.txn is not None and error.txn.error_start is not None:
                self.error(f"{error.txn.name()}: error B in cycle {error.txn.error_start} "
                           f"while an older B of the channel was held")
            self.hold_response(channel, False)
            await self.wait_all([good, error])
            expected += [(device, True, CAUSE_TYPE_DISALLOWED)] * 2
        await self.expect_causes("dropped_w", expected)

    # FAULT QUEUE RACES
    async def pop_races(self):
        """A record made in the cycle of a pop, at a queue holding one record and at a full
        queue. The pop and the fault are started at several offsets."""
        env = self.env
        sb = env.scoreboard
        for device in (DISPLAY, CAMERA):
            await env.program_device(device, MODE_OFF)
        for depth in (1, iommu.FAULT_QUEUE_DEPTH):
            met = 0
            dropped = 0
            for offset in range(*self.settings["pop_offsets"]):
                for index in range(depth):
                    await env.wait_for(issue(env, DISPLAY, False, 0x5000 + 8 * index,
                                             ident=index))
                if offset < 0:
                    burst = issue(env, CAMERA, True, 0x6000, ident=-offset)
                    await env.wait_cycles(-offset)
                pop = cocotb.start_soon(env.write_register(iommu.REG_FQ_POP, 0))
                if offset >= 0:
                    await env.wait_cycles(offset)
                    burst = issue(env, CAMERA, True, 0x6000, ident=offset)
                await pop
                await env.wait_idle(self.settings["limit"])
                txn = burst.txn
                if txn is not None and sb.exact_record_cycle(txn) and \
                        txn.accept + 1 in sb.fault_queue.pops:
                    met += 1
                # The pop removed a record unread, so these reads are checked by the
                # replay of the queue at the end rather than against the records in order.
                _, overflow = await env.read_fault_queue(check=False)
                dropped += overflow
                for entry in sb.unread_records():
                    entry.matched = True
                await env.write_register(iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW)
            metric(f"corner_pop_race_depth{depth}_met", met)
            metric(f"corner_pop_race_depth{depth}_overflows", dropped)
            if not met:
                self.error(f"pop race at {depth} records: no pop fell in the cycle of a "
                           f"record")
        await self.enable()

    # COMMAND WHILE BUSY
    async def command_while_busy(self):
        env = self.env
        page = self.regions[DISPLAY][0]
        await env.wait_for(issue(env, DISPLAY, False, page), self.settings["limit"])
        self.hold_address((DISPLAY, False), True)
        held = issue(env, DISPLAY, False, page + 0x10)
        await self.until(lambda: self.presented(held), "busy: presentation")
        run = await self.start_command("global")
        await env.write_register(iommu.REG_CMD, form_flags("pscid"))
        status = await env.read_register(iommu.REG_STATUS)
        wanted = iommu.STATUS_CMD_BUSY | iommu.STATUS_CMD_ERROR
        if status & wanted != wanted:
            self.error(f"CMD written while busy: STATUS {status:#x}, CMD_BUSY and CMD_ERROR "
                       f"expected")
        self.hold_address((DISPLAY, False), False)
        await self.finish_command(run, self.settings["limit"])
        await env.write_register(iommu.REG_STATUS, iommu.STATUS_CMD_ERROR)
        await env.wait_cycles(self.settings["hold_cycles"])
        status = await env.read_register(iommu.REG_STATUS)
        if status & wanted:
            self.error(f"after completion and clear: STATUS {status:#x}, and the ignored "
                       f"command must not run")
        irq_status = await env.read_register(iommu.REG_IRQ_STATUS)
        if irq_status & iommu.IRQ_CMD_DONE:
            self.error("CMD_DONE set again after the clear, so the ignored command ran")
        await env.wait_for(held, self.settings["limit"])

    # Q-CHANNEL DENIES
    async def deny(self, label: str):
        answer, _ = await self.request(label)
        self.expect(label, answer, "deny")
        await self.release(label)

    async def q_denies(self):
        env = self.env
        settings = self.settings
        close = CloseWatch()
        env.monitors.append(close)
        display = self.regions[DISPLAY]
        camera = self.regions[CAMERA]
        for device, pages in ((DISPLAY, display), (CAMERA, camera)):
            for write in (False, True):
                await env.wait_for(issue(env, device, write, pages[0]), settings["limit"])

        # Read open, its R held downstream
        self.hold_response((DISPLAY, False), True)
        burst = issue(env, DISPLAY, False, display[0] + 0x20, 1)
        await self.until(lambda: self.issued(burst), "read open: issue")
        await self.deny("read_open")
        metric("corner_q_close_offset", close.offset)
        self.hold_response((DISPLAY, False), False)
        await env.wait_for(burst, settings["limit"])

        # W owed to an accepted AW
        burst = issue(env, CAMERA, True, camera[0] + 0x40, 3, w_delay=settings["w_delay"])
        await self.until(lambda: burst.txn is not None, "W owed: AW acceptance")
        await self.deny("w_owed")
        await env.wait_for(burst, settings["limit"])

        # Walk in flight
        env.pte_memory.set_latency(settings["slow_pte_latency"])
        reads = len(env.pte_reads)
        burst = issue(env, DISPLAY, False, self.fresh_page(DISPLAY))
        await self.until(lambda: len(env.pte_reads) > reads, "walk: PTE read")
        await self.deny("walk")
        await env.wait_for(burst, settings["limit"])
        env.pte_memory.set_latency(*settings["pte_latency"])

        # Command running, nothing else. The fence target is a bound, not a length, so an
        # accept is wrong only when the command was still running at the answer.
        await env.wait_idle(settings["limit"])
        run = await self.start_command("pscid", pscid=self.pscids[CAMERA])
        answer, answered = await self.request("command")
        await self.release("command")
        await self.finish_command(run, settings["limit"])
        metric("corner_q_command_completed_after_answer", None if run.completed is None or
               answered is None else run.completed - answered)
        if answer == "accept" and (run.completed is None or answered is None or
                                   run.completed >= answered - 1):
            self.error(f"command: accepted in cycle {answered} while the command written in "
                       f"cycle {run.written} ran until cycle {run.completed}")

        # W beat presented with no AW
        await env.wait_idle(settings["limit"])
        burst = issue(env, DISPLAY, True, display[0] + 0x80, 1, aw_delay=settings["w_delay"])
        await env.wait_cycles(2)
        await self.deny("w_presented")
        await env.wait_for(burst, settings["limit"])

        # Address presented in the cycle the ports close
        await env.wait_idle(settings["limit"])
        if close.offset is None:
            self.error("the cycle in which the address ports close was never seen")
        else:
            source = env.masters[DISPLAY].ar
            source.pause = True
            burst = issue(env, DISPLAY, False, display[0] + 0xC0)
            close.unpause = [source]
            await self.request("address_presented")
            early = burst.txn is not None
            await self.release("address_presented")
            self.expect("address_presented", self.answers.get("address_presented"), "deny")
            if early:
                self.error(f"presented AR accepted in cycle {burst.txn.accept}, before the "
                           f"answer, so the case did not isolate a presented address")
            await env.wait_for(burst, settings["limit"])

            # PSEL presented in the same way
            await env.wait_idle(settings["limit"])
            env.apb.pause = True
            read = cocotb.start_soon(env.read_register(iommu.REG_FQ_STATUS))
            close.unpause = [env.apb]
            await self.request("psel_presented")
            done_early = read.done()
            await self.release("psel_presented")
            await read
            self.expect("psel_presented", self.answers.get("psel_presented"), "deny")
            if done_early:
                self.error("register read completed before the Q-Channel answer")

        # Idle accept and wake
        await env.wait_idle(settings["limit"])
        await env.wait_cycles(settings["idle_cycles"])
        answer, _ = await self.request("idle")
        self.expect("idle", answer, "accept")
        await self.release("idle")
        env.monitors.remove(close)
        if self.q.inactive:
            self.error(f"QACTIVE low while presented: {self.q.inactive[:4]}")
        metric("corner_q_answers",
               ",".join(f"{key}={value}" for key, value in self.answers.items()))

    # RESET WITH EVERYTHING OPEN
    async def reset_open(self):
        env = self.env
        settings = self.settings
        display = self.regions[DISPLAY]
        await env.wait_for(issue(env, DISPLAY, False, display[0]), settings["limit"])
        await env.wait_for(issue(env, DISPLAY, True, display[0]), settings["limit"])
        ram = env.rams[DISPLAY]
        sb = env.scoreboard

        # Downstream read burst stopped after its first beats
        read = issue(env, DISPLAY, False, display[0] + 0x100, 15, ident=1)
        await self.until(lambda: read.txn is not None and read.txn.beats > 0, "reset: R beat")
        ram.read_if.r_channel.pause = True

        # W burst stopped after its first downstream beats
        write = issue(env, DISPLAY, True, display[0] + 0x200, 15, ident=2)
        await self.until(lambda: sb.down_w_current[DISPLAY], "reset: W beat")
        ram.write_if.w_channel.pause = True

        # Command kept open by the read, and a walk in flight
        await env.write_register(iommu.REG_CMD, form_flags("global"))
        env.pte_memory.set_latency(settings["slow_pte_latency"])
        reads = len(env.pte_reads)
        issue(env, CAMERA, False, self.fresh_page(CAMERA))
        await self.until(lambda: len(env.pte_reads) > reads, "reset: walk")
        await env.wait_cycles(2)

        open_read = read.txn is not None and read.txn.completed is None
        open_write = write.txn is not None and write.txn.completed is None
        busy = await env.read_register(iommu.REG_STATUS) & iommu.STATUS_CMD_BUSY
        walking = len(env.pte_reads) > len([beat for beat in self.watch.pte_beats])
        metric("corner_reset_open", f"read={int(open_read)},write={int(open_write)},"
                                    f"command={int(bool(busy))},walk={int(walking)}")
        if not (open_read and open_write and busy and walking):
            self.error(f"reset: not everything open (read {open_read}, write {open_write}, "
                       f"command {bool(busy)}, walk {walking})")

        start = env.cycle + 1
        end = env.reset(settings["reset_cycles"])
        clear_sources(env)
        presented = cocotb.start_soon(present_in_first_reset_cycle(env))
        first = cocotb.start_soon(present_first_cycle_read(env, end, display[0] + 0x40, 9))
        if await presented != start:
            self.error(f"reset: inputs presented in cycle {presented.result()}, the first "
                       f"reset cycle is {start}")
        ram.read_if.r_channel.pause = False
        ram.write_if.w_channel.pause = False
        env.pte_memory.set_latency(*settings["pte_latency"])

        # The read from the first cycle after reset meets a device that is Off
        accept = await first
        metric("corner_reset_first_read_accept", None if accept is None else accept - end)
        if accept is None or accept - end > settings["ready_within"]:
            self.error(f"reset: AR presented from cycle {end} accepted in cycle {accept}, "
                       f"ARREADY is due within {settings['ready_within']} cycles")
        txn = sb.txns[(DISPLAY, False)][0] if sb.txns[(DISPLAY, False)] else None
        await self.until(lambda: txn is None or txn.completed is not None, "reset: first read")
        if txn is None or txn.outcome != iommu.Outcome(True, CAUSE_DISALLOWED):
            self.error(f"reset: first read after reset ended with "
                       f"{None if txn is None else txn.outcome}, cause {CAUSE_DISALLOWED} "
                       f"expected from a device that is Off")
        await self.expect_causes("after_reset", [(DISPLAY, False, CAUSE_DISALLOWED)])

        # Traffic again after the reset
        status = await env.read_register(iommu.REG_STATUS)
        if status:
            self.error(f"STATUS {status:#x} after reset, 0 expected")
        await self.enable()
        bursts = [issue(env, device, write, self.regions[device][0] + 0x300, 3, ident=7)
                  for device, write in CHANNELS]
        await self.wait_all(bursts)
        await self.check_fault_queue_empty("after reset")

    # TEST
    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], 4, tuple(settings["pte_latency"]))
        self.q = QWatch()
        env.monitors.append(self.q)
        self.answers = {}
        for channel in CHANNELS:
            await env.wait_for(issue(env, channel[0], channel[1], self.regions[channel[0]][0]),
                               settings["limit"])

        steps = [("fault_causes", self.fault_causes),
                 ("error_behind_open", self.error_behind_open),
                 ("full_queues", self.full_queues)]
        steps += [(f"boundary_{number}", lambda number=number: self.command_boundary(number))
                  for number in range(4)]
        steps += [("boundary_take", self.boundary_take),
                  ("early_w", self.early_w),
                  ("dropped_w", self.dropped_w),
                  ("pop_races", self.pop_races),
                  ("command_while_busy", self.command_while_busy),
                  ("q_denies", self.q_denies)]
        for name, step in steps:
            start = env.cycle
            await step()
            await env.wait_idle(settings["limit"])
            metric(f"corner_{name}_cycles", env.cycle - start)

        # Every fault queue read so far against the replayed queue
        await self.check_fault_queue_empty("before reset")
        await env.wait_cycles(2)
        env.scoreboard.check_fault_queue(env.cycle)

        start = env.cycle
        await self.reset_open()
        await env.wait_idle(settings["limit"])
        metric("corner_reset_open_cycles", env.cycle - start)
        await env.wait_cycles(2)
        env.scoreboard.check_fault_queue(env.cycle)
