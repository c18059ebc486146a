import os
import shutil
import struct
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path
from typing import Dict, List, Optional, Sequence, Set, Tuple

import pytest

ROOT = Path(__file__).resolve().parents[2]
RUNNER_DIR = Path(__file__).resolve().parent
BUILD_ROOT = ROOT / "build"
sys.path.insert(0, str(ROOT / "dv" / "model"))

from bg_model import pagetable, sv39  # noqa: E402
from bg_model.sv39 import (ACCESS_EXECUTE, ACCESS_READ, ACCESS_WRITE,  # noqa: E402
                           FAULT_NONE, FAULT_PAGE, PRIV_M, PRIV_S, PRIV_U, PTE_A, PTE_D,
                           PTE_G, PTE_N, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X, make_pte,
                           satp_value)

# TOOLS
GCC = "riscv64-unknown-elf-gcc"
NM = "riscv64-unknown-elf-nm"
RUN_TIMEOUT = 120
WATCHDOG_TICKS = 1_000_000

# MEMORY MAP
RAM_BASE = 0x8000_0000
RAM_SIZE = 4 << 30
RAM_END = RAM_BASE + RAM_SIZE
PHYS_BASE = 0x8400_0000
PHYS_SIZE = 256 << 20
FRAME = 1 << 12
LOAD_GAP = 16 * FRAME

# FRAME LAYOUT
SIGNATURE_OFFSET = 0
STUB_OFFSET = 8
SLOT_OFFSET = 0x40
CASES_PER_RUN = (FRAME - SLOT_OFFSET) // 8

# CASE TABLE
TABLE_MAGIC = 0x3130554D45514742
FLAG_SUM = 1
FLAG_MXR = 2
TAG_MAGIC = 0x7A6B
CAUSE_ECALL = {PRIV_U: 8, PRIV_S: 9, PRIV_M: 11}
CAUSE_ACCESS_FAULT = {ACCESS_READ: sv39.CAUSE_LOAD_ACCESS, ACCESS_WRITE: sv39.CAUSE_STORE_ACCESS,
                      ACCESS_EXECUTE: sv39.CAUSE_FETCH_ACCESS}
INTERRUPT = 1 << 63

ACCESS_NAMES = {ACCESS_READ: "read", ACCESS_WRITE: "write", ACCESS_EXECUTE: "execute"}
PRIV_NAMES = {PRIV_U: "U", PRIV_S: "S", PRIV_M: "M"}

# Generator settings for emulator runs. The generator places gigapage targets
# above the region, and only the first few of them fall in emulator RAM.
SEEDS = (11, 12, 13)
GENERATOR = dict(contexts=2, pages_per_kind=2, global_pages=1)

# Kinds that every generator seed must put through the emulator, and kinds that
# must also reach a frame in emulator RAM at least once
REQUIRED_KINDS = set(pagetable.FAULT_KINDS) | {"4k", "2m", "1g"}
REQUIRED_TRANSLATED = {"4k", "2m", "1g", "d_clear"}
NAPOT_KINDS = {"64k"}
DIRECTED_TRANSLATED = {"permission", "d_clear", "rsw", "4k", "2m", "1g", "nonleaf_g",
                       "nonleaf_g_l2", "global_two_asids", "private_two_asids",
                       "passthrough_m", "passthrough_bare"}


@dataclass
class Access:
    satp: int
    vaddr: int
    access: int
    priv: int
    sum: int
    mxr: int
    kind: str


@dataclass
class Scenario:
    name: str
    words: Dict[int, int]
    table_frames: Set[int]
    accesses: List[Access]
    deny_frame: int = 0


@dataclass
class Outcome:
    cause: int
    tval: int
    value: int


@dataclass
class Program:
    emulator: "Emulator"
    elf: Path
    probe_load: int
    probe_store: int
    case_table: int
    objects: List[Path] = field(default_factory=list)


@dataclass
class Report:
    ran: int = 0
    kinds: Set[str] = field(default_factory=set)
    translated: Set[str] = field(default_factory=set)
    problems: List[str] = field(default_factory=list)
    seconds: float = 0.0
    seen: List[Tuple[Access, Outcome, Optional[int]]] = field(default_factory=list)


# HELPERS
def canonical(vaddr: int) -> int:
    vaddr &= (1 << sv39.VADDR_WIDTH) - 1
    if vaddr >> (sv39.VADDR_WIDTH - 1):
        vaddr |= ~((1 << sv39.VADDR_WIDTH) - 1) & ((1 << 64) - 1)
    return vaddr


