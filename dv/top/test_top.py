import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

TESTS = [
    "PassthroughTest",
    "FirstCycleAfterResetTest",
    "LatencyTest",
    "PteFaultTest",
    "SlverrTest",
    "SatpChangeTest",
    "LastBeatJoinTest",
    "HartLocalAsidTest",
    "AccessTypePortTest",
    "RandomTrafficTest",
    "ResetMidTrafficTest",
    "RefillRaceTest",
    "FenceDirectedTest",
    "FenceRandomTest",
]


@pytest.mark.parametrize("build, testcase", cases("top_tests", TESTS))
def test_top(build, testcase):
    run_top(build, "top_tests", testcase)
