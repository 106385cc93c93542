#!/usr/bin/env python3
"""Cycle-by-cycle stimulus and expected read ports for the asd_pe_leaf unit test.

Every leaf set is solved by brute force: the cost of every point of each level-0 axis,
the minimum over a set with ties to the larger index, the metric and the merge as the
search specification states them.
"""

import argparse
import random
import sys

PED_MAX = (1 << 26) - 1
INF = (1 << 31) - 1
DIFF_MAX = (1 << 24) - 1
CTX = 4
LEVELS = 4
BITS = 32


def point_value(n, points):
    return 2 * n - (points - 1)


def gray(n):
    return n ^ (n >> 1)


def label_bit(label, q, j):
    return (label >> (q - 1 - j)) & 1


def used_bits(layers, mods):
    used = set()
    for l in range(layers):
        q = mods[l] + 1
        for a in range(2):
            for j in range(q):
                used.add(8 * l + 4 * a + j)
    return used


def bit_of(labels, mods, b):
    l, a, j = b // 8, (b // 4) % 2, b % 4
    return label_bit(labels[l][a], mods[l] + 1, j)


def lowest_cost(costs, candidates):
    """Index of the least cost, the larger index on a tie."""
    chosen = None
    for n in candidates:
        if chosen is None or costs[n] <= costs[chosen]:
            chosen = n
    return chosen


