import json
import random
from collections import Counter
from itertools import count
from pathlib import Path

import pyuvm

from bg_model import sv39
from bg_model.sv39 import PRIV_M, PTE_G, PTE_R, PTE_V, PTE_X
from bg_top_tb import NUM_HARTS, NUM_PORTS, PageTableRam, metric, share_slack
from coverage_tests import HeldArEnv
from fence_tests import (FORMS, OPEN_AFTER_RESET, PPN_FIELD, FenceBase, asid_of, small_vaddr,
                         standard_setup)
from qchannel_tests import Q_STATES, QBase, QMonitor
from top_tests import (Traffic, choose_access, current_build, fence_item, latency_range,
                       make_image, request, seeds_to_run)

CASES = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "reset.json").read_text())
TIMEOUT_MS = 200

Q_PHASES = ("Q_REQUEST", "Q_STOPPED", "Q_EXIT", "Q_DENIED", "Q_CONTINUE")
RESET_KINDS = ("walk", "ar_held", "r_beat", "fence", "backpressure", "random",
               "again") + Q_PHASES

# Conditions that must have been live at some reset of the run
REQUIRED_AT_RESET = ("read outstanding", "ar held", "r beat offered at reset",
                     "ar offered at reset", "fence running", "response held",
                     "qreq_n low at reset end", "presented in reset",
                     "presented in first reset cycle", "reset soon after reset") + Q_PHASES

# Outputs that are low in every reset cycle, the first one included
GATED_OUTPUTS = ("req_ready", "fence_ready", "rsp_valid", "fence_done")

# Cycles after a closing or stopped Q-Channel output in which fence_ready may still be low
Q_REOPEN_CYCLES = 4

TABLE_ENTRIES = 512


# MEMORY
class ResetMemory(PageTableRam):
    """PTE memory whose reset the environment drives.

    The subordinate takes the block's synchronous reset at the first rising edge with rst_n
    low, so it can still offer ARREADY and an R beat in the first reset cycle, when the
    block's ARVALID and RREADY are already low. It can also be reset when rst_n falls, as
    with an asynchronously asserted ARESETn.
    """

    def __init__(self, dut, clock, seed=0, snapshot=False):
        super().__init__(dut, clock, None, seed=seed, snapshot=snapshot)

    def hold(self, state):
        for part in (self, self.ar_channel, self.r_channel):
            part.assert_reset(state)


