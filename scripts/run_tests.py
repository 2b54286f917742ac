#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Test list runner with coverage builds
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
FIELDS = ("name", "filelist", "top", "seed", "generator", "args", "random")
KNOWN_FAILING = ROOT / "dv/known_failing.txt"
COVERAGE_TESTS = ROOT / "dv/coverage/tests.txt"
COVERAGE_CONTROL = ROOT / "dv/coverage/coverage.vlt"
COVERAGE_KNOWN = ROOT / "dv/coverage/known_failing.txt"
ERROR_LINE = re.compile(r"^\s*(\[\d+\]\s*)?(%|\*\*\s*)?(error|fatal)(-[\w-]+)?\s*:", re.IGNORECASE)
SOURCE_SUFFIXES = (".v", ".sv", ".vh", ".svh", ".f", ".vlt")
BUILD_WORD = re.compile(r"^(-[DGI]\S+|\+define\+\S+|\+incdir\+\S+)$")

# The models are compiled at -O0. At -Os the compiler of the top-level model
# grew to about 10 GB and ran for over an hour, and -O1 still took several
# times as long to build as the tests take to run.
VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]

lock = threading.Lock()


def say(text):
    with lock:
        print(text, flush=True)


def rel(path):
    return os.path.relpath(path, ROOT)


# ----------------------------------------------------------------------------
# Lists
# ----------------------------------------------------------------------------


def read_lists(chosen):
    paths = [ROOT / "dv/tests.list"] + sorted(set((ROOT / "dv").rglob("*.list")) - {ROOT / "dv/tests.list"})
    paths = [Path(name).resolve() for name in chosen] if chosen else paths
    tests, problems, seen = [], [], {}
    for path in paths:
        if not path.is_file():
            problems.append(f"{rel(path)}: no such list")
            continue
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            where = f"{rel(path)}:{number}"
            if len(fields) != len(FIELDS) or not re.fullmatch(r"[\w.+-]+", fields[0]) or not fields[3].isdigit():
                problems.append(f"{where}: not a test line")
            elif fields[0] in seen:
                problems.append(f"{where}: {fields[0]} already defined at {seen[fields[0]]}")
            else:
                seen[fields[0]] = where
                tests.append(dict(zip(FIELDS, fields), where=where, list=rel(path)))
    return tests, problems


def read_names(path):
    names = {}
    if path.is_file():
        for raw in path.read_text().splitlines():
            name, _, reason = raw.split("#", 1)[0].strip().partition(" ")
            if name:
                names[name] = reason.strip()
    return names


def select(tests, patterns):
    words = [word for word in re.split(r"[,\s]+", patterns or "") if word]
    if not words:
        return tests
    globbed = lambda name, word: fnmatch.fnmatchcase(name, word) if set(word) & set("*?[") else word in name
    return [test for test in tests if any(globbed(test["name"], word) for word in words)]


# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------


def run_logged(command, log, limit, shell=False):
    """Exit code of the command, or None after the time limit."""
    with open(log, "a") as out:
        out.write(f"$ {command if shell else shlex.join(command)}\n")
        out.flush()
        process = subprocess.Popen(command, cwd=ROOT, shell=shell, executable="/bin/bash" if shell else None,
                                   stdin=subprocess.DEVNULL, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=max(1, limit))
        except subprocess.TimeoutExpired:
            # Kill the whole group so that a wrapped simulator does not linger
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write("\nkilled after the time limit\n")
            return None


def judge(log, status):
    lines = log.read_text(errors="replace").splitlines()[1:]
    problem = next((f"log has '{line.strip()}'" for line in lines
                    if "TEST FAILED" in line or ERROR_LINE.match(line)), None)
    if problem is None and not any("TEST PASSED" in line for line in lines):
        problem = "no 'TEST PASSED' line"
    if status is None:
        return "timed out" + (f", {problem}" if problem != "no 'TEST PASSED' line" else "")
    if status != 0:
        return f"simulator exited {status}" + (f", {problem}" if problem else "")
    return problem


