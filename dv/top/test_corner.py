import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

CORNER_TESTS = [
    "FenceSatpLeafBeatTest",
    "FenceErrorBeatTest",
    "SuperpageEncodingTest",
    "GlobalPathAsidTest",
    "SuperpageSetsFenceTest",
    "QChannelLeafWaitTest",
]


@pytest.mark.parametrize("build, testcase", cases("corner_tests", CORNER_TESTS))
def test_corner(build, testcase):
    run_top(build, "corner_tests", testcase)
