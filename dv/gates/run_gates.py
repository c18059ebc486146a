import argparse
import re
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path
from xml.etree import ElementTree

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import bg_runner  # noqa: E402
from cocotb_tools.runner import Verilator  # noqa: E402

ROOT = bg_runner.ROOT
GATES_DIR = ROOT / "dv" / "gates"
MACRO_MODELS = sorted((ROOT / "rtl" / "asap7").glob("*.sv"))
ICG_MODEL = GATES_DIR / "bg_icg_model.sv"
LIBRARY_GROUPS = ("AO", "INVBUF", "OA", "SIMPLE", "SEQ")
THRESHOLD_FLAVOURS = {"R": "RVT", "L": "LVT", "SL": "SLVT"}
FLAVOUR = re.compile(r"_ASAP7_75t_([A-Z]+)$")

# Verilator builds of a flat netlist warn on every cell, and the netlist has no timescale.
NETLIST_BUILD_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style",
                      "--timescale", "1ns/1ps", "-CFLAGS", "-O1",
                      "--x-initial", "unique", "--x-assign", "unique"]
PORT = re.compile(r"^\s*(?:input|output)\s+(?:\[[0-9:]+\]\s*)?([A-Za-z_][A-Za-z0-9_]*)\s*;")
MODULE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(",
                      re.MULTILINE)
KEYWORDS = {"module", "else", "begin", "end", "assign", "always", "initial"}
RESET_CASES = {"high": [], "low": ["+qreq_low"]}


@dataclass(frozen=True)
class Block:
    top: str
    reset_bench: str
    test_module: str
    test: str


TLB = Block("bg_tlb_top", "bg_reset_x_tb", "top_tests", "LatencyTest")
BLOCKS = {"small": TLB, "large": TLB,
          "iommu": Block("bg_iommu_top", "bg_iommu_reset_x_tb", "dma_tests", "GateTest")}