def stub(ppn: int) -> Tuple[int, int]:
    """lui a0, addiw a0, ecall: puts the frame's PPN in a0 and traps."""
    low = ppn & 0xFFF
    if low >= 0x800:
        low -= 0x1000
    high = ((ppn - low) >> 12) & 0xFFFFF
    lui = (high << 12) | (10 << 7) | 0x37
    addiw = ((low & 0xFFF) << 20) | (10 << 15) | (10 << 7) | 0x1B
    ecall = 0x73
    return lui | (addiw << 32), ecall


def describe(access: Access, address: int) -> str:
    return (f"{access.kind} satp={access.satp:#x} addr={address:#x} "
            f"{ACCESS_NAMES[access.access]} priv={PRIV_NAMES[access.priv]} "
            f"sum={access.sum} mxr={access.mxr}")


def access_address(access: Access, slot: int) -> Tuple[int, int]:
    """Address used by the access and the base of its 4 KiB page."""
    page = access.vaddr & ~(FRAME - 1) & ((1 << sv39.VADDR_WIDTH) - 1)
    if access.access == ACCESS_EXECUTE:
        return page + STUB_OFFSET, page
    if access.access == ACCESS_WRITE:
        return page + SLOT_OFFSET + 8 * slot, page
    return page + SIGNATURE_OFFSET, page


def every_combination(satp: int, vaddr: int, kind: str) -> List[Access]:
    return [Access(satp, vaddr, access, priv, sum_bit, mxr, kind)
            for priv in (PRIV_S, PRIV_U)
            for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE)
            for sum_bit in (0, 1)
            for mxr in (0, 1)]


# BUILD
RUNNER_FLAGS = ["-march=rv64ima_zicsr", "-mabi=lp64", "-mcmodel=medany", "-O2", "-ffreestanding",
                "-nostdlib", "-nostartfiles", "-Wall", "-Wextra", "-Werror",
                "-Wl,--no-warn-rwx-segments", f"-I{ROOT / 'include'}",
                "-T", str(RUNNER_DIR / "bg_link.ld")]
RUNNER_SOURCES = [RUNNER_DIR / "bg_start.S", RUNNER_DIR / "bg_runner.c"]


def require_tools(*tools: str) -> None:
    missing = [tool for tool in tools if shutil.which(tool) is None]
    if missing:
        pytest.fail(f"tools missing: {', '.join(missing)}")


def gcc(arguments: List[str]) -> None:
    built = subprocess.run([GCC, *RUNNER_FLAGS, *arguments], capture_output=True, text=True)
    if built.returncode:
        pytest.fail(f"build failed:\n{built.stderr}")


def read_symbols(elf: Path) -> Dict[str, int]:
    listing = subprocess.run([NM, str(elf)], capture_output=True, text=True, check=True)
    symbols = {}
    for line in listing.stdout.splitlines():
        parts = line.split()
        if len(parts) == 3:
            symbols[parts[2]] = int(parts[0], 16)
    return symbols


def runner_program(emulator: "Emulator", elf: Path, objects: Sequence[Path] = ()) -> Program:
    symbols = read_symbols(elf)
    return Program(emulator=emulator, elf=elf, probe_load=symbols["bg_probe_load"],
                   probe_store=symbols["bg_probe_store"], case_table=symbols["bg_case_table"],
                   objects=list(objects))


def worker_name() -> str:
    """Each pytest-xdist worker builds its own copy, so no worker reads a half-written file."""
    return os.environ.get("PYTEST_XDIST_WORKER", "main")


# EMULATORS
class Emulator:
    """An ISA simulator that runs the case tables of bg_runner.c."""

    name = ""
    metric = ""

    @property
    def build(self) -> Path:
        return BUILD_ROOT / self.metric

    def build_program(self) -> Program:
        raise NotImplementedError

    def run(self, program: Program, memory: List[Tuple[Path, int]], table: Path,
            log: Path) -> List[str]:
        """Run one case table and return the lines the program printed."""
        raise NotImplementedError

    def run_command(self, command: List[str], log: Path) -> List[str]:
        try:
            done = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT)
        except subprocess.TimeoutExpired:
            pytest.fail(f"{self.name} timed out after {RUN_TIMEOUT} s")
        log.write_text(" ".join(command) + "\n" + done.stdout + done.stderr)
        lines = done.stdout.splitlines()
        if done.returncode or "E" not in lines:
            pytest.fail(f"{self.name} failed (exit {done.returncode}), see {log}:\n"
                        + "\n".join(lines[-5:]) + done.stderr)
        return lines


