import pytest

from bg_model import pagetable, sv39
from bg_model.scoreboard import Fence, ImageHistory, Request, Scoreboard
from bg_model.sv39 import (ACCESS_EXECUTE, ACCESS_READ, ACCESS_WRITE, FAULT_ACCESS, FAULT_NONE,
                           FAULT_PAGE, PRIV_M, PRIV_S, PRIV_U, PTE_A, PTE_D, PTE_N, PTE_R,
                           PTE_U, PTE_V, PTE_W, PTE_X, make_pte, satp_value)

ROOT = 0x80000000
LEAF = PTE_V | PTE_A | PTE_D


class Memory(dict):
    def __init__(self, errors=()):
        super().__init__()
        self.errors = set(errors)

    def read(self, addr):
        return self.get(addr, 0), addr not in self.errors


def three_level(vaddr, leaf_pte, memory=None, root=ROOT):
    """Tables at root, root + 4K, root + 8K mapping vaddr with leaf_pte at level 0."""
    memory = Memory() if memory is None else memory
    memory[root + sv39.vpn_part(vaddr, 2) * 8] = make_pte((root >> 12) + 1, PTE_V)
    memory[root + 0x1000 + sv39.vpn_part(vaddr, 1) * 8] = make_pte((root >> 12) + 2, PTE_V)
    memory[root + 0x2000 + sv39.vpn_part(vaddr, 0) * 8] = leaf_pte
    return memory


SATP = satp_value(8, 5, ROOT >> 12)


# TRANSLATION
def test_4k_read_and_causes():
    memory = three_level(0x12345678, make_pte(0x9000A, LEAF | PTE_R))
    result = sv39.translate(memory.read, SATP, 0x12345678, ACCESS_READ, PRIV_S)
    assert result.fault == FAULT_NONE and result.paddr == 0x9000A678
    store = sv39.translate(memory.read, SATP, 0x12345678, ACCESS_WRITE, PRIV_S)
    assert store.fault == FAULT_PAGE and store.cause == 15
    fetch = sv39.translate(memory.read, SATP, 0x12345678, ACCESS_EXECUTE, PRIV_S)
    assert fetch.cause == 12


def test_napot_64k_takes_vpn_low_bits():
    vaddr = 0x4000_5123
    memory = three_level(vaddr, make_pte(0x80018, LEAF | PTE_R | PTE_N))
    result = sv39.translate(memory.read, SATP, vaddr, ACCESS_READ, PRIV_S)
    assert result.size == sv39.PAGE_64K and result.paddr == 0x80015123
    memory = three_level(vaddr, make_pte(0x80014, LEAF | PTE_R | PTE_N))
    assert sv39.translate(memory.read, SATP, vaddr, ACCESS_READ, PRIV_S).fault == FAULT_PAGE


@pytest.mark.parametrize("bits", [PTE_A, PTE_D, PTE_U, PTE_N, 1 << 54, 1 << 61])
def test_reserved_bits_on_nonleaf_fault(bits):
    vaddr = 0x2000
    memory = three_level(vaddr, make_pte(0x1234, LEAF | PTE_R))
    memory[ROOT + 0x1000 + sv39.vpn_part(vaddr, 1) * 8] |= bits
    assert sv39.translate(memory.read, SATP, vaddr, ACCESS_READ, PRIV_S).fault == FAULT_PAGE


def test_superpage_alignment_and_napot():
    vaddr = 0x0060_1234
    memory = Memory()
    memory[ROOT] = make_pte((ROOT >> 12) + 1, PTE_V)
    slot = ROOT + 0x1000 + sv39.vpn_part(vaddr, 1) * 8
    memory[slot] = make_pte(0x80200, LEAF | PTE_R)
    result = sv39.translate(memory.read, SATP, vaddr, ACCESS_READ, PRIV_S)
    assert result.size == sv39.PAGE_2M and result.paddr == 0x80201234
    memory[slot] = make_pte(0x80201, LEAF | PTE_R)
    assert sv39.translate(memory.read, SATP, vaddr, ACCESS_READ, PRIV_S).fault == FAULT_PAGE
    memory[slot] = make_pte(0x80200, LEAF | PTE_R | PTE_N)
    assert sv39.translate(memory.read, SATP, vaddr, ACCESS_READ, PRIV_S).fault == FAULT_PAGE


