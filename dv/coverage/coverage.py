#!/usr/bin/env python3
# Coverage report

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
POINT_PATTERN = re.compile(r"^C '(.*)' (\d+)\s*$")
PLAN_POINT_PATTERN = re.compile(r"``([A-Za-z_][A-Za-z0-9_]*)\.([A-Za-z_][A-Za-z0-9_]*_C)``")
EXCLUSION_PATTERN = re.compile(r"^(\S+)\s*\|\s*(\d+)(?:-(\d+))?\s*\|\s*(.+?)\s*\|\s*(.+)$")


class ReportError(Exception):
    pass


def print_now(text=""):
    print(text, flush=True)


def read_points(path):
    """Read a Verilator coverage file into a list of (fields, count)."""
    points = []
    for number, raw in enumerate(path.read_text(encoding="latin-1").splitlines(), start=1):
        if not raw.startswith("C "):
            continue
        match = POINT_PATTERN.match(raw)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            key, _, value = part.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """Read the exclusion list and check that each range still starts at its text."""
    exclusions = []
    problems = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION_PATTERN.match(text)
        if not match:
            problems.append(f"{path.name}:{number}: expected <file> | <first>[-<last>] | <text of the first line> | <reason>")
            continue
        file_name, first, last, anchor, reason = match.groups()
        first = int(first)
        last = int(last) if last else first
        source = ROOT / file_name
        if not source.is_file():
            problems.append(f"{path.name}:{number}: {file_name} not found")
            continue
        lines = source.read_text().splitlines()
        if first > len(lines) or anchor not in lines[first - 1]:
            problems.append(f"{path.name}:{number}: line {first} of {file_name} no longer holds '{anchor}'")
            continue
        if len(reason.split()) < 3:
            problems.append(f"{path.name}:{number}: the reason is missing")
            continue
        exclusions.append((file_name, first, last, reason))
    if problems:
        raise ReportError("\n".join(problems))
    return exclusions


def unit_of(file_name):
    parts = Path(file_name).parts
    if len(parts) >= 3 and parts[1] == "units":
        return parts[2]
    return parts[1] if len(parts) >= 2 else file_name