# PROBE MAPPINGS
def add_probe_mappings(words: Dict[int, int], accesses: List[Access]) -> Dict[int, Tuple[int, int]]:
    """Map the program gigapage into every root at two unused VPN[2] slots.

    The probes run in S or U mode under the satp of the case, so each root
    gets one gigapage with U clear and one with U set. The slots are chosen
    away from every root entry and every case address, so no case can reach
    them. Returns root -> (S slot, U slot).
    """
    roots = {sv39.satp_ppn(a.satp) << 12 for a in accesses
             if sv39.satp_mode(a.satp) == sv39.SATP_MODE_SV39}
    busy = {sv39.vpn_part(a.vaddr, 2) for a in accesses}
    for root in roots:
        busy |= {index for index in range(512) if words.get(root + 8 * index, 0)}
    free = [index for index in range(255, 0, -1) if index not in busy]
    if len(free) < 2:
        raise RuntimeError("no free root slots for the probe mappings")
    supervisor, user = free[0], free[1]
    flags = PTE_V | PTE_R | PTE_X | PTE_A
    for root in roots:
        words[root + 8 * supervisor] = make_pte(RAM_BASE >> 12, flags)
        words[root + 8 * user] = make_pte(RAM_BASE >> 12, flags | PTE_U)
    return {root: (supervisor, user) for root in roots}


# MEMORY FILES
def frame_words(frame: int) -> Dict[int, int]:
    first, second = stub(frame >> 12)
    return {frame + SIGNATURE_OFFSET: frame >> 12, frame + STUB_OFFSET: first,
            frame + STUB_OFFSET + 8: second}


def write_runs(words: Dict[int, int], directory: Path) -> List[Tuple[Path, int]]:
    """Raw files for the loader, one per run of nearby words."""
    files = []
    addresses = sorted(words)
    start = 0
    while start < len(addresses):
        end = start
        while end + 1 < len(addresses) and addresses[end + 1] - addresses[end] <= LOAD_GAP:
            end += 1
        base = addresses[start]
        data = bytearray(addresses[end] + 8 - base)
        for address in addresses[start:end + 1]:
            struct.pack_into("<Q", data, address - base, words[address])
        path = directory / f"memory_{base:x}.bin"
        path.write_bytes(data)
        files.append((path, base))
        start = end + 1
    return files


# PROGRAM OUTPUT
def read_output(lines: List[str]) -> Tuple[List[Outcome], List[Tuple[int, int]]]:
    outcomes, stores = [], []
    for line in lines:
        parts = line.split()
        if parts and parts[0] == "R":
            index, cause, tval, value = (int(p, 16) for p in parts[1:5])
            assert index == len(outcomes)
            outcomes.append(Outcome(cause, tval, value))
        elif parts and parts[0] == "S":
            stores.append((int(parts[1], 16), int(parts[2], 16)))
    return outcomes, stores


def case_table(cases: List[Tuple[int, ...]], windows: List[Tuple[int, int]],
               deny_frame: int) -> bytes:
    header = struct.pack("<8Q", TABLE_MAGIC, len(cases), len(windows), deny_frame,
                         WATCHDOG_TICKS, 0, 0, 0)
    body = b"".join(struct.pack("<8Q", *case) for case in cases)
    return header + body + b"".join(struct.pack("<2Q", *window) for window in windows)


