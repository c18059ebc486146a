import fcntl
import os
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[1]
TOP_DIR = ROOT / "dv" / "top"
MODEL_DIR = ROOT / "dv" / "model"
IOMMU_DIR = ROOT / "dv" / "iommu"
IOMMU_MODEL_DIR = IOMMU_DIR / "model"
L2_DIR = ROOT / "dv" / "l2"

# FILE LISTS
TOP_FILE_LISTS = ["rtl/bg_tlb.f", "rtl/bg_check.f"]
# The flow reads the RTL with BG_ASAP7 defined, which tiles the shared TLB's RAM from ASAP7
# fakeram macros and takes the library's clock gate for the walkers. The macro-model builds
# simulate that RTL with the macro models of rtl/asap7 and the clock-gate model of dv/gates.
ASAP7_SOURCES = sorted((ROOT / "rtl" / "asap7").glob("*.sv")) + \
    [ROOT / "dv" / "gates" / "bg_icg_model.sv"]
ASAP7_OPTIONS = ["+define+BG_ASAP7"]
IOMMU_FILE_LISTS = ["rtl/bg_iommu.f", "rtl/bg_iommu_check.f"]
IOMMU_TOP = "bg_iommu_top"
L2_FILE_LISTS = ["rtl/bg_l2.f", "rtl/bg_l2_check.f"]
L2_TOP = "bg_l2_top"

