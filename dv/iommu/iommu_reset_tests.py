from typing import Dict, List

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

from bg_iommu_model import model as iommu
from bg_iommu_tb import DmaMaster, IommuEnv, metric
from command_tests import TIMEOUT_MS, ControlTest, Stream, form_flags
from dma_tests import CAMERA, DISPLAY

# Inputs a manager or subordinate could still present in the first reset cycle, before it
# takes the synchronous reset at the closing edge
FIRST_CYCLE_INPUTS = {
    "s0_axi": ("arvalid", "awvalid", "wvalid", "rready", "bready"),
    "s1_axi": ("arvalid", "awvalid", "wvalid", "rready", "bready"),
    "m0_axi": ("arready", "awready", "wready", "rvalid", "bvalid"),
    "m1_axi": ("arready", "awready", "wready", "rvalid", "bvalid"),
    "pte_axi": ("arready", "rvalid"),
}



# UPSTREAM MASTER ACROSS A RESET
# A reset clears the master's queues, but a write already taken from them by its AW or W
# feeder would still be sent afterwards. The feeders here drop such a write, so the master
# forgets everything from before the reset, as the reset rules require.
def _clear_with_generation(master: DmaMaster):
    master.generation = getattr(master, "generation", 0) + 1
    _master_clear(master)


async def _feed_aw_once_per_reset(master: DmaMaster):
    while True:
        while not master.writes_aw:
            await RisingEdge(master.clock)
        item = master.writes_aw.popleft()
        generation = getattr(master, "generation", 0)
        await master.wait_cycles(item.aw_delay)
        if getattr(master, "generation", 0) != generation:
            continue
        fields = item.fields
        beat = master.aw._transaction_obj()
        beat.awid, beat.awaddr, beat.awlen, beat.awsize = \
            fields["id"], fields["addr"], fields["len"], fields["size"]
        beat.awburst, beat.awlock, beat.awcache, beat.awprot, beat.awqos = \
            fields["burst"], fields["lock"], fields["cache"], fields["prot"], fields["qos"]
        master.sent[True].append(item)
        master.aw.send_nowait(beat)


async def _feed_w_once_per_reset(master: DmaMaster):
    while True:
        while not master.writes_w:
            await RisingEdge(master.clock)
        item = master.writes_w.popleft()
        generation = getattr(master, "generation", 0)
        await master.wait_cycles(item.w_delay)
        for index, (data, strb) in enumerate(zip(item.data, item.strb)):
            if getattr(master, "generation", 0) != generation:
                break
            beat = master.w._transaction_obj()
            beat.wdata, beat.wstrb, beat.wlast = data, strb, int(index == len(item.data) - 1)
            await master.w.send(beat)
        if getattr(master, "generation", 0) == generation:
            master.busy -= 1


_master_clear = DmaMaster.clear
DmaMaster.clear = _clear_with_generation
DmaMaster.feed_aw = _feed_aw_once_per_reset
DmaMaster.feed_w = _feed_w_once_per_reset

REGISTERS = (iommu.REG_STATUS, iommu.REG_IRQ_ENABLE, iommu.REG_IRQ_STATUS,
             iommu.REG_CMD_VADDR_LO, iommu.REG_CMD_VADDR_HI, iommu.REG_CMD_PSCID,
             iommu.REG_FQ_STATUS, iommu.REG_FQ_HEAD_INFO, iommu.REG_FQ_HEAD_ADDR_LO,
             iommu.REG_FQ_HEAD_ADDR_HI) + tuple(
                 iommu.device_register(device, offset) for device in (0, 1)
                 for offset in (iommu.DEV_MODE, iommu.DEV_CTX_LO, iommu.DEV_CTX_HI))


