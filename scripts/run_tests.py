#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Parallel test runner and coverage collector
# ============================================================================

import argparse
import fnmatch
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MAIN_LIST = Path("dv/tests.list")
KNOWN_FAILING = Path("dv/known_failing.txt")
TESTBENCH_DIR = Path("dv/tb")
FIELDS = ("name", "filelist", "top", "seed", "generator", "args", "random")
DEFAULT_TIMEOUT = 600
TEST_AREA = "build/test"

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
ERROR_LINE = re.compile(r"^\s*(%|\*\*\s*)?(error|fatal)(-[\w-]+)?\s*:", re.IGNORECASE)
TIMEOUT_TOKEN = re.compile(r"^timeout=(\d+)$")
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.+-]+$")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------


class Test:
    def __init__(self, source, line, fields):
        self.source = source
        self.line = line
        (
            self.name,
            self.filelist,
            self.top,
            self.seed,
            self.generator,
            self.args,
            self.random,
        ) = fields
        self.timeout = DEFAULT_TIMEOUT
        self.problem = None

    @property
    def where(self):
        return f"{self.source}:{self.line}"


def list_files(chosen=None):
    if chosen:
        return [Path(os.path.relpath(Path(name).resolve(), ROOT)) for name in chosen]
    files = []
    if (ROOT / MAIN_LIST).is_file():
        files.append(MAIN_LIST)
    others = sorted(p.relative_to(ROOT) for p in (ROOT / "dv").rglob("*.list"))
    files += [p for p in others if p != MAIN_LIST]
    return files


