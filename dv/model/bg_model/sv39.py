from dataclasses import dataclass
from typing import Callable, Optional, Tuple

# ENCODINGS
ACCESS_READ = 0
ACCESS_WRITE = 1
ACCESS_EXECUTE = 2

PRIV_U = 0
PRIV_S = 1
PRIV_M = 3

FAULT_NONE = 0
FAULT_PAGE = 1
FAULT_ACCESS = 2

PAGE_4K = 0
PAGE_64K = 1
PAGE_2M = 2
PAGE_1G = 3

PAGE_BYTES = {PAGE_4K: 1 << 12, PAGE_64K: 1 << 16, PAGE_2M: 1 << 21, PAGE_1G: 1 << 30}

SATP_MODE_SV39 = 8

# Exception causes of the privileged specification
CAUSE_FETCH_ACCESS = 1
CAUSE_LOAD_ACCESS = 5
CAUSE_STORE_ACCESS = 7
CAUSE_FETCH_PAGE = 12
CAUSE_LOAD_PAGE = 13
CAUSE_STORE_PAGE = 15

_PAGE_CAUSE = {ACCESS_READ: CAUSE_LOAD_PAGE, ACCESS_WRITE: CAUSE_STORE_PAGE,
               ACCESS_EXECUTE: CAUSE_FETCH_PAGE}
_ACCESS_CAUSE = {ACCESS_READ: CAUSE_LOAD_ACCESS, ACCESS_WRITE: CAUSE_STORE_ACCESS,
                 ACCESS_EXECUTE: CAUSE_FETCH_ACCESS}

# PTE FIELDS
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PTE_N = 1 << 63
PTE_PPN_SHIFT = 10
PTE_PPN_MASK = (1 << 44) - 1
PTE_RESERVED_MASK = 0x7F << 54
PTE_PBMT_MASK = 0x3 << 61

VADDR_WIDTH = 39
PTE_BYTES = 8
LEVELS = 3
VPN_PART_BITS = 9
NAPOT_64K_LOW = 0b1000


def satp_value(mode: int, asid: int, root_ppn: int) -> int:
    return (mode << 60) | ((asid & 0xFFFF) << 44) | (root_ppn & PTE_PPN_MASK)


def satp_mode(satp: int) -> int:
    return (satp >> 60) & 0xF


def satp_asid(satp: int) -> int:
    return (satp >> 44) & 0xFFFF


def satp_ppn(satp: int) -> int:
    return satp & PTE_PPN_MASK


