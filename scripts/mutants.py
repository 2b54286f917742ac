#!/usr/bin/env python3
# ============================================================================
# mutants.py
# One-line RTL mutants: draw, apply and run
# ============================================================================

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv/mutants/mutants.tsv"
PROOFS = ROOT / "dv/mutants/equivalence/proofs.tsv"
EQY = os.environ.get("EQY", "eqy")
AREA = ROOT / "build/mutants"
BASELINE = AREA / "baseline"
COLUMNS = ("id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "result", "waiver")
KINDS = ("control", "datapath")

# Unit, kind, test that should catch a fault, and the unit's files
UNITS = [
    ("ingress judgement", "control", "ingress", "kay_ingress"),
    ("lookup arbiter", "control", "ingress", "kay_lookup_arb"),
    ("arbiter", "control", "primitives", "kay_rr_arb"),
    ("FIFO", "control", "primitives", "kay_fifo"),
    ("tracker", "control", "tracker_default", "kay_chunk_tracker kay_tracker_slots kay_tracker_groups kay_tracker_decide kay_tracker_links"),
    ("completion", "control", "tracker_default", "kay_completion kay_completion_timer kay_completion_request kay_completion_finish kay_completion_local"),
    ("completion", "control", "completion_tree", "kay_completion_tree kay_completion_link"),
    ("replicator", "control", "egress_default", "kay_replicator"),
    ("replicator", "control", "egress_workport", "kay_work_port"),
    ("replicator", "control", "egress_marks", "kay_work_marks"),
    ("control", "control", "control", "kay_control kay_group_table kay_load_check"),
    ("registers", "control", "control", "kay_regs"),
    ("statistics", "control", "control", "kay_stats kay_stats_port kay_stats_port2 kay_stats_group kay_stats_rmw kay_stats_record kay_first_error"),
    ("lane scheduling", "control", "bank_sched", "kay_bank_sched kay_lane"),
    ("lane scheduling", "control", "top_one_group", "kay_phase"),
    ("egress sequencing", "control", "egress_default", "kay_egress kay_egress_sender"),
    ("adder", "datapath", "fp32_add", "kay_fp32_add"),
    ("upcast", "datapath", "upcast", "kay_upcast kay_upcast_elem"),
    ("downcast", "datapath", "downcast", "kay_downcast kay_downcast_elem"),
    ("sat check", "datapath", "downcast", "kay_sat_check kay_sat_check_elem"),
    ("SECDED", "datapath", "secded", "kay_secded_enc kay_secded_dec"),
    ("bank forwarding", "datapath", "acc_bank", "kay_acc_bank"),
    ("exact grid", "datapath", "exact_grid", "kay_exact_grid"),
    ("exact adder", "datapath", "exact_add", "kay_exact_add"),
    ("exact conversion", "datapath", "exact_round", "kay_exact_round"),
    ("packet buffer", "datapath", "ingress", "kay_pkt_buffer"),
    ("result copy", "datapath", "egress_default", "kay_egress_copy kay_result_xbar"),
    ("rotator", "datapath", "bank_sched", "kay_rotator"),
    ("chunk owner", "datapath", "owner", "kay_owner"),
]
FILE_UNIT = {f"{name}.v": unit[:3] for unit in UNITS for name in unit[3].split()}

# Top-level wiring and the RAM wrapper hold no logic of their own
SKIPPED = {"kay_inr.v", "kay_ram_1r1w.v"}

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
# Each takes the line without its comment, the column where its logic starts
# and the reset values of the file, and returns the changed line or None. It
# changes the leftmost place where it applies, never in a replication count.

LABEL = r"(?:[`\w']+(?:\s*,\s*[`\w']+)*\s*:\s+)?"
ASSIGN = re.compile(rf"^\s*{LABEL}(assign\s+|(wire|reg)\b(\s+signed)?\s*(\[[^\]]*\]\s*)?)?"
                    r"(?P<lhs>[\w`]+(\[[^\]]*\])*|\{[^}]*\})\s*(?P<op><=|=)(?!=)\s*")
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|inout|parameter|localparam|integer|genvar|for|module)\b")
LITERAL = re.compile(r"\b(\d+)'([sS]?)([bodhBODH])([0-9a-fA-F_]+)\b")
REPLICATION = re.compile(r"(?<=\{)\s*(\([^()]*\)|\w+)\s*(?=\{)")
INDEX = re.compile(r"(?<=\[)[^\[\]]*(?=\])")