def test_permissions():
    def check(flags, access, priv, sum_bit=0, mxr=0):
        memory = three_level(0x3000, make_pte(0x5555, LEAF | flags))
        return sv39.translate(memory.read, SATP, 0x3000, access, priv, sum_bit, mxr).fault

    assert check(PTE_X, ACCESS_READ, PRIV_S) == FAULT_PAGE
    assert check(PTE_X, ACCESS_READ, PRIV_S, mxr=1) == FAULT_NONE
    assert check(PTE_R | PTE_U, ACCESS_READ, PRIV_S) == FAULT_PAGE
    assert check(PTE_R | PTE_U, ACCESS_READ, PRIV_S, sum_bit=1) == FAULT_NONE
    assert check(PTE_X | PTE_U, ACCESS_EXECUTE, PRIV_S, sum_bit=1) == FAULT_PAGE
    assert check(PTE_X, ACCESS_EXECUTE, PRIV_U) == FAULT_PAGE
    assert check(PTE_R | PTE_W, ACCESS_WRITE, PRIV_S) == FAULT_NONE
    memory = three_level(0x3000, make_pte(0x5555, PTE_V | PTE_A | PTE_R | PTE_W))
    assert sv39.translate(memory.read, SATP, 0x3000, ACCESS_WRITE, PRIV_S).fault == FAULT_PAGE
    assert sv39.translate(memory.read, SATP, 0x3000, ACCESS_READ, PRIV_S).fault == FAULT_NONE
    memory = three_level(0x3000, make_pte(0x5555, PTE_V | PTE_D | PTE_R))
    assert sv39.translate(memory.read, SATP, 0x3000, ACCESS_READ, PRIV_S).fault == FAULT_PAGE


def test_passthrough_and_access_fault():
    memory = three_level(0x4000, make_pte(0x5555, LEAF | PTE_R))
    for satp, priv in ((0, PRIV_S), (satp_value(9, 1, 2), PRIV_U), (SATP, PRIV_M)):
        result = sv39.translate(memory.read, satp, 0x7F_FFFF_F123, ACCESS_WRITE, priv)
        assert result.passthrough and result.paddr == 0x7F_FFFF_F123
    memory.errors.add(ROOT + 0x1000 + sv39.vpn_part(0x4000, 1) * 8)
    result = sv39.translate(memory.read, SATP, 0x4000, ACCESS_WRITE, PRIV_S)
    assert result.fault == FAULT_ACCESS and result.cause == 7


# GENERATOR
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_generated_image(seed):
    image = pagetable.generate(seed, 0x80000000, 128 << 20)
    assert image.words == pagetable.generate(seed, 0x80000000, 128 << 20).words
    tables = set(image.table_frames)
    kinds = set()
    for target in image.mapped:
        result = sv39.translate(image.read_pte, target.satp, target.vaddr, ACCESS_READ, PRIV_S,
                                1, 1)
        kinds.add(target.kind)
        if result.fault == FAULT_NONE:
            assert result.paddr == target.paddr
        if target.signature is not None:
            assert target.signature & ~0xFFF not in tables
            assert image.words[target.signature] == target.signature >> 12
    assert kinds == set(pagetable.MAPPED_KINDS)
    assert {t.kind for t in image.faulting} == set(pagetable.FAULT_KINDS)
    for target in image.faulting:
        priv = PRIV_U if image.read_pte(target.pte_addr)[0] & PTE_U else PRIV_S
        for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE):
            result = sv39.translate(image.read_pte, target.satp, target.vaddr, access, priv)
            expected = FAULT_PAGE if not target.stores_only or access == ACCESS_WRITE \
                else FAULT_NONE
            assert result.fault == expected, (target.kind, access)


