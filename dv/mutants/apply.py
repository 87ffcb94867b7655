#!/usr/bin/env python3
"""Plant each mutant of the table in its own copy of the tree and run its test there."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "build", "mutants")
MAX_WAIVED = 2


def say(line):
    sys.stdout.write(line + "\n")
    sys.stdout.flush()


def read_table(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    columns = lines[0].split("\t")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(columns):
            sys.exit(f"mutants: table row {number} has {len(fields)} fields, expected {len(columns)}")
        rows.append(dict(zip(columns, fields)))
    return rows


def test_names(path):
    with open(path) as handle:
        return {line.split("#", 1)[0].split()[0] for line in handle
                if line.split("#", 1)[0].strip()}


def plant(row, copy):
    """Copy the tree and replace the old line nearest to the recorded one."""
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for name in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, name), os.path.join(copy, name))
    shutil.copy(os.path.join(ROOT, "Makefile"), copy)

    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda found: (abs(found - recorded), found))
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    # Add the unit lists when the test is not in the merged list yet
    tests_list = os.path.join(copy, "dv", "tests.list")
    if row["test"] not in test_names(tests_list):
        known = test_names(tests_list)
        with open(tests_list, "a") as out:
            for unit_list in sorted(glob.glob(os.path.join(copy, "dv", "unit", "tests_*.list"))):
                with open(unit_list) as handle:
                    for line in handle:
                        fields = line.split("#", 1)[0].split()
                        if fields and fields[0] not in known:
                            out.write(line if line.endswith("\n") else line + "\n")
                            known.add(fields[0])
    return True


def judge(test, output):
    """Sort one run into killed, survived, not built, timed out or error."""
    if re.search(r"^build: .* FAILED", output, re.M) or f"FAILED {test}: build failed" in output:
        return "not built"
    failed = re.search(rf"^FAILED {re.escape(test)}\b.*$", output, re.M)
    if failed and "timeout after" in failed.group(0):
        return "timed out"
    if failed:
        return "killed"
    if re.search(rf"^passed {re.escape(test)}\b", output, re.M):
        return "survived"
    return "error"


def run_one(row, timeout):
    copy = os.path.join(OUT, row["id"])
    start = time.time()
    if not plant(row, copy):
        return "line gone", 0.0
    log_path = os.path.join(copy, "mutant.log")
    command = [sys.executable, "dv/run_tests.py", "-j", "1", row["test"]]
    try:
        result = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout)
        output = result.stdout.decode(errors="replace")
        outcome = judge(row["test"], output)
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        outcome = "timed out"
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n" + output)
    return outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--units", default="", help="space-separated units (default: all)")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    args = parser.parse_args()

    rows = read_table(args.table)
    wanted = set(args.units.split())
    rows = [row for row in rows if not wanted or row["unit"] in wanted]
    if not rows:
        say("mutants: no rows selected")
        say("0 passed, 1 failed")
        return 1
    waived = [row["id"] for row in read_table(args.table) if row["status"].startswith("waived:")]
    say(f"mutants: {len(rows)} rows, {args.jobs} jobs, copies in build/mutants/<id>")

    # Run every mutant in its own copy
    counts = dict.fromkeys(["killed", "survived", "not built", "timed out", "line gone", "error"], 0)
    passed = failed = 0
    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, row, args.timeout): row for row in rows}
        for future in as_completed(futures):
            row = futures[future]
            outcome, seconds = future.result()
            counts[outcome] += 1
            accepted = outcome == "killed" or (
                outcome == "survived" and re.match(r"(waived|equivalent):", row["status"]))
            if accepted:
                passed += 1
            else:
                failed += 1
            note = f" [{row['status']}]" if row["status"] else ""
            say(f"{row['id']} {outcome}{note}: {row['test']} on {row['file']}:{row['line']} "
                f"{row['operator']} ({seconds:.0f} s)")
            results.append((row["id"], outcome))

    # Keep the outcomes next to the copies
    with open(os.path.join(OUT, "results.tsv"), "w") as handle:
        handle.write("id\toutcome\n")
        for identifier, outcome in sorted(results):
            handle.write(f"{identifier}\t{outcome}\n")

    if len(waived) > MAX_WAIVED:
        say(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} allowed: {' '.join(waived)}")
        failed += 1
    say(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
        f"{counts['not built']} not built, {counts['timed out']} timed out, "
        f"{counts['line gone']} line gone, {counts['error']} errors")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
