import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

RESET_TESTS = [
    "ResetHandshakeTest",
    "ResetRandomTest",
]


@pytest.mark.parametrize("build, testcase", cases("reset_tests", RESET_TESTS))
def test_reset(build, testcase):
    run_top(build, "reset_tests", testcase)