# SCOREBOARD
def scoreboard_with_change():
    vaddr = 0x5000
    old = make_pte(0x11111, LEAF | PTE_R)
    new = make_pte(0x22222, LEAF | PTE_R)
    memory = three_level(vaddr, old)
    history = ImageHistory(dict(memory))
    history.write(100, ROOT + 0x2000 + sv39.vpn_part(vaddr, 0) * 8, new)
    return Scoreboard(history), vaddr


def read_request(vaddr, accept):
    return Request(port=1, vaddr=vaddr, access=ACCESS_READ, priv=PRIV_S, sum=0, mxr=0,
                   satp=SATP, accept=accept)


def test_old_translation_legal_until_covering_fence_done():
    sb, vaddr = scoreboard_with_change()
    sb.request(read_request(vaddr, 150))
    sb.response(1, 160, 0x11111000, FAULT_NONE)
    assert not sb.errors and sb.stats.stale_allowed == 1

    sb.fence_accept(Fence(0, True, vaddr, False, 0, accept=170))
    sb.fence_done(0, 175)
    sb.request(read_request(vaddr, 180))
    sb.response(1, 181, 0x11111000, FAULT_NONE)
    assert len(sb.errors) == 1
    sb.request(read_request(vaddr, 182))
    sb.response(1, 183, 0x22222000, FAULT_NONE)
    assert len(sb.errors) == 1


def test_fence_not_covering_leaves_old_translation_legal():
    sb, vaddr = scoreboard_with_change()
    sb.fence_accept(Fence(1, True, vaddr + 0x1000, False, 0, accept=170))
    sb.fence_done(1, 172)
    sb.fence_accept(Fence(0, False, 0, True, 6, accept=173))
    sb.fence_done(0, 174)
    sb.request(read_request(vaddr, 180))
    sb.response(1, 190, 0x11111000, FAULT_NONE)
    assert not sb.errors


def test_order_and_stimulus_rules():
    sb, vaddr = scoreboard_with_change()
    sb.response(2, 10, 0, FAULT_NONE)
    assert "no request outstanding" in sb.errors[-1]
    sb.request(read_request(vaddr, 20))
    other = read_request(vaddr, 21)
    other.satp = satp_value(8, 5, 0x12345)
    sb.request(other)
    assert "reuses ASID" in sb.errors[-1]
    sb.check_drained()
    assert "never answered" in sb.errors[-1]


def scoreboard_with_pointer_change():
    vaddr = 0x5000
    memory = three_level(vaddr, make_pte(0x11111, LEAF | PTE_R))
    memory[ROOT + 0x3000 + sv39.vpn_part(vaddr, 0) * 8] = make_pte(0x33333, LEAF | PTE_R)
    history = ImageHistory(dict(memory))
    pointer = make_pte((ROOT >> 12) + 3, PTE_V)
    history.write(100, ROOT + 0x1000 + sv39.vpn_part(vaddr, 1) * 8, pointer)
    return Scoreboard(history), vaddr


@pytest.mark.parametrize("use_vaddr, use_asid, asid, old_legal", [
    (True, False, 0, True),
    (True, True, 5, True),
    (False, False, 0, False),
    (False, True, 5, False),
    (False, True, 6, True),
])
def test_nonleaf_change_ordered_by_forms_without_vaddr(use_vaddr, use_asid, asid, old_legal):
    sb, vaddr = scoreboard_with_pointer_change()
    sb.fence_accept(Fence(0, use_vaddr, vaddr, use_asid, asid, accept=110))
    sb.fence_done(0, 115)
    sb.request(read_request(vaddr, 120))
    sb.response(1, 125, 0x11111000, FAULT_NONE)
    assert len(sb.errors) == (0 if old_legal else 1)
    sb.request(read_request(vaddr, 130))
    sb.response(1, 135, 0x33333000, FAULT_NONE)
    assert len(sb.errors) == (0 if old_legal else 1)


