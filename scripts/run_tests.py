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
COVERAGE_AREA = ROOT / "build/coverage"
COVERAGE_SKIPPED = ROOT / "dv/coverage/skipped.txt"
COVERAGE_CONTROL = ROOT / "dv/coverage/coverage.vlt"
COVERAGE_KNOWN = ROOT / "dv/coverage/known_failing.txt"
COVER_WAIVERS = ROOT / "dv/coverage/cover_waivers.txt"
COVERAGE_LIMIT = 90.0
ERROR_LINE = re.compile(r"^\s*(\[\d+\]\s*)?(%|\*\*\s*)?(error|fatal)(-[\w-]+)?\s*:", re.IGNORECASE)
SOURCE_SUFFIXES = (".v", ".sv", ".vh", ".svh", ".f", ".vlt")
BUILD_WORD = re.compile(r"^(-[DGI]\S+|\+define\+\S+|\+incdir\+\S+)$")

# The models are compiled at -O0. At -Os the compiler of the top-level model
# grew to about 10 GB and ran for over an hour, and -O1 still took several
# times as long to build as the tests take to run.
VERILATOR = [
    "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
MODEL_MAKE = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
SWITCH = re.compile(r"^(VM_(?!PARALLEL_BUILDS)\w+ = \d+|VERILATOR_ROOT = .*|  -\S+ \\)$")

lock = threading.RLock()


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
    warning = re.compile(os.environ["SIM_FAIL_WARNINGS"]) if os.environ.get("SIM_FAIL_WARNINGS") else None
    problem = next((f"log has '{line.strip()}'" for line in lines
                    if "TEST FAILED" in line or ERROR_LINE.match(line) or (warning and warning.search(line))), None)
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
    """Simulator command templates and failing warnings from the make variables, unless set already."""
    names = ("SIM_RUN_TEMPLATE", "SIM_RANDOM_TEMPLATE", "SIM_FAIL_WARNINGS")
    for name in names:
        if not os.environ.get(name):
            result = subprocess.run(["make", "--no-print-directory", "-s", f"print-{name}"],
                                    cwd=ROOT, capture_output=True, text=True)
            os.environ[name] = result.stdout.strip() if result.returncode == 0 else ""
    return all(os.environ[name] for name in names)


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
# Models are built one at a time, so that memory stays bounded, and the tests
# of a model start as soon as it is built.


def build_words(test):
    words = shlex.split(test["args"])
    pairs = [first + second for first, second in zip(words, words[1:]) if first in ("-G", "-D", "-I")]
    return tuple(sorted([word for word in words if BUILD_WORD.match(word)] + pairs))


def runtime_objects(folder, top):
    """Verilator runtime files the model links, and the folder they are shared in."""
    classes = (folder / f"V{top}_classes.mk").read_text()
    blocks = re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:[ \t]+\S+ \\\n)*)", classes, re.MULTILINE)
    names = [name for block in blocks for name in re.findall(r"(\S+) \\", block)]
    switches = [line for path in (folder / f"V{top}.mk", folder / f"V{top}_classes.mk")
                for line in path.read_text().splitlines() if SWITCH.match(line)]
    key = hashlib.sha256("\n".join(MODEL_MAKE + switches).encode()).hexdigest()[:12]
    return [f"{name}.o" for name in names], COVERAGE_AREA / "obj" / f"runtime-{key}"