def redirect(filelist, folder, rtl_copy, written):
    """Write the file list again with rtl/ read from the copy, nested lists too."""
    if filelist not in written:
        written[filelist] = rel(folder / f"design_{len(written)}.f")
        lines = []
        for raw in (ROOT / filelist).read_text().splitlines():
            words = [re.sub(r"(^|\+)rtl(?=/|$|\+)", r"\g<1>" + rtl_copy, word) for word in raw.split("//", 1)[0].split()]
            words = [redirect(word, folder, rtl_copy, written) if before == "-f" else word
                     for before, word in zip([""] + words, words)]
            lines.append(" ".join(words))
        (ROOT / written[filelist]).write_text("\n".join(lines) + "\n")
    return written[filelist]


def prepare(test, area, rtl_copy=None):
    """Fresh folder, checked fields and generator output. Return (values, problem)."""
    folder = ROOT / area / test["name"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    values = {field: test[field].replace("$BUILD", rel(folder)) for field in FIELDS}
    words = shlex.split(values["args"])
    limits = [int(word[8:]) for word in words if re.fullmatch(r"timeout=\d+", word)]
    values.update(args=[word for word in words if not re.fullmatch(r"timeout=\d+", word)],
                  timeout=limits[-1] if limits else 600, folder=folder)
    if not (ROOT / values["filelist"]).is_file():
        return values, f"file list {values['filelist']} is missing"
    if rtl_copy:
        values["filelist"] = redirect(values["filelist"], folder, rtl_copy, {})
    if values["generator"] != "-":
        status = run_logged(values["generator"], folder / "gen.log", values["timeout"], shell=True)
        if status != 0:
            return values, "generator timed out" if status is None else f"generator exited {status}"
        outputs = [word.split("=", 1)[1] for word in values["args"] if re.match(rf"\+\w+={re.escape(rel(folder))}", word)]
        missing = [path for path in outputs if not (ROOT / path).exists()]
        if missing or not any(path.name != "gen.log" for path in folder.iterdir()):
            return values, f"generator output missing ({', '.join(missing) or 'nothing written'})"
    return values, None


def sim_templates():
    """Simulator command templates from the make variables, unless set already."""
    for name in ("SIM_RUN_TEMPLATE", "SIM_RANDOM_TEMPLATE"):
        if not os.environ.get(name):
            result = subprocess.run(["make", "--no-print-directory", "-s", f"print-{name}"],
                                    cwd=ROOT, capture_output=True, text=True)
            os.environ[name] = result.stdout.strip() if result.returncode == 0 else ""
    return all(os.environ[name] for name in ("SIM_RUN_TEMPLATE", "SIM_RANDOM_TEMPLATE"))


def sim_command(values, seed):
    random = []
    if values["random"] != "-":
        random = [word.replace("{module}", values["random"]).replace("{seed}", seed)
                  for word in shlex.split(os.environ["SIM_RANDOM_TEMPLATE"])]
    command = []
    for word in shlex.split(os.environ["SIM_RUN_TEMPLATE"]):
        fills = {"{args}": values["args"], "{random}": random}
        command += fills.get(word, [word.replace("{filelist}", values["filelist"])
                                    .replace("{top}", values["top"]).replace("{seed}", seed)])
    return command


def run_test(test, area, rtl_copy):
    start = time.monotonic()
    try:
        values, problem = prepare(test, area, rtl_copy)
        if problem:
            return problem, start
        log = values["folder"] / "sim.log"
        status = run_logged(sim_command(values, test["seed"]), log, start + values["timeout"] - time.monotonic())
        return judge(log, status), start
    except (OSError, ValueError, KeyError) as error:
        return f"runner error: {error}", start


# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# One Verilator model per testbench and build words, shared by its tests.
# Models are built one at a time, so that memory stays bounded.


def build_model(values, build_words, jobs):
    key = hashlib.sha256(" ".join(VERILATOR + [values["top"], values["filelist"]] + build_words).encode())
    key = key.hexdigest()[:12]
    folder = ROOT / "build/coverage/obj" / f"{values['top']}-{key}"
    model = folder / f"V{values['top']}"
    sources = [path for base in ("rtl", "dv") for path in (ROOT / base).rglob("*") if path.suffix in SOURCE_SUFFIXES]
    newest = max(path.stat().st_mtime for path in sources)
    if model.is_file() and model.stat().st_mtime > newest:
        return model, None
    folder.mkdir(parents=True, exist_ok=True)
    command = VERILATOR + ["--build-jobs", str(jobs), "-Mdir", rel(folder), "--top-module", values["top"],
                           rel(COVERAGE_CONTROL), "-f", values["filelist"]] + build_words
    start = time.monotonic()
    status = run_logged(["/usr/bin/time", "-v"] + command, folder.with_suffix(".log"), 3600)
    peak = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", folder.with_suffix(".log").read_text())
    say(f"BUILD  {values['top']} {' '.join(build_words)}  ({time.monotonic() - start:.0f} s, "
        f"peak {int(peak[-1]) // 1024 if peak else '?'} MiB per process)")
    if status != 0:
        return None, f"Verilator build failed (see {rel(folder.with_suffix('.log'))})"
    return model, None


def run_covered(test, model, values, runtime_words):
    start = time.monotonic()
    data = values["folder"] / "coverage.dat"
    # A failed assertion would stop the model before it writes its coverage
    command = [str(model), f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{rel(data)}",
               "+verilator+error+limit+1000000"]
    command += ["+verilator+rand+reset+2"] if values["random"] != "-" else []
    log = values["folder"] / "sim.log"
    problem = judge(log, run_logged(command + runtime_words, log, values["timeout"]))
    return problem or (None if data.is_file() else "no coverage data written"), start


def unit_figures(path):
    """Covered and total points per RTL file, each place counted once over instances and builds."""
    points = {}
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        keys = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part) if match else {}
        if keys.get("t") in ("line", "branch") and re.match(r"^(.*/)?rtl/\w+\.v$", keys.get("f", "")):
            place = (Path(keys["f"]).name, keys["t"], keys.get("l"), keys.get("n"), keys.get("o"), keys.get("bin"))
            points[place] = points.get(place, False) or int(match.group(2)) > 0
    figures = {}
    for (name, kind, *_), hit in points.items():
        counts = figures.setdefault(name, {"line": [0, 0], "branch": [0, 0]})[kind]
        counts[0] += hit
        counts[1] += 1
    return figures


