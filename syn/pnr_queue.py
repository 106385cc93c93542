#!/usr/bin/env python3
import argparse
import math
import os
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

POLL = 0.1  # s between checks of the running layouts
STOP_GRACE = 10.0  # s from SIGTERM to SIGKILL of a stopped layout
STOP_SIGNALS = (signal.SIGINT, signal.SIGTERM, signal.SIGHUP)


class QueueError(Exception):
    pass


# RUN LIST AND MEMORY TABLE
def read_runs(list_path):
    runs = []
    for line in list_path.read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            runs.append(fields[0])
    return runs


def read_peaks(table_path):
    peaks = {}
    for number, line in enumerate(table_path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        where = f"{table_path.name}:{number}"
        if len(fields) != 2:
            raise QueueError(f"{where}: expected '<run> <peak GB>', got '{line.strip()}'")
        run, text = fields
        try:
            peak = float(text)
        except ValueError:
            raise QueueError(f"{where}: peak '{text}' of {run} is not a number") from None
        if not math.isfinite(peak) or peak <= 0:
            raise QueueError(f"{where}: peak {text} of {run} is not a positive figure")
        if run in peaks:
            raise QueueError(f"{where}: {run} is listed twice")
        peaks[run] = peak
    return peaks


def check_table(runs, peaks, list_path, table_path):
    missing = [run for run in runs if run not in peaks]
    extra = [run for run in peaks if run not in runs]
    problems = []
    if missing:
        problems.append(f"no peak in {table_path.name} for {' '.join(missing)}")
    if extra:
        problems.append(f"{table_path.name} names {' '.join(extra)}, not in {list_path.name}")
    if problems:
        raise QueueError(", and ".join(problems))


def select(runs, names, list_path):
    if not names:
        return list(runs)
    unknown = [name for name in names if name not in runs]
    if unknown:
        raise QueueError(f"{' '.join(unknown)} not in {list_path.name}")
    return [run for run in runs if run in names]


# LAYOUTS
class Layout:
    def __init__(self, run, peak, command, log_path):
        self.run = run
        self.peak = peak
        self.log_path = log_path
        self.start = time.monotonic()
        with open(log_path, "w") as log:
            log.write(f"$ {shlex.join(command)}\n")
            log.flush()
            # Each layout gets a process group of its own, so that a stop reaches the flow's
            # tools below make as well.
            self.process = subprocess.Popen(command, stdin=subprocess.DEVNULL, stdout=log,
                                            stderr=subprocess.STDOUT, process_group=0)

    def minutes(self):
        return (time.monotonic() - self.start) / 60

    def result(self):
        code = self.process.returncode
        if code == 0:
            return "PASS"
        if code < 0:
            try:
                name = signal.Signals(-code).name
            except ValueError:
                name = f"signal {-code}"
            return f"FAIL (killed by {name})"
        return f"FAIL (exit {code})"

    def signal_group(self, number):
        try:
            os.killpg(self.process.pid, number)
        except ProcessLookupError:
            pass


def shown(path):
    try:
        return path.relative_to(Path.cwd())
    except ValueError:
        return path


def figure(value):
    return f"{value:g} GB"


class Queue:
    def __init__(self, arguments, runs, peaks):
        self.arguments = arguments
        self.pending = list(runs)
        self.peaks = peaks
        self.running = []
        self.passed = []
        self.failed = []
        self.stop_signal = None

    def in_use(self):
        return sum(layout.peak for layout in self.running)

    # A run starts only after every run above it in the list has started. It fits when a job
    # is free and the running peaks leave room for its own, and a run above the budget fits
    # only on an idle machine.
    def fits(self, run):
        if not self.running:
            return True
        return (len(self.running) < self.arguments.jobs
                and self.in_use() + self.peaks[run] <= self.arguments.memory)

    def start(self, run):
        peak = self.peaks[run]
        command = shlex.split(self.arguments.make) + [
            "--no-print-directory", "pnr-unit", f"UNIT={run}", f"PNR_CORES={self.arguments.cores}"]
        log_path = self.arguments.logs / f"{run}.log"
        try:
            layout = Layout(run, peak, command, log_path)
        except OSError as error:
            print(f"pnr-queue: {run} FAIL (not started: {error})", flush=True)
            self.failed.append(run)
            return
        self.running.append(layout)
        if peak > self.arguments.memory:
            state = f"{figure(peak)}, above the {figure(self.arguments.memory)} budget, alone"
        else:
            state = (f"{figure(peak)}, {len(self.running)} running, "
                     f"{figure(self.in_use())} of {figure(self.arguments.memory)}")
        print(f"pnr-queue: start {run} ({state}), log {shown(log_path)}", flush=True)

    def reap(self):
        for layout in [layout for layout in self.running if layout.process.poll() is not None]:
            self.running.remove(layout)
            result = layout.result()
            line = f"pnr-queue: {layout.run} {result} after {layout.minutes():.1f} min"
            if result == "PASS":
                self.passed.append(layout.run)
            else:
                self.failed.append(layout.run)
                line += f", log {shown(layout.log_path)}"
            print(line, flush=True)

    def request_stop(self, number, frame):
        self.stop_signal = self.stop_signal or number

    # Stopped layouts get SIGTERM first, so that make can remove its half-written targets, and
    # SIGKILL when they are still there after the grace period.
    def stop(self):
        for number in STOP_SIGNALS:
            signal.signal(number, signal.SIG_IGN)
        names = " ".join(layout.run for layout in self.running)
        print(f"pnr-queue: {signal.Signals(self.stop_signal).name}, stopping {names or 'nothing'}",
              flush=True)
        for layout in self.running:
            layout.signal_group(signal.SIGTERM)
        deadline = time.monotonic() + STOP_GRACE
        for layout in self.running:
            try:
                layout.process.wait(timeout=max(0.0, deadline - time.monotonic()))
            except subprocess.TimeoutExpired:
                pass
        for layout in self.running:
            layout.signal_group(signal.SIGKILL)
            layout.process.wait()
            print(f"pnr-queue: {layout.run} stopped after {layout.minutes():.1f} min", flush=True)
        self.running = []

    def run(self):
        for number in STOP_SIGNALS:
            signal.signal(number, self.request_stop)
        while (self.pending or self.running) and self.stop_signal is None:
            while self.pending and self.stop_signal is None and self.fits(self.pending[0]):
                self.start(self.pending.pop(0))
            time.sleep(POLL)
            self.reap()
        if self.stop_signal is not None:
            self.stop()
            return self.stop_signal
        return None


def main():
    parser = argparse.ArgumentParser(description="Lay out the lines of the run list within the "
                                     "jobs and memory of the build machine.")
    parser.add_argument("runs_list", type=Path, help="syn/pnr.list")
    parser.add_argument("peaks_table", type=Path, help="syn/pnr_memory.list")
    parser.add_argument("only", nargs="*", help="lay out only these runs")
    parser.add_argument("--jobs", type=int, default=2, help="layouts at once")
    parser.add_argument("--memory", type=float, default=20, help="GB for the running layouts")
    parser.add_argument("--cores", type=int, default=4, help="PNR_CORES of each layout")
    parser.add_argument("--logs", type=Path, default=Path("build/pnr"), help="folder of the logs")
    parser.add_argument("--make", default="make", help="make command")
    arguments = parser.parse_args()

    try:
        if arguments.jobs < 1 or arguments.cores < 1:
            raise QueueError("--jobs and --cores must be at least 1")
        if not math.isfinite(arguments.memory) or arguments.memory <= 0:
            raise QueueError("--memory must be a positive figure")
        runs = read_runs(arguments.runs_list)
        peaks = read_peaks(arguments.peaks_table)
        check_table(runs, peaks, arguments.runs_list, arguments.peaks_table)
        runs = select(runs, arguments.only, arguments.runs_list)
    except (OSError, QueueError) as error:
        print(f"pnr-queue: {error} FAIL", flush=True)
        return 2

    arguments.logs = arguments.logs.resolve()
    arguments.logs.mkdir(parents=True, exist_ok=True)
    print(f"pnr-queue: {len(runs)} runs, up to {arguments.jobs} at once on {arguments.cores} "
          f"cores each within {figure(arguments.memory)}", flush=True)
    queue = Queue(arguments, runs, peaks)
    stop_signal = queue.run()

    # A stopped queue ends on its signal, so that the shell and make above it stop as well.
    if stop_signal is not None:
        print(f"pnr-queue: stopped, {len(queue.passed)} passed, {len(queue.failed)} failed, "
              f"{len(queue.pending)} not started", flush=True)
        signal.signal(stop_signal, signal.SIG_DFL)
        os.kill(os.getpid(), stop_signal)
        return 128 + stop_signal

    summary = f"pnr-queue: {len(queue.passed)} passed, {len(queue.failed)} failed"
    if queue.failed:
        summary += f" ({' '.join(queue.failed)})"
    print(summary, flush=True)
    return 1 if queue.failed else 0


if __name__ == "__main__":
    sys.exit(main())
