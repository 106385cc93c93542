#!/usr/bin/env python3
import json
import os
import re
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
QUEUE = ROOT / "syn" / "pnr_queue.py"
RUN_LIST = ROOT / "syn" / "pnr.list"
PEAK_TABLE = ROOT / "syn" / "pnr_memory.list"

# STAND-IN FOR MAKE
# It appends its start and end to the event file, under a lock, so that the order of the
# lines is the order of the events, and ends as the plan of its run says: a pass, an exit
# status, a SIGKILL, or a long wait with a child process of its own.
FAKE_MAKE = r'''#!/usr/bin/env python3
import fcntl
import json
import os
import signal
import subprocess
import sys
import time


def record(*fields):
    with open(os.environ["QUEUE_EVENTS"], "a") as events:
        fcntl.flock(events, fcntl.LOCK_EX)
        events.write(" ".join(str(field) for field in fields) + "\n")


plan = json.loads(open(os.environ["QUEUE_PLAN"]).read())
arguments = sys.argv[1:]
if "pnr-report" in arguments:
    record("report")
    sys.exit(plan.get("report", 0))
run = next(argument[len("UNIT="):] for argument in arguments if argument.startswith("UNIT="))
seconds, ending = plan["runs"].get(run, [0, "pass"])
helper = subprocess.Popen(["sleep", "300"]) if ending == "hold" else None
record("start", run, os.getpid(), helper.pid if helper else 0, *arguments)
print(f"layout of {run}", flush=True)
time.sleep(seconds)
record("end", run)
if ending == "kill":
    os.kill(os.getpid(), signal.SIGKILL)
sys.exit(0 if ending in ("pass", "hold") else int(ending))
'''

# SYNTHETIC QUEUE
# Peaks, seconds and endings are chosen so that each limit is the one that holds a run back
# somewhere. Without the memory budget r_c would join r_a (22 GB), without the job limit r_h
# would join r_f and r_g, and r_e is above the budget.
RUNS = [
    ("r_a", 12, 1.0, "pass"),
    ("r_b", 4, 0.2, "pass"),
    ("r_c", 10, 0.4, "2"),
    ("r_d", 6, 0.6, "pass"),
    ("r_e", 24, 0.3, "pass"),
    ("r_f", 3, 0.4, "kill"),
    ("r_g", 5, 0.4, "pass"),
    ("r_h", 9, 0.2, "pass"),
]
PEAKS = {run: peak for run, peak, _, _ in RUNS}
FAILING = ["r_c", "r_f"]
JOBS = 2
MEMORY = 20
CORES = 3


class Checks:
    def __init__(self):
        self.count = 0
        self.failures = 0

    def check(self, condition, message, output=""):
        self.count += 1
        if not condition:
            self.failures += 1
            print(f"FAIL pnr-queue self-test: {message}")
            for line in output.splitlines()[-12:]:
                print(f"    {line}")

    def finish(self):
        if self.failures or self.count == 0:
            print(f"pnr-queue self-test: {self.failures} of {self.count} checks failed")
            return 1
        print(f"TEST PASSED ({self.count} checks)")
        return 0


