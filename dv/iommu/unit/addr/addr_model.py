from dataclasses import dataclass, replace

MAX_OPEN = 16
FIFO_DEPTH = 2
QUEUE_DEPTH = 2
PAGE_SIZE = 4096

# Device modes
MODE_OFF, MODE_BARE, MODE_SV39, MODE_RESERVED = 0, 1, 2, 3

# Core port encodings
ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE = 0, 1, 2
PRIV_U, PRIV_S, PRIV_M = 0, 1, 3
FAULT_NONE, FAULT_PAGE, FAULT_ACCESS = 0, 1, 2

BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2

CHECK_PASS, CHECK_OFF, CHECK_CROSSING = 0, 1, 2

CAUSE_DISALLOWED = 256
CAUSE_TYPE_DISALLOWED = 260
PAGE_CAUSE = {ACCESS_EXECUTE: 12, ACCESS_READ: 13, ACCESS_WRITE: 15}
ACCESS_CAUSE = {ACCESS_EXECUTE: 1, ACCESS_READ: 5, ACCESS_WRITE: 7}


@dataclass
class Request:
    """One upstream address transfer."""
    id: int
    addr: int
    len: int = 0
    size: int = 3
    burst: int = BURST_INCR
    lock: int = 0
    cache: int = 0
    prot: int = 0
    qos: int = 0
    index: int = -1  # order of acceptance, set by the testbench


@dataclass
class Config:
    mode: int = MODE_SV39
    priv_s: int = 0
    sum: int = 0


def crosses_page(request):
    """True when an INCR burst's last byte lies in another 4 KiB page than its first."""
    if request.burst != BURST_INCR:
        return False
    first = request.addr & ~((1 << request.size) - 1)
    last = first + (request.len + 1) * (1 << request.size) - 1
    return first // PAGE_SIZE != last // PAGE_SIZE


def acceptance_check(request, config):
    if config.mode in (MODE_OFF, MODE_RESERVED):
        return CHECK_OFF
    if crosses_page(request):
        return CHECK_CROSSING
    return CHECK_PASS


def access_of(request, is_write):
    if is_write:
        return ACCESS_WRITE
    return ACCESS_EXECUTE if request.prot & 0b100 else ACCESS_READ


def core_request(request, config, is_write):
    """Expected core port request: (vaddr, access, priv, sum, mxr)."""
    check = acceptance_check(request, config)
    if check != CHECK_PASS or config.mode == MODE_BARE:
        priv = PRIV_M
    else:
        priv = PRIV_S if config.priv_s else PRIV_U
    return (request.addr, access_of(request, is_write), priv, config.sum, 0)


def fault_cause(request, check, fault, is_write):
    """Cause of an error transaction, or None for a good one."""
    if check == CHECK_OFF:
        return CAUSE_DISALLOWED
    if check == CHECK_CROSSING:
        return CAUSE_TYPE_DISALLOWED
    if fault == FAULT_PAGE:
        return PAGE_CAUSE[access_of(request, is_write)]
    if fault == FAULT_ACCESS:
        return ACCESS_CAUSE[access_of(request, is_write)]
    return None


@dataclass
class Held:
    """A taken transaction waiting in the output queue."""
    request: Request
    paddr: int
    error: bool
    new: bool


@dataclass
class Inputs:
    s_valid: bool
    s_request: Request
    m_ready: bool
    core_req_ready: bool
    core_rsp_valid: bool
    core_rsp_paddr: int
    core_rsp_fault: int
    config: Config
    closed: bool
    err_done: bool
    complete: bool
    drain_start: bool


@dataclass
class Outputs:
    s_ready: bool = False
    core_req_valid: bool = False
    core_request: tuple = None  # compared only with core_req_valid
    core_rsp_ready: bool = False
    m_valid: bool = False
    m_request: Request = None  # compared only with m_valid
    m_addr: int = 0
    err_valid: bool = False
    err_id: int = 0
    err_len: int = 0
    fault_valid: bool = False
    fault_record: tuple = None  # (cause, device, write, id, addr)
    wout_aw_accept: bool = False
    wout_push: bool = False
    wout_drop: bool = False
    wout_len: int = 0
    old_zero: bool = True
    open: bool = False


