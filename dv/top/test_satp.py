import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

SATP_TESTS = [
    "StaleSatpReplayTest",
    "AcceptanceHitTest",
    "SatpSameCycleTest",
    "SatpReturnTest",
    "CrossHartWalkCacheTest",
]


@pytest.mark.parametrize("build, testcase", cases("satp_tests", SATP_TESTS))
def test_satp(build, testcase):
    run_top(build, "satp_tests", testcase)
