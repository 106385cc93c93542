import argparse
import copy
import json
import sys
from pathlib import Path

import asd_model
import schedule

ROOT = Path(__file__).resolve().parents[2]
DEFINITIONS = ROOT / "dv" / "tests" / "cases" / "top"


class WatchedDispatcher(schedule.Dispatcher):
    """The model's dispatcher with the peak ready-queue occupancy kept."""

    made = []

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.peak = 0
        WatchedDispatcher.made.append(self)

    def cycle(self, t, *args, **kwargs):
        self.peak = max(self.peak, len(self.queue))
        return super().cycle(t, *args, **kwargs)


def with_window(definition, window):
    """The definition with N written on the first symbol and on every symbol that sets it."""
    definition = copy.deepcopy(definition)
    for position, spec in enumerate(definition["symbols"]):
        if position == 0:
            spec.setdefault("config", {})["window"] = window
        elif "window" in spec.get("config", {}):
            spec["config"]["window"] = window
    return definition


def measure(definition):
    WatchedDispatcher.made.clear()
    model = asd_model.TopModel(definition).run()
    dispatcher = WatchedDispatcher.made[-1]
    budgets = [grant["budget"] for grant in dispatcher.grants]
    return {"credits_applied": dispatcher.pool.counts.get("pool_credit_applied", 0),
            "dispatched": len(dispatcher.grants),
            "raised": sum(1 for grant in dispatcher.grants if grant["budget"] > grant["allowance"]),
            "budget_mean": round(sum(budgets) / max(1, len(budgets)), 1), "budget_max": max(budgets, default=0),
            "nodes_from_pool": model.model_counts.get("nodes_from_pool", 0), "peak_queue": dispatcher.peak,
            "deadline_miss": model.counters["DEADLINE_MISS"], "erasures": model.counters["ERASURES"]}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", help="top-level test definition in dv/tests/cases/top")
    parser.add_argument("windows", nargs="*", type=int, help="N for every symbol; none runs the definition as it is")
    args = parser.parse_args()
    schedule.Dispatcher = WatchedDispatcher
    definition = json.loads((DEFINITIONS / f"{args.test}.json").read_text())
    for window in args.windows or [None]:
        run = definition if window is None else with_window(definition, window)
        print(json.dumps(dict({"test": args.test, "window": window}, **measure(run))), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
