#!/usr/bin/env python3
"""Check the layout reports of every unit and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = (
    [f"{kind}_{corner}" for corner in CORNERS
     for kind in ("setup_worst", "hold_worst", "setup_total", "hold_total")]
    + ["signal_nets", "unrouted_nets", "cells", "macros", "area", "die_area"]
)
NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")


def read_figures(path, problems):
    figures = {}
    if not path.is_file():
        problems.append(f"missing report {path}")
        return figures
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in FIGURES or not NUMBER.match(words[1]):
            problems.append(f"unparsed line {number} of {path}: {line!r}")
            continue
        figures[words[0]] = float(words[1])
    for name in FIGURES:
        if name not in figures:
            problems.append(f"no {name} in {path}")
    return figures


def read_drc(flow, unit, problems):
    """Count the router's violations in its report and its metrics."""
    report = flow / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    metrics = flow / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    if not report.is_file():
        problems.append(f"missing report {report}")
        return None
    in_report = sum(1 for line in report.read_text().splitlines()
                    if line.startswith("violation type"))
    leftover = [line for line in report.read_text().splitlines()
                if line.strip() and not line.startswith(("violation type", "\t", " "))]
    for line in leftover[:5]:
        problems.append(f"unparsed line of {report}: {line!r}")
    if not metrics.is_file():
        problems.append(f"missing report {metrics}")
        return None
    try:
        counted = json.loads(metrics.read_text())["detailedroute__route__drc_errors"]
    except (ValueError, KeyError) as error:
        problems.append(f"no violation count in {metrics}: {error}")
        return None
    return max(in_report, int(counted))


def read_synthesis(path, problems):
    """Return the cell count of the netlist that was laid out."""
    if not path.is_file():
        problems.append(f"missing report {path}")
        return None
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "cells" and words[1].isdigit():
            return int(words[1])
    problems.append(f"no cell count in {path}")
    return None


def read_equivalence(path, problems):
    if not path.is_file():
        problems.append(f"missing report {path}")
        return None
    lines = path.read_text().splitlines()
    match = re.match(r"^equivalence (\w+) exit (\d+)$", lines[0]) if len(lines) == 1 else None
    if not match:
        problems.append(f"unparsed equivalence result {path}: {lines!r}")
        return None
    return match.group(1) if match.group(2) == "0" else f"{match.group(1)} ({match.group(2)})"


def read_commit(path, problems):
    """Return the commit of the unit's sources, marked if they had local changes."""
    if not path.is_file():
        problems.append(f"missing report {path}")
        return None
    lines = path.read_text().splitlines()
    match = re.match(r"^commit ([0-9a-f]{7,40})$", lines[0]) if lines else None
    if not match:
        problems.append(f"unparsed commit record {path}: {lines[:1]!r}")
        return None
    changed = [line for line in lines[1:] if line.startswith("local change ")]
    for line in lines[1:]:
        if not line.startswith("local change "):
            problems.append(f"unparsed line of {path}: {line!r}")
    if changed:
        problems.append(f"sources laid out with local changes: {', '.join(changed)}")
    return match.group(1) + ("+" if changed else "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--full", default="")
    parser.add_argument("--small", default="")
    parser.add_argument("--cell-limit", type=int, default=100000)
    parser.add_argument("--out", type=Path)
    arguments = parser.parse_args()

    units = [(unit, "full") for unit in arguments.full.split()]
    units += [(unit, "reduced") for unit in arguments.small.split()]
    if not units:
        print("FAIL pnr: no unit to check")
        return 1

    rows = []
    failed = []
    for unit, size in units:
        problems = []
        base = arguments.build / unit
        flow = base / "flow"
        figures = read_figures(flow / "reports" / "asap7" / unit / "base" / "layout_figures.txt",
                               problems)
        drc = read_drc(flow, unit, problems)
        equivalence = read_equivalence(base / "eq" / "result.txt", problems)
        synthesized = read_synthesis(base / "syn" / "summary.txt", problems)
        commit = read_commit(base / "rtl_commit.txt", problems)

        # A unit laid out at full size must be within the cell limit
        if size == "full" and synthesized is not None and synthesized > arguments.cell_limit:
            problems.append(f"{synthesized} cells after synthesis, past the limit of "
                            f"{arguments.cell_limit} for a full-size layout")

        # Criteria
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                value = figures.get(f"{kind}_worst_{corner}")
                if value is not None and value < 0:
                    problems.append(f"negative {kind} slack at {corner}: {value} ps")
        if figures.get("unrouted_nets", 0) > 0:
            problems.append(f"{int(figures['unrouted_nets'])} nets not routed")
        if drc:
            problems.append(f"{drc} router DRC violations")
        if equivalence is not None and equivalence != "equivalent":
            problems.append(f"equivalence check: {equivalence}")

        def show(name, form="{:.1f}"):
            return form.format(figures[name]) if name in figures else "-"

        rows.append([unit, size, commit or "-", "-" if synthesized is None else str(synthesized),
                     show("cells", "{:.0f}"), show("area"),
                     show("setup_worst_WC"), show("hold_worst_WC"),
                     show("setup_worst_BC"), show("hold_worst_BC"),
                     "-" if drc is None else str(drc),
                     show("unrouted_nets", "{:.0f}"),
                     equivalence or "-"])
        for problem in problems:
            print(f"{unit}: {problem}")
        if problems:
            failed.append(unit)

    header = ["unit", "size", "rtl", "synthesized", "cells", "area", "WNS_WC", "WHS_WC", "WNS_BC", "WHS_BC",
              "DRC", "unrouted", "equivalence"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    table = [" ".join(str(cell).rjust(width) for cell, width in zip(row, widths))
             for row in [header] + rows]
    print("\n".join(table))
    if arguments.out:
        arguments.out.write_text("\n".join(table) + "\n")
    if failed:
        print(f"FAIL pnr: {' '.join(failed)}")
        return 1
    print(f"PASS pnr: {len(units)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
