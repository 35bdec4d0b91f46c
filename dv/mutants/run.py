#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import csv
import json
import os
import pathlib
import re
import select
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import (BIDS, TIMES, Slots, building, proof_tasks, read_times,  # noqa: E402
                       runtime_build)
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ("id", "file", "line", "kind", "old", "new", "test", "status")
NOTE = "# deliberate test bugs, each applied only to a copy of the RTL under the build folder"
MAX_WAIVED = 2

# a kill is the testbench stopping on a check, never a crash or a wall-clock limit
KILL = re.compile(r"%Fatal:|Assertion failed in|^FAIL ", re.MULTILINE)
RESULT = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s*(.*)$")
EQUIVALENT = re.compile(r"^equivalent: eqy on (\w+), outputs? ([\w.]+(?: [\w.]+)*)$")
MITER = re.compile(r"^equivalent: sby miter (\S+\.sby)(?:, given task (\w+) of (\S+\.sby))?$")


def read_table():
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def known_failures():
    known = set()
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.partition(":")[0].strip())
    return known


def runner_tests(test, build):
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--list",
                             "--build", str(build / "mutants" / "list"), "--tests", test],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return []
    return result.stdout.split()


def place(text, row):
    # the drawn line, or else the line nearest to it that still holds its old text
    lines = text.split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return lines, number
    matches = sorted((abs(index + 1 - number), index + 1) for index, line in enumerate(lines)
                     if line.strip() == row["old"])
    if len(matches) == 1 or (len(matches) > 1 and matches[0][0] != matches[1][0]):
        return lines, matches[0][1]
    return lines, None


def prepare(row, copy):
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    shutil.copytree(ROOT / "rtl", copy / "rtl", ignore=ignore)
    shutil.copytree(ROOT / "dv", copy / "dv", ignore=ignore)
    shutil.copy2(ROOT / "Makefile", copy / "Makefile")

    # the Makefile includes the flow targets, which the top-level harness build reads
    shutil.copytree(ROOT / "syn", copy / "syn", ignore=ignore)

    target = copy / row["file"]
    if not target.exists():
        return None
    lines, number = place(target.read_text(), row)
    if number is None:
        return None
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    target.write_text("\n".join(lines))
    return number


def classify(copy, output, tests):
    results = {}
    for line in output.splitlines():
        match = RESULT.match(line)
        if match:
            results[match.group(2)] = (match.group(1), match.group(3))
    if not results:
        return "error", "the runner reported no test"
    if any("build failed" in detail for _, detail in results.values()):
        return "no build", next(detail for _, detail in results.values() if "build failed" in detail)

    kills, problems = [], []
    for name in tests:
        status, detail = results.get(name, ("MISSING", "not run"))
        if status == "PASS":
            continue
        if "timed out" in detail:
            problems.append(f"{name} timed out")
            continue
        log = copy / "build" / "logs" / (name.replace(":", "_").replace("/", "_") + ".log")
        text = log.read_text(errors="replace") if log.exists() else ""
        code = re.search(r"exit (-?\d+)", detail)
        if code and int(code.group(1)) < 0:
            problems.append(f"{name} crashed with signal {-int(code.group(1))}")
        elif KILL.search(text):
            first = KILL.search(text)
            message = text[first.start():].splitlines()[0]
            kills.append(f"{name}: {message[:100]}")
        else:
            problems.append(f"{name} failed without a check ({detail})")
    if problems:
        return "error", "; ".join(problems)
    if kills:
        return "killed", kills[0]
    return "survived", f"{len(tests)} runs passed"


def run_mutant(row, build, env, timeout, build_timeout, keep, tests, runtime):
    start = time.monotonic()
    copy = build / "mutants" / row["id"]
    number = prepare(row, copy)
    if number is None:
        return row, "gone", f"{row['file']} no longer holds the old text"
    moved = "" if number == int(row["line"]) else f" (now line {number})"

    # variants in the runner's order, each with both seeds, until one kills the mutant
    variants = {}
    for name in tests:
        variants.setdefault(name.partition(":")[0], []).append(name)
    output = ""
    for names in variants.values():
        # Unit benches build with coverage, as the test runner builds them, so that they copy
        # in its objects. The top-level harness of a copy shares none and is built without.
        coverage = ["--coverage"] if all(":" in name for name in names) else []
        command = [sys.executable, str(copy / "dv" / "run_tests.py"), "--build",
                   str(copy / "build"), *coverage, "--timeout", str(timeout), "--runtime",
                   str(runtime), "--objects", str(build / "objects"), "--tests", " ".join(names)]
        try:
            result = subprocess.run(command, cwd=copy, env=env, capture_output=True, text=True,
                                    timeout=build_timeout + timeout * len(names),
                                    errors="replace")
            output += result.stdout + result.stderr
            outcome, detail = classify(copy, result.stdout, names)
        except subprocess.TimeoutExpired:
            outcome, detail = "error", "the unit test run timed out"
        if outcome != "survived":
            break
    (copy / "run.log").write_text(output)
    if outcome == "survived":
        detail = f"{len(tests)} runs passed"
    if not keep and outcome == "killed":
        shutil.rmtree(copy / "build" / "unit", ignore_errors=True)
        shutil.rmtree(copy / "build" / "tb", ignore_errors=True)
    return row, outcome, f"{time.monotonic() - start:.0f} s, {detail}{moved}"


