import subprocess
import sys
from pathlib import Path

UNIT_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(UNIT_DIR.parents[2]))
sys.path.insert(0, str(UNIT_DIR))
import regs_model as model  # noqa: E402
from bg_runner import run_unit  # noqa: E402

TESTS = [
    "reset_values",
    "read_write",
    "context_shadow",
    "command_sequence",
    "command_drain_wait",
    "command_while_busy",
    "command_back_to_back",
    "fault_queue_fill_and_overflow",
    "fault_queue_four_in_one_cycle",
    "fault_queue_pop_with_arrivals",
    "interrupt",
    "closed_holds_access",
    "random_traffic",
    "reset_mid_traffic",
]


def test_iommu_regs():
    run_unit("iommu_regs", "default", "regs_tests", UNIT_DIR, {}, testcases=TESTS)


# The header's offsets and fields against the register map.
HEADER_VALUES = {
    "BG_IOMMU_STATUS": model.STATUS,
    "BG_IOMMU_IRQ_ENABLE": model.IRQ_ENABLE,
    "BG_IOMMU_IRQ_STATUS": model.IRQ_STATUS,
    "BG_IOMMU_CMD_VADDR_LO": model.CMD_VADDR_LO,
    "BG_IOMMU_CMD_VADDR_HI": model.CMD_VADDR_HI,
    "BG_IOMMU_CMD_PSCID": model.CMD_PSCID,
    "BG_IOMMU_CMD": model.CMD,
    "BG_IOMMU_FQ_STATUS": model.FQ_STATUS,
    "BG_IOMMU_FQ_HEAD_INFO": model.FQ_HEAD_INFO,
    "BG_IOMMU_FQ_HEAD_ADDR_LO": model.FQ_HEAD_ADDR_LO,
    "BG_IOMMU_FQ_HEAD_ADDR_HI": model.FQ_HEAD_ADDR_HI,
    "BG_IOMMU_FQ_POP": model.FQ_POP,
    "BG_IOMMU_DEV_MODE(1)": model.dev_register(1, model.DEV_MODE),
    "BG_IOMMU_DEV_CTX_LO(0)": model.dev_register(0, model.DEV_CTX_LO),
    "BG_IOMMU_DEV_CTX_HI(1)": model.dev_register(1, model.DEV_CTX_HI),
    "BG_IOMMU_STATUS_CMD_BUSY": 1 << 0,
    "BG_IOMMU_STATUS_CMD_ERROR": 1 << 1,
    "BG_IOMMU_STATUS_DEV_BUSY(1)": 1 << 3,
    "BG_IOMMU_IRQ_FQ_NOT_EMPTY": 1 << 0,
    "BG_IOMMU_IRQ_FQ_OVERFLOW": 1 << 1,
    "BG_IOMMU_IRQ_CMD_DONE": 1 << 2,
    "BG_IOMMU_CMD_USE_VADDR": 1 << 0,
    "BG_IOMMU_CMD_USE_PSCID": 1 << 1,
    "BG_IOMMU_FQ_OVERFLOW": 1 << 8,
    "BG_IOMMU_FQ_DEVICE": 1 << 16,
    "BG_IOMMU_FQ_WRITE": 1 << 17,
    "BG_IOMMU_FQ_ID_SHIFT": 24,
    "BG_IOMMU_MODE_OFF": model.MODE_OFF,
    "BG_IOMMU_MODE_BARE": model.MODE_BARE,
    "BG_IOMMU_MODE_SV39": model.MODE_SV39,
    "BG_IOMMU_DEV_PRIV_S": 1 << 4,
    "BG_IOMMU_DEV_SUM": 1 << 5,
    "BG_IOMMU_CTX_PSCID_SHIFT": 44,
    "BG_IOMMU_CAUSE_EXEC_ACCESS": 1,
    "BG_IOMMU_CAUSE_READ_ACCESS": 5,
    "BG_IOMMU_CAUSE_WRITE_ACCESS": 7,
    "BG_IOMMU_CAUSE_EXEC_PAGE": 12,
    "BG_IOMMU_CAUSE_READ_PAGE": 13,
    "BG_IOMMU_CAUSE_WRITE_PAGE": 15,
    "BG_IOMMU_CAUSE_DISALLOWED": 256,
    "BG_IOMMU_CAUSE_TYPE_DISALLOWED": 260,
}


def test_header(tmp_path):
    lines = [f'  printf("%llu\\n", (unsigned long long)({name}));' for name in HEADER_VALUES]
    source = tmp_path / "values.c"
    source.write_text('#include <stdio.h>\n#include "bg_iommu.h"\nint main(void) {\n' +
                      "\n".join(lines) + "\n  return 0;\n}\n")
    program = tmp_path / "values"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I",
                    str(UNIT_DIR.parents[3] / "include"), "-o", str(program), str(source)],
                   check=True)
    printed = subprocess.run([str(program)], check=True, capture_output=True,
                             text=True).stdout.split()
    assert len(printed) == len(HEADER_VALUES)
    for (name, expected), value in zip(HEADER_VALUES.items(), printed):
        assert int(value) == expected, f"{name} is {value}, the register map gives {expected}"