def test_cached_pointer_reads_current_leaf_after_vaddr_fence():
    sb, vaddr = scoreboard_with_pointer_change()
    sb.history.write(104, ROOT + 0x2000 + sv39.vpn_part(vaddr, 0) * 8,
                     make_pte(0x22222, LEAF | PTE_R))
    sb.fence_accept(Fence(0, True, vaddr, False, 0, accept=110))
    sb.fence_done(0, 115)
    for paddr, legal in ((0x22222000, True), (0x33333000, True), (0x11111000, False)):
        errors = len(sb.errors)
        sb.request(read_request(vaddr, 120))
        sb.response(1, 125, paddr, FAULT_NONE)
        assert (len(sb.errors) == errors) == legal, hex(paddr)


def test_structural_faults_are_not_cacheable():
    memory = three_level(0x3000, make_pte(0x5555, PTE_V | PTE_A | PTE_R))
    permission = sv39.translate(memory.read, SATP, 0x3000, ACCESS_WRITE, PRIV_S)
    assert permission.fault == FAULT_PAGE and permission.cacheable
    memory = three_level(0x3000, make_pte(0x5555, PTE_V | PTE_R | PTE_W))
    access_clear = sv39.translate(memory.read, SATP, 0x3000, ACCESS_READ, PRIV_S)
    assert access_clear.fault == FAULT_PAGE and not access_clear.cacheable
    memory.errors.add(ROOT + 0x2000 + sv39.vpn_part(0x3000, 0) * 8)
    assert not sv39.translate(memory.read, SATP, 0x3000, ACCESS_READ, PRIV_S).cacheable
    assert not sv39.translate(memory.read, 0, 0x3000, ACCESS_READ, PRIV_S).cacheable


# ANSWERS WHILE A FENCE RUNS
def replay_scoreboard(change_cycle=100):
    vaddr = 0x5000
    memory = three_level(vaddr, make_pte(0x11111, LEAF | PTE_R))
    history = ImageHistory(dict(memory))
    history.write(change_cycle, ROOT + 0x2000 + sv39.vpn_part(vaddr, 0) * 8,
                  make_pte(0x22222, LEAF | PTE_R))
    return Scoreboard(history), vaddr


def answer(sb, vaddr, accept, shown, delivered, paddr, fault=FAULT_NONE):
    sb.request(read_request(vaddr, accept))
    for cycle in range(shown, delivered + 1):
        sb.observe(1, cycle, 1, paddr, fault)
    return sb.response(1, delivered, paddr, fault)


@pytest.mark.parametrize("asid, shown, paddr, legal", [
    (5, 170, 0x11111000, False),    # covered, sent back, answered before done
    (5, 170, 0x22222000, False),    # covered, and no walk runs before done
    (5, 155, 0x11111000, True),     # shown before the fence and kept
    (5, 205, 0x22222000, True),     # after done, from a walk
    (6, 170, 0x11111000, True),     # not covered, cached before the fence
    (6, 170, 0x22222000, False),    # not covered, but written after the fence was accepted
])
def test_replayed_request_before_fence_done(asid, shown, paddr, legal):
    sb, vaddr = replay_scoreboard(change_cycle=165)
    sb.fence_accept(Fence(1, False, 0, True, asid, accept=160))
    if shown > 200:
        sb.fence_done(1, 200)
    answer(sb, vaddr, 150, shown, shown + 3, paddr)
    assert (not sb.errors) == legal, sb.errors
    if not legal and shown <= 200 and paddr == 0x11111000:
        assert "before fence_done" in sb.errors[0]


