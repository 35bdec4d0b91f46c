#!/usr/bin/env python3
import argparse
import contextlib
import fnmatch
import functools
import hashlib
import os
import pathlib
import queue
import re
import select
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SEEDS = (1, 2)
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique",
]

# Line, branch and state machine coverage, cover points and covergroups everywhere. Toggles are
# counted only in the benches of the control units and the library wrappers, because on the
# datapath benches they add about a quarter to the generated code and the compile.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-fsm", "--coverage-user"]
TOGGLE_UNITS = {"clock_gate", "ctl_axi", "index_streamer", "job_engine", "out_writer", "ram", "regs",
                "row_cache", "sync"}

# -O1 compiles the generated code in about three quarters of the time of the default -Os, and
# the setup code runs once
OPTIMIZE = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
RUNTIME_TOP = "runtime_stub"
TIMES = ROOT / "dv" / "times.txt"
JOBSERVER = re.compile(r"--jobserver-auth=fifo:(\S+)")
BIDS = "MK_SLOT_BIDS"


class Slots:
    """Process slots taken from a make jobserver, the calling make's or one of our own."""

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.implicit = True
        self.folder = None
        self.fd = None
        self.env = dict(os.environ)

        # The runners of one make ci each post the chain of the job they wait to start, and a
        # free slot goes to the longest, so that the test and mutant runners share the slots
        # as one schedule would.
        self.bids = os.environ.get(BIDS)
        self.posted = None
        self.held_back = False
        if self.bids:
            os.makedirs(self.bids, exist_ok=True)
        flags = os.environ.get("MAKEFLAGS", "")
        match = JOBSERVER.search(flags)
        if match:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fd = None
        if self.fd is not None:
            return

        # every make below joins this jobserver, so the run never has more than jobs processes
        jobs = max(1, jobs)
        self.folder = tempfile.mkdtemp(prefix="mk_jobs_")
        path = os.path.join(self.folder, "fifo")
        os.mkfifo(path)
        self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.fd, b"+" * (jobs - 1))
        words = flags.split()
        split = words.index("--") if "--" in words else len(words)
        options = [word for word in words[:split]
                   if not re.match(r"-j\d*$|--jobserver-auth=", word)]
        if options and not options[0].startswith("-"):
            options[0] = "-" + options[0]
        self.env["MAKEFLAGS"] = " ".join(
            options + [f"-j{jobs}", f"--jobserver-auth=fifo:{path}"] + words[split:])

    def bid(self, chain):
        """Post the chain of the job that waits for a slot, or None when none waits."""
        if not self.bids or chain == self.posted:
            return
        path = os.path.join(self.bids, str(os.getpid()))
        if chain is None:
            with contextlib.suppress(FileNotFoundError):
                os.unlink(path)
        else:
            temporary = f"{path}.new"
            with open(temporary, "w") as handle:
                handle.write(f"{chain:.1f}\n")
            os.replace(temporary, path)
        self.posted = chain

    def outbid(self, chain):
        if not self.bids or chain is None:
            return False
        for name in os.listdir(self.bids):
            if not name.isdigit() or int(name) == os.getpid():
                continue
            try:
                with open(os.path.join(self.bids, name)) as handle:
                    value = float(handle.read())
                os.kill(int(name), 0)
            except (OSError, ValueError):
                continue
            if value > chain:
                return True
        return False

    def try_acquire(self, chain=None):
        """A slot, or None. Given the chain of the job to start, a slot of the jobserver is
        taken only when no other runner of make ci waits with a longer one."""
        with self.lock:
            self.held_back = False
            if self.implicit:
                self.implicit = False
                return b""
            if self.outbid(chain):
                self.held_back = True
                return None
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                return None
            return token or None

    def wait(self):
        while True:
            token = self.try_acquire()
            if token is not None:
                return token
            select.select([self.fd], [], [], 0.1)

    def release(self, token):
        with self.lock:
            if token == b"":
                self.implicit = True
            else:
                os.write(self.fd, token)

    def close(self):
        self.bid(None)
        os.close(self.fd)
        if self.folder is not None:
            shutil.rmtree(self.folder, ignore_errors=True)


