import random
import sys
from collections import Counter
from pathlib import Path

import pyuvm
from cocotb.triggers import RisingEdge

from bg_model import sv39
from bg_model.sv39 import FAULT_NONE
from bg_top_tb import NUM_PORTS, BgTopEnv, current_build, find_net, metric, unpack
from top_tests import BgTest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "cases"))
import activity_trace  # noqa: E402

TIMEOUT_MS = 40

# Internal nets sampled every cycle, by hierarchical name under bg_tlb_top
SRAM_ENABLE = "u_stlb.u_sram.enable"
SRAM_WRITE = "u_stlb.u_sram.write_enable"
WC_PROBE = "wc_probe_bus.valid"
LOOKUP_GRANT = "lookup_bus.req_grant"


def walker_enable(walker):
    return f"g_walker[{walker}].u_ptw.u_clock_gate.enable"


def wc_install(walker):
    return f"install_bus[{walker}].wc_valid"


# MONITOR
class EnableMonitor:
    """Counts SRAM, walk-cache and walker activity, and watches the enables in idle phases."""

    def __init__(self, dut, num_walkers):
        self.handles = {name: find_net(dut, name) for name in
                        [SRAM_ENABLE, SRAM_WRITE, WC_PROBE, LOOKUP_GRANT]}
        self.walker_names = [walker_enable(w) for w in range(num_walkers)]
        self.install_names = [wc_install(w) for w in range(num_walkers)]
        for name in self.walker_names + self.install_names:
            self.handles[name] = find_net(dut, name)
        self.idle_names = ([SRAM_ENABLE, SRAM_WRITE] + self.walker_names + [WC_PROBE] +
                           self.install_names + ["m_axi_arvalid"])
        self.counting = False
        self.counts = Counter()
        self.live = set()
        self.grants = [0] * NUM_PORTS
        self.phase = None
        self.high = Counter()
        self.first_high = {}
        self.toggles = Counter()
        self.previous = {}

    def sample(self, seen, cycle):
        values = {name: int(handle.value) for name, handle in self.handles.items()}
        values["m_axi_arvalid"] = seen["arvalid"]

        if self.counting:
            enable = values[SRAM_ENABLE]
            write = values[SRAM_WRITE]
            self.counts["sram_reads"] += enable and not write
            self.counts["sram_writes"] += enable and write
            self.counts["wc_probes"] += values[WC_PROBE]
            self.counts["walker_enable_cycles"] += sum(values[n] for n in self.walker_names)
            self.counts["ar_transfers"] += seen["arvalid"] and seen["arready"]
            self.counts["cycles"] += 1
            for port, granted in enumerate(unpack(values[LOOKUP_GRANT], NUM_PORTS, 1)):
                self.grants[port] += granted
            self.live.update(name for name in self.idle_names if values[name])

        if self.phase is not None:
            for name in self.idle_names:
                value = values[name]
                if value:
                    self.high[(self.phase, name)] += 1
                    self.first_high.setdefault((self.phase, name), cycle)
                if name in self.previous and value != self.previous[name]:
                    self.toggles[(self.phase, name)] += 1
                self.previous[name] = value


# ENVIRONMENT
class ActivityEnv(BgTopEnv):
    def build_phase(self):
        super().build_phase()
        self.enables = None

    def check_axi(self, seen, cycle):
        super().check_axi(seen, cycle)
        if self.enables is not None and not self.in_reset:
            self.enables.sample(seen, cycle)


class TraceSource:
    """Hands each port the next request of its stream and notes when an array pass starts."""

    def __init__(self, settings):
        self.streams = [activity_trace.port_stream(settings, port) for port in range(NUM_PORTS)]
        self.waiting = [next(stream, None) for stream in self.streams]
        array = settings["array"]
        self.array_base = activity_trace.number(array["base"])
        self.array_end = self.array_base + array["bytes"]
        self.pass_length = array["bytes"] // array["element"]
        self.array_requests = [0] * NUM_PORTS
        self.pass_starts = [[] for _ in range(NUM_PORTS)]

    def finished(self, agent):
        return self.waiting[agent.port] is None

    def __call__(self, agent, cycle):
        port = agent.port
        item = self.waiting[port]
        if item is None:
            return None
        self.waiting[port] = next(self.streams[port], None)
        if self.array_base <= item["vaddr"] < self.array_end:
            if self.array_requests[port] % self.pass_length == 0:
                self.pass_starts[port].append(cycle)
            self.array_requests[port] += 1
        return item


