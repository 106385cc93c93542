#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# Checkers, binds, simulation models and defines are for simulation only.
UNSYNTHESIZED = re.compile(r"\s*(#|$|\+define|rtl/chk/|dv/bind/|rtl/sim_models/)")


def synthesized(file_list):
    return [line.strip() for line in Path(file_list).read_text().splitlines()
            if not UNSYNTHESIZED.match(line)]


# File lists name their files from the root of the repository, which is the folder make runs in.
def main():
    if len(sys.argv) != 2:
        print("usage: synth_files.py <file list>", file=sys.stderr)
        return 1
    file_list = Path(sys.argv[1])
    if not file_list.is_file():
        print(f"synth_files: file list {file_list} missing FAIL", file=sys.stderr)
        return 1
    print(" ".join(str(Path.cwd() / name) for name in synthesized(file_list)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