class ChannelModel:
    """Cycle model of one address channel, from the channel's accept, take, issue, error,
    completion and command rules."""

    def __init__(self, is_write, device):
        self.is_write = is_write
        self.device = device
        self.fifo = []  # (request, check) in acceptance order
        self.queue = []  # Held, oldest first
        self.open_count = 0
        self.issued_count = 0
        self.taken_open = 0  # taken and not completed
        self.old_left = 0
        self.hold = False  # old_left not zero, registered

    def evaluate(self, inputs):
        """Outputs of this cycle from the state and the inputs, and the next state."""
        out = Outputs()
        can_accept = (len(self.fifo) < FIFO_DEPTH and self.open_count < MAX_OPEN
                      and not inputs.closed)
        out.s_ready = inputs.core_req_ready and can_accept
        out.core_req_valid = inputs.s_valid and can_accept
        accept = inputs.s_valid and out.s_ready
        if inputs.s_valid:
            out.core_request = core_request(inputs.s_request, inputs.config, self.is_write)

        # Take
        out.core_rsp_ready = len(self.queue) < QUEUE_DEPTH
        take = inputs.core_rsp_valid and out.core_rsp_ready
        taken = None
        take_new = self.hold and not inputs.drain_start
        if take:
            assert self.fifo, "core response without an accepted request"
            request, check = self.fifo[0]
            cause = fault_cause(request, check, inputs.core_rsp_fault, self.is_write)
            taken = Held(request, inputs.core_rsp_paddr, cause is not None, take_new)
            if cause is not None:
                out.fault_valid = True
                out.fault_record = (cause, self.device, int(self.is_write), request.id,
                                    request.addr)
            if self.is_write:
                out.wout_push = True
                out.wout_drop = cause is not None
                out.wout_len = request.len
        if self.is_write:
            out.wout_aw_accept = accept

        # Issue and error hand-off
        bypass = False
        if self.queue:
            head = self.queue[0]
            blocked = head.new and self.hold
            if not head.error and not blocked:
                out.m_valid = True
                out.m_request = head.request
                out.m_addr = head.paddr
            if head.error and not blocked and self.issued_count == 0:
                out.err_valid = True
                out.err_id = head.request.id
                out.err_len = head.request.len
        elif taken is not None and not taken.error and not taken.new:
            bypass = True
            out.m_valid = True
            out.m_request = taken.request
            out.m_addr = taken.paddr
        issue = out.m_valid and inputs.m_ready
        assert not inputs.err_done or out.err_valid, "err_done without err_valid"

        out.old_zero = not self.hold
        out.open = self.open_count != 0

        # Next state
        if accept:
            self.fifo.append((inputs.s_request,
                              acceptance_check(inputs.s_request, inputs.config)))
        if take:
            self.fifo.pop(0)
        if self.queue and (issue or inputs.err_done):
            self.queue.pop(0)
        if inputs.drain_start:
            self.queue = [replace(held, new=False) for held in self.queue]
        if taken is not None and not (bypass and issue):
            self.queue.append(taken)
        self.open_count += int(accept) - int(inputs.complete)
        self.issued_count += int(issue) - int(inputs.complete and not inputs.err_done)
        self.taken_open += int(take) - int(inputs.complete)
        if inputs.drain_start:
            self.old_left = self.taken_open
        elif self.hold and inputs.complete:
            self.old_left -= 1
        self.hold = self.old_left != 0
        assert 0 <= self.open_count <= MAX_OPEN
        assert 0 <= self.issued_count and 0 <= self.taken_open
        return out, dict(accept=accept, take=take, issue=issue, bypass=bypass,
                         take_new=take and take_new)
