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

TABLE = Path("dv/mutants/mutants.tsv")
AREA = Path("build/mutants")
SEED = "kay-mutants-1"
RANDOM_BYTES = 1 << 20
PER_KIND = 15
COLUMNS = ("id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "result", "waiver")

HEADING = """\
# ============================================================================
# mutants.tsv
# Deliberate test bugs, one line of RTL each
# ============================================================================
# Every row is a deliberate bug, put into a copy of the RTL to show that the
# named test fails. None of them belongs in the product. Line numbers are
# those of the drawn commit, and scripts/mutants.py draws, applies and runs
# the rows.
"""

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# File, unit, kind and the test that should catch a fault in it.

UNITS = {
    "kay_ingress.v":          ("ingress judgement", "control",  "ingress"),
    "kay_lookup_arb.v":       ("lookup arbiter",    "control",  "ingress"),
    "kay_rr_arb.v":           ("arbiter",           "control",  "primitives"),
    "kay_fifo.v":             ("FIFO",              "control",  "primitives"),
    "kay_chunk_tracker.v":    ("tracker",           "control",  "tracker_default"),
    "kay_tracker_slots.v":    ("tracker",           "control",  "tracker_default"),
    "kay_tracker_groups.v":   ("tracker",           "control",  "tracker_default"),
    "kay_tracker_decide.v":   ("tracker",           "control",  "tracker_default"),
    "kay_completion.v":       ("completion",        "control",  "tracker_default"),
    "kay_completion_timer.v": ("completion",        "control",  "tracker_default"),
    "kay_replicator.v":       ("replicator",        "control",  "egress_default"),
    "kay_control.v":          ("control",           "control",  "control"),
    "kay_group_table.v":      ("control",           "control",  "control"),
    "kay_regs.v":             ("registers",         "control",  "control"),
    "kay_stats.v":            ("statistics",        "control",  "control"),
    "kay_stats_port.v":       ("statistics",        "control",  "control"),
    "kay_bank_sched.v":       ("lane scheduling",   "control",  "bank_sched"),
    "kay_lane.v":             ("lane scheduling",   "control",  "bank_sched"),
    "kay_phase.v":            ("lane scheduling",   "control",  "top_one_group"),
    "kay_egress.v":           ("egress sequencing", "control",  "egress_default"),
    "kay_egress_sender.v":    ("egress sequencing", "control",  "egress_default"),
    "kay_fp32_add.v":         ("adder",             "datapath", "fp32_add"),
    "kay_upcast.v":           ("upcast",            "datapath", "upcast"),
    "kay_upcast_elem.v":      ("upcast",            "datapath", "upcast"),
    "kay_downcast.v":         ("downcast",          "datapath", "downcast"),
    "kay_downcast_elem.v":    ("downcast",          "datapath", "downcast"),
    "kay_sat_check.v":        ("sat check",         "datapath", "downcast"),
    "kay_sat_check_elem.v":   ("sat check",         "datapath", "downcast"),
    "kay_secded_enc.v":       ("SECDED",            "datapath", "secded"),
    "kay_secded_dec.v":       ("SECDED",            "datapath", "secded"),
    "kay_acc_bank.v":         ("bank forwarding",   "datapath", "acc_bank"),
    "kay_pkt_buffer.v":       ("packet buffer",     "datapath", "ingress"),
    "kay_egress_copy.v":      ("result copy",       "datapath", "egress_default"),
    "kay_result_xbar.v":      ("result copy",       "datapath", "egress_default"),
    "kay_rotator.v":          ("rotator",           "datapath", "bank_sched"),
}

# Top-level wiring and the RAM wrapper hold no logic of their own
SKIPPED = {"kay_inr.v", "kay_ram_1r1w.v"}
KINDS = ("control", "datapath")

# ----------------------------------------------------------------------------
# Tokens
# ----------------------------------------------------------------------------

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<literal>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+)
  | (?P<number>\d[\d_]*(\.\d+)?)
  | (?P<name>[A-Za-z_][\w$]*|`\w+|\$\w+)
  | (?P<operator><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|.)
    """,
    re.VERBOSE,
)

OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
VALUE_END = ("name", "number", "literal")


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)


def tokenize(text, start, end):
    tokens = []
    for match in TOKEN.finditer(text, start, end):
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), match.start()))
    return tokens


def is_binary(tokens, index):
    """An operator is binary when a value ends just before it."""
    if index == 0:
        return False
    before = tokens[index - 1]
    return before.kind in VALUE_END or before.text in CLOSERS


def replication_counts(tokens):
    """Mark tokens of replication counts, {N{x}} and {(A - B) {x}}."""
    marks = [False] * len(tokens)
    opens = []
    for index, token in enumerate(tokens):
        if token.text == "(":
            opens.append(index)
        elif token.text == ")" and opens:
            first = opens.pop()
            following = tokens[index + 1].text if index + 1 < len(tokens) else ""
            previous = tokens[first - 1].text if first > 0 else ""
            if following == "{" and previous == "{":
                for inner in range(first, index + 1):
                    marks[inner] = True
        elif token.kind in ("name", "number") and index + 1 < len(tokens):
            if tokens[index + 1].text == "{" and index > 0 and tokens[index - 1].text == "{":
                marks[index] = True
    return marks


def square_depths(tokens):
    depths = []
    depth = 0
    for token in tokens:
        if token.text == "[":
            depth += 1
        depths.append(depth)
        if token.text == "]":
            depth -= 1
    return depths


# ----------------------------------------------------------------------------
# Line shapes
# ----------------------------------------------------------------------------
# Each eligible line gets a shape and a region, the part of the line that
# the operators may change.

DECLARATION = re.compile(r"^(input|output|inout|parameter|localparam|integer|genvar|function|task)\b")
NET_ASSIGN = re.compile(r"^(wire|reg)\b(\s+signed)?\s*(\[[^\]]*\]\s*)?(?P<lhs>\w+)\s*=(?!=)")
NET_DECLARATION = re.compile(r"^(wire|reg)\b")
STRUCTURE = re.compile(
    r"^(module|endmodule|generate|endgenerate|begin|end|endcase|endfunction|endtask|always|initial|for|else"
    r"|case|casez|default_nettype)\b|^`(include|define|undef|ifdef|ifndef|else|endif|timescale|default_nettype)\b"
)
IF_LINE = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_LABEL = re.compile(r"^(?P<label>(`?\w+|\d+'[sS]?[bdhBDH][0-9a-fA-F_]+)(\s*,\s*(`?\w+|\d+'[sS]?[bdhBDH][0-9a-fA-F_]+))*\s*:\s+)")
PROCEDURAL = re.compile(r"^(assign\s+)?(?P<lhs>[\w`]+(\s*\[[^\]]*\])*|\{[^}]*\})\s*(?P<op><=|=)(?![=])")
INSTANCE = re.compile(r"^(\)\s*\w+\s*\(|\w+\s+#\(|\w+\s+\w+\s*\()$")
KEYWORDS = {"if", "else", "case", "casez", "for", "always", "module", "function", "begin", "end", "assign"}


