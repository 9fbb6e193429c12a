#!/usr/bin/env python3
# Formal proof runner

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_SECONDS = 900
TIMES_NAME = "times.txt"

OPTION_PATTERN = re.compile(r"^\s*(mode|depth)\s+(\S+)\s*$")
DONE_PATTERN = re.compile(r"DONE \((\w+), rc=(\d+)\)")
EXPECTED_FAIL_PATTERN = re.compile(r"^\.\.\s+expected-fail:\s*(\S+)\s*$")


def print_now(text=""):
    print(text, flush=True)


def sby_lines(arguments):
    result = subprocess.run(["sby"] + arguments, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"sby {' '.join(arguments)}: {result.stderr.strip() or 'exit ' + str(result.returncode)}")
    return result.stdout.splitlines()


def read_expected_failures(path):
    if not path.is_file():
        return set()
    names = set()
    for line in path.read_text().splitlines():
        match = EXPECTED_FAIL_PATTERN.match(line.strip())
        if match:
            names.add(match.group(1))
    return names


def find_jobs(sby_files):
    jobs = []
    for sby in sby_files:
        relative = str(sby.relative_to(ROOT))
        tasks = [t.strip() for t in sby_lines(["--dumptasks", relative]) if t.strip()] or [None]
        for task in tasks:
            # Read the mode and depth that this task runs with
            config = sby_lines(["--dumpcfg", relative] + ([task] if task else []))
            settings = {}
            section = ""
            for line in config:
                if line.startswith("["):
                    section = line.strip()
                elif section == "[options]":
                    match = OPTION_PATTERN.match(line)
                    if match:
                        settings[match.group(1)] = match.group(2)
            name = sby.stem + (f"_{task}" if task else "")
            jobs.append((name, relative, task, settings))
    return jobs


def run_job(job, out_dir, seconds):
    name, relative, task, settings = job
    work = out_dir / name
    log = out_dir / f"{name}.log"
    command = ["sby", "-f", "-d", str(work), relative] + ([task] if task else [])
    started = time.monotonic()
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(
            command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            status = process.wait(timeout=seconds)
            overrun = False
        except subprocess.TimeoutExpired:
            # Stop the solvers too, which run as children of sby
            for stop_signal in (signal.SIGTERM, signal.SIGKILL):
                try:
                    os.killpg(process.pid, stop_signal)
                    process.wait(timeout=10)
                    break
                except (ProcessLookupError, subprocess.TimeoutExpired):
                    continue
            status, overrun = -1, True
    elapsed = time.monotonic() - started
    text = log.read_text(errors="replace")
    done = DONE_PATTERN.findall(text)
    verdict = done[-1][0] if done else "NO RESULT"
    if overrun:
        verdict = f"TIMEOUT after {seconds} s"
    passed = (status == 0) and (verdict == "PASS")
    return name, settings, passed, verdict, elapsed, log


def read_times(path):
    times = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                try:
                    times[fields[0]] = float(fields[1])
                except ValueError:
                    continue
    return times


def describe(settings):
    mode = settings.get("mode", "?")
    if mode == "prove":
        return "unbounded proof"
    if mode == "bmc":
        return f"bounded proof, depth {settings.get('depth', '20')}"
    if mode == "cover":
        return f"cover, depth {settings.get('depth', '20')}"
    return f"mode {mode}"


def main():
    parser = argparse.ArgumentParser(description="Run every formal proof and report each result.")
    parser.add_argument("names", nargs="*", help="run only these proofs")
    parser.add_argument("--out", type=Path, default=Path("build/formal"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--seconds", type=int, default=DEFAULT_SECONDS, help="limit of each proof")
    parser.add_argument("--known-issues", type=Path, default=Path("doc/known_issues.rst"))
    parser.add_argument("--times", type=Path, default=Path("formal/proof_times.txt"),
                        help="run times of an earlier run, to start the slowest proofs first")
    args = parser.parse_args()
    known_path = args.known_issues if args.known_issues.is_absolute() else ROOT / args.known_issues
    expected_failures = read_expected_failures(known_path)

    sby_files = sorted((ROOT / "formal").glob("*/*.sby"))
    if not sby_files:
        print_now("no proofs found in formal/*/*.sby")
        return 1
    try:
        jobs = find_jobs(sby_files)
    except RuntimeError as error:
        print_now(f"FAIL could not read the proofs: {error}")
        return 1
    if args.names:
        unknown = [n for n in args.names if n not in {j[0] for j in jobs}]
        if unknown:
            print_now("unknown proofs: " + " ".join(unknown))
            return 1
        jobs = [j for j in jobs if j[0] in args.names]

    out_dir = args.out if args.out.is_absolute() else ROOT / args.out
    out_dir.mkdir(parents=True, exist_ok=True)

    # Start the slowest proofs first, by the last run in the output folder, else
    # the table. A proof with no time starts ahead of those with one.
    known = read_times(args.times if args.times.is_absolute() else ROOT / args.times)
    known.update(read_times(out_dir / TIMES_NAME))
    jobs.sort(key=lambda job: -known.get(job[0], float(args.seconds)))
    print_now(f"Running {len(jobs)} proofs, {args.jobs} at a time, the slowest first")

    # Run the proofs in parallel and report each as it ends. A proof listed as
    # an expected failure must end in a counterexample, so a time-out, an
    # error or an undecided result still fails the run.
    results = []
    seconds = {}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, job, out_dir, args.seconds) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, settings, passed, verdict, elapsed, log = future.result()
            seconds[name] = elapsed
            shown = os.path.relpath(log, Path.cwd())
            if name in expected_failures and verdict == "FAIL":
                results.append((name, "expected"))
                print_now(f"XFAIL {name} ({describe(settings)}, counterexample, {elapsed:.0f} s, see {shown})")
            elif passed:
                results.append((name, "unexpected" if name in expected_failures else "passed"))
                note = ", listed as an expected failure" if name in expected_failures else ""
                print_now(f"PASS {name} ({describe(settings)}, {elapsed:.0f} s{note})")
            else:
                results.append((name, "failed"))
                print_now(f"FAIL {name} ({describe(settings)}, {verdict}, see {shown})")

    # Keep the run times for the order of the next run
    measured = read_times(out_dir / TIMES_NAME)
    measured.update(seconds)
    (out_dir / TIMES_NAME).write_text("# Wall-clock seconds of each proof in its last run\n"
                                     + "".join(f"{name} {value:.1f}\n" for name, value in sorted(measured.items())))

    counts = {kind: sum(1 for _, result in results if result == kind)
              for kind in ("passed", "unexpected", "failed", "expected")}
    print_now()
    print_now(f"Finished in {time.monotonic() - started:.0f} s")
    print_now(f"{counts['passed'] + counts['unexpected']} passed, {counts['failed']} failed")
    closing = f"{counts['expected']} expected failures"
    if counts["unexpected"]:
        closing += f", {counts['unexpected']} unexpected passes"
    print_now(closing)
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
