import argparse
import csv
import os
import subprocess
import sys
import time
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
REPORT_DIR = ROOT / "build" / "coverage"
DATA_DIR = ROOT / "build" / "cov"
RESULTS = REPORT_DIR / "results.xml"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.csv"
COVERAGE_FILE = "coverage.dat"
TARGET_PERCENT = 90.0

# The whole suite and the seeds of the random regression, which make test leaves out. pytest
# drops a file given beside a folder that holds it, so the regression file is collected by name.
DEFAULT_PATHS = ["dv"]
COLLECTED_FILES = "python_files=test_*.py regression_*.py"

# ROWS
# Each row names the RTL it counts and whether it is held to the target. The IOMMU's core row
# repeats the TLB block's units as the IOMMU runs them, for information only, because those
# units are held to the target in the TLB block's rows. The L2's row is for information until
# every L2 unit runs at its top level.
BUILDS = ("small", "large")
ROWS = {
    "small": ("rtl", True),
    "large": ("rtl", True),
    "merged": ("rtl", True),
    "iommu": ("rtl/iommu", True),
    "iommu core": ("rtl", False),
    "l2": ("rtl/l2", False),
}
EXCLUSION_ROWS = {"small": ("small", "all"), "large": ("large", "all"), "merged": ("all",),
                  "iommu": ("iommu",), "iommu core": ("iommu",),
                  "l2": ("l2",)}
COVER_PAGE = "v_user/bg_cover"
IOMMU_COVER = "u_iommu_cover"

# Unit configurations that share their sizes with a build. The 4 x 2 shared TLB only counts
# in the merged figures.
UNIT_ROWS = {
    "stlb/small": ("small", "merged"),
    "stlb/large": ("large", "merged"),
    "stlb/s4w2": ("merged",),
    "ptw/walkers_1": ("small", "merged"),
    "ptw/walkers_2": ("large", "merged"),
    "iommu_regs/default": ("iommu",),
    "iommu_wdata/default": ("iommu",),
    "iommu_resp/default": ("iommu",),
    "iommu_addr/ar": ("iommu",),
    "iommu_addr/aw": ("iommu",),
}
RUN_FOLDERS = {
    "top_small_runs": ("small", "merged"),
    "top_large_runs": ("large", "merged"),
    "iommu_runs": ("iommu", "iommu core"),
}


def rows_of(data_file):
    """The report rows that a coverage data file feeds, from the folder its run used."""
    parts = data_file.relative_to(DATA_DIR).parts
    if parts[0].startswith("l2_"):
        return ("l2",)
    if len(parts) == 3 and parts[0] in RUN_FOLDERS:
        return RUN_FOLDERS[parts[0]]
    if len(parts) == 4 and parts[2] == "run":
        return UNIT_ROWS.get(f"{parts[0]}/{parts[1]}")
    return None


# TEST RUN
def run_suite(jobs, paths, ignored):
    """The pytest suite in coverage builds. Returns pytest's exit status."""
    for stale in DATA_DIR.rglob(COVERAGE_FILE):
        stale.unlink()
    RESULTS.unlink(missing_ok=True)
    environment = dict(os.environ, BG_COVERAGE="1", BG_BUILD_DIR=str(DATA_DIR))
    command = [sys.executable, "-m", "pytest", "-n", str(jobs),
               "-o", f"cache_dir={REPORT_DIR / '.pytest_cache'}", "-o", COLLECTED_FILES,
               f"--junitxml={RESULTS}", *paths]
    command += [f"--ignore={path}" for path in ignored]
    print(" ".join(command[2:]), flush=True)
    return subprocess.run(command, cwd=ROOT, env=environment).returncode


def read_results(failures):
    """Counts of the JUnit file. A skipped test fails, a known failure is counted apart."""
    if not RESULTS.exists():
        failures.append(f"no test results in {RESULTS.relative_to(ROOT)}")
        return
    passed = failed = known = 0
    for case in ElementTree.parse(RESULTS).getroot().iter("testcase"):
        skipped = case.find("skipped")
        name = f"{case.get('classname')}::{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            failures.append(f"{name} failed")
        elif skipped is not None and skipped.get("type") == "pytest.xfail":
            known += 1
        elif skipped is not None:
            failed += 1
            failures.append(f"{name} skipped: {skipped.get('message', '')}")
        else:
            passed += 1
    if passed + failed + known == 0:
        failures.append("the test run recorded no results")
    print(f"tests: {passed} passed, {failed} failed, {known} known failures", flush=True)


# DATA
def verilator_coverage(*arguments):
    result = subprocess.run(["verilator_coverage", *map(str, arguments)], capture_output=True,
                            text=True)
    if result.returncode:
        raise SystemExit(f"coverage: verilator_coverage failed: {result.stderr.strip()}")


def read_points(path):
    """Coverage points of a Verilator data file as (fields, count)."""
    points = []
    lines = Path(path).read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise SystemExit(f"coverage: {path} is not a Verilator coverage file")
    for line in lines[1:]:
        if not line.startswith("C '") or line.count("'") != 2:
            raise SystemExit(f"coverage: cannot parse {path}: {line[:80]}")
        _, key, count = line.split("'")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append((fields, int(count)))
    return points


