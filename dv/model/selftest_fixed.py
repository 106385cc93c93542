import itertools

import numpy as np

import float_ref
import gen_vectors
import qr
import rotate
import search
import stimulus

# Tolerances against a floating-point QR, in output LSBs. Each output carries half an LSB of
# rounding. The R part runs 16 steps with 8 guard bits and stays below 1.5 LSB of Q5.10. The Q
# part runs 14 steps with 2 guard bits, and its error budget is 8 LSB of Q1.14.
R_TOLERANCE = 2.0
Q_TOLERANCE = 8.0


def float_reference(item, out):
    layers, ports = min(item["layers"], 4), min(item["ports"], 8)
    h = np.zeros((8, 4), dtype=complex)
    for row in range(ports):
        for col in range(layers):
            h[row, col] = (item["h"][row][col]["i"] + 1j * item["h"][row][col]["q"]) / 8192
    sorted_h = h[:ports][:, [out["perm"][level] for level in range(layers)]]
    sigma, _ = qr.noise_values(item["inv_noise"])
    s0 = sigma / 2 ** 18 if item["regularize"] else 0.0
    q, r = np.linalg.qr(np.vstack([sorted_h, s0 * np.eye(layers)]))
    phase = np.diag(r) / np.abs(np.diag(r))
    return np.conj(phase)[:, None] * r, (q * phase[None, :])[:ports], h


