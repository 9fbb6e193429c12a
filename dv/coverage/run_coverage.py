#!/usr/bin/env python3
# Coverage regression in Verilator

import argparse
import hashlib
import json
import os
import resource
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "tools"))

from run_tests import (ListError, estimate_times, judge, parse_expected_failures, parse_test_list,  # noqa: E402
                       read_times, run_logged, write_times)

VERILATOR = "verilator"
# Join the C++ of a model into at most 16 files, because the reduced top-level
# model compiled with a third less CPU time that way than in its 249 files
BUILD_OPTIONS = ["--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                 "--coverage-line", "--coverage-user", "--x-initial", "unique", "--output-groups", "16"]
PLAN_NAME = "plan.json"
MAKEFILE_NAME = "runs.mk"
TIMES_NAME = "times.txt"

# Build CPU seconds per kilobyte of source, for a testbench without a measured build
SECONDS_PER_SOURCE_KB = 1.0


def print_now(text=""):
    print(text, flush=True)


def build_key(test):
    return (test.top, test.file_list, tuple(test.defines), tuple(test.params))


def build_name(key):
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
    return f"{key[0]}-{digest}"


def build_label(key):
    return " ".join([key[0]] + [d.split("+")[-1] for d in key[2]] + [p[2:] for p in key[3]])


def source_kb(file_list):
    """Kilobytes of the sources and include folders that a file list names."""
    seen = set()

    def count(path):
        if path in seen or not path.is_file():
            return 0
        seen.add(path)
        total = 0
        for raw in path.read_text().splitlines():
            word = raw.split("//", 1)[0].strip()
            if word.startswith("-f "):
                total += count(ROOT / word[3:].strip())
            elif word.startswith("+incdir+"):
                folder = ROOT / word[len("+incdir+"):]
                if folder not in seen and folder.is_dir():
                    seen.add(folder)
                    total += sum(f.stat().st_size for f in folder.glob("*.svh"))
            elif word and not word.startswith(("+", "-")) and (ROOT / word) not in seen and (ROOT / word).is_file():
                seen.add(ROOT / word)
                total += (ROOT / word).stat().st_size
        return total

    return count(ROOT / file_list) / 1000


def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def build_stamp(build):
    return (shlex.join(build["command"]) + f"\nC++ {build['opt']}, initial code {build['opt_slow']}, "
            f"library {build['opt_global']}\n")


def write_plan(tests, out_dir, args):
    """Write the builds and runs as a plan and a makefile that runs them under one job server."""
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), []).append(test)

    # Order the builds by the longest path through them, a build and then its
    # slowest test, and keep the tests of each build slowest first
    estimates = estimate_times(tests, args.known_times, build_key)
    build_seconds = {}
    for key in builds:
        name = build_name(key)
        same_top = [seconds for other, seconds in args.known_times.items() if other.startswith(f"builds/{key[0]}-")]
        static = SECONDS_PER_SOURCE_KB * source_kb(key[1])
        build_seconds[key] = args.known_times.get(f"builds/{name}", max(same_top, default=static))
    path = {key: build_seconds[key] + max(estimates[test.name] for test in builds[key]) for key in builds}

    # Optimize the evaluation code of a model only where the runs of the whole
    # list take long enough to repay the longer compile. Judge by the
    # simulator's times, which do not depend on this choice.
    simulator_estimates = estimate_times(args.listed_tests, args.simulator_times, build_key)
    run_seconds = {}
    for test in args.listed_tests:
        run_seconds[build_key(test)] = run_seconds.get(build_key(test), 0.0) + simulator_estimates[test.name]
    order = sorted(builds, key=lambda k: (-path[k], k))
    plan = {"builds": {}, "tests": {}}
    for key in order:
        top, file_list, defines, params = key
        name = build_name(key)
        plan["builds"][name] = {
            "label": build_label(key),
            "opt": args.opt_fast if run_seconds[key] >= args.fast_above else args.opt,
            "opt_slow": args.opt,
            "opt_global": args.opt_fast,
            "top": top,
            "path_seconds": path[key],
            "command": [VERILATOR] + BUILD_OPTIONS + ["--top-module", top, "-f", file_list]
                       + ["-Mdir", str(out_dir / "builds" / name), "-o", "sim"]
                       + list(defines) + list(params) + shlex.split(args.build_flags),
        }
        for test in sorted(builds[key], key=lambda t: (-estimates[t.name], t.name)):
            plan["tests"][test.name] = {
                "build": name,
                "seed": test.seed,
                "wall_seconds": test.wall_seconds * args.wall_scale,
                "random_init": bool(test.random_init),
                "plusargs": test.plusargs,
                "path_seconds": estimates[test.name],
            }
    (out_dir / PLAN_NAME).write_text(json.dumps(plan, indent=1))

    # Give each build a generate step, a compile that joins the job server, and
    # each test a run that waits only for its own build
    this = os.path.relpath(__file__, ROOT)
    out = os.path.relpath(out_dir, ROOT)
    lines = [f"# Generated by {this}", "", ".PHONY: all", ""]

    # List every build and run by the longest path that starts with it, because
    # make starts the ready targets in this order. A run that waits for its
    # build is passed over until the build is done.
    # Name each build folder by its full path, as Verilator's dependency file
    # does, so that a changed source makes the model out of date
    builds_dir = (out_dir / "builds").resolve()
    targets = [(build["path_seconds"], f"{builds_dir}/{name}/sim") for name, build in plan["builds"].items()]
    targets += [(run["path_seconds"], f"{out}/{test}.result") for test, run in plan["tests"].items()]
    targets = [target for _, target in sorted(targets, key=lambda t: -t[0])]
    lines.append("all: " + " ".join(targets))
    lines.append("")

    # Compile Verilator's own library once, on a small model with the same
    # options and a delay, so that the library's timing part is built too
    runtime = f"{out}/builds/runtime"
    (out_dir / "builds").mkdir(parents=True, exist_ok=True)
    runtime_source = out_dir / "builds" / "coverage_runtime.sv"
    runtime_source.write_text("module coverage_runtime;\n  initial begin\n    #1;\n    $finish;\n  end\nendmodule\n")
    runtime_command = [VERILATOR] + BUILD_OPTIONS + ["--top-module", "coverage_runtime", "-Mdir", runtime,
                                                     "-o", "sim", f"{out}/builds/coverage_runtime.sv"]
    runtime_command += shlex.split(args.build_flags)
    runtime_stamp = out_dir / "builds" / "runtime.command"
    stamp = build_stamp({"command": runtime_command, "opt": args.opt_fast, "opt_slow": args.opt, "opt_global": args.opt_fast})
    if not runtime_stamp.is_file() or runtime_stamp.read_text() != stamp:
        shutil.rmtree(out_dir / "builds" / "runtime", ignore_errors=True)
        runtime_stamp.write_text(stamp)
    lines += [
        f"{runtime}/sim:",
        f"\t@rm -rf {runtime}",
        f"\t@if {shlex.join(runtime_command)} >{runtime}.log 2>&1 && \\",
        f"\t  $(MAKE) --no-print-directory -C {runtime} -f Vcoverage_runtime.mk "
        f"OPT_FAST={args.opt_fast} OPT_SLOW={args.opt} OPT_GLOBAL={args.opt_fast} sim >>{runtime}.log 2>&1; then \\",
        "\t  echo \"BUILT Verilator library\"; \\",
        "\telse \\",
        f"\t  echo \"FAIL build of the Verilator library (see {runtime}.log)\"; \\",
        "\t  exit 1; \\",
        "\tfi",
        "",
    ]
    for name, build in plan["builds"].items():
        folder = f"{builds_dir}/{name}"
        log = f"{folder}.log"
        top = build["top"]

        # Generate again when a source or the command has changed since the last run
        command_file = out_dir / "builds" / f"{name}.command"
        if not command_file.is_file() or command_file.read_text() != build_stamp(build):
            shutil.rmtree(out_dir / "builds" / name, ignore_errors=True)
        lines += [
            f"-include {folder}/V{top}__ver.d",
            "",
            f"{folder}/V{top}.mk:",
            f"\t@python3 {this} --out {out} --build-seconds {args.build_seconds} --generate {name}",
            "",
            f"{folder}/sim: {folder}/V{top}.mk {runtime}/sim",
            # Copy the library with new times, because Verilator's makefile
            # builds it again where it is older than the model's makefile
            f"\t@cp {runtime}/verilated*.o {folder}/",
            f"\t@python3 {this} --out {out} --build-seconds {args.build_seconds} --compile {name} --make \"$(MAKE)\"",
            "",
        ]
    for name, test in plan["tests"].items():
        lines += [
            f"{out}/{name}.result: {builds_dir}/{test['build']}/sim",
            f"\t@python3 {this} --out {out} --run {name}",
            "",
        ]
    (out_dir / MAKEFILE_NAME).write_text("\n".join(lines) + "\n")
    return plan


