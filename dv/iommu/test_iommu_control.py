import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bg_runner import run_iommu  # noqa: E402
from known_issues import cases  # noqa: E402

COMMAND_TESTS = [
    "CommandFormsTest",
    "CommandDrainTest",
    "CommandBusyTest",
    "RemapTest",
    "OrderingCounterexampleTest",
    "ContextReturnTest",
    "CrossDeviceWalkCacheTest",
]


@pytest.mark.parametrize("build, testcase", cases("command_tests", COMMAND_TESTS,
                                                  builds=("iommu",)))
def test_command(build, testcase):
    run_iommu("command_tests", testcase)


@pytest.mark.parametrize("build, testcase", cases("iommu_qchannel_tests", ["QChannelTest"],
                                                  builds=("iommu",)))
def test_qchannel(build, testcase):
    run_iommu("iommu_qchannel_tests", testcase)


@pytest.mark.parametrize("build, testcase", cases("iommu_reset_tests", ["ResetTest"],
                                                  builds=("iommu",)))
def test_reset(build, testcase):
    run_iommu("iommu_reset_tests", testcase)


@pytest.mark.parametrize("build, testcase", cases("iommu_activity_tests", ["IdleActivityTest"],
                                                  builds=("iommu",)))
def test_activity(build, testcase):
    run_iommu("iommu_activity_tests", testcase)


@pytest.mark.parametrize("build, testcase", cases("iommu_register_tests", ["RegisterMapTest"],
                                                  builds=("iommu",)))
def test_registers(build, testcase):
    run_iommu("iommu_register_tests", testcase)
