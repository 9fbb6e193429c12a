#!/usr/bin/env python3
# Mutation run

import argparse
import concurrent.futures
import os
import queue
import re
import shlex
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

from table import DOCUMENT, ROOT, ROWS_TITLE, TableError, read_document, section_span

COPIED = ["rtl", "dv", "tools", "doc", "Makefile"]
RUNNER = Path("tools") / "run_tests.py"
UNIT_LISTS = Path("dv") / "unit"
TOP_LIST = Path("dv") / "tb" / "tests.list"
MUTANT_WALL_SECONDS = 300
RESULT_PATTERN = re.compile(r"^(PASS|FAIL|XFAIL|XPASS) (\S+)(?: \((.*)\))?$")

# Results that leave a joined row undecided
UNDECIDED = {"no build", "time-out", "line gone", "not run"}


@dataclass
class Outcome:
    result: str
    detail: str = ""
    seconds: float = 0.0


def print_now(text=""):
    print(text, flush=True)


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=ignore, symlinks=True)
        elif source.is_file():
            shutil.copy2(source, destination / name)
        else:
            raise FileNotFoundError(f"{name} is missing from the repository")


def list_fields(path):
    for raw in path.read_text().splitlines():
        fields = raw.split("#", 1)[0].split()
        if fields:
            yield fields


def unit_tests(root, unit):
    """Names of a unit's own tests, or None where it has no test list."""
    path = root / UNIT_LISTS / unit / "tests.list"
    if not path.is_file():
        return None
    return [fields[0] for fields in list_fields(path) if fields[0] != "-f"]


def test_line(root, unit, name):
    """Find the list line of a test, in its unit's list first."""
    lists = [root / UNIT_LISTS / unit / "tests.list", root / TOP_LIST]
    lists += sorted((root / UNIT_LISTS).glob("*/tests.list"))
    for path in lists:
        if not path.is_file():
            continue
        for fields in list_fields(path):
            if fields[0] == name:
                return fields
    return None


def locate(lines, row):
    """Index of the row's line, at its number or as the one line with its text."""
    if 1 <= row.line <= len(lines) and lines[row.line - 1].strip() == row.old:
        return row.line - 1
    matches = [index for index, line in enumerate(lines) if line.strip() == row.old]
    return matches[0] if len(matches) == 1 else None


def run_runner(root, test_list, out_dir, jobs, cpu=None):
    """Run the copy's own test runner and return its verdict per test."""
    empty_issues = out_dir / "no_known_issues.rst"
    out_dir.mkdir(parents=True, exist_ok=True)
    empty_issues.write_text("")
    command = [sys.executable, str(root / RUNNER), "--list", str(test_list), "--known-issues", str(empty_issues)]
    command += ["--out", str(out_dir / "tests"), "--jobs", str(jobs)]
    if cpu is not None:
        command = ["taskset", "--cpu-list", str(cpu)] + command
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    completed = subprocess.run(command, cwd=root, capture_output=True, text=True, env=env)
    (out_dir / "runner.log").write_text(completed.stdout + completed.stderr)
    verdicts = {}

    # Read only the runner's own result lines, not the indented log tails that follow
    for line in completed.stdout.splitlines():
        match = RESULT_PATTERN.match(line)
        if match and match.group(2) not in verdicts:
            word, name, reason = match.groups()
            verdicts[name] = (word, reason or "")
    return verdicts, completed


class CpuPool:
    """Hand out one CPU to each mutant run, so its simulator runs on one thread."""

    def __init__(self, jobs):
        cpus = sorted(os.sched_getaffinity(0))
        self.free = queue.Queue()
        for index in range(jobs):
            self.free.put(cpus[index % len(cpus)])

    def take(self):
        return self.free.get()

    def give_back(self, cpu):
        self.free.put(cpu)


