import argparse
import json
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

import asd_model
import float_ref
import qr
import stimulus
import top_plan

DEFAULT = top_plan.DEFAULT_CFG
GROUP_RES = 12  # REs that share one channel group at the default group size
LLR_STRIDE = 8  # the floating-point reference is slow at 15 dB, so LLRs are checked on a subset
TARGET_VER = 1e-2
NOT_MEASURED = "not yet measured"

# Requirement figures: limit, and whether the measured value must stay at or below it
FIGURES = {
    "hard_16qam_gap_db": (0.5, True),
    "hard_256qam_gap_db": (1.0, True),
    "llr_within_2lsb": (0.95, False),
}


# RUNS OF THE TOP-LEVEL MODEL

def definition(layers, ports, mods, snr, seed, window=DEFAULT["window"]):
    return {"num_pe": 24, "seed": seed, "symbols": [{
        "slot": 0, "symbol": 0, "strobe": "nr",
        "config": {"layers": layers, "ports": ports, "mods": list(mods) + [0] * (4 - len(mods)),
                   "window": window},
        "channel": {"model": "rayleigh", "snr_db": snr}}]}


def symbol_run(layers, ports, mods, snr, seed, window):
    """One symbol through the bit-exact model with the default budget policy and timeline."""
    model = asd_model.TopModel(definition(layers, ports, mods, snr, seed, window)).run()
    load = model.loads[0]
    size = top_plan.GROUP_SIZES[load.group_size]
    words = {tuser & 0xFFF: (tuser, data) for _, tuser, _, _, data, _, _ in model.expected}
    res = []
    for beat in sorted(model.beats, key=lambda item: item["k"]):
        k = beat["k"]
        group = k // size
        h = np.array([[complex(*quantized(load.h[group][row, col])) for col in range(layers)]
                      for row in range(ports)])
        y = np.array([(beat["sample"][port]["i"] + 1j * beat["sample"][port]["q"]) / 8192.0
                      for port in range(ports)])
        result = model.results.get((0, k))
        decided = None
        if result is not None and not result["erasure"]:
            decided = [0] * layers
            for level in range(layers):
                side = 1 << (result["level_mods"][level] + 1)
                decided[result["perm"][level]] = result["x_ml"][level][0] * side + result["x_ml"][level][1]
        res.append({"k": k, "group": group, "h": h, "y": y, "sent": [int(i) for i in beat["indices"]],
                    "decided": decided, "word": words.get(k), "inv_noise": load.inv_noise[group]})
    load_figures = {"visits": [result["nodes"] for result in model.results.values()],
                    "deadline_misses": model.counters["DEADLINE_MISS"]}
    return res, load_figures


def quantized(value):
    word = stimulus.iq(value)
    return word["i"] / 8192.0, word["q"] / 8192.0


# WORKERS

def hard_task(task):
    """Vector errors of the model and of the floating-point reference over one symbol."""
    kind, snr, seed, window = task
    if kind == "16qam":
        layers, ports, mods = 4, 4, [1, 1, 1, 1]
    else:
        layers, ports, mods = 4, 8, [3, 3, 3, 3]
    res, load_figures = symbol_run(layers, ports, mods, snr, seed, window)
    model_errors = sum(int(re["decided"] != re["sent"]) for re in res)
    reference_errors = 0
    if kind == "16qam":
        for start in range(0, len(res), GROUP_RES):
            batch = res[start:start + GROUP_RES]
            h = np.array([re["h"] for re in batch])
            y = np.array([re["y"] for re in batch])
            reference, _ = float_ref.exhaustive_ml_batch(h, y, mods)
            reference_errors += sum(int([int(v) for v in row] != re["sent"]) for row, re in zip(reference, batch))
    else:
        for re in res:
            decided, _, _ = float_ref.sphere_decode(re["h"], re["y"], mods)
            reference_errors += int([int(v) for v in decided] != re["sent"])
    return kind, snr, len(res), model_errors, reference_errors, load_figures


def llr_task(task):
    """LLR bytes within 2 LSB of clipped floating-point max-log, on every LLR_STRIDE-th RE."""
    snr, seed, window = task
    layers, ports, mods = 4, 8, [3, 3, 3, 3]
    res, load_figures = symbol_run(layers, ports, mods, snr, seed, window)
    scale = DEFAULT["llr_scale"] / 16.0
    within = total = 0
    for re in res[::LLR_STRIDE]:
        sigma2 = 16.0 / max(re["inv_noise"], 1)
        distance = clip_distance(re["inv_noise"])
        x_float, diff = float_ref.clipped_maxlog(re["h"], re["y"], mods, distance)
        bits = np.concatenate([float_ref.constellation(m)[1][x] for m, x in zip(mods, x_float)])
        limit = min(distance / sigma2 * scale, DEFAULT["llr_clip"])
        reference = np.where(bits == 1, 1.0, -1.0) * np.minimum(diff / sigma2 * scale, limit)
        data = re["word"][1] if re["word"] is not None else 0
        fixed = np.array([(data >> (8 * byte)) & 0xFF for byte in range(len(reference))])
        fixed = np.where(fixed >= 128, fixed - 256, fixed)
        within += int(np.sum(np.abs(fixed - reference) <= 2.0))
        total += len(reference)
    return snr, within, total, load_figures


def clip_distance(inv_noise):
    """Stored sigma^2 times the search clip, where the search clips, in the floating-point metric."""
    _, noise = qr.noise_values(inv_noise)
    return noise / 4096.0 * DEFAULT["search_clip"] / 16.0


# CURVES

