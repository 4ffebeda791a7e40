#!/usr/bin/env python3

import argparse
import csv
import hashlib
import io
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.rst"
COLUMNS = ["ID", "Unit", "Line", "Class", "Operator", "Old", "New", "Test", "Waiver"]
REMOVED_COLUMNS = ["ID", "Unit", "Line", "Old", "New", "Reason"]
MAX_WAIVERS = 2

# DRAW SETTINGS
SEED = "pf-mutants-1"
PER_CLASS = 15
EXCLUDED = {"pf_pkg.sv", "pf_trig_pkg.sv", "pf_ram_1r1w.sv", "pf_reset_sync.sv"}
UNIT_TESTS = {
    "pf_ctx_store": "unit_ctx_store_min",
    "pf_ffe": "unit_ffe",
    "pf_ffe_lane": "unit_ffe",
    "pf_pilot": "relock_new_offset",
}
DEFAULT_TEST = "share_4_min"

REMOVED_SECTION = """
Removed rows
------------

These rows left the table because their mutant did not build or their line
is gone. Their lines are not drawn again.

.. csv-table::
   :header: {header}
   :widths: auto

"""

# LINE SELECTION
DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "localparam",
    "parameter", "typedef", "var", "automatic", "input", "output", "inout", "import",
    "module", "endmodule", "function", "endfunction", "task", "endtask", "struct",
}
KEYWORDS = {"assign", "return", "else", "if", "for", "case", "unique", "priority", "begin", "end"}
SKIP_START = re.compile(
    r"^(end\w*\b|begin\b|else\s+begin\b|else$|default\s*:|always_ff\b|always_comb\b|always_latch\b"
    r"|initial\b|final\b|generate\b|\)|\}|\.|#\(|`(?!PF_)\w+|for\s*\(\s*genvar\b"
    r"|(unique\s+|priority\s+)?case[zx]?\s*\()")
TYPED_DECL = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?(\s+(un)?signed)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(;|=|,)")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
RESET_BRANCH = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_ni\s*\)")
CONTROL_WORDS = set("""
    valid ready ptr count cnt counter state en enable sel select busy done restart req ack full
    empty pop push take apply last first addr waddr raddr we wr rd head gen seq ctx slot credit
    stall flush lock locked slip hunt epoch cfg start stop owner round commit reset rst drain
    draining pending pend grant idle step period frame group groups held level accept issue tdest
    tvalid tready tlast psel penable pwrite paddr pready timer wait hit miss ahead behind
    phase_valid underrun overflow keep queue credits fill index ptrs run mode match found
""".split())
DATA_WORDS = set("""
    re im sample samples sym syms symbol tap taps phase phases llr llrs acc sum sums product prod
    term dist err error metric angle theta delta phasor cosine sine rot rounded shifted value
    window mag grad gradient est freq x y z decision diff mult mul sat cplx tail ext block mu stat
    unwrap rotate derot scale dec bits cma dd radius power corr conj atan cordic min max argmin
    half offset dphi estimate
""".split())


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def depth_change(text):
    return text.count("(") + text.count("{") - text.count(")") - text.count("}")


def candidates(path):
    carry = 0
    carry_to_semicolon = False
    checks = 0
    reset_indent = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code = code_part(raw)
        text = code.strip()
        indent = len(code) - len(code.lstrip())

        # assertion blocks
        if text.startswith("`ifndef PF_ASSERT_OFF") or (checks and text.startswith("`if")):
            checks += 1
            continue
        if checks:
            checks -= text.startswith("`endif")
            continue

        # rest of a skipped statement
        if carry > 0 or carry_to_semicolon:
            carry = max(carry + depth_change(text), 0)
            if carry_to_semicolon and text.endswith(";") and carry == 0:
                carry_to_semicolon = False
            continue

        if RESET_BRANCH.match(text):
            reset_indent = indent
        elif reset_indent is not None and text.startswith("end") and indent <= reset_indent:
            reset_indent = None

        first = re.match(r"^[A-Za-z_]\w*", text)
        first = first.group(0) if first else ""
        if (first in DECL_WORDS or text.startswith("`PF_")
                or (first not in KEYWORDS and (TYPED_DECL.match(text) or INSTANCE.match(text)))):
            carry = max(depth_change(text), 0)
            if first in {"module", "function", "task"}:
                carry_to_semicolon = not text.endswith(";")
            else:
                carry_to_semicolon = (first in DECL_WORDS and not text.endswith(";")
                                      and first not in {"import", "input", "output", "inout"})
            continue
        if text and not SKIP_START.match(text):
            yield number, raw, reset_indent is not None


