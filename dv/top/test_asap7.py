import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

# Both builds as the flow reads them: BG_ASAP7 defined, the shared TLB's RAM tiled from the
# fakeram macro models, and the walkers clocked through the ICG model. LatencyTest fails at the
# ports when a shared-TLB hit takes other than three cycles, as it does when the tiles' read data
# never reaches the lookup. RandomTrafficTest compares every translation with the reference
# model. In both, the shared TLB's checker compares each RAM read with the writes before it.
TESTS = [
    "LatencyTest",
    "RandomTrafficTest",
]


@pytest.mark.parametrize("build, testcase", cases("top_tests", TESTS))
def test_asap7(build, testcase):
    run_top(build, "top_tests", testcase, asap7=True)
