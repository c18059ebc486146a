import json
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_top  # noqa: E402
from known_issues import KNOWN_FAILURES  # noqa: E402

SEEDS = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "regression.json").read_text())
BUILDS = ("small", "large")


def regression_cases():
    """One item per build, random test and seed. Known failures are keyed by seed as well."""
    parameters = []
    for build in BUILDS:
        for test, seeds in SEEDS.items():
            for seed in seeds:
                reason = KNOWN_FAILURES.get(("regression_random", test, build, seed))
                marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
                parameters.append(pytest.param(build, test, seed, marks=marks,
                                               id=f"{build}-{test}-{seed}"))
    return parameters


@pytest.mark.parametrize("build, testcase, seed", regression_cases())
def test_regression(build, testcase, seed):
    run_top(build, "top_tests", testcase, seed=seed)
