#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")

# units in report order, each with the design files it holds
UNITS = [
    ("register block", ["rtl/ctrl/mk_regs*.sv"]),
    ("job engine", ["rtl/ctrl/mk_job_engine*.sv"]),
    ("control manager", ["rtl/ctrl/mk_ctl_axi.sv"]),
    ("index streamer", ["rtl/ctrl/mk_index_streamer*.sv"]),
    ("row address generator", ["rtl/port/mk_row_addr*.sv"]),
    ("hot-row cache", ["rtl/cache/*.sv"]),
    ("reorder buffer", ["rtl/port/mk_rob*.sv"]),
    ("unpack", ["rtl/port/mk_unpack.sv"]),
    ("reduction datapath", ["rtl/port/mk_reduce*.sv"]),
    ("update table", ["rtl/port/mk_update_table*.sv"]),
    ("row writer", ["rtl/port/mk_row_writer*.sv"]),
    ("output writer", ["rtl/ctrl/mk_out_writer*.sv"]),
    ("power controller", ["rtl/ctrl/mk_power_ctrl.sv"]),
    ("floating point", ["rtl/fp/*.sv"]),
    ("library", ["rtl/lib/*.sv"]),
    ("top level", ["rtl/top/*.sv", "rtl/port/mk_port.sv"]),
    ("packages and interfaces", ["rtl/pkg/*.sv", "rtl/if/*.sv"]),
]

# Cover modules bound to a unit that several units instantiate, and the instance names of those
# holders. Their points are counted and checked for each holder, so that neither hides a miss in
# the other. The range unit serves the gather bag former and the scatter-add path. The harness
# writes these points once added up over the holders, which is left out here, and once per
# instance (coverage_write.cpp).
SHARED_UNITS = {
    "mk_index_streamer_range_cov": ("former", "scatter", "adagrad"),
}

# State machines of the control units, each a case statement on its state register. Verilator
# finds no state machine behind a synchronous reset, so every line and branch point between the
# case and its endcase must be hit instead.
STATE_MACHINES = [
    ("rtl/ctrl/mk_regs.sv", "state"),
    ("rtl/ctrl/mk_job_engine.sv", "stage"),
    ("rtl/ctrl/mk_job_engine_check.sv", "state"),
    ("rtl/ctrl/mk_index_streamer_fetch.sv", "state"),
    ("rtl/ctrl/mk_power_ctrl.sv", "state"),
    ("rtl/cache/mk_row_cache_ways.sv", "state"),
]


def read_list(path):
    names = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            names += read_list(ROOT / line[3:].strip())
        elif line and not line.startswith(("#", "-", "+")):
            names.append(line)
    return names


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return str(path)
    return str(path)


def unit_of(name):
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns):
            return unit
    return "other"


def cover_name(fields):
    """A cover point's name without the path down to its cover module, so that both ports and
    every run add up. A point of a shared unit keeps the name of the instance that holds it."""
    parts = fields.get("h", "").split(".")
    for index, part in enumerate(parts):
        if part.startswith("u_mk_") and part.endswith("_cov"):
            module = part[2:]
            if module in SHARED_UNITS and index >= 2:
                holder = parts[index - 2]
                holder = holder[2:] if holder.startswith("u_") else holder
                return ".".join([module, holder] + parts[index + 1:])
            return ".".join([module] + parts[index + 1:])
    return fields.get("h", "") or fields.get("o", "")


def shared_point(name):
    """The cover module, holder and point of a shared unit's point, or None for another point."""
    module, _, rest = name.partition(".")
    if module not in SHARED_UNITS:
        return None
    holder, _, point = rest.partition(".")
    return module, holder, point


def shared_problems(selected, names):
    """Checks that every selected point of a shared unit is counted apart for each of its
    holders, given the names of every cover point in the data. A holder that holds a * is the
    sum over the holders that Verilator writes."""
    problems = []
    for name in sorted(selected):
        shared = shared_point(name)
        if shared is None:
            continue
        module, holder, point = shared
        if "*" not in holder and holder not in SHARED_UNITS[module]:
            problems.append(f"cover point {name} has a holder that SHARED_UNITS does not list")
            continue
        for other in SHARED_UNITS[module]:
            if f"{module}.{other}.{point}" not in names:
                problems.append(f"cover point {module}.{other}.{point} is not in the data, so "
                                f"it was not written per instance")
    return sorted(set(problems))


