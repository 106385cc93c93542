#!/usr/bin/env python3

import argparse
import fcntl
import json
import os
import re
import subprocess
import sys
import traceback
from pathlib import Path

from asd_case import CASE_FILES, check_case, nr_train

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from top_definition import SETUP_AFTER_RELEASE, SETUP_BEFORE_FALL, definition_errors  # noqa: E402

DEFINITIONS = ROOT / "dv" / "tests" / "cases" / "top"
CASE_WRITER = ROOT / "dv" / "model" / "top_case.py"
MISS_FILE = "deadline_misses.txt"
TOP_FILES = ROOT / "rtl" / "asd_top.f"
TB_FILES = ROOT / "dv" / "tb" / "files.f"
# TOP_BUILD moves the builds and case folders, so that a run can keep clear of a shared tree
BUILD = ROOT / os.environ.get("TOP_BUILD", "build/top")
COUNTER_OFFSETS = {
    "LATE_SAMPLE": 0x100, "LATE_CHANNEL": 0x104, "DESC_MISS": 0x108, "DUPLICATE": 0x10C,
    "SEQUENCE": 0x110, "PAST_LIMIT": 0x114, "DEADLINE_MISS": 0x118, "ERASURES": 0x11C,
    "FLUSHES": 0x120, "EGRESS_DROPS": 0x124, "AXI_ERRORS": 0x128, "SYMBOLS": 0x12C,
    "RES_OUT": 0x130, "NODES": 0x134, "CFG_ERRORS": 0x138, "REFUSED": 0x13C,
    "DESC_DISCARDS": 0x140,
}
X_ING = 8
F_DEFAULT = 128
P_DEFAULT = 0x0003A000
CTRL_OFFSET = 0x004
INPUT_LEAD_OFFSET = 0x00C
IRQ_ENABLE_OFFSET = 0x014
STAGED_OFFSETS = range(0x040, 0x064, 4)  # CFG_LAYOUT to CFG_ARM
CTRL_ABORT = 0x2
CTRL_ENABLE = 0x1
ENABLE_FIRST = 4  # first cycle after the release of rst_n with ENABLE set by a write from reset
READY_FIRST = 3  # first cycle after the release of rst_n with pready high
CFG_LAYOUT_OFFSET = 0x040
DESC_PUSH_OFFSET = 0x0D0
DESC_OFFSETS = (0x0C0, 0x0C4, 0x0C8, 0x0CC)  # DESC_ID to DESC_SHAPE
FIFO_DEPTH = 64
SEARCHES_IN_FLIGHT = 24
PASSED = re.compile(r"^TEST PASSED \((\d+) checks\)$")
RATE_LINE = re.compile(r"^- fetch rate: beats (\d+) handshake (\d+) from (\d+) beat (\d+) last (\d+) "
                       r"late (\d+) by (\d+) stalls (\d+)$")
ERROR_LINE = re.compile(r"%Error|%Fatal|%Warning|Assertion failed")
MISS_LINE = re.compile(r"^- deadline misses: (\d+) of (\d+) judged, (\d+) wrong$")
HOLD_LINE = re.compile(r"^- reset outputs: synchronized reset held high at (\d+) of (\d+) falls of rst_n$")


# Exit status 1 is a missed check of the test's intent or of the simulation, which the test
# runner may take for a known failure. A measured figure below the one its test records for the
# current design exits with 3, which the runner never takes for known. Everything else that stops
# a run, such as a model or build failure, a simulator crash or a time-out, exits with 2.
MISSED = 1
NOT_RUN = 2
LOSS = 3  # a figure below the one the test records for the current design


def fail(test, reason):
    print(f"{test}: {reason} FAIL")
    sys.exit(NOT_RUN)


def missed(test, reason):
    print(f"{test}: {reason} FAIL")
    sys.exit(MISSED)


def run_logged(command, log_path, timeout):
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(str(part) for part in command) + "\n")
        log.flush()
        try:
            return subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def records(path, kind):
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == kind:
            yield fields


