#!/usr/bin/env python3
"""One row of layout figures per piece, read from the flow's reports."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def last_match(pattern, text, path, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"{path} has no {what}")
    return found[-1]


def cell_counts(log_path):
    text = read(log_path)
    start = text.rfind("Cell type report:")
    if start < 0:
        raise ReportError(f"{log_path} has no cell type report")
    counts = {}
    for line in text[start:].splitlines()[1:]:
        if not line.startswith("  "):
            break
        match = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+([\d.]+)", line)
        if not match:
            raise ReportError(f"{log_path}: cannot parse '{line}'")
        counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise ReportError(f"{log_path} has no total in its cell type report")
    return counts["Total"] - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)


def signoff(path):
    text = read(path)
    figures = {}
    for line in text.splitlines():
        match = re.fullmatch(r"(setup|hold) (\w+) (-?[\d.]+)|unrouted (\d+)", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        if match.group(4) is not None:
            figures["unrouted"] = int(match.group(4))
        else:
            figures[(match.group(1), match.group(2))] = float(match.group(3))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (check, corner) not in figures:
                raise ReportError(f"{path} has no {check} slack at {corner}")
    if "unrouted" not in figures:
        raise ReportError(f"{path} has no count of unrouted nets")
    return figures


def drc_count(report_path, log_path):
    text = read(report_path)
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if text.strip() and count == 0:
        raise ReportError(f"{report_path}: cannot parse its violations")
    told = int(last_match(r"Number of violations = (\d+)", read(log_path), log_path,
                          "violation count"))
    if told != count:
        raise ReportError(f"{report_path} lists {count} violations, {log_path} tells {told}")
    return count


def piece_row(root, piece):
    base = Path("asap7") / piece / "base"
    reports = root / piece / "reports" / base
    logs = root / piece / "logs" / base
    final_log = logs / "6_report.log"
    area, utilization = last_match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization",
                                   read(final_log), final_log, "design area")
    figures = signoff(reports / "6_pf_signoff.rpt")
    row = {
        "piece": piece,
        "cells": cell_counts(final_log),
        "area": float(area),
        "utilization": float(utilization),
        "drc": drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log"),
        "unrouted": figures["unrouted"],
    }
    for corner in CORNERS:
        row[f"setup {corner}"] = figures[("setup", corner)]
        row[f"hold {corner}"] = figures[("hold", corner)]
    slacks = [row[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
    row["met"] = min(slacks) >= 0 and row["drc"] == 0 and row["unrouted"] == 0
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", type=Path, help="folder with one flow folder per piece")
    parser.add_argument("pieces", nargs="+")
    args = parser.parse_args()

    header = ["piece", "cells", "area um2", "util %"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
    header += ["DRC", "unrouted", "result"]
    print(" | ".join(header))

    errors = 0
    misses = 0
    for piece in args.pieces:
        try:
            row = piece_row(args.root, piece)
        except ReportError as error:
            print(f"ERROR: {piece}: {error}", file=sys.stderr)
            errors += 1
            continue
        cells = [piece, f"{row['cells']:,}", f"{row['area']:,.0f}", f"{row['utilization']:.0f}"]
        cells += [f"{row[f'{check} {corner}']:.1f}" for corner in CORNERS
                  for check in ("setup", "hold")]
        cells += [str(row["drc"]), str(row["unrouted"]), "met" if row["met"] else "MISSED"]
        print(" | ".join(cells))
        misses += not row["met"]

    if errors or misses:
        print(f"{errors} pieces without readable reports, {misses} pieces missed", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
