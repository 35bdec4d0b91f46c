#!/usr/bin/env python3

import argparse
import os
import pathlib
import re
import resource
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
FLOW_HOME = pathlib.Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
PLATFORM = FLOW_HOME / "platforms" / "asap7"
CELL_LIBRARIES = ("AO_RVT_TT_nldm_211120.lib.gz", "INVBUF_RVT_TT_nldm_220122.lib.gz",
                  "OA_RVT_TT_nldm_211120.lib.gz", "SEQ_RVT_TT_nldm_220123.lib",
                  "SIMPLE_RVT_TT_nldm_211120.lib.gz")

# unit bench and its extra verilator arguments; the cache is laid out with two ways
BENCHES = {
    "mk_fp_fma": ("fp_fma", []),
    "mk_row_cache": ("row_cache", ["-GWAYS=2"]),
    "mk_fp_dequant": ("fp_misc", []),
    "mk_ctl_axi": ("ctl_axi", []),
    "mk_job_engine": ("job_engine", []),
}

CONTROL = re.compile(r"(valid|ready|busy|outstanding|halted|completed|failed|full|active|aborted"
                     r"|irq|qacceptn|qdeny|qactive|pready)$")
RESET_CYCLES = 8
CHECK_CYCLES = 32
SEED = 1
TIMEOUT = 3600


# limits of the commands: a time by which all must end and an address-space limit in bytes
LIMITS = {"deadline": None, "memory": None}


def limit_memory():
    if LIMITS["memory"]:
        resource.setrlimit(resource.RLIMIT_AS, (LIMITS["memory"], LIMITS["memory"]))


def run(command, log, cwd=ROOT):
    log.write("$ " + " ".join(str(part) for part in command) + "\n")
    log.flush()
    start = time.time()
    timeout = TIMEOUT if LIMITS["deadline"] is None else max(1.0, LIMITS["deadline"] - start)
    try:
        result = subprocess.run([str(part) for part in command], cwd=cwd, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace",
                                timeout=timeout, preexec_fn=limit_memory)
    except subprocess.TimeoutExpired:
        log.write(f"timed out after {timeout:.0f} s\n")
        return False, f"timed out after {timeout:.0f} s"
    finally:
        # peak resident size of the largest child so far, in kilobytes on Linux
        peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
        log.write(f"{time.time() - start:.0f} s, largest child so far {peak:.1f} GiB\n")
        log.flush()
    log.write(result.stdout)
    return result.returncode == 0, result.stdout


def macro_models():
    files = [ROOT / line.strip() for line in (ROOT / "rtl/lib/asap7/models.f").read_text().split()]
    return [path for path in files if path.name.startswith("fake")], files


def ports(netlist, top):
    # read line by line, because a whole synthesized block is several hundred megabytes
    declaration = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;")
    header = re.compile(rf"^module (\\?{re.escape(top)})\s*\(")
    found, module = [], None
    with open(netlist) as handle:
        for line in handle:
            if module is None:
                opened = header.match(line)
                module = opened.group(1) + " " if opened else None
                continue
            if line.startswith("endmodule"):
                return module, found
            match = declaration.match(line)
            if match:
                direction, high, low, name = match.groups()
                found.append((direction, int(high) - int(low) + 1 if high else 1, name + " "))
    raise ValueError(f"no module {top} in {netlist}")


def reset_bench(top, port_list, path):
    has_reset = "rst_n " in {name for _, _, name in port_list}
    checked = [(width, name) for direction, width, name in port_list
               if direction == "output" and (CONTROL.search(name.strip()) or not has_reset)]
    lines = ["`timescale 1ns / 1ps", "module mk_gate_reset_tb;", "  reg clk = 1'b0;",
             "  reg rst_n = 1'b0;", "  integer errors = 0;", "  integer cycle;"]
    for direction, width, name in port_list:
        if name in ("clk ", "rst_n "):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    lines.append(f"  {top} u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines.append("  );")
    lines.append("  always #1.25 clk = ~clk;")
    lines.append("  task check;")
    lines.append("    begin")
    for width, name in checked:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        $display(\"X on {name.strip(chr(92))}= %b at cycle %0d\", {name}, cycle);")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("  initial begin")
    lines.append(f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) @(posedge clk);")
    lines.append("    @(negedge clk);")
    if has_reset:
        lines.append("    check;")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    lines.append("      check;")
    lines.append("    end")
    mode = "control outputs" if has_reset else "outputs"
    lines.append(f"    $display(\"{len(checked)} {mode} checked, %0d with X\", errors);")
    lines.append(f"    if (errors == 0 && {len(checked)} > 0) $display(\"PASS\");")
    lines.append("    else $display(\"FAIL\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")
    return len(checked)


def reset_check(unit, top, netlist, folder, log):
    bench = folder / "reset_tb.v"
    module, port_list = ports(netlist, top)
    reset_bench(module, port_list, bench)
    cells = sorted((PLATFORM / "verilog" / "stdcell").glob("*RVT*.v"))
    macros, _ = macro_models()
    binary = folder / "reset.vvp"
    built, output = run(["iverilog", "-g2012", "-o", binary, "-s", "mk_gate_reset_tb", bench, netlist,
                         *cells, PLATFORM / "verilog" / "stdcell" / "empty.v", *macros], log)
    if not built:
        return "FAIL", "icarus build failed: " + (output.strip().splitlines() or ["no output"])[-1]
    ran, output = run(["vvp", "-n", binary], log)
    lines = output.splitlines()
    summary = next((line for line in lines if "checked" in line),
                   "no summary: " + (lines or ["no output"])[-1])
    return ("PASS" if ran and "PASS" in lines else "FAIL"), summary