class Build:
    def __init__(self, name, steps, log, after=()):
        self.name = name
        self.steps = steps
        self.log = log
        self.after = list(after)
        self.error = None
        self.seconds = 0.0
        self.started = 0.0
        self.finished = False
        self.shared = None
        self.ended = []

    def run(self, env):
        start = time.monotonic()
        self.log.parent.mkdir(parents=True, exist_ok=True)
        try:
            with open(self.log, "w") as log:
                for command, cwd in self.steps:
                    if callable(command):
                        command(log, env)
                        continue
                    log.write("$ " + shlex.join(command) + "\n")
                    log.flush()
                    result = subprocess.run(command, cwd=cwd, env=env, stdout=log,
                                            stderr=subprocess.STDOUT)
                    if result.returncode != 0:
                        self.error = f"build failed, see {self.log}"
                        break
        except (OSError, subprocess.CalledProcessError) as error:
            self.error = f"build failed: {error}"
        self.seconds = time.monotonic() - start
        for action in self.ended:
            action()

    def skip(self, reason):
        self.error = reason
        for action in self.ended:
            action()


class Test:
    def __init__(self, name, groups, command, cwd, build=None, env=None):
        self.name = name
        self.groups = groups
        self.command = command
        self.cwd = cwd
        self.after = [build] if build is not None else []
        self.env = env or {}
        self.coverage = None
        self.error = None
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.started = 0.0
        self.finished = False

    def run(self, env, timeout, log_dir):
        log_path = log_dir / (self.name.replace(":", "_").replace("/", "_") + ".log")
        start = time.monotonic()
        command = self.command
        if self.coverage is not None:
            # a data file left by an earlier run must not stand in for this one
            self.coverage.unlink(missing_ok=True)
            command = command + [f"+verilator+coverage+file+{self.coverage}"]
        try:
            with open(log_path, "w") as log:
                log.write("$ " + shlex.join(command) + "\n")
                log.flush()
                result = subprocess.run(command, cwd=self.cwd, env=dict(env, **self.env),
                                        stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                        timeout=timeout, text=True, errors="replace")
                log.write(result.stdout)
            passed = result.returncode == 0
            if self.groups[0] not in ("tb", "check", "formal"):
                passed = passed and "PASS" in result.stdout.splitlines()
            self.status = "PASS" if passed else "FAIL"
            if not passed:
                self.detail = f"exit {result.returncode}, see {log_path}"
        except subprocess.TimeoutExpired:
            self.status, self.detail = "FAIL", f"timed out after {timeout} s, see {log_path}"
        except OSError as error:
            self.status, self.detail = "FAIL", str(error)
        self.seconds = time.monotonic() - start

    def skip(self, reason):
        self.status, self.detail = "FAIL", reason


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


def make_command(obj, top, *arguments):
    return ["make", "--no-print-directory", "-C", str(obj), "-f", f"V{top}.mk", *OPTIMIZE,
            *arguments]


def runtime_objects(obj, top, env):
    query = "--eval=runtime-objects: ; @echo $(VK_GLOBAL_OBJS)"
    result = subprocess.run(make_command(obj, top, query, "runtime-objects"), env=env,
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def dry_run(obj, top, target, env):
    result = subprocess.run(make_command(obj, top, "-n", "-B", target), env=env,
                            capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def runtime_build(runtime, coverage=False):
    """The Verilator runtime objects of a bench with a delay, built once for every bench to link."""
    obj = runtime / "obj"
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])

    def write_stub(log, env):
        runtime.mkdir(parents=True, exist_ok=True)
        (runtime / f"{RUNTIME_TOP}.sv").write_text(
            f"module {RUNTIME_TOP};\n  initial #1 $finish;\nendmodule\n")

    steps = [
        (write_stub, None),
        (["verilator", *flags, "--top-module", RUNTIME_TOP, "-Mdir", str(obj),
          str(runtime / f"{RUNTIME_TOP}.sv")], ROOT),
        (make_command(obj, RUNTIME_TOP), ROOT),
    ]
    return Build("runtime", steps, runtime / "runtime.build.log")


def reuse_runtime(obj, top, runtime):
    """Copy in the runtime objects that make would compile exactly as it did for the stub."""
    def step(log, env):
        for name in runtime_objects(obj, top, env):
            source = runtime / "obj" / name
            command = dry_run(obj, top, name, env)
            if not source.exists() or command is None \
                    or command != dry_run(runtime / "obj", RUNTIME_TOP, name, env):
                continue
            for path in (source, source.with_suffix(".d")):
                if path.exists():
                    shutil.copy2(path, obj / path.name)
                    os.utime(obj / path.name)
            log.write(f"reused {source}\n")
    return step


