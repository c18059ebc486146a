from dataclasses import dataclass, field

# REGISTER MAP
STATUS = 0x000
IRQ_ENABLE = 0x004
IRQ_STATUS = 0x008
CMD_VADDR_LO = 0x010
CMD_VADDR_HI = 0x014
CMD_PSCID = 0x018
CMD = 0x01C
FQ_STATUS = 0x020
FQ_HEAD_INFO = 0x024
FQ_HEAD_ADDR_LO = 0x028
FQ_HEAD_ADDR_HI = 0x02C
FQ_POP = 0x030
DEV_BASE = 0x040
DEV_STRIDE = 0x010
DEV_MODE = 0x0
DEV_CTX_LO = 0x4
DEV_CTX_HI = 0x8

MODE_OFF = 0
MODE_BARE = 1
MODE_SV39 = 2
MODE_RESERVED = 3
SATP_MODE_SV39 = 8

FAULT_QUEUE_DEPTH = 8
NUM_CHANNELS = 4
NUM_DEVICES = 2
VADDR_MASK = (1 << 39) - 1
WORD_MASK = 0xFFFF_FFFF


def dev_register(device, offset):
    return DEV_BASE + DEV_STRIDE * device + offset


@dataclass(frozen=True)
class Record:
    cause: int
    device: int
    write: int
    axi_id: int
    addr: int

    # fault_record_t packs cause, device, write, id and addr from the top bit down.
    def pack(self):
        return (((self.cause & 0xFFF) << 49) | ((self.device & 1) << 48) | ((self.write & 1) << 47)
                | ((self.axi_id & 0xFF) << 39) | (self.addr & VADDR_MASK))

    def info(self):
        return self.cause | (self.device << 16) | (self.write << 17) | (self.axi_id << 24)


@dataclass
class Inputs:
    """Everything the harness drives in one cycle."""
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    closed: int = 0
    dev_busy: int = 0
    fault_valid: list = field(default_factory=lambda: [0] * NUM_CHANNELS)
    fault_record: list = field(default_factory=lambda: [None] * NUM_CHANNELS)
    fence_ready: int = 0
    fence_done: int = 0
    old_zero: int = 0


IDLE, FENCE, WAIT_DONE, DRAIN = range(4)


