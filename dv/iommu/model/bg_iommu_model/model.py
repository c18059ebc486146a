from dataclasses import dataclass, field
from typing import Dict, List, Optional, Set, Tuple

from bg_model import sv39
from bg_model.scoreboard import Fence, ImageHistory

# DEVICE MODES
MODE_OFF = 0
MODE_BARE = 1
MODE_SV39 = 2
MODE_RESERVED = 3

# FAULT CAUSES
CAUSE_DISALLOWED = 256
CAUSE_TYPE_DISALLOWED = 260
PAGE_CAUSES = (sv39.CAUSE_FETCH_PAGE, sv39.CAUSE_LOAD_PAGE, sv39.CAUSE_STORE_PAGE)
ACCESS_CAUSES = (sv39.CAUSE_FETCH_ACCESS, sv39.CAUSE_LOAD_ACCESS, sv39.CAUSE_STORE_ACCESS)

# AXI
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
PROT_INSTRUCTION = 1 << 2

VADDR_MASK = (1 << sv39.VADDR_WIDTH) - 1
PAGE_4K = 1 << 12

# REGISTER MAP
REG_STATUS = 0x000
REG_IRQ_ENABLE = 0x004
REG_IRQ_STATUS = 0x008
REG_CMD_VADDR_LO = 0x010
REG_CMD_VADDR_HI = 0x014
REG_CMD_PSCID = 0x018
REG_CMD = 0x01C
REG_FQ_STATUS = 0x020
REG_FQ_HEAD_INFO = 0x024
REG_FQ_HEAD_ADDR_LO = 0x028
REG_FQ_HEAD_ADDR_HI = 0x02C
REG_FQ_POP = 0x030
REG_DEV_BASE = 0x040
REG_DEV_STRIDE = 0x010
DEV_MODE = 0x0
DEV_CTX_LO = 0x4
DEV_CTX_HI = 0x8

STATUS_CMD_BUSY = 1 << 0
STATUS_CMD_ERROR = 1 << 1
STATUS_DEV_BUSY = 2     # bit of device 0, device 1 above it
IRQ_FQ_NOT_EMPTY = 1 << 0
IRQ_FQ_OVERFLOW = 1 << 1
IRQ_CMD_DONE = 1 << 2
CMD_USE_VADDR = 1 << 0
CMD_USE_PSCID = 1 << 1
FQ_OVERFLOW = 1 << 8
FAULT_QUEUE_DEPTH = 8


def device_register(device: int, offset: int) -> int:
    return REG_DEV_BASE + REG_DEV_STRIDE * device + offset


def mode_value(mode: int, priv_s: int = 0, sum_bit: int = 0) -> int:
    return (mode & 0x3) | (priv_s & 1) << 4 | (sum_bit & 1) << 5


def last_byte(addr: int, length: int, size: int) -> int:
    """Last byte of an INCR burst: aligned start plus the burst's bytes, less one."""
    return (addr & ~((1 << size) - 1)) + (length + 1) * (1 << size) - 1


def crosses_page(addr: int, length: int, size: int, burst: int) -> bool:
    return burst == BURST_INCR and last_byte(addr, length, size) // PAGE_4K != addr // PAGE_4K


@dataclass(frozen=True)
class DeviceSettings:
    mode: int = MODE_OFF
    priv_s: int = 0
    sum: int = 0
    context: int = 0

    @property
    def pscid(self) -> int:
        return sv39.satp_asid(self.context)

    @property
    def satp(self) -> int:
        # The device mode decides, so the context's own MODE field is replaced.
        return (sv39.SATP_MODE_SV39 << 60) | (self.context & ((1 << 60) - 1))


class DeviceRegisters:
    """Settings of one device over time. A write whose access phase ends in cycle w is seen
    by transactions accepted in cycles after w, and not by one accepted in cycle w."""

    def __init__(self):
        self.changes: List[Tuple[int, DeviceSettings]] = [(-1, DeviceSettings())]
        self.shadow = 0

    def current(self) -> DeviceSettings:
        return self.changes[-1][1]

    def write(self, cycle: int, offset: int, value: int):
        now = self.current()
        if offset == DEV_MODE:
            new = DeviceSettings(value & 0x3, value >> 4 & 1, value >> 5 & 1, now.context)
        elif offset == DEV_CTX_LO:
            self.shadow = value & 0xFFFF_FFFF
            return
        elif offset == DEV_CTX_HI:
            new = DeviceSettings(now.mode, now.priv_s, now.sum,
                                 (value & 0xFFFF_FFFF) << 32 | self.shadow)
        else:
            return
        self.changes.append((cycle, new))

    def at(self, cycle: int) -> DeviceSettings:
        """Settings for a transaction accepted in `cycle`, from writes before it."""
        chosen = self.changes[0][1]
        for written, settings in self.changes:
            if written < cycle:
                chosen = settings
        return chosen

    def candidates(self, cycle: int) -> List[DeviceSettings]:
        return [self.at(cycle)]

    def reset(self, cycle: int):
        """Reset ended before `cycle`, the first cycle a transaction can be accepted."""
        self.changes.append((cycle - 1, DeviceSettings()))
        self.shadow = 0