@functools.cache
def tool_versions():
    return "".join(subprocess.run(command, capture_output=True, text=True).stdout
                   for command in (["c++", "--version"], ["verilator", "--version"]))


def copy_file(source, target):
    # a fresh copy, so that make sees it as newer than the sources, and a rename, so that a
    # build beside this one never reads half a file
    temporary = target.with_name(f".{target.name}.{os.getpid()}.{threading.get_ident()}")
    shutil.copyfile(source, temporary)
    os.replace(temporary, target)


class SharedObjects:
    """Precompiled headers and objects of a bench, kept under a digest of everything that goes
    into them, so that a bench verilated to the same code elsewhere copies them in."""

    def __init__(self, obj, top, store):
        self.obj = obj
        self.top = top
        self.store = store
        self.keys = {}
        self.copied = set()
        self.found = {}

    def commands(self, env):
        query = ("--eval=shared-targets: ; "
                 "@echo $(VK_PCH_H).fast.gch $(VK_PCH_H).slow.gch $(VK_OBJS)")
        names = subprocess.run(make_command(self.obj, self.top, query, "shared-targets"), env=env,
                               capture_output=True, text=True, check=True).stdout.split()
        dry = subprocess.run(make_command(self.obj, self.top, "-n", "-B", *names), env=env,
                             capture_output=True, text=True, check=True).stdout
        commands = {}
        for line in dry.splitlines():
            words = shlex.split(line)
            if "-o" in words:
                commands[words[words.index("-o") + 1]] = line
            elif "-c" in words:
                commands[pathlib.Path(words[-1]).with_suffix(".o").name] = line
        return {name: commands[name] for name in names if name in commands}

    def restore(self, log, env):
        commands = self.commands(env)

        # every generated header and the header compiles go into every key
        context = hashlib.sha256(tool_versions().encode())
        for header in sorted(self.obj.glob("*.h")):
            context.update(header.name.encode() + b"\0" + header.read_bytes())
        for name in sorted(commands):
            if name.endswith(".gch"):
                context.update(commands[name].encode())

        for name, command in commands.items():
            if name.endswith(".gch"):
                source = self.obj / name.rsplit(".", 2)[0]
            else:
                source = self.obj / (pathlib.Path(name).stem + ".cpp")
            if source.exists():
                digest = hashlib.sha256(context.digest() + command.encode() + source.read_bytes())
                self.keys[name] = digest.hexdigest()

        # an object is only of use with the precompiled headers it was compiled against, and
        # these are copied first, so that make finds every object newer than them
        headers = [name for name in self.keys if name.endswith(".gch")]
        if headers and all((self.store / self.keys[name]).exists() for name in headers):
            for name in sorted(self.keys, key=lambda name: not name.endswith(".gch")):
                stored = self.store / self.keys[name]
                if not stored.exists():
                    continue
                copy_file(stored, self.obj / name)
                if stored.with_suffix(".d").exists():
                    copy_file(stored.with_suffix(".d"),
                              self.obj / (name.rsplit(".", 1)[0] + ".d"))
                self.copied.add(name)
        log.write(f"copied {len(self.copied)} of {len(self.keys)} objects from {self.store}\n")

        # An object that make leaves as it found it may come from other flags, because make
        # does not track the compile command, so only those compiled now are stored, and only
        # against precompiled headers that were compiled now or copied in.
        for name in self.keys.keys() - self.copied:
            path = self.obj / name
            self.found[name] = path.stat().st_mtime_ns if path.exists() else None

    def fresh(self, name):
        path = self.obj / name
        return path.exists() and (name in self.copied
                                  or path.stat().st_mtime_ns != self.found.get(name))

    def save(self, log, env):
        if not all(self.fresh(name) for name in self.keys if name.endswith(".gch")):
            return
        self.store.mkdir(parents=True, exist_ok=True)
        for name, key in self.keys.items():
            stored = self.store / key
            if name in self.copied or stored.exists() or not self.fresh(name):
                continue
            dependencies = self.obj / (name.rsplit(".", 1)[0] + ".d")
            if dependencies.exists():
                copy_file(dependencies, stored.with_suffix(".d"))
            copy_file(self.obj / name, stored)