def parse(path, points):
    """Adds the counts of one data file to points, keyed by source point."""
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        kind = fields.get("t", "")
        name = relative(fields.get("f", ""))
        if kind in ("user", "covergroup"):
            key = (kind, name, cover_name(fields))
        else:
            key = (kind, name, fields.get("l", ""), fields.get("n", ""), fields.get("o", ""))
        entry = points.get(key)
        if entry is None:
            entry = points[key] = {"fields": fields, "file": name, "count": 0}
        entry["count"] += int(match.group(2))


def write_merged(points, path):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for entry in points.values():
            key = "".join(f"\x01{name}\x02{value}" for name, value in entry["fields"].items())
            out.write(f"C '{key}' {entry['count']}\n")


def read_exclusions(path):
    exclusions, errors = [], []
    if not path.exists():
        return exclusions, [f"{path.relative_to(ROOT)} is missing"]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        target, _, reason = line.partition(" ")
        if not reason.strip():
            errors.append(f"exclusion on line {number} has no reason")
            continue
        if target.startswith("cover:"):
            exclusions.append({"cover": target[6:], "reason": reason.strip(), "used": 0})
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?$", target)
        if not match:
            errors.append(f"exclusion on line {number} names no file and lines")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append({"file": match.group(1), "first": first, "last": last,
                           "reason": reason.strip(), "used": 0})
    return exclusions, errors


def excluded(key, entry, exclusions):
    kind = key[0]
    for exclusion in exclusions:
        if "cover" in exclusion:
            if kind in ("user", "covergroup") and key[2] == exclusion["cover"]:
                exclusion["used"] += 1
                return exclusion
        elif kind not in ("user", "covergroup") and entry["file"] == exclusion["file"]:
            line = int(entry["fields"].get("l", "0") or 0)
            if exclusion["first"] <= line <= exclusion["last"]:
                exclusion["used"] += 1
                return exclusion
    return None


def state_machine_ranges():
    """Line ranges of every case statement on a listed state register."""
    ranges = []
    for name, variable in STATE_MACHINES:
        path = ROOT / name
        if not path.exists():
            raise ValueError(f"state machine file {name} is missing")
        lines = path.read_text().splitlines()
        opening = re.compile(r"\b(unique\s+|priority\s+)?case\s*\(\s*" + re.escape(variable) + r"\s*\)")
        found = False
        for index, line in enumerate(lines):
            if not opening.search(line):
                continue
            depth = 0
            for last in range(index, len(lines)):
                depth += len(re.findall(r"\bcase[zx]?\s*\(", lines[last]))
                depth -= len(re.findall(r"\bendcase\b", lines[last]))
                if depth == 0:
                    break
            ranges.append((name, index + 1, last + 1))
            found = True
        if not found:
            raise ValueError(f"no case on {variable} in {name}")
    return ranges


def in_state_machine(name, line, ranges):
    return any(name == file and first <= line <= last for file, first, last in ranges)