def test_structural_fault_needs_a_walk_after_done():
    vaddr = 0x5000
    memory = three_level(vaddr, make_pte(0x11111, PTE_V | PTE_D | PTE_R))
    sb = Scoreboard(ImageHistory(dict(memory)))
    sb.fence_accept(Fence(0, False, 0, True, 9, accept=40))
    answer(sb, vaddr, 30, 45, 45, 0, FAULT_PAGE)
    assert len(sb.errors) == 1
    sb.fence_done(0, 60)
    answer(sb, vaddr, 70, 90, 90, 0, FAULT_PAGE)
    assert len(sb.errors) == 1


def test_first_valid_counts_only_without_a_later_fence():
    sb, vaddr = replay_scoreboard(change_cycle=165)
    sb.fence_accept(Fence(1, False, 0, True, 5, accept=160))
    request = read_request(vaddr, 150)
    sb.request(request)
    request.first_valid = 170
    sb.response(1, 172, 0x11111000, FAULT_NONE)
    assert len(sb.errors) == 1
    sb.fence_accept(Fence(0, True, vaddr + 0x1000, False, 0, accept=175))
    request = read_request(vaddr, 171)
    sb.request(request)
    request.first_valid = 174
    sb.response(1, 180, 0x11111000, FAULT_NONE)
    assert len(sb.errors) == 1


# FENCE PRE-EMPTION
FENCE_FORMS = {
    "global": (False, False),
    "asid": (False, True),
    "vaddr": (True, False),
    "vaddr_asid": (True, True),
}


def make_fence(hart, form, accept):
    use_vaddr, use_asid = FENCE_FORMS[form]
    return Fence(hart, use_vaddr, 0x5000 if use_vaddr else 0, use_asid, 5 if use_asid else 0,
                 accept=accept)


def finish_fences(sb, dones):
    """Pulse fence_done in cycle order, hart 0 first within a cycle as the testbench does."""
    for hart, cycle in sorted(enumerate(dones), key=lambda pair: (pair[1], pair[0])):
        sb.fence_done(hart, cycle)


@pytest.mark.parametrize("form", ["asid", "vaddr", "vaddr_asid", "global"])
@pytest.mark.parametrize("running_done, global_done, outcome", [
    (14, 19, "finished"),      # done before the global fence came
    (15, 19, "finished"),      # done in cycle a
    (16, 19, "finished"),      # done in cycle a + 1
    (17, 17, "same cycle"),
    (17, 19, "late"),          # a + 2 is only legal together with the global fence
    (19, 19, "same cycle"),
    (22, 19, "late"),
    (18, 22, "late"),
])
def test_global_fence_preempts_running_fence(form, running_done, global_done, outcome):
    sb, _ = scoreboard_with_change()
    sb.fence_accept(make_fence(1, form, 10))
    sb.fence_accept(make_fence(0, "global", 15))
    finish_fences(sb, (global_done, running_done))
    outcomes = [entry[2] for entry in sb.preempted if entry[0].hart == 0]
    if running_done < 15:
        assert outcomes == []
    else:
        assert outcomes == [outcome]
    assert len(sb.errors) == (outcome == "late"), sb.errors


def test_reported_asid_scan_done_one_cycle_after_global_accept():
    sb, _ = scoreboard_with_change()
    sb.fence_accept(make_fence(1, "asid", 11665))
    sb.fence_accept(make_fence(0, "global", 11699))
    finish_fences(sb, (11701, 11700))
    assert not sb.errors and sb.preemptions == 1


@pytest.mark.parametrize("form", ["asid", "vaddr", "vaddr_asid"])
def test_fence_accepted_after_global_is_not_preempted(form):
    sb, _ = scoreboard_with_change()
    sb.fence_accept(make_fence(0, "global", 5))
    sb.fence_accept(make_fence(1, form, 7))
    finish_fences(sb, (9, 40))
    assert not sb.errors and sb.preemptions == 0


