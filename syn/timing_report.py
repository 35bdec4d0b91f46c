#!/usr/bin/env python3

import argparse
import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)"
PATTERNS = {
    "units": re.compile(r"units( \S+)+$"),
    "unit": re.compile(rf"unit (\S+) cells ([0-9]+) area {NUMBER}$"),
    "corner": re.compile(rf"corner (slow|fast) (setup|hold) wns {NUMBER} tns {NUMBER} worst {NUMBER}$"),
    "path": re.compile(
        rf"path (slow|fast) (setup|hold) (\S+) slack {NUMBER} levels ([0-9]+) start (\S+) end (\S+)$"
    ),
    "point": re.compile(rf"point {NUMBER} (\S+) (\S+)$"),
}
REQUIRED_PATHS = (("slow", "setup"), ("fast", "hold"))


def parse(lines):
    errors = []
    units = []
    cells = {}
    corners = {}
    paths = {}
    current = None
    for number, line in enumerate(lines, 1):
        line = line.rstrip("\n")
        kind = next((name for name, pattern in PATTERNS.items() if pattern.match(line)), None)
        if kind is None:
            errors.append(f"line {number}: unparsed: {line}")
            continue
        fields = PATTERNS[kind].match(line).groups()
        if kind == "units":
            units = line.split()[1:]
        elif kind == "unit":
            cells[fields[0]] = (int(fields[1]), float(fields[2]))
        elif kind == "corner":
            corners[(fields[0], fields[1])] = tuple(float(value) for value in fields[2:])
        elif kind == "path":
            corner, check, unit, slack, levels, start, end = fields
            current = {
                "slack": float(slack),
                "levels": int(levels),
                "start": start,
                "end": end,
                "points": 0,
            }
            paths[(corner, check, unit)] = current
        elif current is None:
            errors.append(f"line {number}: point outside a path")
        else:
            current["points"] += 1

    # every section present
    if not units:
        errors.append("missing section: unit list")
    for unit in units:
        if unit not in cells:
            errors.append(f"missing section: cells of {unit}")
        elif cells[unit][0] == 0 and unit != "top":
            errors.append(f"unit {unit} has no cells in the netlist")
        for corner, check in REQUIRED_PATHS:
            path = paths.get((corner, check, unit))
            if path is None:
                errors.append(f"missing section: {check} path of {unit} at the {corner} corner")
            elif path["points"] == 0:
                errors.append(f"path of {unit} at the {corner} corner has no points")
    for corner in ("slow", "fast"):
        for check in ("setup", "hold"):
            if (corner, check) not in corners:
                errors.append(f"missing section: {check} totals at the {corner} corner")
    return units, cells, corners, paths, errors


def print_tables(units, cells, corners, paths):
    print("corner  check  WNS (ps)  TNS (ps)  worst slack (ps)")
    for (corner, check), (wns, tns, worst) in sorted(corners.items(), reverse=True):
        print(f"{corner:6}  {check:5}  {wns:8.1f}  {tns:8.1f}  {worst:16.1f}")
    print()
    total_cells = sum(count for count, _ in cells.values())
    total_area = sum(area for _, area in cells.values())
    print("unit              cells      area (um2)  setup slack slow (ps)  levels  hold slack fast (ps)")
    for unit in units:
        count, area = cells[unit]
        setup = paths[("slow", "setup", unit)]
        hold = paths[("fast", "hold", unit)]
        print(
            f"{unit:16}  {count:8d}  {area:12.1f}  {setup['slack']:22.1f}  {setup['levels']:6d}"
            f"  {hold['slack']:20.1f}"
        )
    print(f"{'total':16}  {total_cells:8d}  {total_area:12.1f}")
    print()
    print("worst setup path of each unit at the slow corner")
    for unit in units:
        setup = paths[("slow", "setup", unit)]
        print(f"{unit:16}  {setup['slack']:8.1f}  {setup['start']} -> {setup['end']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    arguments = parser.parse_args()
    with open(arguments.log, encoding="utf-8") as handle:
        units, cells, corners, paths, errors = parse(handle.readlines())
    if errors:
        for error in errors:
            print(f"timing: {error}", file=sys.stderr)
        return 1
    print_tables(units, cells, corners, paths)
    return 0


if __name__ == "__main__":
    sys.exit(main())