def claim(store, bench):
    """Mark a bench as being built by this run, until the build ends."""
    path = store / "building" / bench
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(f"{os.getpid()}\n")
    return lambda: path.unlink(missing_ok=True)


def building(store, bench):
    """Whether a run that is still alive builds the bench into the store."""
    try:
        pid = int((store / "building" / bench).read_text())
        os.kill(pid, 0)
    except (OSError, ValueError):
        return False
    return True


def unit_tests(build_dir, runtime, runtime_job, store, coverage=False):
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
        flags = VERILATOR_FLAGS
        if coverage:
            flags = flags + COVERAGE_FLAGS + (["--coverage-toggle"] if unit in TOGGLE_UNITS else [])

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
            verilate = Build(f"{variant} verilate", [(
                ["verilator", *flags, "--top-module", top, "-Mdir", str(obj),
                 "-o", f"V{top}"]
                + (["-f", str((unit_dir / "files.f").relative_to(ROOT))]
                   if (unit_dir / "files.f").exists() else [])
                + extra + [str(bench.relative_to(ROOT))],
                ROOT,
            )], out / f"{variant}.verilate.log")
            shared = SharedObjects(obj, top, store)
            steps = [(reuse_runtime(obj, top, runtime), None), (shared.restore, None),
                     (make_command(obj, top), ROOT), (shared.save, None)]
            build = Build(variant, steps, out / f"{variant}.build.log",
                          [verilate] + ([runtime_job] if runtime_job else []))
            build.shared = shared
            builds += [verilate, build]
            for seed in SEEDS:
                command = [str(obj / f"V{top}"), "+verilator+rand+reset+2",
                           f"+verilator+seed+{seed}", f"+seed={seed}"]
                if generate is not None:
                    command.append(f"+vectors={vectors}")
                test = Test(f"{variant}:{seed}", [variant, unit], command, obj, build)
                if generate is not None:
                    test.after.append(generate)
                tests.append(test)
    return builds, tests


def harness_tests(build_dir, coverage=False):
    if not (ROOT / "dv" / "tb" / "Makefile.inc").exists():
        return [], []
    build = Build("tb", [(["make", "--no-print-directory", "tb", f"BUILD={build_dir}",
                           f"TB_COVERAGE={1 if coverage else ''}"], ROOT)],
                  build_dir / "tb" / "tb.build.log")
    binary = build_dir / "tb" / "Vmk_emb"
    tests = []
    for listing in sorted((ROOT / "dv" / "tb").glob("tests*.txt")):
        for line in read_lines(listing):
            name, *args = shlex.split(line)
            tests.append(Test(name, ["tb"], [str(binary), *args], ROOT, build))
    return [build], tests


# each proof's sby script and the prefix of its entries
PROOFS = (
    ("formal/rob/rob_tags.sby", "formal_"),
    ("formal/update_table/update_table.sby", "formal_update_"),
    ("formal/update_table/update_run.sby", "formal_update_run_"),
)


def proof_tasks(script):
    tasks, in_tasks = [], False
    for line in script.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            in_tasks = line == "[tasks]"
        elif in_tasks and line and not line.startswith("#"):
            tasks.append(line.split()[0])
    return tasks


def formal_tests(build_dir):
    # one run per task of each proof, so that each group passes or fails on its own
    builds, tests = [], []
    for path, name in PROOFS:
        script = ROOT / path

        # the mutant copies hold no formal folder
        if not script.exists():
            continue
        tasks = proof_tasks(script)
        prefix = build_dir / "formal" / script.stem

        # Each task gets the folder that --prefix would give it, named with -d so that it keeps
        # its own status database. Under --prefix the tasks share one, and a task started with
        # -f deletes it while another task that has just started has it open.
        def command(task):
            return ["sby", "-f", "-d", f"{prefix}_{task}", str(script.relative_to(ROOT)), task]

        # A proof with a prepare task reads and prepares its design once for all of its tasks,
        # and a failed preparation fails each of them. The build is named apart from the unit
        # bench of the same name (update_table), whose time it would otherwise take.
        prepare = None
        if "prepare" in tasks:
            tasks.remove("prepare")
            prepare = Build(f"{script.stem} prepare", [(command("prepare"), ROOT)],
                            build_dir / "logs" / f"{script.stem}_prepare.log")
            builds.append(prepare)
        tests += [Test(f"{name}{task}", ["formal"], command(task), ROOT, prepare)
                  for task in tasks]
    return builds, tests


