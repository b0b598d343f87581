#!/usr/bin/env python3
"""Prove a mutant sequentially equivalent to its unit, by a miter of both in SymbiYosys."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

from run import apply_mutant


def job_engines(job):
    """The engine lines of a job file, for the report."""
    engines = []
    section = None
    with open(job) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[engines]" and line:
                engines.append(line)
    return ", ".join(engines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sby", default="sby")
    args = parser.parse_args()

    root = os.path.abspath(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    with open(args.table, newline="") as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == args.id]
    if not rows:
        sys.exit(f"prove.py: no row {args.id} in {args.table}")
    row = rows[0]

    # each unit has its own miter, which names the mutated copy <unit>_mutant
    unit = os.path.splitext(os.path.basename(row["file"]))[0]
    job = os.path.join("mutants", "equiv", unit + ".sby")
    if not os.path.exists(os.path.join(root, job)):
        sys.exit(f"prove.py: no equivalence job for {unit} ({job})")

    # mutated copy
    build = os.path.join(os.path.abspath(args.build), args.id)
    shutil.rmtree(build, ignore_errors=True)
    tree = os.path.join(build, "tree")
    os.makedirs(os.path.dirname(os.path.join(tree, row["file"])))
    shutil.copy2(os.path.join(root, row["file"]), os.path.join(tree, row["file"]))
    if not apply_mutant(tree, row):
        sys.exit(f"prove.py: {args.id}: line gone from {row['file']}")
    with open(os.path.join(tree, row["file"])) as handle:
        text, count = re.subn(rf"^module\s+{unit}\b", f"module {unit}_mutant", handle.read(),
                              flags=re.MULTILINE)
    if count != 1:
        sys.exit(f"prove.py: {row['file']} must hold module {unit} exactly once")
    source = os.path.join(build, unit + "_mutant.sv")
    with open(source, "w") as handle:
        handle.write(text)

    # proof, whose status file is the only pass
    log = os.path.join(build, "sby.log")
    start = time.monotonic()
    with open(log, "w") as handle:
        code = subprocess.run([args.sby, "-f", "--prefix", os.path.join(build, "proof"), job],
                              cwd=root, env=dict(os.environ, MUTANT_SOURCE=source),
                              stdout=handle, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    try:
        with open(os.path.join(build, "proof", "status")) as handle:
            status = handle.read().split()[0]
    except (OSError, IndexError):
        status = "NO RESULT"

    print(f"{args.id}: {status} by {job_engines(os.path.join(root, job))} "
          f"in {seconds:.0f} s (log {log})")
    if status != "PASS" or code != 0:
        with open(log, errors="replace") as handle:
            print("".join(line for line in handle if "summary" in line or "DONE" in line))
        sys.exit(1)


if __name__ == "__main__":
    main()
