#!/usr/bin/env python3
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_synth import read_units  # noqa: E402

NUMBER = r"(-?[0-9.]+)"
SUMMARY = {
    "unit": r"(\w+)",
    "worst_slack": NUMBER,
    "total_negative_slack": NUMBER,
    "estimate_slack": NUMBER,
    "failing_endpoints": r"(\d+)",
    "cells": r"(\d+)",
    "flops": r"(\d+)",
    "area": NUMBER,
    "macros": r"(\d+)",
}
RUN = {"exit": r"(-?\d+)", "seconds": r"(\d+)", "peak_mb": r"(\d+)"}
PATH = re.compile(r"^path (-?[0-9.]+) (\d+) (\S+) (\S+)$")


def parse(path, fields, endpoints=None):
    if not os.path.isfile(path):
        sys.exit(f"{path}: missing")
    values, ended = {}, False
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.rstrip("\n")
        key = line.split(" ", 1)[0]
        if key in fields and (match := re.fullmatch(f"{key} {fields[key]}", line)):
            values[key] = match.group(1)
        elif endpoints is not None and (match := PATH.match(line)):
            endpoints.append((float(match.group(1)), int(match.group(2)), match.group(3),
                              match.group(4)))
        elif endpoints is not None and line == "end":
            ended = True
        else:
            sys.exit(f"{path}:{number}: cannot read: {line}")
    missing = [key for key in fields if key not in values]
    if missing or (endpoints is not None and not ended):
        sys.exit(f"{path}: missing {' '.join(missing) or 'end'}")
    return values


def write_rst(path, header, rows, details):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines += [f"   {'*' if i == 0 else ' '} - {value}" for i, value in enumerate(row)]
    lines += ["", ".. list-table::", "   :header-rows: 1", "",
              "   * - Unit", "     - Slack ps", "     - Endpoints", "     - Start", "     - End"]
    for line in details:
        unit, slack, count, start, _, end = line.split()
        lines += [f"   * - {unit}", f"     - {slack}", f"     - {count}",
                  f"     - ``{start}``", f"     - ``{end}``"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="syn/units.list")
    parser.add_argument("--build", required=True)
    parser.add_argument("--only", default=".")
    parser.add_argument("--paths", type=int, default=5)
    parser.add_argument("--rst", help="also write the tables as reStructuredText")
    args = parser.parse_args()

    rows, details = [], []
    for unit in read_units(args.units):
        if not re.search(args.only, unit["name"]):
            continue
        out = os.path.join(args.build, unit["name"])
        run = parse(os.path.join(out, "run.txt"), RUN)
        if run["exit"] != "0":
            rows.append((unit["name"], unit["copies"], "failed", "", "", "", "", "", "", "",
                         run["seconds"], run["peak_mb"]))
            continue
        endpoints = []
        summary = parse(os.path.join(out, "summary.txt"), SUMMARY, endpoints)
        rows.append((unit["name"], unit["copies"], summary["worst_slack"],
                     summary["total_negative_slack"], summary["estimate_slack"],
                     summary["failing_endpoints"],
                     summary["cells"], summary["flops"], summary["macros"], summary["area"],
                     run["seconds"], run["peak_mb"]))
        details += [f"{unit['name']:12s} {slack:9.1f} {count:6d}  {start}  ->  {end}"
                    for slack, count, start, end in endpoints[:args.paths]]

    header = ("unit", "copies", "WNS ps", "TNS ps", "estimate ps", "failing", "cells", "flops",
              "macros", "area um2", "time s", "peak MB")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))
    if details:
        print("\nworst failing groups of registers (slack, endpoints, start, end):")
        print("\n".join(details))
    if args.rst:
        write_rst(args.rst, header, rows, details)
    if any(row[2] == "failed" for row in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
