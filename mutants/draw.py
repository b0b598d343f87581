#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, adding rows only."""

import argparse
import csv
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

FIELDS = ["id", "file", "line", "old", "new", "test", "status"]
DROPPED = {"no-build", "gone"}

CONTROL = re.compile(
    r"\b(if|case|state|valid|ready)\b|_valid\b|_ready\b|\bgrant|_req\b|_ok\b|\bfull\b|\bempty\b"
    r"|\bpush\b|\bpop\b|\bbusy\b|\bpending\b|\bfailed\b|\bdue\b|\bclearing\b|\binit_busy\b")
SKIP = re.compile(
    r"^\s*(module|endmodule|import|input|output|inout|parameter|localparam|typedef|function"
    r"|endfunction|for|while|end|begin|else\s*begin|\$error|\$display|//|`)")
# the reset branch is left alone, since every test fails without it
RESET = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\.\[\]:+\-\s']+?\s*(?:<=|=)\s*)(.+);(\s*)$")


def swap_constant(text):
    match = re.search(r"1'b[01]|'[01]\b", text)
    if not match:
        return None
    token = match.group(0)
    flipped = token[:-1] + ("1" if token[-1] == "0" else "0")
    return text[:match.start()] + flipped + text[match.end():]


def invert_if(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end():position]
                return text[:match.end()] + "!(" + inner + ")" + text[position:]
    return None


def stuck_at(text):
    if "<=" in text and re.search(r"\bif\b|\?", text.split("<=", 1)[0]):
        return None
    match = ASSIGNMENT.match(text)
    if not match or "==" in match.group(1) or "!=" in match.group(1):
        return None
    zero = re.fullmatch(r"'0|\d*'[bdh]0+|0", match.group(2).strip())
    value = "'1" if zero else "'0"
    return match.group(1) + value + ";" + match.group(3)


def replace_first(pattern, replacement):
    def apply(text):
        mutated, count = re.subn(pattern, replacement, text, count=1)
        return mutated if count else None
    return apply


# fixed operator list, in the order the choice indexes it
OPERATORS = [
    ("eq-to-ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne-to-eq", replace_first(r"!=(?!=)", "==")),
    ("and-to-or", replace_first(r"&&", "||")),
    ("or-to-and", replace_first(r"\|\|", "&&")),
    ("inc-to-zero", replace_first(r"\+\s*1'b1\b|\+\s*1\b(?!')", "+ 1'b0")),
    ("sub-to-add", replace_first(r"(?<=\w|\)|\]) - (?=[\w($'])", " + ")),
    ("add-to-sub", replace_first(r"(?<=\w|\)|\]) \+ (?=[\w($'])", " - ")),
    ("invert-if", invert_if),
    ("drop-not", replace_first(r"!(?!=)", "")),
    ("swap-constant", swap_constant),
    ("stuck-at", stuck_at),
]


def code_lines(path):
    """Yield (number, text) for lines outside block comments, comments removed."""
    in_block = False
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if in_block:
                if "*/" in text:
                    in_block = False
                continue
            if "/*" in text and "*/" not in text:
                in_block = True
                continue
            code = re.sub(r"//.*", "", text)
            if code.strip():
                yield number, text, code


def candidates(paths):
    control, datapath = [], []
    for path in paths:
        for number, text, code in code_lines(path):
            if SKIP.match(code) or RESET.search(code) or '"' in code:
                continue
            faults = []
            for name, operator in OPERATORS:
                mutated = operator(code)
                if mutated is not None and mutated != code:
                    faults.append((name, text.replace(code.rstrip(), mutated.rstrip(), 1)))
            if not faults:
                continue
            key = f"{path}:{number}"
            (control if CONTROL.search(code) else datapath).append((key, text, faults))
    return control, datapath


def shuffled(keys, seed, label):
    """Order keys with shuf, reading its randomness from a stream fixed by the seed."""
    stream = bytearray()
    counter = 0
    while len(stream) < 1 << 20:
        stream += hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest()
        counter += 1
    with tempfile.TemporaryDirectory() as folder:
        listing = os.path.join(folder, "lines")
        source = os.path.join(folder, "random")
        with open(listing, "w") as handle:
            handle.write("".join(key + "\n" for key in keys))
        with open(source, "wb") as handle:
            handle.write(stream)
        result = subprocess.run(["shuf", f"--random-source={source}", listing],
                                check=True, capture_output=True, text=True)
    return result.stdout.split()


def test_for(path, mapping):
    for prefix, target in mapping:
        if path.startswith(prefix):
            return target
    sys.exit(f"draw.py: no test target given for {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--test", action="append", default=[], metavar="PREFIX=TARGET",
                        help="test target for files whose path starts with PREFIX")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    mapping = [tuple(item.split("=", 1)) for item in args.test]
    rows = []
    if os.path.exists(args.table):
        with open(args.table, newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    # a draw counts only its own files' rows, so each unit keeps its own share
    live = [row for row in rows if row["status"] not in DROPPED and row["file"] in args.files]
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    # Rows already drawn stay, and new ones come from further down the same
    # shuffled lists, so a later draw never moves an earlier row.
    control, datapath = candidates(sorted(args.files))
    # drawn rows are classed by their own text, since their lines may have moved
    live_control = sum(1 for row in live if CONTROL.search(re.sub(r"//.*", "", row["old"])))
    control_count = (args.count + 1) // 2
    shares = [("control", control, control_count - live_control),
              ("datapath", datapath, args.count - control_count - (len(live) - live_control))]
    for label, pool, share in shares:
        by_key = {key: (text, faults) for key, text, faults in pool}
        for key in shuffled(sorted(by_key), args.seed, label):
            if share <= 0:
                break
            if key in taken:
                continue
            text, faults = by_key[key]
            path, number = key.rsplit(":", 1)
            name, mutated = random.Random(f"{args.seed}:{key}").choice(faults)
            rows.append({
                "id": f"M{next_id:02d}",
                "file": path,
                "line": number,
                "old": text.strip(),
                "new": mutated.strip(),
                "test": test_for(path, mapping),
                "status": "drawn",
            })
            taken.add(key)
            next_id += 1
            share -= 1

    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
