#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import hashlib
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
# Each block has its own table of 30 rows, drawn over its own units.
BLOCKS = {
    "tlb": {
        "table": ROOT / "dv" / "mutants" / "mutants.csv",
        "work": ROOT / "build" / "mutants",
        "units": "rtl/bg_*.sv",
        "builds": [("bg_tlb_top", "rtl/bg_small.f"), ("bg_tlb_top", "rtl/bg_large.f")],
        "seed": "bluegrass-tlb",
        "proofs": "equiv_",
    },
    "iommu": {
        "table": ROOT / "dv" / "mutants" / "iommu_mutants.csv",
        "work": ROOT / "build" / "mutants-iommu",
        "units": "rtl/iommu/bg_iommu_*.sv",
        "builds": [("bg_iommu_top", "rtl/bg_iommu.f")],
        "seed": "bluegrass-iommu",
        "proofs": "iommu_equiv_",
        # Outside CI every row also runs against the top-level tests, quick and broad ones
        # first, and the first failing test ends the row.
        "top_tests": [
            "dv/iommu/test_iommu_control.py::test_registers[iommu-RegisterMapTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-StreamingTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-FaultTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-WriteOrderTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-LatencyTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-MissTogetherTest]",
            "dv/iommu/test_iommu_control.py::test_command[iommu-CommandFormsTest]",
            "dv/iommu/test_iommu_control.py::test_command[iommu-CommandBusyTest]",
            "dv/iommu/test_iommu_control.py::test_command[iommu-CommandDrainTest]",
            "dv/iommu/test_iommu_control.py::test_command[iommu-OrderingCounterexampleTest]",
            "dv/iommu/test_iommu_control.py::test_qchannel[iommu-QChannelTest]",
            "dv/iommu/test_iommu_control.py::test_reset[iommu-ResetTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-ContextChangeTest]",
            "dv/iommu/test_iommu_control.py::test_command[iommu-RemapTest]",
            "dv/iommu/test_iommu.py::test_iommu[iommu-RandomTest]",
        ],
    },
}
BLOCK = BLOCKS["tlb"]
TABLE = BLOCK["table"]
WORK = BLOCK["work"]
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "status"]
TOP_COLUMNS = ["top_test", "top_status"]  # outcome against the top-level tests

# Interfaces, wiring and the RAM, clock-gate and synchronizer wrappers hold no unit logic.
SKIPPED_FILES = {
    "bg_tlb_top.sv",
    "bg_iommu_top.sv",
    "bg_iommu_pkg.sv",
    "bg_sram_sp.sv",
    "bg_sync.sv",
    "bg_clock_gate.sv",
}
RESET_TEST = re.compile(r"\bif\s*\(\s*!?\s*rst_n\s*\)")
SKIPPED_LINE = re.compile(
    r"^\s*(module|endmodule|import|package|endpackage|parameter|localparam|typedef|input|output"
    r"|logic|bit|int|genvar|function|endfunction|for|`|assert|assume|cover|bind)\b"
)
CONTROL_NAME = re.compile(
    r"(valid|ready|state|busy|hit|miss|stale|pend|done|accept|enable|grant|hold|closed|count"
    r"|empty|full|start|running|clear|epoch|idle|quiescent|deny|active|fire|sel|replay|match|write"
    r"|take|allow|fault|cover|need|want|_en\b)",
    re.IGNORECASE,
)
ASSIGNED_NAME = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)[^=<>!]*?(<=|=)(?!=)")

PLUS_ONE = r"\+(\s*)(1'b1|1'd1|1(?!['\w]))"
MINUS_ONE = r"(?<![-<>=])-(\s*)(1'b1|1'd1|1(?!['\w]))"

BUILD_TIMEOUT = 600
RESULT_PASSED = 0
RESULT_FAILED = 1


# FAULT OPERATORS
def _outside_brackets(text, index):
    return text.count("[", 0, index) == text.count("]", 0, index)


