import functools
import heapq
import itertools

import numpy as np

MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM256 = range(4)


# CONSTELLATIONS

def bits_per_axis(mod):
    return mod + 1


def axis_levels(mod):
    """Unit-energy axis amplitudes, ordered from the most negative point."""
    points = 1 << bits_per_axis(mod)
    levels = np.arange(points) * 2.0 - (points - 1)
    return levels / np.sqrt(2.0 * (points * points - 1) / 3.0)


@functools.lru_cache(maxsize=None)
def axis_labels(mod):
    """Binary-reflected Gray label bits per axis point, label bit 0 the MSB."""
    count = bits_per_axis(mod)
    labels = np.zeros((1 << count, count), dtype=np.int64)
    for point in range(1 << count):
        gray = point ^ (point >> 1)
        for bit in range(count):
            labels[point, bit] = (gray >> (count - 1 - bit)) & 1
    return labels


@functools.lru_cache(maxsize=None)
def constellation(mod):
    """Points indexed by re_point * M + im_point and their label bits (real axis first)."""
    levels = axis_levels(mod)
    labels = axis_labels(mod)
    side = len(levels)
    points = (levels[:, None] + 1j * levels[None, :]).reshape(-1)
    bits = np.concatenate(
        [np.repeat(labels, side, axis=0), np.tile(labels, (side, 1))], axis=1)
    return points, bits


# CHANNEL AND NOISE

def random_channel(rng, ports, layers):
    return (rng.standard_normal((ports, layers)) + 1j * rng.standard_normal((ports, layers))) / np.sqrt(2.0)


def random_indices(rng, mods):
    return np.array([rng.integers(0, 1 << (2 * bits_per_axis(m))) for m in mods])


def noise_variance(snr_db, layers):
    """Noise variance per receive port for an SNR per port of layers / sigma^2."""
    return layers / (10.0 ** (snr_db / 10.0))


# EXHAUSTIVE ML AND MAX-LOG

def exhaustive_metrics(h, y, mods):
    """Metrics ||y - H s||^2 over every candidate, candidates in row-major order of layer indices."""
    sets = [constellation(m)[0] for m in mods]
    candidates = np.array(list(itertools.product(*sets))).T
    residual = y[:, None] - h @ candidates
    return np.sum(np.abs(residual) ** 2, axis=0)


def candidate_bits(mods):
    """Label bits of every candidate, one row per candidate, layers in order."""
    labels = [constellation(m)[1] for m in mods]
    rows = [np.concatenate(combo) for combo in itertools.product(*labels)]
    return np.array(rows, dtype=np.int64)


def exhaustive_ml_batch(h, y, mods):
    """Exhaustive ML over a batch through the QR of H; returns indices per layer and all metrics.

    h has shape (batch, ports, layers) and y (batch, ports). The metric differs from
    ||y - H s||^2 only by the energy of y outside the column space, which is the same
    for every candidate.
    """
    batch, _, layers = h.shape
    q, r = np.linalg.qr(h)
    yt = np.einsum("bpl,bp->bl", q.conj(), y)
    sets = [constellation(m)[0] for m in mods]
    sizes = [len(s) for s in sets]
    metric = np.zeros((batch,) + (1,) * layers)
    partial = np.zeros((batch,) + (1,) * layers, dtype=complex)
    for level in range(layers - 1, -1, -1):
        shape = [1] * layers
        shape[level] = sizes[level]
        symbol = sets[level].reshape(shape)
        interference = np.zeros((batch,) + (1,) * layers, dtype=complex)
        for column in range(level + 1, layers):
            cshape = [1] * layers
            cshape[column] = sizes[column]
            interference = interference + r[:, level, column].reshape((batch,) + (1,) * layers) * sets[column].reshape(cshape)
        residual = yt[:, level].reshape((batch,) + (1,) * layers) - interference - r[:, level, level].reshape((batch,) + (1,) * layers) * symbol
        metric = metric + np.abs(residual) ** 2
    del partial
    flat = metric.reshape(batch, -1)
    best = np.argmin(flat, axis=1)
    indices = np.array(np.unravel_index(best, sizes)).T
    return indices, flat


def maxlog_from_metrics(flat, mods, noise):
    """Max-log LLRs, positive favouring bit 1, scaled by 1/sigma^2."""
    bits = candidate_bits(mods)
    llrs = np.zeros((flat.shape[0], bits.shape[1]))
    for column in range(bits.shape[1]):
        one = bits[:, column] == 1
        llrs[:, column] = (np.min(flat[:, ~one], axis=1) - np.min(flat[:, one], axis=1))
    return llrs / noise


# SPHERE DECODERS

def _children(b, r_diag, points):
    distances = np.abs(b - r_diag * points) ** 2
    order = np.argsort(distances, kind="stable")
    return order, distances


def sphere_decode(h, y, mods):
    """Unconstrained depth-first Schnorr-Euchner sphere decoder, exact ML hard decision."""
    layers = h.shape[1]
    q, r = np.linalg.qr(h)
    yt = q.conj().T @ y
    sets = [constellation(m)[0] for m in mods]
    best = [np.inf, None]
    path = [0] * layers
    nodes = [0]

    def visit(level, ped):
        b = yt[level] - sum(r[level, j] * sets[j][path[j]] for j in range(level + 1, layers))
        order, distances = _children(b, r[level, level], sets[level])
        for index in order:
            metric = ped + distances[index]
            nodes[0] += 1
            if metric >= best[0]:
                break
            path[level] = index
            if level == 0:
                best[0] = metric
                best[1] = list(path)
            else:
                visit(level - 1, metric)

    visit(layers - 1, 0.0)
    return np.array(best[1]), best[0], nodes[0]