def statement_lines(fields):
    """Expand the statement list of a point, such as '12-14,17'."""
    lines = set()
    for piece in fields.get("S", "").split(","):
        piece = piece.strip()
        if not piece:
            continue
        first, _, last = piece.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last if last.isdigit() else first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage of the test runs and check it.")
    parser.add_argument("--data", type=Path, default=Path("build/coverage"), help="folder of the runs' .dat files")
    parser.add_argument("--exclusions", type=Path, default=Path("dv/coverage/exclusions.txt"))
    parser.add_argument("--plan", type=Path, default=Path("doc/test_plan.rst"))
    parser.add_argument("--goal", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--rtl", default="rtl/", help="sources that are measured")
    parser.add_argument("--known-issues", type=Path, default=Path("doc/known_issues.rst"),
                        help="list whose cover-missed lines name points known to be missed")
    args = parser.parse_args()

    data_dir = args.data if args.data.is_absolute() else ROOT / args.data
    runs = sorted(data_dir.glob("*.dat"))
    runs = [run for run in runs if run.name != "merged.dat"]
    if not runs:
        print_now(f"FAIL coverage: no coverage data in {args.data}")
        return 1

    # Merge the runs with the Verilator tool, and keep an annotated copy of the sources
    merged = data_dir / "merged.dat"
    print_now(f"Merging {len(runs)} coverage files")
    command = ["verilator_coverage", "--write", str(merged)] + [str(run) for run in runs]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print_now(f"FAIL coverage: verilator_coverage exited {result.returncode}: {result.stderr.strip()}")
        return 1
    annotate = subprocess.run(
        ["verilator_coverage", "--annotate", str(data_dir / "annotated"), str(merged)],
        cwd=ROOT, capture_output=True, text=True)
    if annotate.returncode != 0:
        print_now(f"FAIL coverage: annotation exited {annotate.returncode}: {annotate.stderr.strip()}")
        return 1

    try:
        points = read_points(merged)
        exclusions = read_exclusions(ROOT / args.exclusions)
    except (ReportError, OSError) as error:
        print_now(f"FAIL coverage: {error}")
        return 1

    def excluded(file_name, line):
        for excluded_file, first, last, _ in exclusions:
            if excluded_file == file_name and first <= line <= last:
                return True
        return False

    # Sum every point over the instances that share its source location
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    user_hits = defaultdict(int)
    used_exclusions = set()
    for fields, count in points:
        file_name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            module = fields.get("page", "").split("/", 1)[-1]
            label = fields.get("o", "") if kind == "user" else fields.get("h", "")
            user_hits[(module, label)] += count
            continue
        if not file_name.startswith(args.rtl) or kind not in ("line", "branch"):
            continue
        where = int(fields.get("l", "0"))
        for line in statement_lines(fields):
            if excluded(file_name, line):
                used_exclusions.add((file_name, line))
            else:
                line_hits[(file_name, line)] += count
        if kind == "branch" or fields.get("o") not in ("block", None):
            key = (file_name, where, fields.get("n", ""), fields.get("o", ""))
            if excluded(file_name, where):
                used_exclusions.add((file_name, where))
            else:
                branch_hits[key] += count

    failed = False

    # Every source with procedural logic must have been measured. Verilator
    # counts no line of a continuous assignment, so a file of assignments and
    # instances alone, such as the top level, has no points of its own.
    measured = {f for f, _ in line_hits} | {k[0] for k in branch_hits} | {f for f, _ in used_exclusions}
    sources = sorted(str(p.relative_to(ROOT)) for p in (ROOT / args.rtl).rglob("*.sv"))
    for source in sources:
        text = (ROOT / source).read_text()
        holds_logic = re.search(r"\b(always_ff|always_comb|always_latch|always)\b", text) is not None
        if holds_logic and source not in measured:
            print_now(f"FAIL coverage: {source} has logic but no coverage data, so no test runs it")
            failed = True

    # Report each unit and the whole block
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, _), count in line_hits.items():
        figures = units[unit_of(file_name)]
        figures[0] += 1
        figures[1] += count > 0
    for key, count in branch_hits.items():
        figures = units[unit_of(key[0])]
        figures[2] += 1
        figures[3] += count > 0
    totals = [sum(f[i] for f in units.values()) for i in range(4)]

    print_now()
    print_now(f"{'Unit':<22} {'Lines':>16} {'Branches':>16}")
    for unit in sorted(units) + ["all of " + args.rtl.rstrip("/")]:
        lines, lines_hit, branches, branches_hit = units[unit] if unit in units else totals
        line_share = percent(lines_hit, lines)
        branch_share = percent(branches_hit, branches)
        short = (line_share < args.goal) or (branch_share < args.goal)
        failed |= short
        print_now(f"{unit:<22} {lines_hit:>5}/{lines:<5} {line_share:5.1f}% "
                  f"{branches_hit:>5}/{branches:<5} {branch_share:5.1f}%"
                  + ("  below the goal" if short else ""))
    print_now(f"Goal: {args.goal:.0f}% of the lines and of the branches of each unit and of the block")
    print_now(f"{len(exclusions)} exclusions in {args.exclusions}, covering {len(used_exclusions)} measured lines or branches")

    # List the missed lines and branches, for the annotated sources in the data folder
    missed = defaultdict(list)
    for (file_name, line), count in line_hits.items():
        if count == 0:
            missed[file_name].append(line)
    with open(data_dir / "missed.txt", "w") as handle:
        for file_name in sorted(missed):
            handle.write(f"{file_name}: lines {', '.join(str(n) for n in sorted(missed[file_name]))}\n")
        for key, count in sorted(branch_hits.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} branch {key[3]} not taken\n")
    print_now(f"Missed lines and branches: {(data_dir / 'missed.txt').relative_to(ROOT)}")

    # Check the cover points of the test plan
    plan_path = ROOT / args.plan
    if not plan_path.is_file():
        print_now(f"FAIL coverage: test plan {args.plan} not found")
        return 1
    planned = []
    for match in PLAN_POINT_PATTERN.finditer(plan_path.read_text()):
        if match.group(0) not in planned:
            planned.append(match.group(0))
    if not planned:
        print_now(f"FAIL coverage: no cover points named in {args.plan}")
        return 1
    # Points that the known issues list as missed, each with its reason there
    known_path = ROOT / args.known_issues
    if not known_path.is_file():
        print_now(f"FAIL coverage: known issues {args.known_issues} not found")
        return 1
    known_missed = set(re.findall(r"^\.\. cover-missed: (\S+)\s*$", known_path.read_text(), re.M))
    for name in sorted(known_missed):
        if f"``{name}``" not in planned:
            print_now(f"  UNKNOWN {name}: listed as missed in {args.known_issues} but not in the plan")
            failed = True

    print_now()
    print_now(f"Cover points of {args.plan}:")
    missed_points = 0
    listed_points = 0
    for name in planned:
        module, label = name.strip("`").split(".", 1)
        if (module, label) not in user_hits:
            print_now(f"  MISSING {module}.{label}: no such cover point was built")
            missed_points += 1
        elif user_hits[(module, label)] == 0 and f"{module}.{label}" in known_missed:
            print_now(f"  XMISSED {module}.{label} (listed in {args.known_issues})")
            listed_points += 1
        elif user_hits[(module, label)] == 0:
            print_now(f"  MISSED  {module}.{label}")
            missed_points += 1
        elif f"{module}.{label}" in known_missed:
            print_now(f"  XHIT    {module}.{label} ({user_hits[(module, label)]} times, listed as missed: "
                      f"take it off the list)")
        else:
            print_now(f"  HIT     {module}.{label} ({user_hits[(module, label)]} times)")
    unplanned = sorted(f"{m}.{l}" for (m, l) in user_hits if f"``{m}.{l}``" not in planned)
    if unplanned:
        print_now(f"{len(unplanned)} cover points are not in the plan: {', '.join(unplanned)}")
    print_now(f"{len(planned) - missed_points - listed_points} of {len(planned)} planned cover points hit, "
              f"{listed_points} missed as listed in the known issues")
    failed |= missed_points != 0

    print_now()
    print_now("FAIL coverage" if failed else "PASS coverage")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