def blank(text, *patterns):
    for pattern in patterns:
        text = pattern.sub(lambda match: " " * len(match.group()), text)
    return text


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def swap(pattern, table, *hidden):
    def operator(line, start, resets):
        match = re.compile(pattern).search(blank(line, REPLICATION, *hidden), start)
        return match and line[: match.start(1)] + table[match.group(1)] + line[match.end(1):]
    return operator


def invert_condition(line, start, resets):
    match = IF_LINE.match(line)
    end = closing(line, match.end() - 1) if match else None
    return end and line[: match.end()] + f"!({line[match.end():end]})" + line[end:]


def constant_bit(line, start, resets):
    match = LITERAL.search(blank(line, REPLICATION), start)
    if not match:
        return None
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]) ^ 1
    digits = format(value, {"b": "b", "o": "o", "d": "d", "h": "X" if re.search("[A-F]", digits) else "x"}[base.lower()])
    return line[: match.start()] + f"{width}'{signed}{base}{digits}" + line[match.end():]


def drop_or_term(line, start, resets):
    term = r"~?!?[\w`']+(\[[^\]]*\])*|\([^()]*\)"
    match = re.compile(rf"(?<=[\w)\]]) \|\|? ({term})(?=\s*(\|\|?|;|\)|\?|,|$))").search(line, start)
    return match and line[: match.start()] + line[match.end():]


def reset_value(line, start, resets):
    match = ASSIGN.match(line)
    value = match and match.group("op") == "<=" and line.endswith(";") and resets.get(match.group("lhs"))
    return value and value != line[start:-1].strip() and line[:start] + value + ";"


def off_by_one(line, start, resets):
    indexed = blank(line, INDEX)
    for match in re.finditer(r"\b(\d+)'[sS]?[dD](\d+)\b|\[(\d+)\]|(?<![\w'.])(\d+)(?![\w'.])", blank(line, REPLICATION)):
        if match.start() < start or (match.group(4) and indexed[match.start(4)] == " "):
            continue
        group = next(group for group in (2, 3, 4) if match.group(group))
        value = int(match.group(group)) + (-1 if group == 3 else 1)
        value = value + 2 if value < 0 else value - 2 if group == 2 and value >> int(match.group(1)) else value
        return line[: match.start(group)] + str(value) + line[match.end(group):]
    return None


def stuck_select(line, start, resets):
    mark = line.find("?", start)
    first, depth = mark, 0
    while first > start and mark > 0:
        depth += {")": 1, "(": -1}.get(line[first - 1], 0)
        if depth < 0 or (depth == 0 and line[first - 1] in "?:,"):
            break
        first -= 1
    condition = line[first:mark].strip() if mark > 0 else ""
    return condition not in ("", "1'b0") and line[:first] + line[first:mark].replace(condition, "1'b0") + line[mark:]


def drop_not(line, start, resets):
    match = re.compile(r"(?<!\^)[!~](?![=&|^])").search(line, start)
    return match and line[: match.start()] + line[match.end():]


def invert_value(line, start, resets):
    return ASSIGN.match(line) and line.endswith(";") and line[:start] + f"~({line[start:-1].strip()});"


