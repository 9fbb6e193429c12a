#!/usr/bin/env python3
# Regression runner

import argparse
import concurrent.futures
import hashlib
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_WALL_SECONDS = 600
BUILD_SECONDS = 600
KILL_GRACE_SECONDS = 5
TAIL_LINES = 30
MAX_SEED = 2**31 - 1
TIMES_NAME = "times.txt"
UNKNOWN_TIME_SHARE = 10

# Simulated time far beyond any test. A run that reaches it stops and fails.
POPPY_TIME_LIMIT = 2**62

NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
EXPECTED_FAIL_PATTERN = re.compile(r"^\.\.\s+expected-fail:\s*(\S+)\s*$")
FAIL_LINE_PATTERN = re.compile(r"^FAIL(\s|$)")


@dataclass
class Test:
    name: str
    top: str
    file_list: str
    seed: int
    wall_seconds: int = DEFAULT_WALL_SECONDS
    defines: list = field(default_factory=list)
    params: list = field(default_factory=list)
    random_init: str = ""
    plusargs: list = field(default_factory=list)


@dataclass
class Outcome:
    test: Test
    passed: bool
    reason: str
    log: Path


class ListError(Exception):
    pass


def parse_test_list(path, shown, seen=None):
    tests = []
    problems = []
    if seen is None:
        seen = set()
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        where = f"{shown}:{number}"
        fields = text.split()

        # Read an included list, relative to the repository root
        if fields[0] == "-f":
            if len(fields) != 2:
                problems.append(f"{where}: expected -f <test list>")
                continue
            included = ROOT / fields[1]
            if not included.is_file():
                problems.append(f"{where}: included list {fields[1]} not found")
                continue
            try:
                tests.extend(parse_test_list(included, fields[1], seen))
            except ListError as error:
                problems.append(str(error))
            continue
        if len(fields) < 4:
            problems.append(f"{where}: expected <name> <top> <file list> <seed> [fields]")
            continue
        name, top, file_list, seed_text = fields[:4]
        if not NAME_PATTERN.match(name):
            problems.append(f"{where}: test name '{name}' may hold only letters, digits, '_', '.' and '-'")
        if name in seen:
            problems.append(f"{where}: test '{name}' is listed twice")
        seen.add(name)
        if not seed_text.isdigit() or not 1 <= int(seed_text) <= MAX_SEED:
            problems.append(f"{where}: seed '{seed_text}' must be an integer from 1 to {MAX_SEED}")
            continue
        test = Test(name=name, top=top, file_list=file_list, seed=int(seed_text))

        # Sort the optional fields
        for word in fields[4:]:
            if word.startswith("+wall_seconds="):
                value = word.split("=", 1)[1]
                if not value.isdigit() or int(value) == 0:
                    problems.append(f"{where}: '{word}' needs a positive number of seconds")
                else:
                    test.wall_seconds = int(value)
            elif word.startswith("+random_init="):
                test.random_init = word.split("=", 1)[1]
                if not test.random_init:
                    problems.append(f"{where}: '{word}' needs a module name")
            elif word.startswith("+define+"):
                test.defines.append(word)
            elif word.startswith("+param+"):
                setting = word[len("+param+"):]
                if "=" not in setting:
                    problems.append(f"{where}: '{word}' needs NAME=VALUE")
                else:
                    test.params.append("-G" + setting)
            elif word.startswith("+"):
                test.plusargs.append(word)
            else:
                problems.append(f"{where}: field '{word}' does not start with '+'")
        tests.append(test)
    if problems:
        raise ListError("\n".join(problems))
    return tests


def parse_expected_failures(path):
    if not path.is_file():
        return set()
    names = set()
    for raw in path.read_text().splitlines():
        match = EXPECTED_FAIL_PATTERN.match(raw.strip())
        if match:
            names.add(match.group(1))
    return names


def read_times(path):
    """Read a table of run times, one '<name> <seconds>' a line."""
    times = {}
    if not path.is_file():
        return times
    for raw in path.read_text().splitlines():
        fields = raw.split("#", 1)[0].split()
        if len(fields) == 2:
            try:
                times[fields[0]] = float(fields[1])
            except ValueError:
                continue
    return times