def design_script(base, top, outputs):
    # Read every design file, keep only the outputs that the mutated line can reach, and turn the
    # arrays left in their cones into registers, because sby takes no memory cells.
    files = [line.strip() for line in (ROOT / "rtl" / "mk_emb.f").read_text().splitlines()
             if line.strip() and not line.strip().startswith("#")]
    kept = " ".join(f"o:{output}" for output in outputs) + " %u" * (len(outputs) - 1)
    return [
        f"read_slang --allow-toplevel-iface-ports --top {top} "
        + " ".join(str(base / name) for name in files),
        f"prep -flatten -top {top}",
        f"delete -port o:* {kept} %d",
        "opt_clean -purge",
        "memory_map",
        "opt_clean",
    ]


def reset_state(base, top, outputs, folder, env, timeout):
    """The ports of the reduced design, and a setattr line per register that reset sets."""
    netlist = folder / "design.json"
    script = folder / "design.ys"
    script.write_text("\n".join(design_script(base, top, outputs)
                                + ["sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w",
                                   f"write_json {netlist}"]) + "\n")
    subprocess.run(["yosys", "-q", "-s", str(script)], cwd=folder, env=env, check=True,
                   capture_output=True, timeout=timeout)
    module = json.loads(netlist.read_text())["modules"][top]

    # State after one clock edge with rst_n low, from an unknown state and unknown inputs. The
    # $sdff cells of opt_dff are no guide, because it takes any constant load (a count cleared
    # while no job is loaded, say) for a reset. A flop behind a clock gate may not see the edge,
    # so only the flops on clk itself keep a value.
    clock = module["ports"]["clk"]["bits"]
    clocked = set()
    for cell in module["cells"].values():
        if cell["connections"].get("CLK") == clock and "Q" in cell["connections"]:
            clocked.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    values = {}
    for net in module["netnames"].values():
        init = str(net.get("attributes", {}).get("init", ""))
        if len(init) < len(net["bits"]):
            continue
        for index, bit in enumerate(net["bits"]):
            if bit in clocked and init[len(init) - 1 - index] in "01":
                values[bit] = init[len(init) - 1 - index]

    lines = []
    for name, net in module["netnames"].items():
        if net.get("hide_name") or not re.fullmatch(r"[\w.\[\]]+", name):
            continue
        bits = [values.get(bit, "x") if isinstance(bit, int) else "x" for bit in net["bits"]]
        if all(bit == "x" for bit in bits):
            continue
        escaped = re.sub(r"([\[\]])", r"\\\1", name)
        lines.append(f"setattr -set init {len(bits)}'b{''.join(reversed(bits))} w:{escaped}")
    return sorted(module["ports"]), lines


def run_equivalence(row, build, env, timeout):
    # One partition per output, with no match points inside, both designs starting from their
    # reset values. Inside the partitions every register is compared from reset, because a
    # register cut into a match point may take a value that no reset reaches.
    start = time.monotonic()
    copy = build / "mutants" / row["id"]
    match = EQUIVALENT.match(row["status"])
    if match is None:
        return row, "error", "the status names no eqy run"
    number = prepare(row, copy)
    if number is None:
        return row, "gone", f"{row['file']} no longer holds the old text"
    top, outputs = match.group(1), match.group(2).split()
    sections = {}
    try:
        for name, base in (("gold", ROOT), ("gate", copy)):
            folder = copy / f"eqy_{name}"
            folder.mkdir(exist_ok=True)
            ports, resets = reset_state(base, top, outputs, folder, env, timeout)
            sections[name] = "\n".join(design_script(base, top, outputs) + resets)
    except (subprocess.CalledProcessError, subprocess.TimeoutExpired, OSError, KeyError) as error:
        return row, "error", f"yosys did not read the design: {error}"
    config = copy / f"{row['id']}.eqy"
    config.write_text(f"[gold]\n{sections['gold']}\n\n[gate]\n{sections['gate']}\n\n"
                      "[match *]\nnodefault\n"
                      + "".join(f"gold-match {port}\n" for port in ports)
                      + "\n[strategy pdr]\nuse sby\nengine abc pdr\n")
    try:
        result = subprocess.run(["eqy", "-f", config.name], cwd=copy, env=env,
                                capture_output=True, text=True, timeout=timeout, errors="replace")
        output = result.stdout + result.stderr
        (copy / "eqy.log").write_text(output)
        proved = result.returncode == 0 and "DONE (PASS" in output
        outcome = "equivalent" if proved else "error"
        detail = "eqy proved it" if proved else f"eqy did not prove it, see {copy / 'eqy.log'}"
    except (subprocess.TimeoutExpired, OSError) as error:
        outcome, detail = "error", f"eqy did not finish: {error}"
    return row, outcome, f"{time.monotonic() - start:.0f} s, {detail}"