def run_mutant(row, out_root, wall_seconds, cpus):
    started = time.monotonic()
    copy = out_root / row.ident
    try:
        copy_tree(copy)
    except OSError as error:
        return Outcome("not run", f"copy failed: {error}", time.monotonic() - started)

    # Apply the change to the copy
    target = copy / row.file
    if not target.is_file():
        return Outcome("line gone", f"{row.file} is missing", time.monotonic() - started)
    lines = target.read_text().splitlines(keepends=True)
    index = locate([line.rstrip("\n") for line in lines], row)
    if index is None:
        return Outcome("line gone", "old text not found once in the file", time.monotonic() - started)
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[index] = indent + row.new + ending
    target.write_text("".join(lines))
    moved = f", found at line {index + 1}" if index + 1 != row.line else ""

    # Run the row's test alone with a wall-clock limit
    fields = test_line(copy, row.unit, row.test)
    if fields is None:
        return Outcome("not run", f"test {row.test} is in no test list", time.monotonic() - started)
    test_list = copy / "mutant.list"
    limits = [int(f.split("=", 1)[1]) for f in fields if re.fullmatch(r"\+wall_seconds=\d+", f)]
    limit = min(limits + [wall_seconds])
    test_list.write_text(" ".join(fields + [f"+wall_seconds={limit}"]) + "\n")
    cpu = cpus.take()
    try:
        verdicts, completed = run_runner(copy, test_list, copy / "out", 1, cpu)
    finally:
        cpus.give_back(cpu)
    seconds = time.monotonic() - started
    if row.test not in verdicts:
        tail = " ".join((completed.stdout + completed.stderr).strip().splitlines()[-2:])
        return Outcome("not run", f"the runner gave no result: {tail}", seconds)
    word, reason = verdicts[row.test]
    reason = reason.split(", see ")[0]
    if word == "PASS":
        return Outcome("survived", moved.lstrip(", "), seconds)
    if reason == "no build":
        return Outcome("no build", f"see {os.path.relpath(copy / 'out' / 'tests', Path.cwd())}/{row.test}.log", seconds)
    if reason.startswith("no finish within"):
        return Outcome("time-out", reason, seconds)
    return Outcome("killed", reason + moved, seconds)


def run_proof(command):
    """Run a row's committed equivalence proof from the repository root."""
    words = shlex.split(command)
    if not words or not (ROOT / words[0]).is_file():
        return False, f"proof command '{command}' names no file of the repository"
    completed = subprocess.run([sys.executable] + words, cwd=ROOT, capture_output=True, text=True)
    if completed.returncode != 0:
        tail = " ".join((completed.stdout + completed.stderr).strip().splitlines()[-1:])
        return False, f"proof failed with status {completed.returncode}: {tail}"
    return True, "proved by " + command


