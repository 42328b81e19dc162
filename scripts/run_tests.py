#!/usr/bin/env python3
"""Testbench runner"""

import argparse
import contextlib
import functools
import hashlib
import heapq
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TOOLS_MAKEFILE = REPO / "tools" / "tools.mk"
SIMULATORS = ("verilator", "sim")
TEST_KEYS = {"sims", "ci_sims", "plusargs", "known", "fails", "timeout", "opt", "netlist"}
DEFAULT_TIMEOUT = 300
DEFAULT_BUILD_TIMEOUT = 1800
SIM_COMPILE_ALLOWANCE = 120
PASS_LINE = re.compile(r"^TEST PASSED\b", re.MULTILINE)
BAD_PCH = re.compile(r"PCH files were found, but they were invalid")
VERILATOR_FAIL = re.compile(r"%(Error|Fatal)\b|Assertion failed")
NO_SPACE = re.compile(r"No space left on device")
# Error lines of a run, and the closing lines that only repeat that it failed
ERROR_LINE = re.compile(r"^\s*(\[\d+\]\s*)?(ERROR|FATAL)\b")
VERDICT_LINE = re.compile(r"TEST FAILED|\bfailed with \d+ errors?\b|Verilog \$stop$")
HIER_BLOCK = re.compile(r"^\s*hier_block\b", re.MULTILINE)
HIER_OUTPUT_GROUPS = 8
ESTIMATES = REPO / "dv" / "run_times.tsv"
TIMES_HEADER = (
    "# Wall and processor seconds of every build and run, written by scripts/run_tests.py\n"
    "kind\tsim\tname\tbuild\twall_s\tcpu_s\tstatus\tdisk_mb\n"
)

# Verilator build options. Lint is a target of its own, so warnings are not
# fatal here. Random initial state stands in for X, which Verilator lacks.
VERILATOR_OPTIONS = [
    "--main", "--exe", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
]
VERILATOR_OPT_LEVELS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
# Builds compiled without optimization, as top and filelist. At -O0 the
# PE core at 16 links compiled in 48% of the processor time of -O1 and ran
# six times as long, so these are the configurations whose runs took under
# 5% of their build, where no run comes within a third of its time limit
# at six times its length.
UNOPTIMIZED_BUILDS = {
    "tb_fabric_selftest dv/fabric/fabric_selftest.f",
    "ats_fifo_tb dv/unit/common/ats_fifo_tb.f",
    "ats_fifo_tb dv/unit/common/ats_fifo_macro_tb.f",
    "ats_crc_tb dv/unit/common/ats_crc_tb.f",
    "ats_ram_tb dv/unit/common/ats_ram_tb.f",
    "ats_frame_timer_tb dv/unit/common/ats_frame_timer_tb.f",
    "ats_reset_sync_tb dv/unit/common/ats_reset_sync_tb.f",
    "ats_csr_tb dv/unit/csr/ats_csr_tb.f",
    "ats_csr_tb dv/unit/csr/ats_csr_tb_pe.f",
    "ats_fi_credit_sched_tb dv/unit/fi_credit_sched/ats_fi_credit_sched_tb_full.f",
    "ats_fi_egress_tb_wide dv/unit/fi_egress/ats_fi_egress_tb_wide.f",
    "ats_fi_egress_seglen_tb dv/unit/fi_egress/ats_fi_egress_seglen_tb.f",
    "ats_fi_entry_tb dv/unit/fi_entry/ats_fi_entry_tb.f",
    "ats_fi_entry_tb8 dv/unit/fi_entry/ats_fi_entry_tb.f",
    "ats_formal_reseq_tb dv/unit/fi_reseq/ats_formal_reseq_tb.f",
    "ats_fi_session_tb dv/unit/fi_session/ats_fi_session_tb.f",
    "ats_fi_spray_tb dv/unit/fi_spray/ats_fi_spray_tb.f",
    "ats_fi_spray_tb8 dv/unit/fi_spray/ats_fi_spray_tb.f",
    "ats_fi_ingress_rate_tb dv/unit/fi_voq_bm/ats_fi_ingress_rate_tb.f",
    "ats_fi_ingress_fi64_tb dv/unit/fi_voq_bm/ats_fi_ingress_fi64_tb.f",
    "ats_fi_voq_sched_tb dv/unit/fi_voq_sched/ats_fi_voq_sched_tb.f",
    "ats_link_tb dv/unit/link/ats_link_tb.f",
    "ats_pe_buffer_tb dv/unit/pe_buffer/ats_pe_buffer_tb_formal.f",
    "ats_pe_buffer_tb dv/unit/pe_buffer/ats_pe_buffer_tb16.f",
    "ats_pe_core_tb dv/unit/pe_core/ats_pe_core_tb.f",
    "ats_pe_core_tb dv/unit/pe_core/ats_pe_core_tb16.f",
    "ats_pe_entry_switch_tb dv/unit/pe_entry_switch/ats_pe_entry_switch_tb.f",
    "ats_pe_entry_switch_tb dv/unit/pe_entry_switch/ats_pe_entry_switch_tb16.f",
    "ats_pe_mcast_tb dv/unit/pe_mcast/ats_pe_mcast_tb.f",
    "ats_pe_mcast_tb64 dv/unit/pe_mcast/ats_pe_mcast_tb.f",
    "ats_pe_out_sched_tb dv/unit/pe_out_sched/ats_pe_out_sched_tb.f",
    "ats_pe_replicate_tb dv/unit/pe_replicate/ats_pe_replicate_tb.f",
    "ats_pe_replicate_tb dv/unit/pe_replicate/ats_pe_replicate_tb64.f",
}
UNOPTIMIZED_LEVELS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
# Verilator writes a testbench's initial process as one coroutine that it
# cannot split. A file holding a long one is compiled at the OPT_SLOW level
# with the slow precompiled header, because the compiler refuses a header
# built at another level. The egress testbench's 15 MB file took 185 s at
# -O1 and 34 s at -O0.
LONG_PROCESS_LINES = 20000
PROCESS_START = re.compile(r"^VlCoroutine \w+___eval_initial__\w*\(.*\) \{$")
# Verilator is given no -j, because that also joins the model's files into
# one compile unit per job: the fabric model became one or two units of about
# 90 MB, each left to a single compiler. Its 210 files are now compiled one by
# one under the shared job pool, and the compiler cache sees the same files on
# every machine.
# Line coverage also counts each arm of a branch as a point of its own
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]
COVERAGE_MAIN = REPO / "dv" / "coverage" / "ats_coverage_main.cpp"


