import random
from typing import Dict, List

import pyuvm

from bg_iommu_model import model as iommu
from bg_iommu_model.model import CAUSE_DISALLOWED, MODE_BARE, MODE_OFF, FaultRecord
from bg_iommu_tb import metric
from command_tests import TIMEOUT_MS, ControlTest
from dma_tests import DISPLAY, issue

ALL_ONES = 0xFFFF_FFFF
WINDOW = 0x1000
FAULT_ADDRESS = 0x12_3456_7000      # sets address bits 38:32 of the records
BARE_ADDRESS = 0x9000_0000

# REGISTER MAP
NAMES = {
    iommu.REG_STATUS: "STATUS",
    iommu.REG_IRQ_ENABLE: "IRQ_ENABLE",
    iommu.REG_IRQ_STATUS: "IRQ_STATUS",
    iommu.REG_CMD_VADDR_LO: "CMD_VADDR_LO",
    iommu.REG_CMD_VADDR_HI: "CMD_VADDR_HI",
    iommu.REG_CMD_PSCID: "CMD_PSCID",
    iommu.REG_CMD: "CMD",
    iommu.REG_FQ_STATUS: "FQ_STATUS",
    iommu.REG_FQ_HEAD_INFO: "FQ_HEAD_INFO",
    iommu.REG_FQ_HEAD_ADDR_LO: "FQ_HEAD_ADDR_LO",
    iommu.REG_FQ_HEAD_ADDR_HI: "FQ_HEAD_ADDR_HI",
    iommu.REG_FQ_POP: "FQ_POP",
}
for _device, _prefix in enumerate(("DEV0", "DEV1")):
    for _offset, _name in ((iommu.DEV_MODE, "MODE"), (iommu.DEV_CTX_LO, "CTX_LO"),
                           (iommu.DEV_CTX_HI, "CTX_HI")):
        NAMES[iommu.device_register(_device, _offset)] = f"{_prefix}_{_name}"

# Writable fields of the read-write registers
RW_MASKS = {
    iommu.REG_IRQ_ENABLE: 0x7,
    iommu.REG_CMD_VADDR_LO: ALL_ONES,
    iommu.REG_CMD_VADDR_HI: 0x7F,
    iommu.REG_CMD_PSCID: 0xFFFF,
}
for _device in range(2):
    RW_MASKS[iommu.device_register(_device, iommu.DEV_MODE)] = 0x33

# Unlisted words near the listed ones, past the last device block, and at offsets that share
# low bits with a listed register, so that a partial decode shows as an alias.
NEAR_UNLISTED = [0x00C, 0x034, 0x038, 0x03C, 0x04C, 0x05C] + list(range(0x060, 0x100, 4))
ALIAS_UNLISTED = [0x100, 0x108, 0x11C, 0x120, 0x130, 0x140, 0x148, 0x200, 0x400, 0x41C,
                  0x430, 0x440, 0x444, 0x448, 0x800, 0x808, 0x81C, 0x820, 0x830, 0x840, 0x844,
                  0x848, 0x850, 0x858, 0xC00, 0xFC0, 0xFFC]


def unlisted_offsets(rng: random.Random, extra: int) -> List[int]:
    chosen = NEAR_UNLISTED + ALIAS_UNLISTED
    rest = [offset for offset in range(0x100, WINDOW, 4)
            if offset not in NAMES and offset not in chosen]
    return chosen + sorted(rng.sample(rest, extra))


class RegisterImage:
    """Expected read value of every listed register. The read-write registers and the
    context shadows follow the writes, and the test sets the status words itself."""

    def __init__(self):
        self.values: Dict[int, int] = {offset: 0 for offset in NAMES}
        self.shadows = [0, 0]

    def write(self, offset: int, value: int):
        if offset in RW_MASKS:
            self.values[offset] = value & RW_MASKS[offset]
            return
        for device in range(2):
            if offset == iommu.device_register(device, iommu.DEV_CTX_LO):
                self.shadows[device] = value & ALL_ONES
            elif offset == iommu.device_register(device, iommu.DEV_CTX_HI):
                self.values[offset] = value & ALL_ONES
                self.values[iommu.device_register(device, iommu.DEV_CTX_LO)] = \
                    self.shadows[device]


