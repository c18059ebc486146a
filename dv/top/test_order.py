import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import cases  # noqa: E402

ORDER_TESTS = [
    "ReplayBeforeDoneTest",
    "GlobalPreemptTest",
    "LookupRotationTest",
]


@pytest.mark.parametrize("build, testcase", cases("order_tests", ORDER_TESTS))
def test_order(build, testcase):
    run_top(build, "order_tests", testcase)
