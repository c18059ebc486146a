import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

MAX_OPEN = 16
SLICE_DEPTH = 2
DATA_WIDTH = 64
STRB_WIDTH = 8
RESET_CYCLES = 3
WATCHDOG_CYCLES = 200000


@dataclass
class Burst:
    drop: bool
    length: int  # AxLEN, so length + 1 beats
    beats: list = field(default_factory=list)  # (data, strb, last)


@dataclass
class Rates:
    accept: float
    push: float
    wvalid: float
    wready: float


def make_bursts(rng, count, drop_rate):
    bursts = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.7:
            length = rng.randrange(4)
        elif pick < 0.95:
            length = rng.randrange(4, 16)
        else:
            length = rng.randrange(16, 256)
        burst = Burst(rng.random() < drop_rate, length)
        for beat in range(length + 1):
            burst.beats.append((rng.getrandbits(DATA_WIDTH), rng.getrandbits(STRB_WIDTH),
                                int(beat == length)))
        bursts.append(burst)
    return bursts


class WdataModel:
    """Reference W router: outcomes in AW order, beats counted against AxLEN, forwarded beats
    through a two-entry slice and dropped beats discarded."""

    def __init__(self, bursts):
        self.bursts = bursts
        self.accepted = 0
        self.pushed = 0
        self.done = 0
        self.beat = 0
        self.slice = []  # forwarded beats not yet taken downstream
        self.forwarded = 0
        self.drops = 0

    def head(self):
        return self.bursts[self.done] if self.pushed > self.done else None

    def s_wready(self):
        head = self.head()
        return head is not None and (head.drop or len(self.slice) < SLICE_DEPTH)

    def m_wvalid(self):
        return bool(self.slice)

    def owed(self):
        return self.accepted > self.done

    def drop_done(self, w_take):
        head = self.head()
        return bool(w_take and head.drop and self.beat == head.length)

    def clock(self, aw_accept, push, w_take, beat, m_take):
        if m_take:
            self.slice.pop(0)
        if w_take:
            head = self.head()
            if head.drop:
                if self.beat == head.length:
                    self.drops += 1
            else:
                self.slice.append(beat)
                self.forwarded += 1
            self.beat += 1
            if self.beat == head.length + 1:
                self.done += 1
                self.beat = 0
        self.accepted += int(aw_accept)
        self.pushed += int(push)
        assert self.pushed <= self.accepted