def pte_ppn(pte: int) -> int:
    return (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK


def make_pte(ppn: int, flags: int) -> int:
    return ((ppn & PTE_PPN_MASK) << PTE_PPN_SHIFT) | flags


def vpn_part(vaddr: int, level: int) -> int:
    return (vaddr >> (12 + VPN_PART_BITS * level)) & 0x1FF


@dataclass(frozen=True)
class Translation:
    """Outcome of one request. paddr is meaningful only when fault is FAULT_NONE."""
    paddr: int
    fault: int
    cause: Optional[int] = None
    size: Optional[int] = None       # PAGE_* of the leaf
    leaf_pte: Optional[int] = None
    level: Optional[int] = None      # level the walk stopped at
    is_global: bool = False          # OR of G along the path
    passthrough: bool = False
    structural: bool = False         # fault of orders 1 to 9, never cached

    @property
    def cacheable(self) -> bool:
        """True when a TLB may hold this outcome: a translation or a permission fault."""
        return not self.passthrough and not self.structural

    def response(self) -> Tuple[int, int]:
        """What a port returns: (paddr, fault), paddr zeroed on a fault."""
        return (self.paddr if self.fault == FAULT_NONE else 0, self.fault)

    def matches(self, paddr: int, fault: int) -> bool:
        if fault != self.fault:
            return False
        return fault != FAULT_NONE or paddr == self.paddr


def passthrough(vaddr: int) -> Translation:
    return Translation(paddr=vaddr & ((1 << VADDR_WIDTH) - 1), fault=FAULT_NONE,
                       passthrough=True)


def permitted(pte: int, access: int, priv: int, sum_bit: int, mxr: int) -> bool:
    """Leaf permission check, including the Svade rule for stores."""
    user_page = bool(pte & PTE_U)
    if access == ACCESS_EXECUTE:
        if not pte & PTE_X:
            return False
        return user_page if priv == PRIV_U else not user_page
    if priv == PRIV_U:
        if not user_page:
            return False
    elif user_page and not sum_bit:
        return False
    if access == ACCESS_WRITE:
        return bool(pte & PTE_W) and bool(pte & PTE_D)
    return bool(pte & PTE_R) or (bool(mxr) and bool(pte & PTE_X))


def translate(read_pte: Callable[[int], Tuple[int, bool]], satp: int, vaddr: int,
              access: int, priv: int, sum: int = 0, mxr: int = 0) -> Translation:
    """Translate one request.

    read_pte(paddr) returns (value, ok); ok False stands for an AXI error
    response on that PTE read. Priv M or a satp MODE other than Sv39 is a
    passthrough. Svade: A clear faults every access, D clear faults stores.
    """
    vaddr &= (1 << VADDR_WIDTH) - 1
    if priv == PRIV_M or satp_mode(satp) != SATP_MODE_SV39:
        return passthrough(vaddr)

    def page_fault(level, pte=None, size=None, is_global=False, structural=True):
        return Translation(paddr=0, fault=FAULT_PAGE, cause=_PAGE_CAUSE[access],
                           size=size, leaf_pte=pte, level=level, is_global=is_global,
                           structural=structural)

    table = satp_ppn(satp) << 12
    is_global = False
    level = LEVELS - 1
    while True:
        pte_addr = table + vpn_part(vaddr, level) * PTE_BYTES
        pte, ok = read_pte(pte_addr)
        if not ok:
            return Translation(paddr=0, fault=FAULT_ACCESS, cause=_ACCESS_CAUSE[access],
                               level=level, structural=True)

        # Reserved encodings of every PTE
        if not pte & PTE_V or (pte & PTE_W and not pte & PTE_R):
            return page_fault(level, pte)
        if pte & PTE_RESERVED_MASK or pte & PTE_PBMT_MASK:
            return page_fault(level, pte)
        is_global = is_global or bool(pte & PTE_G)

        # Pointer to the next level
        if not pte & (PTE_R | PTE_X):
            if pte & (PTE_N | PTE_D | PTE_A | PTE_U):
                return page_fault(level, pte)
            if level == 0:
                return page_fault(level, pte)
            level -= 1
            table = pte_ppn(pte) << 12
            continue
        break

    # Leaf
    ppn = pte_ppn(pte)
    if pte & PTE_N:
        if level != 0 or (ppn & 0xF) != NAPOT_64K_LOW:
            return page_fault(level, pte)
        size = PAGE_64K
    else:
        size = (PAGE_4K, PAGE_2M, PAGE_1G)[level]

    if level > 0 and ppn & ((1 << (VPN_PART_BITS * level)) - 1):
        return page_fault(level, pte, size, is_global)
    if not pte & PTE_A:
        return page_fault(level, pte, size, is_global)
    if not permitted(pte, access, priv, sum, mxr):
        return page_fault(level, pte, size, is_global, structural=False)

    offset_mask = PAGE_BYTES[size] - 1
    paddr = ((ppn << 12) & ~offset_mask) | (vaddr & offset_mask)
    return Translation(paddr=paddr, fault=FAULT_NONE, size=size, leaf_pte=pte,
                       level=level, is_global=is_global)


def pte_path(read_pte: Callable[[int], Tuple[int, bool]], satp: int, vaddr: int):
    """PTE addresses a walk of vaddr reads, root first, ignoring faults below a bad PTE."""
    path = []
    table = satp_ppn(satp) << 12
    for level in range(LEVELS - 1, -1, -1):
        pte_addr = table + vpn_part(vaddr, level) * PTE_BYTES
        path.append((level, pte_addr))
        pte, ok = read_pte(pte_addr)
        if not ok or not pte & PTE_V or pte & (PTE_R | PTE_X):
            break
        table = pte_ppn(pte) << 12
    return path
