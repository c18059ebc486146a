import sys
from pathlib import Path

UNIT_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(UNIT_DIR.parents[2]))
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