class ListError(Exception):
    pass


@dataclass
class Test:
    name: str
    top: str
    filelist: str
    source: str
    sims: tuple = SIMULATORS
    plusargs: list = field(default_factory=list)
    known: str = ""
    fails: object = None
    timeout: int = DEFAULT_TIMEOUT
    ci_sims: tuple = ()
    regress_only: bool = False
    opt: str = ""
    netlist: bool = False

    @property
    def seed(self):
        for arg in self.plusargs:
            match = re.fullmatch(r"\+seed=(\d+)", arg)
            if match:
                return max(1, int(match.group(1)))
        return 1


@dataclass
class Result:
    test: Test
    sim: str
    status: str
    seconds: float
    reason: str = ""
    log: str = ""


# Test lists

def parse_test_line(words, source):
    if len(words) < 3:
        raise ListError(f"{source}: expected '<name> <top> <filelist.f> [key=value ...]'")
    test = Test(name=words[0], top=words[1], filelist=words[2], source=source)
    for word in words[3:]:
        key, sep, value = word.partition("=")
        if not sep or key not in TEST_KEYS:
            raise ListError(f"{source}: unknown field '{word}'")
        if key == "ci_sims" and value == "none":
            test.regress_only = True
        elif key in ("sims", "ci_sims"):
            sims = tuple(s for s in value.split(",") if s)
            bad = [s for s in sims if s not in SIMULATORS]
            if bad or not sims:
                raise ListError(f"{source}: unknown simulator in '{word}'")
            setattr(test, key, sims)
        elif key == "plusargs":
            test.plusargs = value.split()
        elif key == "opt":
            # C++ optimization level of a Verilator build too large to compile at the default
            test.opt = value
        elif key == "netlist":
            # A synthesized netlist, run on the cell models
            if value not in ("0", "1"):
                raise ListError(f"{source}: netlist= takes 0 or 1")
            test.netlist = value == "1"
        elif key == "known":
            if not value.strip():
                raise ListError(f"{source}: known= needs a reason")
            test.known = value.strip()
        elif key == "fails":
            # Pattern that every error line of the listed failure matches
            if not value:
                raise ListError(f"{source}: fails= needs a pattern")
            try:
                test.fails = re.compile(value)
            except re.error as error:
                raise ListError(f"{source}: bad fails pattern: {error}")
        elif key == "timeout":
            if not value.isdigit() or int(value) == 0:
                raise ListError(f"{source}: bad timeout '{value}'")
            test.timeout = int(value)
    if not set(test.ci_sims) <= set(test.sims):
        raise ListError(f"{source}: ci_sims names a simulator that sims leaves out")
    if test.fails is not None and not test.known:
        raise ListError(f"{source}: fails= needs known=")
    return test


def ci_simulators(test, tests):
    """Simulators that CI runs a test in.

    Without ci_sims, a test listed for Verilator runs there alone. A test
    listed for the four-state simulator alone runs there, unless its top,
    filelist and plusargs repeat a test listed for Verilator, which then
    stands for it in CI. A test with ci_sims=none runs in make regress only.
    """
    if test.regress_only:
        return ()
    if test.ci_sims:
        return test.ci_sims
    if "verilator" in test.sims:
        return ("verilator",)
    twins = [other for other in tests if "verilator" in other.sims
             and (other.top, other.filelist, other.plusargs) == (test.top, test.filelist, test.plusargs)]
    return () if twins else test.sims


def read_test_lists(root, list_files=()):
    tests, errors = [], []
    paths = [Path(name).resolve() for name in list_files] or sorted(root.glob("dv/**/tests.txt"))
    for path in paths:
        if not path.is_file():
            errors.append(f"test list {path} not found")
            continue
        relative = path.relative_to(root) if path.is_relative_to(root) else path
        for number, line in enumerate(path.read_text().splitlines(), 1):
            source = f"{relative}:{number}"
            try:
                words = shlex.split(line, comments=True)
            except ValueError as error:
                errors.append(f"{source}: {error}")
                continue
            if not words:
                continue
            try:
                tests.append(parse_test_line(words, source))
            except ListError as error:
                errors.append(str(error))
    names, unique = {}, []
    for test in tests:
        if test.name in names:
            errors.append(f"{test.source}: test name '{test.name}' already used at {names[test.name]}")
        else:
            names[test.name] = test.source
            unique.append(test)
    return unique, errors


# Filelists

def flatten_filelist(path, root, seen=()):
    """Return the filelist's lines with every path made absolute."""
    path = Path(path)
    if not path.is_file():
        raise ListError(f"filelist {path} not found")
    if path in seen:
        raise ListError(f"filelist {path} includes itself")
    lines = []

    def absolute(name, base):
        name = os.path.expandvars(name)
        return str(Path(name) if os.path.isabs(name) else (base / name).resolve())

    words = []
    for line in path.read_text().splitlines():
        line = re.sub(r"//.*|#.*", "", line)
        words.extend(line.split())
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F", "-v", "-y"):
            if index >= len(words):
                raise ListError(f"{path}: {word} without a file")
            target = words[index]
            index += 1
            base = path.parent if word == "-F" else root
            target = absolute(target, base)
            if word in ("-f", "-F"):
                lines.extend(flatten_filelist(target, root, seen + (path,)))
            elif not os.path.exists(target):
                raise ListError(f"{path}: {target} not found")
            else:
                lines.append(f"{word} {target}")
        elif word.startswith("+incdir+"):
            dirs = [absolute(d, root) for d in word[len("+incdir+"):].split("+") if d]
            for directory in dirs:
                if not os.path.isdir(directory):
                    raise ListError(f"{path}: include folder {directory} not found")
            lines.append("+incdir+" + "+".join(dirs))
        elif word.startswith("+define+") or word.startswith("+libext+"):
            lines.append(word)
        elif word.startswith(("-", "+")):
            raise ListError(f"{path}: option '{word}' not understood")
        else:
            source = absolute(word, root)
            if not os.path.isfile(source):
                raise ListError(f"{path}: source {word} not found")
            lines.append(source)
    return lines