class Bench:
    def __init__(self, folder):
        self.folder = Path(folder)
        self.fake = self.folder / "fake_make"
        self.fake.write_text(FAKE_MAKE)
        self.fake.chmod(0o755)
        self.events = self.folder / "events.txt"
        self.plan = self.folder / "plan.json"
        self.logs = self.folder / "logs"
        self.run_list = self.folder / "pnr.list"
        self.table = self.folder / "pnr_memory.list"
        self.environment = {key: value for key, value in os.environ.items()
                            if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
        self.environment.update(QUEUE_EVENTS=str(self.events), QUEUE_PLAN=str(self.plan))

    def prepare(self, runs=RUNS, table=None, seconds=None, report=0):
        self.run_list.write_text("# <run> <module> <file list>\n" + "".join(
            f"{run} asd_unit rtl/{run}.f\n" for run, _, _, _ in runs))
        if table is None:
            table = "".join(f"{run} {peak}\n" for run, peak, _, _ in runs)
        self.table.write_text("# <run> <peak GB>\n" + table)
        plan = {run: [seconds if seconds is not None else duration, ending]
                for run, _, duration, ending in runs}
        self.write_plan(plan, report)

    def write_plan(self, runs, report=0):
        self.plan.write_text(json.dumps({"runs": runs, "report": report}))
        self.events.write_text("")

    def queue_command(self, jobs=JOBS, memory=MEMORY, cores=CORES, only=()):
        return [sys.executable, str(QUEUE), "--make", str(self.fake), "--jobs", str(jobs),
                "--memory", str(memory), "--cores", str(cores), "--logs", str(self.logs),
                str(self.run_list), str(self.table), *only]

    def queue(self, **arguments):
        return self.execute(self.queue_command(**arguments), cwd=self.folder)

    def execute(self, command, cwd):
        try:
            result = subprocess.run(command, cwd=cwd, env=self.environment, capture_output=True,
                                    text=True, timeout=120)
            return result.returncode, result.stdout + result.stderr
        except (OSError, subprocess.TimeoutExpired) as error:
            return None, str(error)

    def read_events(self):
        return [line.split() for line in self.events.read_text().splitlines()]


# EVENT CHECKS
def starts(events):
    return [event[1] for event in events if event[0] == "start"]


def ends(events):
    return [event[1] for event in events if event[0] == "end"]


# Two runs started together can log their starts in either order, so the order of the starts is
# read from the queue's own lines.
def started(output):
    return re.findall(r"^pnr-queue: start (\S+) ", output, re.MULTILINE)


# Replays the events and returns the most runs and the most memory at once, counting the memory
# only while more than one run is up, and every run above the budget that had company.
def replay(events, peaks, memory):
    running = []
    most_jobs = most_memory = 0
    crowded = set()
    for event in events:
        if event[0] == "start":
            running.append(event[1])
        elif event[0] == "end" and event[1] in running:
            running.remove(event[1])
        most_jobs = max(most_jobs, len(running))
        if len(running) > 1:
            most_memory = max(most_memory, sum(peaks[run] for run in running))
            crowded.update(run for run in running if peaks[run] > memory)
    return most_jobs, most_memory, crowded


def console_lines(output, run):
    start_lines = re.findall(rf"^pnr-queue: start {run} ", output, re.MULTILINE)
    results = re.findall(rf"^pnr-queue: {run} (PASS|FAIL)", output, re.MULTILINE)
    return len(start_lines), results


# CASES
def budget_cases(checks, bench):
    bench.prepare()
    status, output = bench.queue()
    events = bench.read_events()
    order = [run for run, _, _, _ in RUNS]
    most_jobs, most_memory, crowded = replay(events, PEAKS, MEMORY)

    checks.check(status == 1, f"queue with failing runs: exit status {status}, expected 1", output)
    checks.check(started(output) == order and sorted(starts(events)) == sorted(order),
                 f"start order {started(output)}, expected {order}", output)
    checks.check(sorted(ends(events)) == sorted(order), f"runs ended {ends(events)}", output)
    checks.check(most_jobs == JOBS, f"{most_jobs} runs at once, expected at most and at least "
                 f"{JOBS}", output)
    checks.check(most_memory <= MEMORY, f"{most_memory} GB at once, above {MEMORY} GB", output)
    checks.check(not crowded, f"{sorted(crowded)} above the budget did not run alone", output)
    checks.check(all(f"PNR_CORES={CORES}" in event for event in events if event[0] == "start"),
                 f"a run without PNR_CORES={CORES}", bench.events.read_text())
    checks.check("pnr-queue: 6 passed, 2 failed (r_c r_f)" in output, "no summary of 6 passed "
                 "and 2 failed", output)
    checks.check(re.search(r"^pnr-queue: r_c FAIL \(exit 2\)", output, re.MULTILINE) is not None,
                 "r_c not reported with exit 2", output)
    checks.check(re.search(r"^pnr-queue: r_f FAIL \(killed by SIGKILL\)", output, re.MULTILINE)
                 is not None, "r_f not reported as killed", output)
    for run, _, _, ending in RUNS:
        start_lines, results = console_lines(output, run)
        expected = ["FAIL"] if run in FAILING else ["PASS"]
        checks.check(start_lines == 1 and results == expected,
                     f"{run}: {start_lines} start lines and results {results}, expected 1 and "
                     f"{expected}", output)
    log = bench.logs / "r_a.log"
    text = log.read_text() if log.is_file() else ""
    checks.check("layout of r_a" in text, "output of r_a missing from its log", text)
    checks.check("layout of" not in output, "output of a layout on the console", output)

    bench.prepare(seconds=0.05)
    status, output = bench.queue(jobs=1)
    events = bench.read_events()
    serial = [field for run in order for field in (["start", run], ["end", run])]
    checks.check(status == 1 and [event[:2] for event in events] == serial,
                 f"one job: exit status {status}, events not one run after another in order",
                 bench.events.read_text() + output)

    bench.prepare(runs=[run for run in RUNS if run[0] not in FAILING], seconds=0.05)
    status, output = bench.queue()
    checks.check(status == 0 and "pnr-queue: 6 passed, 0 failed" in output,
                 f"passing queue: exit status {status}, expected 0", output)

    bench.prepare(seconds=0.05)
    status, output = bench.queue(only=["r_g", "r_b"])
    events = bench.read_events()
    checks.check(status == 0 and started(output) == ["r_b", "r_g"]
                 and sorted(starts(events)) == ["r_b", "r_g"],
                 f"named runs: exit status {status}, started {started(output)}", output)


def drift_cases(checks, bench):
    full = "".join(f"{run} {peak}\n" for run, peak, _, _ in RUNS)
    cases = [
        ("run without a peak", full.replace("r_h 9\n", ""), (), "r_h"),
        ("peak of a run not in the list", full + "r_x 4\n", (), "r_x"),
        ("peak listed twice", full + "r_b 5\n", (), "r_b is listed twice"),
        ("peak that is not a number", full.replace("r_d 6", "r_d six"), (), "r_d"),
        ("named run not in the list", full, ("r_b", "r_y"), "r_y"),
    ]
    for name, table, only, expected in cases:
        bench.prepare(table=table, seconds=0.05)
        status, output = bench.queue(only=list(only))
        checks.check(status not in (0, 1, None), f"{name}: exit status {status}, expected a "
                     "start-up failure", output)
        checks.check(expected in output, f"{name}: '{expected}' not named", output)
        checks.check(bench.read_events() == [], f"{name}: runs started", bench.events.read_text())


def alive(pid):
    try:
        fields = Path(f"/proc/{pid}/stat").read_text().rsplit(")", 1)[1].split()
    except OSError:
        return False
    return fields[0] != "Z"


def wait_for_starts(bench, count):
    deadline = time.monotonic() + 30
    while len(starts(bench.read_events())) < count and time.monotonic() < deadline:
        time.sleep(0.05)
    return [int(pid) for event in bench.read_events() if event[0] == "start"
            for pid in event[2:4]]


def finish_stopped(process, pids):
    try:
        output, _ = process.communicate(timeout=60)
    except subprocess.TimeoutExpired:
        process.kill()
        output, _ = process.communicate()
    deadline = time.monotonic() + 10
    while any(alive(pid) for pid in pids) and time.monotonic() < deadline:
        time.sleep(0.1)
    left = [pid for pid in pids if alive(pid)]
    for pid in left:
        os.kill(pid, signal.SIGKILL)
    return output, left


def interrupt_case(checks, bench):
    runs = [("r_a", 8, 300, "hold"), ("r_b", 8, 300, "hold"), ("r_c", 2, 0, "pass")]
    bench.prepare(runs=runs)
    queue = subprocess.Popen(bench.queue_command(), cwd=bench.folder, env=bench.environment,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    pids = wait_for_starts(bench, 2)
    events = bench.read_events()
    queue.send_signal(signal.SIGINT)
    output, left = finish_stopped(queue, pids)

    checks.check(started(output) == ["r_a", "r_b"] and sorted(starts(events)) == ["r_a", "r_b"],
                 f"before Ctrl-C: started {started(output)}", output)
    checks.check(queue.returncode not in (0, None), f"Ctrl-C: exit status {queue.returncode}",
                 output)
    checks.check(len(pids) == 4 and not left,
                 f"Ctrl-C: layouts or their children left running ({left} of {pids})", output)
    checks.check("r_c" not in starts(bench.read_events()), "Ctrl-C: r_c started", output)


# MAKE PNR
# The pnr recipe of the Makefile on the repository's own run list and memory table, with the
# stand-in taking the place of make for the layouts and the report.
def make_cases(checks, bench):
    order = [line.split()[0] for line in RUN_LIST.read_text().splitlines()
             if line.split() and not line.startswith("#")]
    peaks = {}
    for line in PEAK_TABLE.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if len(fields) == 2:
            peaks[fields[0]] = float(fields[1])

    def make_pnr(*settings, runs=None, report=0):
        bench.write_plan(runs or {}, report)
        return bench.execute(["make", "--no-print-directory", "pnr", f"MAKE={bench.fake}",
                              f"BUILD={bench.folder / 'build'}", *settings], cwd=ROOT)

    status, output = make_pnr()
    events = bench.read_events()
    most_jobs, most_memory, crowded = replay(events, peaks, 20)
    checks.check(status == 0, f"make pnr: exit status {status}, expected 0", output)
    checks.check(started(output) == order and sorted(starts(events)) == sorted(order),
                 f"make pnr: started {len(started(output))} runs, not the {len(order)} lines of "
                 f"{RUN_LIST.name} in order", output)
    checks.check(events[-1:] == [["report"]], "make pnr: no report after the last run", output)
    checks.check(most_jobs <= 2 and most_memory <= 20 and not crowded,
                 f"make pnr: {most_jobs} runs and {most_memory} GB at once, {sorted(crowded)} "
                 "not alone", output)
    checks.check(all("PNR_CORES=4" in event for event in events if event[0] == "start"),
                 "make pnr: a run without PNR_CORES=4", output)
    checks.check((bench.folder / "build" / "pnr" / f"{order[0]}.log").is_file(),
                 "make pnr: no log in build/pnr", output)

    status, output = make_pnr(runs={order[1]: [0, "2"]})
    events = bench.read_events()
    checks.check(status not in (0, None) and len(starts(events)) == len(order)
                 and events[-1:] == [["report"]],
                 f"make pnr with a failing run: exit status {status}, {len(starts(events))} runs,"
                 " expected a failure after every run and the report", output)

    status, output = make_pnr(report=1)
    checks.check(status not in (0, None) and bench.read_events()[-1:] == [["report"]],
                 f"make pnr with a failing report: exit status {status}", output)

    status, output = make_pnr(f"PNR_ONLY={order[-1]} {order[0]}", "PNR_JOBS=1")
    events = bench.read_events()
    expected = [["start", order[0]], ["end", order[0]], ["start", order[-1]],
                ["end", order[-1]], ["report"]]
    checks.check(status == 0 and [event[:2] for event in events] == expected,
                 f"make pnr PNR_ONLY PNR_JOBS=1: exit status {status}, events {events}", output)

    status, output = make_pnr("PNR_ONLY=no_such_run")
    checks.check(status not in (0, None) and bench.read_events() == [],
                 f"make pnr with an unknown run: exit status {status}, expected a failure "
                 "without runs or report", output)

    # A terminal sends Ctrl-C to make, its shell and the queue together.
    bench.write_plan({order[0]: [300, "hold"]})
    process = subprocess.Popen(["make", "--no-print-directory", "pnr", f"MAKE={bench.fake}",
                                f"BUILD={bench.folder / 'build'}"], cwd=ROOT,
                               env=bench.environment, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    pids = wait_for_starts(bench, 1)
    os.killpg(process.pid, signal.SIGINT)
    output, left = finish_stopped(process, pids)
    events = bench.read_events()
    checks.check(process.returncode != 0 and len(pids) == 2 and not left
                 and ["report"] not in events,
                 f"make pnr, Ctrl-C: exit status {process.returncode}, {left} of {pids} left "
                 f"running, events {events}", output)


def main():
    checks = Checks()
    with tempfile.TemporaryDirectory() as folder:
        bench = Bench(folder)
        budget_cases(checks, bench)
        drift_cases(checks, bench)
        interrupt_case(checks, bench)
        make_cases(checks, bench)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