async def present_in_first_reset_cycle(env: IommuEnv) -> int:
    """Drive every handshake input high from the middle of the first reset cycle to its
    closing edge, as agents do that take the reset only at that edge. Returns the cycle."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        if not int(dut.rst_n.value):
            break
    cycle = env.cycle
    clear_sources(env)
    driven = []
    for prefix, names in FIRST_CYCLE_INPUTS.items():
        for name in names:
            handle = getattr(dut, f"{prefix}_{name}")
            handle.value = 1
            driven.append(handle)
    for prefix in ("m0_axi", "m1_axi"):
        getattr(dut, f"{prefix}_rlast").value = 1
    dut.pte_axi_rlast.value = 1
    dut.psel.value = 1
    dut.penable.value = 0
    driven.append(dut.psel)
    await RisingEdge(dut.clk)
    for handle in driven:
        handle.value = 0
    return cycle


async def reach_cycle(env: IommuEnv, cycle: int):
    """Return in the ReadWrite phase of the edge that starts `cycle`.

    The monitor counts cycles on the same edge, so the count is read only after every
    coroutine woken by the edge has run. Reading it straight after the edge can see the
    previous cycle and slip the caller by one."""
    while True:
        await RisingEdge(env.dut.clk)
        await ReadWrite()
        if env.cycle >= cycle:
            return


async def present_first_cycle_read(env: IommuEnv, end: int, vaddr: int, ident: int) -> int:
    """Hold an upstream AR from the first cycle after reset until ARREADY; returns the
    cycle of the handshake."""
    dut = env.dut
    await reach_cycle(env, end)
    clear_sources(env)
    fields = {"arid": ident, "araddr": vaddr, "arlen": 1, "arsize": 3, "arburst": 1,
              "arlock": 0, "arcache": 0b0010, "arprot": 0b010, "arqos": 0}
    for attempt in range(50):
        # The master's own source clears ARVALID once at its first edge out of reset, so
        # the value is written again after it.
        if attempt > 0:
            await ReadWrite()
        for name, value in fields.items():
            getattr(dut, f"s0_axi_{name}").value = value
        dut.s0_axi_arvalid.value = 1
        if attempt == 0:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value) or env.reset_ends[-1] != end or env.cycle != end:
                raise AssertionError(f"first access not in the first cycle after the reset "
                                     f"ending in cycle {end}")
        await RisingEdge(dut.clk)
        if env.scoreboard.txns[(DISPLAY, False)] and \
                env.scoreboard.txns[(DISPLAY, False)][0].accept is not None:
            dut.s0_axi_arvalid.value = 0
            return env.scoreboard.txns[(DISPLAY, False)][0].accept
    dut.s0_axi_arvalid.value = 0
    return None


async def read_in_first_cycle(env: IommuEnv, end: int, address: int) -> tuple:
    """APB read whose setup phase is the first cycle after reset; returns (data, cycles
    of the access phase)."""
    dut = env.dut
    await reach_cycle(env, end)
    if env.cycle != end:
        raise AssertionError(f"register read not in the first cycle after the reset ending in "
                             f"cycle {end}")
    dut.paddr.value = address
    dut.pwrite.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    for cycles in range(1, 51):
        await FallingEdge(dut.clk)
        ready = int(dut.pready.value)
        data = int(dut.prdata.value)
        await RisingEdge(dut.clk)
        if ready:
            dut.psel.value = 0
            dut.penable.value = 0
            return data, cycles
    dut.psel.value = 0
    dut.penable.value = 0
    return None, None


def clear_sources(env: IommuEnv):
    """Drop beats the upstream masters queued but did not send, which a reset forgets."""
    for master in env.masters:
        for source in (master.ar, master.aw, master.w):
            source.clear()


@pyuvm.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
class ResetTest(ControlTest):
    """Resets under streaming traffic with walks, downstream transactions and a command
    outstanding; handshakes presented in the first reset cycle; an access and a register
    read in the first cycle after reset; and a reset with QREQn low."""

    async def configure(self):
        env = self.env
        await self.enable()
        await env.write_register(iommu.REG_IRQ_ENABLE, iommu.IRQ_CMD_DONE)
        env.set_backpressure(**self.settings["backpressure"])

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], settings["pages"],
                                 tuple(settings["pte_latency"]))
        env.set_backpressure(**settings["backpressure"])
        rng = self.rng
        streams = [Stream(env, device, self.regions[device], rng, settings["depth"],
                          settings["gap"]) for device in (DISPLAY, CAMERA)]
        for stream in streams:
            cocotb.start_soon(stream.run())
        live: Dict[str, int] = {"walk": 0, "downstream": 0, "command": 0, "first_cycle": 0}
        first_latency: List[int] = []
        apb_waits: List[int] = []

        for number in range(settings["resets"]):
            await env.wait_cycles(rng.randrange(*settings["gap_cycles"]))

            # Fresh pages make walks, and a command may be running
            for device in (DISPLAY, CAMERA):
                page = self.fresh_page(device)
                stream = streams[device]
                stream.pages = self.regions[device] + [page]
            if rng.random() < settings["command_share"]:
                await env.write_register(iommu.REG_CMD, form_flags("global"))
            await env.wait_cycles(rng.randrange(*settings["settle_cycles"]))

            # What is live at the reset
            sb = env.scoreboard
            reads = [cycle for cycle, _, _ in env.pte_reads]
            beats = [cycle for cycle, _ in self.watch.pte_beats]
            live["walk"] += len(reads) > len(beats)
            live["downstream"] += any(txn.presented is not None and txn.completed is None
                                      for txn in sb.all_txns)
            live["command"] += bool(self.watch.cmd_writes) and \
                self.watch.completion_after(self.watch.cmd_writes[-1]) is None

            cycles = rng.choice(settings["reset_cycles"])
            for stream in streams:
                stream.running = False
            start = env.cycle + 1
            end = env.reset(cycles)
            clear_sources(env)
            presented = cocotb.start_soon(present_in_first_reset_cycle(env))
            first = cocotb.start_soon(present_first_cycle_read(env, end, self.regions[DISPLAY][0],
                                                               number % 16))
            apb = cocotb.start_soon(read_in_first_cycle(env, end,
                                                        iommu.device_register(DISPLAY,
                                                                              iommu.DEV_MODE)))
            accept = await first
            data, waited = await apb
            if await presented != start:
                self.error(f"reset {number}: inputs presented in cycle {presented.result()}, "
                           f"the first reset cycle is {start}")
            live["first_cycle"] += accept is not None
            if accept is None:
                self.error(f"reset {number}: AR presented from cycle {end} never accepted")
            else:
                first_latency.append(accept - end)
                if accept - end > settings["ready_within"]:
                    self.error(f"reset {number}: AR presented from cycle {end} accepted in "
                               f"cycle {accept}, ARREADY is due within "
                               f"{settings['ready_within']} cycles")
            if data is None:
                self.error(f"reset {number}: register read from cycle {end} never completed")
            else:
                apb_waits.append(waited)
                if data != 0:
                    self.error(f"reset {number}: DEV0_MODE reads {data:#x} in the first "
                               f"access after reset")

            # The first read meets a device that reset to Off
            txn = env.scoreboard.txns[(DISPLAY, False)][0] if \
                env.scoreboard.txns[(DISPLAY, False)] else None
            for _ in range(settings["limit"]):
                if txn is None or txn.completed is not None:
                    break
                await env.wait_cycles(1)
            if txn is not None and (txn.completed is None or txn.outcome is None or
                                    txn.outcome != iommu.Outcome(True, iommu.CAUSE_DISALLOWED)):
                self.error(f"reset {number}: {txn.name()} after reset ended with "
                           f"{txn.outcome}, an error with cause {iommu.CAUSE_DISALLOWED} "
                           f"expected from a device that is Off")

            # Registers at reset values, apart from the record of that read
            for address in REGISTERS:
                value = await env.read_register(address)
                expected = 0
                if address == iommu.REG_FQ_STATUS:
                    expected = 1
                elif address == iommu.REG_FQ_HEAD_INFO:
                    expected = iommu.CAUSE_DISALLOWED | (number % 16) << 24
                elif address == iommu.REG_FQ_HEAD_ADDR_LO:
                    expected = self.regions[DISPLAY][0] & 0xFFFF_FFFF
                elif address == iommu.REG_FQ_HEAD_ADDR_HI:
                    expected = self.regions[DISPLAY][0] >> 32
                elif address == iommu.REG_IRQ_STATUS:
                    expected = iommu.IRQ_FQ_NOT_EMPTY
                if value != expected:
                    self.error(f"reset {number}: register {address:#x} reads {value:#x}, "
                               f"{expected:#x} expected")
            await self.check_fault_queue_empty(f"reset {number}")

            # Traffic again
            await self.configure()
            for stream in streams:
                stream.bursts = []
                stream.running = True
                cocotb.start_soon(stream.run())

        for stream in streams:
            stream.running = False
        await env.wait_idle(settings["limit"])

        # Reset with QREQn low leaves the block stopped
        env.dut.qreq_n.value = 0
        end = env.reset(settings["reset_cycles"][-1])
        while env.cycle < end + settings["stopped_cycles"]:
            await env.wait_cycles(1)
        stopped = int(env.dut.qaccept_n.value) == 0 and int(env.dut.qdeny.value) == 0
        if not stopped:
            self.error(f"reset with QREQn low: QACCEPTn {env.dut.qaccept_n.value}, QDENY "
                       f"{env.dut.qdeny.value} after reset, stopped expected")
        env.dut.qreq_n.value = 1
        await env.wait_cycles(settings["stopped_cycles"])
        await self.configure()
        metric("reset_count", settings["resets"])
        for key, value in live.items():
            metric(f"reset_live_{key}", value)
        metric("reset_first_access_accept_max", max(first_latency) if first_latency else "none")
        metric("reset_first_register_wait_max", max(apb_waits) if apb_waits else "none")
        for key in ("walk", "downstream", "command", "first_cycle"):
            if not live[key]:
                self.error(f"no reset found a {key} case live")
        await env.wait_idle(settings["limit"])