def folder_megabytes(folder):
    total = 0
    for path in Path(folder).rglob("*"):
        with contextlib.suppress(OSError):
            if path.is_file() and not path.is_symlink():
                total += path.stat().st_size
    return total / 1e6


@functools.cache
def prune_build(folder, keep=None):
    """Delete a finished build's generated sources and objects, keeping the binary.

    A fabric build leaves close to a gigabyte of objects, and a clean-clone
    run with the mutants' copies once filled the disk. The compiler cache
    keeps what a later build reuses. A failed build keeps its log alone.
    """
    if not folder.is_dir():
        return
    for path in sorted(folder.iterdir()):
        if path == keep:
            continue
        if path.is_dir() and not path.is_symlink():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


def opt_levels(test):
    if test.opt:
        return [f"OPT_{kind}={test.opt}" for kind in ("FAST", "SLOW", "GLOBAL")]
    if f"{test.top} {test.filelist}" in UNOPTIMIZED_BUILDS:
        return UNOPTIMIZED_LEVELS
    return VERILATOR_OPT_LEVELS


def long_process_files(obj, prefix):
    """Fast model files that hold an initial process of over LONG_PROCESS_LINES lines."""
    found = []
    for path in sorted(obj.glob(f"{prefix}___024root__*.cpp")):
        if path.stem.endswith("__Slow"):
            continue
        start = None
        with path.open(errors="replace") as handle:
            for number, line in enumerate(handle):
                if start is None:
                    if PROCESS_START.match(line):
                        start = number
                elif line.startswith("}"):
                    if number - start > LONG_PROCESS_LINES:
                        found.append(path)
                        break
                    start = None
    return found


def build_makefile(obj, top):
    """Return the makefile that compiles a model, with its long processes at the slow level."""
    prefix = f"V{top}"
    files = long_process_files(obj, prefix)
    if not files:
        return f"{prefix}.mk"
    lines = [f"include {prefix}.mk"]
    for path in files:
        target = path.with_suffix(".o").name
        lines += [
            f"{target}: {prefix}__pch.h.slow.gch",
            f"{target}: override OPT_FAST = $(OPT_SLOW)",
            f"{target}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
        ]
    (obj / "long_process.mk").write_text("\n".join(lines) + "\n")
    return "long_process.mk"


def sim_key(test):
    return test.filelist + test.top


def hierarchical_filelist(root, filelist):
    try:
        lines = flatten_filelist(root / filelist, root)
    except ListError:
        return False
    return any(HIER_BLOCK.search(Path(line).read_text()) for line in lines if line.endswith(".vlt"))


@functools.cache
def source_bytes_of(root, filelist):
    try:
        lines = flatten_filelist(root / filelist, root)
    except ListError:
        return 0
    return sum(os.path.getsize(line) for line in set(lines) if os.path.isfile(line))


def source_bytes(test, root):
    """Size of a test's sources, which stands in for an unlisted build's time."""
    return source_bytes_of(root, test.filelist)


def write_filelist(test, root, directory, sim="verilator"):
    # Keep one copy of each line, because both shipped builds pull the
    # common library. Verilator configuration files go to Verilator only.
    lines = list(dict.fromkeys(flatten_filelist(root / test.filelist, root)))
    if sim != "verilator":
        lines = [line for line in lines if not line.endswith(".vlt")]
    directory.mkdir(parents=True, exist_ok=True)
    target = directory / "files.f"
    text = "\n".join(lines) + "\n"
    if not target.exists() or target.read_text() != text:
        target.write_text(text)
    return target


# Processes

LIVE_PROCESSES = set()


def stop_all(signal_number, frame):
    for process in list(LIVE_PROCESSES):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    print(f"\nStopped by signal {signal_number}", flush=True)
    os._exit(1)


