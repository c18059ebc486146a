from collections import defaultdict
from dataclasses import dataclass
from typing import Dict, FrozenSet, List, Set, Tuple

from .model import (FAULT_QUEUE_DEPTH, FQ_OVERFLOW, IRQ_FQ_NOT_EMPTY, IRQ_FQ_OVERFLOW,
                    REG_FQ_HEAD_ADDR_HI, REG_FQ_HEAD_ADDR_LO, REG_FQ_HEAD_INFO, REG_FQ_STATUS,
                    REG_IRQ_STATUS, Transaction)

# Records made in one cycle enter in this order
CHANNEL_ORDER = ((0, False), (0, True), (1, False), (1, True))

READ_MASKS = {REG_FQ_STATUS: 0xF | FQ_OVERFLOW, REG_IRQ_STATUS: IRQ_FQ_NOT_EMPTY | IRQ_FQ_OVERFLOW,
              REG_FQ_HEAD_INFO: 0xFFFF_FFFF, REG_FQ_HEAD_ADDR_LO: 0xFFFF_FFFF,
              REG_FQ_HEAD_ADDR_HI: 0xFFFF_FFFF}
REGISTER_NAMES = {REG_FQ_STATUS: "FQ_STATUS", REG_IRQ_STATUS: "IRQ_STATUS",
                  REG_FQ_HEAD_INFO: "FQ_HEAD_INFO", REG_FQ_HEAD_ADDR_LO: "FQ_HEAD_ADDR_LO",
                  REG_FQ_HEAD_ADDR_HI: "FQ_HEAD_ADDR_HI"}


@dataclass
class PendingRecord:
    """The record of one error transaction, made in some cycle of [first, last]."""
    txn: Transaction
    causes: FrozenSet[int]
    first: int
    last: int

    def words(self, cause: int) -> Dict[int, int]:
        addr = self.txn.addr & ((1 << 39) - 1)
        return {REG_FQ_HEAD_INFO: (cause & 0xFFF) | self.txn.device << 16 |
                int(self.txn.write) << 17 | (self.txn.id & 0xFF) << 24,
                REG_FQ_HEAD_ADDR_LO: addr & 0xFFFF_FFFF,
                REG_FQ_HEAD_ADDR_HI: addr >> 32}

    def describe(self) -> str:
        causes = "/".join(str(cause) for cause in sorted(self.causes))
        return f"cause {causes} of {self.txn.name()}"


