import json
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import VERILATOR_SEED, run_top  # noqa: E402
from known_issues import KNOWN_FAILURES  # noqa: E402

ITEMS = json.loads((Path(__file__).resolve().parents[1] / "tests" / "cases" /
                    "soak.json").read_text())
BUILDS = ("small", "large")

# Verilator takes a seed from 1 to 2**31 - 1, and 0 would pick one from the clock.
VERILATOR_SEED_LIMIT = 2**31 - 1


def soak_cases():
    """One item per build, test and seed, each with its own Verilator seed.

    Known failures are keyed by seed as well.
    """
    parameters = []
    taken = {VERILATOR_SEED}
    for build in BUILDS:
        for test, items in ITEMS.items():
            for item in items:
                seed = item["seed"]
                verilator_seed = item["verilator_seed"][build]
                assert 0 < verilator_seed <= VERILATOR_SEED_LIMIT, \
                    f"{test} seed {seed}: Verilator seed {verilator_seed} out of range"
                assert verilator_seed not in taken, \
                    f"{test} seed {seed}: Verilator seed {verilator_seed} is already taken"
                taken.add(verilator_seed)
                reason = KNOWN_FAILURES.get(("soak_random", test, build, seed))
                marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
                parameters.append(pytest.param(build, test, seed, verilator_seed, marks=marks,
                                               id=f"{build}-{test}-{seed}"))
    return parameters


@pytest.mark.parametrize("build, testcase, seed, verilator_seed", soak_cases())
def test_soak(build, testcase, seed, verilator_seed):
    run_top(build, "top_tests", testcase, seed=seed, verilator_seed=verilator_seed)