def source_line(name, line, cache={}):
    if name not in cache:
        path = ROOT / name
        cache[name] = path.read_text(errors="replace").splitlines() if path.exists() else []
    lines = cache[name]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def spanned(entry):
    """Source lines of a line or branch point, from its S field (such as 117,119,126-131)."""
    lines = set()
    for part in entry["fields"].get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data files and check them.")
    parser.add_argument("--data", default="build/ci/coverage", help="folder of the data files")
    parser.add_argument("--runs", default="", help="list of runs and their data files")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--annotate", action="store_true",
                        help="also write sources annotated by verilator_coverage")
    parser.add_argument("--files", nargs="+", default=[], metavar="GLOB",
                        help="count and check only the design files that match, for a run of "
                        "part of the tests")
    parser.add_argument("--covers", nargs="+", default=[], metavar="GLOB",
                        help="count and check only the cover points that match")
    parser.add_argument("--per-file", action="store_true",
                        help="also report source lines and branches of every design file")
    args = parser.parse_args()

    folder = pathlib.Path(args.data).resolve()
    runs = pathlib.Path(args.runs) if args.runs else folder / "runs.txt"
    problems = []

    # data files of this run
    if not runs.exists():
        print(f"FAIL: {runs} is missing")
        return 1
    files = [line.split()[1] for line in runs.read_text().splitlines() if line.strip()]
    if not files:
        problems.append("no run wrote coverage")
    points = {}
    for name in files:
        path = folder / name
        if not path.exists():
            problems.append(f"data file {name} is missing")
            continue
        try:
            parse(path, points)
        except (OSError, ValueError) as error:
            problems.append(str(error))
    write_merged(points, folder / "merged.dat")

    design = {relative(name) for name in read_list(ROOT / "rtl" / "mk_emb.f")}
    if args.files:
        design = {name for name in design
                  if any(fnmatch.fnmatchcase(name, pattern) for pattern in args.files)}
        if not design:
            problems.append("no design file matches --files")

    def cover_selected(name):
        return not args.covers or any(fnmatch.fnmatchcase(name, pattern) for pattern in args.covers)

    exclusions, errors = read_exclusions(pathlib.Path(args.exclusions))
    problems += errors
    try:
        ranges = [item for item in state_machine_ranges() if item[0] in design]
    except ValueError as error:
        ranges = []
        problems.append(str(error))

    # tally
    tally = collections.defaultdict(lambda: collections.Counter())
    missed = collections.defaultdict(list)
    covers = []
    cover_names = set()
    added_up = set()
    stale = []
    fsm_missed = []
    state_points = collections.Counter()
    source_lines = collections.defaultdict(dict)
    file_tally = collections.defaultdict(collections.Counter)
    excluded_points = []
    for key, entry in sorted(points.items(), key=lambda item: str(item[0])):
        kind, name = key[0], entry["file"]
        hit = entry["count"] > 0
        if kind in ("user", "covergroup"):
            if not name.startswith("dv/coverage/"):
                continue
            if not (ROOT / name).exists():
                stale.append(key[2])
                continue
            shared = shared_point(key[2])
            if shared is None or "*" not in shared[1]:
                cover_names.add(key[2])
            if not cover_selected(key[2]):
                continue
            if shared is not None and "*" in shared[1]:
                added_up.add(key[2])
                continue
            exclusion = excluded(key, entry, exclusions) if not hit else None
            covers.append((key[2], entry["count"], exclusion))
            continue
        if name not in design:
            continue
        unit = unit_of(name)
        exclusion = excluded(key, entry, exclusions) if not hit else None
        if exclusion is not None:
            excluded_points.append((unit, kind, name, entry, exclusion))
            continue
        if kind in ("line", "branch") and in_state_machine(
                name, int(entry["fields"].get("l", 0) or 0), ranges):
            state_points["total"] += 1
            state_points["hit"] += hit
        if kind in ("line", "branch"):
            for line in spanned(entry):
                source_lines[name][line] = source_lines[name].get(line, False) or hit
            file_tally[name][kind + " total"] += 1
            file_tally[name][kind + " hit"] += hit
        kind_name = {"fsm_state": "fsm", "fsm_arc": "fsm"}.get(kind, kind)
        tally[unit][kind_name + " total"] += 1
        tally[unit][kind_name + " hit"] += hit
        if not hit:
            missed[unit].append((kind, name, entry))
            if kind in ("line", "branch") and in_state_machine(
                    name, int(entry["fields"].get("l", 0) or 0), ranges):
                fsm_missed.append((name, entry))

    for exclusion in exclusions:
        if "cover" in exclusion and not cover_selected(exclusion["cover"]):
            continue
        if "file" in exclusion and exclusion["file"] not in design:
            continue
        if exclusion["used"] == 0:
            where = exclusion.get("cover") or f"{exclusion['file']}:{exclusion['first']}"
            problems.append(f"exclusion {where} matches no missed point")

    for name, lines in source_lines.items():
        unit = unit_of(name)
        tally[unit]["source total"] += len(lines)
        tally[unit]["source hit"] += sum(lines.values())

    # report
    out = []
    total = collections.Counter()
    out.append(f"{'unit':24} {'source lines':>18} {'line points':>16} {'branches':>16} "
               f"{'fsm':>12} {'toggles':>18}")
    for unit, _ in UNITS + [("other", [])]:
        counts = tally.get(unit)
        if not counts:
            continue
        total.update(counts)
        cells = []
        for kind in ("source", "line", "branch", "fsm", "toggle"):
            hit, count = counts[kind + " hit"], counts[kind + " total"]
            cells.append(f"{hit}/{count} {percent(hit, count):5.1f}%" if count else "-")
        out.append(f"{unit:24} {cells[0]:>18} {cells[1]:>16} {cells[2]:>16} {cells[3]:>12} "
                   f"{cells[4]:>18}")
    line_percent = percent(total["source hit"], total["source total"])
    branch_percent = percent(total["branch hit"], total["branch total"])
    out.append(f"design: {total['source hit']} of {total['source total']} source lines "
               f"({line_percent:.1f}%), {total['line hit']} of {total['line total']} line points "
               f"({percent(total['line hit'], total['line total']):.1f}%), "
               f"{total['branch hit']} of {total['branch total']} branches ({branch_percent:.1f}%), "
               f"{total['fsm hit']} of {total['fsm total']} state machine points found by "
               f"Verilator, {total['toggle hit']} of {total['toggle total']} toggles "
               f"(control unit benches only)")
    out.append(f"control state machines: {state_points['hit']} of {state_points['total']} line and "
               f"branch points hit in {len(ranges)} case statements")
    if args.files or args.covers:
        out.append("restricted to design files " + (" ".join(args.files) or "(all)") +
                   " and cover points " + (" ".join(args.covers) or "(all)"))
    out.append("")

    if args.per_file:
        out.append(f"{'design file':48} {'source lines':>18} {'branches':>16}")
        for name in sorted(source_lines):
            lines = source_lines[name]
            hit, count = sum(lines.values()), len(lines)
            branch_hit, branches = file_tally[name]["branch hit"], file_tally[name]["branch total"]
            branch_cell = (f"{branch_hit}/{branches} {percent(branch_hit, branches):5.1f}%"
                           if branches else "-")
            out.append(f"{name:48} {f'{hit}/{count} {percent(hit, count):5.1f}%':>18} "
                       f"{branch_cell:>16}")
        out.append("")

    hit_covers = sum(1 for _, count, _ in covers if count)
    out.append(f"cover points: {hit_covers} of {len(covers)} hit")
    for name in sorted(set(stale)):
        out.append(f"  left out, its source file is gone: {name}")
    for name, count, exclusion in sorted(covers):
        note = f"  excluded: {exclusion['reason']}" if exclusion else ""
        out.append(f"  {'hit ' if count else 'MISS'} {count:9d}  {name}{note}")
    out.append("")

    out.append("missed design points by unit (toggles not listed)")
    for unit, _ in UNITS + [("other", [])]:
        rows = [row for row in missed.get(unit, []) if row[0] != "toggle"]
        if not rows:
            continue
        out.append(f"  {unit}")
        for kind, name, entry in sorted(rows, key=lambda row: (row[1], int(row[2]["fields"].get("l", 0)))):
            line = int(entry["fields"].get("l", 0) or 0)
            what = entry["fields"].get("o", "")
            out.append(f"    {name}:{line} {kind} {what}: {source_line(name, line)}")
    out.append("")
    out.append(f"excluded points: {len(excluded_points)}")
    for unit, kind, name, entry, exclusion in excluded_points:
        out.append(f"  {name}:{entry['fields'].get('l', '')} {kind}: {exclusion['reason']}")

    report = "\n".join(out) + "\n"
    (folder / "report.txt").write_text(report)
    print(report)

    # checks
    if total["source total"] == 0:
        problems.append("no design line was instrumented")
    if line_percent < LINE_TARGET:
        problems.append(f"line coverage {line_percent:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_TARGET:.0f}%")
    for name, entry in fsm_missed:
        problems.append(f"state machine {entry['fields'].get('t', '')} point "
                        f"{name}:{entry['fields'].get('l', '')} missed")
    if not covers:
        problems.append("no cover point in the data")
    problems += shared_problems({name for name, _, _ in covers} | added_up, cover_names)
    for name, count, exclusion in covers:
        if not count and exclusion is None:
            problems.append(f"cover point {name} missed")

    if args.annotate:
        result = subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                                 str(folder / "merged.dat")], capture_output=True, text=True)
        if result.returncode != 0:
            problems.append("verilator_coverage --annotate failed: " + result.stderr.strip())

    if problems:
        for problem in problems:
            print(f"FAIL: {problem}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
