import shutil
import sys
from pathlib import Path
from typing import List, Tuple

sys.path.insert(0, str(Path(__file__).resolve().parent))

from crosscheck import (CAUSE_ECALL, FRAME, GCC, NM, RAM_BASE, RAM_SIZE,  # noqa: E402
                        RUNNER_SOURCES, CrossCheck, Emulator, Program, Report, cross_check,
                        describe, finish, gcc, napot_scenario, require_tools, runner_program,
                        worker_name)

from bg_model.sv39 import (ACCESS_EXECUTE, ACCESS_READ, ACCESS_WRITE,  # noqa: E402
                           CAUSE_FETCH_PAGE, CAUSE_LOAD_PAGE, CAUSE_STORE_PAGE)

# Spike comes from the PyPI package spike, which installs the simulator next to the Python
# that runs the tests. Without Svadu and Svpbmt in the ISA string Spike faults clear A/D bits
# and PBMT as the block does, and with Svnapot it checks the 64 KiB pages.
SPIKE_ISA = "rv64ima_zicsr_svnapot"

PAGE_CAUSE = {ACCESS_READ: CAUSE_LOAD_PAGE, ACCESS_WRITE: CAUSE_STORE_PAGE,
              ACCESS_EXECUTE: CAUSE_FETCH_PAGE}
NAPOT_MAPPED = {"64k", "napot_d_clear", "64k_single_pte"}


def find_spike() -> str:
    found = shutil.which("spike", path=str(Path(sys.executable).parent)) or shutil.which("spike")
    if found is None:
        require_tools("spike")
    return found


class Spike(Emulator):
    name = "Spike"
    metric = "spike"

    def build_program(self) -> Program:
        self.spike = find_spike()
        require_tools(GCC, NM, "dtc")
        directory = self.build / worker_name()
        directory.mkdir(parents=True, exist_ok=True)
        objects = []
        for source in RUNNER_SOURCES:
            target = directory / f"{source.stem}.o"
            gcc(["-DBG_SPIKE", "-c", "-o", str(target), str(source)])
            objects.append(target)
        elf = directory / "bg_runner.elf"
        gcc(["-o", str(elf), *map(str, objects)])
        return runner_program(self, elf, objects)

    def run(self, program: Program, memory: List[Tuple[Path, int]], table: Path,
            log: Path) -> List[str]:
        # Spike loads nothing but the ELF, so every run links the case table and the memory
        # files into its own copy of the program, one section at a fixed address each.
        images = [(".bg_case_table", table, program.case_table)]
        images += [(f".bg_memory_{base:x}", path, base) for path, base in memory]
        source = table.with_suffix(".S")
        source.write_text("".join(f'  .section {section}, "aw"\n  .incbin "{path}"\n'
                                  for section, path, _ in images))
        elf = table.with_suffix(".elf")
        gcc(["-o", str(elf), *map(str, program.objects), str(source),
             *(f"-Wl,--section-start={section}={base:#x}" for section, _, base in images)])
        command = [self.spike, f"-m{RAM_BASE:#x}:{RAM_SIZE:#x}", f"--isa={SPIKE_ISA}",
                   "--priv=msu", str(elf)]
        return self.run_command(command, log)


class TestSpike(CrossCheck):
    emulator = Spike()
    napot = True

    def test_svnapot_hand_tables(self, program):
        """Spike must map both 4 KiB pages of a 64 KiB region to their own frames."""
        scenario, frames = napot_scenario()
        report = Report()
        cross_check(program, scenario, report)

        # Spike against the hand-placed frames
        wrong = []
        kinds = {access.vaddr: access.kind for access, _, _ in report.seen}
        reached = {vaddr: set() for vaddr in frames}
        for access, outcome, stored_at in report.seen:
            page = access.vaddr & ~(FRAME - 1)
            faults = access.kind not in NAPOT_MAPPED or (access.kind == "napot_d_clear"
                                                          and access.access == ACCESS_WRITE)
            if faults:
                if outcome.cause != PAGE_CAUSE[access.access]:
                    wrong.append(f"{describe(access, page)}: cause {outcome.cause}, "
                                 f"expected {PAGE_CAUSE[access.access]}")
                continue
            if outcome.cause != CAUSE_ECALL[access.priv]:
                continue
            if access.access == ACCESS_WRITE:
                frame = -1 if stored_at is None else stored_at & ~(FRAME - 1)
            else:
                frame = outcome.value << 12
            if frame != frames[page]:
                wrong.append(f"{describe(access, page)}: reached {frame:#x}, "
                             f"expected {frames[page]:#x}")
            reached[page].add(access.access)
        for page, accesses in reached.items():
            expected = {ACCESS_READ, ACCESS_EXECUTE}
            if kinds[page] != "napot_d_clear":
                expected.add(ACCESS_WRITE)
            if accesses != expected:
                wrong.append(f"page {page:#x}: translated {sorted(accesses)}, "
                             f"expected {sorted(expected)}")
        report.problems.extend(f"Spike against the hand tables: {line}" for line in wrong)
        finish(self.emulator, report, "napot", NAPOT_MAPPED)
