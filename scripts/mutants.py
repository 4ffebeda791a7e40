#!/usr/bin/env python3

import argparse
import csv
import hashlib
import io
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.rst"
SEED = "pf-mutants-1"
PER_CLASS = 15
EXCLUDED = {"pf_pkg.sv", "pf_trig_pkg.sv", "pf_ram_1r1w.sv", "pf_reset_sync.sv"}
UNIT_TESTS = {
    "pf_ctx_store": "unit_ctx_store_min",
    "pf_ffe": "unit_ffe",
    "pf_ffe_lane": "unit_ffe",
    "pf_pilot": "pilot_40",
}
DEFAULT_TEST = "share_4"
CI_UNITS = {"pf_ctx_store", "pf_ffe", "pf_ffe_lane"}
COLUMNS = ["ID", "Unit", "Line", "Class", "Operator", "Old", "New", "Test", "CI", "Waiver"]
REMOVED_COLUMNS = ["ID", "Unit", "Line", "Old", "New", "Reason"]
REMOVED_HEADING = """
Removed rows
------------

These rows left the table because their mutant did not build or their line
is gone. Their lines are not drawn again.

.. csv-table::
   :header: {header}
   :widths: auto

"""

HEADING = """\
Planted faults
==============

Every row below is a deliberate test bug. It is applied to a copy of the RTL
under ``build/mutants/<id>/rtl/`` and is never a define or a switch in the
product. We use the rows to show that the tests see a one-line change of the
logic, and a row counts as killed only when its test fails with a data
mismatch, an assertion or the cycle watchdog. A build error or a wall-clock
time-out is not a kill.

The lines were drawn once with ``scripts/mutants.py draw``, which shuffles the
candidate lines of every unit with ``shuf`` and a random source made from a
fixed seed. It takes 15 lines of control logic and 15 of datapath, and picks
each fault from a fixed list of operators. A row leaves the table only if its
mutant no longer builds or its line is gone (``scripts/mutants.py remove ID
REASON`` moves it to the removed rows), and a later draw only adds rows.

``make mutants`` runs the rows whose unit is in ``MUTANT_UNITS``, which the CI
column follows. It fails if one of them survives without a waiver (at most two
in the table, each with its reason) or does not build.

.. csv-table::
   :header: {header}
   :widths: auto

"""

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "localparam",
    "parameter", "typedef", "var", "automatic", "input", "output", "inout", "import",
    "module", "endmodule", "function", "endfunction", "task", "endtask", "struct",
}
SKIP_START = re.compile(
    r"^(end\w*\b|begin\b|else\s+begin\b|else$|default\s*:|always_ff\b|always_comb\b|always_latch\b"
    r"|initial\b|final\b|generate\b|\)|\}|\.|#\(|`(?!PF_)\w+|for\s*\(\s*genvar\b)")
TYPED_DECL = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?(\s+(un)?signed)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(;|=|,)")
KEYWORDS = {"assign", "return", "else", "if", "for", "case", "unique", "priority", "begin", "end"}
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
CONTROL_WORDS = {
    "valid", "ready", "ptr", "count", "cnt", "counter", "state", "en", "enable", "sel",
    "select", "busy", "done", "restart", "req", "ack", "full", "empty", "pop", "push",
    "take", "apply", "last", "first", "addr", "waddr", "raddr", "we", "wr", "rd", "head",
    "gen", "seq", "ctx", "slot", "credit", "stall", "flush", "lock", "locked", "slip",
    "hunt", "epoch", "cfg", "start", "stop", "owner", "round", "commit", "reset", "rst",
    "drain", "draining", "pending", "pend", "grant", "idle", "step", "period", "frame",
    "group", "groups", "held", "level", "accept", "issue", "tdest", "tvalid", "tready",
    "tlast", "psel", "penable", "pwrite", "paddr", "pready", "timer", "wait", "hit",
    "miss", "ahead", "behind", "phase_valid", "underrun", "overflow", "busy", "keep",
    "queue", "credits", "fill", "index", "ptrs", "run", "mode", "match", "found",
}
DATA_WORDS = {
    "re", "im", "sample", "samples", "sym", "syms", "symbol", "tap", "taps", "phase",
    "phases", "llr", "llrs", "acc", "sum", "sums", "product", "prod", "term", "dist",
    "err", "error", "metric", "angle", "theta", "delta", "phasor", "cosine", "sine", "rot",
    "rounded", "shifted", "value", "window", "mag", "grad", "gradient", "est", "freq",
    "x", "y", "z", "decision", "diff", "mult", "mul", "sat", "cplx", "tail", "ext",
    "block", "mu", "stat", "unwrap", "rotate", "derot", "scale", "dec", "bits", "cma",
    "dd", "radius", "power", "corr", "conj", "atan", "cordic", "min", "max", "argmin",
    "half", "offset", "dphi", "estimate",
}