def report(figures, ran, path):
    total = {kind: [sum(counts[kind][index] for counts in figures.values()) for index in (0, 1)]
             for kind in ("line", "branch")}
    lines = [f"{'file':<26}{'lines':>14}{'%':>7}{'branches':>14}{'%':>7}"]
    for name, counts in sorted(figures.items()) + [("all RTL", total)]:
        cells = [f"{hit:>7}/{points:<6}" + (f"{100 * hit / points:>7.1f}" if points else f"{'-':>7}")
                 for hit, points in counts.values()]
        lines.append(f"{name:<26}{''.join(cells)}")
    path.write_text("\n".join(lines + [f"{ran} coverage files merged"]) + "\n")
    return lines + [f"{ran} coverage files merged, figures in {rel(path)}"]


def coverage_models(tests, build_jobs):
    """Generator output and a model for each test, built one model at a time."""
    shutil.rmtree(ROOT / "build/coverage/test", ignore_errors=True)
    ready, failures = [], []
    for test in tests:
        try:
            values, problem = prepare(test, "build/coverage/test")
            words = values["args"]
            build_words = [word for word in words if BUILD_WORD.match(word)]
            build_words += [first + second for first, second in zip(words, words[1:]) if first in ("-G", "-D", "-I")]
            model, problem = (None, problem) if problem else build_model(values, build_words, build_jobs)
        except (OSError, ValueError) as error:
            problem = f"runner error: {error}"
        if problem:
            failures.append((test, problem))
        else:
            runtime_words = [word for word in words if word.startswith("+") and not BUILD_WORD.match(word)]
            ready.append((test, model, values, runtime_words))
    return ready, failures


