import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_iommu  # noqa: E402
from known_issues import cases  # noqa: E402

TESTS = [
    "StreamingTest",
    "LatencyTest",
    "MissTogetherTest",
    "WriteOrderTest",
    "FaultTest",
    "ContextChangeTest",
    "RandomTest",
    "GateTest",
]


@pytest.mark.parametrize("build, testcase", cases("dma_tests", TESTS, builds=("iommu",)))
def test_iommu(build, testcase):
    run_iommu("dma_tests", testcase)
