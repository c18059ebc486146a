import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bg_iommu_model import model as iommu  # noqa: E402
from bg_iommu_model.model import (CAUSE_DISALLOWED, CAUSE_TYPE_DISALLOWED,  # noqa: E402
                                  MODE_BARE, MODE_SV39, IommuModel, Outcome, Transaction,
                                  crosses_page, device_register, mode_value)
from bg_iommu_model.faultq import FaultQueueModel, PendingRecord  # noqa: E402
from bg_iommu_model.scoreboard import DmaScoreboard  # noqa: E402
from bg_iommu_model.tables import USER_RW, TableBuilder  # noqa: E402
from bg_model import sv39  # noqa: E402
from bg_model.scoreboard import ImageHistory  # noqa: E402

VADDR = 0x40_0000_3000
PADDR = 0xC000_5000


def setup(mode=MODE_SV39, write_cycle=1):
    tables = TableBuilder(0x8000_0000, 0x10_0000)
    context = tables.context(7)
    leaf = tables.map(7, VADDR, PADDR)[0]
    history = ImageHistory(tables.words)
    model = IommuModel(history)
    model.register_write(write_cycle, device_register(0, iommu.DEV_CTX_LO), context)
    model.register_write(write_cycle, device_register(0, iommu.DEV_CTX_HI), context >> 32)
    model.register_write(write_cycle, device_register(0, iommu.DEV_MODE), mode_value(mode))
    return model, history, leaf


def read(addr=VADDR, accept=10, length=0, size=3, burst=1, prot=0b010, ident=0, device=0,
         write=False):
    return Transaction(device=device, write=write, id=ident, addr=addr, len=length, size=size,
                       burst=burst, lock=0, cache=0, prot=prot, qos=0, accept=accept)


# ACCEPTANCE CHECKS
def test_crossing_rule():
    assert not crosses_page(0x1F80, 15, 3, 1)          # ends on the last byte
    assert crosses_page(0x1F88, 15, 3, 1)
    assert crosses_page(0x1FFF, 1, 1, 1)               # unaligned start, 2-byte beats
    assert not crosses_page(0x1FF8, 15, 3, 0)          # FIXED is never checked
    assert not crosses_page(0x1FF8, 15, 3, 2)          # nor WRAP


def test_off_before_crossing_and_bare():
    model, _, _ = setup(mode=0)
    assert [o for o, _ in model.outcomes(read(0x1F88, length=15), 20)] == \
        [Outcome(True, CAUSE_DISALLOWED)]
    model.register_write(30, device_register(0, iommu.DEV_MODE), mode_value(MODE_BARE))
    assert [o for o, _ in model.outcomes(read(0x1F88, accept=31, length=15), 40)] == \
        [Outcome(True, CAUSE_TYPE_DISALLOWED)]
    assert [o for o, _ in model.outcomes(read(0x7F_1234_5678, accept=31), 40)] == \
        [Outcome(False, 0x7F_1234_5678)]


def test_write_seen_from_the_next_cycle():
    model, _, _ = setup(write_cycle=10)
    assert model.check(read(accept=10), Outcome(True, CAUSE_DISALLOWED), 12) is None
    assert model.check(read(accept=11), Outcome(False, PADDR), 12) is None
    assert model.check(read(accept=11), Outcome(True, CAUSE_DISALLOWED), 12) is not None


def test_low_word_waits_for_high_word():
    model, _, _ = setup()
    other = sv39.satp_value(8, 9, 0x12345)
    model.register_write(20, device_register(0, iommu.DEV_CTX_LO), other)
    assert model.devices[0].at(21).pscid == 7
    model.register_write(22, device_register(0, iommu.DEV_CTX_HI), other >> 32)
    assert model.devices[0].at(23).context == other


# TRANSLATION AND CAUSES
def test_causes_by_access():
    model, history, leaf = setup()
    history.write(5, leaf, sv39.make_pte(PADDR >> 12, USER_RW & ~sv39.PTE_W))
    assert model.error_causes(read(prot=0b110), 20) == {12}
    assert model.error_causes(read(write=True), 20) == {15}
    history.error_words.add(leaf)
    assert model.error_causes(read(), 20) == {5}