def _replace_nth(text, pattern, replacement, choice):
    # Widths and indices stay as they are, or most faults would only break the build.
    matches = [match for match in re.finditer(pattern, text) if _outside_brackets(text, match.start())]
    if not matches:
        return None
    match = matches[choice.randrange(len(matches))]
    return text[: match.start()] + match.expand(replacement) + text[match.end() :]


def _matching_close(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def invert_condition(text, choice):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = _matching_close(text, open_index)
    if close_index is None:
        return None
    condition = text[open_index + 1 : close_index]
    return text[: open_index + 1] + f"!({condition})" + text[close_index:]


def swap_ternary(text, choice):
    code = text.rstrip()
    question = None
    colon = None
    depth = 0
    for index, character in enumerate(code):
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
        elif character == "?" and question is None:
            question = (index, depth)
        elif character == ":" and question is not None and depth == question[1]:
            colon = index
            break
    if question is None or colon is None:
        return None
    end = len(code)
    depth = 0
    for index in range(colon + 1, len(code)):
        if code[index] in "([{":
            depth += 1
        elif code[index] in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif code[index] in ";," and depth == 0:
            end = index
            break
    true_arm = code[question[0] + 1 : colon]
    false_arm = code[colon + 1 : end]
    if not true_arm.strip() or not false_arm.strip():
        return None
    swapped = f" {false_arm.strip()} : {true_arm.strip()}"
    return code[: question[0] + 1] + swapped + code[end:] + text[len(code) :]


def swap_constant(text, choice):
    swaps = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    matches = list(re.finditer(r"1'b[01]\b|(?<![\w'])'[01]\b", text))
    if not matches:
        return None
    match = matches[choice.randrange(len(matches))]
    return text[: match.start()] + swaps[match.group(0)] + text[match.end() :]


OPERATORS = [
    ("eq_to_ne", lambda text, choice: _replace_nth(text, r"(?<![=!<>])==(?!=)", "!=", choice)),
    ("ne_to_eq", lambda text, choice: _replace_nth(text, r"!=(?!=)", "==", choice)),
    ("and_to_or", lambda text, choice: _replace_nth(text, r"&&", "||", choice)),
    ("or_to_and", lambda text, choice: _replace_nth(text, r"\|\|", "&&", choice)),
    ("invert_condition", invert_condition),
    ("drop_not", lambda text, choice: _replace_nth(text, r"!(?=[\w(])", "", choice)),
    ("constant_swap", swap_constant),
    ("plus_to_minus", lambda text, choice: _replace_nth(text, PLUS_ONE, r"-\1\2", choice)),
    ("minus_to_plus", lambda text, choice: _replace_nth(text, MINUS_ONE, r"+\1\2", choice)),
    ("swap_ternary", swap_ternary),
    (
        "drop_term",
        lambda text, choice: _replace_nth(
            text, r"\s*(&&|\|\|)\s*!?[A-Za-z_][\w.\[\]]*(?=\s*(\)|;|&&|\|\||$))", "", choice
        ),
    ),
]


# LINE SELECTION
def code_part(text):
    return text.split("//", 1)[0].rstrip()


def unit_files():
    return sorted(
        path
        for path in ROOT.glob(BLOCK["units"])
        if path.name not in SKIPPED_FILES and not path.name.endswith("_if.sv")
    )


def classify(code):
    if re.search(r"\b(if|case|while)\b|\?", code):
        return "control"
    assigned = ASSIGNED_NAME.match(code)
    if assigned and CONTROL_NAME.search(assigned.group(1)):
        return "control"
    return "data"


def candidates():
    rows = []
    for path in unit_files():
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = code_part(text)
            if not code.strip() or SKIPPED_LINE.match(code) or RESET_TEST.search(code):
                continue
            if any(operator(code, random.Random(0)) not in (None, code) for _, operator in OPERATORS):
                rows.append((path.relative_to(ROOT).as_posix(), number, classify(code), text))
    return rows


def random_source(seed, path):
    with path.open("wb") as stream:
        for counter in range(1 << 15):
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuffled(keys, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


# TABLE
def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as stream:
        return list(csv.DictReader(stream))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as stream:
        columns = COLUMNS + (TOP_COLUMNS if "top_tests" in BLOCK else [])
        writer = csv.DictWriter(stream, fieldnames=columns, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(count, seed):
    table = read_table()
    taken = {(row["file"], row["old"]) for row in table}
    pool = {f"{file}:{number}": (file, number, kind, text) for file, number, kind, text in candidates()}

    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random-source"
    random_source(seed, source)

    # The table stays half control, so a row that left is replaced by one of its own kind.
    control_total = (len(table) + count + 1) // 2
    control_taken = sum(1 for row in table if row["kind"] == "control")
    control_wanted = min(count, max(0, control_total - control_taken))
    wanted = {"control": control_wanted, "data": count - control_wanted}
    next_id = max((int(row["id"]) for row in table), default=0) + 1
    for kind, number_wanted in wanted.items():
        keys = [key for key, value in pool.items() if value[2] == kind]
        added = 0
        for key in shuffled(keys, source):
            if added == number_wanted:
                break
            file, number, _, text = pool[key]
            if (file, text) in taken:
                continue
            choice = random.Random(f"{seed}:{key}")
            code = code_part(text)
            usable = [(name, operator) for name, operator in OPERATORS
                      if operator(code, random.Random(0)) not in (None, code)]
            name, operator = usable[choice.randrange(len(usable))]
            mutated = operator(code, choice) + text[len(code) :]
            table.append({
                "id": str(next_id),
                "file": file,
                "line": str(number),
                "kind": kind,
                "operator": name,
                "old": text,
                "new": mutated,
                "test": "",
                "status": "drawn",
            })
            taken.add((file, text))
            next_id += 1
            added += 1
        if added < number_wanted:
            sys.exit(f"only {added} {kind} lines left to draw")
    write_table(table)
    print(f"{TABLE.relative_to(ROOT)} now holds {len(table)} mutants")


# RUNS
def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(
        ROOT,
        destination,
        ignore=shutil.ignore_patterns(".git", "build", "__pycache__", "sim_build", "*.pyc"),
    )


def builds(tree):
    # Verilator alone lets an elaboration-time $error through, so slang elaborates too.
    for top, file_list in BLOCK["builds"]:
        for command in (["verilator", "--lint-only", "-Wno-fatal", "--top-module", top,
                         "-f", file_list],
                        ["slang", "--quiet", "--top", top, "-f", file_list]):
            result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                                    timeout=BUILD_TIMEOUT)
            if result.returncode != 0:
                return False
    return True


def run_test(tree, tests, timeout, log):
    report = log.with_suffix(".xml")
    command = [sys.executable, "-m", "pytest", "-x", "-p", "no:cacheprovider",
               f"--junitxml={report}", *tests]
    with log.open("w") as stream:
        try:
            result = subprocess.run(command, cwd=tree, stdout=stream, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout"
    if result.returncode == RESULT_PASSED:
        return "passed"
    if result.returncode == RESULT_FAILED:
        return "failed"
    return f"error {result.returncode}"


def failed_test(tests, log):
    for case in ElementTree.parse(log.with_suffix(".xml")).iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            return next(test for test in tests if test.endswith(f"::{case.get('name')}"))
    return ""


def kill_cause(tree, log):
    """How a failed top-level run failed, or None for a failure that is no kill."""
    # The bound checkers stop Verilator, so cocotb sees only a simulation that ended early.
    text = log.read_text(errors="replace")
    assertion = re.search(r"Assertion failed in \w+\.([\w.\[\]]+)", text)
    if assertion:
        return f"assertion {assertion.group(1)}"

    for results in tree.glob("build/**/results.xml"):
        for failure in ElementTree.parse(results).iter("failure"):
            kind = failure.get("type")
            lines = failure.get("message", "").splitlines() or [""]
            if kind == "SimTimeoutError":
                return "watchdog: simulated-time limit of the test"
            if kind != "AssertionError":
                return None
            if re.search(r"\d+ errors, first ones:", lines[0]) and len(lines) > 1:
                first = lines[1].strip()
                watchdog = re.search(r"\b(not|no|still)\b.*\b(after|within) \d+ cycles", first)
                return ("watchdog: " if watchdog else "scoreboard: ") + first
            return f"test check: {lines[0]}"
    return None


def find_line(lines, number, old):
    # A line that moved since the draw is still found if its text is unique in the file.
    if number <= len(lines) and lines[number - 1] == old:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text == old]
    return matches[0] if len(matches) == 1 else None


def run_mutant(row, tests, timeout, keep, top):
    tree = WORK / row["id"]
    if not tests:
        return "no-test", ""
    test = ""
    copy_tree(tree)
    target = tree / row["file"]
    lines = target.read_text().split("\n")
    number = find_line(lines, int(row["line"]), row["old"])
    if number is None:
        status = "line-gone"
    else:
        lines[number - 1] = row["new"]
        target.write_text("\n".join(lines))
        if not builds(tree):
            status = "build-error"
        else:
            # Only a failing test kills. A wall-clock time-out is not a kill, but a
            # testbench watchdog that stops the run fails the test and does count.
            log = WORK / f"{row['id']}.log"
            outcome = run_test(tree, tests, timeout, log)
            status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
            if outcome == "failed" and top:
                test = failed_test(tests, log)
                cause = kill_cause(tree, log)
                status = f"killed by {cause}" if cause else "failed, not a kill"
    if not keep and status.startswith(("killed", "survived")):
        shutil.rmtree(tree)
    return status, test


def baseline(test_lists, timeout):
    tree = WORK / "base"
    copy_tree(tree)
    results = {}
    for index, tests in enumerate(sorted(test_lists)):
        results[tests] = run_test(tree, list(tests), timeout, WORK / f"base-{index}.log")
    return results


def run_rows(rows, timeout, jobs, keep, record, top=False):
    WORK.mkdir(parents=True, exist_ok=True)
    waived = [row for row in rows if row["status"].startswith("waived")]
    equivalent = [row for row in rows if row["status"].startswith("equivalent")]
    active = [row for row in rows if row not in waived and row not in equivalent]
    tests = {row["id"]: tuple(BLOCK["top_tests"]) if top else (row["test"],) if row["test"] else ()
             for row in rows}

    # Against the top-level tests the waived rows run too, to see whether a port shows them.
    if top:
        active, equivalent = rows, []

    clean = baseline({tests[row["id"]] for row in active if tests[row["id"]]}, timeout)
    results = {}
    failing = {}
    ready = []
    for row in active:
        if tests[row["id"]] and clean[tests[row["id"]]] != "passed":
            results[row["id"]] = f"base-{clean[tests[row['id']]]}"
        else:
            ready.append(row)

    # An equivalence claim is proved again on every run, beside the mutants, so a change of
    # the RTL cannot leave a live mutant marked equivalent.
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs + len(equivalent)) as pool:
        proofs = {pool.submit(prove, row, jobs): row["id"] for row in equivalent}
        futures = {pool.submit(run_mutant, row, list(tests[row["id"]]), timeout, keep, top):
                   row["id"] for row in ready}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]], failing[futures[future]] = future.result()
        proved = {proofs[future]: future.result() for future in proofs}

    with (WORK / ("results-top.csv" if top else "results.csv")).open("w", newline="") as stream:
        writer = csv.writer(stream, lineterminator="\n")
        writer.writerow(["id", "file", "line", "test", "result"])
        for row in rows:
            result = results.get(row["id"], row["status"])
            if row["id"] in proved:
                result = "equivalent" if proved[row["id"]] else "not proved"
            test = failing.get(row["id"], "") if top else row["test"]
            writer.writerow([row["id"], row["file"], row["line"], test, result])
            print(f"{row['id']:>4} {row['file']}:{row['line']} {test} {result}")

    if record:
        table = read_table()
        for row in table:
            if row["id"] in results and top:
                row["top_test"], row["top_status"] = failing.get(row["id"], ""), results[row["id"]]
            elif row["id"] in results:
                row["status"] = results[row["id"]]
        write_table(table)

    killed = {key for key, result in results.items() if result.startswith("killed")}
    waived_survivors = {row["id"] for row in waived if results.get(row["id"]) == "survived"}
    equal = sum(proved.values())
    print(f"{len(killed)} killed, {len(results) - len(killed)} not killed "
          f"({len(waived_survivors)} of them waived), {equal} proved equivalent, "
          f"{len(proved) - equal} not proved, {len(waived)} waived")
    return len(killed | waived_survivors) == len(results) and equal == len(proved)


