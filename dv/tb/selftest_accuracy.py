#!/usr/bin/env python3

import contextlib
import io
import json
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_accuracy  # noqa: E402

# Stand-in for the model script. It writes the results of its case file, if any, and exits with
# the status given there.
STAND_IN = """import json
import sys
from pathlib import Path

case = json.loads((Path(__file__).parent / "case.json").read_text())
if case["results"] is not None:
    Path(sys.argv[sys.argv.index("--out") + 1]).write_text(json.dumps(case["results"]))
sys.exit(case["status"])
"""

# Requirement targets: 16-QAM gap, 256-QAM gap (dB, at most) and LLR fraction (at least)
GAP_16QAM = 0.5
GAP_256QAM = 1.0
LLR_FRACTION = 0.95

# Name, 16-QAM gap, 256-QAM gap, LLR fraction and the exit status the runner must give
CASES = (
    ("every figure met", -0.008, 0.000, 0.960, 0),
    ("every figure on its target", 0.5, 1.0, 0.95, 0),
    ("LLR at the recorded figure", -0.008, 0.000, 0.937, 1),
    ("LLR printed as the recorded figure", -0.008, 0.000, 0.9366, 1),
    ("LLR just below its target", 0.3, 0.8, 0.949, 1),
    ("LLR below the recorded figure", -0.008, 0.000, 0.93, 3),
    ("LLR printed below the recorded figure", -0.008, 0.000, 0.9364, 3),
    ("every figure far off", 3.0, 2.0, 0.5, 3),
    ("both gaps missed, LLR known", 3.0, 2.0, 0.937, 3),
    ("both gaps missed, LLR met", 3.0, 2.0, 0.96, 3),
    ("16-QAM gap missed alone", 0.6, 0.000, 0.96, 3),
    ("16-QAM gap missed, LLR known", 0.6, 0.000, 0.94, 3),
    ("256-QAM gap missed, LLR known", -0.008, 1.2, 0.94, 3),
    ("16-QAM gap not measured", "not yet measured", 0.000, 0.94, 2),
    ("LLR not a number", -0.008, 0.000, float("nan"), 3),
)


def model_status(gap_16qam, gap_256qam, llr):
    """Exit status of the model script, 1 when a figure misses its target."""
    met = (isinstance(gap_16qam, float) and gap_16qam <= GAP_16QAM and gap_256qam <= GAP_256QAM
           and llr >= LLR_FRACTION)
    return 0 if met else 1


def run_case(folder, results, status):
    (folder / "case.json").write_text(json.dumps({"results": results, "status": status}))
    run_accuracy.ACCURACY_SCRIPT = folder / "accuracy.py"
    run_accuracy.RESULTS = folder / "results.json"
    sys.argv = [sys.argv[0]]
    output = io.StringIO()
    with contextlib.redirect_stdout(output):
        code = run_accuracy.main()
    return code, output.getvalue()


def figure_lines(output):
    """Table line of each figure, in the order of the runner's figures."""
    lines = output.splitlines()
    found = []
    for _, description, _, _ in run_accuracy.FIGURES:
        matches = [line for line in lines if line.startswith(description)]
        found.append(matches[0] if len(matches) == 1 else None)
    return found


def main():
    failures = []
    checks = 0
    with tempfile.TemporaryDirectory() as name:
        folder = Path(name)
        (folder / "accuracy.py").write_text(STAND_IN)

        # FIGURES
        for case, gap_16qam, gap_256qam, llr, expected in CASES:
            results = {"hard_16qam_gap_db": gap_16qam, "hard_256qam_gap_db": gap_256qam,
                       "llr_within_2lsb": llr, "llr_by_snr": {}, "load": {}}
            code, output = run_case(folder, results, model_status(gap_16qam, gap_256qam, llr))
            checks += 1
            if code != expected:
                known = ", the known miss" if code == 1 else ""
                failures.append(f"{case}: exit {code}{known}, expected {expected}")

            verdicts = (isinstance(gap_16qam, float) and gap_16qam <= GAP_16QAM,
                        gap_256qam <= GAP_256QAM, llr >= LLR_FRACTION)
            targets = (f"<= {GAP_16QAM}", f"<= {GAP_256QAM}", f">= {LLR_FRACTION}")
            for line, target, met in zip(figure_lines(output), targets, verdicts):
                checks += 1
                if line is None:
                    failures.append(f"{case}: a figure has no line of its own")
                elif target not in line or ("PASS" in line) != met or ("FAIL" in line) == met:
                    failures.append(f"{case}: figure line '{line}' without {target} and its verdict")

        # RUNS THAT MEASURE NOTHING
        for case, results, status in (
                ("no results file", None, 2),
                ("results file with exit 1 and every figure met",
                 {"hard_16qam_gap_db": 0.0, "hard_256qam_gap_db": 0.0, "llr_within_2lsb": 0.99}, 1),
                ("LLR figure missing",
                 {"hard_16qam_gap_db": 0.0, "hard_256qam_gap_db": 0.0}, 1)):
            code, _ = run_case(folder, results, status)
            checks += 1
            if code != 2:
                failures.append(f"{case}: exit {code}, expected 2")

    for failure in failures:
        print(f"accuracy verdict: {failure}")
    print(f"accuracy verdict: {checks - len(failures)} of {checks} checks {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