# ENVIRONMENT
class ResetEnv(HeldArEnv):
    """Environment with a memory reset at the reset edge or at the fall of rst_n, early
    presentation in reset, and checks of the first cycle around each reset."""

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.memory_reset_at_edge = True
        self.force_ar_hold = False
        self.held_ports = set()
        self.early_items = {}          # agent -> item presented from a reset cycle on
        self.first_qreq_n = 1
        self.at_reset = Counter()
        self.reset_log = []
        self.q_closed = set()
        self.ar_before_reset = False
        self.reset_transfers = 0

    def page_table_memory(self, seed) -> ResetMemory:
        memory = ResetMemory(self.dut, self.dut.clk, seed=seed, snapshot=self.snapshot_reads)
        memory.hold(True)
        return memory

    async def start(self, *args, **kwargs):
        self.cycle_hooks.append(self.reset_hook)
        self.monitors.append(self.reset_monitor)
        await super().start(*args, **kwargs)

    # RESET SIDE EFFECTS
    def reset_hook(self, bench, cycle):
        first_reset_cycle = self.in_reset and cycle == self.reset_starts[-1]
        edge = self.reset_starts[-1] + 1
        if first_reset_cycle and not self.memory_reset_at_edge:
            self.ram.hold(True)
        if cycle == edge and self.memory_reset_at_edge:
            self.ram.hold(True)

        if self.in_reset:
            for agent, item in self.early_items.items():
                if cycle >= item["from"]:
                    item.setdefault("presented", cycle)
                    agent.current = item
            return

        if cycle == self.reset_ends[-1]:
            self.first_qreq_n = self.driven["qreq_n"]
            self.note_reset({"qreq_n low at reset end": not self.first_qreq_n,
                             "presented in reset": any("presented" in item for item in
                                                       self.early_items.values())})
            self.ram.hold(False)
            self.force_ar_hold = False
            for port in self.held_ports:
                self.ports[port].ready_override = None
            self.held_ports.clear()
            self.early_items.clear()

    # CHECKS AND RECORDS AROUND RESET
    def reset_monitor(self, bench, seen, cycle):
        sb = self.scoreboard
        if seen["qaccept_n"] == 0 or seen["qdeny"] or self.driven["qreq_n"] == 0:
            self.q_closed.update(range(cycle, cycle + Q_REOPEN_CYCLES))

        # qactive is combinational, so it follows a presentation in reset as well
        presented = any(self.driven["req_valid"]) or any(self.driven["fence_valid"])
        if self.in_reset and presented and not seen["qactive"]:
            sb.error(f"cycle {cycle}: qactive low in reset with a request or fence presented")

        if self.in_reset:
            self.check_reset_cycle(seen, cycle)

        # Last cycle before reset
        if not self.in_reset and cycle + 1 == self.reset_window[0]:
            self.ar_before_reset = bool(seen["arvalid"] and not seen["arready"])
            state = Q_STATES.get((self.driven["qreq_n"], seen["qaccept_n"], seen["qdeny"]))
            found = {
                "read outstanding": bool(self.reads),
                "ar held": bool(seen["arvalid"] and not seen["arready"]),
                "fence running": bool(sb.open_fence),
                "response held": any(seen["rsp_valid"][port] and not self.ports[port].rsp_ready
                                     for port in range(NUM_PORTS)),
                "request queued": sb.outstanding() > 0,
            }
            if state in Q_PHASES:
                found[state] = True
            self.note_reset(found)

        # First reset cycle, with the memory still running when it resets at the edge
        if self.in_reset and cycle == self.reset_starts[-1] and cycle:
            self.note_reset({"ar offered at reset": self.ar_before_reset and
                             bool(seen["arready"]),
                             "r beat offered at reset": bool(seen["rvalid"]),
                             "presented in first reset cycle":
                                 any(self.driven["req_valid"]) or any(self.driven["fence_valid"])})

        # Every output but qactive is a flop that took the reset at the last reset edge
        if not self.in_reset and cycle == self.reset_ends[-1]:
            self.check_reset_outputs(seen, cycle, "in the first cycle after reset")

    def check_reset_cycle(self, seen, cycle):
        """Every ready and valid output is low in each reset cycle, so nothing is transferred
        whatever the hart and the memory present."""
        sb = self.scoreboard
        first = cycle == self.reset_starts[-1]
        where = "the first reset cycle" if first else "reset"
        if first:
            for name in GATED_OUTPUTS:
                if any(seen[name]):
                    sb.error(f"cycle {cycle}: {name} {seen[name]} in {where}")
            if seen["arvalid"]:
                sb.error(f"cycle {cycle}: arvalid high in {where}")
        if seen["rready"]:
            sb.error(f"cycle {cycle}: rready high in {where}")

        transfers = []
        for port in range(NUM_PORTS):
            if self.driven["req_valid"][port] and seen["req_ready"][port]:
                transfers.append(f"request on port {port}")
            if seen["rsp_valid"][port] and self.ports[port].rsp_ready:
                transfers.append(f"response on port {port}")
        for hart in range(NUM_HARTS):
            if self.driven["fence_valid"][hart] and seen["fence_ready"][hart]:
                transfers.append(f"fence of hart {hart}")
            if seen["fence_done"][hart]:
                transfers.append(f"fence_done of hart {hart}")
        if seen["arvalid"] and seen["arready"]:
            transfers.append("AR")
        if seen["rvalid"] and seen["rready"]:
            transfers.append("R beat")
        if transfers:
            self.reset_transfers += len(transfers)
            sb.error(f"cycle {cycle}: {', '.join(transfers)} transferred in {where}")

    def note_reset(self, found):
        for name, live in found.items():
            if live:
                self.at_reset[name] += 1


# STIMULUS
class PausableTraffic(Traffic):
    """Traffic that a power-down request can pause until the block is idle."""

    paused = False

    def __call__(self, agent, cycle):
        if self.paused:
            return None
        return super().__call__(agent, cycle)


