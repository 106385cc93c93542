"""Search vectors from the jobs that the reference model dispatches in a top-level test."""
import argparse
import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import asd_model  # noqa: E402
import gen_vectors  # noqa: E402
import search  # noqa: E402


def dispatched_starts(definition):
    # The model runs each dispatched search through search.run_search, so the
    # starts are recorded by wrapping that call for the length of one run.
    starts = []
    run_search = search.run_search

    def recording(start):
        starts.append(start)
        return run_search(start)

    asd_model.search.run_search = recording
    try:
        asd_model.TopModel(definition).run()
    finally:
        asd_model.search.run_search = run_search
    return starts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("definition", type=Path)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seq", type=int, action="append", default=[],
                        help="job to write again with each budget of --budgets")
    parser.add_argument("--budgets", default="", help="comma-separated node budgets")
    args = parser.parse_args()

    definition = json.loads(args.definition.read_text())
    starts = dispatched_starts(definition)
    budgets = [int(b) for b in args.budgets.split(",") if b]

    # Jobs as dispatched, then the chosen jobs at the extra budgets
    chosen = []
    for start in starts:
        if start["job"]["seq"] in args.seq:
            chosen += [dict(start, budget=budget) for budget in budgets]
    if args.seq and not chosen:
        print(f"gen_top_jobs: no job with sequence number {args.seq}", file=sys.stderr)
        return 1

    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as out:
        out.write(f"# written by dv/unit/pe/gen_top_jobs.py from {args.definition.name}: "
                  "pe_start_t result_t cycles\n")
        for start in starts + chosen:
            result, cycles, _ = search.run_search(start)
            out.write(f"{gen_vectors.hex_of('pe_start_t', start)} {gen_vectors.hex_of('result_t', result)} "
                      f"{cycles}\n")
    print(f"gen_top_jobs: {len(starts) + len(chosen)} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
