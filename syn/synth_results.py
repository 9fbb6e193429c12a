#!/usr/bin/env python3
"""Synthesis results table."""

import argparse
import re
import sys
from pathlib import Path

COLUMNS = ("cells", "registers", "area", "macros", "worst_slack", "failing_endpoints",
           "margin_endpoints", "estimate_slack", "commit")
ROW_START = re.compile(r"^   \* - ``([a-z_0-9]+)``$")
TABLE_HEADER = "   * - Top"


def read_run(folder, macro_shapes):
    """Return the figures of one run, or raise where a report is missing."""
    figures = {}
    for line in (folder / "summary.txt").read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]

    # Count the macros in the cell usage
    macros = 0
    for line in (folder / "cells.txt").read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[2] in macro_shapes:
            macros += int(words[0])
    figures["macros"] = str(macros)

    # Count the endpoints within the margin
    margin = (folder / "margin.txt").read_text().splitlines()
    figures["margin_endpoints"] = str(sum(1 for line in margin if line.startswith("Endpoint ")))

    # Take the commit, and refuse a run of changed sources
    commit_lines = (folder / "commit.txt").read_text().splitlines()
    figures["commit"] = commit_lines[0].strip()
    figures["local_changes"] = len(commit_lines) > 1
    return figures


def cell_text(name, value):
    if name in ("cells", "registers", "macros", "failing_endpoints", "margin_endpoints"):
        return f"{int(value):,}"
    if name == "area":
        return f"{round(float(value)):,}"
    if name == "commit":
        return f"``{value}``"
    return f"{float(value):.1f}"


def row_lines(top, figures):
    lines = [f"   * - ``{top}``"]
    lines += [f"     - {cell_text(name, figures[name])}" for name in COLUMNS]
    return lines


def update_document(path, rows):
    """Replace the rows of the given tops in the results table."""
    lines = path.read_text().splitlines()
    found = set()

    # Find the table whose first column is headed Top
    if TABLE_HEADER not in lines:
        raise SystemExit(f"no results table in {path}")
    index = lines.index(TABLE_HEADER) + 1
    while index < len(lines) and lines[index].startswith(("   * - ", "     - ")):
        match = ROW_START.match(lines[index])
        if match and match.group(1) in rows:
            end = index + 1
            while end < len(lines) and lines[end].startswith("     - "):
                end += 1
            if end - index != len(COLUMNS) + 1:
                raise SystemExit(f"the row of {match.group(1)} in {path} has {end - index - 1} "
                                 f"columns, not {len(COLUMNS)}")
            lines[index:end] = rows[match.group(1)]
            found.add(match.group(1))
        index += 1
    missing = sorted(set(rows) - found)
    if missing:
        raise SystemExit(f"no row in {path} for: {' '.join(missing)}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--macros", required=True, help="macro cell names")
    parser.add_argument("--update", type=Path, help="document whose rows are replaced")
    parser.add_argument("tops", nargs="+")
    arguments = parser.parse_args()

    # Read every run that has a summary
    rows = {}
    for top in arguments.tops:
        folder = arguments.build / top
        if not (folder / "summary.txt").is_file():
            print(f"{top}: no summary in {folder}, left out")
            continue
        try:
            figures = read_run(folder, set(arguments.macros.split()))
        except FileNotFoundError as error:
            raise SystemExit(f"{top}: {error}")
        if figures["local_changes"] and arguments.update:
            raise SystemExit(f"{top}: synthesized with local changes, so it is not entered")
        rows[top] = row_lines(top, figures)
        print(f"{top}: " + ", ".join(f"{name} {figures[name]}" for name in COLUMNS))

    # Print the rows, or enter them in the document
    if not rows:
        raise SystemExit("no run to enter")
    if arguments.update:
        update_document(arguments.update, rows)
        print(f"Updated {len(rows)} rows of {arguments.update}")
    else:
        for lines in rows.values():
            print("\n".join(lines))


if __name__ == "__main__":
    sys.exit(main())