def solve(job, sample):
    """Best leaf and flip metrics of one leaf set."""
    q = job["mods"][0] + 1
    points = 1 << q
    r00, c0 = job["r00"], job["c0"]
    costs = []
    for b in sample["b"]:
        u = r00 * b
        costs.append([b * b - 2 * u * point_value(n, points) + c0 * point_value(n, points) ** 2
                      for n in range(points)])
    best = [lowest_cost(costs[a], range(points)) for a in range(2)]

    def metric(cost_re, cost_im):
        return min(PED_MAX, sample["ped"] - sample["bias"] + (cost_re + cost_im + 128) // 256)

    best_metric = metric(costs[0][best[0]], costs[1][best[1]])
    flips = {}
    for a in range(2):
        for j in range(q):
            flipped = [n for n in range(points)
                       if label_bit(gray(n), q, j) != label_bit(gray(best[a]), q, j)]
            f = lowest_cost(costs[a], flipped)
            axis_costs = [0, 0]
            axis_costs[a] = costs[a][f]
            axis_costs[1 - a] = costs[1 - a][best[1 - a]]
            flips[4 * a + j] = metric(axis_costs[0], axis_costs[1])
    return best, best_metric, flips


class State:
    def __init__(self):
        self.lambda_ml = INF
        self.x_ml = [[0, 0] for _ in range(LEVELS)]
        self.lambda_bar = [INF] * BITS

    def copy(self):
        other = State()
        other.lambda_ml = self.lambda_ml
        other.x_ml = [list(pair) for pair in self.x_ml]
        other.lambda_bar = list(self.lambda_bar)
        return other


def merge(state, job, labels, best_metric, flips, radius):
    """Soft-output state after a leaf set, as the specification states it."""
    state = state.copy()
    if best_metric > radius:
        return state, "rejected"
    mods = job["mods"]
    used = job["used"]
    flips = {b: (INF if value > radius else value) for b, value in flips.items()}
    differs = {b: bit_of(labels, mods, b) != bit_of(state.x_ml, mods, b) for b in used}
    if best_metric < state.lambda_ml:
        for b in used:
            if differs[b]:
                state.lambda_bar[b] = state.lambda_ml
        state.lambda_ml = best_metric
        state.x_ml = [list(pair) for pair in labels]
        outcome = "new"
    else:
        for b in used:
            if differs[b]:
                state.lambda_bar[b] = min(state.lambda_bar[b], best_metric)
        outcome = "kept"
    for b in used:
        if b < 8 and bit_of(labels, mods, b) == bit_of(state.x_ml, mods, b):
            state.lambda_bar[b] = min(state.lambda_bar[b], flips[b])
    for b in used:
        state.lambda_bar[b] = min(state.lambda_bar[b], state.lambda_ml + job["clip"])
    return state, outcome


def radius_view(state, job):
    layers = job["layers"]
    x_ml = 0
    layer_max = 0
    for l in range(layers):
        x_ml |= state.x_ml[l][0] << (8 * l) | state.x_ml[l][1] << (8 * l + 4)
        value = max(state.lambda_bar[b] for b in job["used"] if b // 8 == l)
        layer_max |= (value & 0xFFFFFFFF) << (32 * l)
    opened = 0
    for b in range(BITS):
        if state.lambda_ml == INF or state.lambda_bar[b] >= state.lambda_ml + job["clip"]:
            opened |= 1 << b
    return x_ml, layer_max, opened


def result_view(state, job):
    x_ml = 0
    for l in range(job["layers"]):
        x_ml |= state.x_ml[l][0] << (8 * l) | state.x_ml[l][1] << (8 * l + 4)
    erasure = int(state.lambda_ml == INF)
    diff = 0
    bit_mask = 0
    if not erasure:
        for b in job["used"]:
            diff |= min(DIFF_MAX, state.lambda_bar[b] - state.lambda_ml) << (24 * b)
            bit_mask |= 1 << b
    return x_ml, diff, erasure, bit_mask


def signed_field(value, width):
    assert -(1 << (width - 1)) <= value < (1 << (width - 1)), (value, width)
    return value & ((1 << width) - 1)


def pack_leafset(ctx, job, sample, labels, radius):
    fields = [
        (ctx, 2),
        (signed_field(sample["b"][1], 25), 25),
        (signed_field(sample["b"][0], 25), 25),
        (signed_field(job["r00"], 18), 18),
        (signed_field(job["c0"], 36), 36),
        (sample["ped"], 26),
        (sample["bias"], 31),
        (signed_field(radius, 32), 32),
        (sum(labels[l][a] << (8 * l + 4 * a) for l in range(LEVELS) for a in range(2)), 32),
        (sum(job["mods"][l] << (2 * l) for l in range(LEVELS)), 8),
        (sum(1 << b for b in job["used"]), 32),
        (job["clip"], 26),
    ]
    value = 0
    for field, width in fields:
        assert 0 <= field < (1 << width)
        value = (value << width) | field
    return value


def new_job(rng):
    layers = rng.randint(1, 4)
    mods = [rng.randint(0, 3) for _ in range(LEVELS)]
    kind = rng.random()
    if kind < 0.15:
        r00, beta = 4096, 16 * rng.randint(0, 255)  # boundary ties are reachable
    elif kind < 0.25:
        r00, beta = 0, rng.choice([0, rng.randint(1, 1 << 12)])
    elif kind < 0.4:
        r00, beta = rng.randint(-(1 << 13), 1 << 13), rng.randint(0, (1 << 20) - 1)
    else:
        r00 = rng.randint(-(1 << 17), (1 << 17) - 1)
        beta = rng.choice([0, rng.randint(0, 1 << 10), rng.randint(0, (1 << 20) - 1)])
    clip = rng.choice([0, rng.randint(1, 1 << 12), rng.randint(1 << 14, 1 << 20),
                       rng.randint(0, PED_MAX)])
    return {
        "layers": layers,
        "mods": mods,
        "used": sorted(used_bits(layers, mods)),
        "r00": r00,
        "beta": beta,
        "c0": r00 * r00 - 256 * beta,
        "clip": clip,
    }


def new_sample(rng, job):
    points = 1 << (job["mods"][0] + 1)
    b = []
    for _ in range(2):
        kind = rng.random()
        if job["r00"] == 4096 and kind < 0.5:
            value = (4096 - job["beta"] // 16) * rng.randint(-14, 14)
        elif kind < 0.7:
            noise = rng.choice([1 << 4, 1 << 10, 1 << 14, 1 << 18])
            value = job["r00"] * point_value(rng.randrange(points), points) + \
                rng.randint(-noise, noise)
        else:
            value = rng.randint(-(1 << 24), (1 << 24) - 1)
        b.append(max(-(1 << 24), min((1 << 24) - 1, value)))
    if rng.random() < 0.2:
        ped, bias = 0, 0
    else:
        ped = rng.choice([rng.randint(0, 1 << 16), rng.randint(0, PED_MAX)])
        bias = rng.choice([0, rng.randint(0, 1 << 16), rng.randint(0, 1 << 30)])
    return {"b": b, "ped": ped, "bias": bias}


def path_labels(rng, job):
    labels = [[rng.randrange(16), rng.randrange(16)] for _ in range(LEVELS)]
    for l in range(1, job["layers"]):
        points = 1 << (job["mods"][l] + 1)
        labels[l] = [gray(rng.randrange(points)), gray(rng.randrange(points))]
    return labels


def visit_radius(rng, state, job, labels, best_metric, flips):
    """Radius of the visit: that of the state, INF, or values on the decision edges."""
    kind = rng.random()
    if state.lambda_ml == INF or kind < 0.15:
        return INF
    if kind < 0.45:
        levels = [l for l in range(job["layers"])
                  if l <= 1 or labels[l] != state.x_ml[l]]
        return max(max(state.lambda_bar[b] for b in job["used"] if b // 8 == l) for l in levels)
    if kind < 0.6:
        return best_metric + rng.choice([-1, 0, 0, 1])
    if kind < 0.8 and flips:
        return rng.choice(list(flips.values())) + rng.choice([-1, 0, 0])
    return best_metric + rng.randint(-(1 << 12), 1 << 20)


class Context:
    def __init__(self):
        self.phase = "idle"
        self.next_init = 0
        self.init_time = None
        self.killed_at = None
        self.job = None
        self.state = None
        self.init_state = None
        self.events = []  # (handover cycle, state after the merge)
        self.remaining = 0
        self.next_set = 0

    def defined(self, t):
        if self.init_time is None or self.init_time >= t:
            return False
        return self.killed_at is None or self.killed_at > t

    def snapshots(self, t, window_end):
        """State settled at t and the state of a set still in its window."""
        base = self.init_state
        pending = None
        for handover, after in self.events:
            if t >= handover + window_end + 1:
                base = after
            elif t >= handover + 4:
                pending = after
                break
            else:
                break
        return base, pending


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    contexts = [Context() for _ in range(CTX)]
    for c, context in enumerate(contexts):
        context.next_init = c + 4 * rng.randint(1, 3)
    counts = {"new": 0, "kept": 0, "rejected": 0, "dropped": 0, "kills": 0, "inits": 0,
              "flip_over": 0, "c_not_positive": 0}
    lines = []
    for t in range(args.cycles):
        init_valid, init_ctx, kill, set_valid, set_value = 0, 0, 0, 0, 0

        # START
        for c, context in enumerate(contexts):
            if context.phase in ("idle", "killed", "drain") and t >= context.next_init \
                    and t % CTX == c and not (kill >> c) & 1:
                init_valid, init_ctx = 1, c
                context.phase = "active"
                context.init_time = t
                context.killed_at = None
                context.job = new_job(rng)
                context.state = State()
                context.init_state = State()
                context.events = []
                context.remaining = rng.randint(1, 12)
                context.next_set = t + 7 + 4 * rng.choice([0, 0, 1, 3])
                counts["inits"] += 1
                if context.job["c0"] <= 0:
                    counts["c_not_positive"] += 1

        # LEAF SET FROM S4
        c = (t + 1) % CTX
        context = contexts[c]
        if context.phase == "active" and t >= context.next_set:
            job = context.job
            sample = new_sample(rng, job)
            best, best_metric, flips = solve(job, sample)
            labels = path_labels(rng, job)
            labels[0] = [gray(best[0]), gray(best[1])]
            radius = visit_radius(rng, context.state, job, labels, best_metric, flips)
            sent_labels = [list(pair) for pair in labels]
            sent_labels[0] = [rng.randrange(16), rng.randrange(16)]
            set_valid = 1
            set_value = pack_leafset(c, job, sample, sent_labels, radius)
            context.state, outcome = merge(context.state, job, labels, best_metric, flips,
                                           radius)
            counts[outcome] += 1
            if outcome != "rejected":
                counts["flip_over"] += sum(1 for value in flips.values() if value > radius)
            context.events.append((t, context.state.copy()))
            context.remaining -= 1
            context.next_set = t + 4 * rng.choice([1, 1, 1, 2, 3])
            if context.remaining == 0:
                context.phase = "drain"
                context.next_init = t + 7 + rng.choice([0, 1, 2, 3, 20])

        # KILLS
        for c, context in enumerate(contexts):
            if context.phase in ("active", "drain") and rng.random() < 0.004:
                kill |= 1 << c
                context.phase = "killed"
                context.killed_at = t
                context.next_init = t + 2 + rng.choice([0, 0, 1, 2, 3, 9])
                counts["kills"] += 1
                counts["dropped"] += sum(1 for handover, _ in context.events
                                         if handover + 6 >= t)

        # EXPECTED READ PORTS
        radius_ctx = rng.randrange(CTX)
        context = contexts[radius_ctx]
        radius_check = 0
        radius_fields = ["0"] * 7
        if context.defined(t):
            radius_check = 1
            base, pending = context.snapshots(t, 6)
            first = radius_view(base, context.job)
            second = radius_view(pending if pending is not None else base, context.job)
            level_mask = (1 << context.job["layers"]) - 1
            radius_fields = ["%x" % first[0], "%x" % first[1], "%x" % first[2],
                             "%x" % second[0], "%x" % second[1], "%x" % second[2],
                             "%x" % level_mask]
        result_ctx = rng.randrange(CTX)
        context = contexts[result_ctx]
        result_check = 0
        result_fields = ["0"] * 5
        if context.defined(t):
            base, pending = context.snapshots(t, 8)
            if pending is None:
                result_check = 1
                x_ml, diff, erasure, bit_mask = result_view(base, context.job)
                result_fields = ["%x" % x_ml, "%x" % diff, "%d" % erasure, "%x" % bit_mask,
                                 "%x" % ((1 << context.job["layers"]) - 1)]
        lines.append(" ".join(
            ["%d" % init_valid, "%d" % init_ctx, "%x" % kill, "%d" % set_valid, "%x" % set_value,
             "%d" % radius_ctx, "%d" % radius_check] + radius_fields +
            ["%d" % result_ctx, "%d" % result_check] + result_fields))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(" ".join("%s=%d" % item for item in counts.items()), file=sys.stderr)


if __name__ == "__main__":
    main()