class FaultQueueModel:
    """The fault queue over time, against every register read that shows it.

    The queue is replayed cycle by cycle from the end of reset. A record may be made in any
    cycle of its window, so the replay keeps every queue state that some choice of cycles
    allows. A read whose setup phase is in cycle s sees the state left by the edges of the
    cycles before s, and it removes the states that disagree with it. A read that no state
    explains is an error. At the edge that ends a cycle a pop comes first, then the records
    made in that cycle in channel order, each dropped when the queue is full.
    """

    def __init__(self, depth: int = FAULT_QUEUE_DEPTH, state_limit: int = 20000):
        self.depth = depth
        self.state_limit = state_limit
        self.pops: Set[int] = set()
        self.clears: Set[int] = set()
        self.reads: Dict[int, List[Tuple[int, int]]] = defaultdict(list)
        self.records: Dict[tuple, List[PendingRecord]] = {key: [] for key in CHANNEL_ORDER}
        self.start = 0
        self.states = {self.empty_state()}
        self.stats = {"reads": 0, "exact_reads": 0, "bounded_reads": 0, "records_read": 0,
                      "exact_windows": 0, "bounded_windows": 0, "widest_window": 0,
                      "most_states": 1}

    def empty_state(self):
        # (queue of (channel, index), overflow, records made per channel)
        return ((), False, (0, 0, 0, 0))

    # OBSERVATIONS
    def pop(self, cycle: int):
        self.pops.add(cycle)

    def clear_overflow(self, cycle: int):
        self.clears.add(cycle)

    def read(self, setup: int, address: int, value: int):
        if address in READ_MASKS:
            self.reads[setup].append((address, value))

    def reset(self, cycle: int):
        """Reset ended before `cycle`: the queue is empty and nothing before counts."""
        self.pops.clear()
        self.clears.clear()
        self.reads.clear()
        self.records = {key: [] for key in CHANNEL_ORDER}
        self.start = cycle
        self.states = {self.empty_state()}

    def add(self, record: PendingRecord):
        """Add the record of an error transaction. Each channel's records are added in
        acceptance order."""
        self.records[record.txn.channel].append(record)
        width = record.last - record.first
        self.stats["exact_windows" if width == 0 else "bounded_windows"] += 1
        self.stats["widest_window"] = max(self.stats["widest_window"], width)

    # REPLAY
    def predicted(self, state, address: int) -> Set[int]:
        queue, overflow = state[0], state[1]
        if address == REG_FQ_STATUS:
            return {len(queue) | (FQ_OVERFLOW if overflow else 0)}
        if address == REG_IRQ_STATUS:
            return {(IRQ_FQ_NOT_EMPTY if queue else 0) | (IRQ_FQ_OVERFLOW if overflow else 0)}
        if not queue:
            return {0}
        channel, index = queue[0]
        record = self.records[CHANNEL_ORDER[channel]][index]
        return {record.words(cause)[address] for cause in record.causes}

    def step(self, state, cycle: int) -> List[tuple]:
        """States after the edge that ends `cycle`."""
        queue, overflow, made = state
        optional, forced = [], []
        for channel, key in enumerate(CHANNEL_ORDER):
            records = self.records[key]
            if made[channel] >= len(records):
                continue
            record = records[made[channel]]
            if record.last < cycle:
                return []       # a window passed with its record unmade
            if record.first <= cycle:
                (forced if record.last == cycle else optional).append(channel)
        results = []
        for mask in range(1 << len(optional)):
            chosen = set(forced) | {channel for bit, channel in enumerate(optional)
                                    if mask >> bit & 1}
            entries = list(queue)
            if cycle in self.pops and entries:
                entries.pop(0)
            counts = list(made)
            set_now = False
            for channel in sorted(chosen):
                if len(entries) < self.depth:
                    entries.append((channel, counts[channel]))
                else:
                    set_now = True
                counts[channel] += 1
            if cycle in self.clears:
                # A clear and a drop in one cycle may leave the flag either way.
                flags = {False, True} if set_now else {False}
            else:
                flags = {overflow or set_now}
            for flag in flags:
                results.append((tuple(entries), flag, tuple(counts)))
        return results

    def check(self, until: int) -> List[str]:
        """Replay up to and including cycle `until`, with every record that can be made by
        then already added. Returns the disagreements found."""
        problems = []
        for records in self.records.values():
            for earlier, later in zip(records, records[1:]):
                earlier.last = min(earlier.last, later.last - 1)
                later.first = max(later.first, earlier.first + 1)
            for record in records:
                if record.first > record.last:
                    problems.append(f"fault record window empty: {record.describe()}, "
                                    f"cycles {record.first} to {record.last}")
        if problems:
            return problems
        states = self.states
        for cycle in range(self.start, until + 1):
            for address, value in self.reads.get(cycle, ()):
                self.stats["reads"] += 1
                masked = value & READ_MASKS[address]
                options = {state: self.predicted(state, address) for state in states}
                allowed = set().union(*options.values())
                self.stats["exact_reads" if len(allowed) == 1 else "bounded_reads"] += 1
                kept = {state for state, values in options.items() if masked in values}
                if not kept:
                    shown = ", ".join(hex(item) for item in sorted(allowed))
                    problems.append(f"{REGISTER_NAMES[address]} read {masked:#x} in setup "
                                    f"cycle {cycle}, model allows {shown} "
                                    f"({self.describe_states(states)})")
                    continue
                states = kept
                if address == REG_FQ_HEAD_INFO and masked:
                    self.stats["records_read"] += 1
            if cycle in self.pops or cycle in self.clears or self.any_window(states, cycle):
                stepped = set()
                for state in states:
                    stepped.update(self.step(state, cycle))
                if not stepped:
                    problems.append(f"fault queue replay: no state left at cycle {cycle}")
                    break
                states = stepped
                self.stats["most_states"] = max(self.stats["most_states"], len(states))
                if len(states) > self.state_limit:
                    problems.append(f"fault queue replay: {len(states)} states at cycle "
                                    f"{cycle}, over the limit of {self.state_limit}")
                    break
        self.states = states
        self.start = until + 1
        for key, records in self.records.items():
            channel = CHANNEL_ORDER.index(key)
            unmade = {len(records) - state[2][channel] for state in states}
            if unmade != {0}:
                problems.append(f"fault queue replay: {max(unmade)} records of channel "
                                f"{channel} not made by cycle {until}")
        return problems

    def any_window(self, states, cycle: int) -> bool:
        for state in states:
            for channel, key in enumerate(CHANNEL_ORDER):
                records = self.records[key]
                index = state[2][channel]
                if index < len(records) and records[index].first <= cycle:
                    return True
        return False

    def describe_states(self, states) -> str:
        shown = []
        for queue, overflow, _ in list(states)[:3]:
            head = "empty"
            if queue:
                channel, index = queue[0]
                head = self.records[CHANNEL_ORDER[channel]][index].describe()
            shown.append(f"{len(queue)} queued, overflow {int(overflow)}, head {head}")
        more = f" and {len(states) - 3} more" if len(states) > 3 else ""
        return "; ".join(shown) + more

    def made(self) -> int:
        return sum(len(records) for records in self.records.values())

    def queued(self) -> Tuple[int, int]:
        counts = [len(state[0]) for state in self.states]
        return min(counts), max(counts)