def write_times(path, times, title):
    lines = [f"# {title}"] + [f"{name} {seconds:.1f}" for name, seconds in sorted(times.items())]
    path.write_text("\n".join(lines) + "\n")


def estimate_times(tests, known, key):
    """Give each test its last run time, or that of the slowest known test of its
    build, or else a share of its wall-clock limit."""
    slowest = {}
    for test in tests:
        if test.name in known:
            slowest[key(test)] = max(slowest.get(key(test), 0.0), known[test.name])
    estimates = {}
    for test in tests:
        if test.name in known:
            estimates[test.name] = known[test.name]
        elif key(test) in slowest:
            estimates[test.name] = slowest[key(test)]
        else:
            estimates[test.name] = test.wall_seconds / UNKNOWN_TIME_SHARE
    return estimates


def run_logged(command, log, wall_seconds, env=None):
    status, timed_out, _ = run_measured(command, log, wall_seconds, env)
    return status, timed_out


def run_measured(command, log, wall_seconds, env=None):
    """Run a command into a log and return its status, whether it overran, and
    the CPU seconds of it and the children it waited for."""
    with open(log, "a") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(
            command,
            cwd=ROOT,
            stdin=subprocess.DEVNULL,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
            env=env,
        )

        # Reap the child here rather than in Popen, which keeps no resource usage
        deadline = time.monotonic() + wall_seconds
        pause = 0.01
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(wait_status)
                return process.returncode, False, usage.ru_utime + usage.ru_stime
            if time.monotonic() >= deadline:
                stop_group(process)
                return process.returncode, True, 0.0
            time.sleep(pause)
            pause = min(0.5, pause * 2)


def stop_group(process):
    # Stop the whole process group, because the simulator may have children of its own
    for stop_signal in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, stop_signal)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=KILL_GRACE_SECONDS)
            return
        except subprocess.TimeoutExpired:
            continue


def judge(test, status, overrun, log):
    if overrun:
        return False, overrun
    if status < 0:
        return False, f"killed by signal {-status}"
    if status != 0:
        return False, f"exit status {status}"
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if any(FAIL_LINE_PATTERN.match(line) for line in lines):
        return False, "reported FAIL"
    pass_pattern = re.compile(r"^PASS " + re.escape(test.name) + r"(\s|$)")
    if not any(pass_pattern.match(line) for line in lines):
        return False, f"no 'PASS {test.name}' line"
    return True, ""


