import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

MAX_OPEN = 16
SLICE_DEPTH = 2
ID_WIDTH = 4
DATA_WIDTH = 64
SLVERR = 2
RESETS = 3
WATCHDOG_CYCLES = 100000

# Cycles from err_valid rising to the first error R beat, and to an error B whose burst was
# already dropped. A drop seen in cycle d allows the error B from cycle d + 3.
ERROR_R_START = 2
ERROR_B_START = 2
ERROR_B_AFTER_DROP = 3


@dataclass
class Rates:
    issue: float  # address channel issues a translated transaction
    raise_error: float  # address channel raises err_valid once allowed
    accept: float  # upstream AW handshake, for the drop timing
    drop: float  # W router finishes the next dropped burst
    m_valid: float  # downstream R beat or B offered
    s_ready: float  # upstream RREADY and BREADY


@dataclass
class Transaction:
    id: int
    length: int
    error: bool


def random_response(rng):
    return rng.choice([0] * 10 + [1, 2, 3])


def make_transactions(rng, count, error_rate, reads):
    result = []
    for _ in range(count):
        pick = rng.random()
        if not reads or pick < 0.6:
            length = rng.randrange(2) if reads else 0
        elif pick < 0.95:
            length = rng.randrange(2, 16)
        else:
            length = rng.randrange(16, 256)
        result.append(Transaction(rng.randrange(1 << ID_WIDTH), length,
                                  rng.random() < error_rate))
    return result


class Subordinate:
    """Downstream R or B responder: per-ID order, any order across IDs, read bursts may
    interleave, and an offered beat is held until it is taken."""

    def __init__(self, rng, reads, interleave):
        self.rng = rng
        self.reads = reads
        self.interleave = interleave
        self.outstanding = []  # [transaction, beats sent, issue cycle]
        self.offer = None  # (entry, beat)
        self.current = None

    def issue(self, transaction, cycle):
        self.outstanding.append([transaction, 0, cycle])

    def choose(self, cycle, rate):
        if self.offer is not None or self.rng.random() >= rate:
            return self.offer
        eligible = []
        for index, entry in enumerate(self.outstanding):
            earlier = [other for other in self.outstanding[:index] if other[0].id == entry[0].id]
            if not earlier and entry[2] < cycle:
                eligible.append(entry)
        if self.current is not None and self.current in eligible:
            if not self.interleave or self.rng.random() < 0.7:
                eligible = [self.current]
        if not eligible:
            return None
        entry = self.rng.choice(eligible)
        transaction = entry[0]
        last = entry[1] == transaction.length
        if self.reads:
            beat = (transaction.id, self.rng.getrandbits(DATA_WIDTH), random_response(self.rng),
                    int(last), False)
        else:
            beat = (transaction.id, random_response(self.rng), False)
        self.offer = (entry, beat)
        return self.offer

    def taken(self):
        entry, _ = self.offer
        entry[1] += 1
        self.offer = None
        self.current = entry
        if entry[1] == entry[0].length + 1:
            self.outstanding.remove(entry)
            self.current = None


