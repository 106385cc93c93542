#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CELL = re.compile(r"^(\s*cell )(\S+)( \S+)$")


def read_modules(lines):
    modules = {}
    order = []
    head = []
    pending = []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("module "):
                current = line.split()[1]
                modules[current] = {"attributes": pending, "body": []}
                order.append(current)
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            elif order or pending:
                raise SystemExit(f"dedup: unparsed line between modules: '{line}'")
            else:
                head.append(line)
        elif line == "end":
            current = None
        else:
            modules[current]["body"].append(line)
    if current is not None or pending:
        raise SystemExit("dedup: input ends inside a module")
    return head, order, modules


def retyped(body, representative):
    result = []
    for line in body:
        match = CELL.match(line)
        if match and match.group(2) in representative:
            line = match.group(1) + representative[match.group(2)] + match.group(3)
        result.append(line)
    return result


def canonical(body):
    # Internal names ($procmux$745_Y) are numbered across the whole design, so they are replaced
    # by their order of first use. Cell types ($add) are left as they are.
    names = {}
    result = []
    for line in body:
        tokens = line.split(" ")
        for index, token in enumerate(tokens):
            if not token.startswith("$") or (index > 0 and tokens[index - 1] == "cell"):
                continue
            tokens[index] = names.setdefault(token, f"${len(names)}")
        result.append(" ".join(tokens))
    return "\n".join(result)


def main():
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    head, order, modules = read_modules(source.read_text().splitlines())

    # Merge modules of one source module with equal bodies, repeating until no parent changes.
    representative = {}
    while True:
        seen = {}
        merged = False
        for name in order:
            if name in representative:
                continue
            base = name.split("$", 1)[0]
            key = (base, canonical(retyped(modules[name]["body"], representative)))
            if key in seen:
                representative[name] = seen[key]
                merged = True
            else:
                seen[key] = name
        if not merged:
            break

    lines = list(head)
    for name in order:
        if name in representative:
            continue
        lines += modules[name]["attributes"]
        lines.append(f"module {name}")
        lines += retyped(modules[name]["body"], representative)
        lines.append("end")
    target.write_text("\n".join(lines) + "\n")

    kept = len(order) - len(representative)
    print(f"dedup: {len(order)} modules, {len(representative)} merged, {kept} kept")


if __name__ == "__main__":
    main()