class Line:
    def __init__(self, number, raw, code):
        self.number = number
        self.raw = raw
        self.code = code
        self.shape = None
        self.region = None
        self.lhs = None
        self.assign_op = None
        self.closed = False


def strip_comments(lines):
    """Blank out comments, keep columns."""
    out = []
    in_block = False
    for raw in lines:
        text = ""
        index = 0
        while index < len(raw):
            if in_block:
                close = raw.find("*/", index)
                if close < 0:
                    text += " " * (len(raw) - index)
                    index = len(raw)
                else:
                    text += " " * (close + 2 - index)
                    index = close + 2
                    in_block = False
            elif raw.startswith("//", index):
                text += " " * (len(raw) - index)
                index = len(raw)
            elif raw.startswith("/*", index):
                in_block = True
                text += "  "
                index += 2
            else:
                text += raw[index]
                index += 1
        out.append(text)
    return out


def balance(text, start, end):
    depth = 0
    for token in tokenize(text, start, end):
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
    return depth


def matching_close(text, open_index):
    depth = 0
    for token in tokenize(text, open_index, len(text)):
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
            if depth == 0:
                return token.start
    return None


def analyse(text):
    """Give every line its shape: assign, if, more (continuation) or None."""
    raws = text.split("\n")
    codes = strip_comments(raws)
    lines = [Line(number, raw, code) for number, (raw, code) in enumerate(zip(raws, codes), start=1)]

    in_header = False
    in_instance = False
    open_kind = None
    open_depth = 0
    for line in lines:
        code = line.code.rstrip()
        body = code.lstrip()
        indent = len(code) - len(body)
        if not body:
            continue

        # Module header and instance connections
        if body.startswith("module "):
            in_header = True
        if in_header:
            if body == ");":
                in_header = False
            continue
        if in_instance:
            if body == ");":
                in_instance = False
            continue
        first_word = re.match(r"\w*", body).group()
        if INSTANCE.match(body) and first_word not in KEYWORDS:
            in_instance = True
            continue

        # Continuation of an open statement
        if open_kind:
            line.shape = "more"
            line.region = (indent, len(code))
            line.closed = False
            if open_kind == "assign":
                if code.endswith(";"):
                    line.closed = True
                    open_kind = None
            else:
                depth = open_depth + balance(code, indent, len(code))
                if depth <= 0:
                    close = last_close(code, open_depth)
                    line.region = (indent, close)
                    open_kind = None
                else:
                    open_depth = depth
            continue

        if "unused" in body or DECLARATION.match(body):
            continue

        # if and else if
        match = IF_LINE.match(body)
        if match:
            open_paren = indent + match.end() - 1
            close = matching_close(code, open_paren)
            if close is None:
                line.shape = "if"
                line.region = (open_paren + 1, len(code))
                open_kind = "if"
                open_depth = balance(code, open_paren, len(code))
            else:
                line.shape = "if"
                line.region = (open_paren + 1, close)
                line.closed = True
            condition = code[line.region[0] : line.region[1]]
            if not re.search(r"[a-z]", condition) or re.search(r"\bbegin\s*:", code):
                # Generate conditions choose the structure, not logic
                line.shape = None
            continue

        if STRUCTURE.match(body) or body.startswith(")"):
            continue

        # Case label in front of a statement
        offset = indent
        label = CASE_LABEL.match(body)
        if label:
            offset += label.end()
        rest = code[offset:]

        match = NET_ASSIGN.match(rest)
        if not match and NET_DECLARATION.match(rest):
            continue
        if not match:
            match = PROCEDURAL.match(rest)
        if not match:
            continue
        line.shape = "assign"
        line.lhs = match.group("lhs").strip()
        line.assign_op = "<=" if match.group().rstrip().endswith("<=") else "="
        region_start = offset + match.end()
        while region_start < len(code) and code[region_start] == " ":
            region_start += 1
        line.region = (region_start, len(code))
        line.closed = code.endswith(";")
        if not line.closed:
            open_kind = "assign"
    return lines