# The definition states what the test is for, and the model's case must agree with it before
# the design is run: the last read of each named counter and, where given, LLR magnitudes that
# were worked out by hand.
def check_intent(test, definition, case):
    last_read = {}
    for fields in records(case / "stimulus.txt", "rd"):
        last_read[int(fields[2], 16) & 0xFFC] = (int(fields[3], 16), int(fields[4], 16))

    # A definition that sets the input lead must have it written before its first strobe
    if "input_lead" in definition:
        lead = int(definition["input_lead"])
        first = min((int(fields[1]) for fields in records(case / "stimulus.txt", "strobe")), default=None)
        writes = [int(fields[1]) for fields in records(case / "stimulus.txt", "wr")
                  if int(fields[2], 16) & 0xFFC == INPUT_LEAD_OFFSET and int(fields[3], 16) & 0xFFFF == lead]
        if first is None or not any(cycle < first for cycle in writes):
            missed(test, f"the case does not write INPUT_LEAD = {lead} before the first strobe")
    if "irq_enable" in definition:
        enable = int(str(definition["irq_enable"]), 0)
        first = min((int(fields[1]) for fields in records(case / "stimulus.txt", "strobe")), default=None)
        writes = [int(fields[1]) for fields in records(case / "stimulus.txt", "wr")
                  if int(fields[2], 16) & 0xFFC == IRQ_ENABLE_OFFSET and int(fields[3], 16) == enable]
        if first is None or not any(cycle < first for cycle in writes):
            missed(test, f"the case does not write IRQ_ENABLE = {enable:#x} before the first strobe")

    # A staged set placed by the definition starts on its cycle after the strobe before it
    strobes = sorted(int(fields[1]) for fields in records(case / "stimulus.txt", "strobe"))
    staged = {int(fields[1]) for fields in records(case / "stimulus.txt", "wr")
              if int(fields[2], 16) & 0xFFC in STAGED_OFFSETS}
    for index, symbol in enumerate(definition["symbols"]):
        if "config_after" in symbol and (index == 0 or index > len(strobes)
                                         or strobes[index - 1] + int(symbol["config_after"]) not in staged):
            missed(test, f"the staged set of symbol {index} is not written {symbol['config_after']} cycles "
                   "after the strobe before it")

    for name, value in definition.get("counters", {}).items():
        offset = COUNTER_OFFSETS[name]
        if offset not in last_read or last_read[offset][1] != 0xFFFFFFFF:
            missed(test, f"the case never reads counter {name} in full")
        if last_read[offset][0] != value:
            missed(test, f"the model expects {name} = {last_read[offset][0]}, the test intends {value}")

    # Directed events must show up in the stimulus, so that a case writer that skips one
    # cannot turn the test into a plain run.
    resets = [fields for fields in records(case / "stimulus.txt", "rst")]
    aborts = [fields for fields in records(case / "stimulus.txt", "wr")
              if int(fields[2], 16) & 0xFFC == CTRL_OFFSET and int(fields[3], 16) & CTRL_ABORT]
    for event in definition.get("events", []):
        if event["action"] == "reset" and not any(
                fields[2] == "0" and int(fields[1]) > 0 for fields in resets):
            missed(test, "the case holds no reset after the first release")
        if event["action"] == "abort" and not aborts:
            missed(test, "the case holds no write of CTRL.ABORT")
    release = None
    directed = [int(fields[1]) for fields in resets if fields[2] == "0" and int(fields[1]) > 0]
    if directed:
        release = min((int(fields[1]) for fields in resets if fields[2] == "1" and int(fields[1]) > directed[0]),
                      default=None)
    last_release = max((int(fields[1]) for fields in resets if fields[2] == "1"), default=None)
    first_release = min((int(fields[1]) for fields in resets if fields[2] == "1"), default=None)
    summary_path = case / "model_summary.json"
    needs_summary = any(key in definition for key in ("parity_burst", "model_counts", "model_counts_zero",
                                                      "arrival_offsets")) \
        or any(event["action"] == "reset" and event.get("during") for event in definition.get("events", []))
    if needs_summary and not summary_path.exists():
        fail(test, f"the model wrote no {summary_path.name}")
    summary = json.loads(summary_path.read_text()) if summary_path.exists() else {}
    state = summary.get("reset_state", {})
    offsets = set(summary.get("arrival_offsets", {}).values())
    burst = summary.get("parity_burst", 0)
    if burst < definition.get("parity_burst", 0):
        missed(test, f"the longest run of LLR words of one parity is {burst}, "
             f"the test intends {definition['parity_burst']}")
    counts = summary.get("model_counts", {})
    for name, least in definition.get("model_counts", {}).items():
        if counts.get(name, 0) < least:
            missed(test, f"the model counts {counts.get(name, 0)} of {name}, the test intends at least {least}")
    for name in definition.get("model_counts_zero", []):
        if name not in counts:
            missed(test, f"the model does not report {name}")
        if counts[name] != 0:
            missed(test, f"the model counts {counts[name]} of {name}, the test intends none")
    for offset in definition.get("arrival_offsets", []):
        if offset not in offsets:
            missed(test, f"no channel group reaches the store {offset} cycles after its first rotation read")
    for event in definition.get("events", []):
        if event["action"] == "reset":
            check_reset_state(test, event.get("during", []), state)
            if "hold_arready" in event:
                check_arready_hold(test, case, directed[0] if directed else None, event["hold_arready"])
        if event["action"] == "access_after_reset":
            check_access_after_reset(test, case, release)
        if event["action"] == "push_descriptor_at_fall":
            check_push_at_fall(test, case, directed[0] if directed else None, release)
        if event["action"] == "enable_after_reset":
            check_enable_after_reset(test, case, last_release, event["access"],
                                     directed[0] if directed else None)
        if event["action"] == "read_after_power_on":
            check_read_after_power_on(test, case, first_release, event["access"])
    if definition.get("sink_ready") and not list(records(case / "stimulus.txt", "ready")):
        missed(test, "the case holds no ready records")
    if definition.get("queue_pops") and not any(fields[2] == "1" for fields in records(case / "stimulus.txt", "pop")):
        missed(test, "the case places no pop of the descriptor queue")

    # Samples placed on their ingest deadline R_k - X_ING, or one cycle after it, are checked
    # against the timeline of the interface specification.
    actions = {event["action"] for event in definition.get("events", [])}
    no_effect = set()
    if "access_after_reset" in actions:
        no_effect.add(release)
    if "enable_after_reset" in actions and last_release is not None:
        no_effect.add(last_release + ENABLE_FIRST - 1)
    strobes = []
    for fields in records(case / "stimulus.txt", "strobe"):
        if int(fields[1]) in no_effect:
            continue
        strobes.append(int(fields[1]))
    for fields in records(case / "stimulus.txt", "nr"):
        strobes += [cycle for cycle, _, _ in
                    nr_train(int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4]))]
    strobes.sort()
    for index, symbol in enumerate(definition["symbols"]):
        rule = symbol.get("strobe")
        if isinstance(rule, dict) and "after_reset" in rule and last_release is not None:
            if last_release + int(rule["after_reset"]) not in strobes:
                missed(test, f"symbol {index} is not strobed {rule['after_reset']} cycles after the release "
                       f"on cycle {last_release}")
    offered = {}
    for fields in records(case / "stimulus.txt", "re"):
        offered.setdefault(int(fields[2], 16), []).append(int(fields[1]))
    taken = {}
    for fields in records(case / "stimulus.txt", "take"):
        taken.setdefault(int(fields[2], 16), []).append(int(fields[1]))
    pacing = P_DEFAULT
    lead = int(definition.get("input_lead", F_DEFAULT))
    for index, symbol in enumerate(definition["symbols"]):
        pacing = int(str(symbol.get("config", {}).get("pacing", pacing)), 0)
        samples = symbol.get("samples", {})
        for key, late in (("on_deadline", 0), ("one_cycle_late", 1)):
            for k in samples.get(key, []):
                if index >= len(strobes):
                    missed(test, f"no strobe for symbol {index}")
                due = strobes[index] + lead + ((k * pacing) >> 16) - X_ING + late
                user = symbol["symbol"] << 12 | k
                if due not in offered.get(user, []):
                    missed(test, f"RE {k} of symbol {index} is not offered on cycle {due}")
        # A beat placed by the definition must be taken on the cycle it is offered
        for k, offset in samples.get("at", []):
            if index >= len(strobes):
                missed(test, f"no strobe for symbol {index}")
            due = strobes[index] + offset
            user = symbol["symbol"] << 12 | k
            if due not in offered.get(user, []) or due not in taken.get(user, []):
                missed(test, f"RE {k} of symbol {index} is not offered and taken on cycle {due}")
        unique = [other["symbol"] for other in definition["symbols"]].count(symbol["symbol"]) == 1
        for k in samples.get("omit", []):
            if unique and offered.get(symbol["symbol"] << 12 | k):
                missed(test, f"RE {k} of symbol {index} is offered although it is omitted")
        if "late_run" in samples and unique:
            first, count = samples["late_run"]
            for k in range(first, first + count):
                deadline = strobes[index] + lead + ((k * pacing) >> 16) - X_ING
                cycles = offered.get(symbol["symbol"] << 12 | k, [])
                if not cycles or not all(cycle > deadline for cycle in cycles):
                    missed(test, f"RE {k} of symbol {index} is not offered after its ingest deadline")

    llr_check = definition.get("llr_check")
    if llr_check:
        words = 0
        for fields in records(case / "expected.txt", "llr"):
            if int(fields[2], 16) >> 16:
                continue
            data = int(fields[5], 16)
            for byte in llr_check["bytes"]:
                value = (data >> (8 * byte)) & 0xFF
                value = value - 256 if value >= 128 else value
                if abs(value) != llr_check["magnitude"]:
                    missed(test, f"expected word {fields[1]} has LLR {value} in byte {byte}, "
                         f"the test intends magnitude {llr_check['magnitude']}")
            words += 1
        if words == 0:
            missed(test, "no LLR word to check against the hand-computed magnitude")


