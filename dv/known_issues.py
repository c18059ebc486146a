import pytest

# Top-level tests that fail on the design as it stands. Each stays in the suite and is listed
# with its reason in the known-issues table of the README. A test name of "*" marks every test
# of the module in that build. The runs on the BG_ASAP7 builds have the key top_tests_asap7.
MAINTENANCE = "the L2's maintenance unit is not built, so a flush all never completes"
Q_CHANNEL = ("the L2 answers a Q-Channel request two cycles after its ports close, not one, and "
             "the I/O port, which is not built, neither raises qactive nor takes a transfer")
IO_PORT = "the L2's I/O port is not built, so no I/O transfer is taken after reset"

KNOWN_FAILURES = {
    ("l2_control_tests", "RegisterMapTest", "build"): MAINTENANCE,
    ("l2_control_tests", "RegisterMapTest", "stress"): MAINTENANCE,
    ("l2_control_tests", "QChannelTest", "build"): Q_CHANNEL,
    ("l2_control_tests", "QChannelTest", "stress"): Q_CHANNEL,
    ("l2_control_tests", "ResetOpenTest", "build"): IO_PORT,
    ("l2_control_tests", "ResetOpenTest", "stress"): IO_PORT,
}


def cases(module, tests, builds=("small", "large")):
    """pytest parameters for every build and test, with known failures marked."""
    parameters = []
    for build in builds:
        for test in tests:
            reason = KNOWN_FAILURES.get((module, test, build)) or \
                KNOWN_FAILURES.get((module, "*", build))
            marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
            parameters.append(pytest.param(build, test, marks=marks, id=f"{build}-{test}"))
    return parameters