def generate(out_dir, name, seconds):
    """Turn one testbench configuration into C++ and its makefile."""
    plan = json.loads((out_dir / PLAN_NAME).read_text())
    build = plan["builds"][name]
    folder = out_dir / "builds" / name
    log = folder.with_suffix(".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    log.unlink(missing_ok=True)
    command_file = folder.with_suffix(".command")
    command_file.unlink(missing_ok=True)
    started = time.monotonic()
    status, timed_out = run_logged(build["command"], log, seconds)
    if status != 0 or timed_out:
        # Drop the makefile, so that the next run generates the model again
        (folder / f"V{build['top']}.mk").unlink(missing_ok=True)
        print_now(f"FAIL build {build['label']} (Verilator "
                  f"{f'passed {seconds} s' if timed_out else f'exited {status}'}, see {os.path.relpath(log)})")
        return 1
    command_file.write_text(build_stamp(build))
    cpu = children_cpu()
    (out_dir / "builds" / f"{name}.cpu").write_text(f"{cpu:.1f}\n")
    print_now(f"GENERATED {build['label']} in {time.monotonic() - started:.0f} s, {cpu:.0f} s CPU")
    return 0


def compile_model(out_dir, name, seconds, make):
    """Compile one generated model, with the C++ jobs taken from the caller's job server."""
    plan = json.loads((out_dir / PLAN_NAME).read_text())
    build = plan["builds"][name]
    folder = out_dir / "builds" / name
    log = folder.with_suffix(".log")
    command = shlex.split(make) + ["--no-print-directory", "-C", str(folder), "-f", f"V{build['top']}.mk"]
    command += [f"OPT_FAST={build['opt']}", f"OPT_SLOW={build['opt_slow']}", f"OPT_GLOBAL={build['opt_global']}", "sim"]
    started = time.monotonic()
    status, timed_out = run_logged(command, log, seconds)
    if status != 0 or timed_out:
        (folder / "sim").unlink(missing_ok=True)
        print_now(f"FAIL build {build['label']} (C++ compile "
                  f"{f'passed {seconds} s' if timed_out else f'exited {status}'}, see {os.path.relpath(log)})")
        return 1
    # Keep the model and what make needs to tell whether it is current, and
    # delete the C++ and object files, which take most of the disk of a run
    kept = {"sim", f"V{build['top']}.mk", f"V{build['top']}__ver.d", f"V{build['top']}__verFiles.dat"}
    for entry in folder.iterdir():
        if entry.name not in kept and entry.suffix in (".o", ".a", ".cpp", ".h", ".d", ".gch", ".fast", ".slow"):
            entry.unlink(missing_ok=True)
    cpu_file = out_dir / "builds" / f"{name}.cpu"
    cpu = children_cpu() + (float(cpu_file.read_text()) if cpu_file.is_file() else 0.0)
    cpu_file.write_text(f"{cpu:.1f}\n")
    print_now(f"BUILT {build['label']} in {time.monotonic() - started:.0f} s, {cpu:.0f} s CPU with its generation")
    return 0


def run_one(out_dir, name, expected_failures):
    """Run one test from its build and record the outcome."""
    plan = json.loads((out_dir / PLAN_NAME).read_text())
    test = plan["tests"][name]
    runs = out_dir
    log = runs / f"{name}.log"
    data = runs / f"{name}.dat"
    log.unlink(missing_ok=True)
    data.unlink(missing_ok=True)
    build_log = out_dir / "builds" / f"{test['build']}.log"
    log.write_text(f"build log: {os.path.relpath(build_log, ROOT)}\n")

    # Run from the shared build with this test's seed and plusargs
    command = [str(out_dir / "builds" / test["build"] / "sim"), f"+verilator+seed+{test['seed']}"]
    if test["random_init"]:
        command.append("+verilator+rand+reset+2")
    command += [f"+verilator+coverage+file+{data}", f"+testname={name}"] + test["plusargs"]
    started = time.monotonic()
    status, timed_out = run_logged(command, log, test["wall_seconds"])
    overrun = f"no finish within {test['wall_seconds']} s" if timed_out else ""

    passed, reason = judge(SimpleNamespace(name=name), status, overrun, log)
    if passed and not data.is_file():
        passed, reason = False, "no coverage data written"
    seconds = time.monotonic() - started
    cpu = children_cpu()
    (runs / f"{name}.result").write_text(("PASS" if passed else f"FAIL {reason}") + f"\ncpu {cpu:.1f}\n")
    shown = os.path.relpath(log)
    if name in expected_failures:
        print_now(f"XPASS {name} (listed as an expected failure)" if passed else f"XFAIL {name} ({reason})")
    elif passed:
        print_now(f"PASS {name} in {seconds:.0f} s, {cpu:.0f} s CPU")
    else:
        print_now(f"FAIL {name} ({reason}, see {shown})")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Build each testbench configuration in Verilator with coverage "
                                                 "and run its tests as soon as the build is done.")
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("--list", type=Path, default=Path("dv/coverage/tests.list"))
    parser.add_argument("--known-issues", type=Path, default=Path("doc/known_issues.rst"))
    parser.add_argument("--out", type=Path, default=Path("build/coverage"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-flags", default="", help="extra Verilator options of each build")
    parser.add_argument("--build-seconds", type=int, default=1800, help="limit of each C++ compile")
    parser.add_argument("--wall-scale", type=int, default=3, help="factor on the wall-clock limit of each test")
    parser.add_argument("--opt", default="-O0", help="C++ optimization of the models")
    parser.add_argument("--opt-fast", default="-O1",
                        help="C++ optimization of the evaluation code of models with long runs, but not of their "
                             "initial and rarely run code, which Verilator writes to *__Slow.cpp")
    parser.add_argument("--fast-above", type=float, default=600,
                        help="seconds of all the runs of a model in the simulator, by --test-times, from which it "
                             "takes --opt-fast")
    parser.add_argument("--times", type=Path, default=Path("dv/coverage/run_times.txt"),
                        help="CPU seconds of each build and run of an earlier run, to start the longest first")
    parser.add_argument("--test-times", type=Path, default=Path("dv/test_times.txt"),
                        help="run times in the simulator, for the tests that the coverage table lacks")
    parser.add_argument("--generate", metavar="BUILD", help=argparse.SUPPRESS)
    parser.add_argument("--compile", metavar="BUILD", help=argparse.SUPPRESS)
    parser.add_argument("--make", default="make", help=argparse.SUPPRESS)
    parser.add_argument("--run", metavar="TEST", help=argparse.SUPPRESS)
    args = parser.parse_args()

    out_dir = args.out if args.out.is_absolute() else ROOT / args.out
    known_path = args.known_issues if args.known_issues.is_absolute() else ROOT / args.known_issues
    expected_failures = parse_expected_failures(known_path)
    if args.generate:
        return generate(out_dir, args.generate, args.build_seconds)
    if args.compile:
        return compile_model(out_dir, args.compile, args.build_seconds, args.make)
    if args.run:
        return run_one(out_dir, args.run, expected_failures)

    # Read the list and pick the tests
    list_path = args.list if args.list.is_absolute() else ROOT / args.list
    if not list_path.is_file():
        print_now(f"test list {args.list} not found")
        return 1
    try:
        tests = parse_test_list(list_path, args.list)
    except ListError as error:
        print_now(str(error))
        return 1
    args.listed_tests = tests
    listed = {test.name for test in tests}
    unknown = [name for name in args.names if name not in listed]
    if unknown:
        print_now("not in the test list: " + " ".join(unknown))
        return 1
    if args.names:
        tests = [test for test in tests if test.name in args.names]
    if not tests:
        print_now(f"no test to run in {args.list}")
        return 1

    # Clear the results of an earlier run
    out_dir.mkdir(parents=True, exist_ok=True)
    runs = out_dir
    for stale in list(runs.glob("*.result")) + list(runs.glob("*.dat")):
        stale.unlink()

    # Take the times of the last run in the output folder over those of the
    # coverage table, and those over the simulator's times of the same tests
    args.known_times = {}
    for path in (args.test_times, args.times, out_dir / TIMES_NAME):
        args.known_times.update(read_times(path if path.is_absolute() else ROOT / path))
    args.simulator_times = read_times(args.test_times if args.test_times.is_absolute() else ROOT / args.test_times)

    # Run every build and test under one job server of JOBS slots
    plan = write_plan(tests, out_dir, args)
    fast = [build["label"] for build in plan["builds"].values() if build["opt"] != build["opt_slow"]]
    print_now(f"Building {len(plan['builds'])} testbench configurations and running {len(tests)} tests, "
              f"{args.jobs} jobs at a time, C++ at {args.opt}, and the evaluation code of "
              f"{', '.join(fast) or 'none'} at {args.opt_fast}")
    started = time.monotonic()
    started_at = time.time()
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["make", "--no-print-directory", "--keep-going", f"-j{args.jobs}", "-f",
               str(out_dir / MAKEFILE_NAME), "all"]
    subprocess.run(command, cwd=ROOT, env=env)
    wall = time.monotonic() - started
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)

    # Sort the outcomes
    passed, failed, expected, unexpected = [], [], [], []
    for name in plan["tests"]:
        result = runs / f"{name}.result"
        text = result.read_text().splitlines()[0] if result.is_file() else "FAIL not run, because its build failed"
        ok = text == "PASS"
        if name in expected_failures:
            (unexpected if ok else expected).append(name)
        elif ok:
            passed.append(name)
        else:
            failed.append((name, text[5:]))
            if not result.is_file():
                print_now(f"FAIL {name} ({text[5:]})")

    print_now()
    for name, reason in failed:
        print_now(f"  failed: {name} ({reason})")
    print_now(f"Finished in {wall:.0f} s wall, {usage.ru_utime + usage.ru_stime:.0f} s CPU "
              f"({usage.ru_utime:.0f} s user, {usage.ru_stime:.0f} s system)")
    # Count only the builds made by this run
    build_cpu = sum(float(f.read_text()) for name in plan["builds"]
                    if (f := out_dir / "builds" / f"{name}.cpu").is_file() and f.stat().st_mtime >= started_at)
    run_cpu = sum(float(lines[1].split()[1]) for name in plan["tests"]
                  if (f := runs / f"{name}.result").is_file() and len(lines := f.read_text().splitlines()) > 1)
    print_now(f"Of that, {build_cpu:.0f} s CPU in the builds and {run_cpu:.0f} s CPU in the test runs")

    # Keep the CPU time of each build and run for the order of the next run
    measured = read_times(out_dir / TIMES_NAME)
    for name in plan["builds"]:
        cpu_file = out_dir / "builds" / f"{name}.cpu"
        if cpu_file.is_file() and cpu_file.stat().st_mtime >= started_at:
            measured[f"builds/{name}"] = float(cpu_file.read_text())
    for name in plan["tests"]:
        result = runs / f"{name}.result"
        lines = result.read_text().splitlines() if result.is_file() else []
        if len(lines) > 1:
            measured[name] = float(lines[1].split()[1])
    write_times(out_dir / TIMES_NAME, measured, "CPU seconds of each coverage build and run in its last run")
    print_now(f"{len(passed)} passed, {len(failed)} failed")
    closing = f"{len(expected)} expected failures"
    if unexpected:
        closing += f", {len(unexpected)} unexpected passes"
    print_now(closing)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