class Poppy:
    """Compiles each testbench configuration once into a cache, then runs its tests from it."""

    def __init__(self, out_dir, threads, _build_flags, coverage=False, build_seconds=BUILD_SECONDS):
        self.out_dir = out_dir
        self.threads = threads
        self.build_seconds = build_seconds
        self.cache = out_dir / "cache"
        self.shared = set()
        self.ready = {}
        self.remaining = {}
        self.lock = threading.Lock()
        self.builds = {}
        self.seconds = {}
        self.cpu = {}
        self.build_cpu = {}

    @staticmethod
    def build_key(test):
        return (test.top, test.file_list, tuple(test.defines), tuple(test.params), test.random_init)

    @staticmethod
    def build_label(key):
        return " ".join([key[0]] + [d.split("+")[-1] for d in key[2]] + [p[2:] for p in key[3]])

    def share(self, tests):
        """Pick the configurations that more than one test runs. A random start
        state is compiled into the model and is not cached, so those tests
        compile on their own."""
        counts = {}
        for test in tests:
            if not test.random_init:
                counts[self.build_key(test)] = counts.get(self.build_key(test), 0) + 1
        self.shared = {key for key, count in counts.items() if count > 1}
        self.remaining = {key: counts[key] for key in self.shared}
        self.ready = {key: threading.Event() for key in self.shared}
        if self.shared:
            # Start from an empty cache, so no run can take a model of other sources
            shutil.rmtree(self.cache, ignore_errors=True)
            shutil.rmtree(self.out_dir / "run-cache", ignore_errors=True)
            self.cache.mkdir(parents=True)
            (self.out_dir / "builds").mkdir(parents=True, exist_ok=True)

    def build_cache(self, key):
        return self.cache / hashlib.sha1(repr(key).encode()).hexdigest()[:8]

    def keep_code(self, key, cache):
        """Hand the code that a run compiled on to the later runs of its
        configuration, where it holds more than what the build has."""
        build = self.build_cache(key)
        with self.lock:
            for code in cache.glob("*.link"):
                kept = build / code.name
                if kept.is_file() and kept.stat().st_size >= code.stat().st_size:
                    continue
                # The simulator writes a new file rather than change one in
                # place, so a link is enough
                spare = build / (code.name + ".new")
                spare.unlink(missing_ok=True)
                try:
                    os.link(code, spare)
                except OSError:
                    shutil.copy2(code, spare)
                os.replace(spare, kept)

    def release(self, key):
        """Delete a configuration's build once its last test has run, so that the
        builds of a whole run never sit on the disk together."""
        with self.lock:
            self.remaining[key] -= 1
            last = self.remaining[key] == 0
        if last:
            shutil.rmtree(self.build_cache(key), ignore_errors=True)

    def run_cache(self, test):
        """Give a run its own cache folder with links to its configuration's build."""
        folder = self.out_dir / "run-cache" / test.name
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        for entry in self.build_cache(self.build_key(test)).iterdir():
            try:
                os.link(entry, folder / entry.name)
            except OSError:
                shutil.copy2(entry, folder / entry.name)
        return folder

    def thread_options(self):
        # Cap the simulator's compile threads at the run's share of the cores
        # too, because runs that each compile on every core were seen to take
        # up to twice the CPU time of runs with one compile thread
        return ["--threads", str(self.threads), "--build-threads", str(self.threads)]

    def command(self, test, status_file, time_limit, cache):
        # The cache entry depends on every option but the seed, the status
        # file, the cache folder and the plusargs, so the build and the runs
        # give the same ones
        command = ["poppy", "sim", "-f", test.file_list, "--top", test.top]
        command += self.thread_options() + ["--cache", str(cache)]
        command += ["-timeout", str(time_limit), "--status", str(status_file)]
        return command + test.defines + test.params

    def build(self, key, test):
        """Compile one configuration into the cache by a run stopped at time 0."""
        digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
        log = self.out_dir / "builds" / f"{key[0]}-{digest}.log"
        status_file = log.with_suffix(".status")
        log.unlink(missing_ok=True)
        status_file.unlink(missing_ok=True)
        self.build_cache(key).mkdir(parents=True, exist_ok=True)
        command = self.command(test, status_file, 0, self.build_cache(key)) + [f"+testname={test.name}"]
        started = time.monotonic()
        reason = "not built"
        try:
            status, timed_out, self.build_cpu[key] = run_measured(command, log, self.build_seconds)
            words = status_file.read_text().split() if status_file.is_file() else []
            if words[:1] == ["refused"]:
                reason = "no build"
            elif timed_out:
                reason = f"no build within {self.build_seconds} s, so each test compiles on its own"
            elif words[:1] != ["stopped"]:
                reason = f"build run ended with '{' '.join(words) or 'no status'}', so each test compiles on its own"
            else:
                reason = ""
        except OSError as error:
            reason = f"could not start the build ({error}), so each test compiles on its own"
        finally:
            self.builds[key] = (reason, log)
            self.ready[key].set()
        return key, reason, log, time.monotonic() - started

    def run(self, test):
        log = self.out_dir / f"{test.name}.log"
        log.unlink(missing_ok=True)
        status_file = self.out_dir / f"{test.name}.status"
        status_file.unlink(missing_ok=True)
        key = self.build_key(test)
        if key in self.shared:
            try:
                return self.run_shared(test, key, log, status_file)
            finally:
                self.release(key)
        command = ["poppy", "sim", "-f", test.file_list, "--top", test.top]
        command += ["--seed", str(test.seed)] + self.thread_options()
        command += ["--status", str(status_file)]
        command += test.defines + test.params
        if test.random_init:
            command += [f"--two-state=random:{test.seed}", "--two-state-module", test.random_init]
        return self.run_command(test, command, log, status_file, None)

    def run_shared(self, test, key, log, status_file):
        # Wait for the build, which was handed to the pool before this test
        self.ready[key].wait()
        reason, build_log = self.builds.get(key, ("not built", None))
        if reason == "no build":
            log.write_text(f"build log: {os.path.relpath(build_log, ROOT)}\n" + build_log.read_text(errors="replace"))
            return log, 1, reason
        # Give each run a folder of its own, because every run writes the
        # code that it compiles while it runs into its cache folder, and two
        # runs that shared one folder were seen to take two to three times
        # the CPU time of runs with a folder each
        cache = self.run_cache(test)
        command = self.command(test, status_file, POPPY_TIME_LIMIT, cache) + ["--seed", str(test.seed)]
        return self.run_command(test, command, log, status_file, cache, key)

    def run_command(self, test, command, log, status_file, cache, key=None):
        command += [f"+testname={test.name}"] + test.plusargs
        started = time.monotonic()
        try:
            status, timed_out, self.cpu[test.name] = run_measured(command, log, test.wall_seconds)
            if cache is not None and status == 0 and not timed_out:
                self.keep_code(key, cache)
        finally:
            if cache is not None:
                shutil.rmtree(cache, ignore_errors=True)
        self.seconds[test.name] = time.monotonic() - started
        if timed_out:
            return log, status, f"no finish within {test.wall_seconds} s"

        # Tell a design that does not compile from a failing run
        words = status_file.read_text().split() if status_file.is_file() else []
        if words[:1] == ["refused"]:
            return log, status, "no build"
        return log, status, ""


