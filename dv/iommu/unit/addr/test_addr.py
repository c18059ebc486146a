import sys
from pathlib import Path

import pytest

UNIT_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(UNIT_DIR.parents[2]))
from bg_runner import ROOT, build_model, build_root, check_results, run  # noqa: E402

SOURCES = [
    "rtl/bg_pkg.sv",
    "rtl/iommu/bg_iommu_pkg.sv",
    "rtl/iommu/bg_iommu_chan_if.sv",
    "rtl/iommu/bg_iommu_wout_if.sv",
    "rtl/iommu/bg_iommu_drain_if.sv",
    "rtl/iommu/bg_iommu_fault_if.sv",
    "rtl/iommu/bg_iommu_addr.sv",
    "rtl/iommu/check/bg_iommu_addr_checker.sv",
    "rtl/iommu/check/bg_iommu_addr_bind.sv",
    "dv/iommu/unit/addr/bg_iommu_addr_tb.sv",
]

# write channel, device
CONFIGS = {
    "ar": (0, 0),
    "aw": (1, 1),
}


def run_addr(config):
    is_write, device = CONFIGS[config]
    if str(UNIT_DIR) not in sys.path:
        sys.path.insert(0, str(UNIT_DIR))
    build_dir = build_root() / "iommu_addr" / config
    build_model("bg_iommu_addr_tb", [ROOT / source for source in SOURCES], build_dir,
                {"IS_WRITE": is_write, "DEVICE": device})
    results = run("bg_iommu_addr_tb", build_dir, build_dir / "run", "addr_tests",
                  extra_env={"ADDR_IS_WRITE": str(is_write), "ADDR_DEVICE": str(device)})
    check_results(results, f"iommu_addr {config}")


@pytest.mark.parametrize("config", list(CONFIGS))
def test_addr(config):
    run_addr(config)
