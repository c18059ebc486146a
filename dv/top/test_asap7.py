import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

# BG_ASAP7 BUILDS
# LatencyTest needs every shared-TLB hit in three cycles, so a tiled RAM whose reads never reach
# the lookup fails it at the ports. RandomTrafficTest compares every translation with the
# reference model. SharedTlbFillTest fills every way of every set and reads each one back as a
# hit, so a missing slice or a lost address bit of the tiles turns into walks at the ports.
TESTS = {
    "LatencyTest": "top_tests",
    "RandomTrafficTest": "top_tests",
    "SharedTlbFillTest": "miss_tests",
}


@pytest.mark.parametrize("build, testcase", cases("top_tests_asap7", list(TESTS)))
def test_asap7(build, testcase):
    run_top(build, TESTS[testcase], testcase, asap7=True)