class Verilator:
    """Builds each testbench configuration once, then runs its tests from that build."""

    def __init__(self, out_dir, threads, build_flags, coverage=False, build_seconds=BUILD_SECONDS):
        self.out_dir = out_dir
        self.threads = threads
        self.build_flags = build_flags
        self.coverage = coverage
        self.build_seconds = build_seconds
        self.builds = {}
        self.seconds = {}
        self.cpu = {}
        self.build_cpu = {}

    @staticmethod
    def build_key(test):
        return (test.top, test.file_list, tuple(test.defines), tuple(test.params))

    @staticmethod
    def build_label(key):
        return " ".join([key[0]] + [d.split("+")[-1] for d in key[2]] + list(key[3]))

    def build_dir(self, key):
        digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
        return self.out_dir / "builds" / f"{key[0]}-{digest}"

    def build(self, key, wall_seconds):
        top, file_list, defines, params = key
        build_dir = self.build_dir(key)
        log = build_dir.with_suffix(".log")
        log.parent.mkdir(parents=True, exist_ok=True)
        log.unlink(missing_ok=True)
        command = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
        command += ["--top-module", top, "-f", file_list]
        command += ["-Mdir", str(build_dir), "-o", "sim", "--build-jobs", str(self.threads)]
        command += list(defines) + list(params) + self.build_flags
        if self.coverage:
            command += ["--coverage-line", "--coverage-user"]

        # Unique initial values are the default and change nothing without the
        # run option, so tests with and without a random start share a build
        command += ["--x-initial", "unique"]

        # Keep the build's own make off the job server of the caller
        env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
        build_seconds = max(self.build_seconds, wall_seconds)
        started = time.monotonic()
        status, timed_out, self.build_cpu[key] = run_measured(command, log, build_seconds, env=env)
        if timed_out:
            reason = f"no build within {build_seconds} s"
        elif status != 0:
            reason = "no build"
        else:
            reason = ""
        self.builds[key] = (reason, log)
        return key, reason, log, time.monotonic() - started

    def run(self, test):
        log = self.out_dir / f"{test.name}.log"
        log.unlink(missing_ok=True)
        key = self.build_key(test)
        reason, build_log = self.builds.get(key, ("not built", None))
        with open(log, "w") as handle:
            handle.write(f"build log: {os.path.relpath(build_log, ROOT) if build_log else 'none'}\n")
        if reason:
            if build_log is not None and build_log.is_file():
                with open(log, "a") as handle:
                    handle.write(build_log.read_text(errors="replace"))
            return log, 1, reason

        command = [str(self.build_dir(key) / "sim"), f"+verilator+seed+{test.seed}"]
        if test.random_init:
            command += ["+verilator+rand+reset+2"]
        if self.coverage:
            data = self.out_dir / f"{test.name}.dat"
            data.unlink(missing_ok=True)
            command += [f"+verilator+coverage+file+{data}"]
        command += [f"+testname={test.name}"] + test.plusargs
        started = time.monotonic()
        status, timed_out, self.cpu[test.name] = run_measured(command, log, test.wall_seconds)
        self.seconds[test.name] = time.monotonic() - started
        return log, status, f"no finish within {test.wall_seconds} s" if timed_out else ""