UNIT_SOURCES = {
    "stlb": [
        "rtl/bg_pkg.sv",
        "rtl/bg_lookup_if.sv",
        "rtl/bg_install_if.sv",
        "rtl/bg_inval_if.sv",
        "rtl/bg_rr_arbiter.sv",
        "rtl/bg_plru_logic.sv",
        "rtl/bg_sram_sp.sv",
        "rtl/bg_stlb.sv",
        "rtl/check/bg_stlb_checker.sv",
        "rtl/check/bg_stlb_bind.sv",
        "dv/unit/stlb/bg_stlb_tb.sv",
    ],
    "ptw": [
        "rtl/bg_pkg.sv",
        "rtl/bg_walk_if.sv",
        "rtl/bg_install_if.sv",
        "rtl/bg_inval_if.sv",
        "rtl/bg_axi_rd_if.sv",
        "rtl/bg_clock_gate.sv",
        "rtl/bg_ptw.sv",
        "rtl/bg_axi_rd.sv",
        "rtl/check/bg_ptw_checker.sv",
        "rtl/check/bg_axi_rd_checker.sv",
        "rtl/check/bg_ptw_bind.sv",
        "rtl/check/bg_axi_rd_bind.sv",
        "dv/unit/ptw/bg_ptw_tb.sv",
    ],
    "iommu_regs": [
        "rtl/bg_pkg.sv",
        "rtl/iommu/bg_iommu_pkg.sv",
        "rtl/iommu/bg_iommu_drain_if.sv",
        "rtl/iommu/bg_iommu_fault_if.sv",
        "rtl/iommu/bg_iommu_regs.sv",
        "rtl/iommu/bg_iommu_cmd.sv",
        "rtl/iommu/bg_iommu_faultq.sv",
        "rtl/iommu/check/bg_iommu_regs_checker.sv",
        "rtl/iommu/check/bg_iommu_regs_bind.sv",
        "rtl/iommu/check/bg_iommu_cmd_checker.sv",
        "rtl/iommu/check/bg_iommu_cmd_bind.sv",
        "rtl/iommu/check/bg_iommu_faultq_checker.sv",
        "rtl/iommu/check/bg_iommu_faultq_bind.sv",
        "dv/iommu/unit/regs/bg_iommu_regs_tb.sv",
    ],
    "iommu_wdata": [
        "rtl/bg_pkg.sv",
        "rtl/iommu/bg_iommu_pkg.sv",
        "rtl/iommu/bg_iommu_wout_if.sv",
        "rtl/iommu/bg_iommu_slice.sv",
        "rtl/iommu/bg_iommu_wdata.sv",
        "rtl/iommu/check/bg_iommu_slice_checker.sv",
        "rtl/iommu/check/bg_iommu_slice_bind.sv",
        "rtl/iommu/check/bg_iommu_wdata_checker.sv",
        "rtl/iommu/check/bg_iommu_wdata_bind.sv",
        "dv/iommu/unit/wdata/bg_iommu_wdata_tb.sv",
    ],
    "iommu_resp": [
        "rtl/bg_pkg.sv",
        "rtl/iommu/bg_iommu_pkg.sv",
        "rtl/iommu/bg_iommu_chan_if.sv",
        "rtl/iommu/bg_iommu_slice.sv",
        "rtl/iommu/bg_iommu_resp.sv",
        "rtl/iommu/check/bg_iommu_slice_checker.sv",
        "rtl/iommu/check/bg_iommu_slice_bind.sv",
        "rtl/iommu/check/bg_iommu_resp_checker.sv",
        "rtl/iommu/check/bg_iommu_resp_bind.sv",
        "dv/iommu/unit/resp/bg_iommu_resp_tb.sv",
    ],
    "l2_data": [
        "rtl/l2/bg_l2_pkg.sv",
        "rtl/l2/bg_l2_a_if.sv",
        "rtl/l2/bg_l2_c_if.sv",
        "rtl/l2/bg_l2_array_if.sv",
        "rtl/l2/bg_l2_buffer_if.sv",
        "rtl/l2/bg_l2_fill_if.sv",
        "rtl/bg_sram_sp.sv",
        "rtl/l2/bg_l2_data.sv",
        "rtl/l2/check/bg_l2_data_checker.sv",
        "rtl/l2/check/bg_l2_data_bind.sv",
        "dv/l2/unit/data/bg_l2_data_tb.sv",
    ],
    "l2_mem": [
        "rtl/l2/bg_l2_pkg.sv",
        "rtl/l2/bg_l2_buffer_if.sv",
        "rtl/l2/bg_l2_fill_if.sv",
        "rtl/l2/bg_l2_mem_if.sv",
        "rtl/l2/bg_l2_mem.sv",
        "rtl/l2/check/bg_l2_mem_checker.sv",
        "rtl/l2/check/bg_l2_mem_bind.sv",
        "dv/l2/unit/mem/bg_l2_mem_tb.sv",
    ],
    "l2_regs": [
        "rtl/l2/bg_l2_pkg.sv",
        "rtl/l2/bg_l2_regs.sv",
        "rtl/l2/check/bg_l2_regs_checker.sv",
        "rtl/l2/check/bg_l2_regs_bind.sv",
        "dv/l2/unit/regs/bg_l2_regs_tb.sv",
    ],
    "l2_pipe": [
        "rtl/l2/bg_l2_pkg.sv",
        "rtl/l2/bg_l2_a_if.sv",
        "rtl/l2/bg_l2_c_if.sv",
        "rtl/l2/bg_l2_d_if.sv",
        "rtl/l2/bg_l2_entry_if.sv",
        "rtl/l2/bg_l2_array_if.sv",
        "rtl/bg_sram_sp.sv",
        "rtl/bg_plru_logic.sv",
        "rtl/bg_rr_arbiter.sv",
        "rtl/l2/bg_l2_tags.sv",
        "rtl/l2/bg_l2_victim.sv",
        "rtl/l2/bg_l2_pipe.sv",
        "rtl/l2/check/bg_l2_pipe_checker.sv",
        "rtl/l2/check/bg_l2_pipe_bind.sv",
        "dv/l2/unit/pipe/bg_l2_pipe_tb.sv",
    ],
    "l2_client": [
        "rtl/l2/bg_l2_pkg.sv",
        "rtl/l2/bg_l2_a_if.sv",
        "rtl/l2/bg_l2_c_if.sv",
        "rtl/l2/bg_l2_b_if.sv",
        "rtl/l2/bg_l2_d_if.sv",
        "rtl/l2/bg_l2_array_if.sv",
        "rtl/l2/bg_l2_buffer_if.sv",
        "rtl/l2/bg_l2_fill_if.sv",
        "rtl/l2/bg_l2_client.sv",
        "rtl/l2/check/bg_l2_client_checker.sv",
        "rtl/l2/check/bg_l2_client_bind.sv",
        "dv/l2/unit/client/bg_l2_client_tb.sv",
    ],
    "l2_entry": [
        "rtl/l2/bg_l2_pkg.sv",
        "rtl/l2/bg_l2_c_if.sv",
        "rtl/l2/bg_l2_b_if.sv",
        "rtl/l2/bg_l2_d_if.sv",
        "rtl/l2/bg_l2_entry_if.sv",
        "rtl/l2/bg_l2_buffer_if.sv",
        "rtl/l2/bg_l2_fill_if.sv",
        "rtl/l2/bg_l2_mem_if.sv",
        "rtl/bg_rr_arbiter.sv",
        "rtl/l2/bg_l2_entry.sv",
        "rtl/l2/bg_l2_entry_table.sv",
        "rtl/l2/check/bg_l2_entry_checker.sv",
        "rtl/l2/check/bg_l2_entry_bind.sv",
        "dv/l2/unit/entry/bg_l2_entry_tb.sv",
    ],
}