def merge_coverage():
    area = ROOT / "build/coverage"
    data = sorted(rel(path) for path in (area / "test").glob("*/coverage.dat"))
    merged = area / "coverage.dat"
    merged.unlink(missing_ok=True)
    (area / "merge.log").unlink(missing_ok=True)
    status = run_logged(["verilator_coverage", "--write", rel(merged)] + data, area / "merge.log", 600) if data else 1
    for line in report(unit_figures(merged) if merged.is_file() else {}, len(data), area / "summary.txt"):
        say(line)
    return None if status == 0 and merged.is_file() else "coverage data not merged (see build/coverage/merge.log)"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="Run the tests of dv/tests.list and dv/**/*.list.")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("-t", "--tests", default="", help="name patterns, substring or glob")
    parser.add_argument("--from", dest="lists", action="append", default=[], help="read only this list")
    parser.add_argument("--coverage", action="store_true", help="run the tests of dv/coverage/tests.txt in Verilator")
    parser.add_argument("--build-jobs", type=int, default=0, help="compiler jobs of a coverage model (-j by default)")
    parser.add_argument("--test-dir", default="build/test", help="folder of the test folders")
    parser.add_argument("--rtl", help="copy of rtl/ that the file lists read instead")
    options = parser.parse_args()
    area = "build/coverage/test" if options.coverage else rel(Path(options.test_dir).resolve())
    rtl_copy = rel(Path(options.rtl).resolve()) if options.rtl else None
    tests, problems = read_lists([str(Path(name).resolve()) for name in options.lists])
    known = read_names(KNOWN_FAILING)
    os.chdir(ROOT)

    if options.coverage:
        wanted = read_names(COVERAGE_TESTS)
        known.update(read_names(COVERAGE_KNOWN))
        problems += [f"{rel(COVERAGE_TESTS)}: {name} is in no list" for name in sorted(set(wanted) - {t["name"] for t in tests})]
        problems += [f"{rel(path)} is missing" for path in (COVERAGE_TESTS, COVERAGE_CONTROL) if not path.is_file()]
        tests = [test for test in tests if test["name"] in wanted]
    tests = select(tests, options.tests)
    for problem in problems:
        say(f"LIST   {problem}")
    if not options.coverage and not sim_templates():
        problems.append("make gives no simulator command")
        say("LIST   make gives no simulator command")
        tests = []

    counts = {"passed": 0, "known": 0, "failed": len(problems)}
    start = time.monotonic()

    def finish(test, problem, elapsed):
        if problem is None:
            counts["passed"] += 1
            say(f"PASS   {test['name']}  ({elapsed:.1f} s)" + ("  listed as known failing" if test["name"] in known else ""))
        elif test["name"] in known:
            counts["known"] += 1
            say(f"KNOWN  {test['name']}  {problem}  ({elapsed:.1f} s)")
        else:
            counts["failed"] += 1
            say(f"FAIL   {test['name']}  {problem}  ({elapsed:.1f} s)  {area}/{test['name']}")

    if options.coverage:
        ready, failures = coverage_models(tests, options.build_jobs or options.jobs)
        for test, problem in failures:
            finish(test, problem, 0.0)
        work = [(run_covered, item) for item in ready]
    else:
        work = [(run_test, (test, area, rtl_copy)) for test in tests]
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(function, *arguments): arguments[0] for function, arguments in work}
        for future in as_completed(futures):
            problem, began = future.result()
            finish(futures[future], problem, time.monotonic() - began)
    if options.coverage:
        problem = merge_coverage()
        if problem:
            finish({"name": "merge"}, problem, 0.0)

    if not tests:
        say("no test ran")
    say(f"{counts['known']} known failing, {time.monotonic() - start:.0f} s")
    say(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
