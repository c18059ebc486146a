import sys
from pathlib import Path

UNIT_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(UNIT_DIR.parents[2]))
from bg_runner import run_unit  # noqa: E402


def test_resp():
    run_unit("iommu_resp", "default", "resp_tests", UNIT_DIR, {})