@pytest.mark.parametrize("forms, dones, errors", [
    (("global", "asid"), (14, 11), 0),
    (("global", "asid"), (13, 13), 0),
    (("global", "asid"), (12, 14), 1),
    (("global", "asid"), (14, 12), 1),
    (("asid", "global"), (11, 13), 0),
    (("vaddr", "global"), (14, 12), 1),
    (("global", "global"), (12, 12), 0),
    (("global", "global"), (11, 14), 1),   # hart 1 came after hart 0 was done at a + 1
    (("global", "global"), (12, 14), 2),   # each pre-empts the other
])
def test_fences_of_both_harts_accepted_in_one_cycle(forms, dones, errors):
    sb, _ = scoreboard_with_change()
    for hart, form in enumerate(forms):
        sb.fence_accept(make_fence(hart, form, 10))
    finish_fences(sb, dones)
    assert len(sb.errors) == errors, sb.errors


def test_preempted_fence_still_running_at_reset():
    sb, _ = scoreboard_with_change()
    sb.fence_accept(make_fence(1, "asid", 10))
    sb.fence_accept(make_fence(0, "global", 15))
    sb.fence_done(0, 19)
    sb.reset(30)
    assert len(sb.errors) == 1 and "still running in cycle 30" in sb.errors[0]
    sb.fence_accept(make_fence(1, "asid", 40))
    sb.fence_done(1, 80)
    assert len(sb.errors) == 1


def test_preempted_fence_never_done():
    sb, _ = scoreboard_with_change()
    sb.fence_accept(make_fence(1, "vaddr", 10))
    sb.fence_accept(make_fence(0, "global", 15))
    sb.fence_done(0, 16)
    sb.check_drained()
    assert any("still running at the end" in text for text in sb.errors)
    assert any("never done" in text for text in sb.errors)


# HART SHARING
OTHER_SATP = satp_value(8, 7, (ROOT >> 12) + 0x40)


def shared_scoreboard():
    sb, vaddr = scoreboard_with_change()
    sb.share_slack = 8
    sb.note_satp(0, 0, SATP)
    return sb, vaddr


def hart1_read(vaddr, accept):
    request = read_request(vaddr, accept)
    request.port = 2
    request.access = ACCESS_EXECUTE
    return request


def test_stale_leaf_only_for_harts_that_ran_its_satp():
    sb, vaddr = shared_scoreboard()
    memory = three_level(vaddr, make_pte(0x11111, LEAF | PTE_R | PTE_X))
    sb.history.base = dict(memory)
    sb.history.changes.clear()
    sb.history.write(100, ROOT + 0x2000 + sv39.vpn_part(vaddr, 0) * 8,
                     make_pte(0x22222, LEAF | PTE_R | PTE_X))
    sb.note_satp(1, 0, OTHER_SATP)
    sb.note_satp(1, 200, SATP)

    # Hart 0 ran the satp when the old leaf was read, hart 1 did not
    sb.request(read_request(vaddr, 300))
    sb.response(1, 310, 0x11111000, FAULT_NONE)
    assert not sb.errors
    sb.request(hart1_read(vaddr, 300))
    sb.response(2, 310, 0x11111000, FAULT_NONE)
    assert len(sb.errors) == 1 and "not cached for hart 1" in sb.errors[0]
    sb.request(hart1_read(vaddr, 320))
    sb.response(2, 330, 0x22222000, FAULT_NONE)
    assert len(sb.errors) == 1


def test_hart_that_ran_the_satp_shares_the_old_leaf():
    sb, vaddr = shared_scoreboard()
    memory = three_level(vaddr, make_pte(0x11111, LEAF | PTE_R | PTE_X))
    sb.history.base = dict(memory)
    sb.history.changes.clear()
    sb.history.write(100, ROOT + 0x2000 + sv39.vpn_part(vaddr, 0) * 8,
                     make_pte(0x22222, LEAF | PTE_R | PTE_X))
    sb.note_satp(1, 0, SATP)
    sb.note_satp(1, 50, OTHER_SATP)
    sb.note_satp(1, 200, SATP)
    sb.request(hart1_read(vaddr, 300))
    sb.response(2, 310, 0x11111000, FAULT_NONE)
    assert not sb.errors