def build_model(top, filelist, words, jobs):
    key = hashlib.sha256(" ".join(VERILATOR + MODEL_MAKE + [top, filelist] + words).encode()).hexdigest()[:12]
    folder = COVERAGE_AREA / "obj" / f"{top}-{key}"
    model = folder / f"V{top}"
    sources = [path for base in ("rtl", "dv") for path in (ROOT / base).rglob("*") if path.suffix in SOURCE_SUFFIXES]
    if model.is_file() and model.stat().st_mtime > max(path.stat().st_mtime for path in sources):
        return model, None
    folder.mkdir(parents=True, exist_ok=True)
    log = folder.with_suffix(".log")
    log.unlink(missing_ok=True)
    start = time.monotonic()

    # Verilate
    command = VERILATOR + ["--build-jobs", str(jobs), "-Mdir", rel(folder), "--top-module", top,
                           rel(COVERAGE_CONTROL), "-f", filelist] + words
    status = run_logged(["/usr/bin/time", "-v"] + command, log, 3600)

    # Runtime library
    # Every model compiles the same Verilator runtime with the same flags, so
    # the objects of the first model are copied into the later ones. The copy
    # is newer than the model's makefile, which make would otherwise rebuild
    # them for.
    objects, shared = [], []
    if status == 0:
        objects, runtime = runtime_objects(folder, top)
        shared = [name for name in objects if (runtime / name).is_file()]
        for name in shared:
            shutil.copyfile(runtime / name, folder / name)

    # Compile and link
    if status == 0:
        command = ["make", "-C", rel(folder), "-f", f"V{top}.mk", "-j", str(jobs)] + MODEL_MAKE
        status = run_logged(["/usr/bin/time", "-v"] + command, log, 3600 - (time.monotonic() - start))
    if status == 0 and len(shared) < len(objects):
        runtime.mkdir(parents=True, exist_ok=True)
        for name in objects:
            shutil.copyfile(folder / name, runtime / f"{name}.part")
            os.replace(runtime / f"{name}.part", runtime / name)

    text = log.read_text()
    seconds = sum(float(user) + float(system) for user, system in
                  re.findall(r"User time \(seconds\): ([\d.]+)\s+System time \(seconds\): ([\d.]+)", text))
    peak = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", text)
    say(f"BUILD  {top} {' '.join(words)}  ({time.monotonic() - start:.0f} s, {seconds:.0f} s of processor time, "
        f"peak {max(int(value) for value in peak) // 1024 if peak else '?'} MiB per process)")
    return (model, None) if status == 0 and model.is_file() else (None, f"Verilator build failed (see {rel(log)})")


def run_covered(test, model):
    start = time.monotonic()
    try:
        values, problem = prepare(test, rel(COVERAGE_AREA / "test"))
        if problem:
            return problem, start
        data = values["folder"] / "coverage.dat"
        # A failed assertion would stop the model before it writes its coverage
        command = [str(model), f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{rel(data)}",
                   "+verilator+error+limit+1000000"]
        command += ["+verilator+rand+reset+2"] if values["random"] != "-" else []
        command += [word for word in values["args"] if word.startswith("+") and not BUILD_WORD.match(word)]
        log = values["folder"] / "sim.log"
        problem = judge(log, run_logged(command, log, values["timeout"]))
        return problem or (None if data.is_file() else "no coverage data written"), start
    except (OSError, ValueError, KeyError) as error:
        return f"runner error: {error}", start


def run_models(tests, jobs, build_jobs, finish):
    """Names of the tests that passed."""
    shutil.rmtree(COVERAGE_AREA / "test", ignore_errors=True)
    models, passed, futures = {}, [], []
    for test in tests:
        models.setdefault((test["top"], test["filelist"], build_words(test)), []).append(test)

    def job(test, model):
        problem, start = run_covered(test, model)
        if finish(test, problem, time.monotonic() - start):
            passed.append(test["name"])

    # Models with the most tests are built first, so that their tests run
    # while the other models build
    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for (top, filelist, words), group in sorted(models.items(), key=lambda item: -len(item[1])):
            model, problem = build_model(top, filelist, list(words), build_jobs)
            for test in group:
                if problem:
                    finish(test, problem, 0.0)
                else:
                    futures.append(pool.submit(job, test, model))
    for future in futures:
        future.result()
    return passed


