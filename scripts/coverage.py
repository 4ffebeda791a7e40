#!/usr/bin/env python3

import argparse
import fnmatch
import re
import sys
from pathlib import Path

# EXCLUSIONS
# Each entry is a file pattern and the reason its lines are not counted.
EXCLUDED = {}


class DataError(Exception):
    pass


def points(path):
    text = path.read_text(errors="replace")
    found = 0
    for number, line in enumerate(text.splitlines(), 1):
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            if line.strip() and not line.startswith("#"):
                raise DataError(f"{path} line {number} is not a coverage point: {line[:80]!r}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if "t" not in fields:
            raise DataError(f"{path} line {number} has no point type")
        found += 1
        yield fields, int(match.group(2))
    if not found:
        raise DataError(f"{path} holds no coverage point")


def planned_groups(path):
    return sorted(set(re.findall(r"^\s*covergroup\s+(\w+)", path.read_text(), re.MULTILINE)))


def line_numbers(fields):
    for span in fields.get("S", fields.get("l", "")).split(","):
        first, _, last = span.partition("-")
        if first.isdigit():
            yield from range(int(first), int(last or first) + 1)


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}%" if total else "n/a"


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point figures of the RTL.")
    parser.add_argument("--build", default="build")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--points-target", type=float, default=100.0, help="percent of cover points")
    parser.add_argument("--plan", help="source of the test plan's covergroups, each of which must have data")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    try:
        return report(args)
    except DataError as error:
        print(f"ERROR: coverage: {error}")
        return 1
    except OSError as error:
        where = f": {error.filename}" if error.filename else ""
        print(f"ERROR: coverage: {error.strerror or error}{where}")
        return 1


def report(args):
    # DATA OF EVERY TEST
    # A test that failed or did not build has no data, and is left out.
    missing, failed = [], []
    lines, branches, covers = {}, {}, {}
    for test in args.tests:
        data = Path(args.build) / test / "coverage.dat"
        result = Path(args.build) / test / "result"
        if not data.is_file():
            passed = result.is_file() and result.read_text().strip() == "PASS"
            (missing if passed else failed).append(test)
            continue
        for fields, count in points(data):
            name = fields.get("f", "")
            kind = fields.get("t")
            # Covergroup bins are named by their hierarchy, so the bins of
            # every test and build list merge.
            if kind in ("user", "covergroup"):
                if kind == "covergroup":
                    key = (fields.get("page", "").rpartition("/")[2], fields.get("h", ""))
                else:
                    key = (f"{name}:{fields.get('l', 0)}", fields.get("o", ""))
                covers[key] = covers.get(key, False) or count > 0
                continue
            if not name.startswith(args.prefix) or any(fnmatch.fnmatch(name, p) for p in EXCLUDED):
                continue
            if kind == "line":
                for number in line_numbers(fields):
                    lines[(name, number)] = lines.get((name, number), False) or count > 0
            elif kind == "branch":
                key = (name, fields.get("l"), fields.get("n"), fields.get("o"))
                branches[key] = branches.get(key, False) or count > 0
    if missing:
        print(f"ERROR: no coverage data for {' '.join(missing)} (build with COVERAGE=1 and run make test)")
        return 1
    if not lines or not branches:
        print(f"ERROR: the coverage data holds no line or branch point under {args.prefix}")
        return 1

    # A covergroup of the plan without data counts as missed.
    absent = []
    if args.plan:
        planned = planned_groups(Path(args.plan))
        if not planned:
            raise DataError(f"{args.plan} declares no covergroup")
        measured = {group for group, _ in covers}
        absent = [group for group in planned if group not in measured]

    # FIGURES
    line_hit, branch_hit = sum(lines.values()), sum(branches.values())
    cover_hit, cover_total = sum(covers.values()), len(covers) + len(absent)
    figures = [("lines", line_hit, len(lines), args.target),
               ("branches", branch_hit, len(branches), args.target),
               ("cover points", cover_hit, cover_total, args.points_target)]
    missed = [f"{name} {percent(hit, total)} of {target:g}%" for name, hit, total, target in figures
              if 100.0 * hit < target * total]
    goal = f"{args.target:g}% of lines and branches, {args.points_target:g}% of cover points"
    summary = [f"{name}: {hit} of {total} ({percent(hit, total)})" for name, hit, total, _ in figures]
    summary += [
        f"target: met, {goal}" if not missed else f"target: not met, {', '.join(missed)} (target {goal})",
        f"tests: {len(args.tests) - len(failed)} of {len(args.tests)}" + (f", without {' '.join(failed)}" if failed else ""),
    ]
    if absent:
        summary.append(f"covergroups without data: {' '.join(absent)}")

    # PER FILE
    files = sorted({name for name, _ in lines} | {key[0] for key in branches})
    table = [f"{'file':32} {'lines':>22} {'branches':>22}"]
    for name in files:
        file_lines = [hit for (other, _), hit in lines.items() if other == name]
        file_branches = [hit for key, hit in branches.items() if key[0] == name]
        cells = []
        for hits in (file_lines, file_branches):
            cells.append(f"{sum(hits):>6} of {len(hits):<5} {percent(sum(hits), len(hits)):>6}")
        table.append(f"{name:32} {cells[0]} {cells[1]}")
    unhit = [f"{where} {label}" for (where, label), hit in sorted(covers.items()) if not hit]
    unhit += [f"{group} (no data)" for group in absent]
    holes = [f"{name}:{line} {label}" for (name, line, _, label), hit in
             sorted(branches.items(), key=lambda item: (item[0][0], int(item[0][1] or 0))) if not hit]

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "summary.txt").write_text("\n".join(summary) + "\n")
    (out / "files.txt").write_text("\n".join(table) + "\n")
    (out / "holes.txt").write_text("\n".join(["cover points never hit:"] + unhit + ["", "branches never taken:"] + holes) + "\n")
    excluded = [f"excluded: {pattern} ({reason})" for pattern, reason in EXCLUDED.items()]
    print("\n".join(summary + excluded + [f"details: {out}/files.txt, {out}/holes.txt"]))
    if missed:
        print(f"ERROR: coverage is below its target, {', '.join(missed)}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