def line_class(text):
    if re.match(r"^\s*for\b", text):
        return "control"
    split = re.sub(r"([a-z])([A-Z])", r"\1_\2", code_part(text)).replace(".", "_").replace("_", " ")
    tokens = [word.lower() for word in re.findall(r"[A-Za-z]+", split)]
    control = sum(token in CONTROL_WORDS for token in tokens)
    data = sum(token in DATA_WORDS for token in tokens)
    return "datapath" if data > control else "control"


# FAULT OPERATORS
def expression_start(code):
    head = re.match(r"^\s*((end\s+)?(else\s+)?if|for|return)\b", code)
    if head and head.group(1) != "return":
        return head.end()
    depth = 0
    for i, char in enumerate(code):
        depth += (char in "([{") - (char in ")]}")
        if depth == 0 and code[i:i + 2] == "<=":
            return i + 2
        if depth == 0 and char == "=" and code[i - 1] not in "=!<>" and code[i + 1:i + 2] != "=":
            return i + 1
    return head.end() if head else len(code) - len(code.lstrip())


def mask(code):
    allowed = [False] * len(code)
    bracket = 0
    for i in range(expression_start(code), len(code)):
        bracket += (code[i] == "[") - (code[i] == "]")
        allowed[i] = bracket == 0

    # cast widths such as (A + 1)'(x) and replication counts such as {(W - 1) {x}}
    for match in re.finditer(r"\)'|\)\s*\{", code):
        depth = 0
        for i in range(match.start(), -1, -1):
            depth += (code[i] == ")") - (code[i] == "(")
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


def op_reset_value(code, allowed, in_reset):
    match = re.match(r"^(\s*\S.*?<=\s*)('0|'1|\d*'b[01]|0|1)(\s*;)$", code)
    if not in_reset or not match:
        return None
    value = match.group(2)
    flip = {"'0": "'1", "'1": "'0", "0": "1", "1": "0"}
    new = flip.get(value) or value[:-1] + ("1" if value.endswith("0") else "0")
    return match.group(1) + new + match.group(3)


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
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return match and replace(code, match, swap[match.group(0)])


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
    prefix, _, digits = match.group(0).rpartition("'")
    base = 10
    if prefix:
        base = 2 if digits.startswith("b") else 10
        prefix, digits = prefix + "'" + digits[0], digits[1:]
    value = int(digits.replace("_", ""), base)
    if prefix.startswith("1'"):
        return replace(code, match, prefix + str(1 - value))
    value = value + 1 if value == 0 else value - 1
    return replace(code, match, prefix + format(value, "b" if base == 2 else "d").zfill(len(digits)))


def op_ternary(code, allowed, in_reset):
    question = first_hit(code, allowed, r"\?")
    if not question:
        return None
    depth, colon, end = 0, None, len(code)
    for i in range(question.end(), len(code)):
        char = code[i]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = i
                break
            depth -= 1
        elif depth == 0 and char == ":" and colon is None:
            colon = i
        elif depth == 0 and char in ";,?" and colon is not None:
            end = i
            break
        elif depth == 0 and char == "?":
            return None
    if colon is None or (end == len(code) and not code.endswith(";")):
        return None
    left, right = code[question.end():colon].strip(), code[colon + 1:end].strip()
    return f"{code[:question.end()]} {right} : {left}{code[end:]}"


def op_drop_term(code, allowed, in_reset):
    if not code.endswith(";"):
        return None
    hits = [match for match in re.finditer(r"(?<=[\w)\]}'] )([+-]|&&|\|\|)(?= )", code)
            if all(allowed[match.start():match.end()])]
    if not hits:
        return None
    depth = 0
    for i in range(hits[-1].end(), len(code)):
        depth += (code[i] in "([{") - (code[i] in ")]}")
        if depth < 0 or (depth == 0 and code[i] == ";"):
            return code[:hits[-1].start()].rstrip() + code[i:]
    return None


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

    # A line of a reset branch always gets its value inverted.
    if found[0][0] == "reset value inverted":
        return found[0]
    return found[turn % len(found)]