def parse_lists(chosen=None):
    tests = []
    problems = []
    for path in list_files(chosen):
        if not (ROOT / path).is_file():
            problems.append(f"{path}: no such list")
            continue
        text = (ROOT / path).read_text()
        for number, raw in enumerate(text.splitlines(), start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != len(FIELDS):
                problems.append(f"{path}:{number}: expected {len(FIELDS)} fields, found {len(fields)}")
                continue
            test = Test(path, number, fields)
            if not NAME_PATTERN.match(test.name):
                problems.append(f"{test.where}: bad test name '{test.name}'")
                continue
            if not test.seed.isdigit():
                test.problem = f"seed '{test.seed}' is not a number"
            tests.append(test)

    seen = {}
    for test in tests:
        if test.name in seen:
            problems.append(f"{test.where}: test '{test.name}' already defined at {seen[test.name]}")
        else:
            seen[test.name] = test.where
    return tests, problems


def read_known_failing():
    known = {}
    path = ROOT / KNOWN_FAILING
    if not path.is_file():
        return known
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def select(tests, patterns):
    if not patterns:
        return tests
    words = [word for word in re.split(r"[,\s]+", patterns) if word]
    chosen = []
    for test in tests:
        for word in words:
            glob = any(mark in word for mark in "*?[")
            if fnmatch.fnmatchcase(test.name, word) if glob else word in test.name:
                chosen.append(test)
                break
    return chosen


# ----------------------------------------------------------------------------
# Field expansion
# ----------------------------------------------------------------------------


def expand(test, folder):
    build = str(folder.relative_to(ROOT))
    values = {}
    for field in FIELDS[1:]:
        values[field] = getattr(test, field).replace("$BUILD", build)

    args = []
    for word in shlex.split(values["args"]):
        match = TIMEOUT_TOKEN.match(word)
        if match:
            test.timeout = int(match.group(1))
        else:
            args.append(word)
    values["args"] = args
    return values


def sim_command(values, seed):
    template = os.environ.get("SIM_RUN_TEMPLATE") or make_variable("SIM_RUN_TEMPLATE")
    random_template = os.environ.get("SIM_RANDOM_TEMPLATE") or make_variable("SIM_RANDOM_TEMPLATE")
    if not template:
        raise RuntimeError("SIM_RUN_TEMPLATE is not set")

    random_words = []
    if values["random"] != "-":
        if not random_template:
            raise RuntimeError("SIM_RANDOM_TEMPLATE is not set")
        for word in shlex.split(random_template):
            random_words.append(word.replace("{module}", values["random"]).replace("{seed}", seed))

    command = []
    for word in shlex.split(template):
        if word == "{args}":
            command += values["args"]
        elif word == "{random}":
            command += random_words
        else:
            word = word.replace("{filelist}", values["filelist"])
            word = word.replace("{top}", values["top"])
            word = word.replace("{seed}", seed)
            command.append(word)
    return command


_make_cache = {}


def make_variable(name):
    if name not in _make_cache:
        result = subprocess.run(
            ["make", "--no-print-directory", "-s", "-C", str(ROOT), f"print-{name}"],
            capture_output=True,
            text=True,
        )
        _make_cache[name] = result.stdout.strip() if result.returncode == 0 else ""
    return _make_cache[name]


# ----------------------------------------------------------------------------
# Process control
# ----------------------------------------------------------------------------


def run_logged(command, log_path, deadline, shell=False):
    """Run a command with its output appended to a log, return exit code or None on time-out."""
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    with open(log_path, "a") as log:
        log.write(f"$ {command if shell else shlex.join(command)}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            cwd=ROOT,
            shell=shell,
            executable="/bin/bash" if shell else None,
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=remaining)
        except subprocess.TimeoutExpired:
            # Kill the whole group so that a wrapped simulator does not linger.
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write("\nkilled after the time limit\n")
            return None


def judge_log(log_path):
    passed = False
    lines = log_path.read_text(errors="replace").splitlines()

    # Skip the command line written by the runner
    if lines and lines[0].startswith("$ "):
        lines = lines[1:]
    for line in lines:
        if FAIL_LINE in line:
            return f"log has '{line.strip()}'"
        if ERROR_LINE.match(line):
            return f"log has '{line.strip()}'"
        if PASS_LINE in line:
            passed = True
    if not passed:
        return f"no '{PASS_LINE}' line"
    return None


# ----------------------------------------------------------------------------
# Design copy
# ----------------------------------------------------------------------------
# A design copy replaces rtl/ in the test's file lists. The lists are written
# again into the test folder, nested -f lists included, and the originals stay.

RTL_COPY = None
LIST_OPTION = "-f"


def redirect_path(word):
    if word == "rtl" or word.startswith("rtl/"):
        return RTL_COPY + word[3:]
    if word.startswith("+incdir+"):
        parts = [redirect_path(part) for part in word[len("+incdir+") :].split("+")]
        return "+incdir+" + "+".join(parts)
    return word


def redirect_filelist(filelist, folder, written=None):
    written = {} if written is None else written
    if filelist in written:
        return written[filelist]
    target = folder / f"design_{len(written)}.f"
    written[filelist] = str(target.relative_to(ROOT))
    lines = []
    for raw in (ROOT / filelist).read_text().splitlines():
        words = raw.split("//", 1)[0].split()
        out = []
        while words:
            word = words.pop(0)
            if word == LIST_OPTION and words:
                nested = redirect_path(words.pop(0))
                out += [word, redirect_filelist(nested, folder, written)]
            else:
                out.append(redirect_path(word))
        lines.append(" ".join(out))
    target.write_text("\n".join(lines) + "\n")
    return written[filelist]


def prepare(test, area):
    folder = ROOT / area / test.name
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    return folder


def generate(test, values, folder, deadline):
    if values["generator"] == "-":
        return None
    log = folder / "gen.log"
    status = run_logged(values["generator"], log, deadline, shell=True)
    if status is None:
        return f"generator timed out after {test.timeout} s"
    if status != 0:
        return f"generator exited {status} (see {log.relative_to(ROOT)})"
    return None


# ----------------------------------------------------------------------------
# Simulation run
# ----------------------------------------------------------------------------


def run_test(test):
    start = time.monotonic()
    folder = prepare(test, TEST_AREA)
    log = folder / "sim.log"
    try:
        if test.problem:
            return test.problem, start
        values = expand(test, folder)
        deadline = start + test.timeout
        if not (ROOT / values["filelist"]).is_file():
            return f"file list {values['filelist']} is missing", start
        if RTL_COPY:
            values["filelist"] = redirect_filelist(values["filelist"], folder)

        problem = generate(test, values, folder, deadline)
        if problem:
            return problem, start

        command = sim_command(values, test.seed)
        status = run_logged(command, log, deadline)
        if status is None:
            return f"timed out after {test.timeout} s", start
        problem = judge_log(log)
        if status != 0:
            return f"simulator exited {status}" + (f", {problem}" if problem else ""), start
        return problem, start
    except (OSError, RuntimeError, ValueError) as error:
        return f"runner error: {error}", start


# ----------------------------------------------------------------------------
# Coverage run
# ----------------------------------------------------------------------------

VERILATOR_BUILD = [
    "verilator",
    "--binary",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]


def testbench_modules(folder):
    names = set()
    pattern = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
    for path in (ROOT / folder).rglob("*"):
        if path.suffix in (".sv", ".v") and path.is_file():
            names.update(pattern.findall(path.read_text(errors="replace")))
    return names


def verilator_words(values):
    """Split the test's arguments into build options and run-time plusargs."""
    build = []
    runtime = []
    words = list(values["args"])
    while words:
        word = words.pop(0)
        if word in ("-D", "-I", "-G", "-f", "-F", "-v") and words:
            value = words.pop(0)
            build += [f"{word}{value}"] if word in ("-D", "-I", "-G") else [word, value]
        elif re.match(r"^-[DIG]\S", word) or word.startswith(("+define+", "+incdir+")):
            build.append(word)
        elif word.startswith("+"):
            runtime.append(word)
        elif word.startswith("-"):
            raise ValueError(f"argument '{word}' has no Verilator form")
        else:
            build.append(word)
    return build, runtime


def build_model(key, test, values, build_words, cores):
    folder = ROOT / "build/coverage/obj" / key
    log = ROOT / "build/coverage/obj" / f"{key}.log"
    log.unlink(missing_ok=True)
    folder.mkdir(parents=True, exist_ok=True)
    command = VERILATOR_BUILD + [
        "--build-jobs",
        str(cores),
        "-Mdir",
        str(folder.relative_to(ROOT)),
        "--top-module",
        test.top,
        "-f",
        values["filelist"],
    ] + build_words
    status = run_logged(command, log, time.monotonic() + 3600)
    if status != 0:
        return None, f"Verilator cannot build {test.top} for {test.name} (see {log.relative_to(ROOT)})"
    return folder / f"V{test.top}", None


def run_coverage_test(test, model, runtime_words, values, folder):
    start = time.monotonic()
    log = folder / "sim.log"
    data = folder / "coverage.dat"
    command = [
        str(model.relative_to(ROOT)),
        f"+verilator+seed+{test.seed}",
        f"+verilator+coverage+file+{data.relative_to(ROOT)}",
    ]
    if values["random"] != "-":
        command.append("+verilator+rand+reset+2")
    command += runtime_words
    status = run_logged(command, log, start + test.timeout)
    if status is None:
        return f"timed out after {test.timeout} s", start
    problem = judge_log(log)
    if status != 0:
        return f"model exited {status}" + (f", {problem}" if problem else ""), start
    if problem is None and not data.is_file():
        problem = "no coverage data written"
    return problem, start


def coverage_points(path):
    """Count coverage points by type and by design area from a merged data file."""
    counts = {}
    entry = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = entry.match(line)
        if not match:
            continue
        keys = dict(
            part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part
        )
        kind = keys.get("t", "")
        if kind not in ("line", "branch", "user"):
            continue
        hit = int(match.group(2)) > 0
        areas = ["all"]
        if keys.get("f", "").startswith("rtl/"):
            areas.append("rtl")
        for area in areas:
            total, covered = counts.get((area, kind), (0, 0))
            counts[(area, kind)] = (total + 1, covered + hit)
    return counts


def write_summary(counts, ran, path):
    lines = ["Coverage summary", "", f"tests run  {ran}", ""]
    lines.append(f"{'area':<6}{'kind':<8}{'covered':>9}{'points':>9}{'percent':>10}")
    for area in ("rtl", "all"):
        for kind in ("line", "branch", "user"):
            total, covered = counts.get((area, kind), (0, 0))
            percent = f"{100.0 * covered / total:.1f}" if total else "-"
            lines.append(f"{area:<6}{kind:<8}{covered:>9}{total:>9}{percent:>10}")
    path.write_text("\n".join(lines) + "\n")
    return lines


def coverage(tests, jobs, known, bench_folder):
    benches = testbench_modules(bench_folder)
    chosen = [test for test in tests if test.top in benches]
    if not chosen:
        say("coverage: no test has a top-level testbench top")
        return 1
    area = ROOT / "build/coverage"
    shutil.rmtree(area / "test", ignore_errors=True)
    area.mkdir(parents=True, exist_ok=True)

    # Prepare and build each distinct model once
    failures = []
    prepared = []
    models = {}
    for test in chosen:
        folder = prepare(test, "build/coverage/test")
        try:
            if test.problem:
                raise ValueError(test.problem)
            values = expand(test, folder)
            if not (ROOT / values["filelist"]).is_file():
                raise ValueError(f"file list {values['filelist']} is missing")
            problem = generate(test, values, folder, time.monotonic() + test.timeout)
            if problem:
                raise ValueError(problem)
            build_words, runtime_words = verilator_words(values)
        except (OSError, ValueError) as error:
            failures.append((test, str(error)))
            continue
        key_text = "\n".join([test.top, values["filelist"]] + build_words)
        key = hashlib.sha256(key_text.encode()).hexdigest()[:16]
        if key not in models:
            models[key] = build_model(key, test, values, build_words, jobs)
        model, problem = models[key]
        if problem:
            failures.append((test, problem))
            continue
        prepared.append((test, model, runtime_words, values, folder))

    # Run the models in parallel
    passed = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_coverage_test, *item): item[0] for item in prepared}
        for future in as_completed(futures):
            test = futures[future]
            problem, start = future.result()
            if problem:
                failures.append((test, problem))
            else:
                passed += 1
                say(f"PASS   {test.name}  ({time.monotonic() - start:.1f} s)")

    failed = 0
    for test, problem in failures:
        if test.name in known:
            say(f"KNOWN  {test.name}  {problem}")
        else:
            failed += 1
            say(f"FAIL   {test.name}  {problem}")

    # Merge and summarize
    data = sorted(str(p.relative_to(ROOT)) for p in (area / "test").glob("*/coverage.dat"))
    merged = area / "coverage.dat"
    merged.unlink(missing_ok=True)
    (area / "merge.log").unlink(missing_ok=True)
    if data:
        command = ["verilator_coverage", "--write", str(merged.relative_to(ROOT))] + data
        status = run_logged(command, area / "merge.log", time.monotonic() + 600)
        if status != 0:
            failed += 1
            say("FAIL   merge of coverage data (see build/coverage/merge.log)")
    counts = coverage_points(merged) if merged.is_file() else {}
    for line in write_summary(counts, len(data), area / "summary.txt"):
        say(line)
    say(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    global TEST_AREA, RTL_COPY
    parser = argparse.ArgumentParser(description="Run the tests of dv/tests.list and dv/**/*.list.")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("-t", "--tests", default="", help="name patterns (substring or glob)")
    parser.add_argument("--from", dest="lists", action="append", help="read only this list file")
    parser.add_argument("--list", action="store_true", help="list the selected tests and stop")
    parser.add_argument("--coverage", action="store_true", help="run testbench tests under Verilator")
    parser.add_argument("--bench-dir", default=str(TESTBENCH_DIR), help="folder of top-level testbenches")
    parser.add_argument("--test-dir", default=TEST_AREA, help="folder of the test folders")
    parser.add_argument("--rtl", help="copy of rtl/ that the file lists read instead")
    options = parser.parse_args()
    lists = [str(Path(name).resolve()) for name in options.lists or []]
    TEST_AREA = os.path.relpath(Path(options.test_dir).resolve(), ROOT)
    if options.rtl:
        RTL_COPY = os.path.relpath(Path(options.rtl).resolve(), ROOT)
    os.chdir(ROOT)

    tests, problems = parse_lists(lists)
    for problem in problems:
        say(f"LIST   {problem}")
    tests = select(tests, options.tests)
    known = read_known_failing()

    if options.list:
        for test in tests:
            say(f"{test.name:<32} {test.top:<20} seed {test.seed:<8} {test.where}")
        say(f"{len(tests)} tests")
        return 1 if problems else 0

    if options.coverage:
        status = coverage(tests, max(1, options.jobs), known, options.bench_dir)
        return 1 if problems else status

    # Resolve the simulator templates once for all workers
    for name in ("SIM_RUN_TEMPLATE", "SIM_RANDOM_TEMPLATE"):
        if not os.environ.get(name):
            os.environ[name] = make_variable(name)

    passed = failed = known_failed = 0
    jobs = max(1, options.jobs)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, test): test for test in tests}
        for future in as_completed(futures):
            test = futures[future]
            problem, start = future.result()
            elapsed = f"({time.monotonic() - start:.1f} s)"
            if problem is None:
                passed += 1
                note = "  listed as known failing" if test.name in known else ""
                say(f"PASS   {test.name}  {elapsed}{note}")
            elif test.name in known:
                known_failed += 1
                say(f"KNOWN  {test.name}  {problem}  {elapsed}")
            else:
                failed += 1
                say(f"FAIL   {test.name}  {problem}  {elapsed}  {TEST_AREA}/{test.name}")

    failed += len(problems)
    if not tests:
        say("no test ran")
    say(f"{known_failed} known failing")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
