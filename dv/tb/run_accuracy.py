#!/usr/bin/env python3

import json
import subprocess
import sys
import traceback
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
ACCURACY_SCRIPT = ROOT / "dv" / "model" / "accuracy.py"
RESULTS = ROOT / "build" / "accuracy" / "results.json"
NEEDED_RTL = ("asd_top.sv", "asd_pe_array.sv")
# The test runner takes exit status 1 for the known miss of the known-issues list, so only an LLR
# figure between its recorded value and its target exits 1. Any other missed figure exits 3, and a
# run that measures nothing exits 2.
PASSED = 0
KNOWN_MISS = 1
NOT_MEASURED = 2
MISSED = 3

# Requirement figures: key in the results file, description, limit, and whether the
# measured value must stay at or below the limit (True) or reach it (False).
FIGURES = (
    ("hard_16qam_gap_db", "4x4 16-QAM hard decision, gap to exhaustive ML at VER 1e-2 (dB)",
     0.5, True),
    ("hard_256qam_gap_db",
     "4-layer 256-QAM hard decision, gap to the floating-point sphere decoder at VER 1e-2 (dB)",
     1.0, True),
    ("llr_within_2lsb", "default-budget LLRs within 2 LSB of clipped max-log (fraction of bits)",
     0.95, False),
)
LLR_KEY = "llr_within_2lsb"
# LLR figure of the known-issues entry, kept to three places, so the measured fraction is
# compared with it as printed
LLR_RECORDED = 0.937

MEANING = {
    PASSED: "every figure met",
    KNOWN_MISS: f"LLR figure missed at or above its recorded {LLR_RECORDED}, known",
    NOT_MEASURED: "a figure not measured",
    MISSED: "a figure missed beyond the known issues",
}


def judge(results):
    """Table rows and exit status of the figures in a results object."""
    rows = []
    statuses = []
    for key, description, limit, at_most in FIGURES:
        target = ("<= " if at_most else ">= ") + str(limit)
        value = results.get(key)
        if not isinstance(value, (int, float)):
            rows.append((description, target, "missing" if value is None else str(value), "FAIL"))
            statuses.append(NOT_MEASURED)
            continue
        if value <= limit if at_most else value >= limit:
            rows.append((description, target, f"{value:.3f}", "PASS"))
            statuses.append(PASSED)
        elif key == LLR_KEY and round(value, 3) >= LLR_RECORDED:
            rows.append((description, target, f"{value:.3f}", f"FAIL, known (recorded {LLR_RECORDED})"))
            statuses.append(KNOWN_MISS)
        else:
            verdict = f"FAIL, below recorded {LLR_RECORDED}" if key == LLR_KEY else "FAIL"
            rows.append((description, target, f"{value:.3f}", verdict))
            statuses.append(MISSED)

    if NOT_MEASURED in statuses:
        return rows, NOT_MEASURED
    return rows, max(statuses)


def print_table(rows):
    width = max(len(row[0]) for row in rows)
    print(f"{'figure':<{width}}  {'target':>8}  {'measured':>16}  result")
    for description, target, measured, result in rows:
        print(f"{description:<{width}}  {target:>8}  {measured:>16}  {result}")


def main():
    missing = [name for name in NEEDED_RTL if not (ROOT / "rtl" / name).exists()]
    if missing:
        print_table([(description, ("<= " if at_most else ">= ") + str(limit), "not yet measured",
                      "FAIL") for _, description, limit, at_most in FIGURES])
        print(f"accuracy: {', '.join(missing)} not in rtl/, figures not yet measured FAIL")
        return NOT_MEASURED
    if not ACCURACY_SCRIPT.exists():
        print(f"accuracy: {ACCURACY_SCRIPT.relative_to(ROOT)} does not exist FAIL")
        return NOT_MEASURED

    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    RESULTS.unlink(missing_ok=True)
    # Further options (--window, --jobs) go to the model script as they are
    status = subprocess.run([sys.executable, str(ACCURACY_SCRIPT), "--out", str(RESULTS)] + sys.argv[1:],
                            cwd=ROOT).returncode
    # The script exits 1 when a figure is missed, so only a missing results file is a crash.
    if not RESULTS.exists():
        print(f"accuracy: model accuracy script exit {status}, no results FAIL")
        return NOT_MEASURED
    results = json.loads(RESULTS.read_text())

    rows, status_figures = judge(results)
    print_table(rows)
    by_snr = results.get("llr_by_snr", {})
    print("LLRs within 2 LSB per SNR: " + ", ".join(f"{snr} dB {value:.3f}" for snr, value in by_snr.items()))
    for name, load in results.get("load", {}).items():
        print(f"{name}: visits per RE mean {load['visits_mean']:.1f} p99 {load['visits_p99']:.0f}, "
              f"deadline misses {load['deadline_misses']}")
    met = sum(row[3] == "PASS" for row in rows)
    if status != 0 and met == len(FIGURES):
        print(f"accuracy: model accuracy script exit {status} with every figure met FAIL")
        return NOT_MEASURED
    if status not in (0, 1):
        print(f"accuracy: model accuracy script exit {status} FAIL")
        return NOT_MEASURED
    print(f"accuracy: {met} of {len(FIGURES)} figures met, exit {status_figures} ({MEANING[status_figures]})")
    return status_figures


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        sys.exit(NOT_MEASURED)