def run_sby(command, log, env, timeout):
    try:
        result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True,
                                timeout=timeout, errors="replace")
    except (subprocess.TimeoutExpired, OSError) as error:
        return f"{command[-1]} did not finish: {error}"
    output = result.stdout + result.stderr
    log.write_text(output)
    if result.returncode != 0 or "DONE (PASS" not in output:
        return f"{command[-1]} did not pass, see {log}"
    return None


def run_miter(row, build, env, timeout):
    # The mutated unit against the original in a miter that assumes what a task of the enclosing
    # unit's proof shows of the original, if it assumes anything. Both proofs must pass.
    start = time.monotonic()
    copy = build / "mutants" / row["id"]
    match = MITER.match(row["status"])
    number = prepare(row, copy)
    if number is None:
        return row, "gone", f"{row['file']} no longer holds the old text"
    miter, task, proof = match.groups()

    # a miter that reads another file of the copy would compare the original with itself
    script = ROOT / miter
    if not script.exists() or f"$MUTANT_COPY/{row['file']}" not in script.read_text():
        return row, "error", f"{miter} does not read the mutated {row['file']}"

    env = dict(env, MUTANT_COPY=str(copy))
    problem = run_sby(["sby", "-f", "-d", str(copy / "miter"), miter], copy / "miter.log", env,
                      timeout)
    if problem is None and task is not None:
        # A proof whose tasks read a prepared design is prepared first. Its tasks find the design
        # beside their own folders under a prefix named after the script.
        prefix = str(copy / "proof" / pathlib.Path(proof).stem)
        if "prepare" in proof_tasks(ROOT / proof):
            problem = run_sby(["sby", "-f", "--prefix", prefix, proof, "prepare"],
                              copy / "prepare.log", env, timeout)
        if problem is None:
            problem = run_sby(["sby", "-f", "--prefix", prefix, proof, task],
                              copy / "proof.log", env, timeout)
    if problem is not None:
        return row, "error", f"{time.monotonic() - start:.0f} s, {problem}"
    proved = "the miter" if task is None else f"the miter and {task}"
    return row, "equivalent", f"{time.monotonic() - start:.0f} s, sby proved {proved}"


