#!/usr/bin/env python3
import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys
import time

TARGET = 0.05
CASES = (("idle", "idle stretch of the idle test"),
         ("perf_fp16_d128", "steady stretch of perf_fp16_d128"),
         ("perf_scatter_fp16_d128", "steady stretch of perf_scatter_fp16_d128"))

NUMBER = r"([-+0-9.eE]+)"
IDENTIFIER = r"(\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)"
INSTANCE_LINE = re.compile(rf"^  {IDENTIFIER}\s*{IDENTIFIER}\s*\($")
MODULE_LINE = re.compile(rf"^module {IDENTIFIER}\s*\(")
PORT_LINE = re.compile(r"^  (input|output|inout)\b")


def fail(message):
    print(f"power: {message}")
    sys.exit(1)


def plain(name):
    """Yosys and OpenSTA name with escapes and bus spaces removed, hierarchy joined by dots."""
    return name.replace("\\", "").replace(" ", "").replace("/", ".")


# netlist

class Module:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.children = []
        self.cells = 0

    def stub(self):
        lines, header = [], True
        for line in self.lines:
            if header:
                lines.append(line)
                header = not line.rstrip().endswith(");")
            elif PORT_LINE.match(line):
                lines.append(line)
        lines.append("endmodule\n")
        return lines


def read_netlist(path):
    modules, current = {}, None
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = MODULE_LINE.match(line)
                if match:
                    current = Module(match.group(1).strip())
                    current.lines.append(line)
                continue
            current.lines.append(line)
            if line.startswith("endmodule"):
                modules[current.name] = current
                current = None
                continue
            match = INSTANCE_LINE.match(line)
            if match:
                current.children.append((match.group(1).strip(), match.group(2).strip()))
    return modules


def subtree_cells(modules, name, memo):
    if name not in memo:
        module = modules[name]
        total = 0
        for kind, _ in module.children:
            total += subtree_cells(modules, kind, memo) if kind in modules else 1
        memo[name] = total
    return memo[name]


def partition(modules, top, limit):
    """Parts of at most limit cells: (instance path, module, whole), whole False for the module's own
    cells with its submodules left empty."""
    memo, parts = {}, []

    def visit(path, name):
        if subtree_cells(modules, name, memo) <= limit:
            parts.append((path, name, True))
            return
        parts.append((path, name, False))
        for kind, instance in modules[name].children:
            if kind in modules:
                visit(f"{path}.{plain(instance)}" if path else plain(instance), kind)

    visit("", top)
    return parts, memo


def write_part(modules, name, whole, out):
    needed, stubs = [], []
    if whole:
        pending, seen = [name], set()
        while pending:
            current = pending.pop()
            if current in seen:
                continue
            seen.add(current)
            needed.append(current)
            pending += [kind for kind, _ in modules[current].children if kind in modules]
    else:
        needed = [name]
        stubs = sorted({kind for kind, _ in modules[name].children if kind in modules})
    with open(out, "w") as handle:
        for module in needed:
            handle.writelines(modules[module].lines)
        for module in stubs:
            handle.writelines(modules[module].stub())


# activity

def read_saif(path):
    """Toggle count and high time of every bit, keyed by its plain path below the harness top."""
    signals, scopes = {}, []
    duration = None
    net_line = re.compile(r"^\s*\((\S+) \(T0 (\d+)\) \(T1 (\d+)\).*\(TC (\d+)\)")
    with open(path) as handle:
        for line in handle:
            stripped = line.strip()
            if stripped.startswith("(INSTANCE"):
                scopes.append(stripped.split()[1])
                continue
            if stripped.startswith("(DURATION"):
                duration = int(stripped.split()[1].rstrip(")"))
                continue
            match = net_line.match(line)
            if match:
                name = match.group(1).replace("\\", "")
                key = ".".join(scopes[1:] + [name])
                signals[key] = (int(match.group(4)), int(match.group(2)), int(match.group(3)))
                continue
            # an instance closes at its own indent, its net list one deeper
            if stripped == ")" and scopes and len(line) - len(line.lstrip()) == len(scopes):
                scopes.pop()
    if duration is None or not signals:
        fail(f"no signals in {path}")
    return signals


def write_activity(signals, top, path, cycles, window, out):
    prefix = f"{top}.{path}." if path else f"{top}."
    count = 0
    with open(out, "w") as handle:
        for key, (toggles, low, high) in signals.items():
            if not key.startswith(prefix):
                continue
            duty = min(1.0, high / window)
            handle.write(f"{key[len(prefix):]} {toggles / cycles:.6g} {duty:.4f}\n")
            count += 1
    return count


# analysis

def run_sta(args, name, netlist, runs, log):
    env = dict(os.environ,
               POWER_LIBS=args.libs,
               POWER_NETLIST=str(netlist.resolve()),
               POWER_TOP=name,
               POWER_PERIOD=str(args.period),
               POWER_RUNS=" ".join(f"{label}={activity.resolve()}" for label, activity in runs))
    script = pathlib.Path(__file__).with_name("power.tcl")
    with open(log, "w") as out:
        result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(script)], env=env,
                                stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                check=False)
    if result.returncode != 0:
        fail(f"sta exited with {result.returncode} on {name}, see {log}")
    return log.read_text()


