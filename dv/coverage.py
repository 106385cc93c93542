#!/usr/bin/env python3

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DATA = ROOT / "build" / "coverage" / "data"
MERGED = ROOT / "build" / "coverage" / "merged.dat"
MISSED = ROOT / "build" / "coverage" / "missed.txt"
EXCLUDE = ROOT / "dv" / "coverage_exclude.txt"
PLAN = ROOT / "doc" / "verification.rst"
TARGET = 90.0

POINT = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(\S+?)(?::(\d+)-(\d+))?\s+(\S.*)$")
PLAN_COVER = re.compile(r"``(c_[a-z0-9_]+)``")

# The port cover points count only in the top-level testbench, because the checker's own
# self-test drives its inputs without a design behind them.
COVER_SCOPE = "tb_asd_top."


def fail(message):
    print(f"coverage: {message} FAIL")
    sys.exit(1)


def read_exclusions():
    if not EXCLUDE.exists():
        fail(f"{EXCLUDE.relative_to(ROOT)} is missing")
    exclusions = []
    for number, line in enumerate(EXCLUDE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            fail(f"{EXCLUDE.name}:{number}: expected '<path>[:<first>-<last>] <reason>'")
        pattern, first, last, reason = match.groups()
        lines = range(int(first), int(last) + 1) if first else None
        exclusions.append([pattern, lines, reason, 0])
    return exclusions


def excluded(exclusions, path, line=None):
    for exclusion in exclusions:
        pattern, lines, _, _ = exclusion
        if fnmatch.fnmatch(path, pattern) and (lines is None or line in lines):
            exclusion[3] += 1
            return True
    return False


def spans(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def main():
    parser = argparse.ArgumentParser(description="Merge and judge the coverage of a test run.")
    parser.add_argument("--target", type=float, default=TARGET, help="percent of lines and branches")
    args = parser.parse_args()

    # MERGE
    files = sorted(DATA.glob("**/*.dat"))
    if not files:
        fail(f"no coverage data under {DATA.relative_to(ROOT)}")
    result = subprocess.run(["verilator_coverage", "--write", str(MERGED), *map(str, files)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not MERGED.exists():
        print(result.stdout + result.stderr)
        fail("verilator_coverage could not merge the data")
    print(f"coverage: {len(files)} data files merged into {MERGED.relative_to(ROOT)}")

    # PARSE
    points = defaultdict(int)
    for number, line in enumerate(MERGED.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"{MERGED.name}:{number}: unparsed line '{line[:80]}'")
        fields = {}
        for pair in match.group(1).split("\x01"):
            if pair:
                key, _, value = pair.partition("\x02")
                fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            fail(f"{MERGED.name}:{number}: point without file, line or type")
        # Instances of one source point are merged, so a line is hit if any instance hits it.
        key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""),
               fields.get("o", ""), fields.get("S", fields["l"]),
               fields.get("h", "") if fields["t"] == "user" else "")
        points[key] += int(match.group(2))

    # LINES AND BRANCHES
    exclusions = read_exclusions()
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    covers = defaultdict(int)
    outside = set()
    for (kind, path, line, column, label, span, scope), count in points.items():
        if kind == "user":
            if scope.startswith(COVER_SCOPE):
                covers[label] += count
            continue
        if excluded(exclusions, path):
            continue
        if not path.startswith("rtl/"):
            outside.add(path)
            continue
        if kind == "line":
            for source_line in spans(span):
                if not excluded(exclusions, path, source_line):
                    lines[path][source_line] = lines[path].get(source_line, 0) + count
        elif kind == "branch":
            if not excluded(exclusions, path, line):
                branch = (line, column, label)
                branches[path][branch] = branches[path].get(branch, 0) + count
        else:
            fail(f"point of unknown type '{kind}' in {path}:{line}")

    measured = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("**/*.sv"))
    measured = [path for path in measured if not excluded(exclusions, path)]
    errors = [f"{path} has no coverage points" for path in measured
              if path not in lines and path not in branches]
    errors += [f"{path} is outside rtl/ and not excluded" for path in sorted(outside)]
    errors += [f"exclusion '{pattern}' matches nothing" for pattern, _, _, hits in exclusions
               if hits == 0]

    # REPORT
    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    def figure_text(hit, total):
        return f"{percent(hit, total):6.1f}% {total:5}" if total else f"{'-':>7} {total:5}"

    print(f"{'file':<32} {'lines':>13} {'branches':>13}")
    totals = [0, 0, 0, 0]
    with open(MISSED, "w") as missed:
        for path in measured:
            line_hit = sum(1 for count in lines[path].values() if count)
            branch_hit = sum(1 for count in branches[path].values() if count)
            figures = (line_hit, len(lines[path]), branch_hit, len(branches[path]))
            totals = [total + figure for total, figure in zip(totals, figures)]
            print(f"{path.removeprefix('rtl/'):<32} {figure_text(*figures[:2])}"
                  f" {figure_text(*figures[2:])}")
            for source_line, count in sorted(lines[path].items()):
                if not count:
                    missed.write(f"{path}:{source_line}: line\n")
            for (source_line, column, label), count in sorted(branches[path].items()):
                if not count:
                    missed.write(f"{path}:{source_line}: {label} branch (column {column})\n")
    line_percent = percent(*totals[:2])
    branch_percent = percent(*totals[2:])
    print(f"{'total':<32} {figure_text(*totals[:2])} {figure_text(*totals[2:])}")
    print(f"coverage: lines and branches not hit are listed in {MISSED.relative_to(ROOT)}")

    # COVER POINTS OF THE TEST PLAN
    names = sorted(set(PLAN_COVER.findall(PLAN.read_text())))
    if not names:
        errors.append(f"no cover point named in {PLAN.relative_to(ROOT)}")
    for name in names:
        if name not in covers:
            errors.append(f"cover point {name} has no data in the top-level tests")
            continue
        print(f"cover {name:<34} {covers[name]:>10}")
        if covers[name] == 0:
            errors.append(f"cover point {name} is never hit")

    if line_percent < args.target:
        errors.append(f"lines {line_percent:.1f}% below {args.target:.0f}%")
    if branch_percent < args.target:
        errors.append(f"branches {branch_percent:.1f}% below {args.target:.0f}%")
    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(names)} cover points, {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