def leaf_regions(settings, words, satps):
    """Region of the page behind every leaf PTE the trace can read, keyed by PTE address."""
    def read_pte(address):
        return words.get(address & ~0x7, 0), True

    page = activity_trace.PAGE
    number = activity_trace.number
    regions = {}
    for hart, satp in enumerate(satps):
        user = [("text", settings["text"]["base"], settings["text"]["pages"], page),
                ("array", settings["array"]["base"], settings["array"]["bytes"] // page, page),
                ("stack", settings["stack"]["base"], settings["stack"]["pages"], page)]
        kernel = [("kernel_data", settings["kernel_data"]["base"],
                   settings["kernel_data"]["pages"], page),
                  ("kernel_image", settings["kernel_image"]["base"],
                   settings["kernel_image"]["pages"], activity_trace.MEGA)]
        for region, base, count, size in user + kernel:
            for index in range(count):
                name = f"{region}{index}" if region.startswith("kernel") else f"hart{hart}.{region}"
                path = dict(sv39.pte_path(read_pte, satp, number(base) + index * size))
                regions[path[min(path)]] = name
    return regions


# TEST
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class ActivityTest(BgTest):
    """Read fraction on the two-hart trace, then no enable toggles while idle or stopped."""

    def build_phase(self):
        self.env = ActivityEnv("env", self)
        self.settings = activity_trace.load_settings()
        self.build = current_build()

    async def wait_for(self, condition, limit):
        for _ in range(limit):
            await RisingEdge(self.env.dut.clk)
            if self.env.seen is not None and condition(self.env.seen):
                return True
        return False

    async def body(self):
        settings = self.settings
        env = self.env
        sb = env.scoreboard
        words, satps = activity_trace.build_tables(settings)
        self.regions = leaf_regions(settings, words, satps)
        env.satp = list(satps)
        latency = settings["memory_latency"]
        env.count_misses()
        await env.start(words, None, (latency, latency), settings["seed"])
        monitor = EnableMonitor(env.dut, self.build.num_walkers)
        env.enables = monitor

        # TRACE
        source = TraceSource(settings)
        self.source = source
        for agent in env.ports:
            agent.rng = random.Random(settings["seed"] * NUM_PORTS + agent.port)
            agent.gap = settings["request_gap"]
            agent.ready_probability = settings["response_ready"]
            agent.source = source
        monitor.counting = True
        await self.drain(settings["drain_cycles"])
        for agent in env.ports:
            agent.source = None
        if sb.delivered:
            last_response = sb.delivered[-1][3]
            while env.cycle < last_response + settings["settle_cycles"]:
                await RisingEdge(env.dut.clk)
        monitor.counting = False
        self.report_reads(monitor)

        # IDLE AND STOPPED
        answer = settings["qchannel_answer_cycles"]
        monitor.phase = "idle"
        await env.wait_cycles(settings["idle_cycles"])
        monitor.phase = "entry"
        env.qreq_n = 0
        if not await self.wait_for(lambda seen: not seen["qaccept_n"] or seen["qdeny"], answer):
            sb.error(f"Q-Channel: no answer within {answer} cycles of qreq_n falling")
        elif env.seen["qdeny"]:
            sb.error("Q-Channel: idle block denied the stop request")
        monitor.phase = "stopped"
        await env.wait_cycles(settings["stopped_cycles"])
        monitor.phase = "exit"
        env.qreq_n = 1
        if not await self.wait_for(lambda seen: seen["qaccept_n"] and not seen["qdeny"], answer):
            sb.error(f"Q-Channel: no exit within {answer} cycles of qreq_n rising")
        monitor.phase = None
        self.report_idle(monitor)

        # TRANSLATION AFTER THE EXIT
        for agent in env.ports:
            stream = activity_trace.port_stream(settings, agent.port)
            for _ in range(settings["wake_requests"]):
                agent.items.append(next(stream))
        await self.drain(settings["drain_cycles"])

    def report_reads(self, monitor):
        sb = self.env.scoreboard
        counts = monitor.counts
        translations = sb.stats.responses
        reads = counts["sram_reads"] + counts["wc_probes"]
        fraction = reads / translations if translations else float("inf")
        metric("activity_translations", translations)
        metric("activity_stlb_reads", counts["sram_reads"])
        metric("activity_wc_probes", counts["wc_probes"])
        metric("activity_read_fraction", f"{fraction:.4f}")

        # Breakdown, reported without a limit
        for port in range(NUM_PORTS):
            metric(f"activity_lookups_port{port}", monitor.grants[port])
        metric("activity_stlb_writes", counts["sram_writes"])
        metric("activity_walker_enable_cycles", counts["walker_enable_cycles"])
        metric("activity_ar_transfers", counts["ar_transfers"])
        metric("activity_trace_cycles", counts["cycles"])
        self.report_leaf_reads()

        faults = sum(count for fault, count in sb.stats.faults.items() if fault != FAULT_NONE)
        if faults:
            sb.error(f"trace: {faults} responses with a fault, but every access of the trace is "
                     f"permitted")
        if not translations:
            sb.error("trace: no translation was delivered")
        elif fraction > self.settings["read_fraction_limit"]:
            sb.error(f"read fraction {fraction:.4f} ({reads} reads in {translations} "
                     f"translations) above {self.settings['read_fraction_limit']}")

    def report_leaf_reads(self):
        """Leaf PTE reads per region, first reads apart from repeated ones, and the array
        pass of the hart's data port at each repeated array read."""
        seen = set()
        first = Counter()
        again = Counter()
        for cycle, _arid, address in self.env.ar_log:
            region = self.regions.get(address)
            if region is None:
                continue
            if address not in seen:
                seen.add(address)
                first[region] += 1
                continue
            again[region] += 1
            if region.endswith("array"):
                starts = self.source.pass_starts[int(region[4]) * 2 + 1]
                again[f"{region}.pass{sum(1 for start in starts if start <= cycle)}"] += 1
        for region in sorted(set(first) | set(again)):
            metric(f"activity_leaf_reads.{region}",
                   f"{first[region]} first {again[region]} again")

    def report_idle(self, monitor):
        sb = self.env.scoreboard

        # A net that never rose during the trace may be the wrong one, so its idle check counts
        # for nothing.
        for name in monitor.idle_names:
            if name not in monitor.live:
                sb.error(f"{name} was never high during the trace")
        for phase in ("idle", "entry", "stopped", "exit"):
            high = sum(monitor.high[(phase, name)] for name in monitor.idle_names)
            toggles = sum(monitor.toggles[(phase, name)] for name in monitor.idle_names)
            metric(f"activity_{phase}_high_cycles", high)
            metric(f"activity_{phase}_toggles", toggles)
            for name in monitor.idle_names:
                if monitor.high[(phase, name)] or monitor.toggles[(phase, name)]:
                    sb.error(f"{phase}: {name} high for {monitor.high[(phase, name)]} cycles "
                             f"with {monitor.toggles[(phase, name)]} toggles, first high in "
                             f"cycle {monitor.first_high.get((phase, name))}")
