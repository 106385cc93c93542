import functools

PED_MAX = (1 << 26) - 1
INF = (1 << 31) - 1
DIFF_MAX = (1 << 24) - 1
E_LIMIT = 1 << 17
SEARCH_FIXED_LAT = 12
SEARCH_DF, SEARCH_KBEST = 0, 1


def points_per_axis(mod):
    return 1 << (mod + 1)


def value(index, points):
    return 2 * index - (points - 1)


def gray(index):
    return index ^ (index >> 1)


def label_bit(index, bits, j):
    return (gray(index) >> (bits - 1 - j)) & 1


def times_symbol(r, symbol, points):
    """R * v(s) for a complex R {i, q} and symbol (n_re, n_im), exact."""
    v_re, v_im = value(symbol[0], points), value(symbol[1], points)
    return (r["i"] * v_re - r["q"] * v_im, r["i"] * v_im + r["q"] * v_re)


# AXIS ENUMERATION

def slice_axis(u, r, points):
    boundaries = range(2 - points, points - 1, 2)
    if r >= 0:
        start = sum(1 for t in boundaries if u >= t * r)
        above = u >= value(start, points) * r
    else:
        start = sum(1 for t in boundaries if u <= t * r)
        above = u <= value(start, points) * r
    return start, 1 if above else -1


class Axis:
    def __init__(self, start, direction, points):
        self.points = points
        self.start = start
        self.direction = direction
        self.high = self.low = self.current = start
        self.side = direction

    def has_next(self):
        return self.high < self.points - 1 or self.low > 0

    def next(self):
        if (self.side == 1 and self.high < self.points - 1) or self.low == 0:
            self.high += 1
            self.current = self.high
            self.side = -1
        else:
            self.low -= 1
            self.current = self.low
            self.side = 1


class Level:
    """Children of one node in row-by-row zig-zag order."""

    def __init__(self, b, r, points):
        self.b = b
        self.r = r
        self.points = points
        starts = [slice_axis(b[axis], r, points) for axis in (0, 1)]
        self.starts = starts
        second = []
        for axis in (0, 1):
            probe = Axis(starts[axis][0], starts[axis][1], points)
            probe.next()
            second.append(abs(b[axis] - r * value(probe.current, points)))
        self.outer_axis = 0 if second[0] > second[1] else 1
        self.inner_axis = 1 - self.outer_axis
        self.outer = Axis(*starts[self.outer_axis], points)
        self.inner = Axis(*starts[self.inner_axis], points)
        self.col = 0
        self.row = 0
        self.visits = []

    def child(self):
        symbol = [0, 0]
        symbol[self.outer_axis] = self.outer.current
        symbol[self.inner_axis] = self.inner.current
        return tuple(symbol)

    def increment(self, symbol):
        errors = [self.b[axis] - self.r * value(symbol[axis], self.points) for axis in (0, 1)]
        if abs(errors[0]) >= E_LIMIT or abs(errors[1]) >= E_LIMIT:
            return PED_MAX
        return min(PED_MAX, (errors[0] ** 2 + errors[1] ** 2 + 128) >> 8)

    def visit(self):
        """Current child and its PED increment, recorded in visit order."""
        symbol = self.child()
        step = self.increment(symbol)
        self.visits.append((self.row, self.col, symbol, step))
        return symbol, step

    def advance(self):
        if self.inner.has_next():
            self.inner.next()
            self.col += 1
            return True
        return self.next_row()

    def next_row(self):
        if self.outer.has_next():
            self.outer.next()
            self.inner = Axis(*self.starts[self.inner_axis], self.points)
            self.col = 0
            self.row += 1
            return True
        return False


# LEAF SET

def leaf_cost(b, u, c, v):
    return b * b - 2 * u * v + c * v * v


@functools.lru_cache(maxsize=None)
def flip_candidates(points, bits, best, j):
    """(low, high) for c > 0 and for c <= 0 of label bit j around the best point, None where absent."""
    others = [n for n in range(points) if label_bit(n, bits, j) != label_bit(best, bits, j)]
    below = [n for n in others if n < best]
    above = [n for n in others if n > best]
    convex = (max(below) if below else None, min(above) if above else None)
    return convex, (min(others), max(others))


