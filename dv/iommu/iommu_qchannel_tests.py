from dataclasses import dataclass, field
from typing import List, Optional

import cocotb
import pyuvm

from bg_iommu_model import model as iommu
from bg_iommu_tb import IommuEnv, metric
from command_tests import TIMEOUT_MS, ControlTest, form_flags
from dma_tests import CAMERA, DISPLAY, issue

# Handshake inputs whose presentation must raise QACTIVE
PRESENTED = ("s0_axi_arvalid", "s0_axi_awvalid", "s0_axi_wvalid", "s1_axi_arvalid",
             "s1_axi_awvalid", "s1_axi_wvalid", "psel")
ADDRESS_READY = ("s0_axi_arready", "s0_axi_awready", "s1_axi_arready", "s1_axi_awready")


@dataclass
class QWatch:
    """Q-Channel outputs and the open ports, every cycle."""
    changes: List[tuple] = field(default_factory=list)      # (cycle, qaccept_n, qdeny)
    closed_from: Optional[int] = None
    open_while_closed: List[tuple] = field(default_factory=list)
    inactive: List[tuple] = field(default_factory=list)
    last: tuple = (None, None)

    def __call__(self, env: IommuEnv, cycle: int):
        dut = env.dut
        state = (int(dut.qaccept_n.value), int(dut.qdeny.value))
        if state != self.last:
            self.changes.append((cycle,) + state)
            self.last = state
        presented = [name for name in PRESENTED if int(getattr(dut, name).value)]
        if presented and not int(dut.qactive.value):
            self.inactive.append((cycle, presented))
        if self.closed_from is not None:
            ready = [name for name in ADDRESS_READY if int(getattr(dut, name).value)]
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
                ready.append("pready")
            if ready:
                self.open_while_closed.append((cycle, ready))


class QChannelBase(ControlTest):

    async def setup_q(self):
        settings = self.settings
        await self.setup_control(settings["seed"], 4, tuple(settings["pte_latency"]))
        self.q = QWatch()
        self.env.monitors.append(self.q)
        self.answers = {}

    async def request(self, label: str) -> tuple:
        """Drop QREQn and wait for the answer; returns (answer, cycle of the answer)."""
        env = self.env
        limit = self.settings["answer_limit"]
        env.dut.qreq_n.value = 0
        fell = env.cycle + 1
        for _ in range(limit):
            await env.wait_cycles(1)
            accept_n, deny = self.q.last
            if not accept_n or deny:
                break
        accept_n, deny = self.q.last
        if accept_n and not deny:
            self.error(f"{label}: no answer to QREQn within {limit} cycles")
            return None, None
        answer = "accept" if not accept_n else "deny"
        answered = self.q.changes[-1][0]

        # Ports stay closed while the answer stands
        self.q.closed_from = answered
        metric(f"q_{label}_answer", answer)
        metric(f"q_{label}_answer_cycles", answered - fell)
        self.answers[label] = answer
        return answer, answered

    async def release(self, label: str) -> Optional[int]:
        """Raise QREQn and wait for the block to run again; returns the cycles taken."""
        env = self.env
        limit = self.settings["answer_limit"]
        await env.wait_cycles(self.settings["dwell_cycles"])
        self.q.closed_from = None
        closed = list(self.q.open_while_closed)
        self.q.open_while_closed.clear()
        if closed:
            self.error(f"{label}: ports open while the Q-Channel answer stood: {closed[:4]}")
        env.dut.qreq_n.value = 1
        rose = env.cycle + 1
        for _ in range(limit):
            await env.wait_cycles(1)
            if self.q.last == (1, 0):
                cycles = self.q.changes[-1][0] - rose
                metric(f"q_{label}_release_cycles", cycles)
                return cycles
        self.error(f"{label}: QACCEPTn and QDENY not back to run within {limit} cycles")
        return None

    def expect(self, label: str, answer: Optional[str], wanted: str):
        if answer != wanted:
            self.error(f"{label}: Q-Channel answered {answer}, {wanted} expected")