def read_info(path, folder):
    """Line and branch records of the RTL files directly in folder, from an lcov file."""
    records = {}
    current = None
    for line in Path(path).read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "SF":
            source = Path(value)
            if not source.is_absolute():
                source = ROOT / source
            relative = source.resolve().relative_to(ROOT)
            current = None
            if relative.parent == Path(folder) and relative.suffix == ".sv":
                current = records.setdefault(relative.as_posix(),
                                             {"lines": {}, "branches": {}})
        elif tag == "DA":
            number, count = value.split(",")[:2]
            if current is not None:
                lines = current["lines"]
                lines[int(number)] = lines.get(int(number), 0) + int(count)
        elif tag == "BRDA":
            number, block, branch, count = value.split(",")
            if current is not None:
                key = (int(number), block, branch)
                branches = current["branches"]
                branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
        elif tag in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH") or \
                line == "end_of_record":
            pass
        else:
            raise SystemExit(f"coverage: cannot parse {path}: {line[:80]}")
    return records


def read_exclusions():
    exclusions = []
    with open(EXCLUSIONS, newline="") as table:
        for row in csv.DictReader(table):
            file, lines, builds, reason = (row.get(column, "").strip() for column in
                                           ("file", "lines", "builds", "reason"))
            first, _, last = lines.partition("-")
            if not (ROOT / file).is_file() or not first.isdigit() or \
                    not (last or first).isdigit() or \
                    builds not in ("small", "large", "all", "iommu") or not reason:
                raise SystemExit(f"coverage: bad exclusion row {row}")
            exclusions.append((file, int(first), int(last or first), builds, reason))
    return exclusions


def summarize(records, exclusions, row):
    """Covered and total lines and branches per file, with the exclusions of this row."""
    def excluded(file, number):
        return any(file == entry[0] and entry[1] <= number <= entry[2] and
                   entry[3] in EXCLUSION_ROWS[row] for entry in exclusions)

    files = {}
    missed = []
    for file, kinds in sorted(records.items()):
        totals = files.setdefault(file, {"lines": [0, 0], "branches": [0, 0]})
        for number, count in sorted(kinds["lines"].items()):
            if not excluded(file, number):
                totals["lines"][0] += count > 0
                totals["lines"][1] += 1
                if not count:
                    missed.append(f"{file}:{number} line")
        for (number, block, branch), count in sorted(kinds["branches"].items()):
            if not excluded(file, number):
                totals["branches"][0] += count > 0
                totals["branches"][1] += 1
                if not count:
                    missed.append(f"{file}:{number} branch {block} {branch}")
    return files, missed


def percent(covered, total):
    return 100.0 * covered / total if total else 0.0


def merge(data, failures):
    """Merge each row's data, count it per RTL source point and read lines, branches and
    cover points back."""
    records = {}
    points = {}
    for row, paths in data.items():
        if not paths:
            failures.append(f"no coverage data for the {row} row")
            continue
        name = row.replace(" ", "_")
        raw = REPORT_DIR / f"{name}_raw.dat"
        merged = REPORT_DIR / f"{name}.dat"
        verilator_coverage("--write", raw, *paths)
        by_source(raw, REPORT_DIR / f"{name}_source.dat")
        verilator_coverage("--write", merged, REPORT_DIR / f"{name}_source.dat")
        verilator_coverage("--write-info", REPORT_DIR / f"{name}.info", merged)
        records[row] = read_info(REPORT_DIR / f"{name}.info", ROWS[row][0])
        if row != "iommu core":
            points[row] = read_cover_points(raw, row)
    for row in ("merged", "iommu"):
        if row in records:
            verilator_coverage("--annotate", REPORT_DIR / f"annotated_{row}",
                               REPORT_DIR / f"{row}.dat")
    return records, points


def read_cover_points(path, row):
    """Cover point counts by name and source line. The TLB block's come from the bg_cover
    page, the IOMMU's from every cp_ point in the hierarchy under u_iommu_cover."""
    found = {}
    for fields, count in read_points(path):
        name = fields.get("o", "")
        if row == "iommu":
            scopes = fields.get("h", "").split(".")
            wanted = fields.get("t") == "user" and IOMMU_COVER in scopes and \
                name.startswith("cp_")
        else:
            wanted = fields.get("page", "").startswith(COVER_PAGE)
        if wanted:
            total, _ = found.get(name, (0, 0))
            found[name] = (total + count, int(fields.get("l", 0)))
    return found


def by_source(source, target):
    """Rewrite a data file so that every point is named by its source position alone.

    Verilator names a page after the module and its parameters, and the testbenches
    instantiate the units under other tops. Without this, one RTL line would count once per
    parameter set and hierarchy, and the lcov export would report the copies as branches.
    """
    lines = ["# SystemC::Coverage-3"]
    for fields, count in read_points(source):
        module = fields.get("page", "").split("__")[0]
        fields["page"] = module
        fields["h"] = module.partition("/")[2]
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        lines.append(f"C '{key}' {count}")
    Path(target).write_text("\n".join(lines) + "\n")