def flat_netlist(top, netlist, folder, log):
    _, models = macro_models()
    libraries = " ".join(str(PLATFORM / "lib" / "NLDM" / f"asap7sc7p5t_{name}")
                         for name in CELL_LIBRARIES)
    output = folder / "netlist_flat.v"

    # the macros and the clock gate stay instances, because the liberty has no function for them
    script = "; ".join([
        "read_verilog -sv -lib " + " ".join(str(path) for path in models),
        f"read_liberty -ignore_miss_func -ignore_redef {libraries}",
        f"read_verilog {netlist}",
        f"hierarchy -top {top}",
        "setattr -mod -unset keep_hierarchy",
        "flatten",
        f"hierarchy -top {top}",
        f"write_verilog -noattr {output}",
    ])
    built, _ = run(["yosys", "-q", "-p", script], log)
    return output if built else None


def unit_check(unit, top, netlist, folder, log):
    name, extra = BENCHES[unit]
    unit_dir = ROOT / "dv" / "unit" / name
    flat = flat_netlist(top, netlist, folder, log)
    if flat is None:
        return "FAIL", "yosys flatten failed"

    # the netlist replaces the unit, and its checker is left out
    files = []
    for line in (unit_dir / "files.f").read_text().split():
        path = ROOT / line
        if path.stem.endswith("_chk") or path.stem == unit:
            continue
        files.append(path)
    if top != unit:
        files.append(ROOT / "syn" / "gate" / f"{unit}.sv")
    _, models = macro_models()
    bench = unit_dir / f"tb_{name}.sv"
    obj = folder / "obj"
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
               "+define+MK_NETLIST", "--top-module", bench.stem, "-Mdir", obj, "-o", f"V{bench.stem}",
               *files, flat, *models, *extra, bench]
    built, _ = run(command, log)
    if built:
        built, _ = run(["make", "-j2", "-C", obj, "-f", f"V{bench.stem}.mk", "OPT_FAST=-O1",
                        "OPT_SLOW=-O0"], log)
    if not built:
        return "FAIL", "verilator build failed"
    arguments = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}", f"+seed={SEED}"]
    if (unit_dir / "gen.py").exists():
        vectors = folder / "vectors"
        made, _ = run(["python3", "gen.py", vectors], log, cwd=unit_dir)
        if not made:
            return "FAIL", "vector generation failed"
        arguments.append(f"+vectors={vectors}")
    ran, output = run([obj / f"V{bench.stem}", *arguments], log)
    lines = output.splitlines()
    passed = ran and "PASS" in lines
    if passed:
        summary = lines[lines.index("PASS") - 1] if lines.index("PASS") > 0 else "PASS"
    else:
        summary = next((line for line in lines if "Error" in line or "Fatal" in line), "no PASS")
    return ("PASS" if passed else "FAIL"), summary


def block_check(netlist, top, folder):
    """Reset from X on a whole synthesized block, which has no unit bench."""
    folder.mkdir(parents=True, exist_ok=True)
    if not netlist.exists():
        print(f"{top}: no netlist {netlist}, run make synth")
        return 1
    start = time.time()
    with open(folder / "gate.log", "w") as log:
        try:
            status, detail = reset_check(top, top, netlist, folder, log)
        except MemoryError:
            status, detail = "FAIL", "out of memory reading the netlist"
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    print(f"{top}: reset from X: {status} ({detail}), {time.time() - start:.0f} s, "
          f"largest process {peak:.1f} GiB", flush=True)
    print(f"{top}: log in {folder / 'gate.log'}")
    return 0 if status == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=pathlib.Path, help="the flow's WORK_HOME")
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--only", choices=("reset", "bench"))
    parser.add_argument("--netlist", type=pathlib.Path, help="a whole synthesized block instead of units")
    parser.add_argument("--top", nargs="+", default=["mk_emb"], help="the block, or units in it")
    parser.add_argument("--seconds", type=float, help="wall-clock limit of all commands together")
    parser.add_argument("--memory-gib", type=float, help="address-space limit of each command")
    parser.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    if arguments.seconds:
        LIMITS["deadline"] = time.time() + arguments.seconds
    if arguments.memory_gib:
        LIMITS["memory"] = int(arguments.memory_gib * 2**30)

    if arguments.netlist:
        return max(block_check(arguments.netlist, top, arguments.build / top) for top in arguments.top)
    if not arguments.units or arguments.work is None:
        parser.error("units and --work are needed without --netlist")

    failed = False
    for unit in arguments.units:
        if unit not in BENCHES:
            print(f"{unit}: no gate-level bench")
            failed = True
            continue
        top = f"{unit}_flat" if (ROOT / "syn" / "wrap" / f"{unit}_flat.sv").exists() else unit
        netlist = arguments.work / "results" / "asap7" / unit / "base" / "6_final.v"
        folder = arguments.build / unit
        folder.mkdir(parents=True, exist_ok=True)
        if not netlist.exists():
            print(f"{unit}: no routed netlist {netlist}, run make pnr UNIT={unit}")
            failed = True
            continue
        with open(folder / "gate.log", "w") as log:
            checks = []
            if arguments.only != "bench":
                checks.append(("reset from X", reset_check))
            if arguments.only != "reset":
                checks.append((f"unit bench {BENCHES[unit][0]}", unit_check))
            for label, check in checks:
                status, detail = check(unit, top, netlist, folder, log)
                failed = failed or status != "PASS"
                print(f"{unit}: {label}: {status} ({detail})", flush=True)
        print(f"{unit}: log in {folder / 'gate.log'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