def main():
    parser = argparse.ArgumentParser(description="Run every mutant in the table against its test.")
    parser.add_argument("--build", default="build/ci", help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="processes at once when not run under a make jobserver")
    # A mutant that stalls a unit testbench is stopped by the testbench's cycle watchdog, which
    # takes M33's row_cache run more than 600 s with coverage on a loaded machine.
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=3600,
                        help="seconds for the build of a mutant's test or its eqy proof")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--keep", action="store_true", help="keep the builds of killed mutants")
    parser.add_argument("--list", action="store_true",
                        help="print the rows to run in start order with their expected seconds")
    parser.add_argument("--record", action="store_true",
                        help="write killed or survived into rows whose status is blank")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    rows = read_table()
    wanted = set(args.ids.replace(",", " ").split())
    known = known_failures()
    waived = [row for row in rows if row["status"].startswith("waived")]

    passed = failed = pending = 0
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        failed += 1

    # rows that are settled without a run
    queue, tests, outcomes = [], {}, {}
    for row in rows:
        if wanted and row["id"] not in wanted:
            continue
        status = row["status"]
        location = f"{row['file']}:{row['line']}"
        if status.startswith("equivalent"):
            queue.append(row)
            continue
        if status.startswith("waived"):
            text = (ROOT / row["file"]).read_text() if (ROOT / row["file"]).exists() else ""
            number = place(text, row)[1]
            if number is None:
                failed += 1
                outcomes[row["id"]] = "gone"
                print(f"{row['id']}  gone       {row['test']:18} {location} ({status})", flush=True)
            else:
                passed += 1
                outcomes[row["id"]] = "waived"
                moved = "" if number == int(row["line"]) else f" (now line {number})"
                print(f"{row['id']}  waived     {row['test']:18} {location}{moved}", flush=True)
            continue
        if row["test"] not in tests:
            tests[row["test"]] = runner_tests(row["test"], build)
        names = {row["test"], *tests[row["test"]]}
        names |= {name.partition(":")[0] for name in names}
        if status.startswith("pending") or known & names:
            pending += 1
            outcomes[row["id"]] = "pending"
            print(f"{row['id']}  pending    {row['test']:18} {location}", flush=True)
            continue
        if not tests[row["test"]]:
            failed += 1
            outcomes[row["id"]] = "error"
            print(f"{row['id']}  error      {row['test']:18} {location} (no such test)", flush=True)
            continue
        queue.append(row)

    # The longest rows start first. Every copy of a unit testbench takes its unchanged objects
    # from the test runner's build, so no row waits for another. A row killed only by the cycle
    # watchdog (M33) runs longest, so it must not hold back the other rows of its test.
    expected = read_times(TIMES)
    queue.sort(key=lambda row: -expected.get(row["id"], 60.0))
    if args.list:
        for row in queue:
            print(f"queue {row['id']} {row['test']} {expected.get(row['id'], 60.0):.0f}")
        return 0

    # Every mutant in its own copy, each holding one slot of the jobs, and the Verilator runtime
    # objects built once for all of them. The copies build with coverage as the test runner
    # does, so that they copy in the objects of its benches.
    slots = Slots(args.jobs)
    runtime = runtime_build(build / "mutants" / "runtime", coverage=True)
    seconds = {}

    # No row waits for another, so a row's chain, which it bids for a slot against the test
    # runner under make ci, is its own expected time. The copies' own runners take no part in
    # the bids.
    chain = {row["id"]: expected.get(row["id"], 60.0) for row in queue}
    env = {name: value for name, value in slots.env.items() if name != BIDS}

    def run_row(row, token):
        start = time.monotonic()
        try:
            if MITER.match(row["status"]):
                result = run_miter(row, build, env, args.build_timeout)
            elif row["status"].startswith("equivalent"):
                result = run_equivalence(row, build, env, args.build_timeout)
            else:
                result = run_mutant(row, build, env, args.timeout, args.build_timeout,
                                    args.keep, tests[row["test"]], runtime.log.parent)
            return result + (time.monotonic() - start,)
        finally:
            slots.release(token)

    try:
        if any(not row["status"].startswith("equivalent") for row in queue):
            token = slots.wait()
            try:
                runtime.run(env)
            finally:
                slots.release(token)

        # Rows start in queue order as slots free up, each once the test runner has ended the
        # builds of its benches, which it stores in objects.
        benches = {row["id"]: {name.partition(":")[0] for name in tests.get(row["test"], [])}
                   for row in queue}
        waiting, running = list(queue), set()
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(queue))) as pool:
            while waiting or running:
                starved = False
                for row in list(waiting):
                    if any(building(build / "objects", bench) for bench in benches[row["id"]]):
                        continue
                    token = slots.try_acquire(chain[row["id"]])
                    if token is None:
                        starved = True
                        slots.bid(chain[row["id"]])
                        break
                    waiting.remove(row)
                    running.add(pool.submit(run_row, row, token))
                if not starved:
                    slots.bid(None)

                # wake on a free slot while a row waits for one, else look again shortly
                ready = [slots.fd] if starved and not slots.held_back else []
                select.select(ready, [], [], 0.1 if ready or not starved else 0.05)
                finished = [future for future in running if future.done()]
                for future in finished:
                    running.remove(future)
                    row, outcome, detail, seconds[row["id"]] = future.result()
                    outcomes[row["id"]] = outcome
                    if outcome in ("killed", "equivalent"):
                        passed += 1
                    else:
                        failed += 1
                    location = f"{row['file']}:{row['line']}"
                    print(f"{row['id']}  {outcome:10} {row['test']:18} {location} ({detail})",
                          flush=True)
    finally:
        slots.close()

    # the row times of this run, in the form of the table of expected times
    if seconds:
        (build / "mutants").mkdir(parents=True, exist_ok=True)
        (build / "mutants" / "times.txt").write_text("".join(
            f"{name} {value:.0f}\n" for name, value in sorted(seconds.items(),
                                                              key=lambda item: -item[1])))

    if args.record:
        for row in rows:
            if row["id"] in outcomes and outcomes[row["id"]] in ("killed", "survived") \
                    and row["status"] in ("", "killed", "survived"):
                row["status"] = outcomes[row["id"]]
        write_table(rows)

    # the whole table by result, so that a run of every row shows its counts
    counts = collections.Counter(outcomes.values())
    order = ["killed", "equivalent", "waived", "pending", "survived", "no build", "gone", "error"]
    summary = ", ".join(f"{counts[name]} {name}" for name in order
                        if counts[name] or name in order[:3])
    print(f"{len(outcomes)} rows: {summary}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