SIMULATORS = {"poppy": Poppy, "verilator": Verilator}


def print_now(text=""):
    print(text, flush=True)


def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list in parallel.")
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("--simulator", choices=sorted(SIMULATORS), default="poppy")
    parser.add_argument("--list", type=Path, default=Path("dv/tests.list"))
    parser.add_argument("--known-issues", type=Path, default=Path("doc/known_issues.rst"))
    parser.add_argument("--out", type=Path, default=Path("build/test"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-flags", default="", help="extra options of each build")
    parser.add_argument("--build-seconds", type=int, default=BUILD_SECONDS, help="limit of each build")
    parser.add_argument("--times", type=Path, default=Path("dv/test_times.txt"),
                        help="run times of an earlier run, to start the slowest tests first")
    parser.add_argument("--coverage", action="store_true", help="Verilator only: build with line and user coverage and keep each run's data")
    args = parser.parse_args()

    # Read the list and the expected failures
    list_path = args.list if args.list.is_absolute() else ROOT / args.list
    if not list_path.is_file():
        print_now(f"test list {args.list} not found")
        return 1
    try:
        tests = parse_test_list(list_path, args.list)
    except ListError as error:
        print_now(str(error))
        return 1
    known_path = args.known_issues if args.known_issues.is_absolute() else ROOT / args.known_issues
    expected_failures = parse_expected_failures(known_path)
    listed = {test.name for test in tests}
    for name in sorted(expected_failures - listed):
        print_now(f"note: expected failure '{name}' is not in {args.list}")

    # Pick the tests to run
    unknown = [name for name in args.names if name not in listed]
    if unknown:
        print_now("not in the test list: " + " ".join(unknown))
        return 1
    if args.names:
        tests = [test for test in tests if test.name in args.names]
    if not tests:
        print_now(f"no test to run in {args.list}")
        return 1

    # Start the slowest tests first, by the times of the last run in the output
    # folder, else of the table, else of their wall-clock limits
    jobs = max(1, min(args.jobs, len(tests)))
    cores = len(os.sched_getaffinity(0))
    threads = max(1, cores // jobs)
    out_dir = args.out if args.out.is_absolute() else ROOT / args.out
    out_dir.mkdir(parents=True, exist_ok=True)
    if args.coverage and args.simulator != "verilator":
        print_now("--coverage needs --simulator verilator")
        return 1
    times_path = args.times if args.times.is_absolute() else ROOT / args.times
    known = read_times(times_path)
    known.update(read_times(out_dir / TIMES_NAME))
    key = SIMULATORS[args.simulator].build_key
    estimates = estimate_times(tests, known, key)
    tests = sorted(tests, key=lambda t: (-estimates[t.name], t.name))
    slowest = {}
    for test in tests:
        slowest.setdefault(key(test), estimates[test.name])

    started = time.monotonic()
    if args.simulator == "verilator":
        # Build every testbench configuration once, that of the slowest test first, one core each
        keys = {}
        for test in tests:
            keys.setdefault(Verilator.build_key(test), max(test.wall_seconds, keys.get(Verilator.build_key(test), 0)))
        threads = max(1, args.jobs // len(keys))
        simulator = Verilator(out_dir, threads, shlex.split(args.build_flags), args.coverage, args.build_seconds)
        order = sorted(keys, key=lambda k: (-slowest[k], k))
        print_now(f"Building {len(keys)} testbench configurations, {min(args.jobs, len(keys))} at a time")
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(args.jobs, len(keys)))) as pool:
            for future in concurrent.futures.as_completed([pool.submit(simulator.build, k, keys[k]) for k in order]):
                built, reason, log, seconds = future.result()
                shown_log = os.path.relpath(log, Path.cwd())
                if reason:
                    print_now(f"FAIL build {Verilator.build_label(built)} ({reason}, see {shown_log})")
                else:
                    print_now(f"BUILT {Verilator.build_label(built)} in {seconds:.0f} s, "
                              f"{simulator.build_cpu.get(built, 0.0):.0f} s CPU")
        tasks = [(simulator.run, test) for test in tests]
    else:
        # Hand each shared build to the pool just ahead of the first test that needs it
        simulator = Poppy(out_dir, threads, shlex.split(args.build_flags), build_seconds=args.build_seconds)
        simulator.share(tests)
        tasks = []
        handed = set()
        for test in tests:
            if key(test) in simulator.shared and key(test) not in handed:
                tasks.append((simulator.build, key(test), test))
                handed.add(key(test))
            tasks.append((simulator.run, test))
        print_now(f"Compiling {len(simulator.shared)} testbench configurations once for their tests")
    print_now(f"Running {len(tests)} tests from {args.list}, {jobs} at a time, the slowest first")

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(*task): task for task in tasks}
        try:
            for future in concurrent.futures.as_completed(futures):
                task = futures[future]
                if task[0] != simulator.run:
                    built, reason, log, seconds = future.result()
                    shown_log = os.path.relpath(log, Path.cwd())
                    label = Poppy.build_label(built)
                    if reason == "no build":
                        print_now(f"FAIL build {label} ({reason}, see {shown_log})")
                    elif reason:
                        print_now(f"note: build {label}: {reason} (see {shown_log})")
                    else:
                        print_now(f"BUILT {label} in {seconds:.0f} s, {simulator.build_cpu.get(built, 0.0):.0f} s CPU")
                    continue
                test = task[1]
                try:
                    log, status, overrun = future.result()
                    passed, reason = judge(test, status, overrun, log)
                except OSError as error:
                    log = out_dir / f"{test.name}.log"
                    passed, reason = False, f"could not run: {error}"
                outcomes.append(Outcome(test, passed, reason, log))
                shown_log = os.path.relpath(log, Path.cwd())
                took = ""
                if test.name in simulator.seconds:
                    took = f" ({simulator.seconds[test.name]:.0f} s, {simulator.cpu.get(test.name, 0.0):.0f} s CPU)"
                if test.name in expected_failures:
                    print_now(f"XPASS {test.name} (listed as an expected failure)" if passed else f"XFAIL {test.name}")
                elif passed:
                    print_now(f"PASS {test.name}{took}")
                else:
                    print_now(f"FAIL {test.name} ({reason}, see {shown_log})")
        except KeyboardInterrupt:
            for pending in futures:
                pending.cancel()
            raise

    # Keep the CPU time of each run for the order of the next run, because it
    # depends less than the wall-clock time on other work of the machine
    measured = read_times(out_dir / TIMES_NAME)
    measured.update({name: cpu for name, cpu in simulator.cpu.items() if name in simulator.seconds})
    write_times(out_dir / TIMES_NAME, measured, "CPU seconds of each test in its last run")

    # Show the end of each failing log
    failures = [o for o in outcomes if not o.passed and o.test.name not in expected_failures]
    for outcome in sorted(failures, key=lambda o: o.test.name):
        print_now()
        print_now(f"---- {outcome.test.name}: last lines of {os.path.relpath(outcome.log, Path.cwd())}")
        if outcome.log.is_file():
            for line in outcome.log.read_text(errors="replace").splitlines()[-TAIL_LINES:]:
                print_now("  " + line)

    # Summarize
    expected = [o for o in outcomes if o.test.name in expected_failures and not o.passed]
    unexpected_passes = [o for o in outcomes if o.test.name in expected_failures and o.passed]
    passed = [o for o in outcomes if o.passed]
    print_now()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print_now(f"Finished in {time.monotonic() - started:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} s CPU")
    print_now(f"Of that, {sum(simulator.build_cpu.values()):.0f} s CPU in the builds and "
              f"{sum(simulator.cpu.values()):.0f} s CPU in the test runs")
    print_now(f"{len(passed)} passed, {len(failures)} failed")
    closing = f"{len(expected)} expected failures"
    if unexpected_passes:
        closing += f", {len(unexpected_passes)} unexpected passes"
    print_now(closing)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