BUILD_PARAMETERS = {
    "small": {"UTLB_ENTRIES": 4, "STLB_SETS": 32, "STLB_WAYS": 4, "WC_ENTRIES": 8,
              "NUM_WALKERS": 1},
    "large": {},
}

L2_PARAMETERS = {
    "build": {},
    "stress": {"SETS": 16, "WAYS": 4, "ENTRIES": 4},
}

# VERILATOR OPTIONS
BUILD_ARGS = ["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
              "-j", "2", "-CFLAGS", "-O1"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
PLUSARGS = ["+verilator+rand+reset+2"]
SEED = 1
VERILATOR_SEED = 7
COVERAGE_FILE = "coverage.dat"

# The runner hands its own sys.path to the simulator as PYTHONPATH.
for path in (TOP_DIR, MODEL_DIR, IOMMU_DIR, IOMMU_MODEL_DIR, L2_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# Other builds share the machine.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

_built = set()


def build_root():
    return Path(os.environ.get("BG_BUILD_DIR", ROOT / "build")).resolve()


def coverage_mode():
    """Coverage builds and runs are asked for by BG_COVERAGE=1."""
    return os.environ.get("BG_COVERAGE", "0") == "1"


def read_file_list(name):
    """Sources and options of a file list whose paths are relative to the repository root."""
    sources = []
    options = []
    lines = (ROOT / name).read_text().splitlines()
    words = iter(word for line in lines for word in line.split("//")[0].split())
    for word in words:
        if word == "-f":
            nested_sources, nested_options = read_file_list(next(words))
            sources += nested_sources
            options += nested_options
        elif word.startswith(("-", "+")):
            options.append(word)
        else:
            sources.append(ROOT / word)
    return sources, options


def build_model(toplevel, sources, build_dir, parameters=None, options=(), timescale=None,
                coverage=None):
    """Verilator build with the project's options, under a lock shared by every process."""
    build_dir = Path(build_dir)
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    if coverage is None:
        coverage = coverage_mode()
    arguments = list(options) + BUILD_ARGS + (COVERAGE_ARGS if coverage else [])
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        get_runner("verilator").build(
            sources=sources,
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            build_args=arguments,
            build_dir=build_dir,
            timescale=timescale,
            always=True,
        )
    return build_dir


def run(toplevel, build_dir, test_dir, test_module, testcases=None, seed=SEED,
        verilator_seed=VERILATOR_SEED, extra_env=None, coverage=None):
    """Run cocotb tests on a built model and return the results file."""
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    plusargs = PLUSARGS + [f"+verilator+seed+{verilator_seed}"]
    if coverage is None:
        coverage = coverage_mode()
    if coverage:
        (test_dir / COVERAGE_FILE).unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{test_dir / COVERAGE_FILE}")
    try:
        get_runner("verilator").test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcases,
            plusargs=plusargs,
            extra_env=extra_env or {},
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(results),
            seed=seed,
        )
    except SystemExit:
        pass
    return results


def check_results(results, name, expected=None, coverage=None):
    """Fail unless the run left results, every test in them passed and, for coverage, data."""
    results = Path(results)
    assert results.exists(), f"{name} left no results"
    cases = list(ElementTree.parse(results).iter("testcase"))
    assert cases, f"{name} ran no test"
    if expected is not None:
        assert len(cases) == expected, f"{name}: {len(cases)} results, {expected} expected"
    for case in cases:
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        assert failure is None, f"{name}: {case.get('name')} failed: {failure.get('message')}"
    if coverage is None:
        coverage = coverage_mode()
    if coverage:
        assert (results.parent / COVERAGE_FILE).exists(), f"{name} wrote no coverage data"


# TOP LEVEL
def top_name(build, asap7):
    """Folder name of a build of bg_tlb_top, with or without the ASAP7 macro models."""
    return f"top_{build}_asap7" if asap7 else f"top_{build}"


def top_coverage(asap7):
    """The macro-model builds compile other branches of the RAM wrapper and the clock gate than
    the builds that the coverage rows count, so they are built without coverage."""
    return coverage_mode() and not asap7


def build_top(build, asap7=False):
    """Build bg_tlb_top once per run, also across pytest-xdist workers and coverage jobs."""
    name = top_name(build, asap7)
    build_dir = build_root() / name
    run_id = os.environ.get("BG_RUN_ID",
                            os.environ.get("PYTEST_XDIST_TESTRUNUID", f"process-{os.getpid()}"))
    coverage = top_coverage(asap7)
    stamp_text = f"{run_id} coverage={int(coverage)}"
    if name in _built:
        return build_dir
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f"{name}.stamp.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = build_dir / "built_for"
        if not stamp.exists() or stamp.read_text() != stamp_text:
            sources = []
            options = []
            for file_list in TOP_FILE_LISTS:
                more_sources, more_options = read_file_list(file_list)
                sources += more_sources
                options += more_options
            if asap7:
                sources += ASAP7_SOURCES
                options += ASAP7_OPTIONS
            build_model("bg_tlb_top", sources, build_dir, BUILD_PARAMETERS[build], options,
                        coverage=coverage)
            stamp.write_text(stamp_text)
    _built.add(name)
    return build_dir


def run_top(build, test_module, testcase, seed=None, env=None, verilator_seed=VERILATOR_SEED,
            asap7=False):
    """Run one cocotb test on a build of bg_tlb_top and fail unless it ran and passed.

    A seed is handed to the test as BG_SEEDS and gets its own test folder. The Verilator seed
    sets the random initial state. With asap7 set, the build is the one with the ASAP7 macro
    models, and the test sees the sizes of the named build.
    """
    build_dir = build_top(build, asap7)
    folder = testcase if seed is None else f"{testcase}_seed{seed}"
    test_dir = build_root() / f"{top_name(build, asap7)}_runs" / folder
    extra_env = {"BG_BUILD": build}
    if seed is not None:
        extra_env["BG_SEEDS"] = str(seed)
    extra_env.update(env or {})
    (test_dir / "metrics.txt").unlink(missing_ok=True)
    results = run("bg_tlb_top", build_dir, test_dir, test_module, [testcase],
                  verilator_seed=verilator_seed, extra_env=extra_env,
                  coverage=top_coverage(asap7))
    label = f"{build} build with the ASAP7 macro models" if asap7 else f"{build} build"
    check_results(results, f"{folder} ({label})", expected=1, coverage=top_coverage(asap7))
    return test_dir


# IOMMU
def build_iommu():
    """Build bg_iommu_top once per run. The checker list joins the build once it exists."""
    build_dir = build_root() / "iommu"
    run_id = os.environ.get("BG_RUN_ID",
                            os.environ.get("PYTEST_XDIST_TESTRUNUID", f"process-{os.getpid()}"))
    stamp_text = f"{run_id} coverage={int(coverage_mode())}"
    if "iommu" in _built:
        return build_dir
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / "iommu.stamp.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = build_dir / "built_for"
        if not stamp.exists() or stamp.read_text() != stamp_text:
            sources = []
            options = []
            for file_list in IOMMU_FILE_LISTS:
                if not (ROOT / file_list).exists() and file_list != IOMMU_FILE_LISTS[0]:
                    continue
                more_sources, more_options = read_file_list(file_list)
                sources += more_sources
                options += more_options
            build_model(IOMMU_TOP, sources, build_dir, {}, options)
            stamp.write_text(stamp_text)
    _built.add("iommu")
    return build_dir


def run_iommu(test_module, testcase, seed=None, env=None, verilator_seed=VERILATOR_SEED):
    """Run one cocotb test on bg_iommu_top and fail unless it ran and passed."""
    build_dir = build_iommu()
    folder = testcase if seed is None else f"{testcase}_seed{seed}"
    test_dir = build_root() / "iommu_runs" / folder
    extra_env = {"BG_BUILD": "iommu"}
    if seed is not None:
        extra_env["BG_SEEDS"] = str(seed)
    extra_env.update(env or {})
    (test_dir / "metrics.txt").unlink(missing_ok=True)
    results = run(IOMMU_TOP, build_dir, test_dir, test_module, [testcase],
                  verilator_seed=verilator_seed, extra_env=extra_env)
    check_results(results, f"{folder} (iommu build)", expected=1)
    return test_dir


# L2
def build_l2(config):
    """Build bg_l2_top once per run and configuration, also across pytest-xdist workers."""
    build_dir = build_root() / f"l2_{config}"
    run_id = os.environ.get("BG_RUN_ID",
                            os.environ.get("PYTEST_XDIST_TESTRUNUID", f"process-{os.getpid()}"))
    stamp_text = f"{run_id} coverage={int(coverage_mode())}"
    key = f"l2_{config}"
    if key in _built:
        return build_dir
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f"l2_{config}.stamp.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = build_dir / "built_for"
        if not stamp.exists() or stamp.read_text() != stamp_text:
            sources = []
            options = []
            for file_list in L2_FILE_LISTS:
                more_sources, more_options = read_file_list(file_list)
                sources += more_sources
                options += more_options
            build_model(L2_TOP, sources, build_dir, L2_PARAMETERS[config], options)
            stamp.write_text(stamp_text)
    _built.add(key)
    return build_dir


def run_l2(config, test_module, testcase, seed=None, env=None, verilator_seed=VERILATOR_SEED):
    """Run one cocotb test on a configuration of bg_l2_top and fail unless it ran and passed."""
    build_dir = build_l2(config)
    folder = testcase if seed is None else f"{testcase}_seed{seed}"
    test_dir = build_root() / f"l2_{config}_runs" / folder
    extra_env = {"BG_BUILD": config}
    if seed is not None:
        extra_env["BG_SEEDS"] = str(seed)
    extra_env.update(env or {})
    (test_dir / "metrics.txt").unlink(missing_ok=True)
    results = run(L2_TOP, build_dir, test_dir, test_module, [testcase],
                  verilator_seed=verilator_seed, extra_env=extra_env)
    check_results(results, f"{folder} ({config} configuration)", expected=1)
    return test_dir


# UNIT TESTBENCHES
def run_unit(unit, config, test_module, module_dir, parameters, testcases=None,
             seed=SEED, verilator_seed=VERILATOR_SEED, env=None, timescale=None):
    """Build and run one unit testbench configuration and fail unless every test passed."""
    module_dir = str(module_dir)
    if module_dir not in sys.path:
        sys.path.insert(0, module_dir)
    toplevel = f"bg_{unit}_tb"
    build_dir = build_root() / unit / config
    sources = [ROOT / source for source in UNIT_SOURCES[unit]]
    build_model(toplevel, sources, build_dir, parameters, timescale=timescale)
    results = run(toplevel, build_dir, build_dir / "run", test_module, testcases, seed,
                  verilator_seed, env)
    check_results(results, f"{unit} {config}",
                  expected=len(testcases) if testcases else None)
    return build_dir / "run"
