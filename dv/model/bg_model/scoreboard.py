from bisect import bisect_right
from collections import deque
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional, Set

from . import sv39

LEVEL_SIZE = {0: sv39.PAGE_4K, 1: sv39.PAGE_2M, 2: sv39.PAGE_1G}

# A walk's leaf is written into the shared TLB at most this many cycles after its R beat,
# and a miss in that time takes the walk's result.
LEAF_WRITE_LIMIT = 12


class CheckError(AssertionError):
    pass


class ImageHistory:
    """Page-table memory over time. A write in cycle c is seen by reads in cycles >= c."""

    def __init__(self, words: Dict[int, int], error_words: Optional[Set[int]] = None):
        self.base = dict(words)
        self.changes: Dict[int, List[tuple]] = {}
        self.error_words = set(error_words or ())

    def write(self, cycle: int, addr: int, value: int):
        self.changes.setdefault(addr & ~0x7, []).append((cycle, value))

    def value(self, addr: int, cycle: int) -> int:
        addr &= ~0x7
        history = self.changes.get(addr)
        if history:
            index = bisect_right([c for c, _ in history], cycle)
            if index:
                return history[index - 1][1]
        return self.base.get(addr, 0)

    def reader(self, cycle: int, touched: Optional[Set[int]] = None):
        def read_pte(addr):
            addr &= ~0x7
            if touched is not None:
                touched.add(addr)
            return self.value(addr, cycle), addr not in self.error_words
        return read_pte

    def change_cycles(self, addr: int) -> List[int]:
        return [c for c, _ in self.changes.get(addr & ~0x7, ())]


@dataclass
class Fence:
    hart: int
    use_vaddr: bool
    vaddr: int
    use_asid: bool
    asid: int
    accept: int
    done: Optional[int] = None

    @property
    def form(self) -> str:
        return {(0, 0): "global", (0, 1): "asid", (1, 0): "vaddr", (1, 1): "vaddr_asid"}[
            (int(self.use_vaddr), int(self.use_asid))]

    def covers(self, result: sv39.Translation, satp: int, vaddr: int) -> bool:
        if result.passthrough:
            return False
        if self.use_asid and (result.is_global or sv39.satp_asid(satp) != self.asid):
            return False
        if self.use_vaddr:
            size = result.size if result.size is not None else LEVEL_SIZE[result.level]
            mask = ~(sv39.PAGE_BYTES[size] - 1) & ((1 << sv39.VADDR_WIDTH) - 1)
            if (self.vaddr ^ vaddr) & mask:
                return False
        return True


@dataclass
class Request:
    port: int
    vaddr: int
    access: int
    priv: int
    sum: int
    mxr: int
    satp: int
    accept: int
    presented: int = 0
    stalls: int = 0
    tag: object = None
    first_valid: Optional[int] = None


@dataclass
class Stats:
    requests: int = 0
    responses: int = 0
    faults: Dict[int, int] = field(default_factory=lambda: {0: 0, 1: 0, 2: 0})
    stale_allowed: int = 0
    fences: int = 0
    max_latency: int = 0