class Channel:
    """One address channel and the reference model of its responses. The channel issues in
    order, raises an error only when every earlier transaction has completed, holds it until
    err_done and issues nothing later until then. The expected upstream stream is built from
    the downstream handshakes and the raised errors."""

    def __init__(self, rng, transactions, rates, reads, interleave, busy_first_cycle):
        self.rng = rng
        self.transactions = transactions
        self.rates = rates
        self.reads = reads
        self.name = "R" if reads else "B"
        self.subordinate = Subordinate(rng, reads, interleave)
        self.next = 0  # transactions issued or raised
        self.accepted = 0  # upstream handshakes, for the drop timing
        self.completed = 0
        self.drops = 0
        self.drop_cycles = []  # of the error writes in order
        self.error = None  # raised transaction
        self.raised_at = None
        self.error_due = None
        self.error_drop_cycle = None
        self.expected = []  # upstream beats in order, each ending in an error flag
        self.busy_first_cycle = busy_first_cycle
        self.done_pulses = 0
        self.drop_first = 0  # error writes whose burst was dropped before err_valid rose
        self.longest_error = 0

    def finished(self):
        return self.completed == len(self.transactions)

    def error_indices(self):
        return [index for index, t in enumerate(self.transactions) if t.error]

    # STIMULUS
    def step(self, cycle):
        rng = self.rng
        first = self.busy_first_cycle
        self.busy_first_cycle = False
        self.raised_now = False
        self.accept_now = False
        self.drop_now = False
        total = len(self.transactions)

        if self.accepted < total and self.accepted - self.completed < MAX_OPEN and \
                (first or rng.random() < self.rates.accept):
            self.accepted += 1
            self.accept_now = True

        if not self.reads:
            errors = self.error_indices()
            if self.drops < len(errors) and errors[self.drops] < self.accepted and \
                    (first or rng.random() < self.rates.drop):
                self.drop_now = True
                self.drop_cycles.append(cycle)
                self.drops += 1

        if self.error is None and self.next < self.accepted:
            transaction = self.transactions[self.next]
            if transaction.error:
                if self.completed == self.next and (first or rng.random() < self.rates.raise_error):
                    self.error = transaction
                    self.raised_at = cycle
                    self.raised_now = True
                    self.next += 1
                    self.add_error_beats()
            elif rng.random() < self.rates.issue:
                self.subordinate.issue(transaction, cycle)
                self.next += 1
        return self.subordinate.choose(cycle, self.rates.m_valid)

    def add_error_beats(self):
        transaction = self.error
        if self.reads:
            for beat in range(transaction.length + 1):
                self.expected.append((transaction.id, 0, SLVERR, int(beat == transaction.length),
                                      True))
            self.error_due = self.raised_at + ERROR_R_START
            self.longest_error = max(self.longest_error, transaction.length + 1)
        else:
            self.expected.append((transaction.id, SLVERR, True))
            self.error_drop_cycle = self.drop_cycle_of(self.next - 1)
            self.drop_first += int(self.error_drop_cycle is not None)

    def drop_cycle_of(self, index):
        position = self.error_indices().index(index)
        return self.drop_cycles[position] if position < len(self.drop_cycles) else None

    def error_b_due(self):
        if self.error_drop_cycle is None:
            self.error_drop_cycle = self.drop_cycle_of(self.next - 1)
        if self.error_drop_cycle is None:
            return None
        return max(self.raised_at + ERROR_B_START, self.error_drop_cycle + ERROR_B_AFTER_DROP)

    # CHECKS
    def check(self, cycle, valid, beat, m_ready, complete, err_done, s_ready, m_valid):
        name = self.name
        head = self.expected[0] if self.expected else None
        if head is None:
            assert not valid, f"cycle {cycle}: upstream {name} valid with nothing expected"
        elif not head[-1]:
            assert valid, f"cycle {cycle}: upstream {name} beat not presented a cycle after " \
                "it was taken downstream"
        elif self.reads:
            assert valid or cycle < self.error_due, \
                f"cycle {cycle}: error R beat late, due in cycle {self.error_due}"
        else:
            due = self.error_b_due()
            if valid:
                assert self.error_drop_cycle is not None and self.error_drop_cycle < cycle, \
                    f"cycle {cycle}: error B before its W burst was dropped"
            else:
                assert due is None or cycle < due, \
                    f"cycle {cycle}: error B late, due in cycle {due}"
        if valid:
            assert beat == head, f"cycle {cycle}: upstream {name} {beat}, model {head}"

        s_take = bool(valid and s_ready)
        last = s_take and (not self.reads or head[3])
        assert complete == int(last), f"cycle {cycle}: {name} complete {complete}"
        assert err_done == int(last and head[-1]), f"cycle {cycle}: {name} err_done {err_done}"

        # Downstream ready follows the slice, and is low while error beats are in it.
        if self.error is None:
            assert m_ready == int(len(self.expected) < SLICE_DEPTH), \
                f"cycle {cycle}: m_{name.lower()}ready {m_ready} with {len(self.expected)} " \
                "beats in the slice"
        elif self.reads and cycle > self.raised_at:
            assert not m_ready, f"cycle {cycle}: m_rready high during an error response"
        elif not self.reads and valid:
            assert not m_ready, f"cycle {cycle}: m_bready high during an error response"

        offer = self.subordinate.offer
        if offer is not None and m_ready:
            self.expected.append(offer[1])
            self.subordinate.taken()
        if s_take:
            self.expected.pop(0)
            if self.reads and head[-1] and not last:
                self.error_due = cycle + 1
        if last:
            self.completed += 1
            if head[-1]:
                self.error = None
                self.error_drop_cycle = None
                self.done_pulses += 1


