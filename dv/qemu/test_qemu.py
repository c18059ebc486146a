import sys
from pathlib import Path
from typing import List, Tuple

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from crosscheck import (FRAME, GCC, GENERATOR, GOOD, NM, PHYS_BASE, PHYS_SIZE,  # noqa: E402
                        RAM_END, RAM_SIZE, RUNNER_SOURCES, SEEDS, CrossCheck, Emulator,
                        Program, Tables, gcc, require_tools, runner_program, vaddr_of,
                        worker_name)

from bg_model import pagetable, sv39  # noqa: E402
from bg_model.sv39 import (ACCESS_EXECUTE, ACCESS_READ, ACCESS_WRITE, FAULT_NONE,  # noqa: E402
                           FAULT_PAGE, PRIV_S, PRIV_U, PTE_A, PTE_D, PTE_N, PTE_R, PTE_U)

QEMU = "qemu-system-riscv64"

# QEMU faults clear A/D bits as the block does. Svnapot is off, so the 64 KiB pages are
# left to Spike, and Svpbmt is off because the block faults every PBMT encoding but zero.
QEMU_CPU = "rv64,svadu=false,svade=true,svnapot=false,svpbmt=false"


class Qemu(Emulator):
    name = "QEMU"
    metric = "qemu"

    def build_program(self) -> Program:
        require_tools(QEMU, GCC, NM)
        self.build.mkdir(parents=True, exist_ok=True)
        elf = self.build / f"bg_runner_{worker_name()}.elf"
        gcc(["-o", str(elf), *map(str, RUNNER_SOURCES)])
        return runner_program(self, elf)

    def run(self, program: Program, memory: List[Tuple[Path, int]], table: Path,
            log: Path) -> List[str]:
        command = [QEMU, "-M", "virt", "-m", str(RAM_SIZE >> 20), "-cpu", QEMU_CPU, "-smp", "1",
                   "-bios", "none", "-kernel", str(program.elf), "-display", "none",
                   "-monitor", "none", "-serial", "stdio", "-nodefaults",
                   "-device", f"loader,file={table},addr={program.case_table:#x},force-raw=on"]
        for path, base in memory:
            command += ["-device", f"loader,file={path},addr={base:#x},force-raw=on"]
        return self.run_command(command, log)


class TestQemu(CrossCheck):
    emulator = Qemu()


# SVNAPOT, MODEL ONLY
def napot_expected(pte: int, vaddr: int) -> int:
    ppn = sv39.pte_ppn(pte)
    return ((ppn & ~0xF) << 12) | (vaddr & 0xFFFF)


@pytest.mark.parametrize("seed", SEEDS)
def test_svnapot_model_only(seed):
    image = pagetable.generate(seed, PHYS_BASE, PHYS_SIZE, **GENERATOR)
    problems = []
    checked = 0
    for target in image.targets():
        if target.kind == "64k":
            pte = image.words[target.pte_addr]
            user = bool(pte & PTE_U)
            access = ACCESS_READ if pte & PTE_R else ACCESS_EXECUTE
            priv = PRIV_U if user else PRIV_S
            for offset in (0, FRAME, 0xFFF8):
                vaddr = (target.vaddr & ~0xFFFF) | offset
                result = sv39.translate(image.read_pte, target.satp, vaddr, access, priv)
                expected = napot_expected(pte, vaddr)
                checked += 1
                if result.fault != FAULT_NONE or result.paddr != expected \
                        or result.size != sv39.PAGE_64K:
                    problems.append(f"seed {seed} 64k vaddr {vaddr:#x}: model {result}, "
                                    f"expected paddr {expected:#x}")
            result = sv39.translate(image.read_pte, target.satp, target.vaddr, access, priv)
            if result.paddr != target.paddr:
                problems.append(f"seed {seed} 64k vaddr {target.vaddr:#x}: model paddr "
                                f"{result.paddr:#x}, generator {target.paddr:#x}")
        elif target.kind in ("napot_2m", "napot_1g", "napot_bad_ppn", "nonleaf_n"):
            for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE):
                for priv in (PRIV_S, PRIV_U):
                    result = sv39.translate(image.read_pte, target.satp, target.vaddr, access,
                                            priv, 1, 1)
                    checked += 1
                    if result.fault != FAULT_PAGE:
                        problems.append(f"seed {seed} {target.kind} vaddr {target.vaddr:#x}: "
                                        f"model {result}, expected a page fault")
    print(f"METRIC svnapot_model_checks_seed_{seed} {checked}")
    assert checked, "no Svnapot target in the image"
    assert not problems, "\n".join(problems)


def test_svnapot_directed_model_only():
    tables = Tables()
    satp, root = tables.root(7)
    bottom = tables.pointer(tables.pointer(root, 1), 2)
    region = tables.take(16)
    flags = GOOD | PTE_N
    for sub in range(16):
        tables.leaf(bottom, 16 + sub, (region >> 12) | 0b1000, flags)
    read = lambda paddr: (tables.words.get(paddr & ~0x7, 0), True)  # noqa: E731
    for sub in range(16):
        vaddr = vaddr_of(1, 2, 16 + sub, 0x9A8)
        for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE):
            result = sv39.translate(read, satp, vaddr, access, PRIV_S)
            assert result.fault == FAULT_NONE, (hex(vaddr), result)
            assert result.paddr == region | (sub << 12) | 0x9A8, (hex(vaddr), hex(result.paddr))
            assert result.size == sv39.PAGE_64K
        assert sv39.translate(read, satp, vaddr, ACCESS_READ, PRIV_U).fault == FAULT_PAGE

    # Svade on a 64 KiB page
    for sub, clear in ((0, PTE_A), (1, PTE_D)):
        tables.leaf(bottom, 48 + sub * 16, (region >> 12) | 0b1000, flags & ~clear)
        vaddr = vaddr_of(1, 2, 48 + sub * 16)
        store = sv39.translate(read, satp, vaddr, ACCESS_WRITE, PRIV_S)
        load = sv39.translate(read, satp, vaddr, ACCESS_READ, PRIV_S)
        assert store.fault == FAULT_PAGE and store.cause == sv39.CAUSE_STORE_PAGE
        assert load.fault == (FAULT_PAGE if clear == PTE_A else FAULT_NONE)


def test_gigapage_inside_qemu_ram():
    """Every seed must reach at least one gigapage frame that QEMU can read."""
    for seed in SEEDS:
        image = pagetable.generate(seed, PHYS_BASE, PHYS_SIZE, **GENERATOR)
        backed = [t for t in image.mapped if t.kind == "1g" and t.paddr < RAM_END]
        assert backed, f"seed {seed}: every gigapage lies outside QEMU RAM"
