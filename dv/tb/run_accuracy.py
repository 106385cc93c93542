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
# Exit status 1 is a missed figure. A run that measures nothing exits 2, so the test runner never
# takes a crash for the known miss.
MISSED = 1
NOT_MEASURED = 2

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

    rows = []
    failed = 0
    missing_figures = 0
    for key, description, limit, at_most in FIGURES:
        value = results.get(key)
        if not isinstance(value, (int, float)):
            rows.append((description, str(limit), "missing", "FAIL"))
            failed += 1
            missing_figures += 1
            continue
        passed = value <= limit if at_most else value >= limit
        failed += not passed
        rows.append((description, ("<= " if at_most else ">= ") + str(limit), f"{value:.3f}",
                     "PASS" if passed else "FAIL"))
    print_table(rows)
    by_snr = results.get("llr_by_snr", {})
    print("LLRs within 2 LSB per SNR: " + ", ".join(f"{snr} dB {value:.3f}" for snr, value in by_snr.items()))
    for name, load in results.get("load", {}).items():
        print(f"{name}: visits per RE mean {load['visits_mean']:.1f} p99 {load['visits_p99']:.0f}, "
              f"deadline misses {load['deadline_misses']}")
    if status != 0 and not failed:
        print(f"accuracy: model accuracy script exit {status} with every figure met FAIL")
        return NOT_MEASURED
    if status not in (0, MISSED):
        print(f"accuracy: model accuracy script exit {status} FAIL")
        return NOT_MEASURED
    print(f"accuracy: {len(FIGURES) - failed} of {len(FIGURES)} figures met")
    if missing_figures:
        return NOT_MEASURED
    return MISSED if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        sys.exit(NOT_MEASURED)
