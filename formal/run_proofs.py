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

OPTION_PATTERN = re.compile(r"^\s*(mode|depth)\s+(\S+)\s*$")
DONE_PATTERN = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def print_now(text=""):
    print(text, flush=True)


def sby_lines(arguments):
    result = subprocess.run(["sby"] + arguments, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"sby {' '.join(arguments)}: {result.stderr.strip() or 'exit ' + str(result.returncode)}")
    return result.stdout.splitlines()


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
    args = parser.parse_args()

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
    print_now(f"Running {len(jobs)} proofs, {args.jobs} at a time")

    # Run the proofs in parallel and report each as it ends
    results = []
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, job, out_dir, args.seconds) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, settings, passed, verdict, elapsed, log = future.result()
            results.append((name, passed))
            shown = os.path.relpath(log, Path.cwd())
            if passed:
                print_now(f"PASS {name} ({describe(settings)}, {elapsed:.0f} s)")
            else:
                print_now(f"FAIL {name} ({describe(settings)}, {verdict}, see {shown})")

    failed = [name for name, passed in results if not passed]
    print_now()
    print_now(f"Finished in {time.monotonic() - started:.0f} s")
    print_now(f"{len(results) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