def last_close(code, open_depth):
    """Column of the parenthesis that closes a condition opened earlier."""
    depth = open_depth
    for token in tokenize(code, 0, len(code)):
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
            if depth == 0:
                return token.start
    return len(code)


def reset_values(lines):
    """Reset value of each register target written under if (!rst_n)."""
    values = {}
    reset_indent = None
    for line in lines:
        body = line.code.strip()
        indent = len(line.code) - len(line.code.lstrip())
        if reset_indent is None:
            if re.match(r"^if\s*\(\s*!\s*rst_n\s*\)", body):
                reset_indent = indent
            continue
        if indent <= reset_indent and body.startswith("end"):
            reset_indent = None
            continue
        match = re.match(r"^(?P<lhs>[\w`]+(\s*\[[^\]]*\])*)\s*<=\s*(?P<value>.*);$", body)
        if match:
            values.setdefault(match.group("lhs"), match.group("value").strip())
    return values


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
# Each operator returns (start, end, replacement) on the line's code, or None.


def op_invert_condition(line, tokens, resets):
    if line.shape != "if" or not line.closed:
        return None
    start, end = line.region
    return start, end, f"!({line.code[start:end]})"


def op_eq_to_ne(line, tokens, resets):
    for token in tokens:
        if token.text in ("==", "!="):
            return token.start, token.end, "!=" if token.text == "==" else "=="
    return None