def read_points(path):
    """Keys and count of every point in a verilator_coverage file, and a problem."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        pairs = [part.split("\x02", 1) for part in match.group(1).split("\x01") if part] if match else []
        if match and all(len(pair) == 2 for pair in pairs):
            points.append((dict(pairs), int(match.group(2))))
        elif line.strip() and not line.startswith("#"):
            return points, f"{rel(path)}:{number} not understood"
    return points, None


def merge(passed):
    data = [rel(COVERAGE_AREA / "test" / name / "coverage.dat") for name in sorted(passed)]
    merged = COVERAGE_AREA / "coverage.dat"
    merged.unlink(missing_ok=True)
    (COVERAGE_AREA / "merge.log").unlink(missing_ok=True)
    if not data:
        return [], "no test passed, so no coverage data was merged"
    status = run_logged(["verilator_coverage", "--write", rel(merged)] + data, COVERAGE_AREA / "merge.log", 600)
    if status != 0 or not merged.is_file():
        return [], f"coverage data not merged (see {rel(COVERAGE_AREA / 'merge.log')})"
    say(f"MERGE  {len(data)} coverage files into {rel(merged)}")
    return read_points(merged)


def rtl_report(points):
    """Line and branch table of the RTL files, and the problems."""
    places = {}
    for keys, count in points:
        if keys.get("t") in ("line", "branch") and re.fullmatch(r"(.*/)?rtl/\w+\.v", keys.get("f", "")):
            place = (Path(keys["f"]).name, keys["t"], keys.get("l"), keys.get("n"), keys.get("o"))
            places[place] = places.get(place, False) or count > 0
    figures = {}
    for (name, kind, *_), hit in places.items():
        counts = figures.setdefault(name, {"line": [0, 0], "branch": [0, 0]})[kind]
        counts[0] += hit
        counts[1] += 1
    total = {kind: [sum(counts[kind][index] for counts in figures.values()) for index in (0, 1)]
             for kind in ("line", "branch")}

    lines = [f"{'file':<26}{'lines':>12}{'%':>8}{'branches':>12}{'%':>8}"]
    for name, counts in sorted(figures.items()) + [("all RTL", total)]:
        cells = [f"{f'{hit}/{points}':>12}" + (f"{100 * hit / points:>8.1f}" if points else f"{'-':>8}")
                 for hit, points in counts.values()]
        low = any(points and 100 * hit < COVERAGE_LIMIT * points for hit, points in counts.values())
        lines.append(f"{name:<26}{''.join(cells)}" + ("  below limit" if low else ""))

    problems = [f"{kind} coverage {100 * hit / points if points else 0:.1f}% of all RTL, "
                f"below the limit of {COVERAGE_LIMIT:.0f}%"
                for kind, (hit, points) in total.items() if not points or 100 * hit < COVERAGE_LIMIT * points]
    return lines, problems


def cover_report(points, waivers):
    """Count of every cover point by name, and the problems."""
    counts, places, problems = {}, {}, []
    for keys, count in points:
        if keys.get("t") == "user":
            name, named = keys.get("o", ""), keys.get("o", "").startswith("c_")
        elif keys.get("t") == "covergroup":
            name = keys.get("h", "")
            named = re.fullmatch(r"kay_cover_\w+\.\w+\.\S+", name) is not None
        else:
            continue
        place = f"{keys.get('f')}:{keys.get('l')}"
        if not named:
            problems.append(f"cover point {name} at {place} is not named by the convention")
        counts[name] = counts.get(name, 0) + count
        places.setdefault(name, set()).add(place)
    problems += [f"cover point {name} is defined at {' and '.join(sorted(where))}"
                 for name, where in places.items() if len(where) > 1]
    problems += [f"{rel(COVER_WAIVERS)}: {pattern} names no cover point"
                 for pattern in waivers if not any(fnmatch.fnmatchcase(name, pattern) for name in counts)]
    problems += [] if counts else ["no cover point in the merged data"]

    lines = []
    for name, count in sorted(counts.items()):
        reason = next((reason for pattern, reason in waivers.items() if fnmatch.fnmatchcase(name, pattern)), None)
        note = "" if reason is None else f"  waived: {reason}" if count == 0 else "  hit, listed as waived"
        lines.append(f"{name:<60}{count:>10}{note}")
        if count == 0 and reason is None:
            problems.append(f"cover point {name} has no hit")
    return lines, sorted(set(problems), key=problems.index)


def coverage_reports(passed, waivers):
    points, problem = merge(passed)
    table, problems = rtl_report(points)
    covers, cover_problems = cover_report(points, waivers)
    (COVERAGE_AREA / "summary.txt").write_text("\n".join(table + [f"{len(passed)} coverage files merged"]) + "\n")
    (COVERAGE_AREA / "cover_points.txt").write_text("\n".join(covers) + "\n")
    for line in [f"COVER  {line}" for line in covers] + table:
        say(line)
    say(f"figures in {rel(COVERAGE_AREA / 'summary.txt')}, cover points in {rel(COVERAGE_AREA / 'cover_points.txt')}")
    return ([problem] if problem else []) + problems + cover_problems


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def read_reasons(path, names, problems):
    """Entries of a coverage list, each a name or glob with its reason."""
    entries = read_names(path)
    for pattern, reason in entries.items():
        if not reason:
            problems.append(f"{rel(path)}: {pattern} has no reason")
        if names is not None and not any(fnmatch.fnmatchcase(name, pattern) for name in names):
            problems.append(f"{rel(path)}: {pattern} names no test")
    return entries


def main():
    parser = argparse.ArgumentParser(description="Run the tests of dv/tests.list and dv/**/*.list.")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("-t", "--tests", default="", help="name patterns, substring or glob")
    parser.add_argument("--from", dest="lists", action="append", default=[], help="read only this list")
    parser.add_argument("--coverage", action="store_true", help="run the tests in Verilator models with coverage")
    parser.add_argument("--build-jobs", type=int, default=0, help="compiler jobs of a coverage model (-j by default)")
    parser.add_argument("--test-dir", default="build/test", help="folder of the test folders")
    parser.add_argument("--rtl", help="copy of rtl/ that the file lists read instead")
    options = parser.parse_args()
    area = rel(COVERAGE_AREA / "test") if options.coverage else rel(Path(options.test_dir).resolve())
    rtl_copy = rel(Path(options.rtl).resolve()) if options.rtl else None
    tests, problems = read_lists([str(Path(name).resolve()) for name in options.lists])
    known = read_names(KNOWN_FAILING)
    os.chdir(ROOT)

    if options.coverage:
        problems += [f"{rel(path)} is missing" for path in (COVERAGE_SKIPPED, COVERAGE_CONTROL, COVER_WAIVERS)
                     if not path.is_file()]
        names = [test["name"] for test in tests]
        skipped = read_reasons(COVERAGE_SKIPPED, names, problems)
        known.update(read_reasons(COVERAGE_KNOWN, names, problems))
        waivers = read_reasons(COVER_WAIVERS, None, problems)
        tests = [test for test in tests if not any(fnmatch.fnmatchcase(test["name"], skip) for skip in skipped)]
    tests = select(tests, options.tests)
    for problem in problems:
        say(f"LIST   {problem}")
    if not options.coverage and not sim_templates():
        problems.append("make gives no simulator command or failing warnings")
        say("LIST   make gives no simulator command or failing warnings")
        tests = []

    counts = {"passed": 0, "known": 0, "failed": len(problems)}
    start = time.monotonic()

    def finish(test, problem, elapsed):
        listed = any(fnmatch.fnmatchcase(test["name"], pattern) for pattern in known)
        with lock:
            if problem is None:
                counts["passed"] += 1
                say(f"PASS   {test['name']}  ({elapsed:.1f} s)" + ("  listed as known failing" if listed else ""))
            elif listed:
                counts["known"] += 1
                say(f"KNOWN  {test['name']}  {problem}  ({elapsed:.1f} s)")
            else:
                counts["failed"] += 1
                say(f"FAIL   {test['name']}  {problem}  ({elapsed:.1f} s)  {area}/{test['name']}")
        return problem is None

    if options.coverage:
        passed = run_models(tests, options.jobs, options.build_jobs or options.jobs, finish)
        for problem in coverage_reports(passed, waivers):
            counts["failed"] += 1
            say(f"FAIL   {problem}")
    else:
        with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            futures = {pool.submit(run_test, test, area, rtl_copy): test for test in tests}
            for future in as_completed(futures):
                problem, began = future.result()
                finish(futures[future], problem, time.monotonic() - began)

    if not tests:
        say("no test ran")
    say(f"{counts['known']} known failing, {time.monotonic() - start:.0f} s")
    say(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