class PortsOnlyVerilator(Verilator):
    """cocotb makes every signal public, and for a flat netlist the VPI tables then take far
    longer to compile than the test takes to run. The testbench touches top-level ports
    only, so a control file makes just those public."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [word for word in commands[0] if word != "--public-flat-rw"]
        return commands


def cell_types(netlist):
    """Module names the netlist instantiates but does not define."""
    text = netlist.read_text()
    return set(INSTANCE.findall(text)) - set(MODULE.findall(text)) - KEYWORDS


def defined_modules(files):
    modules = {}
    for path in files:
        for name in MODULE.findall(path.read_text(errors="replace")):
            modules.setdefault(name, path)
    return modules


def stdcell_libraries(flow_home, cells):
    """Slow-corner Liberty files of every cell group in each threshold flavour the netlist uses."""
    folder = flow_home / "platforms" / "asap7" / "lib" / "NLDM"
    flavours = {match.group(1) for match in map(FLAVOUR.search, cells) if match}
    unknown = flavours - THRESHOLD_FLAVOURS.keys()
    if unknown:
        raise SystemExit(f"cells of an unknown threshold flavour: {sorted(unknown)}")
    libraries = []
    for flavour in sorted(THRESHOLD_FLAVOURS[tag] for tag in flavours):
        for group in LIBRARY_GROUPS:
            found = sorted(folder.glob(f"asap7sc7p5t_{group}_{flavour}_SS_nldm_2*.lib*"))
            if len(found) != 1:
                raise SystemExit(f"{len(found)} Liberty files of the {group} {flavour} cells "
                                 f"in {folder}")
            libraries += found
    return libraries


def stdcell_models(flow_home, cells):
    """The flow's cell models and our own macro models that define the cells of the netlist.
    The platform ships Verilog for RVT cells only, so an LVT or SLVT cell stops the run here."""
    folder = flow_home / "platforms" / "asap7" / "verilog" / "stdcell"
    models = defined_modules(sorted(folder.glob("asap7sc7p5t_*.v")) + [folder / "empty.v"]
                             + MACRO_MODELS)
    missing = sorted(cells - models.keys())
    if missing:
        raise SystemExit(f"no simulation model in {folder} or rtl/asap7 for "
                         f"{len(missing)} cell types: {' '.join(missing)}")
    return sorted({models[cell] for cell in cells})


def flatten(netlist, flow_home, work, cells, top):
    """Map the cells to Yosys gates from their Liberty functions for Verilator. Cells without
    a function (clock gates) and physical-only cells (tap, filler) are left to Verilog models."""
    flat = work / "netlist_flat.v"
    libraries = " ".join(str(library) for library in stdcell_libraries(flow_home, cells))
    physical = flow_home / "platforms" / "asap7" / "verilog" / "stdcell" / "empty.v"
    script = (f"read_liberty -ignore_miss_func {libraries}; "
              f"read_verilog -noblackbox {physical}; "
              f"read_verilog {netlist}; hierarchy -top {top}; flatten; "
              f"write_verilog -noattr {flat}")
    log = work / "flatten.log"
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script])
    if result.returncode != 0 or not flat.exists():
        raise SystemExit(f"Yosys could not flatten {netlist}, see {log}")
    own_models = defined_modules([*MACRO_MODELS, ICG_MODEL])
    missing = sorted(cell_types(flat) - own_models.keys())
    if missing:
        raise SystemExit(f"{len(missing)} cell types have neither a Liberty function nor a "
                         f"model of our own: {' '.join(missing)}")
    return flat


def public_ports(flat, work, top):
    ports = [match.group(1) for match in map(PORT.match, flat.read_text().splitlines()) if match]
    if not ports:
        raise SystemExit(f"no ports found in {flat}")
    control = work / "public_ports.vlt"
    lines = [f'public_flat_rw -module "{top}" -var "{port}"' for port in ports]
    control.write_text("`verilator_config\n" + "\n".join(lines) + "\n")
    return control


def run_cocotb(block, sizes, flat, work, testcase, jobs):
    """One top-level test on the flat netlist, random initial state as in the RTL runs."""
    build_dir = work / "verilator"
    test_dir = work / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    runner = PortsOnlyVerilator()
    try:
        runner.build(
            sources=[public_ports(flat, work, block.top), flat, *MACRO_MODELS, ICG_MODEL],
            hdl_toplevel=block.top,
            build_args=[*NETLIST_BUILD_ARGS, "-j", str(jobs)],
            build_dir=build_dir,
            always=True,
        )
    except RuntimeError as error:
        return f"Verilator could not build the netlist: {error}"
    try:
        runner.test(
            test_module=block.test_module,
            hdl_toplevel=block.top,
            hdl_toplevel_lang="verilog",
            testcase=[testcase],
            plusargs=bg_runner.PLUSARGS,
            extra_env={"BG_BUILD": sizes, "BG_PORTS_ONLY": "1"},
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(results),
            seed=1,
        )
    except SystemExit:
        pass
    if not results.exists():
        return f"{testcase} left no results"
    cases = list(ElementTree.parse(results).iter("testcase"))
    if len(cases) != 1:
        return f"{len(cases)} results for {testcase}"
    failure = cases[0].find("failure")
    if failure is None:
        failure = cases[0].find("error")
    if failure is not None:
        return f"{testcase} failed: {failure.get('message')}"
    return None


def run_reset_from_x(block, netlist, flow_home, work, cells):
    """Icarus keeps every flop at X until reset, unlike Verilator. Each level of qreq_n at
    reset release gets its own run from X."""
    image = work / "reset_x.vvp"
    sources = [GATES_DIR / f"{block.reset_bench}.sv", netlist, *stdcell_models(flow_home, cells)]
    compile_log = work / "reset_x_compile.log"
    with open(compile_log, "w") as log:
        result = subprocess.run(["iverilog", "-g2012", "-s", block.reset_bench, "-o", str(image),
                                 *map(str, sources)], stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return [f"Icarus could not compile the netlist, see {compile_log}"]
    failures = []
    for level, plusargs in RESET_CASES.items():
        result = subprocess.run(["vvp", "-n", str(image), *plusargs], capture_output=True,
                                text=True)
        (work / f"reset_x_qreq_{level}.log").write_text(result.stdout + result.stderr)
        lines = [line for line in result.stdout.splitlines() if line.startswith("BG_GATES")]
        for line in lines:
            print(line)
        if result.returncode != 0 or "BG_GATES PASS" not in lines:
            failures.append(f"control outputs wrong or unknown after reset from X with "
                            f"qreq_n {level}")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Gate-level runs of a synthesized or routed build")
    parser.add_argument("build", choices=sorted(BLOCKS))
    parser.add_argument("--stage", choices=["synth", "routed"], default="synth")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--flow-home", type=Path, required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--test", help="top-level test, if not the block's own choice")
    parser.add_argument("--sizes", help="testbench build settings, if not those of the build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--check", choices=["all", "reset", "test"], default="all",
                        help="reset from X in Icarus, the top-level test, or both")
    args = parser.parse_args()
    block = BLOCKS[args.build]
    test = args.test or block.test

    if not args.netlist.is_file():
        step = "synth" if args.stage == "synth" else "pnr"
        raise SystemExit(f"no netlist at {args.netlist}, run make {step}-{args.build} first")
    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    netlist = args.netlist.resolve()
    flow_home = args.flow_home.resolve()
    cells = cell_types(netlist)
    label = f"{args.build} {args.stage}"
    print(f"BG_GATES {label}: {len(cells)} cell types in {netlist.name}")

    failures = []

    # RESET FROM X
    if args.check in ("all", "reset"):
        start = time.monotonic()
        reset_failures = run_reset_from_x(block, netlist, flow_home, work, cells)
        print(f"BG_GATES {label} reset from X: {'; '.join(reset_failures) or 'pass'} "
              f"({time.monotonic() - start:.0f} s)")
        failures += reset_failures
    else:
        print(f"BG_GATES {label} reset from X: not run (--check {args.check})")

    # TOP-LEVEL TEST
    if args.check in ("all", "test"):
        start = time.monotonic()
        flat = flatten(netlist, flow_home, work, cells, block.top)
        failure = run_cocotb(block, args.sizes or args.build, flat, work, test, args.jobs)
        print(f"BG_GATES {label} {test}: {failure or 'pass'} "
              f"({time.monotonic() - start:.0f} s)")
        if failure:
            failures.append(failure)
    else:
        print(f"BG_GATES {label} {test}: not run (--check {args.check})")

    if failures:
        raise SystemExit(f"gate-level runs of the {label} netlist failed")


if __name__ == "__main__":
    main()