# What the model saw in the block when the directed reset fell
def check_reset_state(test, during, state):
    if "fetch" in during and not state.get("fetching"):
        missed(test, "the reset does not fall while a channel load is being fetched")
    if "search" in during and state.get("searches", 0) < SEARCHES_IN_FLIGHT:
        missed(test, f"{state.get('searches', 0)} searches run when the reset falls, "
             f"the test intends at least {SEARCHES_IN_FLIGHT}")
    if "egress_full" in during and state.get("fifo", 0) != FIFO_DEPTH:
        missed(test, f"the egress FIFO holds {state.get('fifo', 0)} words when the reset falls, "
             f"the test intends {FIFO_DEPTH}")
    if "llr_cut" in during and not state.get("llr_cut"):
        missed(test, "no LLR word of a symbol with earlier words taken waits when the reset falls")


# arready is held low across the fall, and the memory is told the cycle of the fall
def check_arready_hold(test, case, fall, hold):
    if fall is None:
        missed(test, "the case holds no directed reset to hold arready across")
    memory = case / "memory.txt"
    holds = [(int(fields[1]), int(fields[2])) for fields in records(memory, "hold")]
    cuts = [int(fields[1]) for fields in records(memory, "cut")]
    if holds != [(fall - int(hold[0]), fall + int(hold[1]))] or not holds[0][0] < fall - 1 < holds[0][1]:
        missed(test, f"the memory does not hold arready low across the fall of rst_n on cycle {fall}")
    if cuts != [fall]:
        missed(test, f"the memory is not told of the fall of rst_n on cycle {fall}")