def check_tests(build_dir):
    tests = []
    for script in sorted((ROOT / "dv" / "check").glob("*.py")):
        tests.append(Test(script.stem, ["check"], ["python3", str(script.relative_to(ROOT))],
                          ROOT, env={"BUILD": str(build_dir)}))
    return tests


def coverage_check(build_dir, tests):
    """Merges the data files of the given runs and checks them, after every run has ended."""
    folder = build_dir / "coverage"
    for test in tests:
        test.coverage = folder / (test.name.replace(":", "_").replace("/", "_") + ".dat")
    check = Test("coverage", ["coverage"],
                 ["python3", str((ROOT / "dv" / "coverage" / "check.py").relative_to(ROOT)),
                  "--data", str(folder), "--runs", str(folder / "runs.txt")], ROOT)
    check.after = list(tests)
    return check


def selected(test, patterns):
    if not patterns:
        return True
    names = [test.name, *test.groups]
    return any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns for name in names)


def job_name(job):
    return f"build {job.name}" if isinstance(job, Build) else job.name


def read_times(path):
    times = {}
    for line in read_lines(path):
        name, _, seconds = line.rpartition(" ")
        times[name] = float(seconds)
    return times


def expected_seconds(job, table):
    # a proof task missing from the table is taken as long, so that it never starts last
    if job_name(job) in table:
        return table[job_name(job)]
    if isinstance(job, Build):
        return 60.0
    return 300.0 if job.groups[0] == "formal" else 5.0


def chains(jobs, width, seconds):
    """The expected time from each job's start to the end of the jobs that wait for it, where
    those jobs count as spread over every slot when that is longer."""
    held = {job: [] for job in jobs}
    for job in jobs:
        for other in job.after:
            if other in held:
                held[other].append(job)
    chain = {}

    def length(job):
        if job not in chain:
            later = held[job]
            chain[job] = seconds(job) + max([length(other) for other in later]
                                            + [sum(seconds(other) for other in later) / width])
        return chain[job]

    for job in jobs:
        length(job)
    return chain


def schedule(jobs, width, rows=()):
    """Jobs ordered by their expected chain, longest first, and the chains. The chain of a
    testbench build counts the mutant rows that wait for it."""
    table = read_times(TIMES)
    wait_for_benches(rows, jobs)
    chain = chains(jobs + list(rows), width,
                   lambda job: job.seconds if isinstance(job, Row) else expected_seconds(job, table))
    return sorted(jobs, key=chain.get, reverse=True), chain


class Row:
    """A mutant row as the plan sees it: one slot for its expected time."""

    def __init__(self, name, seconds, test=""):
        self.name = name
        self.seconds = seconds
        self.test = test
        self.after = []


def wait_for_benches(rows, jobs):
    """A row starts once the test runner has built and stored the testbenches of its test."""
    for row in rows:
        row.after += [build for build in dict.fromkeys(
            build for job in jobs if isinstance(job, Test) and selected(job, [row.test])
            for build in job.after) if isinstance(build, Build) and build.shared]


def mutant_rows(build_dir):
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "mutants" / "run.py"), "--list",
                             "--build", str(build_dir)], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"the mutant runner listed no rows: {result.stdout}{result.stderr}")
    return [Row(words[1], float(words[3]), words[2])
            for words in map(str.split, result.stdout.splitlines()) if words[:1] == ["queue"]]