class RegsModel:
    """Cycle model of the register file, command sequencer and fault queue, from the register
    map. step() takes one cycle's inputs and moves to the state seen in the next cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.cmd_error = 0
        self.cmd_done_status = 0
        self.irq_enable = 0
        self.irq = 0
        self.prdata = 0
        self.vaddr_lo = 0
        self.vaddr_hi = 0
        self.pscid = 0
        self.mode = [0] * NUM_DEVICES
        self.priv_s = [0] * NUM_DEVICES
        self.sum = [0] * NUM_DEVICES
        self.context = [0] * NUM_DEVICES
        self.shadow = [0] * NUM_DEVICES
        self.queue = []
        self.overflow = 0
        self.state = IDLE
        self.operands = (0, 0, 0, 0)  # use_vaddr, vaddr, use_pscid, pscid
        self.done = 0
        self.commands_started = 0
        self.commands_done = 0
        self.records_dropped = 0

    # OBSERVED VALUES
    @property
    def busy(self):
        return int(self.state != IDLE)

    def irq_status(self):
        return int(len(self.queue) > 0) | (self.overflow << 1) | (self.cmd_done_status << 2)

    def dev_config(self, device):
        mode = self.mode[device]
        return {"mode": MODE_OFF if mode == MODE_RESERVED else mode,
                "priv_s": self.priv_s[device], "sum": self.sum[device]}

    def dev_satp(self, device):
        mode = SATP_MODE_SV39 if self.mode[device] == MODE_SV39 else 0
        return (mode << 60) | (self.context[device] & ((1 << 60) - 1))

    def read(self, addr, dev_busy):
        head = self.queue[0] if self.queue else None
        if addr == STATUS:
            return self.busy | (self.cmd_error << 1) | ((dev_busy & 3) << 2)
        if addr == IRQ_ENABLE:
            return self.irq_enable
        if addr == IRQ_STATUS:
            return self.irq_status()
        if addr == CMD_VADDR_LO:
            return self.vaddr_lo
        if addr == CMD_VADDR_HI:
            return self.vaddr_hi
        if addr == CMD_PSCID:
            return self.pscid
        if addr == FQ_STATUS:
            return len(self.queue) | (self.overflow << 8)
        if addr == FQ_HEAD_INFO:
            return head.info() if head else 0
        if addr == FQ_HEAD_ADDR_LO:
            return head.addr & WORD_MASK if head else 0
        if addr == FQ_HEAD_ADDR_HI:
            return head.addr >> 32 if head else 0
        for device in range(NUM_DEVICES):
            if addr == dev_register(device, DEV_MODE):
                return self.mode[device] | (self.priv_s[device] << 4) | (self.sum[device] << 5)
            if addr == dev_register(device, DEV_CTX_LO):
                return self.context[device] & WORD_MASK
            if addr == dev_register(device, DEV_CTX_HI):
                return self.context[device] >> 32
        return 0

    def command_start(self, inputs):
        """cmd_start and its operands in this cycle, or None."""
        if not (self._write_done(inputs) and inputs.paddr == CMD and not self.busy):
            return None
        vaddr = (self.vaddr_hi << 32) | self.vaddr_lo
        return (inputs.pwdata & 1, vaddr, (inputs.pwdata >> 1) & 1, self.pscid)

    def drain_start(self, inputs):
        return int(self.state == WAIT_DONE and inputs.fence_done)

    # NEXT STATE
    @staticmethod
    def _write_done(inputs):
        return inputs.psel and inputs.penable and inputs.pwrite and not inputs.closed

    def step(self, inputs):
        write = self._write_done(inputs)
        addr = inputs.paddr
        data = inputs.pwdata
        start = self.command_start(inputs)

        irq_next = int((self.irq_status() & self.irq_enable) != 0)
        if inputs.psel and not inputs.penable and not inputs.pwrite:
            self.prdata = self.read(addr, inputs.dev_busy)

        # Fault queue: a pop first, then arrivals in channel order.
        if write and addr == FQ_POP and self.queue:
            self.queue.pop(0)
        dropped = False
        for channel in range(NUM_CHANNELS):
            if inputs.fault_valid[channel]:
                if len(self.queue) < FAULT_QUEUE_DEPTH:
                    self.queue.append(inputs.fault_record[channel])
                else:
                    dropped = True
                    self.records_dropped += 1
        clear = write and ((addr == IRQ_STATUS and data & 2) or
                           (addr == FQ_STATUS and data & 0x100))
        self.overflow = int((self.overflow and not clear) or dropped)

        # Sticky bits: a set in the cycle of a clear wins.
        if write and addr == IRQ_STATUS and data & 4:
            self.cmd_done_status = 0
        if self.done:
            self.cmd_done_status = 1
        if write and addr == STATUS and data & 2:
            self.cmd_error = 0
        if write and addr == CMD and self.busy:
            self.cmd_error = 1

        if write:
            if addr == IRQ_ENABLE:
                self.irq_enable = data & 7
            elif addr == CMD_VADDR_LO:
                self.vaddr_lo = data
            elif addr == CMD_VADDR_HI:
                self.vaddr_hi = data & 0x7F
            elif addr == CMD_PSCID:
                self.pscid = data & 0xFFFF
            for device in range(NUM_DEVICES):
                if addr == dev_register(device, DEV_MODE):
                    self.mode[device] = data & 3
                    self.priv_s[device] = (data >> 4) & 1
                    self.sum[device] = (data >> 5) & 1
                elif addr == dev_register(device, DEV_CTX_LO):
                    self.shadow[device] = data
                elif addr == dev_register(device, DEV_CTX_HI):
                    self.context[device] = (data << 32) | self.shadow[device]

        # Command sequence
        done_next = 0
        if self.state == IDLE:
            if start is not None:
                self.state = FENCE
                self.operands = start
                self.commands_started += 1
        elif self.state == FENCE:
            if inputs.fence_ready:
                self.state = WAIT_DONE
        elif self.state == WAIT_DONE:
            if inputs.fence_done:
                self.state = DRAIN
        elif self.state == DRAIN:
            if inputs.old_zero == (1 << NUM_CHANNELS) - 1:
                self.state = IDLE
                done_next = 1
                self.commands_done += 1
        self.done = done_next
        self.irq = irq_next