@dataclass
class Command:
    use_vaddr: bool
    vaddr: int
    use_pscid: bool
    pscid: int
    written: int
    done: Optional[int] = None      # first cycle the block was seen idle again
    ignored: bool = False

    def covers(self, result: sv39.Translation, context: int, vaddr: int) -> bool:
        fence = Fence(hart=0, use_vaddr=self.use_vaddr, vaddr=self.vaddr,
                      use_asid=self.use_pscid, asid=self.pscid, accept=self.written)
        return fence.covers(result, context, vaddr)


@dataclass(frozen=True)
class Outcome:
    error: bool
    value: int      # physical address of an issued transaction, or the fault cause

    def __str__(self):
        return f"error cause {self.value}" if self.error else f"issue at {self.value:#x}"


@dataclass(frozen=True)
class FaultRecord:
    cause: int
    device: int
    write: int
    id: int
    addr: int

    def __str__(self):
        kind = "write" if self.write else "read"
        return (f"cause {self.cause} device {self.device} {kind} id {self.id} "
                f"addr {self.addr:#x}")


@dataclass
class Transaction:
    device: int
    write: bool
    id: int
    addr: int
    len: int
    size: int
    burst: int
    lock: int
    cache: int
    prot: int
    qos: int
    accept: int
    sequence: int = 0
    # what was seen
    presented: Optional[int] = None     # first cycle of downstream AxVALID
    issued: Optional[int] = None        # downstream handshake
    downstream_addr: Optional[int] = None
    outcome: Optional[Outcome] = None
    error_start: Optional[int] = None
    completed: Optional[int] = None
    beats: int = 0                      # R beats given, or W beats taken upstream
    w_beats: List[tuple] = field(default_factory=list)
    resp: Optional[int] = None
    tag: object = None

    @property
    def channel(self) -> Tuple[int, bool]:
        return (self.device, self.write)

    @property
    def fields(self) -> tuple:
        return (self.id, self.len, self.size, self.burst, self.lock, self.cache, self.prot,
                self.qos)

    @property
    def access(self) -> int:
        if self.write:
            return sv39.ACCESS_WRITE
        return sv39.ACCESS_EXECUTE if self.prot & PROT_INSTRUCTION else sv39.ACCESS_READ

    def name(self) -> str:
        kind = "AW" if self.write else "AR"
        device = ("display", "camera")[self.device]
        return (f"{device} {kind} #{self.sequence} id {self.id} addr {self.addr:#x} "
                f"len {self.len} size {self.size} burst {self.burst} accepted {self.accept}")