def test_window_closes_after_a_covering_command():
    model, history, leaf = setup()
    history.write(100, leaf, sv39.make_pte(0xD0000, USER_RW))
    stale = Outcome(False, PADDR)
    assert model.check(read(accept=120), stale, 130) is None
    model.register_write(140, iommu.REG_CMD_PSCID, 7)
    model.register_write(141, iommu.REG_CMD, iommu.CMD_USE_PSCID)
    model.command_idle(150)
    assert model.check(read(accept=145), stale, 149) is None
    assert model.check(read(accept=145), stale, 151) is not None
    assert model.check(read(accept=145), Outcome(False, 0xD000_0000), 151) is None


def test_uncached_fault_needs_a_recent_image():
    model, history, leaf = setup()
    history.write(0, leaf, 0)
    history.write(50, leaf, sv39.make_pte(PADDR >> 12, USER_RW))
    model.walk_window = 100
    assert 13 in model.error_causes(read(accept=60), 70)
    assert not model.error_causes(read(accept=400), 410)


# SCOREBOARD
def fields(addr=VADDR, length=1, ident=3):
    return {"id": ident, "addr": addr, "len": length, "size": 3, "burst": 1, "lock": 0,
            "cache": 0, "prot": 0b010, "qos": 0}


def payload(addr, length=1, ident=3):
    return (addr, ident, length, 3, 1, 0, 0, 0b010, 0)


def test_read_passed_through():
    model, _, _ = setup()
    sb = DmaScoreboard(model)
    sb.up_address(0, False, fields(), 20)
    sb.down_address(0, False, 1, 0, payload(PADDR), 21)
    sb.down_address(0, False, 1, 1, payload(PADDR), 22)
    for beat in range(2):
        sb.down_r_beat(0, 3, beat, 0, beat, 30 + beat)
        sb.up_r(0, 3, beat, 0, beat, 31 + beat)
    sb.check_drained()
    assert sb.errors == []
    assert sb.latencies()[0][1] == 1


def test_wrong_address_and_unstable_payload():
    model, _, _ = setup()
    sb = DmaScoreboard(model)
    sb.up_address(0, False, fields(), 20)
    sb.down_address(0, False, 1, 0, payload(PADDR + 8), 21)
    sb.down_address(0, False, 1, 1, payload(PADDR), 22)
    assert len(sb.errors) == 2


def test_error_read_order_and_record():
    model, _, _ = setup()
    sb = DmaScoreboard(model)
    sb.up_address(0, False, fields(), 20)
    sb.up_address(0, False, fields(addr=0x1F88, length=15, ident=4), 21)
    sb.up_address(0, False, fields(ident=5), 22)
    for beat in range(16):
        sb.up_r(0, 4, 0, 2, int(beat == 15), 30 + beat)
    assert any("before the response" in error for error in sb.errors)
    assert any("neither issued" in error for error in sb.errors)
    record = model.record(sb.txns[(0, False)][1], CAUSE_TYPE_DISALLOWED)
    sb.check_records([record], False)
    assert sb.unread_records() == []


def test_error_write_waits_for_its_last_w_beat():
    model, _, _ = setup(mode=0)
    sb = DmaScoreboard(model)
    sb.up_w(0, 1, 0xFF, 0, 18)                       # W ahead of its AW
    sb.up_address(0, True, fields(), 20)
    sb.up_b(0, 3, 2, 21)
    assert any("before its last W beat" in error for error in sb.errors)