def run_logged(command, cwd, log_path, timeout, env=None, append=False):
    """Run a command with its output in a log; return (exit code, timed out, processor seconds, seconds)."""
    with open(log_path, "a" if append else "w") as log:
        log.write("# " + shlex.join(str(c) for c in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            [str(c) for c in command], cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True, env=env)
        LIVE_PROCESSES.add(process)
        # Reap the process here rather than through Popen, so that its
        # processor time, with that of every child it waited for, is known
        start = time.monotonic()
        try:
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    process.returncode = os.waitstatus_to_exitcode(status)
                    return process.returncode, False, usage.ru_utime + usage.ru_stime, time.monotonic() - start
                if time.monotonic() > start + timeout:
                    os.killpg(process.pid, signal.SIGKILL)
                    _, _, usage = os.wait4(process.pid, 0)
                    process.returncode = -1
                    return -1, True, usage.ru_utime + usage.ru_stime, time.monotonic() - start
                time.sleep(0.1)
        finally:
            LIVE_PROCESSES.discard(process)


def first_match(pattern, text):
    for line in text.splitlines():
        if pattern.search(line):
            return line.strip()
    return None


def judge(exit_code, timed_out, timeout, log_path, fail_pattern):
    """Return the reason a run failed, or an empty string if it passed."""
    if timed_out:
        return f"timed out after {timeout} s"
    text = Path(log_path).read_text(errors="replace")
    bad_line = first_match(fail_pattern, text)
    if bad_line:
        return bad_line
    if exit_code != 0:
        hint = first_match(re.compile(r"error", re.IGNORECASE), text)
        return f"exit code {exit_code}" + (f": {hint}" if hint else "")
    if not PASS_LINE.search(text):
        return "no TEST PASSED line"
    return ""


def unlisted_failure(text, listed, fail_pattern):
    """Return the first error line of a log that the listed failure does not explain, if any.

    The lines that only close a failed run are left out. A log with no
    error line left has not failed in the listed way either.
    """
    errors = [line.strip() for line in text.splitlines()
              if (ERROR_LINE.search(line) or fail_pattern.search(line)) and not VERDICT_LINE.search(line)]
    if not errors:
        return "no error line of the listed failure"
    for line in errors:
        if not listed.search(line):
            return line
    return ""


def classify(test, reason, log_text, fail_pattern, timed_out=False):
    """Return the status of a run and its reason."""
    if not reason:
        return "PASS", ""
    if not test.known:
        return "FAIL", reason
    if test.fails is None:
        return "KNOWN", reason
    if timed_out:
        return "FAIL", f"{reason}, not the listed failure"
    other = unlisted_failure(log_text or "", test.fails, fail_pattern)
    if other:
        return "FAIL", f"failed otherwise than listed: {other}"
    return "KNOWN", reason


def self_test():
    """Classify made-up logs of a listed failure; return the number of wrong verdicts."""
    line = ('demo tb tb.f plusargs="+test=demo" known="misses its target" '
            'fails="throughput [0-9.]+, target 0\\.97$"')
    test = parse_test_line(shlex.split(line), "self-test")
    closing = ("ERROR: fabric test demo failed with 1 errors\n"
               "[9] %Fatal: tb.sv:9: Assertion failed in TOP.tb: TEST FAILED\n"
               "%Error: tb.sv:9: Verilog $stop\n")
    target = "[5] ERROR: [5] throughput 0.9391, target 0.97\n"
    floor = "ERROR: [5] throughput 0.9391 is below the floor of 0.9456\n"
    failed = "exit code 1"
    cases = [
        ("the listed failure alone", target + closing, failed, False, "KNOWN"),
        ("the listed failure and the floor", target + floor + closing, failed, False, "FAIL"),
        ("the floor alone", floor + closing, failed, False, "FAIL"),
        ("a watchdog", "ERROR: cycle watchdog at 400000 cycles in demo\n" + closing, failed, False, "FAIL"),
        ("no error line", "", failed, False, "FAIL"),
        ("a time-out", target, "timed out after 14400 s", True, "FAIL"),
        ("a pass", "TEST PASSED\n", "", False, "PASS"),
    ]
    wrong = 0
    for name, text, reason, timed_out, expected in cases:
        status, why = classify(test, reason, text, VERILATOR_FAIL, timed_out)
        verdict = "ok" if status == expected else "WRONG"
        wrong += status != expected
        print(f"  {verdict:5} {name}: {status} (expected {expected}){': ' + why if why else ''}", flush=True)
    bare = parse_test_line(shlex.split('demo tb tb.f known="misses its target"'), "self-test")
    status, _ = classify(bare, "exit code 1", floor, VERILATOR_FAIL)
    print(f"  {'ok' if status == 'KNOWN' else 'WRONG':5} a listed failure without a pattern: {status} (expected KNOWN)")
    wrong += status != "KNOWN"
    for bad in ('demo tb tb.f fails="x"', 'demo tb tb.f known="k" fails="("', 'demo tb tb.f known="k" fails='):
        try:
            parse_test_line(shlex.split(bad), "self-test")
            print(f"  WRONG accepted the line {bad}")
            wrong += 1
        except ListError as error:
            print(f"  ok    refused the line {bad}: {error}")
    return wrong


# Runner

class Runner:
    def __init__(self, root, out_dir, jobs, coverage, build_timeout=DEFAULT_BUILD_TIMEOUT):
        self.root = root
        self.build_timeout = build_timeout
        self.out_dir = out_dir
        self.jobs = jobs
        self.coverage = coverage
        self.build_locks = {}
        self.build_results = {}
        self.lock = threading.Lock()
        self.print_lock = threading.Lock()
        self.jobserver = None
        self.sim_fail_pattern = self.read_sim_fail_pattern()
        self.sim_cache_pattern = self.read_tools_value("sim-cache-pattern")
        self.sim_compiled = {}
        self.sim_remaining = {}
        self.released = lambda key: None
        self.times_path = out_dir / "times.tsv"
        self.times_path.write_text(TIMES_HEADER)

    def start_jobserver(self):
        """Give every build's make and every test run one pool of job slots."""
        if self.jobs < 2:
            return
        path = self.out_dir / "jobserver.fifo"
        path.unlink(missing_ok=True)
        os.mkfifo(path)
        self.jobserver = (path, os.open(path, os.O_RDWR))
        os.write(self.jobserver[1], b"+" * self.jobs)

    @contextlib.contextmanager
    def slot(self):
        """Hold one job slot of the pool.

        A Verilator build keeps its slot through its make, which takes its
        first compile job on it and the rest from the pool. A worker that
        waits for a build holds no slot, so a build that is the last one
        left gets every slot that no test is using.
        """
        if not self.jobserver:
            yield
            return
        token = os.read(self.jobserver[1], 1)
        try:
            yield
        finally:
            os.write(self.jobserver[1], token)

    def record(self, kind, sim, name, build, wall, cpu, status, disk=None):
        # A full disk must not stop the run, which still has to report
        megabytes = "-" if disk is None else f"{disk:.0f}"
        with self.print_lock:
            try:
                with self.times_path.open("a") as handle:
                    handle.write(f"{kind}\t{sim}\t{name}\t{build}\t{wall:.1f}\t{cpu:.1f}\t{status}\t{megabytes}\n")
            except OSError as error:
                print(f"warning: times.tsv not written: {error}", flush=True)

    def make_environment(self):
        if not self.jobserver:
            return {}
        return {"MAKEFLAGS": f" -j{self.jobs} --jobserver-auth=fifo:{self.jobserver[0]}"}

    def say(self, text):
        with self.print_lock:
            print(text, flush=True)

    def read_tools_value(self, target):
        command = ["make", "-s", "-f", str(TOOLS_MAKEFILE), target]
        result = subprocess.run(command, capture_output=True, text=True, cwd=REPO)
        value = result.stdout.strip()
        if result.returncode != 0 or not value:
            raise ListError(f"could not read {target} of the simulator: {result.stderr.strip()}")
        return value

    def read_sim_fail_pattern(self):
        return re.compile(self.read_tools_value("sim-fail-pattern"))

    def build_key(self, test):
        text = f"{test.top}\n{test.filelist}\n{self.covered(test)}{test.opt}"
        return f"{test.top}-{hashlib.sha1(text.encode()).hexdigest()[:8]}"

    def hierarchical(self, test):
        """Whether a configuration file of the test names hierarchical blocks."""
        return hierarchical_filelist(self.root, test.filelist)

    def covered(self, test):
        return self.coverage

    def verilator_build(self, test):
        """Build once per top and filelist; return (binary, error)."""
        key = self.build_key(test)
        with self.lock:
            lock = self.build_locks.setdefault(key, threading.Lock())
        with lock:
            if key in self.build_results:
                return self.build_results[key]
            with self.slot():
                return self.build_verilator(test, key)

    def build_verilator(self, test, key):
        directory = self.out_dir / "verilator" / "_build" / key
        start = time.monotonic()
        cpu = 0.0
        try:
            filelist = write_filelist(test, self.root, directory)
        except ListError as error:
            self.build_results[key] = (None, f"build failed: {error}", None)
            return self.build_results[key]
        command = ["verilator", *VERILATOR_OPTIONS]
        if self.covered(test):
            command += COVERAGE_OPTIONS
        # Verilator's own main writes the coverage after the final step,
        # which deletes a hierarchical model's blocks and their counters, so
        # the fabric's coverage run read freed memory and crashed
        if self.covered(test) and self.hierarchical(test):
            command = [word if word != "--main" else "--cc" for word in command]
            command += [COVERAGE_MAIN, "-CFLAGS", f"-DATS_MODEL=V{test.top}"]
        # A configuration file that names hierarchical blocks (the fabric's
        # chip shells) turns on hierarchical Verilation, which compiles
        # each block once and links it into every instance
        # Each block's files are also joined into a few compile units,
        # because the testbench packages that every block carries add
        # about a hundred small files per block, and each costs a
        # compiler start and a load of the block's precompiled header
        if self.hierarchical(test):
            command += ["--hierarchical", "--output-groups", str(HIER_OUTPUT_GROUPS)]
        command += [
            "--top-module", test.top, "-f", filelist, "-Mdir", directory / "obj",
            "-o", "simv",
        ]
        log_path = directory / "build.log"
        exit_code, timed_out, used, _ = run_logged(command, self.root, log_path, self.build_timeout)
        cpu += used

        # Compile under the shared job pool
        if exit_code == 0 and not timed_out:
            makefile = build_makefile(directory / "obj", test.top)
            make = ["make", "-C", directory / "obj", "-f", makefile, *opt_levels(test)]
            env = dict(os.environ, **self.make_environment())
            # Share compiled objects between builds, the coverage builds and
            # the mutants, and between runs where CCACHE_DIR is set
            if shutil.which("ccache"):
                make.append("OBJCACHE=ccache")
                env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
            remaining = max(1, self.build_timeout - int(time.monotonic() - start))
            exit_code, timed_out, used, _ = run_logged(make, self.root, log_path, remaining, env, append=True)
            cpu += used
            # Build once more without the compiler cache when the compiler
            # refused a precompiled header. A cached header left by a build
            # that was stopped midway was seen to be refused this way.
            if exit_code != 0 and not timed_out and BAD_PCH.search(log_path.read_text(errors="replace")):
                for header in (directory / "obj").glob("*.gch"):
                    header.unlink()
                env["CCACHE_DISABLE"] = "1"
                remaining = max(1, self.build_timeout - int(time.monotonic() - start))
                exit_code, timed_out, used, _ = run_logged(make, self.root, log_path, remaining, env, append=True)
                cpu += used
        seconds = time.monotonic() - start
        binary = directory / "obj" / "simv"
        if timed_out:
            error = f"build timed out after {self.build_timeout} s"
        elif exit_code != 0 or not binary.exists():
            text = log_path.read_text(errors="replace")
            error = "build failed: " + (first_match(VERILATOR_FAIL, text) or first_match(NO_SPACE, text)
                                        or f"exit code {exit_code}")
        else:
            error = ""
        disk = folder_megabytes(directory / "obj")
        prune_build(directory / "obj", None if error else binary)
        self.say(f"       built {test.top} ({test.filelist}) for verilator ({seconds:.1f} s, {cpu:.0f} s of processor time, "
                 f"{disk:.0f} MB before pruning)" + (f": {error}" if error else ""))
        self.record("build", "verilator", test.top, test.filelist, seconds, cpu, "FAIL" if error else "PASS", disk)
        self.build_results[key] = (None if error else binary, error, log_path)
        return self.build_results[key]

    def run_verilator(self, test, directory):
        binary, error, build_log = self.verilator_build(test)
        if error:
            return error, build_log, 0.0, 0.0, False
        log_path = directory / "run.log"
        command = [binary, f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2"]
        if self.covered(test):
            command.append(f"+verilator+coverage+file+{directory / 'coverage.dat'}")
        command += test.plusargs
        with self.slot():
            exit_code, timed_out, cpu, seconds = run_logged(command, self.root, log_path, test.timeout)
        reason = judge(exit_code, timed_out, test.timeout, log_path, VERILATOR_FAIL)
        return reason, log_path, cpu, seconds, timed_out

    def run_simulator(self, test, directory):
        # Every run of a testbench names the same filelist, which is part of
        # what the simulator's cache is keyed on
        build = self.out_dir / "sim" / "_build" / self.build_key(test)
        cache = build / "cache"
        try:
            with self.lock:
                filelist = write_filelist(test, self.root, build, "sim")
        except ListError as error:
            return str(error), None, 0.0, 0.0, False
        cache.mkdir(parents=True, exist_ok=True)
        log_path = directory / "run.log"
        command = [
            "make", "-s", "--no-print-directory", "-f", TOOLS_MAKEFILE, "sim-run",
            f"SIM_TOP={test.top}", f"SIM_FILELIST={filelist}", f"SIM_SEED={test.seed}",
            f"SIM_PLUSARGS={' '.join(test.plusargs)}", f"SIM_CACHE={cache}",
            f"SIM_NETLIST={int(test.netlist)}",
        ]

        # Compile each testbench once. The first run of a testbench compiles
        # it into the cache, and the others start once the compiled design is
        # there, or once that run has ended.
        key = sim_key(test)
        with self.lock:
            first = key not in self.sim_compiled
            compiled = self.sim_compiled.setdefault(key, threading.Event())
        if not first:
            compiled.wait()

        # The simulator compiles and runs in one step, so allow for the compile
        limit = test.timeout + SIM_COMPILE_ALLOWANCE
        with self.slot():
            watcher = None
            if first:
                watcher = threading.Thread(target=self.watch_cache, args=(cache, compiled, key), daemon=True)
                watcher.start()
            try:
                exit_code, timed_out, cpu, seconds = run_logged(command, self.root, log_path, limit)
            finally:
                self.compile_done(compiled, key)
                self.free_cache(test, key, cache)
        reason = judge(exit_code, timed_out, limit, log_path, self.sim_fail_pattern)
        return reason, log_path, cpu, seconds, timed_out

    def compile_done(self, compiled, key):
        with self.lock:
            if compiled.is_set():
                return
            compiled.set()
        self.released(("sim", key))

    def watch_cache(self, cache, compiled, key):
        while not compiled.is_set():
            if any(cache.glob(self.sim_cache_pattern)):
                self.compile_done(compiled, key)
                return
            time.sleep(0.5)

    def free_cache(self, test, key, cache):
        """Delete a compiled design once the last run of its testbench has ended.

        The compiled fabric takes about a gigabyte, and every configuration
        of a CI run kept its own until the end.
        """
        with self.lock:
            self.sim_remaining[key] = self.sim_remaining.get(key, 1) - 1
            if self.sim_remaining[key] > 0:
                return
        disk = folder_megabytes(cache)
        shutil.rmtree(cache, ignore_errors=True)
        self.record("cache", "sim", test.top, test.filelist, 0.0, 0.0, "FREED", disk)

    def run(self, test, sim):
        # Runs start in the root, because testbenches open their data files
        # by paths from there. Logs and coverage go to the test's own folder.
        start = time.monotonic()
        directory = self.out_dir / sim / test.name
        if directory.exists():
            shutil.rmtree(directory)
        directory.mkdir(parents=True)
        cpu = running = 0.0
        timed_out = False
        try:
            if sim == "verilator":
                reason, log_path, cpu, running, timed_out = self.run_verilator(test, directory)
            else:
                reason, log_path, cpu, running, timed_out = self.run_simulator(test, directory)
        except Exception as error:  # a crash of the runner fails the test
            reason, log_path = f"runner error: {error!r}", None
        seconds = time.monotonic() - start

        # A listed failure with a pattern is known only while its log fails that way
        text = ""
        if reason and test.fails is not None and log_path and Path(log_path).is_file():
            text = Path(log_path).read_text(errors="replace")
        fail_pattern = VERILATOR_FAIL if sim == "verilator" else self.sim_fail_pattern
        status, reason = classify(test, reason, text, fail_pattern, timed_out)
        self.record("run", sim, test.name, test.filelist, running, cpu, status)
        log = str(Path(log_path).relative_to(REPO)) if log_path and Path(log_path).is_relative_to(REPO) else str(log_path or "")
        return Result(test, sim, status, seconds, reason, log)


# Scheduling

def read_estimates(path):
    """Processor seconds of each build and run in an earlier full run."""
    estimates = {}
    if not path or not Path(path).is_file():
        return estimates
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 6 or fields[0] == "kind":
            continue
        kind, sim, name, build = fields[:4]
        with contextlib.suppress(ValueError):
            key = (kind, sim, name, build) if kind == "build" else (kind, sim, name)
            estimates[key] = float(fields[5])
    return estimates


class Scheduler:
    """Hand builds and runs to the workers, longest first.

    Verilator builds go first, ordered by the work that each one unlocks
    (its own time and that of its runs), then the runs, longest first, so
    that the short ones fill the cores at the end. A run waits in a hold
    until its build is done, or, in the four-state simulator, until the
    first run of its testbench has compiled it, so no worker sits idle on
    a run that cannot start. Times come from an earlier run's times.tsv.
    A run missing from it counts as a tenth of its time limit, and a build
    by the size of its sources.
    """

    def __init__(self, runner, runs, estimates, listed_order=False):
        self.cond = threading.Condition()
        self.queue = []
        self.held = {}
        self.busy = 0
        self.stopped = False
        self.count = 0
        self.listed_order = listed_order
        runner.released = self.release
        verilator = {}
        simulator = {}
        for test, sim in runs:
            if sim == "verilator":
                verilator.setdefault(runner.build_key(test), []).append(test)
            else:
                simulator.setdefault(sim_key(test), []).append(test)

        def run_time(test, sim):
            return estimates.get(("run", sim, test.name), test.timeout / 10)

        # Seconds a source byte, the median of the listed builds
        rates = sorted(seconds / max(1, source_bytes_of(runner.root, key[3]))
                       for key, seconds in estimates.items() if key[0] == "build")
        rate = rates[len(rates) // 2] if rates else 1e-4

        def build_time(test):
            known = estimates.get(("build", "verilator", test.top, test.filelist))
            return known if known is not None else rate * source_bytes(test, runner.root)

        position = {(test.name, sim): index for index, (test, sim) in enumerate(runs)}
        for key, tests in verilator.items():
            work = build_time(tests[0]) + sum(run_time(test, "verilator") for test in tests)
            self.push((0, work, position[(tests[0].name, "verilator")], ("build", tests[0], "verilator")))
            for test in tests:
                self.hold(("verilator", key),
                          (1, run_time(test, "verilator"), position[(test.name, "verilator")], ("run", test, "verilator")))
        for key, tests in simulator.items():
            runner.sim_remaining[key] = len(tests)
            tests = sorted(tests, key=lambda test: -run_time(test, "sim"))
            work = sum(run_time(test, "sim") for test in tests)
            self.push((0, work, position[(tests[0].name, "sim")], ("run", tests[0], "sim")))
            for test in tests[1:]:
                self.hold(("sim", key), (1, run_time(test, "sim"), position[(test.name, "sim")], ("run", test, "sim")))

    def push(self, entry):
        group, seconds, index, task = entry
        order = (group, index) if self.listed_order else (group, -seconds, index)
        self.count += 1
        heapq.heappush(self.queue, (order, self.count, task))

    def hold(self, key, entry):
        self.held.setdefault(key, []).append(entry)

    def release(self, key):
        with self.cond:
            for entry in self.held.pop(key, []):
                self.push(entry)
            self.cond.notify_all()

    def stop(self):
        with self.cond:
            self.stopped = True
            self.cond.notify_all()

    def take(self):
        """Return the next task, or None once every task is done or the run is stopped."""
        with self.cond:
            while True:
                if self.stopped:
                    return None
                if self.queue:
                    self.busy += 1
                    return heapq.heappop(self.queue)[2]
                if self.busy == 0:
                    # Nothing left can release a hold, so start what it keeps
                    if not self.held:
                        return None
                    for entries in self.held.values():
                        for entry in entries:
                            self.push(entry)
                    self.held.clear()
                    continue
                self.cond.wait()

    def done(self):
        with self.cond:
            self.busy -= 1
            self.cond.notify_all()


def plan(runs, estimates, jobs, root):
    """Play the schedule of a run on recorded times; return (processor seconds, wall seconds, tail).

    Each build and run takes one slot for its processor time. A build's make
    can take idle slots, which this leaves out, so the wall time is an upper
    figure for the tests alone.
    """
    class Stand:
        pass

    runner = Stand()
    runner.root = root
    runner.sim_remaining = {}
    runner.build_key = lambda test: f"{test.top}\n{test.filelist}"
    scheduler = Scheduler(runner, runs, estimates)

    def seconds(task):
        kind, test, sim = task
        if kind == "build":
            known = estimates.get(("build", sim, test.top, test.filelist))
            return known if known is not None else 60.0
        return estimates.get(("run", sim, test.name), test.timeout / 10)

    clock, total, running, tail = 0.0, 0.0, [], []
    while scheduler.queue or running:
        while scheduler.queue and len(running) < jobs:
            task = heapq.heappop(scheduler.queue)[2]
            length = seconds(task)
            total += length
            heapq.heappush(running, (clock + length, id(task), task))
        clock, _, task = heapq.heappop(running)
        kind, test, sim = task
        tail.append((clock, kind, test, sim))
        if kind == "build":
            scheduler.release(("verilator", runner.build_key(test)))
        elif sim != "verilator":
            scheduler.release(("sim", sim_key(test)))
    return total, clock, tail[-3:]


# Reports

def print_times(path, longest=8):
    """Print the processor time of the builds and runs that times.tsv records, by kind."""
    totals, items = {}, []
    try:
        text = Path(path).read_text()
    except OSError as error:
        print(f"warning: times not read: {error}", flush=True)
        return
    for line in text.splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 6 or fields[0] not in ("build", "run"):
            continue
        with contextlib.suppress(ValueError):
            key = (fields[0], fields[1])
            count, seconds = totals.get(key, (0, 0.0))
            totals[key] = (count + 1, seconds + float(fields[5]))
            label = f"{fields[2]} ({fields[3]})" if fields[0] == "build" else fields[2]
            items.append((float(fields[5]), fields[0], fields[1], label))
    if not totals:
        return
    print("\nProcessor time")
    for (kind, sim), (count, seconds) in sorted(totals.items()):
        print(f"  {count:4} {sim + ' ' + kind + 's':20} {seconds:8.0f} s")
    print(f"  {'':4} {'in all':20} {sum(seconds for _, seconds in totals.values()):8.0f} s")
    print("  Longest")
    for seconds, kind, sim, label in sorted(items, reverse=True)[:longest]:
        print(f"  {'':4} {seconds:8.0f} s  {sim} {kind} {label}")


def print_summary(results, list_errors, skipped):
    failed = [r for r in results if r.status == "FAIL"]
    known = [r for r in results if r.status == "KNOWN"]
    known_passing = [r for r in results if r.status == "PASS" and r.test.known]
    print("\nSummary")
    for error in list_errors:
        print(f"  FAIL  {error}")
    for result in failed:
        print(f"  FAIL  {result.sim} {result.test.name}: {result.reason}")
        if result.log:
            print(f"        log {result.log}")
    for result in known:
        print(f"  known issue  {result.sim} {result.test.name}: {result.reason}")
        print(f"        listed as: {result.test.known}")
    for result in known_passing:
        print(f"  known issue now passes  {result.sim} {result.test.name} (listed as: {result.test.known})")
    for note in skipped:
        print(f"  not run  {note}")
    if known:
        print(f"{len(known)} known issue{'s' if len(known) != 1 else ''}, not counted as failed")
    passed = sum(1 for r in results if r.status == "PASS")
    return passed, len(failed) + len(list_errors)


def main():
    parser = argparse.ArgumentParser(description="Run the testbenches listed in dv/**/tests.txt.")
    parser.add_argument("--sim", choices=("verilator", "sim", "both"), default="both")
    parser.add_argument("--ci", action="store_true",
                        help="run each test in the simulators of its ci_sims (Verilator by default)")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--root", default=str(REPO), help="folder whose dv/**/tests.txt is read")
    parser.add_argument("--tests", action="append", default=[], metavar="LIST",
                        help="read this test list instead of dv/**/tests.txt (repeatable)")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--out", default=str(REPO / "build" / "test"), help="build and log folder")
    parser.add_argument("--build-timeout", type=int, default=DEFAULT_BUILD_TIMEOUT, metavar="SECONDS",
                        help=f"limit of one Verilator build (default {DEFAULT_BUILD_TIMEOUT})")
    parser.add_argument("--first-fail", action="store_true",
                        help="start no further test once one has failed")
    parser.add_argument("--names", default="",
                        help="run these tests, comma-separated, in this order (in place of --filter)")
    parser.add_argument("--estimates", default=str(ESTIMATES), metavar="TIMES",
                        help="times.tsv of an earlier run, which orders the builds and runs longest first")
    parser.add_argument("--self-test", action="store_true",
                        help="check the verdicts on listed failures against made-up logs, and exit")
    parser.add_argument("--plan", action="store_true",
                        help="run nothing, and give the processor and wall time of the run from --estimates")
    args = parser.parse_args()
    signal.signal(signal.SIGINT, stop_all)
    signal.signal(signal.SIGTERM, stop_all)
    if args.self_test:
        print("Runner self-test of listed failures", flush=True)
        wrong = self_test()
        print(f"self-test {'passed' if not wrong else f'failed with {wrong} wrong verdicts'}")
        return 1 if wrong else 0

    # Keep the settings of a calling make away from the builds' own make
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        os.environ.pop(name, None)

    root = Path(args.root).resolve()
    out_dir = Path(args.out).resolve()
    coverage = os.environ.get("COVERAGE", "0") not in ("", "0")
    result_file = out_dir / "result.txt"
    out_dir.mkdir(parents=True, exist_ok=True)
    result_file.unlink(missing_ok=True)

    def close(passed, failed):
        line = f"{passed} passed, {failed} failed"
        print(line, flush=True)
        try:
            result_file.write_text(line + "\n")
        except OSError as error:
            print(f"warning: {result_file} not written: {error}", flush=True)

    tests, list_errors = read_test_lists(root, args.tests)
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [t for t in tests if pattern.search(t.name)]
    if args.names:
        named = {t.name: t for t in tests}
        wanted = [name for name in args.names.split(",") if name]
        list_errors += [f"no test named {name}" for name in wanted if name not in named]
        tests = [named[name] for name in wanted if name in named]
    chosen = SIMULATORS if args.sim == "both" else (args.sim,)

    if args.list:
        for test in tests:
            notes = f" known: {test.known}" if test.known else ""
            if test.fails is not None:
                notes += f" (fails: {test.fails.pattern})"
            ci = ",".join(ci_simulators(test, tests)) or "none"
            print(f"{test.name:32} {test.top:28} {test.filelist} [{','.join(test.sims)}] ci:{ci}{notes}")
        for error in list_errors:
            print(f"error: {error}")
        return 0 if tests and not list_errors else 1

    if args.ci:
        every = read_test_lists(root, args.tests)[0]
        runs = [(t, s) for t in tests for s in ci_simulators(t, every) if s in chosen]
        skipped = []
        regress_only = sum(1 for t in tests for s in t.sims if s in chosen and s not in ci_simulators(t, every))
        if regress_only:
            print(f"{regress_only} runs are left to make regress (see ci_sims in the test lists)")
    else:
        runs = [(t, s) for t in tests for s in chosen if s in t.sims]
        skipped = [f"{t.name} in {s}: listed for {','.join(t.sims)} only"
                   for t in tests for s in chosen if s not in t.sims]
    if not runs:
        lists = " ".join(args.tests) or f"{root}/dv/**/tests.txt"
        print(f"No test found in {lists}" + (f" matching '{args.filter}'" if args.filter else ""))
        for error in list_errors:
            print(f"error: {error}")
        close(0, len(list_errors))
        return 1

    if args.plan:
        estimates = read_estimates(args.estimates)
        unlisted = [f"{test.name} ({sim})" for test, sim in runs if ("run", sim, test.name) not in estimates]
        total, wall, tail = plan(runs, estimates, max(1, args.jobs), root)
        print(f"{len(runs)} runs: {total:.0f} s of processor time, {wall:.0f} s on {args.jobs} jobs")
        for end, kind, test, sim in tail:
            print(f"  {kind} {test.name if kind == 'run' else test.top} ({sim}) ends at {end:.0f} s")
        if unlisted:
            print(f"  {len(unlisted)} runs without a recorded time, counted at a tenth of their limit: "
                  + ", ".join(unlisted))
        return 0

    try:
        runner = Runner(root, out_dir, max(1, args.jobs), coverage, args.build_timeout)
    except ListError as error:
        print(f"error: {error}")
        close(0, len(runs))
        return 1
    scheduler = Scheduler(runner, runs, read_estimates(args.estimates), listed_order=bool(args.names))
    runner.start_jobserver()
    print(f"Running {len(runs)} tests ({len(tests)} testbenches, {'/'.join(chosen)}) "
          f"on {runner.jobs} jobs{', with coverage' if coverage else ''}", flush=True)

    # One worker a job slot. A build's make takes further compile jobs from
    # the pool, so slots that no run holds still work.
    results = []

    def work():
        while (task := scheduler.take()) is not None:
            kind, test, sim = task
            try:
                if kind == "build":
                    build(test)
                else:
                    try:
                        result = runner.run(test, sim)
                    except Exception as error:  # a crash of the runner fails the test
                        result = Result(test, sim, "FAIL", 0.0, f"runner error: {error!r}")
                    report(result)
            finally:
                scheduler.done()

    def build(test):
        key = runner.build_key(test)
        try:
            runner.verilator_build(test)
        except Exception as error:  # a crash of the runner fails the build
            runner.build_results[key] = (None, f"build failed: runner error: {error!r}", None)
            runner.say(f"       build of {test.top} stopped: {error!r}")
        finally:
            runner.released(("verilator", key))

    def report(result):
        with runner.print_lock:
            results.append(result)
            count = len(results)
        if args.first_fail and result.status == "FAIL":
            scheduler.stop()
        extra = ""
        if result.status == "KNOWN":
            extra = f" known issue: {result.test.known}"
        elif result.status == "FAIL":
            extra = f": {result.reason}"
        elif result.test.known:
            extra = " known issue now passes"
        runner.say(f"[{count}/{len(runs)}] {result.status} {result.sim} "
                   f"{result.test.name} ({result.seconds:.1f} s){extra}")

    workers = [threading.Thread(target=work, daemon=True) for _ in range(runner.jobs)]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()

    results.sort(key=lambda r: (r.test.name, r.sim))
    missing = len(runs) - len(results)
    if missing:
        ran = {(result.test.name, result.sim) for result in results}
        names = ", ".join(f"{test.name} ({sim})" for test, sim in runs if (test.name, sim) not in ran)
        reason = "after the first failure" if args.first_fail else "by a fault of the runner, counted as failed"
        skipped.append(f"{missing} tests {reason}: {names}")
    print_times(runner.times_path)
    passed, failed = print_summary(results, list_errors, skipped)
    if not args.first_fail:
        failed += missing
    close(passed, failed)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
