#!/usr/bin/env python3
"""Run every row of the mutant table against its test, each in a copy of the tree."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

FIELDS = ["id", "file", "line", "old", "new", "test", "status"]
MAX_WAIVED = 2

# Verilator's own errors, the simulator's compile errors, and C++ or make
# failures while compiling the model
BUILD_ERROR = re.compile(
    r"%Error: Exiting due to|^%Error: [^:\n]+:\d+:\d+:|^\S+\.(cpp|h):\d+:\d+: error:"
    r"|^[^\s:]+\.(sv|svh|v):\d+: error:"
    r"|make\[\d+\]: \*\*\* \[[^\]\n]*\.(o|a)\]", re.MULTILINE)


def project_files(root):
    listing = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=root,
                             capture_output=True, text=True)
    if listing.returncode == 0:
        return [name for name in listing.stdout.splitlines() if os.path.isfile(
            os.path.join(root, name))]
    files = []
    for folder, subfolders, names in os.walk(root):
        subfolders[:] = [name for name in subfolders if name not in (".git", "build")]
        files += [os.path.relpath(os.path.join(folder, name), root) for name in names]
    return files


def copy_tree(root, files, target):
    shutil.rmtree(target, ignore_errors=True)
    for name in files:
        destination = os.path.join(target, name)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        shutil.copy2(os.path.join(root, name), destination)


def apply_mutant(tree, row):
    """Replace the row's line in the copy, following it if it moved; False if gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.readlines()
    wanted = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - wanted))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def wrapper_folder(build):
    """A verilator on PATH that keeps lint warnings from stopping a mutant's build."""
    folder = os.path.join(build, "bin")
    os.makedirs(folder, exist_ok=True)
    real = shutil.which("verilator")
    if real is None:
        sys.exit("run.py: verilator not found")
    script = os.path.join(folder, "verilator")
    with open(script, "w") as handle:
        handle.write("#!/bin/sh\n")
        # Unoptimized C++ in one file builds fastest, and these tests are short.
        # Functions stay split, because one huge function takes the compiler
        # ten times as long.
        handle.write(f'exec "{real}" "$@" -Wno-fatal --output-split 0 --output-split-cfuncs 4000 '
                     '-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"\n')
    os.chmod(script, 0o755)
    return folder


ACTIVE = set()


def stop_all(code):
    for process in list(ACTIVE):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.stdout.flush()
    os._exit(code)


def on_signal(signum, frame):
    stop_all(128 + signum)


