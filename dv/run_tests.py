#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import pathlib
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SEEDS = (1, 2)
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique",
]


class Test:
    def __init__(self, name, groups, command, cwd, build=None, env=None):
        self.name = name
        self.groups = groups
        self.command = command
        self.cwd = cwd
        self.build = build
        self.env = env
        self.status = None
        self.detail = ""
        self.seconds = 0.0


class Build:
    def __init__(self, name, steps, log, after=None):
        self.name = name
        self.steps = steps
        self.log = log
        self.after = after
        self.error = None
        self.done = threading.Event()


def read_lines(path):
    if not path.exists():
        return []
    lines = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            lines.append(line)
    return lines


def known_failures():
    known = {}
    for line in read_lines(ROOT / "dv" / "known_failures.txt"):
        name, _, reason = line.partition(":")
        known[name.strip()] = reason.strip()
    return known


def unit_tests(build_dir, build_jobs):
    builds, tests = [], []
    for unit_dir in sorted((ROOT / "dv" / "unit").glob("*/")):
        unit = unit_dir.name
        benches = sorted(unit_dir.glob("tb_*.sv"))
        if not benches:
            continue
        bench = unit_dir / f"tb_{unit}.sv"
        if not bench.exists():
            bench = benches[0]
        top = bench.stem
        out = build_dir / "unit" / unit
        vectors = out / "vectors"

        # a variant is a second build of the same bench with extra verilator arguments
        variants = [(unit, [])]
        lines = read_lines(unit_dir / "variants.txt")
        if lines:
            variants = [(line.split()[0], shlex.split(line)[1:]) for line in lines]

        generate = None
        if (unit_dir / "gen.py").exists():
            generate = Build(f"{unit} vectors", [(["python3", "gen.py", str(vectors)], unit_dir)],
                             out / "gen.log")
            builds.append(generate)
        for variant, extra in variants:
            obj = out / variant
            compile_step = (
                ["verilator", *VERILATOR_FLAGS, "--top-module", top,
                 "-j", str(build_jobs), "-Mdir", str(obj), "-o", f"V{top}"]
                + (["-f", str((unit_dir / "files.f").relative_to(ROOT))]
                   if (unit_dir / "files.f").exists() else [])
                + extra + [str(bench.relative_to(ROOT))],
                ROOT,
            )
            build = Build(variant, [compile_step], out / f"{variant}.build.log", generate)
            builds.append(build)
            for seed in SEEDS:
                command = [str(obj / f"V{top}"), "+verilator+rand+reset+2",
                           f"+verilator+seed+{seed}", f"+seed={seed}"]
                if generate is not None:
                    command.append(f"+vectors={vectors}")
                tests.append(Test(f"{variant}:{seed}", [variant, unit], command, obj, build))
    return builds, tests


def harness_tests(build_dir, build_jobs):
    if not (ROOT / "dv" / "tb" / "Makefile.inc").exists():
        return [], []
    build = Build("tb", [(["make", "--no-print-directory", "tb", f"BUILD={build_dir}",
                           f"JOBS={build_jobs}"], ROOT)],
                  build_dir / "tb" / "tb.build.log")
    binary = build_dir / "tb" / "Vmk_emb"
    tests = []
    for line in read_lines(ROOT / "dv" / "tb" / "tests.txt"):
        name, *args = shlex.split(line)
        tests.append(Test(name, ["tb"], [str(binary), *args], ROOT, build))
    return [build], tests


def check_tests(build_dir):
    tests = []
    for script in sorted((ROOT / "dv" / "check").glob("*.py")):
        env = dict(os.environ, BUILD=str(build_dir))
        tests.append(Test(script.stem, ["check"],
                          ["python3", str(script.relative_to(ROOT))], ROOT, env=env))
    return tests


def selected(test, patterns):
    if not patterns:
        return True
    names = [test.name, *test.groups]
    return any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns for name in names)


def run_build(build):
    if build.after is not None:
        build.after.done.wait()
        if build.after.error:
            build.error = build.after.error
            build.done.set()
            return
    build.log.parent.mkdir(parents=True, exist_ok=True)
    try:
        with open(build.log, "w") as log:
            for command, cwd in build.steps:
                log.write("$ " + shlex.join(command) + "\n")
                log.flush()
                result = subprocess.run(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT)
                if result.returncode != 0:
                    build.error = f"build failed, see {build.log}"
                    break
    except OSError as error:
        build.error = f"build failed: {error}"
    build.done.set()


def run_test(test, log_dir, timeout):
    if test.build is not None:
        test.build.done.wait()
        if test.build.error:
            test.status, test.detail = "FAIL", test.build.error
            return test
    log_path = log_dir / (test.name.replace(":", "_").replace("/", "_") + ".log")
    start = time.monotonic()
    try:
        with open(log_path, "w") as log:
            log.write("$ " + shlex.join(test.command) + "\n")
            log.flush()
            result = subprocess.run(test.command, cwd=test.cwd, env=test.env, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=timeout, text=True,
                                    errors="replace")
            log.write(result.stdout)
        passed = result.returncode == 0
        if test.groups[0] not in ("tb", "check"):
            passed = passed and "PASS" in result.stdout.splitlines()
        test.status = "PASS" if passed else "FAIL"
        if not passed:
            test.detail = f"exit {result.returncode}, see {log_path}"
    except subprocess.TimeoutExpired:
        test.status, test.detail = "FAIL", f"timed out after {timeout} s, see {log_path}"
    except OSError as error:
        test.status, test.detail = "FAIL", str(error)
    test.seconds = time.monotonic() - start
    return test


def main():
    parser = argparse.ArgumentParser(description="Build and run the unit, top-level and Python tests.")
    parser.add_argument("--build", default="build/ci", help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--tests", default="",
                        help="names or glob patterns, matched against a test, its variant or its unit")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    args = parser.parse_args()

    build_dir = (ROOT / args.build).resolve()
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    patterns = args.tests.replace(",", " ").split()
    known = known_failures()

    def collect(build_jobs):
        builds, tests = unit_tests(build_dir, build_jobs)
        harness_builds, harness = harness_tests(build_dir, build_jobs)
        tests = [test for test in tests + harness + check_tests(build_dir) if selected(test, patterns)]
        needed = {test.build for test in tests if test.build is not None}
        needed |= {build.after for build in needed if build.after is not None}
        return [build for build in builds + harness_builds if build in needed], tests

    # spread the compile jobs over the builds that are needed
    builds, tests = collect(1)
    if not tests:
        print(f"no test matches {args.tests!r}")
        return 1
    if args.list:
        for test in tests:
            print(test.name)
        return 0
    builds, tests = collect(max(1, args.jobs // max(1, len(builds))))

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        builders = [threading.Thread(target=run_build, args=(build,)) for build in builds]
        for builder in builders:
            builder.start()
        futures = [pool.submit(run_test, test, log_dir, args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test = future.result()
            if test.status == "PASS":
                passed += 1
                listed = known.keys() & {test.name, *test.groups}
                note = " (listed as a known failure)" if listed else ""
                print(f"PASS  {test.name:32} {test.seconds:7.1f} s{note}", flush=True)
            elif known.keys() & {test.name, *test.groups}:
                expected += 1
                reason = next(known[name] for name in (test.name, *test.groups) if name in known)
                print(f"KNOWN {test.name:32} {reason} ({test.detail})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {test.name:32} {test.detail}", flush=True)
        for builder in builders:
            builder.join()

    if expected:
        print(f"{expected} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
