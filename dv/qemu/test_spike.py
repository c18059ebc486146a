import shutil
import sys
from pathlib import Path
from typing import List, Tuple

sys.path.insert(0, str(Path(__file__).resolve().parent))

from crosscheck import (GCC, NM, RAM_BASE, RAM_SIZE, RUNNER_SOURCES, CrossCheck,  # noqa: E402
                        Emulator, Program, gcc, require_tools, runner_program, worker_name)

# Spike comes from the PyPI package spike, which installs the simulator next to the Python
# that runs the tests. Without Svadu, Svnapot and Svpbmt in the ISA string Spike faults
# clear A/D bits, N and PBMT as the block does.
SPIKE_ISA = "rv64ima_zicsr"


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