# CROSS-CHECK
def cross_check(program: Program, scenario: Scenario, report: Report) -> None:
    """Run every access of the scenario on the emulator and in the model, and compare."""
    words = dict(scenario.words)
    probe_slots = add_probe_mappings(words, scenario.accesses)
    deny = scenario.deny_frame

    def read_pte(paddr):
        if deny and paddr & ~(FRAME - 1) == deny:
            return 0, False
        return words.get(paddr & ~0x7, 0), True

    # Every frame the model reaches gets a signature and a fetch stub. A frame
    # the emulator reaches instead holds zeros or table words, which shows up as
    # a disagreement.
    tables = set(scenario.table_frames)
    signed = set()
    predictions = []
    for number, access in enumerate(scenario.accesses):
        slot = number % CASES_PER_RUN
        address, _ = access_address(access, slot)
        result = sv39.translate(read_pte, access.satp, address, access.access, access.priv,
                                access.sum, access.mxr)
        predictions.append(result)
        if result.fault == FAULT_NONE:
            frame = result.paddr & ~(FRAME - 1)
            if PHYS_BASE <= frame < RAM_END and frame not in tables:
                signed.add(frame)
    for frame in signed:
        for address, value in frame_words(frame).items():
            words.setdefault(address, value)

    loadable = {a: v for a, v in words.items() if PHYS_BASE <= a < RAM_END}
    windows = []
    for frame in sorted(signed):
        if windows and windows[-1][0] + windows[-1][1] == frame:
            windows[-1] = (windows[-1][0], windows[-1][1] + FRAME)
        else:
            windows.append((frame, FRAME))

    emulator = program.emulator
    directory = emulator.build / scenario.name
    shutil.rmtree(directory, ignore_errors=True)
    directory.mkdir(parents=True)
    memory = write_runs(loadable, directory)

    for first in range(0, len(scenario.accesses), CASES_PER_RUN):
        batch = scenario.accesses[first:first + CASES_PER_RUN]
        rows = []
        for slot, access in enumerate(batch):
            address, page = access_address(access, slot)
            translated = (access.priv != PRIV_M
                          and sv39.satp_mode(access.satp) == sv39.SATP_MODE_SV39)
            if access.access == ACCESS_EXECUTE:
                entry = canonical(address)
            elif translated:
                supervisor, user = probe_slots[sv39.satp_ppn(access.satp) << 12]
                slot_index = user if access.priv == PRIV_U else supervisor
                base = program.probe_store if access.access == ACCESS_WRITE else program.probe_load
                entry = (slot_index << 30) | (base - RAM_BASE)
            else:
                entry = program.probe_store if access.access == ACCESS_WRITE else program.probe_load
            tag = (TAG_MAGIC << 48) | (first + slot)
            flags = (FLAG_SUM if access.sum else 0) | (FLAG_MXR if access.mxr else 0)
            rows.append((access.satp, entry, canonical(address), tag, canonical(page),
                         access.priv, flags, 0))
        table = directory / f"cases_{first // CASES_PER_RUN}.bin"
        table.write_bytes(case_table(rows, windows, deny))
        log = directory / f"{emulator.metric}_{first // CASES_PER_RUN}.log"
        started = time.monotonic()
        outcomes, stores = read_output(emulator.run(program, memory, table, log))
        report.seconds += time.monotonic() - started
        if len(outcomes) != len(batch):
            pytest.fail(f"{scenario.name}: {emulator.name} reported {len(outcomes)} of "
                        f"{len(batch)} cases")

        landed = {}
        for address, word in stores:
            if words.get(address) != word:
                landed[word & 0xFFFF_FFFF_FFFF] = address

        for slot, (access, outcome) in enumerate(zip(batch, outcomes)):
            number = first + slot
            result = predictions[number]
            address, _ = access_address(access, slot)
            stored_at = landed.pop(number, None)
            report.ran += 1
            report.kinds.add(access.kind)
            report.seen.append((access, outcome, stored_at))
            problem = compare(emulator, access, address, result, outcome, stored_at)
            if not problem and result.fault == FAULT_NONE and result.paddr < RAM_END:
                report.translated.add(access.kind)
            if problem:
                report.problems.append(f"{scenario.name} case {number}: "
                                       f"{describe(access, address)}: {problem}")
        for number, address in landed.items():
            report.problems.append(f"{scenario.name} case {number}: store tag found at "
                                   f"{address:#x} without a successful store")


def compare(emulator: Emulator, access: Access, address: int, result, outcome: Outcome,
            stored_at: Optional[int]) -> Optional[str]:
    seen = (f"{emulator.name} cause {outcome.cause} tval {outcome.tval:#x} "
            f"value {outcome.value:#x}")
    if outcome.cause & INTERRUPT:
        return f"{emulator.name} watchdog expired ({seen})"
    if result.fault == FAULT_NONE and result.paddr >= RAM_END:
        # The emulator has no memory there, so a correct translation ends in an access fault
        expected = CAUSE_ACCESS_FAULT[access.access]
        if outcome.cause != expected or outcome.tval != canonical(address):
            return f"model paddr {result.paddr:#x} (outside RAM, expect cause {expected}), {seen}"
        return None
    if result.fault == FAULT_NONE:
        expected = CAUSE_ECALL[access.priv]
        if outcome.cause != expected or outcome.value != result.paddr >> 12:
            return f"model paddr {result.paddr:#x}, {seen}"
        if access.access == ACCESS_WRITE and stored_at != result.paddr:
            where = "nowhere" if stored_at is None else f"{stored_at:#x}"
            return f"model paddr {result.paddr:#x}, store landed {where}"
        return None
    if outcome.cause != result.cause or outcome.tval != canonical(address):
        return f"model fault {result.fault} cause {result.cause}, {seen}"
    if stored_at is not None:
        return f"model fault {result.fault}, store landed at {stored_at:#x}"
    return None


