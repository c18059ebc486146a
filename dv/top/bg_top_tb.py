import os
import random
from bisect import bisect_left, bisect_right
from collections import Counter, deque
from dataclasses import dataclass, field
from typing import Callable, Dict, List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamRead, AxiReadBus, AxiResp
from pyuvm import uvm_component, uvm_env

from bg_model import sv39
from bg_model.scoreboard import Fence, ImageHistory, Request, Scoreboard

NUM_PORTS = 4
NUM_HARTS = 2
VADDR_WIDTH = 39
PADDR_WIDTH = 56
ASID_WIDTH = 16
SATP_WIDTH = 64

# AXI read constants the block must drive
AR_LEN = 0
AR_SIZE = 3
AR_BURST_INCR = 1
AR_LOCK = 0
AR_CACHE = 0b0010
AR_PROT = 0b001

CLOCK_NS = 10

# Limits of the interface note's Misses subsection
INSTALL_WAIT = 12           # cycles from a leaf's R beat to its shared-TLB write, at most
LOOKUPS_PER_INTERVAL = 2    # between two fence acceptances
LOOKUPS_PER_TRANSLATION = 6
LOOKUPS_IN_ALL = 6          # for a request whose port held rsp_ready high

# Internal nets, by hierarchical name under bg_tlb_top
LOOKUP_GRANT = "lookup_bus.req_grant"
LOOKUP_VPN = "lookup_bus.req_vpn"
SRAM_WRITE = "u_stlb.u_sram.write_enable"
VPN_WIDTH = 27


@dataclass
class BuildConfig:
    name: str
    utlb_entries: int
    stlb_sets: int
    stlb_ways: int
    wc_entries: int
    num_walkers: int


BUILDS = {
    "small": BuildConfig("small", 4, 32, 4, 8, 1),
    "large": BuildConfig("large", 8, 128, 4, 16, 2),
    # The large build at the reduced sizes of its layout, for the routed netlist.
    "large-layout": BuildConfig("large-layout", 4, 32, 4, 16, 2),
}


def current_build() -> BuildConfig:
    return BUILDS[os.environ.get("BG_BUILD", "large")]


def metric(name: str, value):
    line = f"METRIC {current_build().name}.{name} {value}"
    print(line, flush=True)
    # Each test runs in its own folder, so the figures of a whole run can be collected there.
    with open("metrics.txt", "a") as stream:
        stream.write(line + "\n")


def pack(values, width):
    mask = (1 << width) - 1
    word = 0
    for index, value in enumerate(values):
        word |= (value & mask) << (index * width)
    return word


def unpack(word, count, width):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


# MEMORY
@dataclass
class PendingRead:
    arid: int
    address: int
    data: Optional[int]
    due: int        # falling edge that may send the beat
    deadline: int   # falling edge that must send it
    received: int   # sim time of the AR


class PageTableRam(AxiRamRead):
    """AxiRamRead that answers each AR a set number of cycles after its handshake.

    R is valid `latency` cycles after the AR handshake cycle (latency >= 2), a number drawn
    from [low, high]. With out_of_order set, a due beat is held back with probability r_gap
    and due beats of the two IDs leave in random order, but never later than high cycles
    after their AR. With snapshot set, the PTE is read when the AR is taken. Reads of a word
    in error_words answer SLVERR, and of one in decode_error_words DECERR. The IOMMU's
    testbench passes its own port prefix and the memory its downstream ports share.
    """

    def __init__(self, dut, clock, reset, seed=0, snapshot=False, prefix="m_axi", mem=None):
        self.error_words = set()
        self.decode_error_words = set()
        self.low = 20
        self.high = 20
        self.out_of_order = False
        self.r_gap = 0.0
        self.snapshot = snapshot
        self.rng = random.Random(seed)
        self.falls = 0
        self.waiting: List[PendingRead] = []
        self.gaps = 0
        self._reset_time = -1
        super().__init__(AxiReadBus.from_prefix(dut, prefix), clock, reset,
                         reset_active_level=False, size=2 ** PADDR_WIDTH, mem=mem)
        cocotb.start_soon(self._answer_reads())

    def set_latency(self, low, high=None):
        if low < 2:
            raise ValueError("memory latency below 2 cycles")
        self.low = low
        self.high = low if high is None else high

    def set_order(self, out_of_order, r_gap=0.0):
        self.out_of_order = bool(out_of_order)
        self.r_gap = r_gap

    def load(self, words: Dict[int, int]):
        for addr, value in words.items():
            self.write_qword(addr, value)

    def _handle_reset(self, state):
        if state:
            self._reset_time = get_sim_time()
            self.waiting.clear()
        super()._handle_reset(state)

    async def _process_read(self):
        # recv returns in the cycle after the handshake, and a beat handed over at a
        # falling edge is driven at the next rising edge, so the beat of a read received
        # before fall n leaves at fall n + latency - 1.
        while True:
            ar = await self.ar_channel.recv()
            address = int(ar.araddr) & ~0x7
            delay = self.rng.randint(self.low, self.high)
            data = self.read_qword(address) if self.snapshot else None
            self.waiting.append(PendingRead(
                arid=int(getattr(ar, "arid", 0)), address=address, data=data,
                due=self.falls + delay - 1, deadline=self.falls + self.high - 1,
                received=get_sim_time()))

    async def _answer_reads(self):
        # Beats are handed over at the falling edge so the R source never takes one at the
        # edge it was chosen on, and only when its queue is empty so the choice is not stale.
        while True:
            await FallingEdge(self.clock)
            self.falls += 1

            # An AR received in the time step reset was asserted was issued before it
            self.waiting = [read for read in self.waiting if read.received > self._reset_time]
            due = [read for read in self.waiting if read.due <= self.falls]
            if not due or not self.r_channel.empty():
                continue

            forced = [read for read in due if read.deadline <= self.falls]
            if forced:
                chosen = forced[0]
            elif self.out_of_order:
                if self.r_gap and self.rng.random() < self.r_gap:
                    self.gaps += 1
                    continue
                chosen = self.rng.choice(due)
            else:
                chosen = min(due, key=lambda read: read.due)
            self.waiting.remove(chosen)
            self.r_channel.send_nowait(self._beat(chosen))

    def _beat(self, read):
        beat = self.r_channel._transaction_obj()
        beat.rid = read.arid
        beat.rlast = 1
        if read.address in self.decode_error_words:
            beat.rresp = AxiResp.DECERR
            beat.rdata = 0
        elif read.address in self.error_words:
            beat.rresp = AxiResp.SLVERR
            beat.rdata = 0
        else:
            beat.rresp = AxiResp.OKAY
            beat.rdata = self.read_qword(read.address) if read.data is None else read.data
        return beat


# INTERNAL NETS
def find_net(root, path):
    handle = root
    for part in path.split("."):
        name, _, index = part.partition("[")
        handle = getattr(handle, name)
        if index:
            handle = handle[int(index.rstrip("]"))]
    return handle


