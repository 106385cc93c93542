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
    def above(t):
        return u >= t * r if r >= 0 else u <= t * r

    start = sum(1 for n in range(points - 1) if above(2 * n + 2 - points))
    direction = 1 if above(value(start, points)) else -1
    return start, direction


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
        self.lambda_ml = INF
        self.x_ml = [(0, 0)] * 4
        self.counter = [INF] * 32
        self.level_max = [INF] * self.layers
        self.pending = None
        self.nodes = 0
        self.trace = []
        self.entered = []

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
        node = Level(b, self.job["r"]["diag"][level], self.points[level])
        self.entered.append(node)
        return node

    # Soft-output state

    def layer_max(self, level):
        return self.level_max[level]

    def radius(self, level, path):
        level_max = self.level_max
        limit = max(level_max[:level + 1])
        x_ml = self.x_ml
        for other in range(level + 1, self.top + 1):
            if path[other] != x_ml[other] and level_max[other] > limit:
                limit = level_max[other]
        return limit

    def bias_sum(self, path):
        total = 0
        for level in range(self.layers):
            n_re, n_im = path[level]
            norm = value(n_re, self.points[level]) ** 2 + value(n_im, self.points[level]) ** 2
            total += self.job["bias"][level] * norm
        return total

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

    def apply_pending(self):
        if self.pending is None:
            return
        metric, leaf = self.pending
        self.pending = None
        differs = self.differing_bits(leaf)
        if metric < self.lambda_ml:
            for b in differs:
                self.counter[b] = self.lambda_ml
            self.lambda_ml = metric
            self.x_ml = list(leaf)
        else:
            for b in differs:
                self.counter[b] = min(self.counter[b], metric)
        ceiling = self.lambda_ml + self.job["clip"]
        counter = self.counter
        for b in self.used:
            if counter[b] > ceiling:
                counter[b] = ceiling
        self.level_max = [max(counter[b] for b in self.level_bits[level]) for level in range(self.layers)]

    def leaf_visit(self, path, radius, ped):
        metric = ped - self.bias_sum(path)
        if metric <= radius:
            self.pending = (metric, list(path))

    # Walks

    def run(self):
        if self.mode == SEARCH_KBEST:
            self.run_kbest()
        else:
            self.run_depth_first()
        self.apply_pending()
        return self

    def run_depth_first(self):
        widen = self.job["widen"]
        path = [(0, 0)] * 4
        path_ped = [0] * 5
        level = self.top
        levels = {level: self.enter(level, path)}
        while True:
            node = levels[level]
            child, step = node.visit()
            path[level] = child
            radius = self.radius(level, path)
            ped = min(PED_MAX, path_ped[level + 1] + step)
            inside = ped <= radius + widen
            self.nodes += 1
            self.trace.append((level, child, ped, inside))
            self.apply_pending()
            if inside and level == 0:
                self.leaf_visit(path, radius, ped)
            if self.nodes == self.budget:
                return
            if inside and level > 0:
                path_ped[level] = ped
                level -= 1
                levels[level] = self.enter(level, path)
                continue
            if inside:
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

    def run_kbest(self):
        widen = self.job["widen"]
        k = self.kbest
        survivors = [(0, [(0, 0)] * 4)]
        for level in range(self.top, -1, -1):
            candidates = []
            for position, (parent_ped, parent_path) in enumerate(survivors):
                path = list(parent_path)
                node = self.enter(level, path)
                first = True
                while True:
                    if self.nodes == self.budget:
                        return
                    reserve = (len(survivors) - position - 1) + k * level
                    if not first and self.budget - self.nodes - 1 < reserve:
                        break
                    self.nodes += 1
                    first = False
                    child, step = node.visit()
                    path[level] = child
                    ped = min(PED_MAX, parent_ped + step)
                    if level > 0:
                        inside = len(candidates) < k or ped < candidates[k - 1][0]
                        self.trace.append((level, child, ped, inside))
                        if inside:
                            slot = len(candidates)
                            while slot > 0 and candidates[slot - 1][0] > ped:
                                slot -= 1
                            candidates.insert(slot, (ped, list(path)))
                            del candidates[k:]
                    else:
                        radius = self.radius(0, path)
                        inside = ped <= radius + widen
                        self.trace.append((level, child, ped, inside))
                        self.apply_pending()
                        if inside:
                            self.leaf_visit(path, radius, ped)
                    if inside:
                        ok = node.advance()
                    elif node.col == 0:
                        ok = False
                    else:
                        ok = node.next_row()
                    if not ok:
                        break
            survivors = candidates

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