def finish(emulator: Emulator, report: Report, name: str,
           translated: Set[str] = frozenset()) -> None:
    missing = set(translated) - report.translated
    if missing:
        report.problems.append(f"kinds never translated on {emulator.name}: {sorted(missing)}")
    print(f"METRIC {emulator.metric}_{name}_cases {report.ran}")
    print(f"METRIC {emulator.metric}_{name}_seconds {report.seconds:.2f}")
    if report.problems:
        shown = "\n".join(report.problems[:60])
        pytest.fail(f"{len(report.problems)} disagreements between {emulator.name} and the "
                    f"model:\n{shown}")


# DIRECTED PAGE TABLES
class Tables:
    """Hand-placed Sv39 tables in the physical region, one frame at a time."""

    def __init__(self):
        self.words: Dict[int, int] = {}
        self.table_frames: Set[int] = set()
        self.next = PHYS_BASE

    def take(self, frames: int = 1) -> int:
        size = frames * FRAME
        self.next = (self.next + size - 1) // size * size
        address = self.next
        self.next += size
        if self.next > PHYS_BASE + PHYS_SIZE:
            raise RuntimeError("directed tables overflow the region")
        return address

    def table(self) -> int:
        address = self.take()
        self.table_frames.add(address)
        return address

    def root(self, asid: int) -> Tuple[int, int]:
        root = self.table()
        return satp_value(sv39.SATP_MODE_SV39, asid, root >> 12), root

    def pointer(self, table: int, index: int, extra: int = 0, target: Optional[int] = None) -> int:
        target = self.table() if target is None else target
        self.words[table + 8 * index] = make_pte(target >> 12, PTE_V | extra)
        return target

    def leaf(self, table: int, index: int, ppn: int, flags: int) -> None:
        self.words[table + 8 * index] = make_pte(ppn, flags)


def vaddr_of(vpn2: int, vpn1: int = 0, vpn0: int = 0, offset: int = 0) -> int:
    return (vpn2 << 30) | (vpn1 << 21) | (vpn0 << 12) | offset


GOOD = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
PERMISSIONS = (PTE_R, PTE_R | PTE_W, PTE_X, PTE_R | PTE_X, PTE_R | PTE_W | PTE_X)


