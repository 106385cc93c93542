#!/usr/bin/env python3

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from table import HEADER, read_table, write_row  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
TESTS_LIST = ROOT / "dv" / "tests.list"
TOP_TEST = "top_one_pe"

SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|\.|\)|end\b|begin\b|else\s*(begin)?\s*$|import\b|module\b|endmodule\b|"
    r"package\b|endpackage\b|function\b|endfunction\b|task\b|endtask\b|typedef\b|localparam\b|"
    r"parameter\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|int\b|integer\b|genvar\b|bit\b|"
    r"always\w*\b|initial\b|generate\b|endgenerate\b|case\b|unique\b|endcase\b|default\s*:\s*$|"
    r"for\s*\(|[a-z_]+_t\b|[a-z_]+_e\b|asd_\w+\b|u_\w+\s*\()")
CONTROL = re.compile(r"\bif\s*\(|\?|==|!=|&&|\|\||\s[<>]=?\s.*;|\b\w*(valid|ready|busy|pop|push|free|"
                     r"enable|state|count|ptr|last|start|done|abort|flush|full|empty|hit|miss|drop|lost|"
                     r"seen)\w*\s*(\[[^]]*\]\s*)*(<=|=)")
RESET_ONLY = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")

# Fixed operator list, tried in this order from a seeded start for each line
OPERATORS = [
    ("swap == and !=", r"==", "!="),
    ("swap != and ==", r"!=", "=="),
    ("< to <=", r"(?<= )<(?= )", "<="),
    ("> to >=", r"(?<= )>(?= )", ">="),
    ("<= to <", r"(?<= )<=(?= )", "<"),
    (">= to >", r"(?<= )>=(?= )", ">"),
    ("+ to -", r"(?<= )\+(?= )", "-"),
    ("- to +", r"(?<= )-(?= )", "+"),
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
    ("& to |", r"(?<= )&(?= )", "|"),
    ("| to &", r"(?<= )\|(?= )", "&"),
    ("constant off by one", r"\b(\d+)'([dh])([0-9a-fA-F]+)\b", None),
    ("inverted condition", r"\bif\s*\((.*)\)(\s*begin)?\s*$", None),
    ("dropped enable", r"\bif\s*\((.*)\)(\s*begin)?\s*$", None),
    ("1'b1 and 1'b0 swapped", r"1'b[01]", None),
]


def search_window(text):
    # Operators are looked for in the condition of an if, or right of the assignment, so
    # that a nonblocking <= stays.
    condition = re.match(r"\s*(else\s+)?if\s*\(", text)
    if condition:
        depth = 1
        for index in range(condition.end(), len(text)):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            if depth == 0:
                return condition.end(), index
        return condition.end(), len(text)
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    return (match.end() if match else 0), len(text)


def mutate(text, operator):
    name, pattern, replacement = operator
    start, end = (0, len(text)) if name in ("inverted condition", "dropped enable") else \
        search_window(text)
    match = re.compile(pattern).search(text, start, end)
    if not match:
        return None
    if name == "constant off by one":
        width, base, digits = match.groups()
        value = int(digits, 16 if base == "h" else 10)
        new = value + 1 if value + 1 < (1 << int(width)) else value - 1
        replacement = f"{width}'{base}{new:x}" if base == "h" else f"{width}'{base}{new}"
    elif name == "inverted condition":
        replacement = f"if (!({match.group(1)})){match.group(2) or ''}"
    elif name == "dropped enable":
        replacement = f"if (1'b1){match.group(2) or ''}"
    elif name == "1'b1 and 1'b0 swapped":
        replacement = "1'b0" if match.group(0) == "1'b1" else "1'b1"
    return text[:match.start()] + replacement + text[match.end():]


def unit_tests():
    # Each RTL file goes to the unit test with the smallest file list that holds it. A unit
    # test that replaces a design module with its own stand-in (pe_array has a dummy asd_pe)
    # is taken only when no other holds the file, because the stand-in may be the only user.
    owners = {}
    for line in TESTS_LIST.read_text().splitlines():
        match = re.match(r"^(\S+)\s.*\bmake unit-(\S+)\s*$", line)
        if not match:
            continue
        test, unit = match.groups()
        entries = [entry.strip() for entry in (ROOT / "dv" / "unit" / unit / "files.f").read_text()
                   .splitlines()]
        files = [entry for entry in entries if entry.startswith("rtl/")]
        stand_in = any(re.match(r"dv/unit/.*/asd_\w+\.sv$", entry) for entry in entries)
        for path in files:
            rank = (stand_in, len(files))
            if path not in owners or rank < owners[path][1]:
                owners[path] = (test, rank)
    return {path: test for path, (test, _) in owners.items()}


def random_source(seed, path):
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(candidates, count, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("".join(f"{candidate}\n" for candidate in candidates))
        listing.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", listing.name],
                                capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--count", type=int, default=30, help="half control, half data")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--files", nargs="*", help="RTL files to draw from (default every unit)")
    args = parser.parse_args()

    rows = read_table(args.table) if args.table.exists() else []
    taken = {(row["file"], int(row["line"])) for row in rows}
    owners = unit_tests()
    paths = args.files or sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("asd_*.sv"))

    # ELIGIBLE LINES
    pools = {"control": [], "data": []}
    for path in paths:
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            if SKIP_LINE.match(text) or RESET_ONLY.search(text) or (path, number) in taken or \
                    not text.rstrip().endswith((";", "begin", ")")):
                continue
            if not any(mutate(text, operator) for operator in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pools[kind].append(f"{path}:{number}")

    # DRAW
    build = ROOT / "build" / "mutants"
    build.mkdir(parents=True, exist_ok=True)
    source = build / f"random_source_{args.seed}"
    random_source(args.seed, source)
    drawn = []
    for kind, share in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        picks = shuffled(pools[kind], share, source)
        if len(picks) < share:
            sys.exit(f"only {len(picks)} eligible {kind} lines")
        drawn += [(kind, pick) for pick in picks]

    # FAULTS
    chooser = random.Random(args.seed)
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_rows = []
    for kind, pick in drawn:
        path, number = pick.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        first = chooser.randrange(len(OPERATORS))
        for step in range(len(OPERATORS)):
            operator = OPERATORS[(first + step) % len(OPERATORS)]
            new_text = mutate(text, operator)
            if new_text and new_text != text:
                break
        new_rows.append({"id": f"M{next_id:02d}", "unit": Path(path).stem, "file": path,
                         "line": number, "kind": kind, "test": owners.get(path, TOP_TEST),
                         "old": text.strip(), "new": new_text.strip(), "result": "not run"})
        next_id += 1

    new_table = not args.table.exists()
    with open(args.table, "a") as table:
        if new_table:
            table.write(HEADER)
        for row in new_rows:
            write_row(table, row)
    print(f"{len(new_rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