def in_scope(row, scope):
    if scope == "top" and "top_tests" in BLOCK:
        return True
    top_level = row["test"].startswith(("dv/top/", "dv/iommu/test_"))
    return top_level if scope == "top" else not top_level


def prove(row, jobs):
    """Apply a mutant to a copy and run its eqy or sby proof against the unchanged RTL."""
    configs = [ROOT / "dv" / "mutants" / f"{BLOCK['proofs']}{row['id']}.{tool}"
               for tool in ("eqy", "sby")]
    found = [config for config in configs if config.exists()]
    if len(found) != 1:
        sys.exit(f"mutant {row['id']}: needs exactly one of "
                 f"{' or '.join(str(config.relative_to(ROOT)) for config in configs)}")
    config = found[0]
    tool = config.suffix[1:]
    tree = WORK / row["id"]
    copy_tree(tree)
    target = tree / row["file"]
    lines = target.read_text().split("\n")
    number = find_line(lines, int(row["line"]), row["old"])
    if number is None:
        sys.exit(f"mutant {row['id']}: line gone")
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))
    output = WORK / f"{row['id']}-{tool}"
    if tool == "eqy":
        command = ["eqy", "-j", str(jobs), "-f", str(config), "-d", str(output), "-f"]
    else:
        command = ["sby", "-f", "-d", str(output), str(config)]
    with (WORK / f"{row['id']}-{tool}.log").open("w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)

    # sby leaves a file named after its result, and anything but PASS is no proof.
    proved = result.returncode == 0 and (tool == "eqy" or (output / "PASS").exists())
    print(f"mutant {row['id']}: {'equivalent' if proved else 'not proved'}")
    return proved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="tlb")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw")
    draw_command.add_argument("--count", type=int, default=30)
    draw_command.add_argument("--seed")
    prove_command = commands.add_parser("prove")
    prove_command.add_argument("id")
    for name in ("run", "run-all"):
        command = commands.add_parser(name)
        if name == "run":
            command.add_argument("ids", nargs="+")
            command.add_argument("--top", action="store_true")
        else:
            # Rows caught by a unit testbench run in CI. Rows that need a top-level test run
            # outside it, because they take most of the time on a two-core machine.
            command.add_argument("--scope", choices=("unit", "top", "all"), default="all")
        command.add_argument("--timeout", type=int, default=1800)
        command.add_argument("--jobs", type=int, default=2)
        command.add_argument("--keep", action="store_true")
        command.add_argument("--record", action="store_true")
    arguments = parser.parse_args()

    global BLOCK, TABLE, WORK
    BLOCK = BLOCKS[arguments.block]
    TABLE = BLOCK["table"]
    WORK = BLOCK["work"]

    if arguments.command == "draw":
        draw(arguments.count, arguments.seed or BLOCK["seed"])
        return

    rows = read_table()
    if not rows:
        sys.exit(f"{TABLE.relative_to(ROOT)} holds no mutants")
    if arguments.command == "prove":
        chosen = [row for row in rows if row["id"] == arguments.id]
        if not chosen:
            sys.exit(f"unknown mutant id: {arguments.id}")
        if not prove(chosen[0], 4):
            sys.exit(1)
        return
    if arguments.command == "run":
        unknown = set(arguments.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"unknown mutant ids: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in arguments.ids]
    elif arguments.scope != "all":
        rows = [row for row in rows if in_scope(row, arguments.scope)]
    top = "top_tests" in BLOCK and (arguments.top if arguments.command == "run"
                                    else arguments.scope == "top")
    if not run_rows(rows, arguments.timeout, arguments.jobs, arguments.keep, arguments.record,
                    top):
        sys.exit(1)


if __name__ == "__main__":
    main()