class WdataBench:
    """Drives the AW outcome side, an upstream W master and a downstream W subordinate, all with
    random timing, and compares every output with the model in every cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.take_cycles = []
        self.most_outcomes = 0  # outcomes known and not yet finished, at their peak
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())

    def drive_idle(self):
        dut = self.dut
        dut.s_wvalid.value = 0
        dut.s_wdata.value = 0
        dut.s_wstrb.value = 0
        dut.s_wlast.value = 0
        dut.m_wready.value = 0
        dut.aw_accept.value = 0
        dut.push.value = 0
        dut.drop.value = 0
        dut.len.value = 0

    async def reset(self, check=False):
        """Hold reset for a few cycles with every input idle, and check that no handshake
        output is high once the first reset edge has passed."""
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        for index in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if check or index > 0:
                for name in ("s_wready", "m_wvalid", "drop_done", "owed"):
                    assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def traffic(self, bursts, rates, stop_after=None, busy_first_cycle=False):
        """Run bursts through the unit. Returns the model, or stops early after stop_after
        cycles with traffic still in flight. The caller awaits the edge that starts the
        first cycle."""
        dut = self.dut
        rng = self.rng
        model = WdataModel(bursts)
        total = len(bursts)
        presenting = False
        w_burst = 0
        w_beat = 0
        cycles = 0
        first = busy_first_cycle
        while model.done < total or model.slice:
            if cycles:
                await RisingEdge(dut.clk)
            cycles += 1
            self.cycle += 1
            assert cycles < WATCHDOG_CYCLES, "W router made no progress"
            if stop_after is not None and cycles > stop_after:
                return model

            # AW side
            open_count = model.accepted - model.done
            aw_accept = (model.accepted < total and open_count < MAX_OPEN and
                         (first or rng.random() < rates.accept))
            push = (model.pushed < model.accepted + int(aw_accept) and
                    (first or rng.random() < rates.push))
            dut.aw_accept.value = int(aw_accept)
            dut.push.value = int(push)
            if push:
                outcome = bursts[model.pushed]
                dut.drop.value = int(outcome.drop)
                dut.len.value = outcome.length
            else:
                dut.drop.value = rng.getrandbits(1)
                dut.len.value = rng.getrandbits(8)

            # Upstream W master, which may run ahead of the AW
            if not presenting and w_burst < total and (first or rng.random() < rates.wvalid):
                presenting = True
            if presenting:
                beat = bursts[w_burst].beats[w_beat]
            else:
                beat = (rng.getrandbits(DATA_WIDTH), rng.getrandbits(STRB_WIDTH),
                        rng.getrandbits(1))
            dut.s_wvalid.value = int(presenting)
            dut.s_wdata.value, dut.s_wstrb.value, dut.s_wlast.value = beat

            # Downstream W subordinate
            m_wready = first or rng.random() < rates.wready
            dut.m_wready.value = int(m_wready)
            first = False

            await ReadOnly()
            s_wready = int(dut.s_wready.value)
            m_wvalid = int(dut.m_wvalid.value)
            assert s_wready == int(model.s_wready()), \
                f"cycle {self.cycle}: s_wready {s_wready}, model {int(model.s_wready())}"
            assert m_wvalid == int(model.m_wvalid()), \
                f"cycle {self.cycle}: m_wvalid {m_wvalid}, model {int(model.m_wvalid())}"
            if m_wvalid:
                seen = (int(dut.m_wdata.value), int(dut.m_wstrb.value), int(dut.m_wlast.value))
                assert seen == model.slice[0], \
                    f"cycle {self.cycle}: downstream beat {seen}, model {model.slice[0]}"
            assert int(dut.owed.value) == int(model.owed()), f"cycle {self.cycle}: owed"
            w_take = presenting and s_wready
            assert int(dut.drop_done.value) == int(model.drop_done(w_take)), \
                f"cycle {self.cycle}: drop_done"

            m_take = bool(m_wvalid and m_wready)
            self.most_outcomes = max(self.most_outcomes, model.pushed - model.done)
            if w_take:
                self.take_cycles.append(self.cycle)
            model.clock(aw_accept, push, w_take, beat, m_take)
            if w_take:
                presenting = False
                w_beat += 1
                if w_beat == len(bursts[w_burst].beats):
                    w_burst += 1
                    w_beat = 0

        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.owed.value) == 0, "owed still high after the last burst"
        assert model.forwarded == sum(len(b.beats) for b in bursts if not b.drop)
        assert model.drops == sum(1 for b in bursts if b.drop)
        await RisingEdge(dut.clk)
        return model


async def start(dut, seed):
    bench = WdataBench(dut, random.Random(seed))
    await bench.reset()
    return bench


async def run_random(dut, seed, rates, count=300, drop_rate=0.3):
    bench = await start(dut, seed)
    bursts = make_bursts(bench.rng, count, drop_rate)
    model = await bench.traffic(bursts, rates)
    dut._log.info("%d bursts, %d beats forwarded, %d bursts dropped in %d cycles", count,
                  model.forwarded, model.drops, bench.cycle)


@cocotb.test()
async def random_balanced(dut):
    await run_random(dut, 11, Rates(0.5, 0.5, 0.6, 0.6))


@cocotb.test()
async def random_slow_subordinate(dut):
    await run_random(dut, 12, Rates(0.7, 0.8, 0.9, 0.2))


@cocotb.test()
async def random_late_outcomes(dut):
    await run_random(dut, 13, Rates(0.9, 0.1, 0.9, 0.8), drop_rate=0.5)


@cocotb.test()
async def random_busy(dut):
    await run_random(dut, 14, Rates(0.95, 0.95, 0.95, 0.9))


@cocotb.test()
async def outcome_fifo_full(dut):
    """Sixteen AWs and their outcomes arrive before any W beat, then the beats follow."""
    bench = await start(dut, 15)
    bursts = make_bursts(bench.rng, 3 * MAX_OPEN, 0.5)
    await bench.traffic(bursts, Rates(1.0, 1.0, 0.02, 0.5))
    assert bench.most_outcomes == MAX_OPEN, f"at most {bench.most_outcomes} outcomes held"


@cocotb.test()
async def full_rate(dut):
    """With every source and sink always ready, one beat is taken every cycle from the second
    cycle on, forwarded or dropped."""
    bench = await start(dut, 16)
    bursts = make_bursts(bench.rng, 200, 0.3)
    await bench.traffic(bursts, Rates(1.0, 1.0, 1.0, 1.0), busy_first_cycle=True)
    takes = bench.take_cycles
    beats = sum(len(b.beats) for b in bursts)
    assert len(takes) == beats
    assert takes[-1] - takes[0] == beats - 1, \
        f"{beats} beats took {takes[-1] - takes[0] + 1} cycles"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset lands with bursts half done and beats in the slice. Traffic starts again in the
    first cycle after reset, with an AW, its outcome and a W beat in that cycle."""
    bench = await start(dut, 17)
    for round_index in range(4):
        bursts = make_bursts(bench.rng, 40, 0.4)
        model = await bench.traffic(bursts, Rates(0.8, 0.6, 0.8, 0.3),
                                    stop_after=60 + 17 * round_index)
        assert model.done < len(bursts), "reset came after the traffic had finished"
        await bench.reset(check=False)
        bursts = make_bursts(bench.rng, 20, 0.4)
        await bench.traffic(bursts, Rates(0.8, 0.6, 0.8, 0.5), busy_first_cycle=True)
