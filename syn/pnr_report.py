#!/usr/bin/env python3

import argparse
import json
import pathlib
import re
import sys

CHECKS = (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))
ELAPSED = re.compile(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: ([0-9]+)KB")


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def read_unit(logs):
    errors = []
    metrics = {}
    for path in sorted(logs.glob("*.json")):
        try:
            metrics.update(json.loads(path.read_text()))
        except (OSError, ValueError) as error:
            errors.append(f"{path.name}: {error}")

    # the flow's own finish report carries the corner figures added by corners.tcl
    def value(key):
        for name in (f"finish__{key}", key):
            if name in metrics:
                return metrics[name]
        errors.append(f"missing metric {key}")
        return None

    row = {}
    for corner, check in CHECKS:
        row[(corner, check)] = value(f"timing__{check}__ws__corner:{corner}")
    row["cells"] = value("design__instance__count__stdcell")
    row["macros"] = value("design__instance__count__macros")
    row["area"] = value("design__instance__area")
    row["utilization"] = value("design__instance__utilization")
    row["drc"] = metrics.get("detailedroute__route__drc_errors")
    if row["drc"] is None:
        errors.append("missing metric detailedroute__route__drc_errors")

    # wall time and peak memory of every step
    steps = 0
    row["seconds"] = 0.0
    row["memory"] = 0
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                steps += 1
                row["seconds"] += seconds(match.group(1))
                row["memory"] = max(row["memory"], int(match.group(2)))
    if steps == 0:
        errors.append("no step times in the logs")
    if not (logs / "6_report.log").exists():
        errors.append("no finish report, the flow did not complete")
    return row, errors


def failures(row):
    found = []
    if row["drc"] is not None and row["drc"] != 0:
        found.append(f"{row['drc']} DRC violations")
    for corner, check in CHECKS:
        slack = row[(corner, check)]
        if slack is not None and slack < 0:
            found.append(f"{check} slack {slack:.1f} ps at {corner}")
    return found


def show(number, form):
    return "-" if number is None else format(number, form)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=pathlib.Path, help="the flow's WORK_HOME")
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    header = ("unit", "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "cells", "macros",
              "area um2", "util", "time min", "peak GB", "result")
    rows = []
    failed = False
    for unit in arguments.units:
        logs = arguments.work / "logs" / "asap7" / unit / "base"
        row, errors = read_unit(logs)
        problems = errors + failures(row)
        failed = failed or bool(problems)
        rows.append([unit] + [show(row[key], ".1f") for key in CHECKS]
                    + [show(row["drc"], "d"), show(row["cells"], "d"), show(row["macros"], "d"),
                       show(row["area"], ".0f"), show(row["utilization"], ".2f"),
                       f"{row['seconds'] / 60:.1f}", f"{row['memory'] / 1048576:.1f}",
                       "pass" if not problems else "FAIL"])
        for problem in problems:
            print(f"{unit}: {problem}", file=sys.stderr)

    widths = [max(len(str(line[column])) for line in [header] + rows)
              for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(line, widths)))
    print("slack in ps, a negative setup or hold slack at WC or BC fails the unit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