# Every port sees a transfer on the first cycle with rst_n high again
def check_access_after_reset(test, case, release):
    if release is None:
        missed(test, "the case holds no release of a directed reset")
    stimulus = case / "stimulus.txt"
    found = {
        "RE beat": any(int(fields[1]) == release for fields in records(stimulus, "re")),
        "strobe": any(int(fields[1]) == release for fields in records(stimulus, "strobe")),
        "APB access": any(int(fields[1]) == release
                          for kind in ("wr", "rd") for fields in records(stimulus, kind)),
        "ready level of 1": any(int(fields[1]) == release and fields[2] == "1"
                                for fields in records(stimulus, "ready")),
    }
    for name, present in found.items():
        if not present:
            missed(test, f"the case has no {name} on cycle {release}, the first cycle after the reset")
    pushes = sorted(int(fields[1]) for fields in records(stimulus, "wr")
                    if int(fields[1]) >= release and int(fields[2], 16) & 0xFFC == DESC_PUSH_OFFSET)
    if not pushes or pushes[0] > release + 20:
        missed(test, "the descriptor written from the first cycle after the reset is not pushed")


# DESC_PUSH is written with its access phase on the cycle rst_n falls and completes on R + 3. The
# descriptor registers must hold other values than their reset values at the fall, so that a push
# of the old values differs from the one the reset leaves, and the case reads the queue count on
# R + 4, where the model must expect the held push alone.
def check_push_at_fall(test, case, fall, release):
    if fall is None or release is None:
        missed(test, "the case holds no fall and release of rst_n")
    stimulus = case / "stimulus.txt"
    setup = fall - SETUP_BEFORE_FALL
    accesses = sorted((int(fields[1]), kind, int(fields[2], 16) & 0xFFC, int(fields[3], 16))
                      for kind in ("wr", "rd") for fields in records(stimulus, kind))
    held = [access for access in accesses if setup <= access[0] <= release + READY_FIRST]
    if [access[:3] for access in held] != [(setup, "wr", DESC_PUSH_OFFSET)] or not held[0][3] & 1:
        missed(test, f"the only register access from cycle {setup} to the completion is not a push "
               f"written on cycle {setup}")
    check_completion(test, stimulus, release + READY_FIRST, DESC_PUSH_OFFSET)
    before = {}
    for cycle, kind, offset, data in accesses:
        if kind == "wr" and cycle < setup and offset in DESC_OFFSETS:
            before[offset] = data
    if not any(before.values()):
        missed(test, "the descriptor registers hold their reset values when rst_n falls")
    after = [access for access in accesses if access[0] > release + READY_FIRST]
    if not after or after[0] != (release + READY_FIRST + 1, "rd", DESC_PUSH_OFFSET, 1):
        missed(test, f"the first access after the push is not a read of DESC_PUSH on cycle "
               f"{release + READY_FIRST + 1} that expects one entry in the queue")