def directed_scenario() -> Scenario:
    tables = Tables()
    satp_one, root_one = tables.root(1)
    satp_two, root_two = tables.root(2)
    accesses: List[Access] = []

    def everything(satp, vaddr, kind):
        accesses.extend(every_combination(satp, vaddr, kind))

    # PERMISSIONS, U, SUM AND MXR
    level1 = tables.pointer(root_one, 1)
    level0 = tables.pointer(level1, 0)
    index = 0
    for user in (0, PTE_U):
        for permission in PERMISSIONS:
            tables.leaf(level0, index, tables.take() >> 12,
                        PTE_V | PTE_A | PTE_D | permission | user)
            everything(satp_one, vaddr_of(1, 0, index), "permission")
            index += 1

    # SVADE
    for user in (0, PTE_U):
        tables.leaf(level0, index, tables.take() >> 12, (GOOD & ~PTE_D) | user)
        everything(satp_one, vaddr_of(1, 0, index), "d_clear")
        index += 1
        tables.leaf(level0, index, tables.take() >> 12, (GOOD & ~PTE_A) | user)
        everything(satp_one, vaddr_of(1, 0, index), "a_clear_4k")
        index += 1
    tables.leaf(level0, index, tables.take() >> 12, PTE_V | PTE_X)
    everything(satp_one, vaddr_of(1, 0, index), "a_clear_4k")
    index += 1

    # IGNORED BITS
    tables.leaf(level0, index, tables.take() >> 12, GOOD | (3 << 8))
    everything(satp_one, vaddr_of(1, 0, index, 0x123), "rsw")
    index += 1
    tables.leaf(level0, index, tables.take() >> 12, GOOD | PTE_G)
    everything(satp_one, vaddr_of(1, 0, index), "4k")
    index += 1

    # LEVEL-0 ENCODINGS
    reserved_leaves = [
        ("v_clear_l0", GOOD & ~PTE_V, 0),
        ("w_without_r", PTE_V | PTE_W | PTE_A | PTE_D, 0),
        ("w_without_r", PTE_V | PTE_W | PTE_X | PTE_A | PTE_D, 0),
        ("reserved_leaf", GOOD | (1 << 54), 0),
        ("reserved_leaf", GOOD | (1 << 60), 0),
        ("pbmt_leaf", GOOD | (1 << 61), 0),
        ("pbmt_leaf", GOOD | (3 << 61), 0),
        ("nonleaf_level0", PTE_V, 0),
        ("nonleaf_level0", PTE_V | PTE_G, 0),
        ("napot_bad_ppn", GOOD | PTE_N, 0b0000),
        ("napot_bad_ppn", GOOD | PTE_N, 0b0100),
        ("napot_bad_ppn", GOOD | PTE_N, 0b1001),
        ("napot_bad_ppn", GOOD | PTE_N, 0b1100),
    ]
    for kind, flags, low in reserved_leaves:
        index = (index + 15) // 16 * 16 if flags & PTE_N else index
        tables.leaf(level0, index, (tables.take(16) >> 12) | low, flags)
        everything(satp_one, vaddr_of(1, 0, index), kind)
        index += 1

    # SUPERPAGES
    megapages = [
        ("2m", GOOD, 0),
        ("2m", GOOD | PTE_U, 0),
        ("misaligned_2m", GOOD, 1),
        ("misaligned_2m", GOOD, 0x100),
        ("a_clear_2m", GOOD & ~PTE_A, 0),
        ("napot_2m", GOOD | PTE_N, 0),
        ("napot_2m", GOOD | PTE_N, 0b1000),
    ]
    for number, (kind, flags, skew) in enumerate(megapages, start=1):
        tables.leaf(level1, number, (tables.take(512) >> 12) + skew, flags)
        everything(satp_one, vaddr_of(1, number, 0x45, 0x678), kind)

    gigapages = [
        (2, "1g", GOOD, 0xC000_0000),
        (3, "1g", PTE_V | PTE_R | PTE_A, 0x1_0000_0000),
        (4, "a_clear_1g", GOOD & ~PTE_A, 0x1_4000_0000),
        (5, "misaligned_1g", GOOD, 0xC000_0000 + (1 << 21)),
        (6, "misaligned_1g", GOOD, 0xC000_0000 + (1 << 12)),
        (7, "napot_1g", GOOD | PTE_N, 0xC000_0000),
        (8, "v_clear_l2", GOOD & ~PTE_V, 0xC000_0000),
    ]
    for slot, kind, flags, paddr in gigapages:
        tables.leaf(root_one, slot, paddr >> 12, flags)
        everything(satp_one, vaddr_of(slot, 0x155, 0x2AA, 0x10), kind)

    # NON-LEAF ENCODINGS AT LEVEL 2 AND LEVEL 1
    pointer_bits = [
        ("nonleaf_d", PTE_D), ("nonleaf_a", PTE_A), ("nonleaf_u", PTE_U),
        ("nonleaf_n", PTE_N), ("reserved_nonleaf", 1 << 57), ("pbmt_nonleaf", 1 << 62),
        ("nonleaf_g", PTE_G),
    ]
    level1_faults = tables.pointer(root_one, 9)
    for number, (kind, extra) in enumerate(pointer_bits):
        slot = 10 + number
        middle = tables.pointer(root_one, slot, extra)
        bottom = tables.pointer(middle, 3)
        tables.leaf(bottom, 4, tables.take() >> 12, GOOD)
        everything(satp_one, vaddr_of(slot, 3, 4), f"{kind}_l2")
        bottom = tables.pointer(level1_faults, number + 1, extra)
        tables.leaf(bottom, 5, tables.take() >> 12, GOOD)
        everything(satp_one, vaddr_of(9, number + 1, 5), kind)
    bottom = tables.pointer(level1_faults, 20)
    tables.words[bottom + 8 * 6] = make_pte(tables.take() >> 12, PTE_V | PTE_G)
    everything(satp_one, vaddr_of(9, 20, 6), "nonleaf_level0")
    tables.leaf(level1_faults, 21, tables.take() >> 12, (GOOD & ~PTE_V) | (1 << 55))
    everything(satp_one, vaddr_of(9, 21, 7), "v_clear_l1")

    # GLOBAL MAPPINGS UNDER TWO ASIDS
    shared_level1 = tables.table()
    for root in (root_one, root_two):
        tables.pointer(root, 30, PTE_G, target=shared_level1)
    shared_level0 = tables.pointer(shared_level1, 1)
    tables.leaf(shared_level0, 2, tables.take() >> 12, GOOD)
    tables.leaf(shared_level1, 3, tables.take(512) >> 12, GOOD | PTE_G)
    for satp in (satp_one, satp_two):
        everything(satp, vaddr_of(30, 1, 2), "global_two_asids")
        everything(satp, vaddr_of(30, 3, 9), "global_two_asids")

    # Same vaddr, private mapping in each address space
    for root in (root_one, root_two):
        bottom = tables.pointer(tables.pointer(root, 31), 0)
        tables.leaf(bottom, 0, tables.take() >> 12, GOOD | (PTE_G if root == root_one else 0))
    for satp in (satp_one, satp_two):
        everything(satp, vaddr_of(31), "private_two_asids")

    # PASSTHROUGH
    frame = tables.take()
    for access in (ACCESS_READ, ACCESS_WRITE, ACCESS_EXECUTE):
        accesses.append(Access(satp_one, frame, access, PRIV_M, 0, 0, "passthrough_m"))
        for priv in (PRIV_S, PRIV_U):
            accesses.append(Access(0, frame, access, priv, 0, 0, "passthrough_bare"))

    return Scenario("directed", tables.words, tables.table_frames, accesses)