class IommuModel:
    """Transaction-level prediction of bg_iommu_top from its interface document.

    For every upstream transaction the model gives the set of legal outcomes: a downstream
    transaction at a physical address, or an error response with a fault cause. Device
    settings are those in effect at acceptance. A translation is legal when it is the walk
    of the page-table image as of some cycle T between the end of the last reset and the
    cycle the outcome is seen, and T is not before the write of any invalidation command
    that covers it and completed before the outcome was seen. An image counts for every
    cycle until the next PTE change. An outcome that no TLB may
    hold (a fault of the PTE encoding or an access fault) comes from a walk, so its image
    must also be no older than walk_window cycles before acceptance, the longest a walk the
    transaction could join has been running. Every PTE of one walk is read from the same
    image, which holds while tests change only leaf PTEs.
    """

    def __init__(self, history: ImageHistory):
        self.history = history
        self.devices = [DeviceRegisters(), DeviceRegisters()]
        self.commands: List[Command] = []
        self.reset_end = 0
        self.cmd_vaddr = 0
        self.cmd_pscid = 0
        self.stale_outcomes = 0
        self.walk_window = 200

    # REGISTER WRITES
    def register_write(self, cycle: int, address: int, value: int):
        """An APB write whose access phase completed in `cycle`."""
        if address >= REG_DEV_BASE and address < REG_DEV_BASE + 2 * REG_DEV_STRIDE:
            device = (address - REG_DEV_BASE) // REG_DEV_STRIDE
            self.devices[device].write(cycle, (address - REG_DEV_BASE) % REG_DEV_STRIDE, value)
        elif address == REG_CMD_VADDR_LO:
            self.cmd_vaddr = (self.cmd_vaddr & ~0xFFFF_FFFF) | (value & 0xFFFF_FFFF)
        elif address == REG_CMD_VADDR_HI:
            self.cmd_vaddr = (self.cmd_vaddr & 0xFFFF_FFFF) | (value & 0x7F) << 32
        elif address == REG_CMD_PSCID:
            self.cmd_pscid = value & 0xFFFF
        elif address == REG_CMD:
            busy = any(command.done is None and not command.ignored
                       for command in self.commands)
            self.commands.append(Command(bool(value & CMD_USE_VADDR), self.cmd_vaddr,
                                         bool(value & CMD_USE_PSCID), self.cmd_pscid,
                                         cycle, ignored=busy))

    def command_idle(self, cycle: int) -> List[Command]:
        """STATUS read with CMD_BUSY clear in `cycle`: every earlier command has completed.
        Returns the commands seen complete for the first time."""
        finished = []
        for command in self.commands:
            if command.done is None and command.written < cycle:
                command.done = cycle
                if not command.ignored:
                    finished.append(command)
        return finished

    def reset(self, cycle: int):
        for device in self.devices:
            device.reset(cycle)
        for command in self.commands:
            if command.done is None:
                command.ignored = True
        self.reset_end = cycle

    # PREDICTION
    def image_times(self, now: int) -> List[int]:
        cycles = {cycle for changes in self.history.changes.values() for cycle, _ in changes
                  if self.reset_end < cycle <= now}
        return [self.reset_end] + sorted(cycles)

    def outcomes(self, txn: Transaction, now: int) -> List[Tuple[Outcome, bool]]:
        """Legal outcomes of a transaction seen in cycle `now`, each with a flag that is set
        when only an image older than `now` gives it."""
        legal: Dict[Outcome, bool] = {}
        for settings in self.devices[txn.device].candidates(txn.accept):
            for outcome, stale in self.settings_outcomes(txn, settings, now):
                legal[outcome] = legal.get(outcome, True) and stale
        return list(legal.items())

    def settings_outcomes(self, txn: Transaction, settings: DeviceSettings, now: int):
        if settings.mode in (MODE_OFF, MODE_RESERVED):
            return [(Outcome(True, CAUSE_DISALLOWED), False)]
        if crosses_page(txn.addr, txn.len, txn.size, txn.burst):
            return [(Outcome(True, CAUSE_TYPE_DISALLOWED), False)]
        vaddr = txn.addr & VADDR_MASK
        if settings.mode == MODE_BARE:
            return [(Outcome(False, vaddr), False)]

        priv = sv39.PRIV_S if settings.priv_s else sv39.PRIV_U
        completed = [command for command in self.commands
                     if not command.ignored and command.done is not None and command.done < now]
        times = self.image_times(now)
        found = []
        for index, time in enumerate(times):
            result = sv39.translate(self.history.reader(time), settings.satp, vaddr,
                                    txn.access, priv, settings.sum, 0)
            # The image of times[index] holds until the next change.
            last = times[index + 1] - 1 if index + 1 < len(times) else now
            if not result.cacheable and last < txn.accept - self.walk_window:
                continue
            if any(command.covers(result, settings.satp, vaddr) and last < command.written
                   for command in completed):
                continue
            if result.fault == sv39.FAULT_NONE:
                outcome = Outcome(False, result.paddr)
            else:
                outcome = Outcome(True, result.cause)
            found.append((outcome, index != len(times) - 1))
        return found

    def check(self, txn: Transaction, outcome: Outcome, now: int) -> Optional[str]:
        """None when the outcome is legal, else what the model allows."""
        legal = self.outcomes(txn, now)
        for candidate, stale in legal:
            if candidate == outcome:
                self.stale_outcomes += int(stale)
                return None
        allowed = ", ".join(str(candidate) for candidate, _ in legal) or "nothing"
        return f"{txn.name()}: {outcome} seen in cycle {now}, model allows {allowed}"

    def acceptance_cause(self, txn: Transaction) -> Optional[int]:
        """Cause of a fault found by the acceptance checks, or None."""
        settings = self.devices[txn.device].at(txn.accept)
        if settings.mode in (MODE_OFF, MODE_RESERVED):
            return CAUSE_DISALLOWED
        if crosses_page(txn.addr, txn.len, txn.size, txn.burst):
            return CAUSE_TYPE_DISALLOWED
        return None

    def error_causes(self, txn: Transaction, now: int) -> Set[int]:
        return {outcome.value for outcome, _ in self.outcomes(txn, now) if outcome.error}

    @staticmethod
    def record(txn: Transaction, cause: int) -> FaultRecord:
        return FaultRecord(cause, txn.device, int(txn.write), txn.id, txn.addr & VADDR_MASK)