OPERATORS = [
    ("invert-condition", invert_condition),
    ("eq-to-ne", swap(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("lt-to-le", swap(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("and-to-or", swap(r"(&&|\|\|)", {"&&": "||", "||": "&&"})),
    ("add-to-sub", swap(r"[\w)\]}] ([+-]) [\w({'`~!]", {"+": "-", "-": "+"}, INDEX)),
    ("constant-bit", constant_bit),
    ("drop-or-term", drop_or_term),
    ("reset-value", reset_value),
    ("off-by-one", off_by_one),
    ("stuck-select", stuck_select),
    ("drop-not", drop_not),
    ("invert-value", invert_value),
]


def analyse(text):
    """Eligible lines of a file, as {number: (line, [(operator, new line)])}."""
    raws = text.split("\n")
    codes = [re.sub(r"\s*//.*", "", raw).rstrip() for raw in raws]
    resets, reset_indent, eligible = {}, None, {}
    for code in codes:
        indent = len(code) - len(code.lstrip())
        match = re.match(r"^\s*([\w`]+(\[[^\]]*\])*)\s*<=\s*(.*);$", code)
        if re.match(r"^\s*if\s*\(\s*!\s*rst_n\s*\)", code):
            reset_indent = indent
        elif reset_indent is not None and indent <= reset_indent and code.lstrip().startswith("end"):
            reset_indent = None
        elif reset_indent is not None and match:
            resets.setdefault(match.group(1), match.group(3).strip())
    for number, (raw, code) in enumerate(zip(raws, codes), start=1):
        condition = IF_LINE.match(code)
        end = condition and closing(code, condition.end() - 1)
        if "unused" in code or DECLARATION.match(code) or re.match(r"^\s*(/\*|\*)", code):
            continue
        if condition and end and re.search("[a-z]", code[condition.end():end]) and not re.search(r"\bbegin\s*:", code):
            start = condition.end()
        elif not condition and ASSIGN.match(code) and code.endswith(";"):
            start = ASSIGN.match(code).end()
        else:
            continue
        found = [(name, new + raw[len(code):]) for name, operator in OPERATORS
                 for new in [operator(code, start, resets)] if new and new != code]
        if found:
            eligible[number] = (raw, found)
    return eligible


# ----------------------------------------------------------------------------
# Table and draw
# ----------------------------------------------------------------------------


def read_table():
    heading, rows = [], []
    for raw in TABLE.read_text().splitlines():
        fields = raw.split("\t")
        if raw.startswith("#") or not raw.strip():
            heading.append(raw)
        elif fields[0] != "id":
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return heading, rows


def write_table(heading, rows):
    lines = heading + ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def git(*words):
    return subprocess.run(["git", *words], cwd=ROOT, check=True, capture_output=True, text=True).stdout


def draws(heading):
    """Draw settings of the heading in order, each from its # commit line."""
    found = []
    for line in heading:
        match = re.match(r"^# (commit|seed)\s+(\S+)(?:\s+since\s+(\S+))?$", line)
        if match and match.group(1) == "commit":
            found.append({"commit": match.group(2), "since": match.group(3), "line": len(found)})
        elif match and found:
            found[-1]["seed"] = match.group(2)
    return found


def draw(options):
    """Add rows from the next unused lines of the kind's one shuffled order."""
    heading, rows = read_table()
    settings = draws(heading)
    if not options.since:
        setting = settings[0]
    else:
        since = git("rev-parse", options.since).strip()
        setting = next((item for item in settings if item["since"] == since), None)
        if setting is None:
            if not options.seed:
                sys.exit("a new draw since a commit needs --seed")
            if git("status", "--porcelain", "rtl/").strip():
                sys.exit("rtl/ differs from the last commit; commit it before the draw")
            setting = {"commit": git("rev-parse", "HEAD").strip(), "since": since, "seed": options.seed}
            at = max(index for index, line in enumerate(heading) if re.match(r"^# (commit|seed|operators)\s", line)) + 1
            heading[at:at] = [f"# commit    {setting['commit']} since {since}", f"# seed      {options.seed}"]
    names = [Path(path).name for path in git("ls-tree", "--name-only", setting["commit"], "rtl/").split()]
    names = sorted(name for name in names if name.endswith(".v") and name not in SKIPPED)
    if set(names) - set(FILE_UNIT):
        sys.exit(f"no unit for {', '.join(sorted(set(names) - set(FILE_UNIT)))}; add it to UNITS")
    analysed = {name: analyse(git("show", f"{setting['commit']}:rtl/{name}")) for name in names}

    # A draw since a commit takes only lines whose text is in no RTL file of
    # that commit. Spacing is collapsed first, so that a line the formatter
    # only realigned is not taken as new.
    def spacing(line):
        return " ".join(line.split())

    older = set()
    if setting["since"]:
        for path in git("ls-tree", "--name-only", setting["since"], "rtl/").split():
            older |= {spacing(line) for line in git("show", f"{setting['since']}:{path}").split("\n")}
    pool = [f"rtl/{name}:{number}" for name in names if FILE_UNIT[name][1] == options.kind
            for number in analysed[name] if spacing(analysed[name][number][0]) not in older]

    # The random source of shuf is 1 MiB of SHA-256 output over SEED-KIND:N
    label = f"{setting['seed']}-{options.kind}"
    source = AREA / f"random-{label}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{label}:{n}".encode()).digest() for n in range((1 << 20) // 32)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(sorted(pool)) + "\n",
                           check=True, capture_output=True, text=True).stdout.split()
    # A line whose text is gone from the working tree would leave the table
    taken = {(row["file"], row["line"], row["old"]) for row in rows}
    present = {name: {line.strip() for line in (ROOT / "rtl" / name).read_text().split("\n")} for name in names
               if (ROOT / "rtl" / name).is_file()}

    def text(entry):
        path, number = entry.rsplit(":", 1)
        return analysed[Path(path).name][int(number)][0].strip()

    def kept(entry):
        return text(entry) in present.get(Path(entry.rsplit(":", 1)[0]).name, ())

    candidates = [entry for entry in order if (*entry.rsplit(":", 1), text(entry)) not in taken and kept(entry)]

    # Each unit first gets its --per-unit rows in the order's sequence, and the
    # rest come in order up to --add
    chosen, units = [], {}
    drawn = {(*entry.rsplit(":", 1), text(entry)) for entry in pool}
    for row in rows:
        if (row["file"], row["line"], row["old"]) in drawn:
            units[row["unit"]] = units.get(row["unit"], 0) + 1
    for entry in candidates:
        unit = FILE_UNIT[Path(entry.rsplit(":", 1)[0]).name][0]
        if units.get(unit, 0) < options.per_unit:
            chosen.append(entry)
            units[unit] = units.get(unit, 0) + 1
    chosen += [entry for entry in candidates if entry not in chosen][: max(0, options.add - len(chosen))]
    chosen = [entry for entry in candidates if entry in chosen]

    for entry in chosen:
        path, number = entry.rsplit(":", 1)
        raw, found = analysed[Path(path).name][int(number)]
        turn = [OPERATORS[(len(rows) + step) % len(OPERATORS)][0] for step in range(len(OPERATORS))]
        operator = min(found, key=lambda item: turn.index(item[0]))
        rows.append(dict(zip(COLUMNS, (f"{max(int(row['id']) for row in rows) + 1:02d}", path, number, *FILE_UNIT[Path(path).name][:2],
                                       operator[0], raw.strip(), operator[1].strip(), FILE_UNIT[Path(path).name][2],
                                       "", ""))))
    write_table(heading, rows)
    print(f"{options.kind}: {len(pool)} eligible lines, {len(chosen)} rows added, {len(rows)} rows in {run_tests.rel(TABLE)}")
    return 0


# ----------------------------------------------------------------------------
# Apply and run
# ----------------------------------------------------------------------------


def apply(row, design):
    """Put the fault at the exact old text nearest the recorded line."""
    path = design / Path(row["file"]).name
    lines = path.read_text().split("\n") if path.is_file() else []
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return None
    place = min(places, key=lambda index: abs(index + 1 - int(row["line"])))
    lines[place] = lines[place][: len(lines[place]) - len(lines[place].lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return place + 1


def run_one(test, source, folder, design, record=(), stop=False):
    """Verdict of one test on a design copy, read from the runner's line."""
    command = [sys.executable, str(ROOT / "scripts/run_tests.py"), "-j", "1", "--from", source,
               "--tests", f"[{test[0]}]{test[1:]}", "--test-dir", str(folder / "test"), "--rtl", str(design)]
    command += list(record) + (["--stop-on-error"] if stop else [])
    start = time.monotonic()
    folder.mkdir(parents=True, exist_ok=True)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    (folder / "run.log").write_text(result.stdout + result.stderr)
    match = re.search(rf"^(PASS|FAIL|KNOWN)\s+{re.escape(test)}\s+(.*?)\s+\(", result.stdout, re.MULTILINE)
    return (match.group(1), match.group(2)) if match else ("ERROR", "no runner verdict"), time.monotonic() - start


def run_row(row, sources, snapshot):
    folder = AREA / (row["id"] if row["run"] == row["test"] else f"{row['id']}-{row['run']}")
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(snapshot, folder / "rtl")
    place = apply(row, folder / "rtl")
    if place is None:
        return "line gone", "", 0.0, None
    files = sorted(str(path) for path in (folder / "rtl").glob("*.v"))
    build = subprocess.run(["slang", "--quiet", "--top", Path(row["file"]).stem, "-I", str(folder / "rtl")] + files,
                           cwd=ROOT, capture_output=True, text=True)
    (folder / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        return "no build", f"see {run_tests.rel(folder)}/build.log", 0.0, place
    # A mutant run ends at its first error, which decides the kill. The
    # baseline runs the test whole.
    (verdict, detail), elapsed = run_one(row["run"], sources[row["run"]], folder, folder / "rtl", stop=True)

    # Only a failed check kills. A time-out or a log without a verdict does not.
    if verdict == "PASS":
        return "survived", "", elapsed, place
    if "timed out" in detail:
        return "timeout", detail, elapsed, place
    return "killed" if verdict != "ERROR" and "log has" in detail else "no verdict", detail, elapsed, place


def read_proofs():
    """Equivalence jobs of the proved rows, as {id: [(job, [NAME=VALUE])]}."""
    proofs = {}
    for raw in PROOFS.read_text().splitlines() if PROOFS.is_file() else []:
        fields = raw.split()
        if fields and not raw.startswith("#") and fields[0] != "id":
            proofs.setdefault(fields[0], []).append((fields[1], fields[2:]))
    return proofs


def prove_row(row, jobs, snapshot):
    """Prove the mutated copy equal to the snapshot, one eqy run per job and parameter set."""
    folder = AREA / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(snapshot, folder / "gold")
    shutil.copytree(snapshot, folder / "gate")
    place = apply(row, folder / "gate")
    if place is None:
        return "line gone", "", 0.0, None
    start, details = time.monotonic(), []
    for job, parameters in jobs:
        label = "-".join([Path(job).stem] + [parameter.replace("=", "").lower() for parameter in parameters])
        text = (PROOFS.parent / job).read_text()
        for parameter in parameters:
            text, count = re.subn(rf"-G {parameter.split('=')[0]}=\S+", f"-G {parameter}", text)
            if not count:
                return "undecided", f"{job} sets no {parameter.split('=')[0]}", time.monotonic() - start, place
        (folder / f"{label}.eqy").write_text(text)
        began = time.monotonic()
        result = subprocess.run([EQY, "-f", "-d", label, f"{label}.eqy"], cwd=folder, capture_output=True, text=True)
        (folder / f"{label}.log").write_text(result.stdout + result.stderr)
        details.append(f"{label} {time.monotonic() - began:.0f} s")

        # Only a pass counts. A failed partition is a difference, and an
        # unknown partition or an error decides nothing.
        if "DONE (FAIL" in result.stdout:
            return "not equivalent", f"see {run_tests.rel(folder)}/{label}.log", time.monotonic() - start, place
        if result.returncode != 0 or "DONE (PASS" not in result.stdout:
            return "undecided", f"see {run_tests.rel(folder)}/{label}.log", time.monotonic() - start, place
    return "equivalent", ", ".join(details), time.monotonic() - start, place


def run(options):
    start = time.monotonic()
    heading, rows = read_table()
    wanted = set(re.split(r"[,\s]+", options.ids.strip()))
    rows = [dict(row, run=options.test or row["test"]) for row in rows if not options.ids or row["id"] in wanted]
    selected = {row["id"] for row in rows}
    proofs = {} if options.test else {key: jobs for key, jobs in read_proofs().items() if key in selected}
    tests, problems = run_tests.read_lists([])
    sources = {test["name"]: test["list"] for test in tests}
    problems += [f"row {row['id']}: test {row['run']} is in no list" for row in rows
                 if row["run"] not in sources and row["id"] not in proofs]
    problems += [f"row {key}: no job {job}" for key, jobs in proofs.items() for job, _ in jobs
                 if not (PROOFS.parent / job).is_file()]
    problems += [f"no {EQY} on the path"] if proofs and not shutil.which(EQY) else []
    if problems or not rows:
        print("\n".join(problems) or "no row selected")
        return 1
    if not run_tests.sim_templates():
        print("make gives no simulator command")
        return 1

    # Copies come from one snapshot, so that a commit landing during the run
    # cannot mix two versions of the design
    snapshot = AREA / ("snapshot-" + options.test if options.test else "snapshot")
    shutil.rmtree(snapshot, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", snapshot)
    baselines, results = {}, {}

    # Baseline passes are recorded by a hash of their inputs, which make test
    # checks before it takes one instead of running the same test again
    shutil.rmtree(BASELINE, ignore_errors=True)
    record = ["--record", str(BASELINE / "records")]
    seconds = run_tests.read_seconds()

    def measured(test):
        value = seconds.get(test, {}).get("simulator")
        return float("inf") if value is None else value

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        # Proofs start first, because they take longest, then the longest tests
        futures = {pool.submit(prove_row, row, proofs[row["id"]], snapshot): row["id"]
                   for row in rows if row["id"] in proofs}
        futures.update({pool.submit(run_one, test, sources[test], BASELINE / test, snapshot, record): test
                        for test in sorted({row["run"] for row in rows if row["id"] not in proofs},
                                           key=lambda test: (-measured(test), test))})
        futures.update({pool.submit(run_row, row, sources, snapshot): row["id"]
                        for row in sorted(rows, key=lambda row: -measured(row["run"])) if row["id"] not in proofs})
        for future in as_completed(futures):
            key = futures[future]
            if key in sources:
                (verdict, detail), elapsed = future.result()
                baselines[key] = verdict == "PASS"
                print(f"base   {key:<18} {'passes' if baselines[key] else 'FAILS ' + detail}  ({elapsed:.1f} s)")
            else:
                results[key] = future.result()
                print(f"{key:<6} {results[key][0]:<10} ({results[key][2]:.1f} s) {results[key][1]}", flush=True)

    # A kill counts only where the unchanged design passes the same test
    counts, lines = {}, ["id\tfile\tline\ttest\tresult\tcounted\tseconds\tdetail"]
    for row in rows:
        result, detail, elapsed, place = results[row["id"]]
        if result in ("killed", "survived", "timeout", "no verdict") and not baselines[row["run"]]:
            result, detail = "baseline fails", f"{row['run']} fails on the unchanged design"
        counted = "waived" if result not in ("killed", "line gone", "equivalent") and row["waiver"] else result
        counts[counted] = counts.get(counted, 0) + 1
        row["result"] = result
        lines.append(f"{row['id']}\t{row['file']}\t{place or row['line']}\t{row['run']}\t{result}\t{counted}\t"
                     f"{elapsed:.1f}\t{detail}")
    results_path = AREA / (f"results-{options.test}.tsv" if options.test else "results.tsv")
    results_path.write_text("\n".join(lines) + "\n")
    if options.record and not options.test:
        recorded = {row["id"]: row["result"] for row in rows}
        heading, every = read_table()
        write_table(heading, [dict(row, result=recorded.get(row["id"], row["result"])) for row in every])
    print(f"{len(rows)} mutants: {', '.join(f'{counts[key]} {key}' for key in sorted(counts))}")
    print(f"results in {run_tests.rel(results_path)}, {time.monotonic() - start:.0f} s")
    return 0 if set(counts) <= {"killed", "waived", "equivalent"} else 1


def main():
    parser = argparse.ArgumentParser(description="Draw, apply and run one-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--add", type=int, default=0, help="number of rows to add")
    draw_parser.add_argument("--kind", choices=KINDS, required=True)
    draw_parser.add_argument("--since", default="", help="draw only lines added after this commit")
    draw_parser.add_argument("--seed", default="", help="seed of a new draw since a commit")
    draw_parser.add_argument("--per-unit", type=int, default=0, help="rows each unit gets first")
    run_parser = commands.add_parser("run", help="run the rows against their tests")
    run_parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--ids", default="", help="run only these row ids")
    run_parser.add_argument("--record", action="store_true", help="write the results into the table")
    run_parser.add_argument("--test", default="", help="run the rows against this test instead of their own")
    options = parser.parse_args()
    os.chdir(ROOT)
    return draw(options) if options.command == "draw" else run(options)


if __name__ == "__main__":
    sys.exit(main())
