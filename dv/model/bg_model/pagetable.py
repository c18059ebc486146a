import random
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence, Tuple, Union

from . import sv39
from .sv39 import (PTE_A, PTE_D, PTE_G, PTE_N, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X,
                   make_pte, satp_value)

FRAME = 1 << 12
GIGA = 1 << 30

MAPPED_KINDS = ("4k", "64k", "2m", "1g")

# Faulting encodings, each with the level of the PTE that decides it
FAULT_KINDS = (
    "v_clear_l2", "v_clear_l1", "v_clear_l0",
    "w_without_r",
    "reserved_leaf", "reserved_nonleaf",
    "pbmt_leaf", "pbmt_nonleaf",
    "nonleaf_level0",
    "nonleaf_n", "nonleaf_d", "nonleaf_a", "nonleaf_u", "nonleaf_a_l2",
    "napot_2m", "napot_1g", "napot_bad_ppn",
    "misaligned_2m", "misaligned_1g",
    "a_clear_4k", "a_clear_2m",
    "d_clear",
)

_LEAF_PERMS = (PTE_R, PTE_R | PTE_W, PTE_R | PTE_X, PTE_X, PTE_R | PTE_W | PTE_X)


@dataclass(frozen=True)
class Target:
    """One address of interest in one address space.

    kind is a MAPPED_KINDS or FAULT_KINDS name. stores_only is set when only a
    store faults (d_clear). paddr is the translation of vaddr when it maps.
    signature is the physical address of the signature word of the target
    4 KiB frame (its value is that frame's PPN), or None when the target lies
    outside [phys_base, phys_base + phys_size) and is not backed.
    """
    vaddr: int
    satp: int
    kind: str
    level: int
    pte_addr: int
    is_global: bool = False
    paddr: Optional[int] = None
    signature: Optional[int] = None
    stores_only: bool = False


@dataclass
class PageTableImage:
    """Generated memory image and what it maps.

    words maps the address of an 8-byte little-endian word to its value.
    satps holds one Sv39 satp per context (ASID and root), in context order.
    mapped and faulting list Targets; every faulting Target faults for every
    access unless stores_only.
    """
    seed: int
    phys_base: int
    phys_size: int
    words: Dict[int, int] = field(default_factory=dict)
    satps: List[int] = field(default_factory=list)
    mapped: List[Target] = field(default_factory=list)
    faulting: List[Target] = field(default_factory=list)
    table_frames: List[int] = field(default_factory=list)

    def read_pte(self, paddr: int) -> Tuple[int, bool]:
        return self.words.get(paddr & ~0x7, 0), True

    def targets(self, satp: Optional[int] = None) -> List[Target]:
        found = self.mapped + self.faulting
        return [t for t in found if satp is None or t.satp == satp]

    def to_bytes(self) -> List[Tuple[int, bytes]]:
        """Contiguous (address, bytes) runs, for loading a memory model."""
        runs = []
        for addr in sorted(self.words):
            data = self.words[addr].to_bytes(8, "little")
            if runs and runs[-1][0] + len(runs[-1][1]) == addr:
                runs[-1] = (runs[-1][0], runs[-1][1] + data)
            else:
                runs.append((addr, data))
        return runs