class PowerController:
    """Q-Channel controller that asks for power-down at random, under traffic for a deny or
    after draining it for an accept, and can reset the block as a chosen phase begins."""

    def __init__(self, test, rng, settings):
        self.test = test
        self.rng = rng
        self.rate = settings["qchannel_rate"]
        self.accept_share = settings["accept_share"]
        self.dwell = settings["stop_dwell"]
        self.quiet_limit = settings["quiet_limit"]
        self.enabled = True
        self.mode = None
        self.target = None
        self.started = 0
        self.wait = 0
        self.previous = None
        self.outcomes = Counter()

    def on_reset(self):
        self.mode = None
        self.wait = 0
        self.previous = None
        self.test.pause(False)

    def quiet(self, bench):
        sb = bench.scoreboard
        return (all(agent.current is None and not agent.items for agent in bench.ports)
                and all(agent.idle() for agent in bench.fences)
                and not sb.outstanding() and not sb.open_fence and not bench.reads)

    def reached(self, phase):
        if self.target == phase:
            self.target = None
            short = phase in ("Q_REQUEST", "Q_EXIT", "Q_CONTINUE")
            delay = self.rng.randint(0, 1 if short else 3)
            self.wait = max(self.wait, delay + 2)
            self.test.scheduler.fire(delay)

    def __call__(self, bench, cycle):
        if bench.in_reset or bench.seen is None:
            return
        state = Q_STATES.get((bench.qreq_n, bench.seen["qaccept_n"], bench.seen["qdeny"]))
        entered = state != self.previous
        self.previous = state
        if entered and state in ("Q_STOPPED", "Q_DENIED"):
            self.outcomes[state] += 1
            low, high = self.dwell if state == "Q_STOPPED" else (0, 4)
            self.wait = self.rng.randint(low, high)
            self.reached(state)
            return
        if self.wait:
            self.wait -= 1
            return

        if state in ("Q_STOPPED", "Q_DENIED"):
            bench.qreq_n = 1
            self.mode = None
            self.test.pause(False)
            self.reached("Q_EXIT" if state == "Q_STOPPED" else "Q_CONTINUE")
        elif state == "Q_RUN":
            self.run(bench, cycle)

    def run(self, bench, cycle):
        rng = self.rng
        if self.mode is None:
            if self.target is None and not (self.enabled and self.test.scheduler.open() and
                                            rng.random() < self.rate):
                return
            if self.target in ("Q_STOPPED", "Q_EXIT"):
                self.mode = "accept"
            elif self.target in ("Q_DENIED", "Q_CONTINUE"):
                self.mode = "deny"
            else:
                self.mode = "accept" if rng.random() < self.accept_share else "deny"
            self.started = cycle
            self.test.pause(self.mode == "accept")
            return
        if self.mode == "accept" and not self.quiet(bench):
            if cycle - self.started > self.quiet_limit:
                self.mode = None
                self.test.pause(False)
            return
        bench.qreq_n = 0
        self.reached("Q_REQUEST")