# CTRL.ENABLE is written at the first moment out of reset, so strobes are sampled from R + 4 and
# a strobe on R + 3 must have no effect. A write made at the fall has its access cycle on the
# first cycle with rst_n low.
def check_enable_after_reset(test, case, release, access, fall):
    if release is None:
        missed(test, "the case holds no release of rst_n")
    stimulus = case / "stimulus.txt"
    if access == "fall":
        if fall is None or fall > release:
            missed(test, "the case holds no fall of rst_n before the release")
        setup = fall - SETUP_BEFORE_FALL
    else:
        setup = release + SETUP_AFTER_RELEASE[access]
    first = min(setup, release)
    accesses = sorted((int(fields[1]), int(fields[2], 16) & 0xFFC, int(fields[3], 16))
                      for kind in ("wr", "rd") for fields in records(stimulus, kind) if int(fields[1]) >= first)
    if not accesses or accesses[0] != (setup, CTRL_OFFSET, CTRL_ENABLE):
        missed(test, f"the first register access from cycle {first} is not the write "
               f"of CTRL.ENABLE on cycle {setup}")
    check_completion(test, stimulus, release + READY_FIRST, CTRL_OFFSET)
    strobes = {int(fields[1]) for fields in records(stimulus, "strobe")}
    if release + ENABLE_FIRST - 1 not in strobes:
        missed(test, f"the case has no strobe on cycle {release + ENABLE_FIRST - 1}, the last cycle without ENABLE")