class RespBench:

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())

    def drive_idle(self):
        dut = self.dut
        for name in ("m_rvalid", "m_rid", "m_rdata", "m_rresp", "m_rlast", "s_rready",
                     "m_bvalid", "m_bid", "m_bresp", "s_bready", "rd_err_valid", "rd_err_id",
                     "rd_err_len", "wr_err_valid", "wr_err_id", "wr_err_len", "drop_done"):
            getattr(dut, name).value = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        for index in range(RESETS):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if index == 0:
                continue
            for name in ("s_rvalid", "s_bvalid", "rd_err_done", "rd_complete", "wr_err_done",
                         "wr_complete"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def traffic(self, reads, writes, rates, stop_after=None, busy_first_cycle=False,
                      interleave=True):
        dut = self.dut
        rng = self.rng
        r = Channel(rng, reads, rates, True, interleave, busy_first_cycle)
        b = Channel(rng, writes, rates, False, False, busy_first_cycle)
        cycles = 0
        while not (r.finished() and b.finished()):
            if cycles:
                await RisingEdge(dut.clk)
            cycles += 1
            self.cycle += 1
            cycle = self.cycle
            assert cycles < WATCHDOG_CYCLES, "responses made no progress"
            if stop_after is not None and cycles > stop_after:
                return r, b

            # R side
            offer = r.step(cycle)
            if offer is not None:
                rid, rdata, rresp, rlast, _ = offer[1]
                dut.m_rvalid.value = 1
            else:
                rid, rdata, rresp, rlast = (rng.getrandbits(ID_WIDTH), rng.getrandbits(64),
                                            rng.getrandbits(2), rng.getrandbits(1))
                dut.m_rvalid.value = 0
            dut.m_rid.value = rid
            dut.m_rdata.value = rdata
            dut.m_rresp.value = rresp
            dut.m_rlast.value = rlast
            dut.rd_err_valid.value = int(r.error is not None)
            dut.rd_err_id.value = r.error.id if r.error else rng.getrandbits(ID_WIDTH)
            dut.rd_err_len.value = r.error.length if r.error else rng.getrandbits(8)
            s_rready = rng.random() < rates.s_ready
            dut.s_rready.value = int(s_rready)

            # B side
            offer = b.step(cycle)
            if offer is not None:
                bid, bresp, _ = offer[1]
                dut.m_bvalid.value = 1
            else:
                bid, bresp = rng.getrandbits(ID_WIDTH), rng.getrandbits(2)
                dut.m_bvalid.value = 0
            dut.m_bid.value = bid
            dut.m_bresp.value = bresp
            dut.wr_err_valid.value = int(b.error is not None)
            dut.wr_err_id.value = b.error.id if b.error else rng.getrandbits(ID_WIDTH)
            dut.wr_err_len.value = rng.getrandbits(8)
            dut.drop_done.value = int(b.drop_now)
            s_bready = rng.random() < rates.s_ready
            dut.s_bready.value = int(s_bready)

            await ReadOnly()
            r_valid = int(dut.s_rvalid.value)
            r_beat = None
            if r_valid:
                r_beat = (int(dut.s_rid.value), int(dut.s_rdata.value), int(dut.s_rresp.value),
                          int(dut.s_rlast.value), r.expected[0][-1] if r.expected else None)
            r.check(cycle, r_valid, r_beat, int(dut.m_rready.value), int(dut.rd_complete.value),
                    int(dut.rd_err_done.value), s_rready, int(dut.m_rvalid.value))
            b_valid = int(dut.s_bvalid.value)
            b_beat = None
            if b_valid:
                b_beat = (int(dut.s_bid.value), int(dut.s_bresp.value),
                          b.expected[0][-1] if b.expected else None)
            b.check(cycle, b_valid, b_beat, int(dut.m_bready.value), int(dut.wr_complete.value),
                    int(dut.wr_err_done.value), s_bready, int(dut.m_bvalid.value))

        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not r.expected and not b.expected
        assert r.done_pulses == sum(t.error for t in reads)
        assert b.done_pulses == sum(t.error for t in writes)
        await RisingEdge(dut.clk)
        return r, b


async def start(dut, seed):
    bench = RespBench(dut, random.Random(seed))
    await bench.reset()
    return bench


async def run_random(dut, seed, rates, count=250, error_rate=0.2, interleave=True):
    """Random traffic on both paths. Returns the two channels for the caller's checks that
    the run reached the case it was written for."""
    bench = await start(dut, seed)
    reads = make_transactions(bench.rng, count, error_rate, True)
    writes = make_transactions(bench.rng, count, error_rate, False)
    r, b = await bench.traffic(reads, writes, rates, interleave=interleave)
    dut._log.info("%d reads with %d errors (longest %d beats), %d writes with %d errors (%d "
                  "dropped before err_valid) in %d cycles", count, r.done_pulses,
                  r.longest_error, count, b.done_pulses, b.drop_first, bench.cycle)
    assert r.done_pulses and b.done_pulses, "no error response in the run"
    return r, b


@cocotb.test()
async def random_balanced(dut):
    await run_random(dut, 21, Rates(0.5, 0.5, 0.5, 0.5, 0.6, 0.6))


@cocotb.test()
async def random_slow_master(dut):
    await run_random(dut, 22, Rates(0.9, 0.9, 0.9, 0.3, 0.9, 0.2), interleave=False)


@cocotb.test()
async def random_late_drops(dut):
    r, b = await run_random(dut, 23, Rates(0.8, 0.9, 0.9, 0.05, 0.7, 0.7), error_rate=0.4)
    assert b.drop_first < b.done_pulses, "every error write had its burst dropped early"


@cocotb.test()
async def random_early_drops(dut):
    await run_random(dut, 24, Rates(0.3, 0.2, 0.9, 0.9, 0.5, 0.8), error_rate=0.4)


@cocotb.test()
async def random_busy(dut):
    await run_random(dut, 25, Rates(0.95, 0.95, 0.95, 0.95, 0.95, 0.95))


@cocotb.test()
async def full_rate(dut):
    """Every source and sink always ready: pass-through beats and error beats each go up one
    per cycle, which the model's timing checks enforce."""
    await run_random(dut, 26, Rates(1.0, 1.0, 1.0, 1.0, 1.0, 1.0), count=150, error_rate=0.3,
                     interleave=False)


@cocotb.test()
async def errors_only(dut):
    r, _ = await run_random(dut, 27, Rates(0.6, 0.6, 0.8, 0.5, 0.5, 0.6), count=120,
                            error_rate=1.0)
    assert r.longest_error > 128, f"longest error read only {r.longest_error} beats"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset lands with beats in both slices and errors under way. Traffic starts again in the
    first cycle after reset with an error read and an error write raised, and the write's
    burst dropped, in that cycle."""
    bench = await start(dut, 28)
    for round_index in range(4):
        reads = make_transactions(bench.rng, 40, 0.3, True)
        writes = make_transactions(bench.rng, 40, 0.3, False)
        r, b = await bench.traffic(reads, writes, Rates(0.8, 0.8, 0.9, 0.5, 0.8, 0.4),
                                   stop_after=50 + 13 * round_index)
        assert not (r.finished() and b.finished()), "reset came after the traffic had finished"
        await bench.reset()
        reads = make_transactions(bench.rng, 20, 0.3, True)
        writes = make_transactions(bench.rng, 20, 0.3, False)
        reads[0].error = True
        writes[0].error = True
        await bench.traffic(reads, writes, Rates(0.8, 0.8, 0.9, 0.5, 0.8, 0.6),
                            busy_first_cycle=True)