def denied_scenario(level: int) -> Scenario:
    """A table frame below the root that the PMP closes to page-table walks."""
    tables = Tables()
    satp, root = tables.root(5)
    middle = tables.pointer(root, 1)
    bottom = tables.pointer(middle, 2)
    tables.leaf(bottom, 3, tables.take() >> 12, GOOD)
    tables.leaf(middle, 4, tables.take(512) >> 12, GOOD)
    accesses = (every_combination(satp, vaddr_of(1, 2, 3), f"pte_read_denied_l{level}")
                + every_combination(satp, vaddr_of(1, 4, 7), f"pte_read_denied_l{level}"))
    deny = middle if level == 1 else bottom
    return Scenario(f"denied_l{level}", tables.words, tables.table_frames, accesses, deny)


def napot_scenario() -> Tuple[Scenario, Dict[int, int]]:
    """64 KiB pages and reserved N encodings, with the frame each mapped 4 KiB page must reach."""
    tables = Tables()
    satp, root = tables.root(9)
    level1 = tables.pointer(root, 1)
    level0 = tables.pointer(level1, 2)
    accesses: List[Access] = []
    frames: Dict[int, int] = {}

    def region(start: int, flags: int, pages: Sequence[int], kind: str,
               filled: bool = True) -> None:
        base = tables.take(16)
        for sub in range(16) if filled else pages:
            tables.leaf(level0, start + sub, (base >> 12) | sv39.NAPOT_64K_LOW, flags)
        for sub in pages:
            vaddr = vaddr_of(1, 2, start + sub)
            accesses.extend(every_combination(satp, vaddr, kind))
            if flags & PTE_A:
                frames[vaddr] = base + sub * FRAME

    # 64 KIB PAGES
    region(0, GOOD | PTE_N, (3, 12), "64k")
    region(16, GOOD | PTE_N | PTE_U, (0, 15), "64k")
    region(32, (GOOD & ~PTE_D) | PTE_N, (6, 9), "napot_d_clear")
    region(48, (GOOD & ~PTE_A) | PTE_N, (1,), "napot_a_clear")

    # The other 15 PTEs of this region are zero, so the frame can only come from the
    # VPN bits that replace PPN[3:0] of the one PTE that is read.
    region(64, GOOD | PTE_N, (5,), "64k_single_pte", filled=False)

    # RESERVED ENCODINGS
    for low in range(16):
        if low != sv39.NAPOT_64K_LOW:
            tables.leaf(level0, 80 + low, (tables.take(16) >> 12) | low, GOOD | PTE_N)
            accesses.extend(every_combination(satp, vaddr_of(1, 2, 80 + low), "napot_bad_ppn"))
    for skew in (0, sv39.NAPOT_64K_LOW):
        tables.leaf(level1, 3 + skew, (tables.take(512) >> 12) | skew, GOOD | PTE_N)
        accesses.extend(every_combination(satp, vaddr_of(1, 3 + skew, 0x10), "napot_2m"))
    tables.leaf(root, 2, 0xC000_0000 >> 12, GOOD | PTE_N)
    accesses.extend(every_combination(satp, vaddr_of(2, 0, 0x10), "napot_1g"))
    middle = tables.pointer(root, 3, PTE_N)
    tables.leaf(tables.pointer(middle, 4), 5, tables.take() >> 12, GOOD)
    accesses.extend(every_combination(satp, vaddr_of(3, 4, 5), "nonleaf_n_l2"))
    tables.leaf(tables.pointer(level1, 20, PTE_N), 6, tables.take() >> 12, GOOD)
    accesses.extend(every_combination(satp, vaddr_of(1, 20, 6), "nonleaf_n"))

    return Scenario("napot", tables.words, tables.table_frames, accesses), frames


