from typing import Dict, List, Optional

from bg_model import sv39
from bg_model.pagetable import FRAME, PageTableImage
from bg_model.sv39 import PTE_A, PTE_D, PTE_G, PTE_N, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X

LEVEL_OF_SIZE = {"4k": 0, "64k": 0, "2m": 1, "1g": 2}
BYTES_OF_SIZE = {"4k": 1 << 12, "64k": 1 << 16, "2m": 1 << 21, "1g": 1 << 30}

USER_RW = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D
USER_RX = PTE_V | PTE_R | PTE_X | PTE_U | PTE_A | PTE_D
SUPER_RW = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D


class TableBuilder:
    """Sv39 page tables with mappings placed by the test, one root per PSCID.

    Tables are taken one frame at a time from [table_base, table_base + table_size). A
    mapping of a vaddr creates the pointer PTEs above it. words holds every PTE written, so
    the image can be loaded into the memory model and into an ImageHistory.
    """

    def __init__(self, table_base: int, table_size: int):
        self.table_base = table_base
        self.table_end = table_base + table_size
        self.next_table = table_base
        self.words: Dict[int, int] = {}
        self.roots: Dict[int, int] = {}

    def new_table(self) -> int:
        if self.next_table + FRAME > self.table_end:
            raise RuntimeError("page-table region full")
        address = self.next_table
        self.next_table += FRAME
        return address

    def context(self, pscid: int, root: Optional[int] = None) -> int:
        """Context value (satp format) of a PSCID, with a new root unless one is given."""
        if pscid not in self.roots:
            self.roots[pscid] = root if root is not None else self.new_table()
        return sv39.satp_value(sv39.SATP_MODE_SV39, pscid, self.roots[pscid] >> 12)

    def pte_address(self, pscid: int, vaddr: int, level: int, create: bool = True) -> int:
        """Address of the PTE of vaddr at a level, adding pointer PTEs on the way down."""
        table = self.roots[pscid]
        for upper in range(sv39.LEVELS - 1, level, -1):
            address = table + sv39.vpn_part(vaddr, upper) * sv39.PTE_BYTES
            pte = self.words.get(address, 0)
            if not pte & PTE_V or pte & (PTE_R | PTE_X):
                if not create:
                    raise KeyError(f"no table below {address:#x}")
                child = self.new_table()
                pte = sv39.make_pte(child >> 12, PTE_V)
                self.words[address] = pte
            table = sv39.pte_ppn(pte) << 12
        return table + sv39.vpn_part(vaddr, level) * sv39.PTE_BYTES

    def map(self, pscid: int, vaddr: int, paddr: int, size: str = "4k",
            flags: int = USER_RW, is_global: bool = False) -> List[int]:
        """Map the page of vaddr to the page of paddr; returns the leaf PTE addresses."""
        span = BYTES_OF_SIZE[size]
        if vaddr % span or paddr % span:
            raise ValueError(f"{size} mapping of {vaddr:#x} to {paddr:#x} not aligned")
        flags |= PTE_G if is_global else 0
        if size == "64k":
            ppn = (paddr >> 12) | sv39.NAPOT_64K_LOW
            addresses = []
            for page in range(16):
                address = self.pte_address(pscid, vaddr + page * FRAME, 0)
                self.words[address] = sv39.make_pte(ppn, flags | PTE_N)
                addresses.append(address)
            return addresses
        address = self.pte_address(pscid, vaddr, LEVEL_OF_SIZE[size])
        self.words[address] = sv39.make_pte(paddr >> 12, flags)
        return [address]

    def map_range(self, pscid: int, vaddr: int, paddr: int, pages: int,
                  flags: int = USER_RW) -> List[int]:
        """Map consecutive 4 KiB pages."""
        leaves = []
        for page in range(pages):
            leaves += self.map(pscid, vaddr + page * FRAME, paddr + page * FRAME, "4k", flags)
        return leaves

    def image(self) -> PageTableImage:
        image = PageTableImage(seed=0, phys_base=self.table_base,
                               phys_size=self.table_end - self.table_base)
        image.words = dict(self.words)
        image.satps = [self.context(pscid) for pscid in self.roots]
        return image
