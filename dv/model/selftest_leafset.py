import numpy as np

import gen_vectors
import search

PED_MAX = (1 << 26) - 1
DIFF_MAX = (1 << 24) - 1
INF = (1 << 31) - 1
B_LIMIT = 1 << 24
RS_LIMIT = 1 << 17
BIAS_LIMIT = 1 << 20
BIAS_SUM_LIMIT = 3 * 450 * BIAS_LIMIT  # three levels above level 0
BUDGET = 511


# CONSTELLATION

def label_bits(points):
    """labels[n, j] = label bit j of point n (bit 0 is the MSB of the Gray code)."""
    bits = points.bit_length() - 1
    gray = np.arange(points) ^ (np.arange(points) >> 1)
    return np.array([[(g >> (bits - 1 - j)) & 1 for j in range(bits)] for g in gray], dtype=np.int64)


def norm(symbol, points):
    return sum(int(2 * n - (points - 1)) ** 2 for n in symbol)


# BRUTE-FORCE LEAF METRICS

def axis_costs(b, r, c, points):
    """F(n) of every point on one axis, exact in Python integers."""
    u = r * b
    return [b * b - 2 * u * v + c * v * v for v in range(1 - points, points, 2)]


def leaf_metrics(b0, r, c, points, p, bias_sum):
    """metrics[n_re, n_im] of every leaf below one node."""
    f_re = np.array(axis_costs(b0[0], r, c, points), dtype=object)
    f_im = np.array(axis_costs(b0[1], r, c, points), dtype=object)
    total = f_re[:, None] + f_im[None, :]
    metrics = np.vectorize(lambda f: min(PED_MAX, p - bias_sum + ((f + 128) >> 8)), otypes=[object])(total)
    return metrics.astype(np.int64)


def flip_minimum(metrics, labels, best, b):
    """Least metric over the leaves whose level-0 label bit b differs from the best leaf's."""
    axis, j = b // 4, b % 4
    differs = labels[:, j] != labels[best[axis], j]
    chosen = metrics[differs, :] if axis == 0 else metrics[:, differs]
    return int(chosen.min())


# LEAF SET AGAINST BRUTE FORCE