# The first register access after power-on reads CFG_LAYOUT from the given setup cycle, and the
# case expects its reset value on R + 3
def check_read_after_power_on(test, case, release, access):
    if release is None:
        missed(test, "the case holds no release of rst_n")
    stimulus = case / "stimulus.txt"
    setup = release + SETUP_AFTER_RELEASE[access]
    accesses = sorted((int(fields[1]), kind, int(fields[2], 16) & 0xFFC)
                      for kind in ("wr", "rd") for fields in records(stimulus, kind))
    if not accesses or accesses[0] != (setup, "rd", CFG_LAYOUT_OFFSET):
        missed(test, f"the first register access is not the read of CFG_LAYOUT on cycle {setup}")
    check_completion(test, stimulus, release + READY_FIRST, CFG_LAYOUT_OFFSET)


def check_completion(test, stimulus, cycle, offset):
    if not any(int(fields[1]) == cycle and int(fields[2], 16) & 0xFFC == offset
               for fields in records(stimulus, "pready")):
        missed(test, f"the case does not require the access to {offset:03x} to complete on cycle {cycle}")


# The cycle on which the testbench makes tim_now cross 2^32, counted from the first strobe. A wrap
# before that strobe or after the last word would leave nothing in flight to cross it.
def wrap_cycle(test, definition, case):
    if "tim_now_wrap" not in definition:
        return None
    stimulus = case / "stimulus.txt"
    strobes = [int(fields[1]) for fields in records(stimulus, "strobe")]
    for fields in records(stimulus, "nr"):
        strobes += [cycle for cycle, _, _ in
                    nr_train(int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4]))]
    if not strobes:
        missed(test, "the case holds no strobe to place the wrap of tim_now from")
    wrap = min(strobes) + int(definition["tim_now_wrap"])
    words = [int(fields[1]) for fields in records(case / "expected.txt", "llr")]
    if not words or wrap >= max(words) or wrap <= min(strobes):
        missed(test, f"tim_now wraps on cycle {wrap}, not between the first strobe and the last word")
    return wrap


