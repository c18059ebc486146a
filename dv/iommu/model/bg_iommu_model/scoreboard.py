from collections import deque
from dataclasses import dataclass
from typing import Callable, Dict, List, Optional, Tuple

from .faultq import FaultQueueModel, PendingRecord
from .model import (RESP_SLVERR, FaultRecord, IommuModel, Outcome, Transaction)

CHANNEL_NAMES = {(0, False): "display AR", (0, True): "display AW",
                 (1, False): "camera AR", (1, True): "camera AW"}


@dataclass
class ExpectedRecord:
    txn: Transaction
    causes: set
    matched: bool = False
    queued: bool = False    # handed to the fault queue model


class DmaScoreboard:
    """Checks every beat at the five AXI ports of bg_iommu_top against IommuModel.

    The environment's monitor calls one method per handshake, and down_address every cycle
    for the two downstream address channels of each device. Upstream transactions are matched
    to downstream ones by order within their channel, and responses to transactions by ID in
    order. A transaction whose oldest same-ID response arrives before it was presented
    downstream is taken as an error transaction. data_check, when set, is called with
    (transaction, beat index, data) for every read beat passed through.
    """

    def __init__(self, model: IommuModel, log=None):
        self.model = model
        self.log = log
        self.errors: List[str] = []
        self.error_limit = 200
        self.logged_errors = 30
        self.data_check: Optional[Callable] = None
        self.fault_queue = FaultQueueModel()
        self.clear()

    def clear(self):
        channels = list(CHANNEL_NAMES)
        self.txns: Dict[tuple, List[Transaction]] = {key: [] for key in channels}
        self.unresolved: Dict[tuple, deque] = {key: deque() for key in channels}
        self.open: Dict[tuple, Dict[int, deque]] = {key: {} for key in channels}
        self.presenting: Dict[tuple, Optional[tuple]] = {key: None for key in channels}
        self.w_waiting = [deque(), deque()]     # writes still taking upstream W beats
        self.w_orphans = [[], []]               # upstream W beats ahead of their AW
        self.issued_writes: List[List[Transaction]] = [[], []]
        self.down_w_bursts: List[List[list]] = [[], []]
        self.down_w_current: List[list] = [[], []]
        self.w_compared = [0, 0]
        self.down_r: List[Dict[int, deque]] = [{}, {}]
        self.down_b: List[Dict[int, deque]] = [{}, {}]
        self.r_burst: List[Optional[Transaction]] = [None, None]
        self.expected_records: Dict[tuple, List[ExpectedRecord]] = {key: [] for key in channels}
        self.all_txns: List[Transaction] = []
        self.record_overflow_seen = False
        self.delays = {"r": [], "w": [], "b": []}     # (transaction, cycles) per beat passed

    # ERRORS
    def error(self, text: str):
        self.errors.append(text)
        if self.log and len(self.errors) <= self.logged_errors:
            self.log.error(text)

    def flooded(self) -> bool:
        return len(self.errors) >= self.error_limit

    def reset(self, cycle: int):
        """Forget everything in flight; the block and every agent were reset."""
        self.model.reset(cycle)
        self.fault_queue.reset(cycle)
        self.clear()

    # UPSTREAM ADDRESS
    def up_address(self, device: int, write: bool, fields: dict, cycle: int) -> Transaction:
        key = (device, write)
        txn = Transaction(device=device, write=write, accept=cycle,
                          sequence=len(self.txns[key]), **fields)
        self.txns[key].append(txn)
        self.all_txns.append(txn)
        self.unresolved[key].append(txn)
        self.open[key].setdefault(txn.id, deque()).append(txn)
        if write:
            self.w_waiting[device].append(txn)
            orphans = self.w_orphans[device]
            self.w_orphans[device] = []
            for beat in orphans:
                self.assign_w(device, beat)
        return txn

    # UPSTREAM W
    def up_w(self, device: int, data: int, strb: int, last: int, cycle: int):
        self.assign_w(device, (data, strb, last, cycle))

    def assign_w(self, device: int, beat: tuple):
        waiting = self.w_waiting[device]
        if not waiting:
            self.w_orphans[device].append(beat)
            return
        txn = waiting[0]
        index = len(txn.w_beats)
        txn.w_beats.append(beat)
        if bool(beat[2]) != (index == txn.len):
            self.error(f"testbench: {txn.name()}: upstream WLAST {beat[2]} on beat {index}")
        if len(txn.w_beats) == txn.len + 1:
            waiting.popleft()
        self.compare_writes(device)

    # DOWNSTREAM ADDRESS
    def down_address(self, device: int, write: bool, valid: int, ready: int,
                     payload: Optional[tuple], cycle: int):
        """payload is (addr, id, len, size, burst, lock, cache, prot, qos) when valid."""
        key = (device, write)
        name = CHANNEL_NAMES[key]
        shown = self.presenting[key]
        if shown is not None:
            txn, held = shown
            if not valid:
                self.error(f"{name}: AxVALID fell in cycle {cycle} without a handshake, "
                           f"payload {held}")
                self.presenting[key] = None
                return
            if payload != held:
                self.error(f"{name}: payload changed in cycle {cycle} without a handshake, "
                           f"{held} to {payload}")
        elif valid:
            txn = self.present(key, payload, cycle)
            shown = (txn, payload)
        if valid and ready:
            if shown[0] is not None:
                shown[0].issued = cycle
            self.presenting[key] = None
        elif valid:
            self.presenting[key] = shown

    def present(self, key, payload: tuple, cycle: int) -> Optional[Transaction]:
        device, write = key
        name = CHANNEL_NAMES[key]
        addr, fields = payload[0], payload[1:]
        if not self.unresolved[key]:
            self.error(f"{name}: downstream address {addr:#x} in cycle {cycle} with no upstream "
                       f"transaction waiting")
            return None
        txn = self.unresolved[key].popleft()
        txn.presented = cycle
        txn.downstream_addr = addr
        if fields != txn.fields:
            self.error(f"{txn.name()}: downstream fields {fields} in cycle {cycle}, upstream "
                       f"{txn.fields}")
        outcome = Outcome(False, addr)
        txn.outcome = outcome
        problem = self.model.check(txn, outcome, cycle)
        if problem:
            self.error(problem)
        for earlier in self.txns[key][:txn.sequence]:
            if earlier.outcome is not None and earlier.outcome.error and \
                    earlier.completed is None:
                self.error(f"{txn.name()}: issued downstream in cycle {cycle} before the error "
                           f"response of {earlier.name()} was given")
        if write:
            self.issued_writes[device].append(txn)
            self.compare_writes(device)
        return txn

    # DOWNSTREAM DATA AND RESPONSES
    def down_w(self, device: int, data: int, strb: int, last: int, cycle: int):
        self.down_w_current[device].append((data, strb, last, cycle))
        if last:
            self.down_w_bursts[device].append(self.down_w_current[device])
            self.down_w_current[device] = []
            self.compare_writes(device)

    def compare_writes(self, device: int):
        bursts = self.down_w_bursts[device]
        writes = self.issued_writes[device]
        while self.w_compared[device] < min(len(bursts), len(writes)):
            index = self.w_compared[device]
            burst, txn = bursts[index], writes[index]
            if len(txn.w_beats) < len(burst):
                return
            upstream = [(data, strb, last) for data, strb, last, _ in txn.w_beats]
            downstream = [(data, strb, last) for data, strb, last, _ in burst]
            for (_, _, _, up_cycle), (_, _, _, down_cycle) in zip(txn.w_beats, burst):
                self.delays["w"].append((txn, down_cycle - up_cycle))
            if upstream != downstream:
                self.error(f"{txn.name()}: downstream W burst {index} differs from its "
                           f"upstream beats, first upstream {upstream[:2]} downstream "
                           f"{downstream[:2]}, {len(upstream)} and {len(downstream)} beats")
            self.w_compared[device] += 1

    def down_r_beat(self, device: int, rid: int, data: int, resp: int, last: int, cycle: int):
        self.down_r[device].setdefault(rid, deque()).append((data, resp, last, cycle))

    def down_b_beat(self, device: int, bid: int, resp: int, cycle: int):
        self.down_b[device].setdefault(bid, deque()).append((resp, cycle))

    # UPSTREAM RESPONSES
    def oldest(self, key, ident: int, cycle: int, what: str) -> Optional[Transaction]:
        waiting = self.open[key].get(ident)
        if not waiting:
            self.error(f"{CHANNEL_NAMES[key]}: {what} with ID {ident} in cycle {cycle} and no "
                       f"transaction of that ID open")
            return None
        return waiting[0]

    def complete(self, txn: Transaction, cycle: int):
        txn.completed = cycle
        self.open[txn.channel][txn.id].popleft()

    def start_error(self, txn: Transaction, cycle: int):
        key = txn.channel
        txn.error_start = cycle
        causes = self.model.error_causes(txn, cycle)
        if not causes:
            allowed = ", ".join(str(outcome) for outcome, _ in self.model.outcomes(txn, cycle))
            self.error(f"{txn.name()}: error response in cycle {cycle}, model allows {allowed}")
        txn.outcome = Outcome(True, min(causes) if causes else -1)
        if self.unresolved[key] and self.unresolved[key][0] is txn:
            self.unresolved[key].popleft()
        else:
            self.error(f"{txn.name()}: error response in cycle {cycle} while an earlier "
                       f"transaction of the channel was neither issued nor answered")
            if txn in self.unresolved[key]:
                self.unresolved[key].remove(txn)
        for earlier in self.txns[key][:txn.sequence]:
            if earlier.completed is None:
                self.error(f"{txn.name()}: error response in cycle {cycle} before the response "
                           f"of {earlier.name()}")
                break
        if not any(entry.txn is txn for entry in self.expected_records[key]):
            self.expected_records[key].append(ExpectedRecord(txn, causes))

    def up_r(self, device: int, rid: int, data: int, resp: int, last: int, cycle: int):
        key = (device, False)
        txn = self.oldest(key, rid, cycle, "R beat")
        if txn is None:
            return
        index = txn.beats
        txn.beats += 1
        if txn.presented is None:
            if index == 0:
                if self.r_burst[device] is not None:
                    self.error(f"{txn.name()}: error R beat in cycle {cycle} splits the "
                               f"downstream burst of {self.r_burst[device].name()}")
                self.start_error(txn, cycle)
            if resp != RESP_SLVERR or data != 0:
                self.error(f"{txn.name()}: error beat {index} in cycle {cycle} has RRESP {resp} "
                           f"data {data:#x}, SLVERR and zero expected")
        else:
            beats = self.down_r[device].get(rid)
            if txn.issued is None or not beats:
                self.error(f"{txn.name()}: R beat {index} in cycle {cycle} with no downstream "
                           f"beat of ID {rid} to pass on")
            else:
                down = beats.popleft()
                if (data, resp, last) != down[:3]:
                    self.error(f"{txn.name()}: R beat {index} in cycle {cycle} is "
                               f"{(hex(data), resp, last)}, downstream gave "
                               f"{(hex(down[0]), down[1], down[2])}")
                txn.resp = resp if txn.resp in (None, 0) else txn.resp
                self.delays["r"].append((txn, cycle - down[3]))
                if self.data_check is not None:
                    problem = self.data_check(txn, index, data)
                    if problem:
                        self.error(f"{txn.name()}: beat {index}: {problem}")
            self.r_burst[device] = None if last else txn
        if bool(last) != (index == txn.len):
            self.error(f"{txn.name()}: RLAST {last} on beat {index} in cycle {cycle}")
        if last or index >= txn.len:
            self.complete(txn, cycle)

    def up_b(self, device: int, bid: int, resp: int, cycle: int):
        key = (device, True)
        txn = self.oldest(key, bid, cycle, "B")
        if txn is None:
            return
        if txn.presented is None:
            self.start_error(txn, cycle)
            if resp != RESP_SLVERR:
                self.error(f"{txn.name()}: error B in cycle {cycle} has BRESP {resp}")
            if len(txn.w_beats) != txn.len + 1 or txn.w_beats[-1][3] >= cycle:
                self.error(f"{txn.name()}: error B in cycle {cycle} before its last W beat "
                           f"({len(txn.w_beats)} of {txn.len + 1} taken)")
        else:
            beats = self.down_b[device].get(bid)
            if txn.issued is None or not beats:
                self.error(f"{txn.name()}: B in cycle {cycle} with no downstream B of ID {bid}")
            else:
                down_resp, down_cycle = beats.popleft()
                self.delays["b"].append((txn, cycle - down_cycle))
                if resp != down_resp:
                    self.error(f"{txn.name()}: BRESP {resp} in cycle {cycle}, downstream gave "
                               f"{down_resp}")
        txn.resp = resp
        self.complete(txn, cycle)

    # COMMANDS
    def command_done(self, cycle: int):
        """A command was seen complete in `cycle`. A transaction still open then must not
        carry a translation that only an image from before the command explains."""
        stale = self.model.stale_outcomes
        for txn in self.all_txns:
            if txn.completed is None and txn.outcome is not None:
                problem = self.model.check(txn, txn.outcome, cycle + 1)
                if problem:
                    self.error(f"still open when a command completed by cycle {cycle}: "
                               f"{problem}")
        self.model.stale_outcomes = stale

    # FAULT RECORDS
    def early_record(self, key, record: FaultRecord, cycle: int) -> bool:
        """A record read before its transaction's error response, which the queue allows
        because the record is made when the translation leaves the core."""
        for txn in self.unresolved[key]:
            causes = self.model.error_causes(txn, cycle)
            if record.cause in causes and self.model.record(txn, record.cause) == record:
                self.expected_records[key].append(ExpectedRecord(txn, causes, matched=True))
                return True
        return False

    def check_records(self, records: List[FaultRecord], overflow: bool, cycle: int = 0):
        """Records read from the queue, oldest first, against the error transactions so far.
        Without overflow no record may be skipped."""
        self.record_overflow_seen |= overflow
        for record in records:
            key = (record.device, bool(record.write))
            if key not in self.expected_records:
                self.error(f"fault record {record} names no channel")
                continue
            pending = [entry for entry in self.expected_records[key] if not entry.matched]
            match = None
            for position, entry in enumerate(pending):
                if self.model.record(entry.txn, record.cause) == record and \
                        record.cause in entry.causes:
                    match = (position, entry)
                    break
            if match is None and self.early_record(key, record, cycle):
                continue
            if match is None:
                expected = str(self.model.record(pending[0].txn, min(pending[0].causes))) \
                    if pending and pending[0].causes else "none"
                self.error(f"fault record {record} matches no error transaction of "
                           f"{CHANNEL_NAMES[key]}, oldest unread expected {expected}")
                continue
            position, entry = match
            skipped = pending[:position]
            if skipped and not self.record_overflow_seen:
                self.error(f"fault record {record} read before the record of "
                           f"{skipped[0].txn.name()} without an overflow")
            for old in skipped:
                old.matched = True
            entry.matched = True

    def exact_record_cycle(self, txn: Transaction) -> bool:
        """True when the record of txn is certainly made in the cycle after acceptance.

        A transaction that fails its acceptance checks passes the core as a passthrough,
        which answers in the next cycle, and the response is taken at once when every earlier
        transaction of the channel has completed, so the core port and the output queue are
        empty. A command that runs around the acceptance could withdraw the response."""
        if self.model.acceptance_cause(txn) is None:
            return False
        for earlier in self.txns[txn.channel][:txn.sequence]:
            if earlier.completed is None or earlier.completed >= txn.accept:
                return False
        for command in self.model.commands:
            if command.ignored or command.written > txn.accept + 1:
                continue
            if command.done is None or command.done >= txn.accept:
                return False
        return True

    def record_window(self, txn: Transaction) -> Optional[Tuple[int, int]]:
        """First and last cycle in which the record of an error transaction can be made.

        The record is made when the translation leaves the core. That is no earlier than the
        cycle after acceptance, and no later than the first beat of the error response. For a
        translated AW it is also no later than the first W beat taken upstream, because
        WREADY waits for the AW's translation."""
        if self.exact_record_cycle(txn):
            return txn.accept + 1, txn.accept + 1
        if txn.error_start is None:
            return None
        last = txn.error_start
        if txn.write and txn.w_beats and self.model.acceptance_cause(txn) is None:
            last = min(last, txn.w_beats[0][3])
        return txn.accept + 1, last

    def check_fault_queue(self, cycle: int):
        """Replay the fault queue up to `cycle` against every read of it. Every transaction
        accepted by then must have been answered."""
        fresh = [entry for entries in self.expected_records.values() for entry in entries
                 if not entry.queued]
        for entry in sorted(fresh, key=lambda entry: entry.txn.sequence):
            window = self.record_window(entry.txn)
            if window is None:
                self.error(f"{entry.txn.name()}: record window unknown at cycle {cycle}, "
                           f"the error response was not seen")
                continue
            self.fault_queue.add(PendingRecord(entry.txn, frozenset(entry.causes), *window))
            entry.queued = True
            entry.matched = True
        for problem in self.fault_queue.check(cycle):
            self.error(problem)

    def unread_records(self) -> List[ExpectedRecord]:
        return [entry for entries in self.expected_records.values() for entry in entries
                if not entry.matched]

    # END OF TEST
    def outstanding(self) -> int:
        return sum(1 for txn in self.all_txns if txn.completed is None)

    def check_drained(self):
        for txn in self.all_txns:
            if txn.completed is None:
                state = "presented" if txn.presented is not None else "never presented"
                self.error(f"{txn.name()}: never answered ({state}, {txn.beats} beats)")
        for device in range(2):
            if self.w_orphans[device]:
                self.error(f"device {device}: {len(self.w_orphans[device])} upstream W beats "
                           f"with no AW")
            if self.down_w_current[device]:
                self.error(f"device {device}: downstream W burst without WLAST")
            if self.w_compared[device] != len(self.down_w_bursts[device]) or \
                    self.w_compared[device] != len(self.issued_writes[device]):
                self.error(f"device {device}: {len(self.down_w_bursts[device])} downstream W "
                           f"bursts for {len(self.issued_writes[device])} issued writes, "
                           f"{self.w_compared[device]} compared")
            for kind, beats in (("R", self.down_r[device]), ("B", self.down_b[device])):
                left = sum(len(queue) for queue in beats.values())
                if left:
                    self.error(f"device {device}: {left} downstream {kind} beats never passed on")

    def summary(self) -> Dict[str, int]:
        issued = [txn for txn in self.all_txns if txn.outcome and not txn.outcome.error]
        errors = [txn for txn in self.all_txns if txn.outcome and txn.outcome.error]
        return {"transactions": len(self.all_txns), "issued": len(issued),
                "errors": len(errors), "stale_outcomes": self.model.stale_outcomes,
                "check_errors": len(self.errors)}

    def latencies(self, key: Optional[Tuple[int, bool]] = None) -> List[Tuple[Transaction, int]]:
        txns = self.all_txns if key is None else self.txns[key]
        return [(txn, txn.presented - txn.accept) for txn in txns if txn.presented is not None]