@pyuvm.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
class QChannelTest(QChannelBase):
    """A stop request in each state of traffic, the wake clear and what survives it."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_q()
        display = self.regions[DISPLAY]
        camera = self.regions[CAMERA]

        # Warm both devices
        for device, pages in ((DISPLAY, display), (CAMERA, camera)):
            for page in pages:
                await env.wait_for(issue(env, device, False, page), settings["limit"])

        # Transaction open downstream
        env.rams[DISPLAY].hold_address(False, True)
        burst = issue(env, DISPLAY, False, display[0])
        await self.wait_presented(burst)
        answer, _ = await self.request("open_read")
        self.expect("open_read", answer, "deny")
        await self.release("open_read")
        env.rams[DISPLAY].hold_address(False, False)
        await env.wait_for(burst, settings["limit"])

        # W beats owed to an accepted AW
        burst = issue(env, CAMERA, True, camera[0], length=3, w_delay=settings["w_delay"])
        for _ in range(settings["limit"]):
            if burst.txn is not None:
                break
            await env.wait_cycles(1)
        answer, _ = await self.request("w_owed")
        self.expect("w_owed", answer, "deny")
        await self.release("w_owed")
        await env.wait_for(burst, settings["limit"])

        # Walk in flight
        env.pte_memory.set_latency(settings["slow_pte_latency"])
        page = self.fresh_page(CAMERA)
        reads = len(env.pte_reads)
        burst = issue(env, CAMERA, False, page)
        for _ in range(settings["limit"]):
            if len(env.pte_reads) > reads:
                break
            await env.wait_cycles(1)
        answer, _ = await self.request("walk")
        self.expect("walk", answer, "deny")
        await self.release("walk")
        await env.wait_for(burst, settings["limit"])
        env.pte_memory.set_latency(*settings["pte_latency"])

        # Command running with no traffic
        await env.write_register(iommu.REG_CMD_PSCID, self.pscids[DISPLAY])
        await env.write_register(iommu.REG_CMD, form_flags("pscid"))
        answer, answered = await self.request("command")
        await self.release("command")
        completed = self.watch.completion_after(self.watch.cmd_writes[-1])
        metric("q_command_completed_after_write", None if completed is None
               else completed - self.watch.cmd_writes[-1])
        if answer == "accept" and (completed is None or answered is None or
                                   completed >= answered - 1):
            self.error(f"command: accepted in cycle {answered} while the command written in "
                       f"cycle {self.watch.cmd_writes[-1]} ran until cycle {completed}")
        await env.write_register(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        await env.read_register(iommu.REG_STATUS)

        # Fault records and registers to survive the stop
        unmapped = self.layout.region()
        await env.wait_for(issue(env, DISPLAY, False, unmapped + 0x40, ident=3),
                           settings["limit"])
        await env.write_register(iommu.REG_CMD_PSCID, 0x1234)
        await env.write_register(iommu.REG_IRQ_ENABLE, iommu.IRQ_CMD_DONE | iommu.IRQ_FQ_OVERFLOW)
        kept = {}
        for address in (iommu.REG_IRQ_ENABLE, iommu.REG_CMD_PSCID, iommu.REG_FQ_STATUS,
                        iommu.REG_FQ_HEAD_INFO, iommu.REG_FQ_HEAD_ADDR_LO,
                        iommu.REG_FQ_HEAD_ADDR_HI) + tuple(
                            iommu.device_register(device, offset) for device in (0, 1)
                            for offset in (iommu.DEV_MODE, iommu.DEV_CTX_LO,
                                           iommu.DEV_CTX_HI)):
            kept[address] = await env.read_register(address)
        if kept[iommu.REG_FQ_STATUS] & 0xF != 1:
            self.error(f"one fault record expected before the stop, FQ_STATUS "
                       f"{kept[iommu.REG_FQ_STATUS]:#x}")

        # Idle: accept, closed ports, QACTIVE on presentation, wake clear
        await env.wait_cycles(settings["idle_cycles"])
        answer, _ = await self.request("idle")
        self.expect("idle", answer, "accept")
        accepted = env.cycle
        reads = len(env.pte_reads)
        read_during_stop = cocotb.start_soon(env.read_register(iommu.REG_IRQ_ENABLE))
        burst = issue(env, DISPLAY, False, display[1] + 0x80)
        await env.wait_cycles(settings["dwell_cycles"])
        if burst.txn is not None:
            self.error(f"AR accepted in cycle {burst.txn.accept} while stopped since cycle "
                       f"{accepted}")
        if read_during_stop.done():
            self.error("register read completed while stopped")
        await self.release("idle")
        await read_during_stop
        txn = await env.wait_for(burst, settings["limit"])
        walk_reads = len(env.pte_reads) - reads
        metric("q_wake_pte_reads", walk_reads)
        if walk_reads == 0:
            self.error(f"{txn.name()} after wake hit a translation cached before the stop")

        for address, value in kept.items():
            seen = await env.read_register(address)
            if seen != value:
                self.error(f"register {address:#x} reads {seen:#x} after wake, {value:#x} "
                           f"before the stop")
        await self.check_fault_queue_empty("after wake")

        if self.q.inactive:
            self.error(f"QACTIVE low while presented: {self.q.inactive[:4]}")
        metric("q_answers", ",".join(f"{key}={value}" for key, value in self.answers.items()))
        await env.wait_idle(settings["limit"])

    async def wait_presented(self, burst):
        for _ in range(self.settings["limit"]):
            if burst.txn is not None and burst.txn.presented is not None:
                return
            await self.env.wait_cycles(1)
        self.error("held read never presented downstream")
