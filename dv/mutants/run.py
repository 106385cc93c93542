#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from table import HEADER, read_table, write_row  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
TESTS_LIST = ROOT / "dv" / "tests.list"
WORK = ROOT / "build" / "mutants"
COPIED = ["rtl", "dv", "Makefile"]
BUILD_ERROR = re.compile(r"^%Error|\berror:", re.MULTILINE)
# A mutant is killed only by a failure of its simulation, as reported by make unit-<name> or
# dv/tb/run_top.py. Any other failure, such as a missing tool or a vector generator that stops,
# says nothing about the mutant.
SIMULATION_FAILED = re.compile(r"^\S+: (simulation exit -?\d+|error line in (the simulation )?log"
                               r"|no closing TEST PASSED line) FAIL$", re.MULTILINE)
MAX_WAIVED = 2


def test_commands():
    commands = {}
    for line in TESTS_LIST.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, command = line.split(None, 1)
            commands[name] = command
    return commands


def locate(row):
    # A line that moved keeps its row as long as its text is still unique in the file.
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def copy_repository(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, work / name)


def run_test(work, command, timeout):
    """Exit status of the test in its copy, or None after the time limit."""
    # A warning caused by the fault must not stop its build.
    environment = dict(os.environ, EXTRA_VERILATOR_FLAGS="-Wno-fatal", BUILD_JOBS="1")
    environment.pop("COVERAGE_DIR", None)
    with open(work / "test.log", "w") as log:
        try:
            return subprocess.run(command, shell=True, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout, env=environment).returncode
        except subprocess.TimeoutExpired:
            return None


# Each test also runs once on an unchanged copy, because a test that fails without a fault
# would kill every row of it.
def run_baseline(test, command, timeout, base):
    work = base / f"baseline-{test}"
    copy_repository(work)
    start = time.monotonic()
    status = run_test(work, command, timeout)
    return test, status == 0, time.monotonic() - start


def run_mutant(row, command, timeout, base):
    work = base / row["id"]
    copy_repository(work)

    number = locate(row)
    if number is None:
        return row, "line gone", 0.0
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    old = lines[number - 1]
    indent = old[:len(old) - len(old.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    start = time.monotonic()
    status = run_test(work, command, timeout)
    seconds = time.monotonic() - start
    if status is None:
        return row, "time-out", seconds
    if status == 0:
        return row, "survived", seconds
    for build_log in work.glob("build/**/build.log"):
        if BUILD_ERROR.search(build_log.read_text(errors="replace")):
            return row, "does not build", seconds
    if not SIMULATION_FAILED.search((work / "test.log").read_text(errors="replace")):
        return row, "test error", seconds
    return row, "killed", seconds


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests.")
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("-t", "--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    parser.add_argument("--work", type=Path, default=WORK, help="folder of the mutant copies")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    args = parser.parse_args()

    if not args.table.exists():
        print(f"mutants: table {args.table} is missing FAIL")
        return 1
    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"mutants: no rows in {args.table} FAIL")
        return 1
    commands = test_commands()
    unknown = sorted({row["test"] for row in rows} - commands.keys())
    if unknown:
        print(f"mutants: tests not in {TESTS_LIST.name}: {', '.join(unknown)} FAIL")
        return 1

    # RUNS
    outcomes = {}
    baselines = {}
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        checks = [pool.submit(run_baseline, test, commands[test], args.timeout, args.work) for test in tests]
        futures = [pool.submit(run_mutant, row, commands[row["test"]], args.timeout, args.work) for row in rows]
        for future in concurrent.futures.as_completed(checks):
            test, passed, seconds = future.result()
            baselines[test] = passed
            print(f"baseline {'passed' if passed else 'FAILED':<9} {test:<16} {seconds:5.0f} s")
            sys.stdout.flush()
        for future in concurrent.futures.as_completed(futures):
            row, outcome, seconds = future.result()
            outcomes[row["id"]] = outcome
            print(f"{row['id']} {outcome:<15} {row['test']:<16} {seconds:5.0f} s  {row['file']}:"
                  f"{row['line']}  {row['old']}  ->  {row['new']}")
            sys.stdout.flush()

    # VERDICT
    failed = 0
    for test in tests:
        if not baselines[test]:
            failed += 1
            print(f"mutants: {test} fails without a fault, log {args.work / f'baseline-{test}' / 'test.log'}")
            for row in rows:
                if row["test"] == test and outcomes[row["id"]] == "killed":
                    outcomes[row["id"]] = "not judged"
    waived = sum(1 for row in rows if row["result"].startswith("waived"))
    for row in sorted(rows, key=lambda row: row["id"]):
        outcome = outcomes[row["id"]]
        accepted = row["result"].startswith(("equivalent", "waived"))
        if outcome == "killed" or (outcome == "survived" and accepted):
            continue
        failed += 1
        if outcome in ("does not build", "line gone"):
            print(f"mutants: {row['id']} {outcome}, so its row must be removed")
        else:
            print(f"mutants: {row['id']} {outcome} in {row['test']}, log {args.work / row['id'] / 'test.log'}")
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows waived, at most {MAX_WAIVED} allowed")
        failed += 1

    if args.record:
        all_rows = read_table(args.table)
        with open(args.table, "w") as table:
            table.write(HEADER)
            for row in all_rows:
                outcome = outcomes.get(row["id"])
                if outcome in ("killed", "survived") and not row["result"].startswith(
                        ("equivalent", "waived")):
                    row["result"] = outcome
                write_row(table, row)

    killed = sum(1 for outcome in outcomes.values() if outcome == "killed")
    print(f"mutants: {killed} of {len(rows)} killed, {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