def leaf_axis(b, r, c, points, bits):
    """Best point of one level-0 axis and the flip point of each label bit, with their costs."""
    u = r * b

    def larger_wins(low, high):
        return u >= c * ((value(low, points) + value(high, points)) // 2)

    if c > 0:
        best = sum(1 for t in range(2 - points, points - 1, 2) if u >= c * t)
    else:
        best = points - 1 if u >= 0 else 0

    flips = []
    for j in range(bits):
        convex, concave = flip_candidates(points, bits, best, j)
        low, high = convex if c > 0 else concave
        if low is None or low == high:
            flip = high
        elif high is None:
            flip = low
        else:
            flip = high if larger_wins(low, high) else low
        flips.append((flip, leaf_cost(b, u, c, value(flip, points))))
    return best, leaf_cost(b, u, c, value(best, points)), flips


def leaf_metric(ped, bias, cost):
    return min(PED_MAX, ped - bias + (cost + 128) // 256)


class LeafSet:
    """Best leaf below a level-1 node (or the root with one layer) and one flip leaf per level-0 bit."""

    def __init__(self, b, r, c, points, bits, ped, bias):
        axes = [leaf_axis(b[axis], r, c, points, bits) for axis in (0, 1)]
        self.best = (axes[0][0], axes[1][0])
        self.metric = leaf_metric(ped, bias, axes[0][1] + axes[1][1])
        self.flips = {}
        for axis in (0, 1):
            other = axes[1 - axis][1]
            for j, (flip, cost) in enumerate(axes[axis][2]):
                self.flips[4 * axis + j] = leaf_metric(ped, bias, cost + other)


class Visit:
    def __init__(self, level, path, ped, radius, sigma, omega, seen):
        self.level = level
        self.path = path  # symbols of the visited node and of the levels above it
        self.child = path[level]
        self.ped = ped
        self.radius = radius
        self.sigma = sigma
        self.omega = omega
        self.seen = seen


# SEARCH CONTEXT

class Search:
    def __init__(self, start):
        job = start["job"]
        self.job = job
        self.budget = start["budget"]
        self.mode = start["search_mode"]
        self.kbest = start["kbest_k"]
        self.layers = job["layers"]
        self.top = self.layers - 1
        self.mods = job["level_mods"]
        self.points = [points_per_axis(m) for m in self.mods]
        self.bits = [m + 1 for m in self.mods]
        self.used = [8 * level + 4 * axis + j
                     for level in range(self.layers)
                     for axis in (0, 1)
                     for j in range(self.bits[level])]
        self.level_bits = [[b for b in self.used if b // 8 == level] for level in range(self.layers)]

        # Largest bias of each level and of the levels below it
        self.largest = [job["bias"][level] * 2 * (self.points[level] - 1) ** 2 for level in range(self.layers)]
        self.below = [sum(self.largest[:level]) for level in range(self.layers)]

        self.lambda_ml = INF
        self.x_ml = [(0, 0)] * 4
        self.counter = [INF] * 32
        self.level_max = [INF] * self.layers
        self.pending = None
        self.nodes = 0
        self.visits = []
        self.entered = []
        self.completion = []

    # Channel access

    def upper(self, row, column):
        return self.job["r"]["upper"][column * (column - 1) // 2 + row]

    def interference_cancelled(self, level, path):
        y = self.job["y"][level]
        b_re, b_im = y["i"], y["q"]
        for column in range(level + 1, self.top + 1):
            p_re, p_im = times_symbol(self.upper(level, column), path[column], self.points[column])
            b_re -= p_re
            b_im -= p_im
        return (b_re, b_im)

    def enter(self, level, path):
        b = self.interference_cancelled(level, path)
        return Level(b, self.job["r"]["diag"][level], self.points[level])

    def norm(self, level, symbol):
        points = self.points[level]
        return value(symbol[0], points) ** 2 + value(symbol[1], points) ** 2

    def bias_sum(self, path, lowest=0):
        return sum(self.job["bias"][level] * self.norm(level, path[level])
                   for level in range(lowest, self.layers))

    def leaf_set(self, path, ped):
        b = self.interference_cancelled(0, path)
        return LeafSet(b, self.job["r"]["diag"][0], self.job["c0"], self.points[0], self.bits[0],
                       ped, self.bias_sum(path, 1))

    # Soft-output state

    def radius(self, level, path):
        level_max = self.level_max
        limit = max(level_max[:level + 1])
        x_ml = self.x_ml
        for other in range(level + 1, self.top + 1):
            if path[other] != x_ml[other] and level_max[other] > limit:
                limit = level_max[other]
        return limit

    def label(self, level, symbol, b):
        axis = (b % 8) // 4
        return label_bit(symbol[axis], self.bits[level], b % 4)

    def differing_bits(self, leaf):
        differs = []
        for level in range(self.layers):
            mine, theirs = leaf[level], self.x_ml[level]
            if mine == theirs:
                continue
            bits = self.bits[level]
            for axis in (0, 1):
                flipped = gray(mine[axis]) ^ gray(theirs[axis])
                for j in range(bits):
                    if (flipped >> (bits - 1 - j)) & 1:
                        differs.append(8 * level + 4 * axis + j)
        return differs

    def is_open(self, b, seen):
        lambda_ml, counter = seen
        return lambda_ml == INF or counter[b] >= lambda_ml + self.job["clip"]

    def merge_pending(self):
        if self.pending is None:
            return
        leaves, path, radius = self.pending
        self.pending = None
        metric = leaves.metric
        if metric > radius:
            return
        leaf = list(path)
        leaf[0] = leaves.best
        counter = self.counter

        differs = self.differing_bits(leaf)
        new_ml = metric < self.lambda_ml
        for b in differs:
            counter[b] = self.lambda_ml if new_ml else min(counter[b], metric)
        if new_ml:
            self.lambda_ml = metric
            self.x_ml = leaf

        # Flip leaves after the branch, with x_ML as it is now: a new x_ML is the
        # leaf itself, a kept one still differs from it exactly where it did
        same = set(self.level_bits[0]) if new_ml else set(self.level_bits[0]) - set(differs)
        for b in self.level_bits[0]:
            flip = leaves.flips[b]
            if b in same and flip <= radius:
                counter[b] = min(counter[b], flip)

        ceiling = self.lambda_ml + self.job["clip"]
        for b in self.used:
            if counter[b] > ceiling:
                counter[b] = ceiling
        self.level_max = [max(counter[b] for b in self.level_bits[level]) for level in range(self.layers)]

    # Node visit

    def visit(self, level, child, step, path, parent_ped):
        """One visit of a child at level 1 or above; path holds the symbols above it."""
        radius = self.radius(level, path)
        ped = min(PED_MAX, parent_ped + step)
        reduced = ped - self.bias_sum(path, level + 1) - self.below[level]
        sigma = reduced - self.largest[level]
        omega = reduced - self.job["bias"][level] * self.norm(level, child)
        self.nodes += 1
        seen = (self.lambda_ml, list(self.counter))
        self.merge_pending()
        node_path = list(path)
        node_path[level] = child
        if level == 1 and omega <= radius:
            self.pending = (self.leaf_set(node_path, ped), node_path, radius)
        record = Visit(level, node_path, ped, radius, sigma, omega, seen)
        self.visits.append(record)
        return record

    def visit_root(self):
        path = [(0, 0)] * 4
        radius = self.radius(0, path)
        self.nodes += 1
        self.merge_pending()
        self.pending = (self.leaf_set(path, 0), path, radius)
        self.visits.append(Visit(0, path, 0, radius, None, None, (self.lambda_ml, list(self.counter))))

    # Walks

    def run(self):
        if self.layers == 1:
            self.visit_root()
        elif self.mode == SEARCH_KBEST:
            self.run_kbest()
        else:
            self.run_depth_first()
        self.merge_pending()
        return self

    def walk_level(self, level, path):
        node = self.enter(level, path)
        self.entered.append(node)
        return node

    def run_depth_first(self):
        path = [(0, 0)] * 4
        path_ped = [0] * 5
        level = self.top
        levels = {level: self.walk_level(level, path)}
        completed = False
        while True:
            node = levels[level]
            child, step = node.visit()
            path[level] = child
            record = self.visit(level, child, step, path, path_ped[level + 1])
            if self.nodes == self.budget:
                return
            if level > 1 and record.omega <= record.radius:
                path_ped[level] = record.ped
                level -= 1
                levels[level] = self.walk_level(level, path)
                continue
            if level == 1 and not completed:
                completed = True
                base = {j: (path_ped[j], list(path)) for j in range(2, self.top + 1)}
                if not self.complete(base, record.seen):
                    return
            if record.sigma <= record.radius:
                ok = node.advance()
            elif node.col == 0:
                ok = False
            else:
                ok = node.next_row()
            while not ok:
                level += 1
                if level > self.top:
                    return
                ok = levels[level].advance()

    def flip_child(self, node, axis, j):
        start, direction = node.starts[axis]
        bits = self.bits_of(node)
        sequence = Axis(start, direction, node.points)
        while label_bit(sequence.current, bits, j) == label_bit(start, bits, j):
            sequence.next()
        child = [node.starts[0][0], node.starts[1][0]]
        child[axis] = sequence.current
        return tuple(child)

    @staticmethod
    def bits_of(node):
        return node.points.bit_length() - 1

    def complete(self, base, seen):
        """Counter-hypothesis paths; False when the budget ran out."""
        # A K-best search can spend its whole budget on level 1, so no completion visit is left
        if self.nodes == self.budget:
            return False
        for b in self.used:
            level = b // 8
            if level == 0 or not self.is_open(b, seen):
                continue
            axis, j = (b % 8) // 4, b % 4
            parent_ped, path = base[level + 1] if level < self.top else (0, [(0, 0)] * 4)
            path = list(path)
            node = self.enter(level, path)
            child = self.flip_child(node, axis, j)
            while True:
                step = node.increment(child)
                record = self.visit(level, child, step, path, parent_ped)
                self.completion.append((b, record))
                seen = record.seen
                if self.nodes == self.budget:
                    return False
                if record.omega > record.radius or level == 1:
                    break
                path[level] = child
                parent_ped = record.ped
                level -= 1
                node = self.enter(level, path)
                child = node.child()
        return True

    def run_kbest(self):
        k = self.kbest
        survivors = [(0, [(0, 0)] * 4)]
        base = {}
        seen = None
        for level in range(self.top, 0, -1):
            candidates = []
            for position, (parent_ped, parent_path) in enumerate(survivors):
                path = list(parent_path)
                node = self.walk_level(level, path)
                first = True
                while True:
                    if self.nodes == self.budget:
                        return
                    reserve = (len(survivors) - position - 1) + k * (level - 1)
                    if not first and self.budget - self.nodes - 1 < reserve:
                        break
                    first = False
                    child, step = node.visit()
                    path[level] = child
                    record = self.visit(level, child, step, path, parent_ped)
                    seen = record.seen
                    if level > 1:
                        inside = len(candidates) < k or record.ped < candidates[k - 1][0]
                        if inside:
                            slot = len(candidates)
                            while slot > 0 and candidates[slot - 1][0] > record.ped:
                                slot -= 1
                            candidates.insert(slot, (record.ped, list(path)))
                            del candidates[k:]
                    else:
                        inside = record.sigma <= record.radius
                    if inside:
                        ok = node.advance()
                    elif node.col == 0:
                        ok = False
                    else:
                        ok = node.next_row()
                    if not ok:
                        break
            if level > 1:
                survivors = candidates
                base[level] = candidates[0]
        self.complete(base, seen)

    # Result

    def result(self):
        job = self.job
        erasure = self.lambda_ml == INF
        x_ml = [[0, 0] for _ in range(4)]
        diff = [0] * 32
        if not erasure:
            for level in range(self.layers):
                x_ml[level] = list(self.x_ml[level])
            for b in self.used:
                diff[b] = min(DIFF_MAX, self.counter[b] - self.lambda_ml)
        return {
            "seq": job["seq"], "tag": job["tag"], "k": job["k"],
            "erasure": int(erasure), "layers": job["layers"],
            "level_mods": list(job["level_mods"]), "x_ml": x_ml, "diff": diff,
            "nodes": self.nodes, "inv_noise": job["inv_noise"], "perm": list(job["perm"]),
        }

    def cycles(self):
        return 4 * self.nodes + SEARCH_FIXED_LAT


def run_search(start):
    search = Search(start).run()
    return search.result(), search.cycles(), search