def record(document, outcomes):
    """Write the results into the Result column and note the commit they come from."""
    lines = list(document.lines)
    for ident, outcome in outcomes.items():
        cell = document.row_lines[ident][-1]
        lines[cell] = f"     - {outcome.result}"
    described = subprocess.run(["git", "-C", str(ROOT), "describe", "--always", "--dirty"], capture_output=True, text=True)
    commit = described.stdout.strip() if described.returncode == 0 else "an unknown commit"
    note = f"The Result column was last written by a run at commit {commit}."
    start, end = section_span(lines, ROWS_TITLE)
    notes = [index for index in range(start, end) if lines[index].startswith("The Result column was last written")]
    if notes:
        lines[notes[0]] = note
    else:
        lines[start:start] = ["", note]
    DOCUMENT.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the mutant rows of the mutation table.")
    parser.add_argument("rows", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--out", type=Path, default=Path("build/mutants"))
    parser.add_argument("--wall-seconds", type=int, default=MUTANT_WALL_SECONDS)
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    args = parser.parse_args()
    started = time.monotonic()
    out_root = args.out if args.out.is_absolute() else ROOT / args.out

    try:
        document = read_document()
    except TableError as error:
        print_now(f"mutants: {error}")
        return 1
    rows = document.rows
    if args.rows:
        unknown = set(args.rows) - {row.ident for row in rows}
        if unknown:
            print_now("not in the table: " + " ".join(sorted(unknown)))
            return 1
        rows = [row for row in rows if row.ident in args.rows]
    units = sorted({row.unit for row in rows})
    print_now(f"{len(rows)} mutant rows in {len(units)} units, {args.jobs} at a time")

    # Run every unit's own tests and the rows' tests on an unchanged copy
    base = out_root / "base"
    copy_tree(base)
    own_tests = {unit: unit_tests(base, unit) for unit in units}
    baseline_lines = [f"-f {UNIT_LISTS / unit / 'tests.list'}" for unit in units if own_tests[unit] is not None]
    listed = {name for names in own_tests.values() if names for name in names}
    for row in rows:
        if row.test not in listed:
            fields = test_line(base, row.unit, row.test)
            if fields is not None:
                baseline_lines.append(" ".join(fields))
                listed.add(row.test)
    baseline_list = base / "baseline.list"
    baseline_list.write_text("\n".join(baseline_lines) + "\n")
    print_now(f"Running the unit tests of {len(units)} units on the unchanged design")
    verdicts, completed = run_runner(base, baseline_list, base / "out", args.jobs)
    print_now(f"Unchanged design done after {time.monotonic() - started:.0f} s")
    if not verdicts:
        print_now("The baseline run gave no results:")
        for line in (completed.stdout + completed.stderr).strip().splitlines()[-20:]:
            print_now("  " + line)
        return 1

    joined = {}
    for unit in units:
        names = own_tests[unit]
        if names is None:
            joined[unit] = (False, "no unit tests")
            continue
        failing = [name for name in names if verdicts.get(name, ("none",))[0] != "PASS"]
        joined[unit] = (not failing, f"unit tests not passing: {' '.join(failing)}" if failing else "")
        print_now(f"  {unit:22s} {'joined' if not failing else 'skipped'} "
                  f"({len(names) - len(failing)} of {len(names)} tests pass)")

    # Sort the rows into skipped, undecided and runnable
    outcomes = {}
    runnable = []
    for row in rows:
        is_joined, reason = joined[row.unit]
        if not is_joined:
            outcomes[row.ident] = Outcome("skipped", reason)
        elif verdicts.get(row.test, ("none",))[0] != "PASS":
            outcomes[row.ident] = Outcome("not run", f"{row.test} does not pass on the unchanged design")
        else:
            runnable.append(row)
    for row in rows:
        if row.ident in outcomes:
            print_now(f"{row.ident} {row.unit:22s} {outcomes[row.ident].result:10s} {outcomes[row.ident].detail}")

    # Run the mutants
    cpus = CpuPool(max(1, args.jobs))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_mutant, row, out_root, args.wall_seconds, cpus): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                outcome = future.result()
            except OSError as error:
                outcome = Outcome("not run", f"could not run: {error}")
            if outcome.result == "survived":
                if row.ident in document.proofs:
                    print_now(f"{row.ident} survived its test, running its proof")
                    proved, detail = run_proof(document.proofs[row.ident])
                    outcome = Outcome("equivalent" if proved else "survived", detail, outcome.seconds)
                elif row.ident in document.waivers:
                    outcome = Outcome("waived", "reason in the table", outcome.seconds)
            outcomes[row.ident] = outcome
            detail = f" ({outcome.detail})" if outcome.detail else ""
            print_now(f"{row.ident} {row.unit:22s} {outcome.result:10s} {row.test} {outcome.seconds:.0f} s{detail}")

    # Summarize
    counts = {}
    for outcome in outcomes.values():
        counts[outcome.result] = counts.get(outcome.result, 0) + 1
    print_now()
    print_now(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    survivors = [ident for ident, o in outcomes.items() if o.result == "survived"]
    undecided = [ident for ident, o in outcomes.items() if o.result in UNDECIDED]
    if survivors:
        print_now("Survivors: " + " ".join(sorted(survivors)))
    if undecided:
        print_now("Undecided: " + " ".join(sorted(undecided)))
    print_now(f"Finished in {time.monotonic() - started:.0f} s")
    if args.record:
        record(read_document(), outcomes)
        print_now(f"Recorded the results in {DOCUMENT.relative_to(ROOT)}")
    return 1 if survivors or undecided else 0


if __name__ == "__main__":
    sys.exit(main())
