import argparse
import json
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

import float_ref
import llr
import qr
import rotate
import search
import stimulus
import top_plan

DEFAULT = top_plan.DEFAULT_CFG
GROUP_RES = 12  # REs that share one channel, as in a group of 12 subcarriers
TARGET_VER = 1e-2
NOT_MEASURED = "not yet measured"

# Requirement figures: limit, and whether the measured value must stay at or below it
FIGURES = {
    "hard_16qam_gap_db": (0.5, True),
    "hard_256qam_gap_db": (1.0, True),
    "llr_within_2lsb": (0.95, False),
}


# FIXED-POINT DETECTION

def fixed_group(h, power, layers, ports):
    item = stimulus.qr_item(h, stimulus.inv_noise_code(power), layers, ports, 1)
    return qr.sorted_qr(item)


def fixed_detect(group, y, cfg, budget):
    """Hard decision (indices per original layer) and the LLR word of the bit-exact model."""
    sample = stimulus.sample_vector(y)
    job = rotate.form_job(group, sample, cfg, 1, 0, 0, 0, 0)
    result, _, _ = search.run_search({"job": job, "budget": budget, "search_mode": cfg["search_mode"],
                                      "kbest_k": cfg["kbest_k"]})
    decided = [0] * cfg["layers"]
    for level in range(cfg["layers"]):
        side = 1 << (result["level_mods"][level] + 1)
        decided[group["perm"][level]] = result["x_ml"][level][0] * side + result["x_ml"][level][1]
    return decided, result, llr.llr_word(result, cfg)


def config(layers, ports, mods):
    cfg = dict(DEFAULT)
    cfg.update(layers=layers, ports=ports, mods=list(mods) + [0] * (4 - len(mods)))
    return cfg


# WORKERS

def hard_chunk(task):
    """Vector errors of the model and of the floating-point reference for one chunk."""
    kind, snr, count, seed = task
    rng = np.random.default_rng(seed)
    if kind == "16qam":
        layers, ports, mods = 4, 4, [1, 1, 1, 1]
    else:
        layers, ports, mods = 4, 8, [3, 3, 3, 3]
    cfg = config(layers, ports, mods)
    power = stimulus.noise_power(snr, layers)
    model_errors = reference_errors = vectors = 0
    while vectors < count:
        h = stimulus.channel_matrix(rng, ports, layers)
        group = fixed_group(h, power, layers, ports)
        batch = min(GROUP_RES, count - vectors)
        sent, received = [], []
        for _ in range(batch):
            indices, y = stimulus.transmit(rng, h, mods, power)
            sent.append(indices)
            received.append(y)
            decided, _, _ = fixed_detect(group, y, cfg, DEFAULT["allowance"])
            model_errors += int(decided != [int(i) for i in indices])
        if kind == "16qam":
            reference, _ = float_ref.exhaustive_ml_batch(np.repeat(h[None], batch, axis=0), np.array(received), mods)
            for row, indices in zip(reference, sent):
                reference_errors += int([int(value) for value in row] != [int(i) for i in indices])
        else:
            for y, indices in zip(received, sent):
                decided, _, _ = float_ref.sphere_decode(h, y, mods)
                reference_errors += int([int(value) for value in decided] != [int(i) for i in indices])
        vectors += batch
    return kind, snr, vectors, model_errors, reference_errors


def llr_chunk(task):
    """LLR bits of the default configuration within 2 LSB of clipped floating-point max-log."""
    snr, count, seed = task
    rng = np.random.default_rng(seed)
    layers, ports, mods = 4, 8, [3, 3, 3, 3]
    cfg = config(layers, ports, mods)
    power = stimulus.noise_power(snr, layers)
    clip_llr = min(cfg["search_clip"] / 16.0 * cfg["llr_scale"] / 16.0, cfg["llr_clip"])
    within = total = vectors = 0
    while vectors < count:
        h = stimulus.channel_matrix(rng, ports, layers)
        group = fixed_group(h, power, layers, ports)
        sigma2 = 16.0 / group["inv_noise"]
        for _ in range(min(GROUP_RES, count - vectors)):
            _, y = stimulus.transmit(rng, h, mods, power)
            _, result, word = fixed_detect(group, y, cfg, DEFAULT["allowance"])
            x_float, diff = float_ref.single_tree_search(h, y, mods, clip=cfg["search_clip"] / 16.0 * sigma2)
            bits = np.concatenate([float_ref.constellation(m)[1][x] for m, x in zip(mods, x_float)])
            reference = np.where(bits == 1, 1.0, -1.0) * np.minimum(diff / sigma2 * cfg["llr_scale"] / 16.0, clip_llr)
            fixed = [(word["data"] >> (8 * byte)) & 0xFF for byte in range(len(reference))]
            fixed = np.array([value - 256 if value >= 128 else value for value in fixed])
            within += int(np.sum(np.abs(fixed - reference) <= 2.0))
            total += len(reference)
            vectors += 1
    return snr, within, total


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
    chunk = args.chunk
    seed = args.seed
    hard = {"16qam": (args.snr_16qam, args.vectors_16qam), "256qam": (args.snr_256qam, args.vectors_256qam)}
    for kind, (snrs, count) in hard.items():
        for snr in snrs:
            for start in range(0, count, chunk):
                seed += 1
                tasks.append(("hard", (kind, snr, min(chunk, count - start), seed)))
    for snr in args.snr_llr:
        for start in range(0, args.vectors_llr, chunk):
            seed += 1
            tasks.append(("llr", (snr, min(chunk, args.vectors_llr - start), seed)))

    with multiprocessing.Pool(args.jobs) as pool:
        outcomes = pool.map(run_task, tasks, chunksize=1)

    curves = {kind: {} for kind in hard}
    llr_counts = {}
    for kind, outcome in outcomes:
        if kind == "hard":
            name, snr, vectors, model_errors, reference_errors = outcome
            entry = curves[name].setdefault(snr, [0, 0, 0])
            entry[0] += vectors
            entry[1] += model_errors
            entry[2] += reference_errors
        else:
            snr, within, total = outcome
            entry = llr_counts.setdefault(snr, [0, 0])
            entry[0] += within
            entry[1] += total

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
    results["budget"] = DEFAULT["allowance"]
    return results


def run_task(task):
    kind, arguments = task
    if kind == "hard":
        return kind, hard_chunk(arguments)
    return kind, llr_chunk(arguments)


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
    parser.add_argument("--chunk", type=int, default=500)
    parser.add_argument("--vectors-16qam", type=int, default=20000)
    parser.add_argument("--vectors-256qam", type=int, default=4000)
    parser.add_argument("--vectors-llr", type=int, default=300)
    parser.add_argument("--snr-16qam", type=float, nargs="+", default=[16.0, 18.0, 20.0, 22.0, 24.0])
    parser.add_argument("--snr-256qam", type=float, nargs="+", default=[24.0, 26.0, 28.0, 30.0, 32.0])
    parser.add_argument("--snr-llr", type=float, nargs="+", default=[20.0, 25.0, 30.0, 35.0])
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
