#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS_LIST = ROOT / "dv" / "tests.list"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
LOG_DIR = ROOT / "build" / "tests"
COVERAGE_DATA = ROOT / "build" / "coverage" / "data"
# Coverage builds flag every asynchronous reset in a covered block as SYNCASYNCNET. The lint
# runs without instrumentation and keeps the warning.
COVERAGE_FLAGS = "--coverage-line --coverage-user -Wno-SYNCASYNCNET"
KNOWN_LINE = re.compile(r"^\s*-\s+``([^`]+)``\s*:\s*(.+)$")
TOP_COMMAND = re.compile(r"^python3 dv/tb/run_top\.py (\S+)$")
TOP_DEFINITIONS = ROOT / "dv" / "tests" / "cases" / "top"
TRACEBACK = "Traceback (most recent call last)"
RUNNING = set()


def read_tests(path):
    tests = []
    seen = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) != 2:
            sys.exit(f"{path.name}:{number}: expected '<name> <command>', got '{line}'")
        name, command = parts
        if name in seen:
            sys.exit(f"{path.name}:{number}: test '{name}' is registered twice")
        seen.add(name)
        tests.append((name, command))
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            match = KNOWN_LINE.match(line)
            if match:
                known[match.group(1)] = match.group(2).strip()
    return known


# Top-level tests of one NUM_PE share a model, which the first of them builds while the others
# wait. The longest test of each model starts first, the other tests follow in list order while
# those models build, and the remaining top-level tests come last, longest first, so that no
# worker waits for a build or idles at the end. The number of symbols stands for the length.
def schedule(tests):
    top = {}
    for name, command in tests:
        match = TOP_COMMAND.match(command)
        if not match:
            continue
        try:
            definition = json.loads((TOP_DEFINITIONS / f"{match.group(1)}.json").read_text())
        except (OSError, ValueError):
            continue
        top[name] = (int(definition.get("num_pe", 24)), len(definition.get("symbols", [])))

    longest = sorted((test for test in tests if test[0] in top),
                     key=lambda test: -top[test[0]][1])
    first = []
    for test in longest:
        if all(top[test[0]][0] != top[other[0]][0] for other in first):
            first.append(test)
    rest = [test for test in longest if test not in first]
    return first + [test for test in tests if test[0] not in top] + rest


def run_one(name, command, timeout, coverage):
    log_path = LOG_DIR / f"{name}.log"
    environment = dict(os.environ)
    if coverage:
        environment["EXTRA_VERILATOR_FLAGS"] = COVERAGE_FLAGS
        environment["COVERAGE_DIR"] = str(COVERAGE_DATA / name)
        (COVERAGE_DATA / name).mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        # Each test runs in its own process group, so a time-out stops the simulator and the
        # model below the shell too instead of leaving them running.
        process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   env=environment, start_new_session=True)
        RUNNING.add(process.pid)
        try:
            returncode = process.wait(timeout=timeout)
            status = "ok" if returncode == 0 else f"exit {returncode}"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = f"time-out after {timeout} s"
        finally:
            RUNNING.discard(process.pid)
    return name, status, time.monotonic() - start, log_path


# A Python script that dies on an exception also exits with status 1, so a log with a traceback
# is never a known failure.
def crashed(path):
    return TRACEBACK in path.read_text(errors="replace")


def tail(path, lines=15):
    text = path.read_text(errors="replace").splitlines()
    return "\n".join("    " + line for line in text[-lines:])


def main():
    parser = argparse.ArgumentParser(description="Run the tests in dv/tests.list.")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("-t", "--timeout", type=int, default=1200, help="seconds per test")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = read_tests(TESTS_LIST)
    known = read_known(KNOWN_ISSUES)
    stale = sorted(set(known) - {name for name, _ in tests})
    if args.names:
        missing = set(args.names) - {name for name, _ in tests}
        if missing:
            sys.exit(f"not in {TESTS_LIST.name}: {', '.join(sorted(missing))}")
        tests = [test for test in tests if test[0] in args.names]
    if not tests:
        print("no tests registered")
        print("0 passed, 0 failed")
        return 1

    LOG_DIR.mkdir(parents=True, exist_ok=True)
    coverage = os.environ.get("COVERAGE") == "1"
    passed = known_failed = 0
    failed = len(stale)
    for name in stale:
        print(f"FAIL  {name} is listed in {KNOWN_ISSUES.name} but not registered in {TESTS_LIST.name}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, name, command, args.timeout, coverage)
                   for name, command in schedule(tests)]
        try:
            for future in concurrent.futures.as_completed(futures):
                name, status, seconds, log_path = future.result()
                if status == "ok":
                    passed += 1
                    print(f"PASS  {name} ({seconds:.0f} s)")
                    if name in known:
                        print(f"      NOTE: {name} is listed as a known failure but passed; "
                              "remove it from doc/known_issues.rst")
                elif name in known and status == "exit 1" and not crashed(log_path):
                    known_failed += 1
                    print(f"KNOWN {name} ({status}): {known[name]}")
                else:
                    failed += 1
                    print(f"FAIL  {name} ({status}), log {log_path.relative_to(ROOT)}")
                    if name in known:
                        print("      NOTE: a known failure counts only with exit status 1 (a missed "
                              "check) and no Python traceback in its log")
                    print(tail(log_path))
                sys.stdout.flush()
        except KeyboardInterrupt:
            # The tests have process groups of their own, which the terminal's interrupt misses.
            for future in futures:
                future.cancel()
            for pid in list(RUNNING):
                try:
                    os.killpg(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            raise

    summary = f"{passed} passed, {failed} failed"
    if known_failed:
        summary += f", {known_failed} known"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