class Scoreboard:
    """In-order, exactly-once response checking for every port, against ImageHistory.

    The rule follows the Caching and Fences sections of the Bluegrass-TLB
    interface note. A response is checked against a set of legal answers:

      Let D be the cycle the response is transferred (rsp_valid and rsp_ready).
      A candidate answer is the translation of the request (its vaddr, access,
      priv, SUM, MXR and the satp of its hart in its transfer cycle) by a walk
      whose PTE reads each see the page-table image of some cycle T <= D, with
      T never decreasing from one level to the next. The candidate is legal when
      every T is not before the end of the last reset, and for every fence that
      covers the candidate and whose fence_done pulsed no later than D, the leaf
      read is not before the fence's transfer cycle and, for the forms without
      use_vaddr, neither is any non-leaf read. A passthrough request (priv M or
      satp MODE other than 8) has exactly one answer.

    A fence covers a candidate as SFENCE.VMA covers the cached translation it
    would be held in: the translation has the request's ASID, the G bit ORed
    along the path, and the page size of the leaf. For a fault the region is
    that of the level the walk stopped at, and the PTE it stopped at counts as
    the leaf. A fence from either hart counts, because the block applies every
    fence to both harts.

    When no non-leaf PTE changes, this is the same as letting the whole walk see
    one cycle T. A non-leaf PTE that changed may still be used in its old form
    after a covering fence with use_vaddr, because those forms keep the walk cache.

    Two rules narrow this when the environment feeds them.

    Fences. A request transferred no later than a fence's transfer whose
    response is first shown after that transfer and no later than the fence's
    fence_done was translated again after the fence while it ran. No walk starts
    while a fence runs, so the answer comes from a TLB. It is a translation or a
    permission fault, the fence does not cover it, and its leaf was read no
    later than the fence's transfer cycle. When the environment reports each
    cycle's response (observe), the last unchanged presentation counts.

    Harts. ASIDs are local to a hart. A non-global leaf is cached for the harts
    whose live satp equals the walk's satp at the leaf's R beat. With live satp
    values recorded (note_satp), a leaf read at T is legal for a request of hart
    h under satp S only when h ran S within share_slack cycles after T, or T is
    no earlier than LEAF_WRITE_LIMIT + share_slack cycles before the transfer of
    this or an earlier request of h under S, which covers its own walk and a walk
    it joined.

    A test may also let a hart take an ASID back for another root without a fence
    (unfenced_reuse). Entries cached under the other root then stay usable by that
    hart's requests under the ASID, as the privileged specification allows, so a
    request also matches a walk under any root its hart ran with that ASID since the
    last global or ASID fence of it was accepted. This applies only while the hart kept
    the request's satp from the transfer to the first showing of the response, because
    a request whose hart has changed satp since the transfer uses no cached translation.
    """

    def __init__(self, history: ImageHistory, num_ports: int = 4, latency_bound: int = 2000,
                 log=None):
        self.history = history
        self.num_ports = num_ports
        self.latency_bound = latency_bound
        self.log = log
        self.queues = [deque() for _ in range(num_ports)]
        self.fences: List[Fence] = []
        self.open_fence: Dict[int, Fence] = {}
        self.reset_end = 0
        self.errors: List[str] = []
        self.logged_errors = 30
        self.error_limit = 200
        self.stats = Stats()
        self.delivered: List[tuple] = []   # (request, paddr, fault, cycle)
        self.asid_roots: Dict[tuple, int] = {}
        self.shown: Dict[int, tuple] = {}   # port -> (first cycle, paddr, fault)
        self.observed = False
        self.satp_history: Dict[int, List[tuple]] = {}
        self.share_slack: Optional[int] = None
        self.hart_windows: Dict[tuple, List[tuple]] = {}
        self.replay_checked = 0
        self.preemptions = 0
        self.preempted: List[tuple] = []   # (global fence, running fence, outcome)
        self.unfenced_reuse = False

    # ERRORS
    def error(self, text: str):
        self.errors.append(text)
        if self.log and len(self.errors) <= self.logged_errors:
            self.log.error(text)

    def flooded(self) -> bool:
        return len(self.errors) >= self.error_limit

    # RESET
    def reset(self, cycle: int):
        self.pending_preemptions(cycle)
        for queue in self.queues:
            queue.clear()
        self.open_fence.clear()
        self.asid_roots.clear()
        self.shown.clear()
        self.hart_windows.clear()
        self.reset_end = cycle

    # PORT AND HART OBSERVATIONS
    def observe(self, port: int, cycle: int, valid: int, paddr: int, fault: int):
        """Record since when a port's response has been shown unchanged. Call it every cycle
        before the handshakes of that cycle are reported."""
        self.observed = True
        if not valid:
            self.shown.pop(port, None)
            return
        payload = (paddr if fault == sv39.FAULT_NONE else None, fault)
        shown = self.shown.get(port)
        if shown is None or shown[1:] != payload:
            self.shown[port] = (cycle,) + payload

    def note_satp(self, hart: int, cycle: int, satp: int):
        """Record the live satp of a hart in a cycle. Only changes are kept."""
        history = self.satp_history.setdefault(hart, [])
        if not history or history[-1][1] != satp:
            history.append((cycle, satp))

    def share_windows(self, request: Request) -> Optional[List[tuple]]:
        """Cycles in which a non-global leaf read could have been cached for the request's
        hart, or None when live satp values are not recorded."""
        hart = request.port // 2
        history = self.satp_history.get(hart)
        if self.share_slack is None or not history:
            return None
        slack = self.share_slack
        windows = []
        for index, (start, value) in enumerate(history):
            if value != request.satp:
                continue
            end = history[index + 1][0] - 1 if index + 1 < len(history) else None
            windows.append((start - slack, end))
        reach = LEAF_WRITE_LIMIT + slack
        windows.append((request.accept - reach, None))
        windows += self.hart_windows.get((hart, request.satp), [])
        return windows

    def satp_held(self, hart: int, satp: int, first: int, last: int) -> bool:
        """The hart ran satp in every cycle from first to last."""
        history = self.satp_history.get(hart, [])
        index = bisect_right([cycle for cycle, _ in history], first)
        if not index or history[index - 1][1] != satp:
            return False
        return all(value == satp for cycle, value in history[index:] if cycle <= last)

    def reused_roots(self, request: Request, first_shown: int, cycle: int) -> List[int]:
        """Other satp values of the request's ASID whose cached entries the request may
        use after an unfenced ASID reuse."""
        hart = request.port // 2
        if not self.unfenced_reuse or request.priv == sv39.PRIV_M or \
                sv39.satp_mode(request.satp) != sv39.SATP_MODE_SV39 or \
                not self.satp_held(hart, request.satp, request.accept, first_shown):
            return []
        asid = sv39.satp_asid(request.satp)
        cleared = max([self.reset_end] + [fence.accept for fence in self.fences
                                          if not fence.use_vaddr and fence.accept <= cycle and
                                          (not fence.use_asid or fence.asid == asid)])
        history = self.satp_history.get(hart, [])
        found = []
        for index, (start, value) in enumerate(history):
            end = history[index + 1][0] - 1 if index + 1 < len(history) else cycle
            if value == request.satp or end < cleared or start > cycle or \
                    sv39.satp_mode(value) != sv39.SATP_MODE_SV39 or \
                    sv39.satp_asid(value) != asid or value in found:
                continue
            found.append(value)
        return found

    # REQUESTS
    def request(self, request: Request):
        self.stats.requests += 1
        hart = request.port // 2
        if request.access not in (sv39.ACCESS_READ, sv39.ACCESS_WRITE, sv39.ACCESS_EXECUTE) or \
                request.priv not in (sv39.PRIV_U, sv39.PRIV_S, sv39.PRIV_M):
            self.error(f"stimulus: port {request.port} sent access {request.access} priv "
                       f"{request.priv}")
        if sv39.satp_mode(request.satp) == sv39.SATP_MODE_SV39 and request.priv != sv39.PRIV_M:
            key = (hart, sv39.satp_asid(request.satp))
            root = sv39.satp_ppn(request.satp)
            if self.unfenced_reuse:
                self.asid_roots[key] = root
            elif self.asid_roots.setdefault(key, root) != root:
                self.error(f"stimulus: hart {hart} reuses ASID {key[1]} for a new root "
                           f"without a fence (cycle {request.accept})")
        self.queues[request.port].append(request)

    def stall(self, port: int):
        for request in self.queues[port]:
            request.stalls += 1

    def outstanding(self, port: Optional[int] = None) -> int:
        if port is not None:
            return len(self.queues[port])
        return sum(len(q) for q in self.queues)

    def head(self, port: int) -> Optional[Request]:
        return self.queues[port][0] if self.queues[port] else None

    # RESPONSES
    def segments(self, addr: int, cycle: int) -> List[tuple]:
        """(first, last, value) for each value a PTE held from the last reset to `cycle`."""
        starts = [self.reset_end] + [c for c in self.history.change_cycles(addr)
                                     if self.reset_end < c <= cycle]
        starts = sorted(set(starts))
        return [(start, (starts[index + 1] - 1) if index + 1 < len(starts) else cycle,
                 self.history.value(addr, start)) for index, start in enumerate(starts)]

    def walks(self, request: Request, cycle: int):
        """Every walk over the PTE values held since the last reset, as (translation,
        windows), where windows gives the cycles each PTE read of the walk may have seen.

        The reads of one walk may see different moments, because a non-leaf PTE can come
        from the walk cache, but never a moment before the one the read above saw.
        """
        found = []
        choices: List[int] = []
        while True:
            windows: List[tuple] = []
            counts: List[int] = []

            def read_pte(addr):
                earliest = windows[-1][0] if windows else self.reset_end
                options = [option for option in self.segments(addr, cycle)
                           if option[1] >= earliest]
                if len(counts) == len(choices):
                    choices.append(0)
                first, last, value = options[choices[len(counts)]]
                counts.append(len(options))
                windows.append((max(first, earliest), last))
                return value, (addr & ~0x7) not in self.history.error_words

            result = sv39.translate(read_pte, request.satp, request.vaddr, request.access,
                                    request.priv, request.sum, request.mxr)
            found.append((result, windows))

            # Next combination, last read first
            del choices[len(counts):]
            while choices and choices[-1] + 1 >= counts[len(choices) - 1]:
                choices.pop()
            if not choices:
                return found
            choices[-1] += 1

    def candidates(self, request: Request, cycle: int, replays=(), shared=None):
        """Legal translations for a response delivered in `cycle`.

        A completed fence that covers a translation orders the leaf PTE it was made from.
        The forms without a vaddr also order every non-leaf PTE on its path, while the
        vaddr forms leave cached non-leaf PTEs usable. replays are the fences still running
        when the response was made for a request they sent back, and shared the cycles in
        which a non-global leaf could be cached for the request's hart.
        """
        legal = []
        for result, windows in self.walks(request, cycle):
            if result.passthrough:
                legal.append(result)
                continue
            ceiling = cycle
            if replays:
                if not result.cacheable or any(fence.covers(result, request.satp, request.vaddr)
                                               for fence in replays):
                    continue
                ceiling = min(fence.accept for fence in replays)
            allowed = None if result.is_global else shared
            floor_leaf = self.reset_end
            floor_path = self.reset_end
            for fence in self.fences:
                if fence.done is not None and fence.done <= cycle and \
                        fence.covers(result, request.satp, request.vaddr):
                    floor_leaf = max(floor_leaf, fence.accept)
                    if not fence.use_vaddr:
                        floor_path = max(floor_path, fence.accept)

            # Earliest moment of each read that meets the floors and keeps walk order
            moment = floor_path
            for index, (first, last) in enumerate(windows):
                moment = max(moment, first)
                if index == len(windows) - 1:
                    moment = max(moment, floor_leaf)
                    last = min(last, ceiling)
                    if allowed is not None:
                        moment = earliest_in(allowed, moment, last)
                if moment is None or moment > last:
                    break
            else:
                legal.append(result)
        return legal

    def replaying_fences(self, request: Request, port: int, cycle: int) -> List[Fence]:
        """Fences that sent the request back and were still running when the delivered
        response was first shown."""
        shown = self.shown.pop(port, None)
        if self.observed:
            first = shown[0] if shown is not None else cycle
        else:
            # Without observations the first valid cycle counts only while no fence could
            # have withdrawn the response since.
            first = request.first_valid if request.first_valid is not None else cycle
            if any(first <= fence.accept < cycle for fence in self.fences):
                return []
        return [fence for fence in self.fences
                if fence.accept >= self.reset_end and request.accept <= fence.accept < first
                and (fence.done is None or first <= fence.done)]

    def response(self, port: int, cycle: int, paddr: int, fault: int):
        if not self.queues[port]:
            self.error(f"port {port}: response in cycle {cycle} with no request outstanding")
            return None
        request = self.queues[port].popleft()
        self.stats.responses += 1
        self.stats.faults[fault] = self.stats.faults.get(fault, 0) + 1
        latency = cycle - request.accept - request.stalls
        self.stats.max_latency = max(self.stats.max_latency, latency)
        if latency > self.latency_bound:
            self.error(f"port {port}: response after {latency} cycles (bound "
                       f"{self.latency_bound}) for vaddr {request.vaddr:#x}")
        first_shown = self.shown[port][0] if port in self.shown else cycle
        replays = self.replaying_fences(request, port, cycle)
        shared = self.share_windows(request)
        if replays:
            self.replay_checked += 1
        legal = self.candidates(request, cycle, replays, shared)
        for satp in self.reused_roots(request, first_shown, cycle):
            alias = replace(request, satp=satp)
            legal += self.candidates(alias, cycle, replays, self.share_windows(alias))
        newest = sv39.translate(self.history.reader(cycle), request.satp, request.vaddr,
                                request.access, request.priv, request.sum, request.mxr)
        if not any(r.matches(paddr, fault) for r in legal):
            text = (f"port {port}: cycle {cycle} vaddr {request.vaddr:#x} access "
                    f"{request.access} priv {request.priv} sum {request.sum} mxr {request.mxr} "
                    f"satp {request.satp:#x} accepted {request.accept}: seen paddr {paddr:#x} "
                    f"fault {fault}, expected paddr {newest.paddr:#x} fault {newest.fault}"
                    + (f" ({len(legal)} legal answers)" if len(legal) > 1 else ""))
            self.error(text + self.narrowed_by(request, cycle, paddr, fault, replays, shared))
        elif not newest.matches(paddr, fault):
            self.stats.stale_allowed += 1
        if shared is not None:
            self.add_hart_window(port // 2, request, cycle)
        self.delivered.append((request, paddr, fault, cycle))
        return request

    def add_hart_window(self, hart: int, request: Request, cycle: int):
        windows = self.hart_windows.setdefault((hart, request.satp), [])
        start = request.accept - LEAF_WRITE_LIMIT - self.share_slack
        if windows and windows[-1][0] <= start <= windows[-1][1] + 1:
            windows[-1] = (windows[-1][0], max(windows[-1][1], cycle))
        else:
            windows.append((start, cycle))

    def narrowed_by(self, request, cycle, paddr, fault, replays, shared) -> str:
        """Which narrowing rule turned a legal answer into an error, if one did."""
        def legal_with(replay_fences, windows):
            return any(r.matches(paddr, fault)
                       for r in self.candidates(request, cycle, replay_fences, windows))

        if not legal_with((), None):
            return ""
        if replays and not legal_with(replays, None):
            running = ", ".join(f"hart {fence.hart} {fence.form} accepted {fence.accept} "
                                f"done {fence.done}" for fence in replays)
            return (f" (answered before fence_done after being sent back by: {running}, so "
                    f"only an uncovered cached translation read before the fence is legal)")
        return (f" (leaf not cached for hart {request.port // 2}: it did not run this satp "
                f"when the leaf was read, and no walk of its own read it)")

    # FENCES
    def fence_accept(self, fence: Fence):
        if fence.hart in self.open_fence:
            self.error(f"hart {fence.hart}: fence accepted in cycle {fence.accept} while one "
                       f"is still running")
        self.open_fence[fence.hart] = fence
        self.fences.append(fence)
        self.stats.fences += 1
        if not fence.use_vaddr:
            for key in [k for k in self.asid_roots
                        if not fence.use_asid or k[1] == fence.asid]:
                del self.asid_roots[key]

    def fence_done(self, hart: int, cycle: int) -> Optional[Fence]:
        fence = self.open_fence.pop(hart, None)
        if fence is None:
            self.error(f"hart {hart}: fence_done in cycle {cycle} with no fence running")
            return None
        fence.done = cycle
        self.check_preemption(fence)
        return fence

    def check_preemption(self, fence: Fence):
        """A global fence accepted in cycle a pre-empts the other hart's fence that runs in
        that cycle, of any form. That fence is done in the global fence's done cycle, or by
        a + 1 when it had finished on its own. Each pair is judged once, when both are done."""
        for other in self.fences:
            if other is fence or other.hart == fence.hart or other.done is None:
                continue
            for clear, running in ((fence, other), (other, fence)):
                if clear.form == "global":
                    self.judge_preemption(clear, running)

    def judge_preemption(self, clear: Fence, running: Fence):
        if running.accept < self.reset_end or not running.accept <= clear.accept <= running.done:
            return
        self.preemptions += 1
        if running.done <= clear.accept + 1:
            self.preempted.append((clear, running, "finished"))
            return
        if running.done == clear.done:
            self.preempted.append((clear, running, "same cycle"))
            return
        self.preempted.append((clear, running, "late"))
        self.error(f"hart {clear.hart} global fence accepted in cycle {clear.accept} while the "
                   f"{running.form} fence of hart {running.hart} (accepted {running.accept}) "
                   f"ran: done in cycles {clear.done} and {running.done}, expected the second "
                   f"by cycle {clear.accept + 1} or in cycle {clear.done}")

    def pending_preemptions(self, cycle: Optional[int]):
        """Fences still running after a global fence that pre-empted them was done, seen at
        a reset ending in cycle, or at the end of the test when cycle is None."""
        for running in self.open_fence.values():
            for clear in self.fences:
                if clear.hart == running.hart or clear.form != "global" or clear.done is None:
                    continue
                if running.accept <= clear.accept and (cycle is None or clear.done < cycle):
                    self.preemptions += 1
                    self.preempted.append((clear, running, "late"))
                    self.error(f"hart {clear.hart} global fence accepted in cycle "
                               f"{clear.accept} and done in cycle {clear.done}, but the "
                               f"{running.form} fence of hart {running.hart} (accepted "
                               f"{running.accept}) was still running "
                               f"{'at the end' if cycle is None else f'in cycle {cycle}'}")

    # END OF TEST
    def check_drained(self):
        self.pending_preemptions(None)
        for port, queue in enumerate(self.queues):
            if queue:
                self.error(f"port {port}: {len(queue)} requests never answered, oldest "
                           f"accepted in cycle {queue[0].accept}")
        for hart, fence in self.open_fence.items():
            self.error(f"hart {hart}: fence accepted in cycle {fence.accept} never done")

    def summary(self) -> str:
        s = self.stats
        return (f"requests {s.requests} responses {s.responses} faults {s.faults} "
                f"fences {s.fences} stale answers {s.stale_allowed} "
                f"max latency {s.max_latency} errors {len(self.errors)}")


def earliest_in(windows, low, high):
    """Earliest cycle in [low, high] inside one of the (first, last) windows, last None meaning
    open-ended, or None."""
    best = None
    for first, last in windows:
        start = max(first, low)
        if (last is None or start <= last) and start <= high:
            best = start if best is None else min(best, start)
    return best
