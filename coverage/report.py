#!/usr/bin/env python3
"""Line, branch and cover point figures per unit from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def points(path):
    """Sum each coverage point over every instance of its module."""
    counts = collections.Counter()
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            key = (os.path.normpath(fields.get("f", "")), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            counts[key] += int(match.group(2))
    return counts


def shipped_files(listing, prefixes):
    with open(listing) as handle:
        names = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    return [name for name in names if name.startswith(prefixes)]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def plan_points(path):
    """Names in the first column of the test plan's cover point table."""
    with open(path) as handle:
        text = handle.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text,
                        re.MULTILINE | re.DOTALL)
    if not section:
        sys.exit(f"report.py: {path} has no Cover points section")
    return re.findall(r"^   \* - ``(\w+)``", section.group(1), re.MULTILINE)


def unmet_points(path):
    reasons = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"report.py: {path}:{number}: a cover point without a reason")
            reasons[fields[0]] = fields[1].strip()
    return reasons


def cover_points(covers, plan, unmet, other_plans):
    failures = []
    reasons = unmet_points(unmet) if unmet else {}
    planned = plan_points(plan) if plan else sorted(covers)
    # the unmet list is shared by the blocks, so another block's entries are skipped
    elsewhere = {name for other in other_plans for name in plan_points(other)}
    reasons = {name: reason for name, reason in reasons.items()
               if name in planned or name not in elsewhere}
    if not planned:
        failures.append("no cover point in the test plan")
    if not covers:
        failures.append("no cover point in the coverage data")
    for name in sorted(set(covers) - set(planned)):
        failures.append(f"cover point {name} is not in the test plan")
    for name in sorted(set(reasons) - set(planned)):
        failures.append(f"unmet cover point {name} is not in the test plan")
    hit = sum(1 for name in planned if covers.get(name, 0) > 0)
    print(f"cover points: {hit} of {len(planned)} hit")
    for name in planned:
        count = covers.get(name)
        if count is None:
            failures.append(f"cover point {name} is in no compiled test")
            print(f"  {name:28s} missing")
        elif count > 0:
            note = "  (listed as unmet)" if name in reasons else ""
            print(f"  {name:28s} {count:9d}{note}")
        elif name in reasons:
            print(f"  {name:28s} {count:9d}  unmet: {reasons[name]}")
        else:
            failures.append(f"cover point {name} never hit")
            print(f"  {name:28s} {count:9d}  never hit")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True, help="file list of the shipped RTL")
    parser.add_argument("--shipped", action="append", metavar="PREFIX",
                        help="path prefix of the measured files in that list")
    parser.add_argument("--unit", action="append", default=[], metavar="NAME=PREFIX[,PREFIX]")
    parser.add_argument("--compiled", nargs="*", default=[],
                        help="Verilator dependency files that list the sources of each model")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--plan", help="test plan whose cover point table names every cover point")
    parser.add_argument("--unmet", help="cover points known to be unmet, each with its reason")
    parser.add_argument("--other-plan", action="append", default=[],
                        help="test plan of another block that shares the unmet list")
    args = parser.parse_args()

    counts = points(args.data)
    files = shipped_files(args.files, tuple(args.shipped or
                                            ("rtl/units/", "rtl/common/", "rtl/btw_top")))
    units = []
    for item in args.unit:
        name, prefixes = item.split("=", 1)
        units.append((name, tuple(prefixes.split(","))))

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    for (name, line, column, kind, comment), count in counts.items():
        if kind in ("line", "branch"):
            lines[name][line] = lines[name].get(line, False) or count > 0
        if kind == "branch":
            branches[name][(line, column, comment)] = count > 0
        if kind not in ("line", "branch", "toggle"):
            covers[comment] = covers.get(comment, 0) + count

    # a shipped file that no test compiled counts as wholly missed
    compiled = set()
    for listing in args.compiled:
        with open(listing) as handle:
            compiled.update(os.path.normpath(word) for word in handle.read().split()
                            if word.endswith(".sv"))
    failures = []
    unmeasured = [name for name in files if name not in lines and name not in compiled]
    for name in unmeasured:
        failures.append(f"{name}: compiled by no test")

    print(f"{'unit':14s} {'lines':>15s} {'branches':>15s}")
    grand = [0, 0, 0, 0]
    for unit, prefixes in units:
        members = [name for name in files if name.startswith(prefixes)]
        if not members:
            continue
        hit_lines = sum(sum(lines[name].values()) for name in members)
        all_lines = sum(len(lines[name]) for name in members)
        hit_branches = sum(sum(branches[name].values()) for name in members)
        all_branches = sum(len(branches[name]) for name in members)
        missing = [name for name in members if name in unmeasured]
        line_rate = percent(hit_lines, all_lines) if not missing else 0.0
        branch_rate = percent(hit_branches, all_branches) if not missing else 0.0
        note = "  (not measured: " + " ".join(missing) + ")" if missing else ""
        print(f"{unit:14s} {line_rate:6.1f}% {hit_lines:4d}/{all_lines:<4d} "
              f"{branch_rate:6.1f}% {hit_branches:4d}/{all_branches:<4d}{note}")
        if line_rate < args.minimum or branch_rate < args.minimum:
            failures.append(f"{unit}: lines {line_rate:.1f}%, branches {branch_rate:.1f}%")
        grand = [a + b for a, b in zip(grand, [hit_lines, all_lines, hit_branches, all_branches])]

    print(f"{'all measured':14s} {percent(grand[0], grand[1]):6.1f}% {grand[0]:4d}/{grand[1]:<4d} "
          f"{percent(grand[2], grand[3]):6.1f}% {grand[2]:4d}/{grand[3]:<4d}")

    unassigned = [name for name in files if not any(name.startswith(p) for _, ps in units for p in ps)]
    for name in unassigned:
        failures.append(f"{name}: belongs to no unit of the report")

    # missed lines and branches, for the test writers
    for name in files:
        missed = sorted(line for line, hit in lines[name].items() if not hit)
        arms = sorted(f"{line}:{comment}" for (line, _, comment), hit in branches[name].items()
                      if not hit)
        if missed or arms:
            print(f"missed in {name}: lines {' '.join(map(str, missed)) or '-'}; "
                  f"branches {' '.join(arms) or '-'}")

    failures += cover_points(covers, args.plan, args.unmet, args.other_plan)

    if failures:
        print("coverage below target:\n  " + "\n  ".join(failures))
        sys.exit(1)


if __name__ == "__main__":
    main()