def single_tree_search(h, y, mods, clip=np.inf):
    """Floating-point single-tree search; exact max-log when clip is infinite.

    Returns indices per layer, and per bit (layers in order, real axis first) the
    counter-hypothesis difference lambda_notML - lambda_ML, clipped to clip.
    """
    layers = h.shape[1]
    q, r = np.linalg.qr(h)
    yt = q.conj().T @ y
    constellations = [constellation(m) for m in mods]
    sets = [c[0] for c in constellations]
    labels = [c[1] for c in constellations]
    offsets = np.cumsum([0] + [labels[j].shape[1] for j in range(layers)])
    state = {"ml": np.inf, "x": None}
    counter = np.full(offsets[-1], np.inf)
    path = [0] * layers

    def radius(level):
        if state["x"] is None:
            return np.inf
        limit = state["ml"]
        for j in range(layers):
            span = counter[offsets[j]:offsets[j + 1]]
            if j <= level or path[j] != state["x"][j]:
                limit = max(limit, np.max(span))
        return limit

    def leaf(metric):
        bits = np.concatenate([labels[j][path[j]] for j in range(layers)])
        if state["x"] is None:
            state["ml"], state["x"] = metric, list(path)
            return
        ml_bits = np.concatenate([labels[j][state["x"][j]] for j in range(layers)])
        differ = bits != ml_bits
        if metric < state["ml"]:
            counter[differ] = state["ml"]
            state["ml"], state["x"] = metric, list(path)
        else:
            counter[differ] = np.minimum(counter[differ], metric)
        np.minimum(counter, state["ml"] + clip, out=counter)

    def visit(level, ped):
        b = yt[level] - sum(r[level, j] * sets[j][path[j]] for j in range(level + 1, layers))
        order, distances = _children(b, r[level, level], sets[level])
        for index in order:
            metric = ped + distances[index]
            path[level] = index
            if metric >= radius(level):
                break
            if level == 0:
                leaf(metric)
            else:
                visit(level - 1, metric)

    visit(layers - 1, 0.0)
    diff = np.minimum(counter - state["ml"], clip)
    return np.array(state["x"]), diff


def clipped_maxlog(h, y, mods, clip):
    """Exact max-log clipped at clip, as single_tree_search, from every candidate within the clip."""
    layers = h.shape[1]
    q, r = np.linalg.qr(h)
    yt = q.conj().T @ y
    x_ml, ml, _ = sphere_decode(h, y, mods)
    sets = [constellation(m)[0] for m in mods]
    limit = ml + clip

    # Partial paths within the limit, from the root down
    paths = np.zeros((1, layers), dtype=np.int64)
    peds = np.zeros(1)
    for level in range(layers - 1, -1, -1):
        b = np.full(len(paths), yt[level])
        for column in range(level + 1, layers):
            b = b - r[level, column] * sets[column][paths[:, column]]
        metrics = peds[:, None] + np.abs(b[:, None] - r[level, level] * sets[level][None, :]) ** 2
        rows, symbols = np.nonzero(metrics <= limit)
        paths = paths[rows]
        paths[:, level] = symbols
        peds = metrics[rows, symbols]

    # Best candidate with each bit flipped
    bits = np.concatenate([constellation(m)[1][paths[:, j]] for j, m in enumerate(mods)], axis=1)
    ml_bits = np.concatenate([constellation(m)[1][x_ml[j]] for j, m in enumerate(mods)])
    diff = np.full(bits.shape[1], clip)
    for column in range(bits.shape[1]):
        flipped = bits[:, column] != ml_bits[column]
        if np.any(flipped):
            diff[column] = min(clip, np.min(peds[flipped]) - ml)
    return x_ml, diff


def maxlog_brute(h, y, mods):
    """Exact max-log by enumerating every candidate; for small cases only."""
    metrics = exhaustive_metrics(h, y, mods)
    bits = candidate_bits(mods)
    best = int(np.argmin(metrics))
    diff = np.zeros(bits.shape[1])
    for column in range(bits.shape[1]):
        other = bits[:, column] != bits[best, column]
        diff[column] = np.min(metrics[other]) - metrics[best]
    sizes = [1 << (2 * bits_per_axis(m)) for m in mods]
    return np.array(np.unravel_index(best, sizes)), diff, metrics


def kbest_decode(h, y, mods, k):
    """Floating-point K-best breadth-first detector, hard decision only."""
    layers = h.shape[1]
    q, r = np.linalg.qr(h)
    yt = q.conj().T @ y
    sets = [constellation(m)[0] for m in mods]
    survivors = [(0.0, ())]
    for level in range(layers - 1, -1, -1):
        expanded = []
        for ped, tail in survivors:
            chosen = dict(zip(range(layers - 1, level, -1), tail))
            b = yt[level] - sum(r[level, j] * sets[j][chosen[j]] for j in range(level + 1, layers))
            distances = np.abs(b - r[level, level] * sets[level]) ** 2
            for index in range(len(sets[level])):
                expanded.append((ped + distances[index], tail + (index,)))
        survivors = heapq.nsmallest(k, expanded, key=lambda item: item[0])
    metric, tail = survivors[0]
    return np.array(list(reversed(tail))), metric