# MODEL FEED
def feed_model(bench, seen, cycle):
    """Hand the scoreboard each cycle's responses and live satp values, for the rules on
    answers while a fence runs and on translations shared between harts."""
    sb = bench.scoreboard
    if bench.in_reset:
        sb.shown.clear()
        return
    for port in range(NUM_PORTS):
        sb.observe(port, cycle, seen["rsp_valid"][port], seen["rsp_paddr"][port],
                   seen["rsp_fault"][port])
    for hart in range(NUM_HARTS):
        sb.note_satp(hart, cycle, seen["satp"][hart])
        if bench.satp[hart] != seen["satp"][hart]:
            bench.satp_late.append((cycle, hart))


def check_satp_driven(bench, seen, hart, cycle, what):
    """The satp a test meant for a transfer is the one on the port at its closing edge."""
    if bench.satp[hart] != seen["satp"][hart]:
        bench.scoreboard.error(
            f"testbench: {what} transferred in cycle {cycle} under satp "
            f"{seen['satp'][hart]:#x} of hart {hart}, but the test wrote "
            f"{bench.satp[hart]:#x} after that cycle's inputs were driven")


def share_slack(latency_high):
    # A leaf read is cached at its R beat, up to the memory latency later, and a beat may
    # wait a few cycles for an older one.
    return latency_high + 4


# MISS COUNTERS
def distinct_lower_bound(key_sets, enough) -> int:
    """Fewest distinct keys that reads with these sets of possible keys can have, counted
    up to enough. Sets that share no key with each other need one key each."""
    taken = set()
    count = 0
    for keys in sorted(key_sets, key=len):
        if not keys & taken:
            taken |= keys
            count += 1
            if count >= enough:
                break
    return count


def walk_key(request) -> Optional[tuple]:
    """(4 KiB VPN, captured satp) of a request the TLBs translate, None for a passthrough."""
    if request.priv == sv39.PRIV_M or sv39.satp_mode(request.satp) != sv39.SATP_MODE_SV39:
        return None
    return (request.vaddr >> 12, request.satp)


def pte_pointer(pte: int) -> bool:
    """A PTE that a walk descends through when it is read above level 0."""
    if not pte & sv39.PTE_V or pte & (sv39.PTE_R | sv39.PTE_W | sv39.PTE_X):
        return False
    reserved = (sv39.PTE_RESERVED_MASK | sv39.PTE_PBMT_MASK | sv39.PTE_N | sv39.PTE_D |
                sv39.PTE_A | sv39.PTE_U)
    return not pte & reserved


def pte_outcome(pte: int, resp: int, level: int) -> str:
    """What a walk does with a PTE read at a level: pointer, leaf, fault or error."""
    if resp != AxiResp.OKAY:
        return "error"
    if pte_pointer(pte):
        return "pointer" if level > 0 else "fault"
    if not pte & sv39.PTE_V or (pte & sv39.PTE_W and not pte & sv39.PTE_R):
        return "fault"
    if pte & (sv39.PTE_RESERVED_MASK | sv39.PTE_PBMT_MASK):
        return "fault"
    if not pte & (sv39.PTE_R | sv39.PTE_X):
        return "fault"
    ppn = sv39.pte_ppn(pte)
    if pte & sv39.PTE_N:
        if level != 0 or ppn & 0xF != sv39.NAPOT_64K_LOW:
            return "fault"
    elif ppn & ((1 << (sv39.VPN_PART_BITS * level)) - 1):
        return "fault"
    if not pte & sv39.PTE_A:
        return "fault"
    return "leaf"


class WalkRead:
    __slots__ = ("address", "shown", "beat", "data", "resp")

    def __init__(self, address, shown):
        self.address = address
        self.shown = shown          # first cycle with ARVALID
        self.beat = None            # cycle of the R beat
        self.data = 0
        self.resp = 0


@dataclass
class Walk:
    arid: int
    shown: int                      # first ARVALID of the walk
    candidates: List[tuple]         # (key, request) outstanding when it started
    tail: bool = False
    reads: List[WalkRead] = field(default_factory=list)
    end: Optional[int] = None       # cycle of the last R beat
    keys: Dict[tuple, str] = field(default_factory=dict)    # key to outcome

    @property
    def start(self) -> int:
        # The lookup that missed registers the first AR, so the walk started one cycle earlier
        # at the latest. A later AR only moves this estimate later.
        return self.shown - 1