def fixed_r(out, layers):
    r = np.zeros((layers, layers), dtype=complex)
    for i in range(layers):
        r[i, i] = out["r"]["diag"][i] / 1024
        for j in range(i + 1, layers):
            entry = out["r"]["upper"][j * (j - 1) // 2 + i]
            r[i, j] = (entry["i"] + 1j * entry["q"]) / 1024
    return r


def test_qr(args, Checks):
    checks = Checks("model-qr")
    rng = np.random.default_rng(args.seed)

    # Constants
    for mod in range(4):
        points = 4 << (2 * mod)
        checks.check(rotate.FACTOR[mod] == round(2 ** 16 / np.sqrt(2 * (points - 1) / 3)), f"c of mod {mod}")
        checks.check(rotate.FACTOR_SQUARED[mod] == round(2 ** 16 * 3 / (2 * (points - 1))), f"c^2 of mod {mod}")
    for v in range(1, 65536, 97):
        sigma, noise = qr.noise_values(v)
        exact = 4 / np.sqrt(v)
        checks.check(abs(sigma / 2 ** 18 - exact) <= exact * 2 ** -8, f"sigma of {v}")
        checks.check(abs(noise / 4096 - exact ** 2) <= exact ** 2 * 2 ** -7 + 2 ** -12, f"sigma^2 of {v}")

    # Against a floating-point QR
    for case in range(150):
        layers, ports = gen_vectors.random_counts(rng)
        h = stimulus.channel_matrix(rng, ports, layers)
        inv_noise = stimulus.inv_noise_code(stimulus.noise_power(float(rng.uniform(0, 35)), layers))
        regularize = int(case % 3 != 0)
        item = stimulus.qr_item(h, inv_noise, layers, ports, regularize, stimulus.channel_matrix(rng, 8, 4))
        out = qr.sorted_qr(item)
        r_float, q_float, h_used = float_reference(item, out)
        if not regularize and np.linalg.cond(r_float) > 20:
            continue
        r_error = np.max(np.abs(fixed_r(out, layers) - r_float)) * 1024
        qh = np.array([[(out["qh"][i][c]["i"] + 1j * out["qh"][i][c]["q"]) / 16384 for c in range(ports)]
                       for i in range(layers)])
        q_error = np.max(np.abs(qh - q_float.conj().T)) * 16384
        checks.check(r_error <= R_TOLERANCE, f"case {case} R off by {r_error:.2f} LSB")
        checks.check(q_error <= Q_TOLERANCE, f"case {case} Q^H off by {q_error:.2f} LSB")

        # The sort key drops six LSBs of every component, so near-equal norms may swap.
        order = [out["perm"][level] for level in range(layers)]
        norms = np.sum(np.abs(h_used) ** 2, axis=0)[order]
        slack = np.sum(2 * (np.abs(h_used.real) + np.abs(h_used.imag)) * 2 ** -7 + 2 * 2 ** -14, axis=0)[order]
        ordered = all(norms[level] <= norms[level + 1] + slack[level] + slack[level + 1]
                      for level in range(layers - 1))
        checks.check(ordered, f"case {case} columns not sorted by norm")
        checks.check(sorted(out["perm"]) == [0, 1, 2, 3], f"case {case} permutation")

        # Garbage beyond the counts never changes the result
        clean = stimulus.qr_item(h, inv_noise, layers, ports, regularize)
        checks.check(qr.sorted_qr(clean) == out, f"case {case} depends on masked entries")

    # Rows that skip level 0 and pass on with the gain constant
    for case in range(20):
        layers, ports = 4, 8
        h = stimulus.channel_matrix(rng, ports, layers)
        weak = int(rng.integers(0, 4))
        h[:, weak] *= 0.3
        h[rng.permutation(ports)[:3], weak] = 0
        item = stimulus.qr_item(h, 1000, layers, ports, 1)
        out = qr.sorted_qr(item)
        checks.check(out["perm"][0] == weak, f"skip case {case} weak column not at level 0")
        r_float, q_float, _ = float_reference(item, out)
        r_error = np.max(np.abs(fixed_r(out, layers) - r_float)) * 1024
        qh = np.array([[(out["qh"][i][c]["i"] + 1j * out["qh"][i][c]["q"]) / 16384 for c in range(ports)]
                       for i in range(layers)])
        q_error = np.max(np.abs(qh - q_float.conj().T)) * 16384
        checks.check(r_error <= R_TOLERANCE, f"skip case {case} R off by {r_error:.2f} LSB")
        checks.check(q_error <= Q_TOLERANCE, f"skip case {case} Q^H off by {q_error:.2f} LSB")

    # Zero column without regularization
    for case in range(20):
        layers, ports = 4, 8
        h = stimulus.channel_matrix(rng, ports, layers)
        zero = int(rng.integers(0, 4))
        h[:, zero] = 0
        out = qr.sorted_qr(stimulus.qr_item(h, 1000, layers, ports, 0))
        checks.check(out["perm"][0] == zero, f"zero column {case} not at level 0")
        checks.check(out["r"]["diag"][0] == 0, f"zero column {case} diagonal")
        checks.check(all(out["r"]["upper"][j * (j - 1) // 2] == {"i": 0, "q": 0} for j in range(1, 4)),
                     f"zero column {case} upper row")
        checks.check(all(entry == {"i": 0, "q": 0} for entry in out["qh"][0]), f"zero column {case} Q^H row")
        checks.check(all(out["r"]["diag"][level] > 0 for level in range(1, 4)), f"zero column {case} others")

    # No layers
    out = qr.sorted_qr(stimulus.qr_item(stimulus.channel_matrix(rng, 8, 4), 100, 0, 8, 1))
    checks.check(out["perm"] == [0, 1, 2, 3] and not any(out["r"]["diag"]), "zero layers")
    checks.finish()


# SEARCH

# The exhaustive reference below is written from the search section and shares no arithmetic
# with search.py, so an error in the model's PED or leaf metric shows up as a mismatch.
PED_MAX = (1 << 26) - 1
E_LIMIT = 1 << 17


def point_value(index, points):
    return 2 * index - (points - 1)


def label(index, points, j):
    bits = points.bit_length() - 1
    return ((index ^ (index >> 1)) >> (bits - 1 - j)) & 1


class Reference:
    """Interference, PED and leaf metric of every path of a job."""

    def __init__(self, job):
        self.job = job
        self.layers = job["layers"]
        self.points = [2 << job["level_mods"][level] for level in range(self.layers)]
        self.used = [8 * level + 4 * axis + j
                     for level in range(self.layers) for axis in (0, 1)
                     for j in range(job["level_mods"][level] + 1)]

    def bit_label(self, b, symbol):
        level = b // 8
        return label(symbol[(b % 8) // 4], self.points[level], b % 4)

    def cancelled(self, level, path):
        b_re, b_im = self.job["y"][level]["i"], self.job["y"][level]["q"]
        for column in range(level + 1, self.layers):
            entry = self.job["r"]["upper"][column * (column - 1) // 2 + level]
            v_re = point_value(path[column][0], self.points[column])
            v_im = point_value(path[column][1], self.points[column])
            b_re -= entry["i"] * v_re - entry["q"] * v_im
            b_im -= entry["i"] * v_im + entry["q"] * v_re
        return b_re, b_im

    def residuals(self, level, path):
        b = self.cancelled(level, path)
        r = self.job["r"]["diag"][level]
        return [b[axis] - r * point_value(path[level][axis], self.points[level]) for axis in (0, 1)]

    def increment(self, level, path):
        e_re, e_im = self.residuals(level, path)
        if abs(e_re) >= E_LIMIT or abs(e_im) >= E_LIMIT:
            return PED_MAX
        return min(PED_MAX, (e_re * e_re + e_im * e_im + 128) >> 8)

    def ped(self, level, path):
        """PED of the node at level 1 or above on path, summed from the top level down."""
        total = 0
        for above in range(self.layers - 1, level - 1, -1):
            total = min(PED_MAX, total + self.increment(above, path))
        return total

    def bias_sum(self, path, lowest):
        total = 0
        for level in range(lowest, self.layers):
            points = self.points[level]
            total += self.job["bias"][level] * (point_value(path[level][0], points) ** 2
                                               + point_value(path[level][1], points) ** 2)
        return total

    def leaf_metric(self, path):
        ped = self.ped(1, path) if self.layers > 1 else 0
        b = self.cancelled(0, path)
        r, beta, points = self.job["r"]["diag"][0], self.job["bias"][0], self.points[0]
        cost = 0
        for axis in (0, 1):
            v = point_value(path[0][axis], points)
            cost += (b[axis] - r * v) ** 2 - 256 * beta * v * v
        return min(PED_MAX, ped - self.bias_sum(path, 1) + (cost + 128) // 256)


def exhaustive_integer(job):
    """Every leaf of a job with the specified integer metric, as (lambda, symbols)."""
    reference = Reference(job)
    layers = job["layers"]
    axes = [list(itertools.product(range(m), range(m))) for m in reference.points]
    leaves = []
    for combo in itertools.product(*reversed(axes)):
        path = [(0, 0)] * 4
        for offset, symbol in enumerate(combo):
            path[layers - 1 - offset] = symbol
        leaves.append((reference.leaf_metric(path), path[:layers]))
    return leaves, reference


def best_leaf_residuals(leaves, reference):
    path = min(leaves, key=lambda leaf: leaf[0])[1] + [(0, 0)] * (4 - reference.layers)
    return reference.residuals(1, path)


def tie_on_best_leaf(job):
    """Moves y_1 by at most 8 LSB per axis so that the level-1 residuals of the best leaf sum to a
    rounding tie of the PED (128 mod 256), and returns the new exhaustive reference."""
    errors = best_leaf_residuals(*exhaustive_integer(job))

    # A residual of 8 mod 16 squares to 64 mod 256, so two of them give the tie
    shifts = [(8 - error) % 16 - 16 * ((8 - error) % 16 > 8) for error in errors]
    job["y"][1] = {"i": job["y"][1]["i"] + shifts[0], "q": job["y"][1]["q"] + shifts[1]}
    return exhaustive_integer(job)


def best_leaf_tied(leaves, reference):
    errors = best_leaf_residuals(leaves, reference)
    return (errors[0] ** 2 + errors[1] ** 2) % 256 == 128 and max(map(abs, errors)) < E_LIMIT


def visited_peds_agree(run, reference):
    """Every visit above level 0 against the PED of its path."""
    return all(visit.ped == reference.ped(visit.level, visit.path) for visit in run.visits if visit.level >= 1)


def leaf_axis_reference(b, r, c, points, bits):
    """Least cost of the axis and of each flipped label bit by enumeration, ties to the larger index."""
    cost = [b * b - 2 * r * b * point_value(n, points) + c * point_value(n, points) ** 2 for n in range(points)]

    def least(candidates):
        return max(candidates, key=lambda n: (-cost[n], n))

    best = least(range(points))
    flips = [least([n for n in range(points)
                    if label(n, points, j) != label(best, points, j)]) for j in range(bits)]
    return best, cost[best], [(flip, cost[flip]) for flip in flips]


def enumeration_ordered(node):
    """Child order rules: the first two children, each row, and the first children of rows."""
    if node.r == 0:
        return True
    steps = [step for _, _, _, step in node.visits]
    if len(steps) >= 2 and steps[1] < steps[0]:
        return False
    if node.r > 0 and len(steps) >= 2:
        others = [node.increment((n_re, n_im)) for n_re in range(node.points) for n_im in range(node.points)
                  if (n_re, n_im) != node.visits[0][2]]
        if steps[0] > min(others) or steps[1] != min(others):
            return False
    for before, after in zip(node.visits, node.visits[1:]):
        if after[0] == before[0] and after[3] < before[3]:
            return False
    firsts = [step for _, col, _, step in node.visits if col == 0]
    return all(later >= earlier for earlier, later in zip(firsts, firsts[1:]))


def test_search(args, Checks):
    checks = Checks("model-search")
    rng = np.random.default_rng(args.seed)

    # Leaf set of one axis against enumeration
    axis_rng = np.random.default_rng(args.seed + 1)
    for case in range(4000):
        mod = case % 4
        points, bits = search.points_per_axis(mod), mod + 1
        scale = int(axis_rng.choice([4, 1 << 10, 1 << 17]))
        r = int(axis_rng.choice([0, int(axis_rng.integers(-scale, scale)), int(axis_rng.integers(1, 64))]))
        b = int(axis_rng.choice([0, int(axis_rng.integers(-scale, scale)), r * int(axis_rng.integers(-points, points + 1))]))
        c = int(axis_rng.choice([r * r, r * r - 256 * int(axis_rng.integers(0, 1 << 12)), 0, -int(axis_rng.integers(1, 1 << 20))]))
        got = search.leaf_axis(b, r, c, points, bits)
        expected = leaf_axis_reference(b, r, c, points, bits)
        checks.check(got == expected, f"leaf axis b {b} r {r} c {c} m {points}: {got}, expected {expected}")

    # Hard decision against exhaustive ML at high SNR
    for case in range(40):
        layers = int(rng.integers(1, 5))
        ports = int(rng.integers(max(2, layers), 9))
        mods = [int(rng.integers(0, 2 if layers > 2 else 4)) for _ in range(4)]
        job, info = gen_vectors.realistic_job(rng, layers, ports, mods, snr=float(rng.uniform(28, 35)))
        ml, _, _ = float_ref.sphere_decode(info["h"], info["y"], info["mods"])
        result, cycles, run = search.run_search({"job": job, "budget": 256, "search_mode": 0, "kbest_k": 1})
        checks.check(cycles == 4 * result["nodes"] + 12, f"case {case} cycle count")
        checks.check(not result["erasure"], f"case {case} erased")
        level_mods = job["level_mods"][:layers]
        sides = [search.points_per_axis(m) for m in level_mods]
        decided = [result["x_ml"][level][0] * sides[level] + result["x_ml"][level][1] for level in range(layers)]
        original = [0] * layers
        for level in range(layers):
            original[info["group"]["perm"][level]] = decided[level]
        checks.check(original == [int(i) for i in ml], f"case {case} hard decision {original}, ML {list(ml)}")

    # Max-log against an exhaustive search with the same integer metric. Every other two-layer job
    # has its best leaf moved onto a rounding tie of the level-1 PED.
    ties = 0
    for case in range(60):
        layers = int(rng.integers(1, 3))
        ports = int(rng.integers(2, 9))
        mods = [int(rng.integers(0, 2)) for _ in range(4)]
        job, _ = gen_vectors.realistic_job(rng, layers, ports, mods, snr=float(rng.uniform(0, 25)),
                                           search_clip=int(rng.choice([0x01, 0x08, 0x20, 0xFF])))
        leaves, reference = exhaustive_integer(job)
        if layers == 2 and case % 2:
            leaves, reference = tie_on_best_leaf(job)
            ties += best_leaf_tied(leaves, reference)
        result, _, run = search.run_search({"job": job, "budget": 511, "search_mode": 0, "kbest_k": 1})
        checks.check(visited_peds_agree(run, reference), f"maxlog case {case} PED of a visit")
        best = min(leaves, key=lambda leaf: leaf[0])[0]
        first_best = [leaf for leaf in leaves if leaf[0] == best]
        checks.check(result["nodes"] < 511, f"maxlog case {case} ran out of budget")
        checks.check(any(leaf[1] == [tuple(x) for x in result["x_ml"][:layers]] for leaf in first_best),
                     f"maxlog case {case} hard decision not a minimum leaf")
        x_ml = [tuple(x) for x in result["x_ml"][:layers]]
        checks.check(run.lambda_ml == best, f"maxlog case {case} lambda_ML {run.lambda_ml}, least leaf {best}")
        for b in reference.used:
            level = b // 8
            own = reference.bit_label(b, x_ml[level])
            others = [leaf[0] for leaf in leaves if reference.bit_label(b, leaf[1][level]) != own]
            expected = min(min(others) - best, job["clip"]) if others else job["clip"]
            checks.check(result["diff"][b] == min(expected, search.DIFF_MAX),
                         f"maxlog case {case} bit {b}: {result['diff'][b]} expected {expected}")
    checks.check(ties >= 10, f"only {ties} max-log jobs with the best leaf on a PED tie")

    # Invariants of every walk
    for case in range(120):
        job = gen_vectors.raw_job(rng) if case % 2 else gen_vectors.realistic_job(rng)[0]
        start = gen_vectors.search_start(rng, job)
        result, cycles, run = search.run_search(start)
        checks.check(1 <= result["nodes"] <= start["budget"], f"walk {case} node count")
        checks.check(cycles == 4 * result["nodes"] + 12, f"walk {case} cycle count")
        walked = sum(len(node.visits) for node in run.entered) + len(run.completion) + (job["layers"] == 1)
        checks.check(walked == result["nodes"], f"walk {case} visits")
        checks.check(visited_peds_agree(run, Reference(job)), f"walk {case} PED of a visit")
        for node in run.entered:
            checks.check(enumeration_ordered(node), f"walk {case} children out of distance order")
        if job["layers"] == 1:
            checks.check(result["nodes"] == 1, f"walk {case} one layer takes {result['nodes']} visits")

        # lambda_ML is the least best-leaf metric of every leaf set visited, merged or not, and
        # x_ML the best leaf of the first visit that reached it
        leaf_visits = [visit for visit in run.visits if visit.level <= 1]
        if leaf_visits and not result["erasure"]:
            sets = [(run.leaf_set(visit.path, visit.ped), visit.path) for visit in leaf_visits]
            least = min(leaves.metric for leaves, _ in sets)
            leaves, path = next((leaves, path) for leaves, path in sets if leaves.metric == least)
            first = [leaves.best] + [tuple(symbol) for symbol in path[1:job["layers"]]]
            checks.check(run.lambda_ml == least, f"walk {case} lambda_ML {run.lambda_ml}, least leaf set {least}")
            checks.check([tuple(x) for x in result["x_ml"][:job["layers"]]] == first,
                         f"walk {case} x_ML {result['x_ml']} is not the first least leaf {first}")
        checks.check(result["erasure"] == (not leaf_visits), f"walk {case} erasure with {len(leaf_visits)} leaf sets")

        # Completion: bits of levels 1 and up in increasing order, at most one visit a level
        bits = [b for b, _ in run.completion]
        checks.check(bits == sorted(bits), f"walk {case} completion out of bit order")
        for b in set(bits):
            checks.check(0 < bits.count(b) <= b // 8, f"walk {case} completion of bit {b}: {bits.count(b)} visits")
        path = max(1, job["layers"] - 1)
        need = start["kbest_k"] * path if start["search_mode"] else path
        if start["budget"] >= need:
            checks.check(not result["erasure"], f"walk {case} no leaf with budget {start['budget']}")
    checks.finish()