def parse_runs(text, labels, log):
    results = {}
    for label in labels:
        begin = text.find(f"run {label} begin\n")
        end = text.find(f"run {label} end\n")
        if begin < 0 or end < 0:
            fail(f"no report for {label} in {log}")
        section = text[begin:end]
        total, pins, matched = None, None, None
        for line in section.splitlines():
            match = re.match(rf"\s*Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", line)
            if match:
                total = [float(value) for value in match.groups()]
            match = re.match(r"pins annotated (\d+) of (\d+)", line)
            if match:
                pins = (int(match.group(1)), int(match.group(2)))
            match = re.match(r"nets matched (\d+) of (\d+) signals", line)
            if match:
                matched = (int(match.group(1)), int(match.group(2)))
        if total is None:
            fail(f"no Total line for {label} in {log}")
        if pins is None or pins[1] == 0:
            fail(f"no pin count for {label} in {log}")
        if matched is None:
            fail(f"no annotation count for {label} in {log}")
        results[label] = (total, pins, matched)
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--top", default="mk_emb")
    parser.add_argument("--part-cells", type=int, default=400000)
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    if not pathlib.Path(args.netlist).exists():
        fail(f"no netlist at {args.netlist}")
    period = re.search(r"^set clk_period\s+([0-9.]+)", pathlib.Path(args.sdc).read_text(), re.M)
    if not period:
        fail(f"no clock period in {args.sdc}")
    args.period = float(period.group(1))

    # waveforms
    activity = {}
    for name, _ in CASES:
        saif = build / f"{name}.saif"
        if not saif.exists() or saif.stat().st_size == 0:
            fail(f"no activity at {saif}")
        signals = read_saif(saif)
        clock = signals.get(f"{args.top}.clk")
        if not clock or clock[0] < 2:
            fail(f"no clock toggles in {saif}")
        # The SAIF counts low time from time zero but high time only while tracing, so the window
        # is taken as twice the clock's high time.
        activity[name] = (signals, clock[0] / 2, 2 * clock[2])

    # hierarchy parts
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        fail(f"no module {args.top} in {args.netlist}")
    parts, cells = partition(modules, args.top, args.part_cells)
    groups = collections.OrderedDict()
    for path, name, whole in parts:
        groups.setdefault((name, whole), []).append(path)

    parts_dir = build / "parts"
    parts_dir.mkdir(parents=True, exist_ok=True)
    totals = {name: [0.0, 0.0, 0.0] for name, _ in CASES}
    rows = []
    for index, ((name, whole), paths) in enumerate(groups.items()):
        netlist = parts_dir / f"part{index}.v"
        write_part(modules, name, whole, netlist)
        runs = []
        for path in paths:
            for case, _ in CASES:
                signals, cycles, window = activity[case]
                label = f"{path or args.top}:{case}"
                out = parts_dir / f"part{index}.{len(runs)}.activity"
                if write_activity(signals, args.top, path, cycles, window, out) == 0:
                    fail(f"no waveform signals under {path or args.top}")
                runs.append((label, out))
        log = parts_dir / f"part{index}.sta.log"
        start = time.time()
        text = run_sta(args, name, netlist, runs, log)
        results = parse_runs(text, [label for label, _ in runs], log)
        peak = re.search(r"peak memory (\d+)", text)
        for path in paths:
            for case, _ in CASES:
                total, (annotated, pins), matched = results[f"{path or args.top}:{case}"]
                internal, switching, leakage, _ = total
                totals[case][0] += internal
                totals[case][1] += switching
                totals[case][2] += leakage
                rows.append((path or args.top, "" if whole else " (own cells)", case,
                             internal + switching, pins, annotated, matched))
        print(f"part {path or args.top}{'' if whole else ' (own cells)'}: "
              f"{cells[name] if whole else len(modules[name].children)} cells, "
              f"{time.time() - start:.0f} s" + (f", peak {int(peak.group(1)) / 1e9:.1f} GB" if peak else ""),
              flush=True)

    print()
    print("dynamic power at the slow corner, activity per cycle from the SAIF of each case")
    print(f"{'part':<44} {'case':<15} {'dynamic mW':>11} {'leaf pins':>10} {'annotated':>10} "
          f"{'bits matched':>13}")
    for path, note, case, dynamic, pins, annotated, matched in rows:
        print(f"{path + note:<44} {case:<15} {dynamic * 1e3:>11.4f} {pins:>10} "
              f"{100 * annotated / pins:>9.1f}% {matched[0]:>6} of {matched[1]:<6}")
    print()
    for case, description in CASES:
        internal, switching, leakage = totals[case]
        print(f"{description}: dynamic {(internal + switching) * 1e3:.4f} mW (internal "
              f"{internal * 1e3:.4f}, switching {switching * 1e3:.4f}), leakage {leakage * 1e3:.4f} mW")
    idle = sum(totals["idle"][:2])
    busy = sum(totals["perf_fp16_d128"][:2])
    if busy <= 0:
        fail("the throughput case has no dynamic power")
    ratio = idle / busy
    verdict = "met" if ratio <= TARGET else "missed"
    print(f"idle over throughput dynamic power: {100 * ratio:.2f}% (target at most "
          f"{100 * TARGET:.0f}%, {verdict})")

    # scatter-add has no power target of its own
    scatter = sum(totals["perf_scatter_fp16_d128"][:2])
    if scatter <= 0:
        fail("the scatter-add throughput case has no dynamic power")
    print(f"idle over scatter-add throughput dynamic power: {100 * idle / scatter:.2f}% (reported)")
    sys.exit(0 if ratio <= TARGET else 1)


if __name__ == "__main__":
    main()