# REPORT
def cell(covered, total):
    return f"{covered:>7}/{total:<8} {percent(covered, total):6.1f}%"


def finish(failures, exclusions, records, points, start):
    report = [f"{'RTL':<12} {'lines':>16} {'':>7} {'branches':>16} {'':>7}"]
    missed_lines = []
    units = []
    for row, (folder, gated) in ROWS.items():
        if row not in records:
            continue
        files, missed = summarize(records[row], exclusions, row)
        sums = {kind: [sum(totals[kind][index] for totals in files.values()) for index in (0, 1)]
                for kind in ("lines", "branches")}
        note = "" if gated else "  (not held to the target)"
        report.append(f"{row:<12} {cell(*sums['lines'])} {cell(*sums['branches'])}{note}")
        for kind in ("lines", "branches"):
            value = percent(*sums[kind])
            if gated and value < TARGET_PERCENT:
                failures.append(f"{row} {kind} {value:.1f}% is under {TARGET_PERCENT:.0f}%")
        missed_lines += [f"{row} {entry}" for entry in missed]
        if row == "iommu":
            for source in sorted((ROOT / folder).glob("*.sv")):
                totals = files.get(source.relative_to(ROOT).as_posix())
                units.append(f"{source.name:<22} " + (
                    f"{cell(*totals['lines'])} {cell(*totals['branches'])}" if totals
                    else "no line or branch points"))
    if units:
        report += ["", f"{'IOMMU unit':<22} {'lines':>16} {'':>7} {'branches':>16}"] + units

    # Cover points, each needed in every row that has it
    tlb = {row: points[row] for row in BUILDS + ("merged",) if row in points}
    if tlb:
        names = sorted(set().union(*tlb.values()),
                       key=lambda name: max(found.get(name, (0, 0))[1] for found in tlb.values()))
        if not names:
            failures.append("no bg_cover points in the TLB block's coverage data")
        report += ["", f"{'cover point':<34} {'small':>7} {'large':>7} {'merged':>7}"]
        for name in names:
            counts = [tlb.get(row, {}).get(name, (None, 0))[0] for row in BUILDS + ("merged",)]
            report.append(f"{name:<34} " + " ".join(
                f"{'-' if count is None else count:>7}" for count in counts))
            for row, count in zip(BUILDS, counts):
                if count == 0:
                    failures.append(f"cover point {name} missed in the {row} build")
            if counts[1] is None:
                failures.append(f"cover point {name} missing from the large build")
    if "iommu" in points:
        found = points["iommu"]
        if not found:
            failures.append(f"no cp_ cover points under {IOMMU_COVER} in the IOMMU's data")
        report += ["", f"{'IOMMU cover point':<34} {'count':>7}"]
        for name in sorted(found, key=lambda name: found[name][1]):
            count = found[name][0]
            report.append(f"{name:<34} {count:>7}{'' if count else '  missed'}")
            if not count:
                failures.append(f"IOMMU cover point {name} missed")

    report.append("")
    for file, first, last, builds, reason in exclusions:
        report.append(f"excluded {file} {first}-{last} ({builds}): {reason}")
    report.append("uncovered lines and branches are listed in build/coverage/missed.txt")
    report.append(f"run time {time.monotonic() - start:.0f} s")
    report += [f"  {failure}" for failure in failures]
    report.append("coverage: FAIL" if failures else "coverage: PASS")
    text = "\n".join(report) + "\n"
    REPORT_DIR.mkdir(parents=True, exist_ok=True)
    (REPORT_DIR / "report.txt").write_text(text)
    (REPORT_DIR / "missed.txt").write_text("\n".join(missed_lines) + "\n")
    print(text, end="")
    sys.exit(1 if failures else 0)


# MAIN
def main():
    parser = argparse.ArgumentParser(
        description="The test suite in coverage builds, with its line, branch and cover-point "
                    "report.")
    parser.add_argument("--jobs", default=str(os.cpu_count()),
                        help="pytest-xdist workers")
    parser.add_argument("--ignore", action="append", default=[],
                        help="a path that pytest leaves out, which fails the rows it feeds")
    parser.add_argument("paths", nargs="*", default=DEFAULT_PATHS)
    options = parser.parse_args()
    start = time.monotonic()

    REPORT_DIR.mkdir(parents=True, exist_ok=True)
    exclusions = read_exclusions()
    failures = []
    status = run_suite(options.jobs, options.paths, options.ignore)
    read_results(failures)
    if status not in (0, 1):
        failures.append(f"pytest stopped with status {status}")
    elif status == 1 and not failures:
        failures.append("pytest failed without recording a failing test")

    data = {row: [] for row in ROWS}
    for path in sorted(DATA_DIR.rglob(COVERAGE_FILE)):
        rows = rows_of(path)
        if rows is None:
            failures.append(f"coverage data of an unknown run: {path.relative_to(ROOT)}")
            continue
        for row in rows:
            data[row].append(path)

    records, points = merge(data, failures)
    finish(failures, exclusions, records, points, start)


if __name__ == "__main__":
    main()