def build(test, num_pe, top_files, jobs):
    # Tests of one build share its binary, so the build is locked against parallel runs.
    extra_flags = os.environ.get("EXTRA_VERILATOR_FLAGS", "").split()
    suffix = "_coverage" if any(flag.startswith("--coverage") for flag in extra_flags) else ""
    directory = BUILD / f"{top_files.stem}_pe{num_pe}{suffix}"
    directory.mkdir(parents=True, exist_ok=True)
    # The top-level model builds faster at -O1 than at Verilator's default -Os and simulates
    # at least as fast.
    optimization = ["-MAKEFLAGS", "OPT_FAST=-O1"]
    with open(directory / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        command = ["verilator", "--binary", "--timing", "--assert", "-Wall",
                   "--x-assign", "unique", "--x-initial", "unique",
                   *optimization, *extra_flags, "--top-module", "tb_asd_top", f"-GNUM_PE={num_pe}",
                   "-f", str(top_files), "-f", str(TB_FILES.relative_to(ROOT)),
                   "-Mdir", str(directory / "obj"), "-j", str(jobs)]
        status = run_logged(command, directory / "build.log", 3600)
        if status != 0:
            print((directory / "build.log").read_text(errors="replace")[-3000:])
            fail(test, f"build of NUM_PE={num_pe} failed, log {directory / 'build.log'}")
    return directory / "obj" / "Vtb_asd_top"


def main():
    parser = argparse.ArgumentParser(description="Run one top-level test against the model.")
    parser.add_argument("test")
    parser.add_argument("--jobs", type=int, default=4, help="build jobs")
    parser.add_argument("--timeout", type=int, default=3000, help="simulation seconds")
    parser.add_argument("--top-files", type=Path, default=TOP_FILES,
                        help="file list of the design, for example a netlist")
    parser.add_argument("--case", type=Path, help="replay this case directory instead of the model's")
    parser.add_argument("--definition", type=Path, help="definition written by a generator, instead of "
                        "the one in dv/tests/cases/top/")
    parser.add_argument("--deadline-misses", action="store_true",
                        help="judge every DEADLINE_MISS pulse against the model's search erasures")
    parser.add_argument("--reset-sync-hold", action="store_true",
                        help="hold the synchronized reset high until the port sample after each fall of rst_n")
    args = parser.parse_args()
    test = args.test

    definition_path = args.definition.resolve() if args.definition else DEFINITIONS / f"{test}.json"
    if not definition_path.exists():
        fail(test, f"no definition {definition_path}")
    definition = json.loads(definition_path.read_text())

    # Keys at every level are checked before the model runs, because a misspelled key would
    # otherwise drop its check or stimulus without a word.
    errors = definition_errors(definition)
    if errors:
        print("\n".join(errors))
        fail(test, f"{len(errors)} errors in the keys of {definition_path.name}")
    num_pe = int(definition.get("num_pe", 24))

    if args.top_files == TOP_FILES and not (ROOT / "rtl" / "asd_top.sv").exists():
        fail(test, "rtl/asd_top.sv does not exist")
    if not args.top_files.exists():
        fail(test, f"design file list {args.top_files} does not exist")

    # CASE FROM THE MODEL
    work = BUILD / test
    work.mkdir(parents=True, exist_ok=True)
    if args.case:
        case = args.case
    else:
        if not CASE_WRITER.exists():
            fail(test, f"model case writer {CASE_WRITER.relative_to(ROOT)} does not exist")
        case = work / "case"
        case.mkdir(parents=True, exist_ok=True)
        for name in (*CASE_FILES, "model_summary.json", MISS_FILE):
            (case / name).unlink(missing_ok=True)
        status = run_logged([sys.executable, str(CASE_WRITER), str(definition_path), str(case)],
                            work / "model.log", 3600)
        if status != 0:
            print((work / "model.log").read_text(errors="replace")[-3000:])
            fail(test, f"model case writer failed, log {work / 'model.log'}")
    errors = check_case(case)
    if errors:
        print("\n".join(errors[:20]))
        fail(test, f"{len(errors)} format errors in the case")

    check_intent(test, definition, case)
    outside = check_miss_list(test, case) if args.deadline_misses else []
    wrap = wrap_cycle(test, definition, case)
    if definition.get("read_bursts") and not list(records(case / "memory.txt", "ar")):
        fail(test, "the model wrote no read bursts to compare the address handshakes with")

    # SIMULATION
    binary = build(test, num_pe, args.top_files, args.jobs)
    command = [str(binary), f"+case={case}", f"+expected={case / 'expected.txt'}",
               f"+llr_log={work / 'llr_log.txt'}", "+verilator+rand+reset+2",
               f"+verilator+seed+{int(definition.get('seed', 1))}",
               f"+llr_stall={int(definition.get('llr_stall', 0))}",
               f"+llr_seed={int(definition.get('seed', 1))}",
               f"+mem_seed={int(definition.get('mem_seed', 1))}"]
    if wrap is not None:
        command.append(f"+tim_wrap={wrap}")
    rate = definition.get("fetch_rate")
    if rate:
        command.append(f"+fetch_rate={int(rate['from_beat'])}")
    if args.deadline_misses:
        command.append(f"+deadline_misses={case / MISS_FILE}")
    if args.reset_sync_hold:
        command.append("+reset_sync_hold")
    if os.environ.get("COVERAGE_DIR"):
        command.append(f"+verilator+coverage+file+{os.environ['COVERAGE_DIR']}/{test}.dat")
    status = run_logged(command, work / "sim.log", args.timeout)
    log = (work / "sim.log").read_text(errors="replace").splitlines()
    print("\n".join(log[-20:]))
    if status is None:
        fail(test, f"simulation time-out after {args.timeout} s")
    if status == 1:
        missed(test, "simulation exit 1")
    if status != 0:
        fail(test, f"simulation exit {status}")
    if any(ERROR_LINE.search(line) for line in log):
        missed(test, "error line in the simulation log")
    results = [line for line in log if not line.startswith("- ") and line.strip()]
    match = PASSED.match(results[-1]) if results else None
    if not match or int(match.group(1)) == 0:
        fail(test, "no closing TEST PASSED line")
    if rate:
        check_rate(test, rate, log)
    if args.deadline_misses:
        judged = [MISS_LINE.match(line) for line in log if line.startswith("- deadline misses:")]
        judged = [match for match in judged if match]
        if len(judged) != 1 or judged[0].group(1) != judged[0].group(2) or judged[0].group(3) != "0":
            fail(test, "the deadline-miss monitor reports no complete judgement")
        if outside:
            missed(test, f"{len(outside)} deadline-miss pulses outside R_k + 11 to O_k - 157")
    if args.reset_sync_hold:
        held = [HOLD_LINE.match(line) for line in log]
        held = [match for match in held if match]
        if len(held) != 1 or held[0].group(1) != held[0].group(2) or held[0].group(1) == "0":
            missed(test, "the synchronized reset was not held high at every fall of rst_n")
    print(f"{test}: PASS")


# Every search erasure of the model, each of which the monitor must see pulse on its cycle, and
# those whose cycle lies outside R_k + 11 to O_k - 157 of their RE
def check_miss_list(test, case):
    path = case / MISS_FILE
    if not path.exists():
        fail(test, f"the model wrote no {MISS_FILE} to judge the deadline-miss pulses with")
    outside = []
    misses = list(records(path, "miss"))
    for fields in misses:
        cycle, index, k, first, last = (int(field) for field in fields[1:6])
        if not first <= cycle <= last:
            print(f"{test}: the deadline miss of symbol {index} RE {k} comes on cycle {cycle}, "
                  f"outside {first} to {last}")
            outside.append(cycle)
    print(f"{test}: {len(misses)} deadline-miss pulses expected")
    return outside


# Read data rate at the block's ports, from the given beat to the last and from the first address
# handshake to the last beat, each over the cycles of its span inclusive
def check_rate(test, rate, log):
    found = [RATE_LINE.match(line) for line in log if line.startswith("- fetch rate:")]
    if len(found) != 1 or found[0] is None:
        fail(test, "no read rate line in the simulation log")
    beats, handshake, from_beat, beat_cycle, last, late, late_by, stalls = (int(field) for field in found[0].groups())
    if stalls:
        fail(test, f"arready was low on {stalls} cycles with arvalid high, so the rate is not the fetch unit's own")
    if beats < from_beat:
        missed(test, f"{beats} read beats, fewer than the {from_beat} the rate is measured from")
    from_rate = (beats - from_beat + 1) / (last - beat_cycle + 1)
    overall = beats / (last - handshake + 1)
    print(f"{test}: {from_rate:.4f} beat per cycle from beat {from_beat} to beat {beats}, {overall:.4f} from "
          f"the first address handshake, {late} bursts started up to {late_by} cycles after their latency")
    if from_rate < float(rate["known_from_beat"]) or overall < float(rate["known_overall"]):
        print(f"{test}: below the known figures {rate['known_from_beat']} and {rate['known_overall']} FAIL")
        sys.exit(LOSS)
    if from_rate < float(rate["target"]):
        missed(test, f"{from_rate:.4f} beat per cycle from beat {from_beat}, below the target of {rate['target']}")


if __name__ == "__main__":
    try:
        main()
    except Exception:
        traceback.print_exc()
        sys.exit(NOT_RUN)
