#!/usr/bin/env python3
"""Build and run the Verilator tests listed in dv/tests.list."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("TGR_TEST_BUILD", os.path.join(ROOT, "build", "test"))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique",
    "-O2", "-j", os.environ.get("TGR_BUILD_JOBS", "0"), "-CFLAGS", "-O1",
]
DEFAULT_TIMEOUT = 1200


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected NAME TOP FILELIST [OPTIONS...]")
            test = {"name": fields[0], "top": fields[1], "filelist": fields[2],
                    "plusargs": [], "timeout": DEFAULT_TIMEOUT, "seed": 1, "known": False}
            for option in fields[3:]:
                if option.startswith("+"):
                    test["plusargs"].append(option)
                elif option.startswith("timeout="):
                    test["timeout"] = int(option.split("=", 1)[1])
                elif option.startswith("seed="):
                    test["seed"] = int(option.split("=", 1)[1])
                elif option == "known":
                    test["known"] = True
                else:
                    sys.exit(f"{path}:{number}: unknown option '{option}'")
            tests.append(test)
    return tests


def build_dirs(tests):
    # Give a top built from two file lists one folder per list
    lists_per_top = {}
    for test in tests:
        lists_per_top.setdefault(test["top"], set()).add(test["filelist"])
    dirs = {}
    for top, lists in lists_per_top.items():
        for filelist in lists:
            name = top
            if len(lists) > 1:
                name += "__" + os.path.splitext(os.path.basename(filelist))[0]
            dirs[(top, filelist)] = os.path.join(BUILD, name)
    return dirs


def say(line):
    sys.stdout.write(line + "\n")
    sys.stdout.flush()


def build(top, filelist, directory):
    os.makedirs(directory, exist_ok=True)
    log_path = os.path.join(directory, "build.log")
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "-f", filelist,
               "-Mdir", directory, "-o", top]
    say(f"build: {top} from {filelist}")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    status = "ok" if result.returncode == 0 else f"FAILED, see {os.path.relpath(log_path, ROOT)}"
    say(f"build: {top} from {filelist} {status} ({time.time() - start:.0f} s)")
    return result.returncode == 0


def judge(returncode, output):
    if returncode != 0:
        return f"exit code {returncode}"
    lines = output.splitlines()
    for line in lines:
        if "FAIL" in line or "%Error" in line:
            return f"error line: {line.strip()[:100]}"
    if not any(line.rstrip().endswith(" 0 failed") for line in lines):
        return "no line ending in ' 0 failed'"
    return None


def run(test, directory):
    binary = os.path.join(directory, test["top"])
    log_path = os.path.join(BUILD, "logs", test["name"] + ".log")
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}",
               *test["plusargs"]]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=test["timeout"])
        output = result.stdout.decode(errors="replace")
        reason = judge(result.returncode, output)
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        reason = f"timeout after {test['timeout']} s"
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n" + output)
    return reason, time.time() - start


def seed_sweep(tests, names, count, first=1):
    # Copy one test over seeds first..first+N-1; seeds listed as known for it stay known
    if len(names) != 1:
        sys.exit("--seeds needs exactly one test name")
    base = [test for test in tests if test["name"] == names[0]]
    if not base:
        sys.exit(f"unknown test: {names[0]}")
    base = base[0]
    selector = [arg for arg in base["plusargs"] if arg.startswith("+test=")]
    known = {test["seed"] for test in tests
             if test["known"] and test["top"] == base["top"]
             and [arg for arg in test["plusargs"] if arg.startswith("+test=")] == selector}
    last = first + count - 1
    say(f"sweep: {base['name']} on seeds {first} to {last}")
    return [dict(base, name=f"{base['name']}_sweep_seed{seed}", seed=seed, known=seed in known)
            for seed in range(first, last + 1)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="tests to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--seeds", type=int, metavar="N",
                        help="run the one named test on N seeds, from --first-seed on")
    parser.add_argument("--first-seed", type=int, default=1, metavar="S",
                        help="first seed of --seeds (default 1)")
    args = parser.parse_args()

    tests = parse_list(args.list)
    if args.seeds:
        tests = seed_sweep(tests, args.names, args.seeds, args.first_seed)
    elif args.names:
        unknown = set(args.names) - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"unknown tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in args.names]
    os.makedirs(os.path.join(BUILD, "logs"), exist_ok=True)
    dirs = build_dirs(tests)

    # Build each top and file list once
    built = {}
    with ThreadPoolExecutor(max_workers=max(1, min(args.jobs, 2))) as pool:
        futures = {pool.submit(build, top, filelist, directory): (top, filelist)
                   for (top, filelist), directory in dirs.items()}
        for future in as_completed(futures):
            built[futures[future]] = future.result()

    # Run tests
    passed = failed = known = 0
    hard_failure = not all(built.values())
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for test in tests:
            key = (test["top"], test["filelist"])
            if built[key]:
                futures[pool.submit(run, test, dirs[key])] = test
            else:
                tag = " (known)" if test["known"] else ""
                say(f"FAILED {test['name']}{tag}: build failed")
                if test["known"]:
                    known += 1
                else:
                    failed += 1
        for future in as_completed(futures):
            test = futures[future]
            reason, seconds = future.result()
            tag = " (known)" if test["known"] else ""
            if test["known"]:
                known += 1
            if reason is None:
                if not test["known"]:
                    passed += 1
                say(f"passed {test['name']}{tag} ({seconds:.0f} s)")
            else:
                if not test["known"]:
                    failed += 1
                say(f"FAILED {test['name']}{tag}: {reason} ({seconds:.0f} s), "
                    f"log {os.path.relpath(BUILD, ROOT)}/logs/{test['name']}.log")

    summary = f"{passed} passed, {failed} failed"
    if known:
        summary += f", {known} known"
    say(summary)
    return 1 if failed or hard_failure else 0


if __name__ == "__main__":
    sys.exit(main())