# TABLE
def table_bodies(lines):
    bodies = []
    for number, line in enumerate(lines):
        if not line.startswith(".. csv-table::"):
            continue
        first = number + 1
        while first < len(lines) and (not lines[first].strip() or lines[first].strip().startswith(":")):
            first += 1
        end = first
        while end < len(lines) and lines[end].startswith("   "):
            end += 1
        bodies.append((first, end))
    return bodies


def read_table():
    lines = TABLE.read_text().splitlines()
    found = []
    for columns, (first, end) in zip((COLUMNS, REMOVED_COLUMNS), table_bodies(lines)):
        rows = []
        body = "\n".join(line.strip() for line in lines[first:end])
        for cells in csv.reader(io.StringIO(body), skipinitialspace=True):
            if len(cells) != len(columns):
                sys.exit(f"ERROR: {TABLE.name}: a row has {len(cells)} cells, expected {len(columns)}: {cells}")
            row = dict(zip(columns, cells))
            row["Old"], row["New"] = row["Old"].strip("`"), row["New"].strip("`")
            rows.append(row)
        found.append(rows)
    return found[0], found[1] if len(found) > 1 else []


def csv_body(rows, columns):
    out = io.StringIO()
    writer = csv.writer(out, lineterminator="\n")
    for row in rows:
        cells = dict(row, Old=f"``{row['Old']}``", New=f"``{row['New']}``")
        writer.writerow([cells[key] for key in columns])
    return [f"   {line}" for line in out.getvalue().splitlines()]


def write_table(rows, removed):
    lines = TABLE.read_text().splitlines()
    bodies = table_bodies(lines)
    if removed and len(bodies) < 2:
        header = ", ".join(f'"{name}"' for name in REMOVED_COLUMNS)
        lines += REMOVED_SECTION.format(header=header).splitlines() + csv_body(removed, REMOVED_COLUMNS)
    elif len(bodies) > 1:
        first, end = bodies[1]
        lines[first:end] = csv_body(removed, REMOVED_COLUMNS)
    first, end = bodies[0]
    lines[first:end] = csv_body(rows, COLUMNS)
    TABLE.write_text("\n".join(lines) + "\n")


def find_row(ident):
    row = next((row for row in read_table()[0] if row["ID"] == ident), None)
    if row is None:
        sys.exit(f"ERROR: {ident} is not a row of {TABLE.name}")
    return row


# COMMANDS
def draw(args):
    rows, removed = read_table()
    used = {(row["Unit"], row["Old"]) for row in rows + removed}
    pool = {}
    for path in sorted((ROOT / "rtl").glob("pf_*.sv")):
        if path.name not in EXCLUDED:
            for number, text, in_reset in candidates(path):
                pool[f"{path.stem}:{number}"] = (path.stem, number, text, in_reset)

    # shuf reads its randomness from a file made from the fixed seed
    source = Path(args.build) / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{SEED}:{n}".encode()).digest() for n in range(1 << 15)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(pool) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()

    need = {"control": PER_CLASS, "datapath": PER_CLASS}
    for row in rows:
        need[row["Class"]] -= 1
    serial = max((int(row["ID"][1:]) for row in rows + removed), default=0)
    added = []
    for turn, key in enumerate(order):
        if not any(count > 0 for count in need.values()):
            break
        unit, number, text, in_reset = pool[key]
        kind = line_class(text)
        picked = need[kind] > 0 and (unit, text.strip()) not in used and fault(text, in_reset, turn)
        if not picked:
            continue
        serial += 1
        need[kind] -= 1
        added.append({"ID": f"m{serial:02d}", "Unit": unit, "Line": str(number), "Class": kind,
                      "Operator": picked[0], "Old": code_part(text).strip(), "New": picked[1],
                      "Test": UNIT_TESTS.get(unit, DEFAULT_TEST), "Waiver": ""})
    write_table(rows + added, removed)
    for row in added:
        print(f"added {row['ID']} {row['Unit']}:{row['Line']} {row['Class']}: {row['Old']}  ->  {row['New']}")
    print(f"{len(added)} rows added, {len(rows) + len(added)} in the table")


def remove(args):
    rows, removed = read_table()
    row = find_row(args.id)
    rows = [other for other in rows if other["ID"] != args.id]
    write_table(rows, removed + [dict(row, Reason=args.reason)])


def list_rows(args):
    for row in read_table()[0]:
        chosen = row["Unit"] in args.units if args.units else row["Unit"] not in args.skip
        if chosen:
            print(f"{row['ID']}:{row['Test']}")