def plan(jobs, harness, rows, width):
    """The expected course of make ci on width slots: the harness build alone, then the test
    runner's jobs and the mutant rows, each runner in its own order, and at each free slot the
    one of the two heads with the longer chain. Every job but the harness holds one slot."""
    table = read_times(TIMES)
    seconds = {job: expected_seconds(job, table) for job in jobs}
    seconds.update({row: row.seconds for row in rows})
    first = table.get("harness", seconds[harness]) if harness is not None else 0.0

    # make ci has built the harness before the runners start
    jobs = [job for job in jobs if job is not harness]
    seconds.pop(harness, None)

    wait_for_benches(rows, jobs)
    chain = chains(jobs + rows, width, seconds.get)
    lists = [sorted(jobs, key=chain.get, reverse=True), list(rows)]

    ended, running, course = {harness}, [], []
    now, free = first, width
    while any(lists) or running:
        while free:
            heads = []
            for waiting in lists:
                head = next((job for job in waiting if all(other in ended for other in job.after)),
                            None)
                if head is not None:
                    heads.append((chain[head], waiting, head))
            if not heads:
                break
            _, waiting, job = max(heads, key=lambda head: head[0])
            waiting.remove(job)
            running.append((now + seconds[job], job))
            course.append((now, now + seconds[job], job.name if isinstance(job, Row)
                           else job_name(job)))
            free -= 1
        if not running:
            raise RuntimeError("jobs wait for others that are not planned")
        running.sort(key=lambda item: item[0])
        now, job = running.pop(0)
        ended.add(job)
        free += 1

    # the longest path through the jobs that wait for others, as if slots were unlimited
    total = first * width + sum(seconds.values())
    critical = first + max(chains(jobs + rows, float("inf"), seconds.get).values())
    return course, now, total, critical, first


def run_jobs(jobs, chain, slots, timeout, log_dir, report):
    """Start jobs in list order once what they wait for has finished, one slot each."""
    waiting = list(jobs)
    done = queue.Queue()
    running = 0
    begin = time.monotonic()
    wake_read, wake_write = os.pipe()

    def work(job, token):
        try:
            if isinstance(job, Test):
                job.run(slots.env, timeout, log_dir)
            else:
                job.run(slots.env)
        finally:
            slots.release(token)
            done.put(job)
            os.write(wake_write, b"+")

    try:
        while waiting or running:
            starved = False
            for job in list(waiting):
                if not all(other.finished for other in job.after):
                    continue
                failed = next((other.error for other in job.after if other.error), None)
                if failed:
                    waiting.remove(job)
                    job.skip(failed)
                    job.finished = True
                    report(job)
                    continue
                token = slots.try_acquire(chain[job])
                if token is None:
                    starved = True
                    slots.bid(chain[job])
                    break
                waiting.remove(job)
                running += 1
                job.started = time.monotonic() - begin
                threading.Thread(target=work, args=(job, token), daemon=True).start()

            if not starved:
                slots.bid(None)
            if waiting and not running and not starved:
                raise RuntimeError("jobs wait for builds that are not scheduled")

            # Wake on a finished job or, while a job waits for a slot, on a free one. The
            # makes below block on the jobserver, so polling it would lose every slot to them.
            # A free slot left to a longer job of the other runner is looked at again shortly.
            if done.empty():
                if starved and slots.held_back:
                    select.select([wake_read], [], [], 0.05)
                else:
                    select.select([wake_read] + ([slots.fd] if starved else []), [], [], 1.0)
            while not done.empty():
                os.read(wake_read, 1)
                job = done.get()
                running -= 1
                job.finished = True
                report(job)
    finally:
        os.close(wake_read)
        os.close(wake_write)