def napot_pages(vaddr: int) -> List[int]:
    """The target's own 4 KiB page and the first and last page of its 64 KiB region."""
    region = vaddr & ~0xFFFF
    own = vaddr & ~(FRAME - 1)
    return [own] + [region | (sub << 12) for sub in (0, 15) if region | (sub << 12) != own]


def generated_scenario(seed: int,
                       napot: bool = False) -> Tuple[Scenario, pagetable.PageTableImage]:
    image = pagetable.generate(seed, PHYS_BASE, PHYS_SIZE, **GENERATOR)
    accesses = []
    for target in image.targets():
        if target.kind in NAPOT_KINDS:
            if not napot:
                continue
            vaddrs = napot_pages(target.vaddr)
        else:
            vaddrs = [target.vaddr]
        for vaddr in vaddrs:
            accesses.extend(every_combination(target.satp, vaddr, target.kind))
    return Scenario(f"seed_{seed}", dict(image.words), set(image.table_frames), accesses), image


# TESTS
class CrossCheck:
    """Cross-check tests run on every emulator. A subclass sets emulator."""

    emulator: Emulator
    napot = False

    @pytest.fixture(scope="class")
    @classmethod
    def program(cls) -> Program:
        return cls.emulator.build_program()

    @pytest.mark.parametrize("seed", SEEDS)
    def test_generated_tables(self, program, seed):
        scenario, _ = generated_scenario(seed, self.napot)
        report = Report()
        cross_check(program, scenario, report)
        required = REQUIRED_KINDS | (NAPOT_KINDS if self.napot else set())
        missing = required - report.kinds
        if missing:
            report.problems.append(f"kinds never run on {self.emulator.name}: {sorted(missing)}")
        finish(self.emulator, report, f"seed_{seed}",
               REQUIRED_TRANSLATED | (NAPOT_KINDS if self.napot else set()))

    def test_directed_tables(self, program):
        scenario = directed_scenario()
        report = Report()
        cross_check(program, scenario, report)
        finish(self.emulator, report, "directed", DIRECTED_TRANSLATED)

    @pytest.mark.parametrize("level", (1, 0))
    def test_pte_read_access_fault(self, program, level):
        scenario = denied_scenario(level)
        report = Report()
        cross_check(program, scenario, report)
        finish(self.emulator, report, f"denied_l{level}")

    def test_global_mappings_agree_across_asids(self, program):
        """A global page must give one frame under every ASID, on the emulator and in the model."""
        scenario = directed_scenario()
        scenario.name = "global"
        scenario.accesses = [a for a in scenario.accesses
                             if a.kind == "global_two_asids" and a.access == ACCESS_READ
                             and a.priv == PRIV_S and not a.sum and not a.mxr]
        report = Report()
        cross_check(program, scenario, report)
        finish(self.emulator, report, "global")

        words = scenario.words
        frames = {}
        for access in scenario.accesses:
            result = sv39.translate(lambda paddr: (words.get(paddr & ~0x7, 0), True),
                                    access.satp, access.vaddr, access.access, access.priv)
            assert result.fault == FAULT_NONE and result.is_global, \
                describe(access, access.vaddr)
            frames.setdefault(access.vaddr, set()).add(result.paddr)
            assert len({a.satp for a in scenario.accesses if a.vaddr == access.vaddr}) == 2
        assert all(len(found) == 1 for found in frames.values()), frames
