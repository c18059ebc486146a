import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

# BG_ASAP7 BUILDS
# LatencyTest needs every shared-TLB hit in three cycles, so a tiled RAM whose reads never reach
# the lookup fails it at the ports. RandomTrafficTest compares every translation with the
# reference model.
TESTS = [
    "LatencyTest",
    "RandomTrafficTest",
]


@pytest.mark.parametrize("build, testcase", cases("top_tests_asap7", TESTS))
def test_asap7(build, testcase):
    run_top(build, "top_tests", testcase, asap7=True)
