#!/usr/bin/env python3
import argparse
import os
import pathlib
import re
import subprocess
import sys

TARGET = 0.05
CASES = (("idle", "idle stretch of the idle test"),
         ("perf_fp16_d128", "steady stretch of perf_fp16_d128"))

# origins whose activity was measured, set from a measurement or is exact
ANNOTATED = {"vcd", "saif", "user", "clock", "constant"}

NUMBER = r"([-+0-9.eE]+)"


def fail(message):
    print(f"power: {message}")
    sys.exit(1)


def gate_activity(vcd, cycles, out):
    """Transitions per cycle of every gated clock in the waveform, keyed by the gate's path."""
    scopes, gates = [], {}
    with open(vcd, "rb") as handle:
        for raw in handle:
            words = raw.split()
            if not words:
                continue
            if words[0] == b"$scope":
                scopes.append(words[2].decode())
            elif words[0] == b"$upscope":
                scopes.pop()
            elif words[0] == b"$var" and words[4] == b"gated_clk" and words[2] == b"1":
                # the first two scopes are the harness top and mk_emb
                gates.setdefault(words[3], []).append(".".join(scopes[2:]))
            elif words[0] == b"$enddefinitions":
                break
        header_end = handle.tell()
    if not gates:
        fail(f"no gated clocks in {vcd}")

    # count rising edges by searching the value changes for each code
    rises = dict.fromkeys(gates, 0)
    chunk_size = 1 << 26
    with open(vcd, "rb") as handle:
        handle.seek(header_end)
        tail = b""
        while True:
            chunk = handle.read(chunk_size)
            if not chunk:
                break
            block = tail + chunk
            cut = block.rfind(b"\n") + 1
            for code in rises:
                rises[code] += block[:cut].count(b"\n1" + code + b"\n")
            tail = block[cut:]
    with open(out, "w") as script:
        for code, paths in gates.items():
            for path in paths:
                script.write(f"{{{path}}} {2 * rises[code] / cycles:.6f}\n")
    return len(gates)


def run_sta(args, vcd, log, gates):
    env = dict(os.environ,
               POWER_LIBS=pathlib.Path(args.libs).read_text(),
               POWER_NETLIST=str(pathlib.Path(args.netlist).resolve()),
               POWER_SDC=str(pathlib.Path(args.sdc).resolve()),
               POWER_SCOPE=args.scope,
               POWER_VCD=str(vcd.resolve()),
               POWER_GATES=str(gates.resolve()))
    script = pathlib.Path(__file__).with_name("power.tcl")
    with open(log, "w") as out:
        result = subprocess.run(["sta", "-no_init", "-exit", str(script)], env=env, stdout=out,
                                stderr=subprocess.STDOUT, check=False)
    text = log.read_text()
    if result.returncode != 0:
        fail(f"sta exited with {result.returncode}, see {log}")
    return text


def parse(text, log):
    total = None
    origins = {}
    gates = None
    for line in text.splitlines():
        match = re.match(rf"\s*Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", line)
        if match:
            total = [float(value) for value in match.groups()]
        match = re.match(r"activity origin (\S+) (\d+)", line)
        if match:
            origins[match.group(1)] = int(match.group(2))
        match = re.match(r"clock gates (\d+) annotated (\d+)", line)
        if match:
            gates = (int(match.group(1)), int(match.group(2)))
    if total is None:
        fail(f"no Total line in the power report of {log}")
    if not origins:
        fail(f"no activity origins in {log}")
    if gates is None:
        fail(f"no clock gate annotation in {log}")
    if gates[1] != gates[0]:
        fail(f"{gates[0] - gates[1]} of {gates[0]} clock gates have no activity from the waveform")
    internal, switching, leakage, _ = total
    return internal + switching, leakage, origins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--scope", default="mk_emb/mk_emb")
    parser.add_argument("--cycles", type=int, default=2000)
    parser.add_argument("--note", default="")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    if not pathlib.Path(args.netlist).exists():
        fail(f"no netlist at {args.netlist}")
    results = {}
    for name, _ in CASES:
        vcd = build / f"{name}.vcd"
        if not vcd.exists() or vcd.stat().st_size == 0:
            fail(f"no activity at {vcd}")
        gates = build / f"{name}.gates.txt"
        gate_activity(vcd, args.cycles, gates)
        log = build / f"{name}.sta.log"
        results[name] = parse(run_sta(args, vcd, log, gates), log)

    print(f"dynamic power at the slow corner, {args.cycles} cycles of activity each")
    if args.note:
        print(args.note)
    for name, description in CASES:
        dynamic, leakage, origins = results[name]
        pins = sum(origins.values())
        missing = {origin: count for origin, count in origins.items() if origin not in ANNOTATED}
        share = sum(missing.values()) / pins if pins else 1.0
        print(f"  {description}: dynamic {dynamic * 1e3:.4f} mW, leakage {leakage * 1e3:.4f} mW")
        print(f"    {pins} pins, {100 * share:.1f}% without annotated activity ("
              + ", ".join(f"{origin} {count}" for origin, count in sorted(missing.items())) + ")")
    idle = results["idle"][0]
    busy = results["perf_fp16_d128"][0]
    if busy <= 0:
        fail("the throughput case has no dynamic power")
    ratio = idle / busy
    verdict = "met" if ratio <= TARGET else "missed"
    print(f"idle over throughput dynamic power: {100 * ratio:.2f}% (target at most "
          f"{100 * TARGET:.0f}%, {verdict})")
    sys.exit(0 if ratio <= TARGET else 1)


if __name__ == "__main__":
    main()