class MissCounters:
    """Walks per page and satp from the AXI port, and shared-TLB lookups per request.

    The reads of one ARID form a walk. A read continues the open walk of its ID when the last
    beat was a pointer to the table it falls in, unless a fence was accepted after the walk
    started, which makes the walk stale. Such a read opens a new walk that is marked as a
    possible tail of the stale one and is left out of every conflict.

    A walk is attributed to each key of a request outstanding at its start whose walk reads
    the same PTE addresses, with the first table taken from any value the PTEs above it held
    since reset (the walk cache may hold an old one). Keys can tie, for example two 4 KiB
    pages of one gigapage or two ASIDs on one root. Only a walk with a single key is taken as
    the earlier walk of a conflict, and a walk with several keys fails only when every one of
    its keys conflicts.

    A request whose hart has changed satp since its transfer joins only a walk that started
    from the root, so its own walk from the root may start beside a walk of its key that
    started from a walk-cache entry, and neither counts against the other. When the test
    lets a hart reuse an ASID without a fence, a walk of a request may also start from a
    table of another root its hart ran with that ASID, as long as the hart has kept the
    request's satp, because the walk cache can still hold that root's pointers.

    A walk from a walk-cache entry is shared only by the harts that entry was cached for, and
    a request of another hart may walk beside it. The hart mask is not visible at the ports.
    We bound it by every hart whose live satp equalled the satp of a walk that read the pointer
    to the first table, in the cycle after that read's R beat, over the reads of every ARID
    since the last reset or fence that must have dropped the entry. A read stops counting once
    the entry may have been replaced after it. That takes a read of a pointer under another
    walk-cache key while at least as many other keys as the walk cache holds have been read
    since a reset, fence or wake last emptied them, with no later walk from the same table
    showing that the entry survived. The union can only be wider than the mask and never
    excuses a real second walk.

    Lookups are counted per request in three ways: since the last fence acceptance, since the
    translation began, and in all. A translation begins at the transfer and again when a
    presented response is withdrawn. A request behind a presented head is hidden from the
    port, and it may be translated there and sent back by a fence. Each acceptance in that
    state therefore also begins a new translation for it, which leaves only the interval limit
    on such a request. The limit in all applies to a request whose port held rsp_ready high
    from its transfer to its response.
    """

    def __init__(self, env):
        dut = env.dut
        self.env = env
        self.grant = find_net(dut, LOOKUP_GRANT)
        self.vpn = find_net(dut, LOOKUP_VPN)
        self.sram_write = find_net(dut, SRAM_WRITE)
        self.boundaries: List[int] = []     # fence acceptances and reset cycles
        self.drops: List[tuple] = []        # (cycle, ASID or None) of walk-cache clears
        self.pointers: Dict[int, List[tuple]] = {}     # table to (read, walk) that point to it
        self.clears: List[tuple] = []       # (cycle, ASID, VPN) that may empty walk-cache entries
        self.full_installs: List[tuple] = []    # (beat, keys) that may replace an entry
        self.satp_log = [([], []) for _ in range(NUM_HARTS)]   # cycles, values
        self.writes: List[int] = []
        self.open: Dict[int, Walk] = {}
        self.shown = None
        self.walks: List[Walk] = []
        self.requests: List[Request] = []
        self.held: List[Optional[tuple]] = [None] * NUM_PORTS   # untaken head and payload
        self.ready_low: List[List[int]] = [[] for _ in range(NUM_PORTS)]
        self.withdrawals = 0
        self.hidden_restarts = 0
        self.beside_walks = 0
        self.other_hart_walks = 0

    # SAMPLING
    def sample(self, env, seen, cycle):
        for hart in range(NUM_HARTS):
            cycles, values = self.satp_log[hart]
            if not values or values[-1] != seen["satp"][hart]:
                cycles.append(cycle)
                values.append(seen["satp"][hart])
        if env.in_reset:
            if not self.boundaries or self.boundaries[-1] != cycle:
                self.boundaries.append(cycle)
                self.drops.append((cycle, None))
                self.clears.append((cycle, None, None))
            for arid in list(self.open):
                self.close(arid)
            self.shown = None
            self.held = [None] * NUM_PORTS
            return

        # Withdrawn responses
        for port in range(NUM_PORTS):
            self.watch_response(port, seen, cycle)

        # Lookups
        grants = unpack(int(self.grant.value), NUM_PORTS, 1)
        if any(grants):
            vpns = unpack(int(self.vpn.value), NUM_PORTS, VPN_WIDTH)
            for port in range(NUM_PORTS):
                if grants[port]:
                    self.lookup(port, vpns[port], seen, cycle)
        accepted = [hart for hart in range(NUM_HARTS)
                    if env.driven["fence_valid"][hart] and seen["fence_ready"][hart]]
        if accepted:
            self.boundaries.append(cycle)
            self.acceptance(seen, cycle)
        for hart in accepted:
            item = env.fences[hart].current
            if item is not None and not item.get("use_vaddr", 0):
                self.drops.append((cycle, item.get("asid", 0) if item.get("use_asid", 0)
                                   else None))
            if item is None:
                self.clears.append((cycle, None, None))
            else:
                self.clears.append((cycle,
                                    item.get("asid", 0) if item.get("use_asid", 0) else None,
                                    item.get("vaddr", 0) >> 12 if item.get("use_vaddr", 0)
                                    else None))

        # Every valid bit is cleared on wake, so a quiescent cycle empties the walk cache.
        if not seen["qaccept_n"]:
            self.clears.append((cycle, None, None))
        if int(self.sram_write.value):
            self.writes.append(cycle)

        # Walks
        if seen["arvalid"]:
            shown = (seen["arid"], seen["araddr"])
            if shown != self.shown:
                self.read_shown(*shown, cycle)
            self.shown = None if seen["arready"] else shown
        else:
            self.shown = None
        if seen["rvalid"] and seen["rready"]:
            self.beat(seen["rid"], int(env.dut.m_axi_rdata.value), seen["rresp"], cycle)

    def lookup(self, port, vpn, seen, cycle):
        sb = self.env.scoreboard
        queue = sb.queues[port]

        # A port translates its requests in order, and a translated head is on the response
        # port, so the grant belongs to the head unless the head's response is valid.
        index = 1 if seen["rsp_valid"][port] else 0
        if len(queue) <= index:
            sb.error(f"port {port}: shared-TLB lookup granted in cycle {cycle} with no request "
                     f"waiting for translation")
            return
        request = queue[index]
        if request.vaddr >> 12 != vpn:
            sb.error(f"port {port}: lookup of VPN {vpn:#x} granted in cycle {cycle}, but the "
                     f"oldest untranslated request (accepted {request.accept}) has VPN "
                     f"{request.vaddr >> 12:#x}")
            return
        if not hasattr(request, "lookup_cycles"):
            request.lookup_cycles = []
            request.interval_lookups = 0
            request.translation_lookups = 0
            request.translation_peak = 0
            request.restarts = []
            self.requests.append(request)
        request.lookup_cycles.append(cycle)
        request.interval_lookups += 1
        request.translation_lookups += 1
        request.translation_peak = max(request.translation_peak, request.translation_lookups)
        if request.interval_lookups == LOOKUPS_PER_INTERVAL + 1:
            sb.error(f"port {port}: request {request.vaddr:#x} accepted {request.accept} looked "
                     f"up the shared TLB {request.interval_lookups} times without a fence "
                     f"acceptance in between, in cycles {request.lookup_cycles}")
        if request.translation_lookups == LOOKUPS_PER_TRANSLATION + 1:
            sb.error(f"port {port}: request {request.vaddr:#x} accepted {request.accept} looked "
                     f"up the shared TLB more than {LOOKUPS_PER_TRANSLATION} times for one "
                     f"translation, in cycles {request.lookup_cycles}, translations begun "
                     f"again in cycles {request.restarts}")

    def watch_response(self, port, seen, cycle):
        queue = self.env.scoreboard.queues[port]
        head = queue[0] if queue else None
        valid = seen["rsp_valid"][port]
        fault = seen["rsp_fault"][port]
        payload = (seen["rsp_paddr"][port] if fault == sv39.FAULT_NONE else None, fault)
        held = self.held[port]
        if held is not None and held[0] is head and (not valid or payload != held[1]):
            self.withdrawals += 1
            self.restart(head, cycle)
        ready = self.env.ports[port].rsp_ready
        if not ready:
            self.ready_low[port].append(cycle)
        self.held[port] = (head, payload) if valid and head is not None and not ready else None

    def acceptance(self, seen, cycle):
        for port, queue in enumerate(self.env.scoreboard.queues):
            for index, request in enumerate(queue):
                if not hasattr(request, "lookup_cycles"):
                    continue
                request.interval_lookups = 0
                if index > 0 and seen["rsp_valid"][port]:
                    self.hidden_restarts += 1
                    self.restart(request, cycle)

    @staticmethod
    def restart(request, cycle):
        if hasattr(request, "lookup_cycles"):
            request.translation_lookups = 0
            request.restarts.append(cycle)

    def ready_held(self, request) -> bool:
        delivered = getattr(request, "delivered", None)
        if delivered is None:
            return False
        low = self.ready_low[request.port]
        index = bisect_left(low, request.accept)
        return index == len(low) or low[index] > delivered

    def read_shown(self, arid, address, cycle):
        tail = False
        walk = self.open.get(arid)
        if walk is not None:
            last = walk.reads[-1]
            follows = (last.beat is not None and last.resp == AxiResp.OKAY and
                       pte_pointer(last.data) and
                       address & ~0xFFF == sv39.pte_ppn(last.data) << 12)
            if follows and not self.crossed(walk.start, cycle - 2):
                walk.reads.append(WalkRead(address, cycle))
                return
            tail = follows
            self.close(arid)
        candidates = []
        for queue in self.env.scoreboard.queues:
            for request in queue:
                key = walk_key(request)
                if key is not None:
                    candidates.append((key, request))
        walk = Walk(arid=arid, shown=cycle, candidates=candidates, tail=tail)
        walk.reads.append(WalkRead(address, cycle))
        self.open[arid] = walk

    def beat(self, rid, data, resp, cycle):
        walk = self.open.get(rid)
        if walk is None or walk.reads[-1].beat is not None:
            return
        read = walk.reads[-1]
        read.beat = cycle
        read.data = data
        read.resp = resp
        if resp != AxiResp.OKAY or not pte_pointer(data):
            self.close(rid)

    def close(self, arid):
        walk = self.open.pop(arid)
        beats = [read.beat for read in walk.reads if read.beat is not None]
        walk.end = beats[-1] if beats else self.env.cycle
        for key, request in walk.candidates:
            if key not in walk.keys:
                outcome = self.follow(walk, request)
                if outcome is not None:
                    walk.keys[key] = outcome
        self.walks.append(walk)

    # ATTRIBUTION
    def roots(self, request, cycle):
        """Root tables a walk of the request may descend from."""
        found = {sv39.satp_ppn(request.satp) << 12}
        hart = request.port // 2
        if not self.env.scoreboard.unfenced_reuse or \
                not self.satp_held(hart, request.satp, request.accept, cycle):
            return found
        cycles, values = self.satp_log[hart]
        for start, value in zip(cycles, values):
            if start <= cycle and sv39.satp_mode(value) == sv39.SATP_MODE_SV39 and \
                    sv39.satp_asid(value) == sv39.satp_asid(request.satp):
                found.add(sv39.satp_ppn(value) << 12)
        return found

    def tables(self, roots, vaddr, level, cycle):
        """Every table a walk of vaddr may read at a level, from PTE values since reset."""
        found = set(roots)
        for above in range(sv39.LEVELS - 1, level, -1):
            below = set()
            for table in found:
                address = table + sv39.vpn_part(vaddr, above) * sv39.PTE_BYTES
                for _first, _last, value in self.env.scoreboard.segments(address, cycle):
                    if pte_pointer(value):
                        below.add(sv39.pte_ppn(value) << 12)
            found = below
        return found

    def follow(self, walk, request) -> Optional[str]:
        reads = walk.reads
        for level in range(sv39.LEVELS - 1, -1, -1):
            if len(reads) > level + 1:
                continue
            if any(read.address & 0xFFF != sv39.vpn_part(request.vaddr, level - index) * 8
                   for index, read in enumerate(reads)):
                continue
            roots = self.roots(request, walk.shown)
            if reads[0].address & ~0xFFF not in self.tables(roots, request.vaddr, level,
                                                            walk.shown):
                continue
            last = reads[-1]
            if last.beat is None:
                return "cut"
            return pte_outcome(last.data, last.resp, level - len(reads) + 1)
        return None

    # HISTORY
    def crossed(self, first, last) -> bool:
        """A fence acceptance or reset cycle lies in [first, last]."""
        index = bisect_left(self.boundaries, first)
        return index < len(self.boundaries) and self.boundaries[index] <= last

    def satp_at(self, hart, cycle):
        cycles, values = self.satp_log[hart]
        index = bisect_right(cycles, cycle)
        return values[index - 1] if index else None

    def satp_held(self, hart, satp, first, last) -> bool:
        cycles, values = self.satp_log[hart]
        if self.satp_at(hart, first) != satp:
            return False
        index = bisect_right(cycles, first)
        return all(value == satp for cycle, value in zip(cycles[index:], values[index:])
                   if cycle <= last)

    def first_write(self, cycle):
        index = bisect_left(self.writes, cycle)
        return self.writes[index] if index < len(self.writes) else None

    def cached(self, walk, key) -> bool:
        """The walk ended with a leaf that is cached for some hart."""
        if walk.keys.get(key) != "leaf" or self.crossed(walk.start, walk.end):
            return False
        return any(self.satp_at(hart, walk.end) == key[1] for hart in range(NUM_HARTS))

    def excused(self, later, earlier, key) -> bool:
        """A request of the key may miss the written leaf: its hart was not under the key's
        satp at the leaf's R beat, or has changed satp since the request's transfer."""
        for candidate, request in later.candidates:
            if candidate != key:
                continue
            hart = request.port // 2
            if self.satp_at(hart, earlier.end) != key[1] or \
                    not self.satp_held(hart, key[1], request.accept, later.start):
                return True
        return False

    @staticmethod
    def from_root(walk, key) -> bool:
        return walk.reads[0].address & ~0xFFF == sv39.satp_ppn(key[1]) << 12

    def beside(self, later, earlier, key) -> bool:
        """The later walk is a root walk of a request whose hart has changed satp since
        its transfer, and the earlier one started from a walk-cache entry."""
        if not self.from_root(later, key) or self.from_root(earlier, key):
            return False
        return any(candidate == key and
                   not self.satp_held(request.port // 2, key[1], request.accept, later.start)
                   for candidate, request in later.candidates)

    # WALK-CACHE ENTRY HARTS
    def index_pointers(self):
        self.pointers = {}
        installs = []
        for walk in self.walks:
            installed = self.installable(walk)
            for index, read in enumerate(walk.reads):
                if read.beat is not None and read.resp == AxiResp.OKAY and \
                        pte_pointer(read.data):
                    table = sv39.pte_ppn(read.data) << 12
                    self.pointers.setdefault(table, []).append((read, walk))
                    keys = self.entry_keys(walk, index) if installed else frozenset()
                    if keys:
                        installs.append((read.beat, keys))
        installs.sort(key=lambda install: install[0])

        # Installs that may find the walk cache full of other keys
        capacity = self.env.build.wc_entries
        clears = sorted(self.clears, key=lambda clear: clear[0])
        position = 0
        present: List[frozenset] = []
        self.full_installs = []
        for beat, keys in installs:
            while position < len(clears) and clears[position][0] <= beat:
                _cycle, asid, vpn = clears[position]
                position += 1
                present = [other for other in present
                           if not any(self.may_clear(asid, vpn, key) for key in other)]
            others = [other for other in present if not other & keys]
            if distinct_lower_bound(others, capacity) >= capacity:
                self.full_installs.append((beat, keys))
            if keys not in present:
                present.append(keys)

    def installable(self, walk) -> bool:
        """The pointers of the walk are cached, whatever its outcome, unless a fence or reset
        crossed it."""
        return not walk.tail and bool(walk.keys) and not self.crossed(walk.start, walk.end)

    @staticmethod
    def first_levels(walk, vaddr):
        """Levels that the walk's first read may belong to for a walk of vaddr."""
        for level in range(sv39.LEVELS - 1, -1, -1):
            if len(walk.reads) > level + 1:
                continue
            if all(read.address & 0xFFF == sv39.vpn_part(vaddr, level - index) * sv39.PTE_BYTES
                   for index, read in enumerate(walk.reads)):
                yield level

    def entry_keys(self, walk, index) -> frozenset:
        """Walk-cache keys (level, VPN bits from the top down to that level, ASID or None for
        global) that the pointer at the read index may be installed under."""
        keys = set()
        beat = walk.reads[index].beat
        for vpn, satp in walk.keys:
            # An entry cached for no hart may never be installed
            if all(self.satp_at(hart, beat + 1) != satp for hart in range(NUM_HARTS)):
                continue
            asid = sv39.satp_asid(satp)
            hidden = not self.from_root(walk, (vpn, satp))
            for first in self.first_levels(walk, vpn << 12):
                level = first - index
                if level < 1:
                    continue
                prefix = vpn >> (sv39.VPN_PART_BITS * level)
                keys.add((level, prefix, asid))
                if hidden or any(read.data & sv39.PTE_G for read in walk.reads[:index + 1]):
                    keys.add((level, prefix, None))
        return frozenset(keys)

    def start_keys(self, walk, key) -> frozenset:
        """Keys of the walk-cache entry that the walk started from. The entry may be global
        whatever the path holds, because its upper path is hidden."""
        vpn, satp = key
        keys = set()
        for first in self.first_levels(walk, vpn << 12):
            level = first + 1
            if level < sv39.LEVELS:
                prefix = vpn >> (sv39.VPN_PART_BITS * level)
                keys.update({(level, prefix, sv39.satp_asid(satp)), (level, prefix, None)})
        return frozenset(keys)

    @staticmethod
    def may_clear(asid, vpn, key) -> bool:
        """A fence of the ASID and VPN (None for all) may remove an entry of the key. An
        address fence is taken to cover every ASID to keep the count low."""
        level, prefix, tag = key
        if vpn is not None:
            return vpn >> (sv39.VPN_PART_BITS * level) == prefix
        return asid is None or tag == asid

    def maybe_global(self, read, reader) -> bool:
        """The entry installed from the read may be global. G anywhere on the path counts,
        and a reader that did not start at a root of its keys hides the upper path."""
        if not any(self.from_root(reader, key) for key in reader.keys):
            return True
        for above in reader.reads:
            if above.data & sv39.PTE_G:
                return True
            if above is read:
                return False
        return True

    def dropped(self, read, reader, asid, until) -> bool:
        """A reset or a fence that removes the read's entry for certain came after its beat
        and no later than cycle until."""
        for cycle, fenced in self.drops:
            if not read.beat < cycle <= until:
                continue
            if fenced is None or (fenced == asid and not self.maybe_global(read, reader)):
                return True
        return False

    def replaced(self, walk, key, since) -> bool:
        """An install of another key into a walk cache that may have been full may have
        replaced the walk's start entry after cycle since and before the walk started.

        An install is taken to land in the cycle after its R beat and to be seen only by a
        later probe, which is taken at the walk's start. A walk that started from the same
        table after such an install shows that the entry was still there, unless a read that
        may reinstall it landed before that walk's probe."""
        table = walk.reads[0].address & ~0xFFF
        entry = self.start_keys(walk, key)
        rereads = [read.beat for read, reader in self.pointers.get(table, ())
                   if read.beat > since and self.installable(reader) and
                   self.entry_keys(reader, reader.reads.index(read)) & entry]
        probes = [other.start for other in self.walks
                  if other is not walk and other.reads[0].address & ~0xFFF == table and
                  since < other.start < walk.start and
                  not any(self.from_root(other, other_key) for other_key in other.keys)]
        for beat, keys in self.full_installs:
            if beat <= since:
                continue
            if beat + 1 >= walk.start:
                break
            if keys & entry:
                continue
            if all(any(beat < reread and reread + 1 < probe for reread in rereads)
                   for probe in probes if probe > beat):
                return True
        return False

    def entry_harts(self, walk, key) -> set:
        """Harts the walk-cache entry that the walk started from may have been cached for."""
        table = walk.reads[0].address & ~0xFFF
        vaddr = key[0] << 12
        offsets = {sv39.vpn_part(vaddr, level) * sv39.PTE_BYTES for level in (2, 1)}
        asid = sv39.satp_asid(key[1])
        harts = set()

        # Pointers read before the counter started are unknown until a reset or a global
        # fence, and the walk is then left strict.
        if not any(fenced is None and cycle <= walk.start for cycle, fenced in self.drops):
            return harts

        for read, reader in self.pointers.get(table, ()):
            if read.address & 0xFFF not in offsets or read.beat >= walk.shown:
                continue
            if self.dropped(read, reader, asid, walk.start):
                continue
            if self.replaced(walk, key, read.beat):
                continue
            satps = {satp for _vpn, satp in reader.keys} or \
                {candidate[1] for candidate, _request in reader.candidates}
            for hart in range(NUM_HARTS):
                if not satps or self.satp_at(hart, read.beat + 1) in satps:
                    harts.add(hart)
        return harts

    def other_hart(self, later, earlier, key) -> bool:
        """The earlier walk started from a walk-cache entry, and the later one has a request
        of its key whose hart that entry cannot have been cached for."""
        if self.from_root(earlier, key):
            return False
        harts = self.entry_harts(earlier, key)
        return bool(harts) and any(candidate == key and request.port // 2 not in harts
                   for candidate, request in later.candidates)

    def overlap(self, later, earlier, key) -> Optional[str]:
        where = (f"walk of VPN {key[0]:#x} satp {key[1]:#x} on ARID {later.arid} from "
                 f"cycle {later.shown}, while the walk on ARID {earlier.arid} from cycle "
                 f"{earlier.shown}")
        if not self.from_root(earlier, key):
            where += (f" (from a walk-cache entry of harts at most "
                      f"{sorted(self.entry_harts(earlier, key))})")
        if later.start < earlier.end:
            return f"{where} was in flight (last R beat {earlier.end})"
        if not self.cached(earlier, key):
            return None
        limit = earlier.end + INSTALL_WAIT
        write = self.first_write(earlier.end)
        if write is not None and self.excused(later, earlier, key):
            limit = min(limit, write)
        if later.start <= limit:
            return (f"{where} had ended with a cached leaf in cycle {earlier.end} that was "
                    f"not yet written (started {later.start - earlier.end} cycles after it)")
        return None

    def conflict(self, later, key, earlier_walks) -> Optional[str]:
        for earlier in earlier_walks:
            if earlier.shown >= later.shown or self.crossed(earlier.start, later.start):
                continue
            if self.beside(later, earlier, key):
                self.beside_walks += 1
                continue
            reason = self.overlap(later, earlier, key)
            if reason is None:
                continue

            # Counted only where it lifts a conflict
            if self.other_hart(later, earlier, key):
                self.other_hart_walks += 1
                continue
            return reason
        return None

    # RESULTS
    def walks_of(self, key, since=0) -> List[Walk]:
        return [walk for walk in self.walks if key in walk.keys and walk.shown >= since]

    def finish(self):
        sb = self.env.scoreboard
        for arid in list(self.open):
            self.close(arid)
        self.index_pointers()
        single: Dict[tuple, List[Walk]] = {}
        for walk in self.walks:
            if len(walk.keys) == 1 and not walk.tail:
                single.setdefault(next(iter(walk.keys)), []).append(walk)

        repeated = 0
        unattributed = [walk for walk in self.walks if not walk.keys]
        for walk in unattributed[:5]:
            sb.error(f"walk on ARID {walk.arid} from cycle {walk.shown} reads "
                     f"{[hex(read.address) for read in walk.reads]}, which no walk of an "
                     f"outstanding request reads")
        for walk in self.walks:
            if walk.tail or not walk.keys:
                continue
            reasons = [self.conflict(walk, key, single.get(key, ())) for key in walk.keys]
            if all(reasons):
                repeated += 1
                sb.error("second walk: " + "; ".join(reasons))

        per_key = Counter(key for walk in self.walks for key in walk.keys if len(walk.keys) == 1)
        metric("miss_walks", len(self.walks))
        metric("miss_walk_keys", len(per_key))
        metric("miss_walks_max_per_key", max(per_key.values()) if per_key else 0)
        metric("miss_walks_ambiguous", sum(1 for walk in self.walks if len(walk.keys) > 1))
        metric("miss_walks_stale_tail", sum(1 for walk in self.walks if walk.tail))
        metric("miss_walks_unattributed", len(unattributed))
        metric("miss_walks_repeated", repeated)
        metric("miss_walks_beside_walk_cache", self.beside_walks)
        metric("miss_walks_other_hart_entry", self.other_hart_walks)
        held = [request for request in self.requests if self.ready_held(request)]
        for request in held:
            if len(request.lookup_cycles) > LOOKUPS_IN_ALL:
                sb.error(f"port {request.port}: request {request.vaddr:#x} accepted "
                         f"{request.accept} and answered {request.delivered} with rsp_ready "
                         f"high throughout looked up the shared TLB more than {LOOKUPS_IN_ALL} "
                         f"times, in cycles {request.lookup_cycles}")

        lookups = [len(request.lookup_cycles) for request in self.requests]
        metric("miss_lookup_requests", len(lookups))
        metric("miss_lookups_max", max(lookups) if lookups else 0)
        metric("miss_lookups_two_or_more", sum(1 for count in lookups if count >= 2))
        metric("miss_lookups_max_per_translation",
               max((request.translation_peak for request in self.requests), default=0))
        metric("miss_lookup_requests_ready_held", len(held))
        metric("miss_lookups_max_ready_held",
               max((len(request.lookup_cycles) for request in held), default=0))
        metric("miss_withdrawn_responses", self.withdrawals)
        metric("miss_hidden_restarts", self.hidden_restarts)


# AGENTS
class PortAgent(uvm_component):
    """Request driver, response ready driver and monitor of one port."""

    def __init__(self, name, parent, port):
        super().__init__(name, parent)
        self.port = port
        self.hart = port // 2
        self.items = deque()
        self.source: Optional[Callable] = None
        self.current = None
        self.gap = 0.0
        self.withdraw = 0.0
        self.withdrawn = 0
        self.ready_probability = 1.0
        self.ready_override: Optional[Callable] = None
        self.rsp_ready = 1
        self.rng = random.Random(port)
        self.previous = None  # (valid, ready, paddr, fault) of the last cycle
        self.accepted: List[Request] = []
        self.keep_history = False

    def clear(self):
        self.current = None
        self.previous = None

    def idle(self):
        if self.current is not None or self.items:
            return False
        return self.source is None or self.source.finished(self)

    def drive(self, bench, cycle):
        if self.current is not None and "at" not in self.current and \
                self.rng.random() < self.withdraw:
            self.current = None
            self.withdrawn += 1
        if self.current is None and not bench.in_reset:
            item = None
            if self.items and self.items[0].get("at", 0) <= cycle:
                if "at" in self.items[0] or self.rng.random() >= self.gap:
                    item = self.items.popleft()
            elif not self.items and self.source is not None and self.rng.random() >= self.gap:
                item = self.source(self, cycle)
            if item is not None:
                item.setdefault("access", sv39.ACCESS_READ)
                item.setdefault("priv", sv39.PRIV_S)
                item.setdefault("sum", 0)
                item.setdefault("mxr", 0)
                item["presented"] = cycle
                self.current = item
        if self.ready_override is not None:
            self.rsp_ready = int(self.ready_override(cycle))
        else:
            self.rsp_ready = int(self.rng.random() < self.ready_probability)
        return self.current

    def sample(self, bench, cycle, seen):
        port = self.port
        valid = seen["rsp_valid"][port]
        paddr = seen["rsp_paddr"][port]
        fault = seen["rsp_fault"][port]
        sb = bench.scoreboard

        # Response stability. Outputs hold their old values in the first reset cycle, so a
        # reset cycle is never compared with the cycle after it.
        if bench.in_reset:
            self.previous = None
            return
        if self.previous is not None:
            was_valid, was_ready, was_paddr, was_fault = self.previous
            if was_valid and not was_ready and not bench.fence_accepted_last:
                if not valid or paddr != was_paddr or fault != was_fault:
                    sb.error(f"port {port}: response changed without handshake in cycle "
                             f"{cycle} (no fence accepted in the cycle before)")
        self.previous = (valid, self.rsp_ready, paddr, fault)

        # Request handshake
        if self.current is not None and seen["req_ready"][port]:
            item = self.current
            check_satp_driven(bench, seen, self.hart, cycle, f"port {port} request")
            request = Request(port=port, vaddr=item["vaddr"], access=item["access"],
                              priv=item["priv"], sum=item["sum"], mxr=item["mxr"],
                              satp=seen["satp"][self.hart], accept=cycle,
                              presented=item["presented"], tag=item.get("tag"))
            sb.request(request)
            if self.keep_history:
                self.accepted.append(request)
            self.current = None

        # Response handshake
        head = sb.head(port)
        if valid and head is not None and head.first_valid is None:
            head.first_valid = cycle
        if valid and self.rsp_ready:
            request = sb.response(port, cycle, paddr, fault)
            if request is not None:
                request.delivered = cycle
                request.paddr = paddr
                request.fault = fault
        elif valid:
            sb.stall(port)


class FenceAgent(uvm_component):
    """Fence driver and monitor of one hart."""

    def __init__(self, name, parent, hart):
        super().__init__(name, parent)
        self.hart = hart
        self.items = deque()
        self.current = None
        self.completed: List[Fence] = []

    def clear(self):
        self.current = None

    def idle(self):
        return self.current is None and not self.items

    def drive(self, bench, cycle):
        if self.current is None and not bench.in_reset and self.items:
            if self.items[0].get("at", 0) <= cycle:
                self.current = self.items.popleft()
                self.current["presented"] = cycle
        return self.current

    def sample(self, bench, cycle, seen):
        if bench.in_reset:
            return
        sb = bench.scoreboard
        if seen["fence_done"][self.hart]:
            fence = sb.fence_done(self.hart, cycle)
            if fence is not None:
                self.completed.append(fence)
        if self.current is not None and seen["fence_ready"][self.hart]:
            item = self.current
            check_satp_driven(bench, seen, self.hart, cycle, f"hart {self.hart} fence")
            fence = Fence(hart=self.hart, use_vaddr=bool(item.get("use_vaddr", 0)),
                          vaddr=item.get("vaddr", 0), use_asid=bool(item.get("use_asid", 0)),
                          asid=item.get("asid", 0), accept=cycle)
            fence.presented = item["presented"]
            fence.reads_outstanding = set(bench.reads.keys())
            sb.fence_accept(fence)
            bench.fence_accepted_now = True
            self.current = None


# ENVIRONMENT
class BgTopEnv(uvm_env):
    """Clock, reset, stimulus agents, AXI memory and scoreboard of bg_tlb_top."""

    snapshot_reads = False

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.monitors: List[Callable] = []  # run every cycle with what was sampled

    def build_phase(self):
        self.dut = cocotb.top
        self.build = current_build()
        self.ports = [PortAgent(f"port{p}", self, p) for p in range(NUM_PORTS)]
        self.fences = [FenceAgent(f"fence{h}", self, h) for h in range(NUM_HARTS)]
        self.satp = [0] * NUM_HARTS
        self.satp_late: List[tuple] = []    # (cycle, hart) with satp written after the drive
        self.cycle = 0
        self.in_reset = True
        self.reset_window = (0, 0)
        self.reset_starts: List[int] = []
        self.reset_ends: List[int] = []
        self.fence_accepted_now = False
        self.fence_accepted_last = False
        self.reads: Dict[int, tuple] = {}
        self.ar_log: List[tuple] = []
        self.r_log: List[tuple] = []
        self.r_overtakes = 0
        self.clock = None
        self.history = ImageHistory({})
        self.scoreboard = Scoreboard(self.history, NUM_PORTS, log=self.logger)
        self.seen = None
        self.driven: Dict[str, object] = {}
        self.cycle_hooks: List[Callable] = []
        self.qreq_n = 1
        self.trace = int(os.environ.get("BG_TRACE", "0"))
        self.miss_counters: Optional[MissCounters] = None

    # SET-UP
    async def start(self, image_words=None, error_words=None, latency=(20, 20), seed=0,
                    reset_cycles=5, out_of_order=False, r_gap=0.0):
        dut = self.dut
        self.history.base = dict(image_words or {})
        self.history.error_words = set(error_words or ())
        self.ram = self.page_table_memory(seed)
        self.ram.set_latency(*latency)
        self.ram.set_order(out_of_order, r_gap)
        self.scoreboard.latency_bound = self.response_bound(latency[1])
        self.scoreboard.share_slack = share_slack(latency[1])
        self.ram.load(self.history.base)
        self.ram.error_words = self.history.error_words
        self.apply_inputs(initial=True)
        dut.rst_n.value = 0
        # Start low so the first rising edge comes after rst_n is low.
        dut.clk.value = 0
        self.clock = Clock(dut.clk, CLOCK_NS, unit="ns")
        self.clock.start(start_high=False)
        self.reset_window = (1, 1 + reset_cycles)
        self.reset_starts.append(0)
        cocotb.start_soon(self.cycle_loop())
        while self.in_reset:
            await RisingEdge(dut.clk)

    def page_table_memory(self, seed) -> PageTableRam:
        return PageTableRam(self.dut, self.dut.clk, self.dut.rst_n, seed=seed,
                            snapshot=self.snapshot_reads)

    def count_misses(self) -> MissCounters:
        """Count walks per page and satp and lookups per request from this cycle on."""
        if self.miss_counters is None:
            self.miss_counters = MissCounters(self)
            self.monitors.append(self.miss_counters.sample)
        return self.miss_counters

    def response_bound(self, memory_latency: int) -> int:
        """Response bound of the interface specification for a memory latency."""
        walks = 3 * 8 * (3 * memory_latency + 20)
        return walks + 2 * (2 * self.build.stlb_sets + memory_latency + 8)

    def load_words(self, words: Dict[int, int]):
        """Change PTEs now, in memory and in the history the scoreboard reads."""
        for addr, value in words.items():
            self.ram.write_qword(addr, value)
            self.history.write(self.cycle, addr, value)

    def reset(self, cycles: int) -> int:
        """Assert rst_n for `cycles` cycles from the next one; returns the first cycle after."""
        start = self.cycle + 1
        self.reset_window = (start, start + cycles)
        return start + cycles

    # CYCLE LOOP
    def apply_inputs(self, initial=False):
        dut = self.dut
        requests = [p.current for p in self.ports]
        fences = [f.current for f in self.fences]
        dut.req_valid.value = pack([r is not None for r in requests], 1)
        dut.req_vaddr.value = pack([r["vaddr"] if r else 0 for r in requests], VADDR_WIDTH)
        dut.req_access.value = pack([r["access"] if r else 0 for r in requests], 2)
        dut.req_priv.value = pack([r["priv"] if r else 0 for r in requests], 2)
        dut.req_sum.value = pack([r["sum"] if r else 0 for r in requests], 1)
        dut.req_mxr.value = pack([r["mxr"] if r else 0 for r in requests], 1)
        dut.rsp_ready.value = pack([p.rsp_ready for p in self.ports], 1)
        dut.satp.value = pack(self.satp, SATP_WIDTH)
        dut.fence_valid.value = pack([f is not None for f in fences], 1)
        dut.fence_use_vaddr.value = pack([f.get("use_vaddr", 0) if f else 0 for f in fences], 1)
        dut.fence_vaddr.value = pack([f.get("vaddr", 0) if f else 0 for f in fences],
                                     VADDR_WIDTH)
        dut.fence_use_asid.value = pack([f.get("use_asid", 0) if f else 0 for f in fences], 1)
        dut.fence_asid.value = pack([f.get("asid", 0) if f else 0 for f in fences], ASID_WIDTH)
        dut.qreq_n.value = self.qreq_n
        self.driven = {
            "req_valid": [request is not None for request in requests],
            "fence_valid": [fence is not None for fence in fences],
            "qreq_n": self.qreq_n,
        }

    def sample_outputs(self):
        dut = self.dut
        return {
            "req_ready": unpack(int(dut.req_ready.value), NUM_PORTS, 1),
            "rsp_valid": unpack(int(dut.rsp_valid.value), NUM_PORTS, 1),
            "rsp_paddr": unpack(int(dut.rsp_paddr.value), NUM_PORTS, PADDR_WIDTH),
            "rsp_fault": unpack(int(dut.rsp_fault.value), NUM_PORTS, 2),
            "fence_ready": unpack(int(dut.fence_ready.value), NUM_HARTS, 1),
            "fence_done": unpack(int(dut.fence_done.value), NUM_HARTS, 1),
            "arvalid": int(dut.m_axi_arvalid.value),
            "arready": int(dut.m_axi_arready.value),
            "arid": int(dut.m_axi_arid.value),
            "araddr": int(dut.m_axi_araddr.value),
            "ar_fields": (int(dut.m_axi_arlen.value), int(dut.m_axi_arsize.value),
                          int(dut.m_axi_arburst.value), int(dut.m_axi_arlock.value),
                          int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value)),
            "rvalid": int(dut.m_axi_rvalid.value),
            "rready": int(dut.m_axi_rready.value),
            "rid": int(dut.m_axi_rid.value),
            "rresp": int(dut.m_axi_rresp.value),
            "qaccept_n": int(dut.qaccept_n.value),
            "qdeny": int(dut.qdeny.value),
            "qactive": int(dut.qactive.value),
            # An input, read back so the model gets the satp the design saw this cycle
            "satp": unpack(int(dut.satp.value), NUM_HARTS, SATP_WIDTH),
        }

    async def cycle_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # Reset
            if self.reset_window[0] <= cycle < self.reset_window[1]:
                if not self.in_reset:
                    self.reset_starts.append(cycle)
                self.in_reset = True
                for agent in self.ports + self.fences:
                    agent.clear()
                self.reads.clear()
            elif self.in_reset:
                self.in_reset = False
                self.reset_ends.append(cycle)
                self.scoreboard.reset(cycle)
            dut.rst_n.value = 0 if self.in_reset else 1

            # Drive
            for hook in list(self.cycle_hooks):
                hook(self, cycle)
            for agent in self.ports + self.fences:
                agent.drive(self, cycle)
            self.apply_inputs()

            # Sample
            await ReadOnly()
            seen = self.sample_outputs()
            self.seen = seen
            self.fence_accepted_last = self.fence_accepted_now
            self.fence_accepted_now = False
            # Outputs are flops with a synchronous reset, so they are low from the first edge
            # with rst_n low, which is the second reset cycle.
            if self.in_reset and self.reset_starts and cycle > self.reset_starts[-1]:
                self.check_reset_outputs(seen, cycle)
            self.check_axi(seen, cycle)
            feed_model(self, seen, cycle)
            for monitor in list(self.monitors):
                monitor(self, seen, cycle)
            for agent in self.fences:
                agent.sample(self, cycle, seen)
            for agent in self.ports:
                agent.sample(self, cycle, seen)
            if self.trace and cycle <= self.trace:
                self.print_cycle(seen, cycle)

    def print_cycle(self, seen, cycle):
        requests = " ".join(f"{p.current['vaddr']:010x}" if p.current else "-" * 10
                            for p in self.ports)
        self.logger.info(
            f"{cycle:6d} rst {int(self.in_reset)} req {requests} ready {seen['req_ready']} "
            f"rsp {seen['rsp_valid']} taken {[p.rsp_ready for p in self.ports]} "
            f"ar {seen['arvalid']}{seen['arready']} {seen['arid']}:{seen['araddr']:x} "
            f"r {seen['rvalid']} {seen['rid']} fence {seen['fence_ready']} "
            f"done {seen['fence_done']}")

    # PROTOCOL CHECKS
    def check_reset_outputs(self, seen, cycle, where="during reset"):
        sb = self.scoreboard
        for name in ("req_ready", "fence_ready", "rsp_valid", "fence_done"):
            if any(seen[name]):
                sb.error(f"cycle {cycle}: {name} {seen[name]} {where}")
        for name in ("arvalid", "qaccept_n", "qdeny"):
            if seen[name]:
                sb.error(f"cycle {cycle}: {name} high {where}")

    def check_axi(self, seen, cycle):
        sb = self.scoreboard
        if self.in_reset:
            return
        if not seen["rready"]:
            sb.error(f"cycle {cycle}: RREADY low")
        if seen["arvalid"] and seen["arready"]:
            arid = seen["arid"]
            if seen["ar_fields"] != (AR_LEN, AR_SIZE, AR_BURST_INCR, AR_LOCK, AR_CACHE, AR_PROT):
                sb.error(f"cycle {cycle}: AR attributes {seen['ar_fields']}")
            if seen["araddr"] & 0x7:
                sb.error(f"cycle {cycle}: ARADDR {seen['araddr']:#x} not 8-byte aligned")
            if arid in self.reads:
                sb.error(f"cycle {cycle}: second read outstanding on ARID {arid}")
            if arid >= self.build.num_walkers:
                sb.error(f"cycle {cycle}: ARID {arid} without a walker")
            self.reads[arid] = (cycle, seen["araddr"])
            self.ar_log.append((cycle, arid, seen["araddr"]))
        if seen["rvalid"] and seen["rready"]:
            rid = seen["rid"]
            if rid not in self.reads:
                sb.error(f"cycle {cycle}: R beat on ARID {rid} with no read outstanding")
            else:
                issued, addr = self.reads.pop(rid)
                if any(other < issued for other, _ in self.reads.values()):
                    self.r_overtakes += 1
                self.r_log.append((cycle, rid, addr, issued, seen["rresp"]))
                # Two beats due in one cycle leave one after the other.
                if not self.ram.low <= cycle - issued <= self.ram.high + 1:
                    sb.error(f"testbench: R {cycle - issued} cycles after AR, memory set to "
                             f"{self.ram.low}..{self.ram.high}")

    # WAITING
    def quiet(self):
        return (all(p.idle() for p in self.ports) and all(f.idle() for f in self.fences)
                and self.scoreboard.outstanding() == 0
                and not self.scoreboard.open_fence)

    async def wait_cycles(self, count: int):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_quiet(self, limit: int) -> bool:
        """Wait until every item is sent and answered; False after `limit` cycles."""
        for _ in range(limit):
            if self.scoreboard.flooded():
                raise AssertionError(f"stopped after {len(self.scoreboard.errors)} errors, "
                                     f"first ones:\n" + "\n".join(self.scoreboard.errors[:20]))
            if self.quiet():
                await self.wait_cycles(2)
                return True
            await RisingEdge(self.dut.clk)
        return self.quiet()

    def finish(self, limit_reached: bool = False):
        """Final checks of a test; raises with every error found."""
        sb = self.scoreboard
        if self.miss_counters is not None:
            self.miss_counters.finish()
        sb.check_drained()
        self.logger.info(sb.summary())
        if self.satp_late:
            self.logger.info(f"satp written after the inputs were driven in "
                             f"{len(self.satp_late)} cycles, first (cycle, hart) "
                             f"{self.satp_late[:4]}")
        if sb.errors:
            # Reset-cycle errors repeat on every reset, so list the others first
            ordered = sorted(sb.errors, key=lambda text: "during reset" in text)
            shown = "\n".join(ordered[:20])
            raise AssertionError(f"{len(sb.errors)} errors, first ones:\n{shown}")
