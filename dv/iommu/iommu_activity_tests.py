from collections import Counter

import pyuvm

from bg_iommu_model import model as iommu
from bg_iommu_tb import IommuEnv, metric
from bg_top_tb import find_net
from command_tests import TIMEOUT_MS, ControlTest
from dma_tests import CAMERA, DISPLAY, issue

NUM_WALKERS = 2
DEVICES_BUSY = 0b11 << iommu.STATUS_DEV_BUSY

# Enables sampled every cycle, by hierarchical name under bg_iommu_top
WATCHED = (["u_stlb.u_sram.enable", "u_stlb.u_sram.write_enable", "wc_probe_bus.valid"] +
           [f"g_walker[{walker}].u_ptw.u_clock_gate.enable" for walker in range(NUM_WALKERS)] +
           [f"install_bus[{walker}].wc_valid" for walker in range(NUM_WALKERS)] +
           ["pte_axi_arvalid"])


class EnableWatch:
    """Notes which enables were ever high, and counts high cycles and toggles while measuring."""

    def __init__(self, dut):
        self.handles = {name: find_net(dut, name) for name in WATCHED}
        self.live = set()
        self.measuring = False
        self.cycles = 0
        self.high = Counter()
        self.toggles = Counter()
        self.first_high = {}
        self.previous = {}

    def __call__(self, env: IommuEnv, cycle: int):
        if env.in_reset:
            return
        values = {name: int(handle.value) for name, handle in self.handles.items()}
        self.live.update(name for name, value in values.items() if value)
        if not self.measuring:
            return
        self.cycles += 1
        for name, value in values.items():
            if value:
                self.high[name] += 1
                self.first_high.setdefault(name, cycle)
            if name in self.previous and value != self.previous[name]:
                self.toggles[name] += 1
        self.previous = values


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class IdleActivityTest(ControlTest):
    """Traffic on every channel, a fault and a command, then no enable toggles while idle."""

    async def body(self):
        settings = self.settings
        env = self.env
        await self.setup_control(settings["seed"], settings["pages"],
                                 tuple(settings["pte_latency"]))
        watch = EnableWatch(env.dut)
        env.monitors.append(watch)

        # TRAFFIC
        # Every page is walked, then hit, on both channels of both devices.
        for _ in range(2):
            bursts = []
            for device in (DISPLAY, CAMERA):
                for page in self.regions[device]:
                    bursts.append(issue(env, device, False, page, length=3, ident=1))
                    bursts.append(issue(env, device, True, page + 0x100, length=1, ident=2))
            for burst in bursts:
                await env.wait_for(burst, settings["limit"])
        unmapped = self.layout.region()
        issue(env, CAMERA, False, unmapped, ident=3)

        # A command while both devices stream
        for device in (DISPLAY, CAMERA):
            for page in self.regions[device]:
                issue(env, device, False, page + 0x200, length=7, ident=0)
        run = await self.start_command("pscid", pscid=self.pscids[DISPLAY])
        await self.finish_command(run, settings["limit"])
        await env.wait_idle(settings["limit"])
        await self.check_fault_queue_empty("after traffic")

        status = await env.read_register(iommu.REG_STATUS)
        if status & (iommu.STATUS_CMD_BUSY | DEVICES_BUSY):
            self.error(f"STATUS {status:#x} before the idle window, command or device busy")
        for name in WATCHED:
            if name not in watch.live:
                self.error(f"{name} was never high during the traffic, so its idle check "
                           f"counts for nothing")

        # IDLE WINDOW
        # The last install may follow the last response, so the window starts a little later.
        await env.wait_cycles(settings["settle_cycles"])
        watch.measuring = True
        await env.wait_cycles(settings["idle_cycles"])
        watch.measuring = False

        toggles = sum(watch.toggles.values())
        high = sum(watch.high.values())
        metric("idle_cycles", watch.cycles)
        metric("idle_toggles", toggles)
        metric("idle_high_cycles", high)
        if watch.cycles < settings["idle_cycles"]:
            self.error(f"idle window of {watch.cycles} cycles, {settings['idle_cycles']} "
                       f"expected")
        for name in WATCHED:
            if watch.high[name] or watch.toggles[name]:
                self.error(f"idle: {name} high for {watch.high[name]} cycles with "
                           f"{watch.toggles[name]} toggles, first high in cycle "
                           f"{watch.first_high.get(name)}")

        # The block still translates after the window.
        for device in (DISPLAY, CAMERA):
            await env.wait_for(issue(env, device, False, self.regions[device][0] + 0x300),
                               settings["limit"])
        await env.wait_idle(settings["limit"])