@pyuvm.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
class RegisterMapTest(ControlTest):
    """Reset values, field widths, the context shadow, unlisted offsets and the
    write-1-to-clear bits of the register map, seen at the ports."""

    # CHECK HELPERS
    async def check_register(self, offset: int, label: str):
        seen = await self.env.read_register(offset)
        expected = self.image.values[offset]
        self.reads += 1
        if seen != expected:
            self.error(f"{label}: {NAMES[offset]} ({offset:#05x}) reads {seen:#x}, "
                       f"{expected:#x} expected")

    async def check_map(self, label: str):
        for offset in NAMES:
            await self.check_register(offset, label)

    async def check_irq(self, expected: int, label: str):
        # irq is a flop of the status, so it is sampled a few cycles after the access.
        await self.env.wait_cycles(3)
        seen = int(self.env.dut.irq.value)
        if seen != expected:
            self.error(f"{label}: irq {seen}, {expected} expected")

    async def write(self, offset: int, value: int):
        await self.env.write_register(offset, value)
        self.image.write(offset, value)

    async def check_status_words(self, label: str):
        for offset in (iommu.REG_STATUS, iommu.REG_IRQ_STATUS, iommu.REG_FQ_STATUS):
            await self.check_register(offset, label)

    def set_queue(self, records: List[FaultRecord], overflow: bool):
        values = self.image.values
        values[iommu.REG_FQ_STATUS] = len(records) | (iommu.FQ_OVERFLOW if overflow else 0)
        irq_status = values[iommu.REG_IRQ_STATUS] & iommu.IRQ_CMD_DONE
        if records:
            irq_status |= iommu.IRQ_FQ_NOT_EMPTY
        if overflow:
            irq_status |= iommu.IRQ_FQ_OVERFLOW
        values[iommu.REG_IRQ_STATUS] = irq_status
        head = records[0] if records else None
        values[iommu.REG_FQ_HEAD_INFO] = 0 if head is None else \
            head.cause | head.device << 16 | head.write << 17 | head.id << 24
        values[iommu.REG_FQ_HEAD_ADDR_LO] = 0 if head is None else head.addr & ALL_ONES
        values[iommu.REG_FQ_HEAD_ADDR_HI] = 0 if head is None else head.addr >> 32

    # STEPS
    async def read_write_fields(self):
        """Every read-write field takes ones, a pattern and zeros, and nothing else moves."""
        for offset in RW_MASKS:
            for value in (ALL_ONES, 0xA5A5_5A5A, 0x5A5A_A5A5, 0):
                await self.write(offset, value)
                await self.check_map(f"{NAMES[offset]} written {value:#x}")

        # Context shadow: the low word shows only after the high word is written
        for device in range(2):
            low = iommu.device_register(device, iommu.DEV_CTX_LO)
            high = iommu.device_register(device, iommu.DEV_CTX_HI)
            for low_value, high_value in ((ALL_ONES, ALL_ONES), (0x1234_5678, 0x8000_0ABC),
                                          (0, 0)):
                await self.write(low, low_value)
                await self.check_map(f"DEV{device} CTX_LO written {low_value:#x}")
                await self.write(high, high_value)
                await self.check_map(f"DEV{device} CTX_HI written {high_value:#x}")

            # A second high write takes the shadow again
            await self.write(low, 0x0BAD_F00D)
            await self.write(high, 0x9000_0001)
            await self.write(high, 0x9000_0002)
            await self.check_map(f"DEV{device} CTX_HI written twice")

        # Read-only registers and write-only ones ignore every value, on an empty queue
        for offset in (iommu.REG_STATUS, iommu.REG_IRQ_STATUS, iommu.REG_FQ_STATUS,
                       iommu.REG_FQ_HEAD_INFO, iommu.REG_FQ_HEAD_ADDR_LO,
                       iommu.REG_FQ_HEAD_ADDR_HI, iommu.REG_FQ_POP):
            await self.write(offset, ALL_ONES)
            await self.check_map(f"{NAMES[offset]} written {ALL_ONES:#x}")

    async def unlisted(self, offsets: List[int], label: str):
        """Each unlisted word reads 0 before and after a write of ones, and the write
        changes no listed register."""
        for offset in offsets:
            seen = await self.env.read_register(offset)
            self.reads += 1
            if seen:
                self.error(f"{label}: unlisted offset {offset:#05x} reads {seen:#x}, 0 expected")
            await self.env.write_register(offset, ALL_ONES)
            seen = await self.env.read_register(offset)
            if seen:
                self.error(f"{label}: unlisted offset {offset:#05x} reads {seen:#x} after a "
                           f"write of ones, 0 expected")
            await self.check_map(f"{label}, after a write of ones to {offset:#05x}")

    async def fill_queue(self, count: int, first_ident: int) -> List[FaultRecord]:
        """Reads from the display in mode Off, each a fault with cause 256."""
        env = self.env
        records = []
        base = FAULT_ADDRESS
        for index in range(count):
            address = base + 0x40 * (first_ident + index)
            ident = (first_ident + index) % 16
            await env.wait_for(issue(env, DISPLAY, False, address, ident=ident),
                               self.settings["limit"])
            records.append(FaultRecord(cause=CAUSE_DISALLOWED, device=DISPLAY, write=0,
                                       id=ident, addr=address))
        await env.wait_idle(self.settings["limit"])
        return records

    async def overflow_clear(self):
        """The overflow flag survives every write without a 1 in its own bit, in either
        register, and clears on a 1 in either."""
        env = self.env
        sb = env.scoreboard
        depth = iommu.FAULT_QUEUE_DEPTH
        key = (DISPLAY, False)
        before = len(sb.expected_records[key])
        made = await self.fill_queue(depth + self.settings["extra_faults"], 0)
        queue = made[:depth]
        self.set_queue(queue, True)
        await self.check_map("queue overflowed")

        await self.write(iommu.REG_IRQ_ENABLE, iommu.IRQ_FQ_OVERFLOW)
        await self.check_irq(1, "overflow set and enabled")
        keep_writes = [(iommu.REG_FQ_STATUS, 0), (iommu.REG_FQ_STATUS, 0xFF),
                       (iommu.REG_FQ_STATUS, ALL_ONES & ~iommu.FQ_OVERFLOW),
                       (iommu.REG_IRQ_STATUS, 0), (iommu.REG_IRQ_STATUS, 0x5),
                       (iommu.REG_IRQ_STATUS, ALL_ONES & ~iommu.IRQ_FQ_OVERFLOW),
                       (iommu.REG_STATUS, ALL_ONES)]
        for offset, value in keep_writes:
            await self.write(offset, value)
            label = f"{NAMES[offset]} written {value:#x} with the queue overflowed"
            await self.check_status_words(label)
            await self.check_irq(1, label)

        # Unlisted writes while the queue is full, so an alias of FQ_POP or of a clear shows
        await self.unlisted(self.offsets, "full queue")

        # Clear through FQ_STATUS
        await self.write(iommu.REG_FQ_STATUS, iommu.FQ_OVERFLOW)
        self.set_queue(queue, False)
        await self.check_map("overflow cleared through FQ_STATUS")
        await self.check_irq(0, "overflow cleared through FQ_STATUS")

        # A record that finds the queue full sets it again, and IRQ_STATUS clears it
        made += await self.fill_queue(1, len(made))
        self.set_queue(queue, True)
        await self.check_status_words("overflowed again")
        await self.check_irq(1, "overflowed again")
        await self.write(iommu.REG_IRQ_STATUS, iommu.IRQ_FQ_OVERFLOW)
        self.set_queue(queue, False)
        await self.check_map("overflow cleared through IRQ_STATUS")
        await self.check_irq(0, "overflow cleared through IRQ_STATUS")

        # FQ_NOT_EMPTY is read-only and drives irq alone when enabled
        await self.write(iommu.REG_IRQ_STATUS, iommu.IRQ_FQ_NOT_EMPTY)
        await self.check_status_words("IRQ_STATUS written 0x1")
        await self.write(iommu.REG_IRQ_ENABLE, iommu.IRQ_FQ_NOT_EMPTY)
        await self.check_irq(1, "queue not empty and enabled")

        # Pop every record through the head registers, oldest first
        read = []
        while queue:
            await self.check_map(f"{len(queue)} records queued")
            read.append(queue.pop(0))
            await self.write(iommu.REG_FQ_POP, 0)
            self.set_queue(queue, False)
        await self.check_map("queue emptied")
        await self.check_irq(0, "queue emptied")
        await self.write(iommu.REG_FQ_POP, ALL_ONES)
        await self.check_map("pop of an empty queue")

        # The head words were checked against the stimulus above, and the scoreboard's
        # replay checks the same reads at the end, so the records are only marked here.
        for entry in sb.expected_records[key][before:]:
            entry.matched = True
        metric("registers_faults_made", len(made))
        metric("registers_records_read", len(read))

    async def command_clear(self):
        """CMD_ERROR and CMD_DONE survive writes without a 1 in their own bit."""
        env = self.env
        settings = self.settings
        values = self.image.values
        await self.write(iommu.REG_IRQ_ENABLE, 0)
        await self.write(iommu.device_register(DISPLAY, iommu.DEV_MODE),
                         iommu.mode_value(MODE_BARE))

        # An older read held downstream keeps the command busy
        env.rams[DISPLAY].hold_address(False, True)
        held = issue(env, DISPLAY, False, BARE_ADDRESS, ident=3)
        await env.wait_for(held, settings["limit"], presented=True)
        await env.write_register(iommu.REG_CMD, 0)
        values[iommu.REG_STATUS] = iommu.STATUS_CMD_BUSY | 1 << iommu.STATUS_DEV_BUSY
        await self.check_status_words("command held")
        await env.write_register(iommu.REG_CMD, iommu.CMD_USE_PSCID)
        values[iommu.REG_STATUS] |= iommu.STATUS_CMD_ERROR
        await self.check_status_words("CMD written while busy")

        keep_writes = [(iommu.REG_STATUS, 0), (iommu.REG_STATUS, iommu.STATUS_CMD_BUSY),
                       (iommu.REG_STATUS, 0xD),
                       (iommu.REG_STATUS, ALL_ONES & ~iommu.STATUS_CMD_ERROR),
                       (iommu.REG_IRQ_STATUS, ALL_ONES), (iommu.REG_FQ_STATUS, ALL_ONES)]
        for offset, value in keep_writes:
            await self.write(offset, value)
            await self.check_status_words(f"{NAMES[offset]} written {value:#x} with "
                                          f"CMD_ERROR set")
        await self.write(iommu.REG_STATUS, iommu.STATUS_CMD_ERROR)
        values[iommu.REG_STATUS] &= ~iommu.STATUS_CMD_ERROR
        await self.check_map("CMD_ERROR cleared while busy")

        # Completion sets CMD_DONE
        env.rams[DISPLAY].hold_address(False, False)
        await env.wait_for(held, settings["limit"])
        for _ in range(settings["polls"]):
            if not await env.read_register(iommu.REG_STATUS) & iommu.STATUS_CMD_BUSY:
                break
        values[iommu.REG_STATUS] = 0
        values[iommu.REG_IRQ_STATUS] = iommu.IRQ_CMD_DONE
        await self.check_map("command complete")
        await self.write(iommu.REG_IRQ_ENABLE, iommu.IRQ_CMD_DONE)
        await self.check_irq(1, "CMD_DONE set and enabled")

        keep_writes = [(iommu.REG_IRQ_STATUS, 0),
                       (iommu.REG_IRQ_STATUS, iommu.IRQ_FQ_NOT_EMPTY | iommu.IRQ_FQ_OVERFLOW),
                       (iommu.REG_IRQ_STATUS, ALL_ONES & ~iommu.IRQ_CMD_DONE),
                       (iommu.REG_STATUS, ALL_ONES), (iommu.REG_FQ_STATUS, ALL_ONES)]
        for offset, value in keep_writes:
            await self.write(offset, value)
            label = f"{NAMES[offset]} written {value:#x} with CMD_DONE set"
            await self.check_status_words(label)
            await self.check_irq(1, label)
        await self.write(iommu.REG_IRQ_STATUS, iommu.IRQ_CMD_DONE)
        values[iommu.REG_IRQ_STATUS] = 0
        await self.check_irq(0, "CMD_DONE cleared")

        # The command written while busy never runs
        await env.wait_cycles(settings["quiet_cycles"])
        await self.check_map("after the ignored command")

    async def body(self):
        settings = self.settings
        env = self.env
        self.image = RegisterImage()
        self.reads = 0
        await self.setup(settings["seed"], tuple(settings["pte_latency"]))
        self.offsets = unlisted_offsets(random.Random(settings["seed"]),
                                        settings["random_offsets"])

        # Reset values, with no access before
        await self.check_map("after reset")
        await self.check_irq(0, "after reset")
        await self.unlisted(self.offsets, "idle")

        await self.read_write_fields()

        # Back to reset values with both devices Off
        for offset in RW_MASKS:
            await self.write(offset, 0)
        for device in range(2):
            await self.write(iommu.device_register(device, iommu.DEV_CTX_LO), 0)
            await self.write(iommu.device_register(device, iommu.DEV_CTX_HI), 0)
            await self.write(iommu.device_register(device, iommu.DEV_MODE), MODE_OFF)
        await self.check_map("registers back to zero")

        await self.overflow_clear()
        await self.command_clear()

        await env.wait_cycles(2)
        env.scoreboard.check_fault_queue(env.cycle)
        metric("registers_unlisted_offsets", len(self.offsets))
        metric("registers_reads_checked", self.reads)