def crossing(snrs, rates, target=TARGET_VER):
    """SNR at which the vector error rate falls through target, by log-linear interpolation."""
    points = sorted(zip(snrs, rates))
    for (snr_low, rate_low), (snr_high, rate_high) in zip(points, points[1:]):
        if rate_low >= target > rate_high and rate_high > 0:
            slope = (math.log10(rate_high) - math.log10(rate_low)) / (snr_high - snr_low)
            return snr_low + (math.log10(target) - math.log10(rate_low)) / slope
    return None


def run(args):
    tasks = []
    seed = args.seed
    per_symbol = top_plan.DEFAULT_CFG["re_count"]
    hard = {"16qam": (args.snr_16qam, args.vectors_16qam), "256qam": (args.snr_256qam, args.vectors_256qam)}
    for kind, (snrs, count) in hard.items():
        for snr in snrs:
            for _ in range(math.ceil(count / per_symbol)):
                seed += 1
                tasks.append(("hard", (kind, snr, seed, args.window)))
    for snr in args.snr_llr:
        for _ in range(args.symbols_llr):
            seed += 1
            tasks.append(("llr", (snr, seed, args.window)))

    with multiprocessing.Pool(args.jobs) as pool:
        outcomes = pool.map(run_task, tasks, chunksize=1)

    curves = {kind: {} for kind in hard}
    llr_counts = {}
    loads = {}
    for kind, outcome in outcomes:
        if kind == "hard":
            name, snr, vectors, model_errors, reference_errors, load_figures = outcome
            load = loads.setdefault(f"{name} {snr:g} dB", [[], 0])
            entry = curves[name].setdefault(snr, [0, 0, 0])
            entry[0] += vectors
            entry[1] += model_errors
            entry[2] += reference_errors
        else:
            snr, within, total, load_figures = outcome
            load = loads.setdefault(f"llr {snr:g} dB", [[], 0])
            entry = llr_counts.setdefault(snr, [0, 0])
            entry[0] += within
            entry[1] += total
        load[0] += load_figures["visits"]
        load[1] += load_figures["deadline_misses"]

    results = {"curves": {}, "llr_by_snr": {}}
    for name, key in (("16qam", "hard_16qam_gap_db"), ("256qam", "hard_256qam_gap_db")):
        snrs = sorted(curves[name])
        model_rates = [curves[name][snr][1] / curves[name][snr][0] for snr in snrs]
        reference_rates = [curves[name][snr][2] / curves[name][snr][0] for snr in snrs]
        results["curves"][name] = {"snr_db": snrs, "vectors": [curves[name][snr][0] for snr in snrs],
                                   "model_ver": model_rates, "reference_ver": reference_rates}
        model_snr = crossing(snrs, model_rates)
        reference_snr = crossing(snrs, reference_rates)
        if model_snr is None or reference_snr is None:
            results[key] = NOT_MEASURED
        else:
            results[key] = model_snr - reference_snr
    within = sum(entry[0] for entry in llr_counts.values())
    total = sum(entry[1] for entry in llr_counts.values())
    results["llr_within_2lsb"] = within / total if total else NOT_MEASURED
    results["llr_by_snr"] = {str(snr): entry[0] / entry[1] for snr, entry in sorted(llr_counts.items())}
    results["load"] = {name: {"visits_mean": float(np.mean(visits)), "visits_p99": float(np.percentile(visits, 99)),
                              "deadline_misses": misses}
                       for name, (visits, misses) in loads.items()}
    return results


def run_task(task):
    kind, arguments = task
    if kind == "hard":
        return kind, hard_task(arguments)
    return kind, llr_task(arguments)


def report(results):
    print(f"{'figure':<22} {'target':>8} {'measured':>18}  result")
    failed = 0
    for key, (limit, at_most) in FIGURES.items():
        value = results.get(key, NOT_MEASURED)
        if isinstance(value, (int, float)):
            passed = value <= limit if at_most else value >= limit
            shown = f"{value:.3f}"
        else:
            passed = False
            shown = str(value)
        failed += not passed
        print(f"{key:<22} {('<= ' if at_most else '>= ') + str(limit):>8} {shown:>18}  {'PASS' if passed else 'FAIL'}")
    print("llr_within_2lsb per SNR: " + ", ".join(f"{snr} dB {value:.3f}"
                                                 for snr, value in results["llr_by_snr"].items()))
    for name, load in results["load"].items():
        print(f"{name}: visits per RE mean {load['visits_mean']:.1f} p99 {load['visits_p99']:.0f}, "
              f"deadline misses {load['deadline_misses']}")
    for name, curve in results["curves"].items():
        print(f"{name}: " + ", ".join(f"{snr} dB model {m:.4f} reference {r:.4f}"
                                      for snr, m, r in zip(curve["snr_db"], curve["model_ver"],
                                                           curve["reference_ver"])))
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", help="JSON results file")
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--jobs", type=int, default=multiprocessing.cpu_count())
    parser.add_argument("--vectors-16qam", type=int, default=20000)
    parser.add_argument("--vectors-256qam", type=int, default=4000)
    parser.add_argument("--symbols-llr", type=int, default=1)
    parser.add_argument("--window", type=int, default=DEFAULT["window"], help="budget window N of every symbol")
    parser.add_argument("--snr-16qam", type=float, nargs="+", default=[16.0, 18.0, 20.0, 22.0, 24.0])
    parser.add_argument("--snr-256qam", type=float, nargs="+", default=[24.0, 26.0, 28.0, 30.0, 32.0])
    parser.add_argument("--snr-llr", type=float, nargs="+", default=[15.0, 20.0, 25.0, 30.0, 35.0])
    args = parser.parse_args()
    started = time.time()
    results = run(args)
    results["seconds"] = round(time.time() - started, 1)
    failed = report(results)
    if args.out:
        Path(args.out).write_text(json.dumps(results, indent=2) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