class ResetScheduler:
    """Chooses each reset's moment by the condition it must land in, asserts it for 1 to 4
    cycles, and checks the request and fence presented in the first cycle after it."""

    def __init__(self, test, rng, settings, image):
        self.test = test
        self.rng = rng
        self.settings = settings
        self.image = image
        rounds = -(-settings["resets_per_seed"] // len(RESET_KINDS))
        self.plan = []
        for _ in range(rounds):
            kinds = list(RESET_KINDS)
            rng.shuffle(kinds)
            self.plan += kinds
        if self.plan[0] == "again":
            self.plan.append(self.plan.pop(0))
        self.plan = self.plan[:settings["resets_per_seed"]]
        self.state = "settle"
        self.pending = []
        self.since = 0
        self.wait = 0
        self.kind = None
        self.done = False
        self.kinds_done = Counter()

    def open(self):
        return self.state in ("gap", "armed") and not self.done

    def fire(self, delay):
        if self.state != "armed":
            return
        self.state = "delay"
        self.wait = delay
        if delay == 0:
            self.trigger(self.test.env)

    def __call__(self, bench, cycle):
        if self.state == "reset":
            if bench.in_reset:
                if cycle == bench.reset_starts[-1]:
                    self.in_reset(bench, cycle)
            elif self.plan and self.plan[0] == "again":
                # Again while the ports are still opening, which drops this reset's checks
                self.kind = self.plan.pop(0)
                self.pending = []
                self.state = "delay"
                self.wait = self.rng.randint(0, OPEN_AFTER_RESET + 1)
            else:
                self.state = "settle"
                self.since = cycle
        elif self.state == "settle":
            if self.settled(bench, cycle):
                if not self.plan:
                    self.done = True
                    self.state = "idle"
                else:
                    self.state = "gap"
                    self.wait = self.rng.randint(*self.settings["gap_cycles"])
        elif self.state == "gap":
            if self.wait:
                self.wait -= 1
            else:
                self.arm(bench, cycle)
        elif self.state == "armed":
            if self.condition(bench):
                if self.kind == "ar_held" and self.rng.random() < 0.5:
                    # ARREADY rises again, so the AR is taken around the reset edge
                    bench.force_ar_hold = False
                    self.fire(1)
                elif self.kind not in Q_PHASES:
                    self.fire(self.rng.randint(*self.delays()))
            elif cycle - self.since > self.settings["arm_limit"]:
                bench.scoreboard.error(f"testbench: reset condition {self.kind} not reached in "
                                       f"{self.settings['arm_limit']} cycles")
                self.test.controller.target = None
                self.trigger(bench)
        elif self.state == "delay":
            if self.wait:
                self.wait -= 1
            if not self.wait:
                self.trigger(bench)

    # CHOOSING THE MOMENT
    def arm(self, bench, cycle):
        self.kind = self.plan.pop(0)
        self.state = "armed"
        self.since = cycle
        if self.kind in Q_PHASES:
            self.test.controller.target = self.kind
        elif self.kind == "ar_held":
            bench.force_ar_hold = True
        elif self.kind == "fence":
            idle = [agent for agent in bench.fences if agent.idle()]
            if idle:
                agent = self.rng.choice(idle)
                agent.items.append(self.test.random_fence(agent.hart, cycle + 1))

    def condition(self, bench):
        seen = bench.seen
        if self.kind == "walk":
            return bool(bench.reads)
        if self.kind == "ar_held":
            return bench.ar_waiting is not None
        if self.kind == "r_beat":
            return any(read.due <= bench.ram.falls + 1 for read in bench.ram.waiting)
        if self.kind == "fence":
            return bool(bench.scoreboard.open_fence)
        if self.kind == "backpressure":
            held = [port for port in range(NUM_PORTS)
                    if seen["rsp_valid"][port] and not bench.ports[port].rsp_ready]
            for port in held:
                bench.ports[port].ready_override = lambda now: 0
                bench.held_ports.add(port)
            return bool(held)
        return self.kind == "random"

    def delays(self):
        if self.kind in ("r_beat", "fence"):
            return (0, 0)
        return (0, 3)

    # RESET
    def trigger(self, bench):
        rng = self.rng
        length = rng.randint(*self.settings["reset_cycles"])
        bench.memory_reset_at_edge = self.kind in ("r_beat", "ar_held") or \
            rng.random() < self.settings["memory_reset_at_edge"]
        self.first = bench.reset(length)
        self.length = length
        self.state = "reset"
        self.kinds_done[self.kind] += 1
        if self.kind == "again":
            bench.at_reset["reset soon after reset"] += 1
        bench.reset_log.append((self.kind, bench.cycle + 1, length,
                                "edge" if bench.memory_reset_at_edge else "fall"))
        self.test.controller.on_reset()
        self.test.controller.target = None

    def in_reset(self, bench, cycle):
        """Changes made while the block is in reset, and what it meets when reset ends."""
        test = self.test
        rng = self.rng
        settings = self.settings
        changed = test.change_tables(rng, settings["changes_per_reset"])
        if rng.random() < settings["asid_swap"]:
            test.swap_asids(rng)
        bench.ram.set_latency(*rng.choice(settings["memory_latencies"]))
        if bench.qreq_n == 0 and rng.random() < settings["wake_in_reset"]:
            wake = rng.randint(cycle, self.first - 1)
            test.at_cycle(wake, lambda env, now: setattr(env, "qreq_n", 1))

        # Requests on every port and fences from one or both harts as reset ends
        self.pending = []
        self.first_cycle = rng.random() < settings["first_cycle"]
        for agent in bench.ports:
            satp = bench.satp[agent.hart]
            mine = [vaddr for other, vaddr in changed
                    if sv39.satp_ppn(other) == sv39.satp_ppn(satp)]
            if mine and rng.random() < 0.5:
                vaddr = rng.choice(mine)
                bench.at_reset["first request to a changed page"] += 1
            else:
                vaddr = rng.choice(test.targets(satp)).vaddr
            access = choose_access(bench.history.reader(cycle), satp, vaddr, agent.port, rng)
            item = request(vaddr, *access, at=self.first, tag=next(test.tags))
            self.present(bench, agent, item, cycle)
            self.pending.append(("request", agent, item))
        harts = rng.choice([(0,), (1,), (0, 1)])
        for hart in harts:
            agent = bench.fences[hart]
            item = test.random_fence(hart, self.first)
            self.present(bench, agent, item, cycle)
            self.pending.append(("fence", agent, item))

    def present(self, bench, agent, item, cycle):
        # The hooks that show early items have run in this cycle, so the agent takes an item
        # for the first reset cycle directly.
        if self.first_cycle:
            item["from"] = cycle
            item["presented"] = cycle
            agent.current = item
            bench.early_items[agent] = item
        elif self.first - cycle > 1 and self.rng.random() < self.settings["early"]:
            item["from"] = self.rng.randint(cycle + 1, self.first - 1)
            bench.early_items[agent] = item
        else:
            agent.items.appendleft(item)

    def settled(self, bench, cycle):
        sb = bench.scoreboard
        left = []
        for what, agent, item in self.pending:
            if what == "request":
                record = self.test.record(item["tag"])
                if record is None or not hasattr(record, "delivered"):
                    left.append((what, agent, item))
                    continue
                accept = record.accept
            else:
                fence = next((fence for fence in agent.completed
                              if fence.presented == item.get("presented") and
                              fence.accept >= self.first), None)
                if fence is None:
                    left.append((what, agent, item))
                    continue
                accept = fence.accept
            if bench.first_qreq_n and accept - self.first > OPEN_AFTER_RESET:
                sb.error(f"{what} presented in the first cycle after the reset ending in cycle "
                         f"{self.first} accepted in cycle {accept}, more than "
                         f"{OPEN_AFTER_RESET} cycles later with qreq_n high")
        self.pending = left
        if not left:
            return True
        if cycle - self.since > self.settings["settle_limit"]:
            names = [f"{what} of {'port' if what == 'request' else 'hart'} "
                     f"{getattr(agent, 'port', getattr(agent, 'hart', None))}"
                     for what, agent, _ in left]
            sb.error(f"after the reset ending in cycle {self.first}: {', '.join(names)} of the "
                     f"first cycle not answered within {self.settings['settle_limit']} cycles")
            self.pending = []
            return True
        return False


# TEST
@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class ResetRandomTest(QBase):
    """Random traffic, fences, satp switches, AXI errors, held ARREADY, backpressure and
    Q-Channel handshakes, with rst_n asserted in chosen conditions at random moments."""

    def build_phase(self):
        self.env = ResetEnv("env", self)
        self.build = current_build()
        self.settings = CASES[type(self).__name__]
        self.sets = self.build.stlb_sets
        self.tags = count(1)
        self.tables = None
        self.monitor = QMonitor()
        self.env.monitors.append(self.monitor)
        self.traffic = None
        self.paused = False
        self.scheduler = None
        self.controller = None

    # STIMULUS HELPERS
    def pause(self, paused):
        self.paused = paused
        if self.traffic is not None:
            self.traffic.paused = paused

    def targets(self, satp):
        """Targets under the root of satp, whichever ASID it carries."""
        mapped, faulting = self.traffic.by_root.get(sv39.satp_ppn(satp), ([], []))
        return mapped + faulting or self.image.mapped

    def random_fence(self, hart, at):
        rng = self.rng
        satp = self.env.satp[hart]
        target = rng.choice(self.targets(satp))
        asid = sv39.satp_asid(satp) if rng.random() < 0.8 else rng.randrange(4)
        return fence_item(rng.choice(FORMS), target.vaddr, asid, at)

    def fence_stimulus(self, bench, cycle):
        if self.paused or self.scheduler.done:
            return
        for agent in bench.fences:
            if agent.idle() and self.rng.random() < self.settings["fence_rate"]:
                agent.items.append(self.random_fence(agent.hart, cycle + 1))

    def arready_pattern(self, rng):
        while True:
            yield self.env.force_ar_hold or rng.random() < self.settings["arready_low"]

    def hart_sets(self, image, swapped):
        """satp choices of each hart. The swapped sets give each root the other's ASID,
        which is legal only because reset has cleared every cached translation."""
        sets = [image.satps[:2], image.satps[1:]]
        if swapped:
            sets = [[sv39.satp_value(sv39.SATP_MODE_SV39, sv39.satp_asid(pair[1 - index]),
                                     sv39.satp_ppn(pair[index])) for index in range(2)]
                    for pair in sets]
        return sets

    def swap_asids(self, rng):
        self.swapped = not self.swapped
        sets = self.hart_sets(self.image, self.swapped)
        for hart in range(NUM_HARTS):
            self.traffic.hart_satps[hart] = sets[hart]
            self.env.satp[hart] = rng.choice(sets[hart])
        self.env.at_reset["asid swap"] += 1

    # PAGE-TABLE CHANGES IN RESET
    def has_global(self, words):
        return any(self.env.history.value(address, self.env.cycle) & PTE_G for address in words)

    def level0_table(self, satp, vaddr):
        path = dict(sv39.pte_path(self.now_reader(), satp, vaddr))
        if 0 not in path:
            return None
        return path[1], path[0] & ~(TABLE_ENTRIES * sv39.PTE_BYTES - 1)

    def change_tables(self, rng, changes):
        """Change the PTEs of recently translated pages without a fence. Only the new values
        are legal after reset. Pages on a global path are left alone, because a global
        mapping must stay the same in every address space."""
        env = self.env
        recent = [r for r in env.requests[-200:] if r.priv != PRIV_M and
                  sv39.satp_mode(r.satp) == sv39.SATP_MODE_SV39]
        changed = []
        for _ in range(4 * changes):
            if not recent or len(changed) >= changes:
                break
            record = rng.choice(recent)
            satp, vaddr = record.satp, record.vaddr
            path = [address for _, address in sv39.pte_path(self.now_reader(), satp, vaddr)]
            if self.has_global(path):
                continue
            leaf = env.history.value(path[-1], env.cycle)
            kind = rng.choice(("move", "valid", "table"))
            if kind == "table":
                here = self.level0_table(satp, vaddr)
                other = rng.choice(recent)
                there = self.level0_table(other.satp, other.vaddr)
                if here is None or there is None or here[1] == there[1]:
                    continue
                tables = [table + index * sv39.PTE_BYTES for table in (here[1], there[1])
                          for index in range(TABLE_ENTRIES)]
                if self.has_global(tables):
                    continue
                pointer = env.history.value(here[0], env.cycle)
                env.load_words({here[0]: (pointer & ~PPN_FIELD) |
                                ((there[1] >> 12) << sv39.PTE_PPN_SHIFT)})
            elif kind == "valid":
                if not leaf & (PTE_R | PTE_X):
                    continue
                env.load_words({address: env.history.value(address, env.cycle) ^ PTE_V
                                for address in self.leaf_words(satp, vaddr)})
            else:
                if not leaf & PTE_V or not leaf & (PTE_R | PTE_X):
                    continue
                self.move(satp, vaddr)
            env.at_reset[f"table change {kind}"] += 1
            changed.append((satp, vaddr))
        return changed

    def hold_reason(self, fence, cycle, since, acceptances, waiting):
        env = self.env
        for start, end in zip(env.reset_starts, env.reset_ends):
            if start <= cycle < end + OPEN_AFTER_RESET:
                return "reset"
        if cycle in env.q_closed:
            return "q-channel"
        return super().hold_reason(fence, cycle, since, acceptances, waiting)

    # SEEDS
    async def new_image(self, image):
        """Reset with no stimulus and load the next seed's tables while in reset."""
        env = self.env
        end = env.reset(3)
        await self.wait_until(lambda: env.in_reset, 4, "reset for the next seed")
        env.ram.mem.clear()
        env.ram.load(image.words)
        env.history.base = dict(image.words)
        env.history.changes.clear()
        await self.wait_until(lambda: env.cycle >= end + 2, 10, "end of reset")

    def set_error_words(self, rng, image):
        env = self.env
        env.history.error_words.clear()
        env.ram.decode_error_words.clear()
        for number in range(self.settings["error_words"]):
            target = rng.choice([t for t in image.mapped if t.kind in ("4k", "64k")])
            path = dict(sv39.pte_path(image.read_pte, target.satp, target.vaddr))
            word = path[rng.choice((0, 1))]
            env.history.error_words.add(word)
            if number % 2:
                env.ram.decode_error_words.add(word)

    async def body(self):
        settings = self.settings
        env = self.env
        sb = env.scoreboard
        longest = max(high for _, high in settings["memory_latencies"])
        for index, seed in enumerate(seeds_to_run(settings)):
            self.rng = random.Random(seed)
            rng = self.rng
            self.image = make_image(seed)
            self.swapped = False
            sets = self.hart_sets(self.image, False)
            if index == 0:
                env.satp = [sets[0][0], sets[1][0]]
                await self.begin(self.image.words, env.satp, latency_range(
                    settings["memory_latencies"][0]), seed)
                env.ram.set_order(True, settings["r_gap"])
                env.ram.ar_channel.set_pause_generator(self.arready_pattern(
                    random.Random(seed + 1)))
                for agent in env.ports:
                    agent.keep_history = True
            else:
                await self.new_image(self.image)
                env.satp = [sets[0][0], sets[1][0]]
            sb.latency_bound = env.response_bound(longest)
            sb.share_slack = share_slack(longest)
            self.set_error_words(rng, self.image)

            self.traffic = PausableTraffic(env, self.image, rng, 1 << 30, settings, sets)
            self.traffic.attach()
            self.scheduler = ResetScheduler(self, random.Random(seed + 2), settings, self.image)
            self.controller = PowerController(self, random.Random(seed + 3), settings)
            hooks = [self.scheduler, self.controller, self.fence_stimulus]
            env.cycle_hooks.extend(hooks)
            order_before = (env.r_overtakes, env.ram.gaps)
            fences_before = len(sb.fences)

            limit = settings["resets_per_seed"] * settings["cycles_per_reset_limit"]
            await self.wait_until(lambda: self.scheduler.done or sb.flooded(), limit,
                                  f"seed {seed}: {settings['resets_per_seed']} resets")

            # Drain with the Q-Channel back in run
            self.controller.enabled = False
            self.controller.target = None
            for agent in env.ports:
                agent.source = None
            await self.wait_until(lambda: env.qreq_n == 1 and self.running(), 400,
                                  f"seed {seed}: Q-Channel back in run")
            await self.drain(6000)
            for hook in hooks + [self.traffic.switch_satp]:
                env.cycle_hooks.remove(hook)
            self.pause(False)
            self.check_memory_order(f"reset_random_seed{seed}", *order_before)

            for fence in sb.fences[fences_before:]:
                if fence.done is not None:
                    self.check_fence(fence, f"seed {seed}")
            metric(f"reset_random_seed{seed}_resets", sum(self.scheduler.kinds_done.values()))
            metric(f"reset_random_seed{seed}_fences", len(sb.fences) - fences_before)
            metric(f"reset_random_seed{seed}_q_outcomes",
                   " ".join(f"{name}:{value}" for name, value in
                            sorted(self.controller.outcomes.items())))

        # What the resets landed in
        for name in REQUIRED_AT_RESET:
            metric(f"reset_random.at_reset.{name.replace(' ', '_')}", env.at_reset[name])
            if not env.at_reset[name]:
                sb.error(f"testbench: no reset landed with {name}")
        for name in sorted(set(env.at_reset) - set(REQUIRED_AT_RESET)):
            metric(f"reset_random.at_reset.{name.replace(' ', '_')}", env.at_reset[name])
        lengths = Counter(length for _, _, length, _ in env.reset_log)
        metric("reset_random.reset_lengths",
               " ".join(f"{length}:{lengths[length]}" for length in sorted(lengths)))
        modes = Counter(mode for _, _, _, mode in env.reset_log)
        metric("reset_random.memory_reset", " ".join(f"{mode}:{modes[mode]}"
                                                     for mode in sorted(modes)))
        stats = sb.stats
        metric("reset_random.responses", stats.responses)
        metric("reset_random.max_latency", stats.max_latency)
        metric("reset_random.replayed_answers_checked", sb.replay_checked)
        metric("reset_random.preempted_scans", sb.preemptions)


# HANDSHAKES PRESENTED THROUGH RESET
WARM_PAGE = 0       # small page index of each port's hit, plus the port
WALK_PAGE = 8       # first walk of each port before reset
AFTER_PAGE = 16     # first request of each port after reset
HELD_PORTS = (1, 3)
RESET_FENCES = (("global", "asid"), ("asid", "vaddr"), ("vaddr_asid", "global"))


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class ResetHandshakeTest(FenceBase):
    """rst_n asserted under walks, held ARs, held responses and running fences, with a request
    on every port, a fence from each hart and rsp_ready presented from the first reset cycle,
    then the first cycle after reset."""

    def build_phase(self):
        self.env = ResetEnv("env", self)
        self.build = current_build()
        self.settings = CASES[type(self).__name__]
        self.sets = self.build.stlb_sets
        self.tags = count(1)
        self.tables = None
        self.spaces = None
        self.found = Counter()

    def arready_pattern(self):
        while True:
            yield self.env.force_ar_hold

    # MOMENT OF RESET
    def moment_reached(self, moment):
        env = self.env
        seen = env.seen
        held = any(seen["rsp_valid"][port] and not env.ports[port].rsp_ready
                   for port in HELD_PORTS)
        if not held:
            return False
        if moment == "ar_held":
            return env.ar_waiting is not None
        if not env.reads:
            return False
        if moment == "r_beat":
            return any(read.due <= env.ram.falls + 1 for read in env.ram.waiting)
        if moment == "fence":
            return bool(env.scoreboard.open_fence)
        return True

    def arm(self, moment, length, state):
        """Hook that asserts rst_n once the moment is reached. A held AR is released one cycle
        ahead, so that ARREADY is high in the first reset cycle."""
        env = self.env

        def hook(bench, now):
            if state.get("first") is not None or bench.in_reset:
                return
            if state.get("release") is not None:
                if now >= state["release"]:
                    state["first"] = bench.reset(length) - length
                    bench.cycle_hooks.remove(hook)
                return
            if bench.seen is None or not self.moment_reached(moment):
                return
            if moment == "ar_held":
                bench.force_ar_hold = False
                state["release"] = now + 1
                return
            state["first"] = bench.reset(length) - length
            bench.cycle_hooks.remove(hook)
        env.cycle_hooks.append(hook)

    # STIMULUS IN RESET
    def in_reset(self, round_index, state):
        """Hook that presents every handshake from the first reset cycle on and changes two
        leaves without a fence."""
        env = self.env
        items = state["items"]

        def hook(bench, now):
            first = state.get("first")
            if first is None or now < first:
                return
            if not bench.in_reset:
                bench.cycle_hooks.remove(hook)
                bench.monitors.remove(count_presented)
                return
            if now == first:
                before = bench.seen
                state["offered_ready"] = [port for port in range(NUM_PORTS)
                                          if before["rsp_valid"][port]]
                for agent in bench.ports:
                    item = self.item(agent.port, small_vaddr(AFTER_PAGE + agent.port),
                                     at=first)
                    if agent.port in HELD_PORTS:
                        item["vaddr"] = small_vaddr(WARM_PAGE + agent.port) | 0x80
                    self.show(bench, agent, item, now)
                    items.append(("request", agent, item))
                    agent.ready_override = self.reset_ready(agent.port, first,
                                                            state["offered_ready"])
                    bench.held_ports.add(agent.port)
                forms = RESET_FENCES[round_index % len(RESET_FENCES)]
                for hart, form in enumerate(forms):
                    item = fence_item(form, small_vaddr(AFTER_PAGE + 2 * hart),
                                      asid_of(self.spaces[hart]), first)
                    self.show(bench, bench.fences[hart], item, now)
                    items.append(("fence", bench.fences[hart], item))
                for port in HELD_PORTS:
                    self.move(self.spaces[port // 2], small_vaddr(WARM_PAGE + port))

        def count_presented(bench, seen, now):
            if bench.in_reset and state.get("first") is not None and now >= state["first"]:
                state["presented"] += int(all(bench.driven["req_valid"]) and
                                          all(bench.driven["fence_valid"]))
        env.cycle_hooks.append(hook)
        env.monitors.append(count_presented)

    @staticmethod
    def show(bench, agent, item, now):
        item["from"] = now
        item["presented"] = now
        agent.current = item
        bench.early_items[agent] = item

    @staticmethod
    def reset_ready(port, first, offered):
        # A port that showed a response just before reset takes one in the first reset
        # cycle, the others hold back, and later cycles alternate.
        def ready(cycle):
            if cycle == first:
                return port in offered
            return (cycle + port) % 2 == 0
        return ready

    # ONE ROUND
    async def round(self, index, moment, length):
        env = self.env
        settings = self.settings
        sb = env.scoreboard
        await self.settle([(port, small_vaddr(WARM_PAGE + port)) for port in range(NUM_PORTS)])
        env.memory_reset_at_edge = moment in ("r_beat", "ar_held") or index % 2 == 0
        counts_before = Counter(env.at_reset)
        responses_before = sb.stats.responses

        # Traffic with responses held on the data ports
        for port in HELD_PORTS:
            env.ports[port].ready_override = lambda cycle: 0
        if moment == "ar_held":
            env.force_ar_hold = True
        for port in range(NUM_PORTS):
            if port in HELD_PORTS:
                self.send(port, small_vaddr(WARM_PAGE + port) | 0x40)
            self.send(port, small_vaddr(WALK_PAGE + port) | 0x40)
        if moment == "fence":
            await self.wait_until(lambda: bool(env.reads), 200, "walk read before the fence")
            self.present(1, "asid", asid=asid_of(self.spaces[1]), at=env.cycle + 1)

        state = {"items": [], "presented": 0}
        self.arm(moment, length, state)
        self.in_reset(index, state)
        label = f"round {index} ({moment}, {length} reset cycles, memory reset at " \
                f"{'edge' if env.memory_reset_at_edge else 'fall'})"
        if not await self.wait_until(lambda: state.get("first") is not None and
                                     env.cycle > state["first"] + length,
                                     settings["moment_limit"], f"{label}: reset moment"):
            env.cycle_hooks[:] = [env.reset_hook]
            env.reset(length)
            await env.wait_cycles(length + 2)
            env.monitors.pop()
            await self.drain(settings["answer_limit"])
            return
        end = state["first"] + length

        # First cycle after reset
        await self.wait_until(lambda: all(self.done(what, agent, item)
                                          for what, agent, item in state["items"]),
                              settings["answer_limit"], f"{label}: handshakes presented in reset")
        for what, agent, item in state["items"]:
            accept = self.accept_cycle(what, agent, item)
            if accept is not None and accept - end > OPEN_AFTER_RESET:
                sb.error(f"{label}: {what} presented from the first reset cycle accepted in "
                         f"cycle {accept}, reset ended in cycle {end}")
        await self.drain(settings["answer_limit"])

        # What the reset met
        found = Counter(env.at_reset)
        found.subtract(counts_before)
        # An accepted fence may withdraw every held response, so that moment needs none.
        needed = {"ar_held": ("ar held", "response held"),
                  "fence": ("read outstanding", "fence running")}.get(
                      moment, ("read outstanding", "response held"))
        for name in needed:
            if found[name] < 1:
                sb.error(f"testbench: {label}: reset without {name}")
        if state["presented"] != length:
            sb.error(f"testbench: {label}: every handshake presented in {state['presented']} "
                     f"of {length} reset cycles")
        for name in ("ar offered at reset", "r beat offered at reset", "fence running"):
            self.found[name] += found[name] > 0
        self.found["ready offered to a held response"] += bool(
            set(state["offered_ready"]) & set(HELD_PORTS))
        metric(f"reset_handshake.round{index}.{moment}.length{length}",
               sb.stats.responses - responses_before)

    def accept_cycle(self, what, agent, item):
        if what == "request":
            record = self.record(item["tag"])
            return record.accept if record is not None else None
        fence = next((fence for fence in agent.completed
                      if fence.presented == item["presented"]), None)
        return fence.accept if fence is not None else None

    def done(self, what, agent, item):
        if what == "request":
            return self.answered(item["tag"])
        return any(fence.presented == item["presented"] for fence in agent.completed)

    async def body(self):
        env = self.env
        settings = self.settings
        self.tables, self.spaces = standard_setup()
        for agent in env.ports:
            agent.keep_history = True
        await self.begin(self.tables.words, self.spaces, settings["memory_latency"])
        env.ram.ar_channel.set_pause_generator(self.arready_pattern())

        rounds = [(moment, length) for length in settings["lengths"]
                  for moment in settings["moments"]]
        for index, (moment, length) in enumerate(rounds):
            await self.round(index, moment, length)

        sb = env.scoreboard
        for name, value in sorted(self.found.items()):
            metric(f"reset_handshake.{name.replace(' ', '_')}", value)
            if not value:
                sb.error(f"testbench: no reset with {name}")
        metric("reset_handshake.transfers_in_reset", env.reset_transfers)