class _FrameAllocator:
    # Single frames grow up from the bottom and aligned regions down from the top,
    # so large pages never run out of aligned space.
    def __init__(self, rng: random.Random, phys_base: int, phys_size: int):
        if phys_base % FRAME or phys_size % FRAME or phys_size < (64 << 20):
            raise ValueError("phys_base and phys_size must be 4 KiB aligned, size >= 64 MiB")
        self.rng = rng
        self.base = phys_base
        self.frames = phys_size // FRAME
        self.low = 0
        self.high = phys_base + phys_size
        self.outside = ((phys_base + phys_size + GIGA - 1) // GIGA) * GIGA

    def take(self, count: int = 1) -> Optional[int]:
        """Physical address of `count` free frames aligned to their size."""
        if count == 1:
            addr = self.base + (self.low + self.rng.randrange(3)) * FRAME
            self.low = (addr - self.base) // FRAME + 1
        else:
            size = count * FRAME
            addr = (self.high - size) // size * size
            self.high = addr
        if addr < self.base or self.base + self.low * FRAME > self.high:
            return None
        return addr

    def take_giga(self) -> Tuple[int, bool]:
        addr = self.take(GIGA // FRAME) if self.frames >= GIGA // FRAME else None
        if addr is not None:
            return addr, True
        addr = self.outside
        self.outside += GIGA
        return addr, False


class _Builder:
    def __init__(self, seed, phys_base, phys_size):
        self.rng = random.Random(seed)
        self.alloc = _FrameAllocator(self.rng, phys_base, phys_size)
        self.image = PageTableImage(seed=seed, phys_base=phys_base, phys_size=phys_size)
        self.phys_end = phys_base + phys_size

    def new_table(self) -> int:
        addr = self.alloc.take()
        if addr is None:
            raise RuntimeError("physical region full")
        self.image.table_frames.append(addr)
        return addr

    def put(self, table: int, index: int, value: int) -> int:
        addr = table + index * sv39.PTE_BYTES
        self.image.words[addr] = value
        return addr

    def leaf_flags(self, user: bool, is_global: bool, store: bool = False) -> int:
        perm = PTE_R | PTE_W if store else self.rng.choice(_LEAF_PERMS)
        flags = PTE_V | perm | PTE_A | PTE_D
        if user:
            flags |= PTE_U
        if is_global:
            flags |= PTE_G
        return flags

    def backed(self, paddr: int) -> bool:
        return self.image.phys_base <= paddr < self.phys_end

    def sign(self, paddr: int) -> Optional[int]:
        frame = paddr & ~(FRAME - 1)
        if not self.backed(frame):
            return None
        self.image.words[frame] = frame >> 12
        return frame


def _free_index(rng: random.Random, used: set, span: int = 512, align: int = 1) -> int:
    starts = list(range(0, span, align))
    rng.shuffle(starts)
    for index in starts:
        if not any(i in used for i in range(index, index + align)):
            used.update(range(index, index + align))
            return index
    raise RuntimeError("page table full, ask for fewer pages")


def generate(seed: int, phys_base: int, phys_size: int,
             contexts: Union[int, Sequence[int]] = 3,
             pages_per_kind: int = 3,
             global_pages: int = 2,
             faults: bool = True) -> PageTableImage:
    """Build a random Sv39 page-table image with every PTE fault encoding.

    The Spike and QEMU cross-checks use this function too, so its arguments and the
    fields of PageTableImage and Target stay as they are.

    seed          fixes everything, so one seed always gives one image.
    phys_base     first byte of the physical region used for tables and targets
                  (4 KiB aligned).
    phys_size     size of that region (at least 64 MiB). Gigapage targets that do
                  not fit in it lie above it and are not backed.
    contexts      number of address spaces, or their ASIDs. ASIDs are 1, 2, ...
                  when a count is given. Each has its own root table.
    pages_per_kind  mapped pages of each size (4k, 64k, 2m, 1g) per context.
    global_pages  global pages of each size (4k, 2m, 1g), shared by every context
                  through G PTEs in a common subtree.
    faults        add one Target of every FAULT_KINDS encoding per context.

    The same VPN[2] slots are used by every context, so one vaddr usually maps
    differently in each address space. Every mapped target frame inside the
    physical region holds its signature word at offset 0.
    """
    builder = _Builder(seed, phys_base, phys_size)
    rng = builder.rng
    image = builder.image
    asids = list(range(1, contexts + 1)) if isinstance(contexts, int) else list(contexts)

    roots = [builder.new_table() for _ in asids]
    image.satps = [satp_value(sv39.SATP_MODE_SV39, asid, root >> 12)
                   for asid, root in zip(asids, roots)]
    used_l2 = set()

    # GLOBAL SUBTREE
    global_entries = []  # vaddr, kind, level, PTE address (root offset at level 2), paddr
    if global_pages:
        g_index = _free_index(rng, used_l2)
        g_l1 = builder.new_table()
        g_l0 = builder.new_table()
        used_l1 = set()
        for root in roots:
            builder.put(root, g_index, make_pte(g_l1 >> 12, PTE_V | PTE_G))
        builder.put(g_l1, _free_index(rng, used_l1), 0)
        l0_index = _free_index(rng, used_l1)
        builder.put(g_l1, l0_index, make_pte(g_l0 >> 12, PTE_V | PTE_G))
        used_l0 = set()
        for _ in range(global_pages):
            index = _free_index(rng, used_l0)
            frame = builder.alloc.take()
            pte_addr = builder.put(g_l0, index, make_pte(frame >> 12,
                                                        builder.leaf_flags(False, True)))
            vaddr = (g_index << 30) | (l0_index << 21) | (index << 12) | rng.randrange(FRAME)
            global_entries.append((vaddr, "4k", 0, pte_addr, frame | (vaddr & 0xFFF)))
        for _ in range(global_pages):
            index = _free_index(rng, used_l1)
            region = builder.alloc.take(512)
            pte_addr = builder.put(g_l1, index, make_pte(region >> 12,
                                                        builder.leaf_flags(False, True)))
            offset = rng.randrange(1 << 21) & ~0x7
            vaddr = (g_index << 30) | (index << 21) | offset
            global_entries.append((vaddr, "2m", 1, pte_addr, region | offset))
        for _ in range(global_pages):
            index = _free_index(rng, used_l2)
            region, _ = builder.alloc.take_giga()
            flags = builder.leaf_flags(False, True)
            for root in roots:
                pte_addr = builder.put(root, index, make_pte(region >> 12, flags))
            offset = rng.randrange(1 << 30) & ~0x7
            global_entries.append((index << 30 | offset, "1g", 2, index * 8, region | offset))

    # PER-CONTEXT SLOTS, SAME INDICES IN EVERY CONTEXT
    slot_indices = [_free_index(rng, used_l2) for _ in range(2)]
    giga_indices = [_free_index(rng, used_l2) for _ in range(pages_per_kind)]
    fault_indices = {kind: _free_index(rng, used_l2) for kind in
                     ("fault_tables", "v_clear_l2", "nonleaf_a_l2", "napot_1g",
                      "misaligned_1g", "reserved_nonleaf", "pbmt_nonleaf")}

    for satp, root in zip(image.satps, roots):
        user = rng.random() < 0.5

        def add(vaddr, kind, level, pte_addr, paddr=None, is_global=False, stores_only=False):
            target = Target(vaddr=vaddr, satp=satp, kind=kind, level=level, pte_addr=pte_addr,
                            is_global=is_global, paddr=paddr,
                            signature=builder.sign(paddr) if paddr is not None else None,
                            stores_only=stores_only)
            if kind in MAPPED_KINDS:
                image.mapped.append(target)
            else:
                image.faulting.append(target)

        for vaddr, kind, level, pte_addr, paddr in global_entries:
            if level == 2:
                pte_addr = root + pte_addr
            add(vaddr, kind, level, pte_addr, paddr, is_global=True)

        # Mapped 4K, 64K and 2M pages
        l1_tables = []
        for slot in slot_indices:
            l1 = builder.new_table()
            builder.put(root, slot, make_pte(l1 >> 12, PTE_V))
            l1_tables.append((slot, l1, set()))
        for _ in range(pages_per_kind):
            slot, l1, used_l1 = rng.choice(l1_tables)
            index = _free_index(rng, used_l1)
            region = builder.alloc.take(512)
            pte_addr = builder.put(l1, index, make_pte(region >> 12,
                                                      builder.leaf_flags(user, False)))
            offset = rng.randrange(1 << 21) & ~0x7
            add((slot << 30) | (index << 21) | offset, "2m", 1, pte_addr, region | offset)

        l0_tables = []
        for count in range(len(l1_tables) + pages_per_kind // 8):
            slot, l1, used_l1 = l1_tables[count % len(l1_tables)]
            index = _free_index(rng, used_l1)
            l0 = builder.new_table()
            builder.put(l1, index, make_pte(l0 >> 12, PTE_V))
            l0_tables.append(((slot << 30) | (index << 21), l0, set()))
        for _ in range(pages_per_kind):
            base, l0, used_l0 = rng.choice(l0_tables)
            index = _free_index(rng, used_l0)
            frame = builder.alloc.take()
            pte_addr = builder.put(l0, index, make_pte(frame >> 12,
                                                      builder.leaf_flags(user, False)))
            offset = rng.randrange(FRAME) & ~0x7
            add(base | (index << 12) | offset, "4k", 0, pte_addr, frame | offset)
        for _ in range(pages_per_kind):
            base, l0, used_l0 = rng.choice(l0_tables)
            index = _free_index(rng, used_l0, align=16)
            region = builder.alloc.take(16)
            ppn = (region >> 12) | sv39.NAPOT_64K_LOW
            flags = builder.leaf_flags(user, False) | PTE_N
            for sub in range(16):
                builder.put(l0, index + sub, make_pte(ppn, flags))
            sub = rng.randrange(16)
            offset = rng.randrange(FRAME) & ~0x7
            add(base | ((index + sub) << 12) | offset, "64k", 0, l0 + (index + sub) * 8,
                region | (sub << 12) | offset)

        # Mapped 1G pages
        for slot in giga_indices:
            region, _ = builder.alloc.take_giga()
            pte_addr = builder.put(root, slot, make_pte(region >> 12,
                                                        builder.leaf_flags(user, False)))
            offset = rng.randrange(1 << 30) & ~0x7
            add((slot << 30) | offset, "1g", 2, pte_addr, region | offset)

        if not faults:
            continue

        # FAULTING ENCODINGS
        fault_l1 = builder.new_table()
        fault_slot = fault_indices["fault_tables"]
        builder.put(root, fault_slot, make_pte(fault_l1 >> 12, PTE_V))
        used_l1 = set()
        fault_l0 = builder.new_table()
        l0_index = _free_index(rng, used_l1)
        builder.put(fault_l1, l0_index, make_pte(fault_l0 >> 12, PTE_V))
        used_l0 = set()
        l0_base = (fault_slot << 30) | (l0_index << 21)
        l1_base = fault_slot << 30

        def leaf4k(kind, flags, ppn_low=None, stores_only=False):
            index = _free_index(rng, used_l0, align=16 if ppn_low is not None else 1)
            frame = builder.alloc.take(16 if ppn_low is not None else 1)
            ppn = frame >> 12
            if ppn_low is not None:
                ppn |= ppn_low
            pte_addr = builder.put(fault_l0, index, make_pte(ppn, flags))
            offset = rng.randrange(FRAME) & ~0x7
            paddr = frame | offset if stores_only else None
            add(l0_base | (index << 12) | offset, kind, 0, pte_addr, paddr,
                stores_only=stores_only)

        def leaf2m(kind, flags, misaligned=False):
            index = _free_index(rng, used_l1)
            region = builder.alloc.take(512)
            ppn = (region >> 12) + (rng.randrange(1, 512) if misaligned else 0)
            pte_addr = builder.put(fault_l1, index, make_pte(ppn, flags))
            add(l1_base | (index << 21) | (rng.randrange(1 << 21) & ~0x7), kind, 1, pte_addr)

        def pointer_l1(kind, extra):
            # The subtree below is well formed, so only the reserved bit faults.
            index = _free_index(rng, used_l1)
            l0 = builder.new_table()
            pte_addr = builder.put(fault_l1, index, make_pte(l0 >> 12, PTE_V | extra))
            leaf_index = rng.randrange(512)
            frame = builder.alloc.take()
            builder.put(l0, leaf_index, make_pte(frame >> 12, good))
            add(l1_base | (index << 21) | (leaf_index << 12), kind, 1, pte_addr)

        def giga(kind, flags, misaligned=False):
            slot = fault_indices[kind]
            region, _ = builder.alloc.take_giga()
            ppn = (region >> 12) + (rng.randrange(1, 1 << 18) if misaligned else 0)
            pte_addr = builder.put(root, slot, make_pte(ppn, flags))
            add((slot << 30) | (rng.randrange(1 << 30) & ~0x7), kind, 2, pte_addr)

        def pointer_l2(kind, extra):
            slot = fault_indices[kind]
            l1 = builder.new_table()
            pte_addr = builder.put(root, slot, make_pte(l1 >> 12, PTE_V | extra))
            l0 = builder.new_table()
            index = rng.randrange(512)
            builder.put(l1, index, make_pte(l0 >> 12, PTE_V))
            leaf_index = rng.randrange(512)
            frame = builder.alloc.take()
            builder.put(l0, leaf_index, make_pte(frame >> 12, good))
            add((slot << 30) | (index << 21) | (leaf_index << 12), kind, 2, pte_addr)

        # Fault leaves allow every access, so only the encoding under test faults
        good = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | (PTE_U if user else 0)
        rwx_free = good & ~(PTE_R | PTE_W | PTE_X)

        # V clear at each level, other bits random
        add((fault_indices["v_clear_l2"] << 30) | (rng.randrange(1 << 30) & ~0x7),
            "v_clear_l2", 2, root + fault_indices["v_clear_l2"] * 8)
        index = _free_index(rng, used_l1)
        pte_addr = builder.put(fault_l1, index, rng.getrandbits(64) & ~PTE_V)
        add(l1_base | (index << 21), "v_clear_l1", 1, pte_addr)
        leaf4k("v_clear_l0", good & ~PTE_V)

        leaf4k("w_without_r", rwx_free | PTE_W | (PTE_X if rng.random() < 0.5 else 0))
        leaf4k("reserved_leaf", good | (1 << rng.randrange(54, 61)))
        leaf4k("pbmt_leaf", good | (rng.randrange(1, 4) << 61))
        pointer_l2("reserved_nonleaf", 1 << rng.randrange(54, 61))
        pointer_l2("pbmt_nonleaf", rng.randrange(1, 4) << 61)
        leaf4k("nonleaf_level0", PTE_V | (PTE_G if rng.random() < 0.5 else 0))
        pointer_l1("nonleaf_n", PTE_N)
        pointer_l1("nonleaf_d", PTE_D)
        pointer_l1("nonleaf_a", PTE_A)
        pointer_l1("nonleaf_u", PTE_U)
        pointer_l2("nonleaf_a_l2", PTE_A)
        leaf2m("napot_2m", good | PTE_N)
        giga("napot_1g", good | PTE_N)
        leaf4k("napot_bad_ppn", good | PTE_N, ppn_low=rng.choice(
            [low for low in range(16) if low != sv39.NAPOT_64K_LOW]))
        leaf2m("misaligned_2m", good, misaligned=True)
        giga("misaligned_1g", good, misaligned=True)
        leaf4k("a_clear_4k", good & ~PTE_A)
        leaf2m("a_clear_2m", good & ~PTE_A)
        leaf4k("d_clear", (good | PTE_R | PTE_W) & ~PTE_D, stores_only=True)

    return image