def apply(args):
    row = find_row(args.id)
    work = Path(args.dir).resolve()
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    source = ROOT / "rtl" / f"{row['Unit']}.sv"
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    hits = [n for n, line in enumerate(lines) if code_part(line).strip() == row["Old"]]
    if not hits:
        (work / "result").write_text("line-gone\n")
        print(f"{row['ID']}: line gone, rtl/{source.name} no longer holds: {row['Old']}")
        return 0

    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "dv").symlink_to(ROOT / "dv")
    target = work / "rtl" / source.name
    number = min(hits, key=lambda n: abs(n + 1 - int(row["Line"])))
    line = lines[number]
    indent = line[:len(line) - len(line.lstrip())]
    comment = line[len(code_part(line)):].rstrip("\n")
    lines[number] = f"{indent}{row['New']}{comment}\n"
    target.write_text("".join(lines))
    return 0


def report(args):
    rows = {row["ID"]: row for row in read_table()[0]}
    counts = dict.fromkeys(["killed", "waived", "survived", "line gone", "not built", "timed out",
                            "no failure line", "no disk space", "no result"], 0)
    for ident in args.ids:
        row = rows[ident]
        result_file = Path(args.build) / ident / "result"
        result = result_file.read_text().strip() if result_file.exists() else "no result"
        note = ""
        if result == "killed":
            kind = "killed"
        elif result == "survived" and row["Waiver"]:
            kind, note = "waived", f": {row['Waiver']}"
        elif result == "survived":
            kind, note = "survived", f", see {result_file.parent}/run.log"
        elif result == "line-gone":
            kind = "line gone"
            note = (f", rtl/{row['Unit']}.sv no longer holds its old text. Move the row with"
                    f" \"scripts/mutants.py remove {ident} 'its line is gone'\" and refill with \"make mutants-draw\"")
        elif result == "build-error":
            kind, note = "not built", f", see {result_file.parent}/build.log"
        elif result == "timeout":
            kind, note = "timed out", f", see {result_file.parent}/run.log"
        elif result == "no-failure-line":
            kind, note = "no failure line", f", the test failed without one, see {result_file.parent}/run.log"
        elif result == "no-space":
            kind, note = "no disk space", f", see {result_file.parent}/build.log and run.log"
        else:
            kind = "no result"
        counts[kind] += 1
        print(f"{ident} {row['Unit']} {row['Test']}: {kind}{note}")

    waivers = sum(bool(row["Waiver"]) for row in rows.values())
    if waivers > MAX_WAIVERS:
        print(f"ERROR: {TABLE.name} has {waivers} waivers, at most {MAX_WAIVERS} are allowed")
    print("mutants: " + ", ".join(f"{count} {kind}" for kind, count in counts.items()))
    bad = sum(count for kind, count in counts.items() if kind not in ("killed", "waived"))
    return 1 if bad or waivers > MAX_WAIVERS else 0


def main():
    parser = argparse.ArgumentParser(description="Planted RTL faults of dv/mutants.rst.")
    parser.add_argument("--build", default="build/mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("draw", help=f"add rows until the table holds {PER_CLASS} of each class")
    command = commands.add_parser("remove", help="move ID to the removed rows")
    command.add_argument("id")
    command.add_argument("reason")
    command = commands.add_parser("rows", help="print ID:TEST of the rows of UNITS, or of every unit not skipped")
    command.add_argument("--skip", nargs="*", default=[])
    command.add_argument("units", nargs="*")
    command = commands.add_parser("apply", help="copy rtl/ into DIR with the fault of ID")
    command.add_argument("id")
    command.add_argument("dir")
    command = commands.add_parser("report", help="print the results of these rows")
    command.add_argument("ids", nargs="*")
    args = parser.parse_args()
    actions = {"draw": draw, "remove": remove, "rows": list_rows, "apply": apply, "report": report}
    try:
        status = actions[args.command](args)
        sys.stdout.flush()
    except OSError as error:
        # Output that can no longer be written is dropped, so that the exit
        # status and this line are what the caller sees.
        os.dup2(os.open(os.devnull, os.O_WRONLY), sys.stdout.fileno())
        if isinstance(error, shutil.Error) and error.args and isinstance(error.args[0], list):
            copies = error.args[0]
            reason = f"{len(copies)} files not copied, the first: {copies[0][2]}"
        else:
            reason = f"{error.strerror or error}" + (f": {error.filename}" if error.filename else "")
        print(f"ERROR: mutants.py {args.command}: {reason}", file=sys.stderr)
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
