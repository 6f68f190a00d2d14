#!/usr/bin/env python3
import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF = re.compile(r"^(design|cells|area|macros|unrouted|end)(?: (\S+))?$")
SLACK = re.compile(r"^(setup_worst|setup_total|hold_worst|hold_total) (\w+) (-?[0-9.]+)$")
STATUS = re.compile(r"^(flow_exit|flow_seconds|equivalence_exit|equivalence_seconds) (-?\d+)$")
SYNTH_RUN = re.compile(r"^(exit|seconds|peak_mb) (-?\d+)$")

# Lines of the router's violation report. Each violation begins with its type.
DRC_START = re.compile(r"^\s*violation type:")
DRC_DETAIL = re.compile(r"^\s*(srcs:|bbox\s*=|comment:|layer\s*:)")


class ReportError(Exception):
    pass


def read_signoff(path):
    figures, slacks = {}, {}
    ended = False
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.strip()
        if ended:
            raise ReportError(f"{path}:{number}: text after end")
        if match := SLACK.match(line):
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
        elif match := SIGNOFF.match(line):
            ended = match.group(1) == "end"
            figures[match.group(1)] = match.group(2)
        else:
            raise ReportError(f"{path}:{number}: cannot read: {line}")
    if not ended:
        raise ReportError(f"{path}: no end line, the report was cut short")
    for name in ("design", "cells", "area", "macros", "unrouted"):
        if figures.get(name) is None:
            raise ReportError(f"{path}: no {name}")
    for kind in ("setup_worst", "setup_total", "hold_worst", "hold_total"):
        for corner in CORNERS:
            if (kind, corner) not in slacks:
                raise ReportError(f"{path}: no {kind} at {corner}")
    return figures, slacks


def count_violations(path):
    count = 0
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        if DRC_START.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: cannot read: {line.strip()}")
    return count


def read_status(path):
    status = {}
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        match = STATUS.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot read: {line.strip()}")
        status[match.group(1)] = int(match.group(2))
    for name in ("flow_exit", "flow_seconds", "equivalence_exit", "equivalence_seconds"):
        if name not in status:
            raise ReportError(f"{path}: no {name}")
    return status


def read_synth_seconds(path):
    run = {}
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        match = SYNTH_RUN.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot read: {line.strip()}")
        run[match.group(1)] = int(match.group(2))
    if "seconds" not in run:
        raise ReportError(f"{path}: no seconds")
    return run["seconds"]


def read_unit(build, unit):
    top = f"gr_syn_{unit}"
    reports = os.path.join(build, unit, "reports", "asap7", top, "base")
    drc = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.isfile(drc):
        raise ReportError(f"{unit}: 5_route_drc.rpt is missing")
    violations = count_violations(drc)
    # A routing report without sign-off figures still tells how far the run came.
    if not os.path.isfile(os.path.join(reports, "6_signoff.txt")):
        raise ReportError(f"{unit}: 6_signoff.txt is missing ({violations} routing violations)")
    figures, slacks = read_signoff(os.path.join(reports, "6_signoff.txt"))
    if figures["design"] != top:
        raise ReportError(f"{unit}: the sign-off report is of {figures['design']}")
    status = read_status(os.path.join(build, unit, "status.txt"))
    status["synth_seconds"] = read_synth_seconds(os.path.join(build, "synth", unit, "run.txt"))
    return dict(unit=unit, cells=int(figures["cells"]), area=float(figures["area"]),
                macros=int(figures["macros"]), unrouted=int(figures["unrouted"]),
                violations=violations, slacks=slacks, **status)


def passes(row):
    slack_ok = all(value >= 0 for value in row["slacks"].values())
    return (slack_ok and row["unrouted"] == 0 and row["violations"] == 0
            and row["flow_exit"] == 0 and row["equivalence_exit"] == 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", required=True, help="unit names, parted by blanks")
    args = parser.parse_args()

    columns = ["unit", "cells", "area um2", "macros"]
    for corner in CORNERS:
        columns += [f"setup {corner}", f"setup TNS {corner}", f"hold {corner}", f"hold TNS {corner}"]
    columns += ["unrouted", "DRC", "equivalence", "synthesis s", "flow s", "equivalence s", "result"]
    print(" | ".join(columns))

    failed = []
    for unit in args.units.split():
        try:
            row = read_unit(args.build, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"{unit} | cannot be read: {error}")
            failed.append(unit)
            continue
        cells = [unit, str(row["cells"]), f"{row['area']:.1f}", str(row["macros"])]
        for corner in CORNERS:
            cells += [f"{row['slacks'][(kind, corner)]:.1f}"
                      for kind in ("setup_worst", "setup_total", "hold_worst", "hold_total")]
        equivalence = "proved" if row["equivalence_exit"] == 0 else f"exit {row['equivalence_exit']}"
        result = "pass" if passes(row) else "FAIL"
        cells += [str(row["unrouted"]), str(row["violations"]), equivalence,
                  str(row["synth_seconds"]), str(row["flow_seconds"]),
                  str(row["equivalence_seconds"]), result]
        print(" | ".join(cells))
        if result != "pass":
            failed.append(unit)

    if failed:
        sys.exit(f"layout failed or unreadable: {' '.join(failed)}")


if __name__ == "__main__":
    main()