def test_w_beats_follow_aw_order():
    model, _, _ = setup()
    sb = DmaScoreboard(model)
    sb.up_address(0, True, fields(length=0, ident=1), 20)
    sb.up_address(0, True, fields(addr=0x1F88, length=15, ident=2), 21)
    sb.up_address(0, True, fields(length=0, ident=3), 22)
    sb.up_w(0, 0xA, 0xFF, 1, 23)
    for beat in range(16):
        sb.up_w(0, 0, 0xFF, int(beat == 15), 24 + beat)
    sb.up_w(0, 0xC, 0xFF, 1, 40)
    sb.down_address(0, True, 1, 1, payload(PADDR, 0, 1), 21)
    sb.down_w(0, 0xA, 0xFF, 1, 24)
    sb.down_w(0, 0xB, 0xFF, 1, 41)                   # not the third write's data
    sb.down_address(0, True, 1, 1, payload(PADDR, 0, 3), 42)
    assert any("differs" in error for error in sb.errors)


def test_record_read_before_its_error_response():
    model, _, _ = setup(mode=0)
    sb = DmaScoreboard(model)
    txn = sb.up_address(0, False, fields(), 20)
    sb.check_records([model.record(txn, CAUSE_DISALLOWED)], False, 25)
    assert sb.errors == []
    for beat in range(2):
        sb.up_r(0, 3, 0, 2, beat, 30 + beat)
    sb.check_drained()
    assert sb.errors == [] and sb.unread_records() == []


def test_stale_translation_open_at_command_completion():
    model, history, leaf = setup()
    sb = DmaScoreboard(model)
    sb.up_address(0, False, fields(length=0), 20)
    sb.down_address(0, False, 1, 1, payload(PADDR, 0), 21)
    history.write(30, leaf, sv39.make_pte(0xD0000, USER_RW))
    model.register_write(40, iommu.REG_CMD, 0)
    assert model.command_idle(50)
    sb.command_done(50)
    assert any("still open" in error for error in sb.errors)


# FAULT QUEUE
def queued_record(device, write, accept, first, last, ident=0):
    txn = read(accept=accept, device=device, write=write, ident=ident)
    return PendingRecord(txn, frozenset({CAUSE_DISALLOWED}), first, last)


def head_info(device, write, ident=0):
    return CAUSE_DISALLOWED | device << 16 | int(write) << 17 | ident << 24


def test_records_of_one_cycle_in_channel_order():
    queue = FaultQueueModel()
    for device, write in ((1, True), (0, False), (1, False), (0, True)):
        queue.add(queued_record(device, write, 10, 11, 11))
    queue.read(12, iommu.REG_FQ_STATUS, 4)
    queue.read(13, iommu.REG_FQ_HEAD_INFO, head_info(0, False))
    queue.pop(14)
    queue.read(15, iommu.REG_FQ_HEAD_INFO, head_info(0, True))
    assert queue.check(20) == []
    queue.read(21, iommu.REG_FQ_HEAD_INFO, head_info(1, True))
    assert len(queue.check(22)) == 1


def test_pop_makes_room_first_and_full_queue_drops():
    queue = FaultQueueModel()
    for index in range(8):
        queue.add(queued_record(0, False, 2 * index, 2 * index + 1, 2 * index + 1, index))
    queue.add(queued_record(1, False, 29, 30, 30, 8))
    queue.add(queued_record(1, True, 29, 30, 30, 9))
    queue.pop(30)
    queue.read(31, iommu.REG_FQ_STATUS, 8 | iommu.FQ_OVERFLOW)
    queue.read(32, iommu.REG_IRQ_STATUS, iommu.IRQ_FQ_NOT_EMPTY | iommu.IRQ_FQ_OVERFLOW)
    queue.clear_overflow(33)
    queue.read(34, iommu.REG_FQ_STATUS, 8)
    assert queue.check(40) == []


def test_bounded_window_allows_either_order():
    for first in ((0, False), (1, True)):
        queue = FaultQueueModel()
        queue.add(queued_record(0, False, 10, 11, 30))
        queue.add(queued_record(1, True, 12, 13, 14))
        queue.read(40, iommu.REG_FQ_HEAD_INFO, head_info(*first))
        assert queue.check(41) == []
    queue = FaultQueueModel()
    queue.add(queued_record(0, False, 10, 11, 12))
    queue.add(queued_record(1, True, 12, 13, 14))
    queue.read(40, iommu.REG_FQ_HEAD_INFO, head_info(1, True))
    assert len(queue.check(41)) == 1