def random_node(rng):
    """One level-1 node: b_0, R_00, c = R_00^2 - 256 beta_0, level-0 modulation, PED and bias sum."""
    mod = int(rng.integers(0, 4))
    points = 2 << mod
    kind = int(rng.integers(0, 4))
    if kind == 0:
        # R = 16k and beta = k^2 - kt give c = 256kt, so b = 16th puts u exactly on c * h
        k = int(rng.integers(1, 1024)) * int(rng.choice([1, -1]))
        t = int(rng.integers(-((BIAS_LIMIT - 1 - k * k) // abs(k)), abs(k) + 1))
        t = t if k > 0 else -t
        r, beta, tie = 16 * k, k * k - k * t, 16 * t
    elif kind == 1:
        r = int(rng.integers(-RS_LIMIT, RS_LIMIT))
        beta = int(rng.integers(0, min(BIAS_LIMIT, r * r // 256 + 1)))
    elif kind == 2:
        beta = int(rng.integers(1, BIAS_LIMIT))
        limit = int((256 * beta) ** 0.5)
        r = int(rng.integers(-limit, limit + 1))
    else:
        r, beta = int(rng.choice([0, 1, -1, 16, -16])), int(rng.integers(0, 3))
    c = r * r - 256 * beta

    # Components on or near a boundary u = c * h, or anywhere in the 25-bit range
    b0 = []
    for axis in (0, 1):
        h = int(rng.integers(1 - points, points))
        choice = rng.random()
        if kind == 0 and choice < 0.6:
            value = tie * h
        elif r != 0 and choice < 0.6:
            centre = (c * h) // r
            value = centre + int(rng.integers(-2, 3))
        elif choice < 0.7:
            value = int(rng.integers(-300, 301))
        else:
            value = int(rng.integers(-B_LIMIT, B_LIMIT))
        b0.append(max(-B_LIMIT, min(B_LIMIT - 1, value)))

    p = int(rng.choice([0, int(rng.integers(0, PED_MAX + 1)), PED_MAX]))
    bias_sum = int(rng.choice([0, int(rng.integers(0, BIAS_SUM_LIMIT)), min(p, int(rng.integers(0, 1 << 20)))]))
    return {"b0": tuple(b0), "r": r, "c": c, "mod": mod, "p": p, "bias_sum": bias_sum}


def model_leaf_set(node):
    points, bits = 2 << node["mod"], node["mod"] + 1
    leaves = search.LeafSet(node["b0"], node["r"], node["c"], points, bits, node["p"], node["bias_sum"])
    phi = [leaves.flips.get(b) for b in range(8)]
    return leaves.best, leaves.metric, phi


def test_leafset(args, Checks):
    checks = Checks("model-leafset")
    rng = np.random.default_rng(args.seed)
    signs = {"c > 0": 0, "c = 0": 0, "c < 0": 0, "R < 0": 0, "R = 0": 0, "tied axis": 0}
    for case in range(6000):
        node = random_node(rng)
        points = 2 << node["mod"]
        bits = node["mod"] + 1
        labels = label_bits(points)
        metrics = leaf_metrics(node["b0"], node["r"], node["c"], points, node["p"], node["bias_sum"])
        least = int(metrics.min())

        best, metric, phi = model_leaf_set(node)
        tag = f"case {case} {node}"
        checks.check(metric == least, f"{tag}: best-leaf metric {metric}, least leaf metric {least}")
        checks.check(int(metrics[best[0], best[1]]) == least,
                     f"{tag}: leaf {best} has metric {int(metrics[best[0], best[1]])}, least {least}")

        # Ties on an axis go to the larger index
        for axis in (0, 1):
            costs = axis_costs(node["b0"][axis], node["r"], node["c"], points)
            lowest = min(costs)
            largest = max(n for n in range(points) if costs[n] == lowest)
            checks.check(best[axis] == largest, f"{tag}: axis {axis} point {best[axis]}, least cost at {largest}")
            signs["tied axis"] += costs.count(lowest) > 1

        for axis in (0, 1):
            for j in range(bits):
                b = 4 * axis + j
                expected = flip_minimum(metrics, labels, best, b)
                checks.check(phi[b] == expected, f"{tag}: phi[{b}] = {phi[b]}, brute force {expected}")

        signs["c > 0"] += node["c"] > 0
        signs["c = 0"] += node["c"] == 0
        signs["c < 0"] += node["c"] < 0
        signs["R < 0"] += node["r"] < 0
        signs["R = 0"] += node["r"] == 0
    for name, count in signs.items():
        checks.check(count >= 50, f"only {count} nodes with {name}")
    checks.finish()


# EXHAUSTIVE MAX-LOG

class Tree:
    """Every leaf of one job with the specified fixed-point metric, written from the search
    section alone."""

    def __init__(self, job):
        self.job = job
        self.layers = job["layers"]
        self.points = [2 << job["level_mods"][level] for level in range(self.layers)]

    def upper(self, row, column):
        return self.job["r"]["upper"][column * (column - 1) // 2 + row]

    def cancelled(self, level, path):
        y = self.job["y"][level]
        b_re, b_im = y["i"], y["q"]
        for column in range(level + 1, self.layers):
            entry = self.upper(level, column)
            points = self.points[column]
            v_re, v_im = 2 * path[column][0] - (points - 1), 2 * path[column][1] - (points - 1)
            b_re -= entry["i"] * v_re - entry["q"] * v_im
            b_im -= entry["i"] * v_im + entry["q"] * v_re
        return b_re, b_im

    def increment(self, level, path):
        b = self.cancelled(level, path)
        r = self.job["r"]["diag"][level]
        points = self.points[level]
        errors = [b[axis] - r * (2 * path[level][axis] - (points - 1)) for axis in (0, 1)]
        if any(abs(e) >= 1 << 17 for e in errors):
            return PED_MAX
        return min(PED_MAX, (errors[0] ** 2 + errors[1] ** 2 + 128) >> 8)

    def level_one_nodes(self):
        """(path, PED, bias sum) of every node at level 1, or the root with one layer."""
        nodes = []

        def walk(level, path, ped, bias_sum):
            if level == 0:
                nodes.append((list(path), ped, bias_sum))
                return
            points = self.points[level]
            for n_re in range(points):
                for n_im in range(points):
                    path[level] = (n_re, n_im)
                    step = self.increment(level, path)
                    walk(level - 1, path, min(PED_MAX, ped + step),
                         bias_sum + self.job["bias"][level] * norm(path[level], points))
            path[level] = (0, 0)

        if self.layers == 1:
            return [([(0, 0)] * 4, 0, 0)]
        walk(self.layers - 1, [(0, 0)] * 4, 0, 0)
        return nodes

    def leaves(self):
        """For every level-1 node its path and the metrics of the leaves below it."""
        points = self.points[0]
        r = self.job["r"]["diag"][0]
        c = r * r - 256 * self.job["bias"][0]
        out = []
        for path, ped, bias_sum in self.level_one_nodes():
            b0 = self.cancelled(0, path)
            out.append((path, leaf_metrics(b0, r, c, points, ped, bias_sum)))
        return out


def expected_result(job, leaves, x_ml):
    """lambda_ML and the clipped counter-hypothesis distance of every used bit against x_ML."""
    layers = job["layers"]
    points = [2 << job["level_mods"][level] for level in range(layers)]
    labels = [label_bits(m) for m in points]
    best = min(int(metrics.min()) for _, metrics in leaves)
    ceiling = best + job["clip"]
    diff = {}
    for level in range(layers):
        for axis in (0, 1):
            for j in range(job["level_mods"][level] + 1):
                b = 8 * level + 4 * axis + j
                own = labels[level][x_ml[level][axis], j]
                least = INF
                for path, metrics in leaves:
                    if level > 0:
                        if labels[level][path[level][axis], j] != own:
                            least = min(least, int(metrics.min()))
                        continue
                    differs = labels[0][:, j] != own
                    chosen = metrics[differs, :] if axis == 0 else metrics[:, differs]
                    least = min(least, int(chosen.min()))
                diff[b] = min(DIFF_MAX, min(least, ceiling) - best)
    return best, diff


def tree_visits(mods, layers):
    """Largest number of visits of an unlimited search: every node of levels top down to 1 and
    one completion path per bit."""
    visits = 0
    width = 1
    for level in range(layers - 1, 0, -1):
        width *= (2 << mods[level]) ** 2
        visits += width
    completion = sum(2 * (mods[level] + 1) * level for level in range(1, layers))
    return max(1, visits + completion)


def small_mods(rng, layers):
    while True:
        mods = [int(rng.integers(0, 4)) for _ in range(4)]
        if tree_visits(mods, layers) < BUDGET - 20:
            return mods


def raw_job(rng, layers, mods, kind):
    """A job built field by field: weak (small R, large bias), rank-deficient or random."""
    job = gen_vectors.PACKAGE["job_t"].zero()
    job.update(seq=int(rng.integers(0, 65536)), tag=int(rng.integers(0, 4)), k=int(rng.integers(0, 4096)),
               layers=layers, inv_noise=int(rng.integers(0, 65536)))
    job["level_mods"] = mods
    for level in range(4):
        if kind == "weak":
            diag = int(rng.integers(0, 1 << 9))
            scale = 1 << 12
        elif kind == "deficient":
            diag = int(rng.choice([0, -int(rng.integers(1, 1 << 12)), int(rng.integers(1, 1 << 14))]))
            scale = 1 << 14
        else:
            diag = int(rng.integers(-RS_LIMIT, RS_LIMIT))
            scale = 1 << 16
        job["r"]["diag"][level] = diag if level < layers else 0
        job["y"][level] = {"i": int(rng.integers(-scale, scale)), "q": int(rng.integers(-scale, scale))}
    for index in range(6):
        job["r"]["upper"][index] = {"i": int(rng.integers(-scale, scale)), "q": int(rng.integers(-scale, scale))}
    if kind == "deficient":
        # A zero column leaves its diagonal and upper row zero
        zero = int(rng.integers(0, layers))
        job["r"]["diag"][zero] = 0
        for column in range(zero + 1, 4):
            job["r"]["upper"][column * (column - 1) // 2 + zero] = {"i": 0, "q": 0}
        if zero == 0 and rng.random() < 0.5:
            job["y"][0] = {"i": 0, "q": 0}
    if kind == "weak":
        job["bias"] = [int(rng.integers(1 << 12, BIAS_LIMIT)) if level < layers else 0 for level in range(4)]
    else:
        job["bias"] = [int(rng.integers(0, 1 << 12)) if level < layers else 0 for level in range(4)]
    job["clip"] = int(rng.choice([int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 26)), (1 << 26) - 1]))
    job["c0"] = job["r"]["diag"][0] ** 2 - 256 * job["bias"][0]
    job["perm"] = [int(p) for p in rng.permutation(4)]
    return job


def test_unlimited(args, Checks):
    checks = Checks("model-unlimited")
    rng = np.random.default_rng(args.seed)
    kinds = ("weak", "deficient", "random", "realistic")
    counts = {}
    for case in range(240):
        kind = kinds[case % len(kinds)]
        layers = int(rng.integers(1, 5))
        mods = small_mods(rng, layers)
        if kind == "realistic":
            ports = int(rng.integers(max(2, layers), 9))
            job, _ = gen_vectors.realistic_job(rng, layers, ports, mods, snr=float(rng.uniform(-5, 25)),
                                               search_clip=int(rng.choice([0x01, 0x10, 0x80, 0xFF])))
            if tree_visits(job["level_mods"], layers) >= BUDGET - 20:
                continue
            checks.check(job["c0"] == job["r"]["diag"][0] ** 2 - 256 * job["bias"][0],
                         f"case {case}: c0 {job['c0']} is not R_00^2 - 256 beta_0")
        else:
            job = raw_job(rng, layers, mods, kind)
        counts[kind] = counts.get(kind, 0) + 1

        leaves = Tree(job).leaves()
        result, _, _ = search.run_search({"job": job, "budget": BUDGET, "search_mode": 0, "kbest_k": 1})
        tag = f"case {case} ({kind}, {layers} layers, mods {job['level_mods'][:layers]})"
        checks.check(result["nodes"] < BUDGET, f"{tag}: search used the whole budget")
        checks.check(not result["erasure"], f"{tag}: erasure")
        x_ml = [tuple(result["x_ml"][level]) for level in range(layers)]
        best = min(int(metrics.min()) for _, metrics in leaves)
        reached = [int(metrics[x_ml[0][0], x_ml[0][1]]) for path, metrics in leaves
                   if all(path[level] == x_ml[level] for level in range(1, layers))]
        checks.check(reached == [best], f"{tag}: x_ML {x_ml} has metric {reached}, lambda_ML {best}")
        _, diff = expected_result(job, leaves, x_ml)
        for b, expected in diff.items():
            checks.check(result["diff"][b] == expected, f"{tag}: diff[{b}] = {result['diff'][b]}, expected {expected}")
    for kind in kinds:
        checks.check(counts.get(kind, 0) >= 30, f"only {counts.get(kind, 0)} {kind} jobs")
    checks.finish()
