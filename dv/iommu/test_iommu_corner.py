import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_iommu  # noqa: E402
from known_issues import cases  # noqa: E402


@pytest.mark.parametrize("build, testcase", cases("iommu_corner_tests", ["CornerCoverTest"],
                                                  builds=("iommu",)))
def test_corner(build, testcase):
    run_iommu("iommu_corner_tests", testcase)