def main():
    parser = argparse.ArgumentParser(description="Build and run the unit, top-level and Python tests.")
    parser.add_argument("--build", default="build/ci", help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="processes at once when not run under a make jobserver")
    parser.add_argument("--tests", default="",
                        help="names or glob patterns, matched against a test, its variant or its unit")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    parser.add_argument("--plan", action="store_true",
                        help="print the expected start and end of each job under make ci, from "
                        "the table of times, and stop")
    parser.add_argument("--mutants", action="store_true",
                        help="with --plan, add the rows of the mutant runner")
    parser.add_argument("--runtime", default="",
                        help="folder of runtime objects already built by another run")
    parser.add_argument("--objects", default="",
                        help="folder that keeps the unit testbench objects by content for "
                        "other runs to copy in, BUILD/objects unless given")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage, write a data file per run and add the check "
                        "named coverage, which runs when no test is named or when it is named")
    args = parser.parse_args()

    build_dir = (ROOT / args.build).resolve()
    log_dir = build_dir / "logs"
    patterns = args.tests.replace(",", " ").split()
    known = known_failures()

    # The mutant copies name the objects folder of the main run, and a copy's bench differs
    # from the main run's only in the objects that hold the mutated line, so the rest are
    # shared through it.
    runtime_job = None
    runtime = pathlib.Path(args.runtime).resolve() if args.runtime else None
    if runtime is None:
        runtime = build_dir / "runtime"
        runtime_job = runtime_build(runtime, args.coverage)
    store = (ROOT / args.objects).resolve() if args.objects else build_dir / "objects"
    builds, tests = unit_tests(build_dir, runtime, runtime_job, store, args.coverage)
    harness_builds, harness = harness_tests(build_dir, args.coverage)
    formal_builds, proofs = formal_tests(build_dir)
    simulations = tests + harness
    tests = [test for test in proofs + simulations + check_tests(build_dir)
             if selected(test, patterns)]
    if args.coverage:
        check = coverage_check(build_dir, [test for test in simulations if test in tests])
        if selected(check, patterns):
            tests.append(check)
    if not tests:
        print(f"no test matches {args.tests!r}")
        return 1
    if args.list:
        for test in tests:
            print(test.name)
        return 0

    needed = set()
    pending = [job for test in tests for job in test.after]
    while pending:
        job = pending.pop()
        if job not in needed:
            needed.add(job)
            pending += job.after
    builds = [build for build in harness_builds + ([runtime_job] if runtime_job else []) + builds
              + formal_builds if build in needed]

    if args.plan:
        harness_build = next((build for build in harness_builds if build in needed), None)
        rows = mutant_rows(build_dir) if args.mutants else []
        course, finish, total, critical, first = plan(builds + tests, harness_build, rows, args.jobs)
        print(f"{0:6.0f} {first:6.0f}  harness (every slot)")
        for start, end, name in course:
            print(f"{start:6.0f} {end:6.0f}  {name}")
        print(f"{len(course) + 1} jobs, {total:.0f} s of job time, critical path {critical:.0f} s, "
              f"bound {max(critical, total / args.jobs):.0f} s, planned end {finish:.0f} s "
              f"on {args.jobs} slots")
        return 0

    # the copies wait for a bench that this run will store
    if not args.objects:
        for build in builds:
            if build.shared is not None:
                build.ended.append(claim(store, build.name))

    log_dir.mkdir(parents=True, exist_ok=True)
    if args.coverage:
        folder = build_dir / "coverage"
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "runs.txt").write_text("".join(
            f"{test.name} {test.coverage.name}\n" for test in tests if test.coverage is not None))

    counts = {"passed": 0, "failed": 0, "expected": 0}

    def report(job):
        if isinstance(job, Build):
            if not job.error:
                print(f"BUILT {job.name:32} {job.seconds:7.1f} s from {job.started:.0f} s",
                      flush=True)
            return
        test = job
        listed = known.keys() & {test.name, *test.groups}
        if test.status == "PASS":
            counts["passed"] += 1
            note = " (listed as a known failure)" if listed else ""
            print(f"PASS  {test.name:32} {test.seconds:7.1f} s from {test.started:.0f} s{note}",
                  flush=True)
        elif listed:
            counts["expected"] += 1
            reason = next(known[name] for name in (test.name, *test.groups) if name in known)
            print(f"KNOWN {test.name:32} {reason} ({test.detail})", flush=True)
        else:
            counts["failed"] += 1
            print(f"FAIL  {test.name:32} {test.detail}", flush=True)

    # the longest chains start first, and the times of this run are left for the next table
    # Under make ci the mutant rows wait for the testbench builds of this run, so these count
    # the rows in their chains. A runner that lists no rows only loses that order.
    rows = []
    if os.environ.get(BIDS) and not args.objects:
        with contextlib.suppress(RuntimeError):
            rows = mutant_rows(build_dir)
    slots = Slots(args.jobs)
    try:
        run_jobs(*schedule(builds + tests, args.jobs, rows), slots, args.timeout, log_dir, report)
    finally:
        slots.close()
    timed = sorted((job for job in builds + tests if job.seconds), key=lambda job: -job.seconds)
    (build_dir / "times.txt").write_text(
        "".join(f"{job_name(job)} {job.seconds:.0f}\n" for job in timed))

    if counts["expected"]:
        print(f"{counts['expected']} known failures")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
