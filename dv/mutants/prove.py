#!/usr/bin/env python3
# Equivalence proof of a mutant row

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

from table import ROOT, TableError, read_document

PACKAGE = "rtl/pkg/trm_pkg.sv"
PASS_LINE = "Successfully proved designs equivalent"


def expand(file_list, sources, include_dirs):
    """Read a file list, relative to the repository root, into sources and include folders."""
    for raw in (ROOT / file_list).read_text().splitlines():
        text = raw.split("//", 1)[0].strip()
        if not text:
            continue
        if text.startswith("-f "):
            expand(text[3:].strip(), sources, include_dirs)
        elif text.startswith("+incdir+"):
            include_dirs.append(text[len("+incdir+"):])
        elif text.endswith(".sv") or text.endswith(".v"):
            sources.append(text)
        else:
            raise ValueError(f"{file_list}: cannot read '{text}'")


def read_script(top, files, include_dirs):
    includes = " ".join(f"-I {folder}" for folder in include_dirs)
    return "\n".join([
        "plugin -i slang",
        f"read_slang -DSYNTHESIS {includes} {' '.join(str(f) for f in files)} --top {top}",
        f"prep -flatten -top {top}",
        "async2sync",
        "opt -full",
        "opt_clean -purge",
    ])


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant row equivalent to the design with eqy.")
    parser.add_argument("row", help="row ID")
    parser.add_argument("--top", required=True, help="module whose ports are compared")
    parser.add_argument("--out", type=Path, default=Path("build/mutants/proofs"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    try:
        rows = {row.ident: row for row in read_document().rows}
    except TableError as error:
        print(f"prove: {error}")
        return 1
    if args.row not in rows:
        print(f"prove: {args.row} is not in the table")
        return 1
    row = rows[args.row]
    work = (args.out if args.out.is_absolute() else ROOT / args.out) / row.ident
    if work.exists():
        shutil.rmtree(work)
    (work / "gate").mkdir(parents=True)

    # Collect the unit's sources
    sources = [PACKAGE]
    include_dirs = []
    expand("rtl/common/common.f", sources, include_dirs)
    expand(f"rtl/units/{row.unit}/{row.unit}.f", sources, include_dirs)
    if row.file not in sources:
        print(f"prove: {row.file} is not in the file list of {row.unit}")
        return 1

    # Write the mutated file beside the gate's other sources
    lines = (ROOT / row.file).read_text().splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines) if line.strip() == row.old]
    if len(matches) != 1:
        print(f"prove: the old text of {row.ident} is not found once in {row.file}")
        return 1
    index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row.new + "\n"
    gate_file = work / "gate" / Path(row.file).name
    gate_file.write_text("".join(lines))
    gold_files = [ROOT / source for source in sources]
    gate_files = [gate_file if source == row.file else ROOT / source for source in sources]
    include_paths = [ROOT / folder for folder in include_dirs]

    # Compare every output of the top module
    config = work / f"{row.ident}.eqy"
    config.write_text("\n".join([
        "[gold]",
        read_script(args.top, gold_files, include_paths),
        "",
        "[gate]",
        read_script(args.top, gate_files, include_paths),
        "",
        "[strategy sat]",
        "use sat",
        "depth 5",
        "",
        "[strategy pdr]",
        "use sby",
        "engine abc pdr",
        "",
    ]))
    print(f"Proving {row.ident} ({row.file}:{row.line}) equivalent at the ports of {args.top}")
    completed = subprocess.run(
        ["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "run"), str(config)],
        cwd=work,
        capture_output=True,
        text=True,
    )
    log = completed.stdout + completed.stderr
    (work / "eqy.log").write_text(log)
    for line in log.splitlines()[-5:]:
        print("  " + line)
    if completed.returncode != 0 or PASS_LINE not in log:
        print(f"FAIL {row.ident} not proved equivalent (status {completed.returncode}, see {work / 'eqy.log'})")
        return 1
    print(f"PASS {row.ident} proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