def op_lt_to_le(line, tokens, resets):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for token in tokens:
        if token.text in swap:
            return token.start, token.end, swap[token.text]
    return None


def op_and_to_or(line, tokens, resets):
    for token in tokens:
        if token.text in ("&&", "||"):
            return token.start, token.end, "||" if token.text == "&&" else "&&"
    return None


def op_add_to_sub(line, tokens, resets):
    depths = square_depths(tokens)
    counts = replication_counts(tokens)
    for index, token in enumerate(tokens):
        if counts[index]:
            continue
        if token.text in ("+", "-") and depths[index] == 0 and is_binary(tokens, index):
            return token.start, token.end, "-" if token.text == "+" else "+"
    return None


LITERAL = re.compile(r"^(\d[\d_]*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def format_literal(width, signed, base, value, upper):
    radix = BASES[base.lower()]
    if radix == 2:
        digits = format(value, "b")
    elif radix == 8:
        digits = format(value, "o")
    elif radix == 10:
        digits = str(value)
    else:
        digits = format(value, "X" if upper else "x")
    return f"{width}'{signed}{base}{digits}"


def op_constant_bit(line, tokens, resets):
    for token in tokens:
        match = LITERAL.match(token.text) if token.kind == "literal" else None
        if not match:
            continue
        width, signed, base, digits = match.groups()
        value = int(digits.replace("_", ""), BASES[base.lower()])
        upper = any(c in "ABCDEF" for c in digits)
        return token.start, token.end, format_literal(width, signed, base, value ^ 1, upper)
    return None


def op_drop_or_term(line, tokens, resets):
    for index, token in enumerate(tokens):
        if token.text not in ("|", "||") or not is_binary(tokens, index):
            continue
        if token.text == "|":
            stops = {"|", "||", "&&", "?", ":", ",", ";"}
        else:
            stops = {"||", "?", ":", ",", ";"}
        depth = 0
        for after in tokens[index + 1 :]:
            if after.text in OPENERS:
                depth += 1
            elif after.text in CLOSERS:
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and after.text in stops:
                break
        else:
            # The term runs past the line
            continue
        if after is tokens[index + 1]:
            continue
        start = token.start
        while start > 0 and line.code[start - 1] == " ":
            start -= 1
        end = after.start
        while end > start and line.code[end - 1] == " ":
            end -= 1
        return start, end, ""
    return None


def op_reset_value(line, tokens, resets):
    if line.shape != "assign" or line.assign_op != "<=" or not line.closed:
        return None
    value = resets.get(line.lhs)
    start, end = line.region
    end = line.code.rindex(";")
    current = line.code[start:end].strip()
    if value is None or value == current:
        return None
    return start, end, value


def op_off_by_one(line, tokens, resets):
    depths = square_depths(tokens)
    counts = replication_counts(tokens)
    for index, token in enumerate(tokens):
        if counts[index]:
            continue
        if token.kind == "literal":
            match = LITERAL.match(token.text)
            if not match or match.group(3).lower() != "d":
                continue
            width, signed, base, digits = match.groups()
            value = int(digits.replace("_", ""))
            value = value + 1 if value + 1 < (1 << int(width.replace("_", ""))) else value - 1
            return token.start, token.end, f"{width}'{signed}{base}{value}"
        if token.kind != "number" or "." in token.text:
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        previous = tokens[index - 1].text if index > 0 else ""
        value = int(token.text.replace("_", ""))
        if depths[index] > 0:
            # Only a single constant index, never a bound of a part-select
            if previous != "[" or following != "]":
                continue
            return token.start, token.end, str(value - 1 if value > 0 else value + 1)
        return token.start, token.end, str(value + 1)
    return None


def op_stuck_select(line, tokens, resets):
    for index, token in enumerate(tokens):
        if token.text != "?":
            continue
        depth = 0
        first = None
        for back in range(index - 1, -1, -1):
            text = tokens[back].text
            if text in CLOSERS:
                depth += 1
            elif text in OPENERS:
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and text in ("?", ":", ",", "=", "<="):
                break
            first = back
        if first is None:
            continue
        start = tokens[first].start
        end = tokens[index - 1].end
        if line.code[start:end] == "1'b0":
            continue
        return start, end, "1'b0"
    return None


def op_drop_not(line, tokens, resets):
    for index, token in enumerate(tokens):
        if token.text in ("!", "~") and not is_binary(tokens, index):
            return token.start, token.end, ""
    return None


def op_invert_value(line, tokens, resets):
    if line.shape != "assign" or not line.closed:
        return None
    start = line.region[0]
    end = line.code.rindex(";")
    value = line.code[start:end].strip()
    return start, start + len(value), f"~({value})"


OPERATORS = (
    ("invert-condition", op_invert_condition),
    ("eq-to-ne", op_eq_to_ne),
    ("lt-to-le", op_lt_to_le),
    ("and-to-or", op_and_to_or),
    ("add-to-sub", op_add_to_sub),
    ("constant-bit", op_constant_bit),
    ("drop-or-term", op_drop_or_term),
    ("reset-value", op_reset_value),
    ("off-by-one", op_off_by_one),
    ("stuck-select", op_stuck_select),
    ("drop-not", op_drop_not),
    ("invert-value", op_invert_value),
)


def candidates(line, resets):
    """Applicable operators of a line, in list order."""
    if line.shape is None:
        return []
    start, end = line.region
    if line.shape in ("assign", "more") and line.code.rstrip().endswith(";"):
        end = min(end, line.code.rindex(";") + 1)
    tokens = tokenize(line.code, start, end)
    if line.shape == "more" and any(token.text == "=" for token in tokens):
        return []
    found = []
    for name, operator in OPERATORS:
        change = operator(line, tokens, resets)
        if change:
            found.append((name, change))
    return found


def mutate(line, change):
    start, end, replacement = change
    return line.raw[:start] + replacement + line.raw[end:]


def choose(line, resets, sequence):
    """Operator of the row at this place in the draw, first that applies."""
    found = dict(candidates(line, resets))
    for step in range(len(OPERATORS)):
        name = OPERATORS[(sequence + step) % len(OPERATORS)][0]
        if name in found:
            new = mutate(line, found[name])
            if new.strip() != line.raw.strip():
                return name, new
    return None


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------


def git_text(commit, path):
    return subprocess.run(
        ["git", "show", f"{commit}:{path}"], cwd=ROOT, check=True, capture_output=True, text=True
    ).stdout


def design_files(commit):
    listing = subprocess.run(
        ["git", "ls-tree", "--name-only", commit, "rtl/"], cwd=ROOT, check=True, capture_output=True, text=True
    ).stdout.split()
    names = sorted(Path(path).name for path in listing if path.endswith(".v"))
    files = [name for name in names if name not in SKIPPED]
    unknown = [name for name in files if name not in UNITS]
    if unknown:
        raise SystemExit(f"no unit for {', '.join(unknown)}; add it to UNITS")
    return files


def eligible(commit):
    """Pools of file:line entries per kind, and the analysed files."""
    pools = {kind: [] for kind in KINDS}
    analysed = {}
    for name in design_files(commit):
        lines = analyse(git_text(commit, f"rtl/{name}"))
        resets = reset_values(lines)
        analysed[name] = (lines, resets)
        kind = UNITS[name][1]
        for line in lines:
            if candidates(line, resets):
                pools[kind].append(f"rtl/{name}:{line.number}")
    return pools, analysed


def random_source(seed):
    path = ROOT / AREA / f"random-{seed}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = []
    for counter in range(RANDOM_BYTES // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def shuffled(pool, seed):
    source = random_source(seed)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(pool) + "\n",
        check=True,
        capture_output=True,
        text=True,
    )
    return result.stdout.split()


def read_table():
    path = ROOT / TABLE
    heading = []
    rows = []
    for raw in path.read_text().splitlines():
        if raw.startswith("#") or not raw.strip():
            heading.append(raw)
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return heading, rows


def write_table(heading, rows):
    lines = list(heading) + ["\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    (ROOT / TABLE).write_text("\n".join(lines) + "\n")


def table_setting(heading, name):
    for line in heading:
        match = re.match(rf"^# {name}\s+(\S+)$", line)
        if match:
            return match.group(1)
    return None


def draw(options):
    path = ROOT / TABLE
    if path.exists():
        if not options.add:
            raise SystemExit(f"{TABLE} exists; the draw is made once, use --add to extend it")
        heading, rows = read_table()
        commit = table_setting(heading, "commit")
        seed = table_setting(heading, "seed")
    else:
        if options.add:
            raise SystemExit(f"{TABLE} does not exist yet")
        commit = subprocess.run(
            ["git", "rev-parse", options.commit], cwd=ROOT, check=True, capture_output=True, text=True
        ).stdout.strip()
        seed = options.seed
        rows = []
        heading = HEADING.rstrip("\n").split("\n") + [
            f"# commit    {commit}",
            f"# seed      {seed}",
            f"# operators {' '.join(name for name, _ in OPERATORS)}",
        ]

    pools, analysed = eligible(commit)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    wanted = {kind: PER_KIND for kind in KINDS}
    if options.add:
        wanted = {kind: (options.add if kind == options.kind else 0) for kind in KINDS}

    # Each kind is shuffled once; a later draw goes on down the same order
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for kind in KINDS:
        order = shuffled(pools[kind], f"{seed}-{kind}")
        count = 0
        for entry in order:
            if count == wanted[kind]:
                break
            if entry in taken:
                continue
            file_path, number = entry.rsplit(":", 1)
            name = Path(file_path).name
            lines, resets = analysed[name]
            line = lines[int(number) - 1]
            choice = choose(line, resets, next_id - 1)
            if choice is None:
                continue
            operator, new = choice
            unit, unit_kind, test = UNITS[name]
            rows.append(
                {
                    "id": f"{next_id:02d}",
                    "file": file_path,
                    "line": number,
                    "unit": unit,
                    "kind": unit_kind,
                    "operator": operator,
                    "old": line.raw.strip(),
                    "new": new.strip(),
                    "test": test,
                    "result": "",
                    "waiver": "",
                }
            )
            taken.add(entry)
            next_id += 1
            count += 1
        print(f"{kind:<9} {len(pools[kind])} eligible lines, {count} drawn")

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    write_table(heading, rows)
    print(f"{len(rows)} rows in {TABLE}")
    return 0


# ----------------------------------------------------------------------------
# Apply
# ----------------------------------------------------------------------------


def copy_design(folder, source=Path("rtl")):
    target = ROOT / folder / "rtl"
    if target.exists():
        shutil.rmtree(target)
    target.parent.mkdir(parents=True, exist_ok=True)
    shutil.copytree(ROOT / source, target)
    return target


def apply(row, design):
    """Put the row's fault into the copy. Return (line number, problem)."""
    path = design / Path(row["file"]).name
    if not path.is_file():
        return None, "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    old = row["old"]

    # The line may have moved since the draw; take the nearest exact match
    places = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if not places:
        return None, "line gone"
    place = min(places, key=lambda candidate: abs(candidate - number))
    text = lines[place - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[place - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return place, None


def builds(design, module):
    """The copy elaborates with the mutated module on top."""
    files = sorted(str(path.relative_to(ROOT)) for path in design.glob("*.v"))
    result = subprocess.run(
        ["slang", "--quiet", "--top", module, "-I", str(design.relative_to(ROOT))] + files,
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    log = design.parent / "build.log"
    log.write_text(result.stdout + result.stderr)
    return result.returncode == 0


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------


def test_lists():
    tests, problems = run_tests.parse_lists()
    if problems:
        raise SystemExit("\n".join(problems))
    return {test.name: test.source for test in tests}


def run_one(test, source, folder, design, jobs=1):
    """Run one test against a design copy through the test runner."""
    # A one-character class makes the runner match the whole name
    pattern = f"[{test[0]}]{test[1:]}"
    command = [
        sys.executable,
        str(ROOT / "scripts/run_tests.py"),
        "-j",
        str(jobs),
        "--from",
        str(source),
        "--tests",
        pattern,
        "--test-dir",
        str(folder / "test"),
        "--rtl",
        str(design.relative_to(ROOT)),
    ]
    start = time.monotonic()
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    elapsed = time.monotonic() - start
    (ROOT / folder / "run.log").write_text(result.stdout + result.stderr)
    verdict = None
    detail = ""
    for line in result.stdout.splitlines():
        match = re.match(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s*(.*)$", line)
        if match and match.group(2) == test:
            verdict = match.group(1)
            detail = match.group(3)
    if verdict is None:
        last = result.stdout.strip().splitlines()[-1:] or [result.stderr.strip()]
        return "runner error", last[0], elapsed
    return verdict, detail, elapsed


def run_mutant(row, test, sources, snapshot):
    folder = AREA / (row["id"] if test == row["test"] else f"{row['id']}-{test}")
    if (ROOT / folder).exists():
        shutil.rmtree(ROOT / folder)
    design = copy_design(folder, snapshot)
    place, problem = apply(row, design)
    if problem:
        return row["id"], problem, "", 0.0, place
    module = Path(row["file"]).stem
    if not builds(design, module):
        return row["id"], "no build", f"see {folder}/build.log", 0.0, place
    if test not in sources:
        return row["id"], "no test", f"{test} is in no list", 0.0, place
    verdict, detail, elapsed = run_one(test, sources[test], folder, design)
    if verdict == "PASS":
        return row["id"], "survived", "", elapsed, place
    if verdict == "FAIL" and "timed out" in detail:
        return row["id"], "timeout", detail, elapsed, place

    # Only a failed check counts. A log without a verdict line may be a
    # testbench that did not compile.
    if verdict in ("FAIL", "KNOWN") and "log has" in detail:
        return row["id"], "killed", detail, elapsed, place
    return row["id"], "no verdict", str(detail), elapsed, place


def run_baseline(test, sources, snapshot):
    folder = AREA / "baseline" / test
    if (ROOT / folder).exists():
        shutil.rmtree(ROOT / folder)
    design = copy_design(folder, snapshot)
    verdict, detail, elapsed = run_one(test, sources[test], folder, design)
    return test, verdict, detail, elapsed


def run(options):
    start = time.monotonic()
    heading, rows = read_table()
    if options.ids:
        wanted = set(re.split(r"[,\s]+", options.ids))
        rows = [row for row in rows if row["id"] in wanted]
    sources = test_lists()

    # The runner takes the simulator command from the make variables
    for name in ("SIM_RUN_TEMPLATE", "SIM_RANDOM_TEMPLATE"):
        if not os.environ.get(name):
            os.environ[name] = run_tests.make_variable(name)

    # Every copy is taken from one snapshot, so that a commit landing during
    # the run cannot mix two versions of the design
    (ROOT / AREA).mkdir(parents=True, exist_ok=True)
    snapshot = copy_design(AREA / (f"snapshot-{options.test}" if options.test else "snapshot"))

    for row in rows:
        row["run_test"] = options.test or row["test"]
    baselines = {}
    results = {}
    tests = sorted({row["run_test"] for row in rows if row["run_test"] in sources})
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {}
        # Baselines go first, so that a failing test shows before its mutants
        for test in tests:
            futures[pool.submit(run_baseline, test, sources, snapshot)] = ("baseline", test)
        for row in rows:
            futures[pool.submit(run_mutant, row, row["run_test"], sources, snapshot)] = ("mutant", row["id"])
        for future in as_completed(futures):
            kind, key = futures[future]
            if kind == "baseline":
                test, verdict, detail, elapsed = future.result()
                baselines[test] = verdict == "PASS"
                word = "passes" if verdict == "PASS" else "FAILS"
                print(f"base   {test:<18} {word}  ({elapsed:.1f} s) {detail if verdict != 'PASS' else ''}", flush=True)
            else:
                identity, result, detail, elapsed, place = future.result()
                results[identity] = (result, detail, elapsed, place)
                print(f"{identity:<6} {result:<10} ({elapsed:.1f} s) {detail}", flush=True)

    # A kill only counts where the unchanged design passes the same test
    report = []
    counts = {}
    failures = 0
    for row in rows:
        result, detail, elapsed, place = results[row["id"]]
        runs = ("killed", "survived", "timeout", "no verdict")
        if result in runs and not baselines.get(row["run_test"], False):
            result, detail = "baseline fails", f"{row['run_test']} fails on the unchanged design"
        final = result
        if result != "killed" and row["waiver"]:
            final = "waived"
        if final not in ("killed", "waived"):
            failures += 1
        counts[final] = counts.get(final, 0) + 1
        moved = f"line {place}" if place and str(place) != row["line"] else ""
        report.append((row, result, final, detail, elapsed, moved))

    lines = ["\t".join(("id", "file", "line", "test", "result", "counted", "seconds", "detail"))]
    for row, result, final, detail, elapsed, moved in report:
        lines.append(
            "\t".join(
                (row["id"], row["file"], moved or row["line"], row["run_test"], result, final, f"{elapsed:.1f}", detail)
            )
        )
    results_path = AREA / (f"results-{options.test}.tsv" if options.test else "results.tsv")
    (ROOT / results_path).write_text("\n".join(lines) + "\n")

    if options.record and not options.test:
        heading, all_rows = read_table()
        recorded = {row["id"]: result for row, result, _, _, _, _ in report}
        for row in all_rows:
            if row["id"] in recorded:
                row["result"] = recorded[row["id"]]
        write_table(heading, all_rows)

    summary = ", ".join(f"{counts[key]} {key}" for key in sorted(counts))
    print(f"{len(rows)} mutants: {summary}")
    print(f"results in {results_path}, {time.monotonic() - start:.0f} s")
    return 1 if failures or not rows else 0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def show(options):
    """Print the eligible lines of one file with their operators."""
    commit = options.commit
    lines = analyse(git_text(commit, f"rtl/{options.file}"))
    resets = reset_values(lines)
    for line in lines:
        found = candidates(line, resets)
        if found:
            names = " ".join(name for name, _ in found)
            print(f"{line.number:>5} {line.shape:<6} {names:<60} {line.raw.strip()}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw, apply and run one-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="draw the rows of the table")
    draw_parser.add_argument("--commit", default="HEAD")
    draw_parser.add_argument("--seed", default=SEED)
    draw_parser.add_argument("--add", type=int, default=0, help="add this many rows to an existing table")
    draw_parser.add_argument("--kind", choices=KINDS, default="control", help="kind of the added rows")

    run_parser = commands.add_parser("run", help="run the rows against their tests")
    run_parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--ids", default="", help="run only these row ids")
    run_parser.add_argument("--record", action="store_true", help="write the results into the table")
    run_parser.add_argument("--test", default="", help="run the rows against this test instead of their own")

    show_parser = commands.add_parser("show", help="list the eligible lines of one file")
    show_parser.add_argument("file")
    show_parser.add_argument("--commit", default="HEAD")

    options = parser.parse_args()
    os.chdir(ROOT)
    if options.command == "draw":
        return draw(options)
    if options.command == "run":
        return run(options)
    return show(options)


if __name__ == "__main__":
    sys.exit(main())
