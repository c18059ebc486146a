import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

MISS_TESTS = [
    "WalkEndLookupTest",
    "WaitingInstallTest",
    "SharedProcessTest",
    "ReadyHeldFenceTest",
    "MicroTlbReplacementTest",
    "SharedTlbFillTest",
]


@pytest.mark.parametrize("build, testcase", cases("miss_tests", MISS_TESTS))
def test_miss(build, testcase):
    run_top(build, "miss_tests", testcase)