# LINE SELECTION

def code_part(line):
    return line.split("//", 1)[0].rstrip()


def depth_change(text):
    return text.count("(") + text.count("{") - text.count(")") - text.count("}")


def candidates(path):
    """Yield (number, text, in_reset) for every line of logic in one unit."""
    lines = path.read_text().splitlines()
    carry = 0  # open parens of a skipped statement running over several lines
    carry_to_semicolon = False
    checks = 0
    reset_indent = None
    for number, raw in enumerate(lines, 1):
        code = code_part(raw)
        text = code.strip()
        indent = len(code) - len(code.lstrip())
        if text.startswith("`ifndef PF_ASSERT_OFF") or (checks and text.startswith("`if")):
            checks += 1
            continue
        if checks:
            if text.startswith("`endif"):
                checks -= 1
            continue
        if carry > 0 or carry_to_semicolon:
            carry += depth_change(text)
            if carry_to_semicolon and text.endswith(";") and carry <= 0:
                carry_to_semicolon = False
            carry = max(carry, 0)
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_ni\s*\)", text):
            reset_indent = indent
        elif reset_indent is not None and text.startswith("end") and indent <= reset_indent:
            reset_indent = None
        first = re.match(r"^[A-Za-z_]\w*", text)
        first = first.group(0) if first else ""
        statement_skip = (first in DECL_WORDS or text.startswith("`PF_")
                          or (first not in KEYWORDS and (TYPED_DECL.match(text) or INSTANCE.match(text))))
        if statement_skip:
            carry = max(depth_change(text), 0)
            carry_to_semicolon = first in DECL_WORDS and not text.endswith(";") \
                and first not in {"module", "function", "task", "import", "input", "output", "inout"}
            if first in {"module", "function", "task"}:
                carry_to_semicolon = not text.endswith(";")
            continue
        if not text or SKIP_START.match(text) or text in {"else", "begin", "end"}:
            continue
        if re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(", text):
            continue
        yield number, raw, reset_indent is not None


def words(text):
    split = re.sub(r"([a-z])([A-Z])", r"\1_\2", text)
    return [w.lower() for w in re.findall(r"[A-Za-z]+", split.replace(".", "_").replace("_", " "))]


def line_class(text):
    if re.match(r"^\s*for\b", text):
        return "control"
    tokens = words(code_part(text))
    control = sum(t in CONTROL_WORDS for t in tokens)
    data = sum(t in DATA_WORDS for t in tokens)
    return "datapath" if data > control else "control"


# FAULT OPERATORS

def expression_start(code):
    head = re.match(r"^\s*((end\s+)?(else\s+)?if|for|return)\b", code)
    if head and head.group(1) != "return":
        return head.end()
    depth = 0
    for i, ch in enumerate(code):
        depth += (ch in "([{") - (ch in ")]}")
        if depth == 0 and code[i:i + 2] == "<=":
            return i + 2
        if depth == 0 and ch == "=" and code[i - 1] not in "=!<>" and code[i + 1:i + 2] != "=":
            return i + 1
    return head.end() if head else len(code) - len(code.lstrip())


def mask(code):
    """Positions an operator may touch: the expression, outside [] and cast widths."""
    allowed = [False] * len(code)
    start = expression_start(code)
    bracket = 0
    for i in range(start, len(code)):
        if code[i] == "[":
            bracket += 1
        elif code[i] == "]":
            bracket -= 1
        allowed[i] = bracket == 0
    # cast widths such as (A + 1)'(x) and replication counts such as {(W - 1) {x}}
    for match in re.finditer(r"\)'|\)\s*\{", code):
        depth = 0
        for i in range(match.start(), -1, -1):
            depth += code[i] == ")"
            depth -= code[i] == "("
            allowed[i] = False
            if depth == 0:
                break
    return allowed


def first_hit(code, allowed, pattern):
    for match in re.finditer(pattern, code):
        if all(allowed[match.start():match.end()]):
            return match
    return None


def replace(code, match, text):
    return code[:match.start()] + text + code[match.end():]


def op_invert_condition(code, allowed, in_reset):
    match = re.match(r"^(\s*(end\s+)?(else\s+)?if\s*)\((.*)\)(\s*begin)?$", code)
    if not match or depth_change(match.group(4)) != 0:
        return None
    return f"{match.group(1)}(!({match.group(4)})){match.group(5) or ''}"


def op_equality(code, allowed, in_reset):
    match = first_hit(code, allowed, r"(?<![=!<>])(==|!=)(?!=)")
    return match and replace(code, match, "!=" if match.group(0) == "==" else "==")


def op_relational(code, allowed, in_reset):
    match = first_hit(code, allowed, r"(?<![<>=|\-])(<=|>=|<|>)(?![<>=])")
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace(code, match, swap[match.group(0)])


def op_logic(code, allowed, in_reset):
    match = first_hit(code, allowed, r"&&|\|\|")
    return match and replace(code, match, "||" if match.group(0) == "&&" else "&&")


def op_add_sub(code, allowed, in_reset):
    match = first_hit(code, allowed, r"(?<=[\w)\]}'] )[+-](?= )")
    return match and replace(code, match, "-" if match.group(0) == "+" else "+")


def op_constant(code, allowed, in_reset):
    match = first_hit(code, allowed, r"(?<![\w'])(\d+'[bd])?\d+(?![\w'.])")
    if not match:
        return None
    literal = match.group(0)
    prefix, _, digits = literal.rpartition("'")
    base = 10
    if prefix:
        base = 2 if digits.startswith("b") else 10
        prefix, digits = prefix + "'" + digits[0], digits[1:]
    value = int(digits.replace("_", ""), base)
    if prefix.startswith("1'"):
        new = prefix + str(1 - value)
    else:
        digits = format(value + 1 if value == 0 else value - 1, "b" if base == 2 else "d").zfill(len(digits))
        new = prefix + digits
    return replace(code, match, new)


def op_ternary(code, allowed, in_reset):
    question = first_hit(code, allowed, r"\?")
    if not question:
        return None
    depth, colon, end = 0, None, len(code)
    for i in range(question.end(), len(code)):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            if depth == 0:
                end = i
                break
            depth -= 1
        elif depth == 0 and ch == ":" and colon is None:
            colon = i
        elif depth == 0 and ch in ";,?" and colon is not None:
            end = i
            break
        elif depth == 0 and ch == "?":
            return None
    if colon is None or (end == len(code) and not code.endswith(";")):
        return None
    left, right = code[question.end():colon].strip(), code[colon + 1:end].strip()
    return f"{code[:question.end()]} {right} : {left}{code[end:]}"


def op_drop_term(code, allowed, in_reset):
    if not code.endswith(";"):
        return None
    hits = [m for m in re.finditer(r"(?<=[\w)\]}'] )([+-]|&&|\|\|)(?= )", code)
            if all(allowed[m.start():m.end()])]
    if not hits:
        return None
    last = hits[-1]
    depth = 0
    for i in range(last.end(), len(code)):
        depth += code[i] in "([{"
        depth -= code[i] in ")]}"
        if depth < 0 or (depth == 0 and code[i] == ";"):
            return code[:last.start()].rstrip() + code[i:]
    return None


def op_reset_value(code, allowed, in_reset):
    match = re.match(r"^(\s*\S.*?<=\s*)('0|'1|\d*'b[01]|0|1)(\s*;)$", code)
    if not in_reset or not match:
        return None
    flip = {"'0": "'1", "'1": "'0", "0": "1", "1": "0"}
    value = match.group(2)
    new = flip.get(value) or value[:-1] + ("1" if value.endswith("0") else "0")
    return match.group(1) + new + match.group(3)


OPERATORS = [
    ("reset value inverted", op_reset_value),
    ("condition inverted", op_invert_condition),
    ("== and != swapped", op_equality),
    ("< and <= swapped", op_relational),
    ("&& and || swapped", op_logic),
    ("+ and - swapped", op_add_sub),
    ("constant plus or minus one", op_constant),
    ("?: arms swapped", op_ternary),
    ("term dropped", op_drop_term),
]


def fault(text, in_reset, turn):
    code = code_part(text)
    allowed = mask(code)
    found = []
    for name, operator in OPERATORS:
        new = operator(code, allowed, in_reset)
        if new and new != code:
            found.append((name, new.strip()))
    if not found:
        return None
    # a reset line always gets its value inverted
    return found[0] if found[0][0] == "reset value inverted" else found[turn % len(found)]


# TABLE

def read_table():
    """Rows of the table and rows removed from it."""
    if not TABLE.exists():
        return [], []
    tables = TABLE.read_text().split(".. csv-table::")[1:]
    found = []
    for columns, table in zip((COLUMNS, REMOVED_COLUMNS), tables):
        body = [line.strip() for line in table.splitlines()[1:]
                if line.startswith("   ") and not line.strip().startswith(":")]
        rows = []
        for cells in csv.reader(io.StringIO("\n".join(body)), skipinitialspace=True):
            row = dict(zip(columns, cells))
            for key in ("Old", "New"):
                row[key] = row[key].strip("`")
            rows.append(row)
        found.append(rows)
    return found[0], found[1] if len(found) > 1 else []


def csv_body(rows, columns):
    out = io.StringIO()
    writer = csv.writer(out, lineterminator="\n")
    for row in rows:
        cells = dict(row, Old=f"``{row['Old']}``", New=f"``{row['New']}``")
        writer.writerow([cells[key] for key in columns])
    return "".join(f"   {line}\n" for line in out.getvalue().splitlines())


def write_table(rows, removed):
    def header(columns):
        return ", ".join(f'"{name}"' for name in columns)
    text = HEADING.format(header=header(COLUMNS)) + csv_body(rows, COLUMNS)
    if removed:
        text += REMOVED_HEADING.format(header=header(REMOVED_COLUMNS))
        text += csv_body(removed, REMOVED_COLUMNS)
    TABLE.write_text(text)


def random_source(path):
    blocks = (hashlib.sha256(f"{SEED}:{n}".encode()).digest() for n in range(1 << 15))
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(b"".join(blocks))


def draw(args):
    rows, removed = read_table()
    used = {(row["Unit"], row["Old"]) for row in rows + removed}
    pool = {}
    for path in sorted((ROOT / "rtl").glob("pf_*.sv")):
        if path.name in EXCLUDED:
            continue
        for number, text, in_reset in candidates(path):
            pool[f"{path.stem}:{number}"] = (path.stem, number, text, in_reset)
    source = ROOT / args.build / "random-source"
    random_source(source)
    order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(pool) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()
    need = {"control": PER_CLASS, "datapath": PER_CLASS}
    for row in rows:
        need[row["Class"]] -= 1
    serial = max((int(row["ID"][1:]) for row in rows + removed), default=0)
    for turn, key in enumerate(order):
        unit, number, text, in_reset = pool[key]
        kind = line_class(text)
        if need[kind] <= 0 or (unit, text.strip()) in used:
            continue
        picked = fault(text, in_reset, turn)
        if not picked:
            continue
        serial += 1
        need[kind] -= 1
        rows.append({"ID": f"m{serial:02d}", "Unit": unit, "Line": str(number), "Class": kind,
                     "Operator": picked[0], "Old": code_part(text).strip(), "New": picked[1],
                     "Test": UNIT_TESTS.get(unit, DEFAULT_TEST),
                     "CI": "yes" if unit in CI_UNITS else "no", "Waiver": ""})
        if not any(need.values()):
            break
    write_table(rows, removed)
    for row in rows:
        print(f"{row['ID']} {row['Unit']}:{row['Line']} {row['Class']}: {row['Old']}  ->  {row['New']}")


# APPLY AND REPORT

def remove(args):
    rows, removed = read_table()
    row = next(r for r in rows if r["ID"] == args.id)
    rows.remove(row)
    removed.append(dict(row, Reason=args.reason))
    write_table(rows, removed)


def rows_for(args):
    for row in read_table()[0]:
        if row["Unit"] in args.units:
            print(f"{row['ID']}:{row['Test']}")


def relocate(text, prefix):
    return re.sub(r"(^|\s|\+incdir\+|\+)rtl(?=/|\s|$)", lambda m: m.group(1) + f"{prefix}/rtl", text,
                  flags=re.M)


def apply(args):
    row = next(r for r in read_table()[0] if r["ID"] == args.id)
    work = Path(args.dir)
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / "rtl" / f"{row['Unit']}.sv"
    lines = target.read_text().splitlines(keepends=True)
    hits = [n for n, line in enumerate(lines) if code_part(line).strip() == row["Old"]]
    if not hits:
        (work / "result").write_text("line-gone\n")
        sys.exit(f"{row['ID']}: line gone from rtl/{target.name}: {row['Old']}")
    number = min(hits, key=lambda n: abs(n + 1 - int(row["Line"])))
    line = lines[number]
    indent = line[:len(line) - len(line.lstrip())]
    comment = line[len(code_part(line)):].rstrip("\n")
    lines[number] = f"{indent}{row['New']}{comment}\n"
    target.write_text("".join(lines))
    for listing in (work / "rtl").glob("*.f"):
        listing.write_text(relocate(listing.read_text(), str(work)))
    for name in args.lists:
        if not name.startswith("rtl/"):
            copy = work / name
            copy.parent.mkdir(parents=True, exist_ok=True)
            copy.write_text(relocate((ROOT / name).read_text(), str(work)))


def report(args):
    rows = {row["ID"]: row for row in read_table()[0]}
    waivers = [row["ID"] for row in rows.values() if row["Waiver"]]
    count = {"passed": 0, "failed": 0, "skipped": 0}
    for ident in args.ids:
        row = rows[ident]
        result_file = Path(args.build) / ident / "result"
        result = result_file.read_text().strip() if result_file.exists() else "missing"
        if result == "killed":
            count["passed"] += 1
            note = ""
        elif result == "survived" and row["Waiver"]:
            count["skipped"] += 1
            note = f" (waived: {row['Waiver']})"
        else:
            count["failed"] += 1
            note = f" (see {result_file.parent})"
            if result in ("build-error", "line-gone"):
                note = f" (remove the row with 'remove {ident}' and draw again, see {result_file.parent})"
        print(f"{ident} {row['Unit']} {row['Test']}: {result}{note}")
    if len(waivers) > 2:
        print(f"ERROR: {len(waivers)} waivers in {TABLE.name}, at most two are allowed")
        count["failed"] += 1
    skipped = f", {count['skipped']} skipped" if count["skipped"] else ""
    print(f"{count['passed']} passed, {count['failed']} failed{skipped}")
    return 1 if count["failed"] else 0


def main():
    parser = argparse.ArgumentParser(description="Planted RTL faults of dv/mutants.rst.")
    parser.add_argument("--build", default="build/mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("draw", help="add rows until the table holds 15 of each class")
    command = commands.add_parser("remove", help="move ID to the removed rows")
    command.add_argument("id")
    command.add_argument("reason")
    command = commands.add_parser("rows", help="print ID:TEST of the rows of these units")
    command.add_argument("units", nargs="*")
    command = commands.add_parser("apply", help="copy rtl/ into DIR with the fault of ID")
    command.add_argument("id")
    command.add_argument("dir")
    command.add_argument("lists", nargs="*")
    command = commands.add_parser("report", help="print the results of these rows")
    command.add_argument("ids", nargs="*")
    args = parser.parse_args()
    actions = {"draw": draw, "remove": remove, "rows": rows_for, "apply": apply, "report": report}
    sys.exit(actions[args.command](args))


if __name__ == "__main__":
    main()