def run_test(tree, build, target, timeout, path, recache=False, variables=(),
             log_name="test.log"):
    environment = dict(os.environ, PATH=path + os.pathsep + os.environ["PATH"])
    if recache:
        environment["CCACHE_RECACHE"] = "1"
    os.makedirs(build, exist_ok=True)
    log = os.path.join(build, log_name)
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(["make", "-C", tree, f"BUILD={build}", *variables, target],
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        ACTIVE.add(process)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
        ACTIVE.discard(process)
    with open(log, errors="replace") as handle:
        output = handle.read()
    return code, output, time.monotonic() - start


def outcome(code, output):
    if code is None:
        return "timeout"
    if code == 0:
        return "survived"
    if BUILD_ERROR.search(output):
        return "no-build"
    return "killed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--update", action="store_true",
                        help="write each outcome into the status column")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, on_signal)
    signal.signal(signal.SIGINT, on_signal)

    root = os.path.abspath(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build = os.path.abspath(args.build)
    with open(args.table, newline="") as handle:
        rows = list(csv.DictReader(handle))
    # rows that did not build or whose line is gone stay as a record and are not run
    selected = [row for row in rows if row["status"] not in ("no-build", "gone")
                and (not args.ids or row["id"] in args.ids)]
    files = project_files(root)
    path = wrapper_folder(build)

    # Unmutated run of each test, which must pass and sets the time-out. It
    # compiles every object again rather than take the unit tests' objects
    # from the compiler cache, so that the time-out allows for a whole build.
    def baseline(target):
        tree = os.path.join(build, "baseline", target, "tree")
        copy_tree(root, files, tree)
        return run_test(tree, os.path.join(build, "baseline", target, "build"), target, None, path,
                        recache=True)

    def judge(row, limit):
        folder = os.path.join(build, row["id"])
        tree = os.path.join(folder, "tree")
        copy_tree(root, files, tree)
        if not apply_mutant(tree, row):
            return "gone", 0.0
        code, output, seconds = run_test(tree, os.path.join(folder, "build"), row["test"], limit,
                                         path)
        result = outcome(code, output)
        if result == "killed":
            shutil.rmtree(tree, ignore_errors=True)

        # a survivor recorded as equivalent must be proved so again, on the
        # unmutated tree, or it fails
        if result == "survived" and row["status"].startswith("equivalent"):
            code, output, proof_seconds = run_test(root, os.path.join(folder, "build"),
                                                   "mutant-equiv", None, path,
                                                   variables=[f"MUTANT={row['id']}"],
                                                   log_name="equiv.log")
            result = "proved" if code == 0 else "unproved"
            seconds += proof_seconds
        return result, seconds

    # A test's rows start as soon as its own baseline passes, and the rows of
    # the slowest tests go first, so that no long row is left for the end.
    rows_of = {}
    for row in selected:
        rows_of.setdefault(row["test"], []).append(row)
    targets = sorted(rows_of, key=lambda target: -len(rows_of[target]))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        waiting = {pool.submit(baseline, target): ("baseline", target) for target in targets}
        ready = []
        while waiting:
            done, _ = concurrent.futures.wait(waiting,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = waiting.pop(future)
                if kind == "baseline":
                    code, output, seconds = future.result()
                    print(f"baseline {item}: {'passed' if code == 0 else 'FAILED'} in "
                          f"{seconds:.0f} s", flush=True)
                    if code != 0:
                        print(output[-3000:])
                        print(f"run.py: {item} fails without a mutant, so no mutant can be "
                              "judged", file=sys.stderr, flush=True)
                        stop_all(1)
                    ready += [(seconds, row, 3 * seconds + 120) for row in rows_of[item]]
                else:
                    result, seconds = future.result()
                    results[item["id"]] = result
                    print(f"{item['id']} {result:9s} {seconds:5.0f} s  {item['file']}:"
                          f"{item['line']}  {item['old']}  ->  {item['new']}", flush=True)
            # the pool runs its queue in order, so only as many rows as there
            # are free workers are handed to it, the slowest test's first
            ready.sort(key=lambda entry: -entry[0])
            while ready and len(waiting) < args.jobs:
                _, row, limit = ready.pop(0)
                waiting[pool.submit(judge, row, limit)] = ("row", row)

    with open(os.path.join(build, "results.csv"), "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "result"])
        writer.writerows(sorted(results.items()))

    waived = [row for row in rows if row["status"].startswith("waived")]
    failures = []
    for row in selected:
        result = results[row["id"]]
        if result in ("killed", "proved"):
            continue
        if result == "survived" and row["status"].startswith("waived"):
            continue
        failures.append(f"{row['id']} {result}")

    if args.update:
        for row in selected:
            result = results[row["id"]]
            if not (result == "survived" and row["status"].startswith("waived")
                    or result == "proved"):
                row["status"] = result
        with open(args.table, "w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
            writer.writeheader()
            writer.writerows(rows)

    killed = sum(1 for result in results.values() if result == "killed")
    proved = sum(1 for result in results.values() if result == "proved")
    print(f"mutants: {killed} of {len(results)} killed, {proved} proved equivalent, "
          f"{len(waived)} waived")
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    if failures:
        print("not killed: " + ", ".join(failures))
        sys.exit(1)


if __name__ == "__main__":
    main()
