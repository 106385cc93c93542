from collections import deque

import numpy as np

SEARCH_FIXED_LAT = 12
BUDGET_TABLE = 512
READY_QUEUE_DEPTH = 512
REMOVAL_DELAY = 3  # a flush on f removes the cut jobs whose first turn comes on f + REMOVAL_DELAY or later


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def time_limit(deadline, cycle):
    slack = signed32(deadline - cycle - SEARCH_FIXED_LAT)
    return 0 if slack < 0 else min(511, slack >> 2)


def need_of(cfg, layers):
    path = max(1, layers - 1)
    return cfg["kbest_k"] * path if cfg["search_mode"] else path


# DISPATCHER

class Window:
    """Budget pool over the last N REs to leave the ready queue, one cycle in five steps."""

    def __init__(self):
        self.entries = deque()  # [serial, seq, balance, cycle of its credit, dispatched], oldest first
        self.total = 0  # S
        self.joined = (0, 0, 0)  # A_w, N_w, carry_w
        self.serial = 0
        self.credits = {}  # due cycle -> (serial, credit)
        self.clear_on = None
        self.fate = {}  # serial -> (how its entry went, cycle)
        self.slid_savings = 0  # positive balances that slid out since the last clear
        self.counts = {}
        self.clears = []  # (cycle, kind, S before, entries, N_w, entries still waiting for a result)
        self.credit_log = []  # (cycle, seq, outcome)
        self.leaves = []  # (cycle, seq, balance, credited, N_w)
        self.lowest = 0
        self.highest = 0

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    def credit(self, cycle, serial, amount):
        self.credits[cycle + 3] = (serial, amount)

    def find(self, serial):
        if serial is None or not self.entries:
            return None
        index = serial - self.entries[0][0]
        return self.entries[index] if 0 <= index < len(self.entries) else None

    def clear(self, t, kind):
        waiting = sum(1 for entry in self.entries if entry[4] and entry[3] is None)
        self.clears.append((t, kind, self.total, len(self.entries), self.joined[1], waiting))
        self.count(f"pool_clear_{kind}")
        if self.entries and len(self.entries) == self.joined[1]:
            self.count(f"pool_clear_{kind}_full")
        if waiting:
            self.count(f"pool_clear_{kind}_in_flight")
        for entry in self.entries:
            self.fate[entry[0]] = (kind, t)
        self.entries.clear()
        self.total = 0
        self.slid_savings = 0

    def settle(self, t, leaving):
        """Clear and credit. leaving holds A, N and carry-over of a job that leaves dispatched or
        erased on t."""
        if self.clear_on == t:
            self.clear(t, "abort")
        elif leaving is not None and leaving != self.joined:
            self.clear(t, "config")

        due = self.credits.pop(t, None)
        if due is None:
            return
        serial, amount = due
        entry = self.find(serial)
        if entry is not None:
            entry[2] += amount
            entry[3] = t
            self.total += amount
            self.highest = max(self.highest, self.total)
            outcome = "applied"
        else:
            kind, cycle = self.fate.get(serial, ("unknown", None))
            if kind == "slid":
                outcome = "after_leave"
            else:
                outcome = f"{'on' if cycle == t else 'after'}_{kind}_clear"
        self.credit_log.append((t, None if entry is None else entry[1], outcome))
        self.count(f"pool_credit_{outcome}")

        # Credits of searches that left nodes unused
        if amount > 0:
            self.count(f"pool_saving_{outcome}")

    def share(self, cfg):
        return max(0, self.total) >> cfg["share_shift"] if cfg["carry_over"] else 0

    def join(self, t, seq, cfg, balance, dispatched):
        """Join and leave. Returns the serial number of the new entry."""
        serial = self.serial
        self.serial += 1
        self.entries.append([serial, seq, balance, None, dispatched])
        self.total += balance
        self.joined = (cfg["allowance"], cfg["window"], cfg["carry_over"])
        if len(self.entries) > self.joined[1]:
            gone = self.entries.popleft()
            self.total -= gone[2]
            self.fate[gone[0]] = ("slid", t)
            self.leaves.append((t, gone[1], gone[2], gone[3], self.joined[1]))
            self.slid_savings += max(0, gone[2])
            if gone[3] == t:
                self.count("pool_credit_on_leave")
        if len(self.entries) > self.joined[1]:
            raise RuntimeError(f"cycle {t}: {len(self.entries)} entries in a window of {self.joined[1]}")
        if not -256 <= balance <= 511 or not -256 * self.joined[1] <= self.total <= cfg["allowance"] * self.joined[1]:
            raise RuntimeError(f"cycle {t}: balance {balance} or S = {self.total} out of its range")
        self.lowest = min(self.lowest, self.total)
        self.highest = max(self.highest, self.total)
        return serial

    def abort(self, t):
        self.clear_on = t + 1


class Dispatcher:
    """Ready queue, budget window and context choice, one turn per cycle."""

    def __init__(self, num_pe, pool=None, compare_window=None):
        self.num_pe = num_pe
        self.queue = deque()  # [cycle presented, job, first turn taken, cycle from which a cut removes it]
        self.newest = None  # seq of the latest job presented
        self.deepest = 0
        self.removed = []  # (cycle, job) of the jobs a cut removed
        self.cut_log = []  # (flush cycle, cut point, distance to the newest seq, jobs marked)
        self.pool = pool if pool is not None else Window()
        self.budgets = {}
        self.grants = []
        self.log = []

        # A second window of compare_window entries, fed with the same balances and credits, gives
        # the share and budget each job would see with that N up to its own dispatch.
        self.compare_window = compare_window
        self.compared = Window() if compare_window is not None else None
        self.compared_serials = {}

    def present(self, cycle, job):
        self.queue.append([cycle, job, False, None])
        self.newest = job["seq"]
        self.deepest = max(self.deepest, len(self.queue))

    def cut(self, cycle, point):
        """Flush on cycle with cut point s. Called after the jobs presented on cycle. A queued job
        from s to the newest seq that has not had its turn is removed if that turn would come on
        cycle + REMOVAL_DELAY or later, and the job behind it may then take its turn on that cycle."""
        if self.newest is None:
            self.cut_log.append((cycle, point, None, 0))
            return
        distance = (self.newest - point) & 0xFFFF
        marked = 0
        if distance < 1 << 15:
            for entry in self.queue:
                if not entry[2] and (entry[1]["seq"] - point) & 0xFFFF <= distance:
                    removal = cycle + REMOVAL_DELAY
                    entry[3] = removal if entry[3] is None else min(entry[3], removal)
                    marked += 1
        self.cut_log.append((cycle, point, distance, marked))

    def take_result(self, cycle, seq, nodes):
        budget, serial = self.budgets[seq % BUDGET_TABLE]
        self.pool.credit(cycle, serial, budget - nodes)
        if self.compared is not None:
            self.compared.credit(cycle, self.compared_serials[seq % BUDGET_TABLE], budget - nodes)

    def cycle(self, t, cfg_of, entry_before, free_before, abort=False):
        """One cycle. cfg_of(tag) and entry_before(tag) give the table on cycle t - 1, and
        free_before(context) the free status on cycle t - 1."""
        event = None
        cfg = None

        # Cut jobs leave without a turn
        while self.queue and not self.queue[0][2] and self.queue[0][3] is not None and t >= self.queue[0][3]:
            self.removed.append((t, self.queue.popleft()[1]))

        if self.queue and t >= self.queue[0][0] + 2:
            self.queue[0][2] = True
            _, job, _, _ = self.queue[0]
            entry = entry_before(job["tag"])
            cfg = cfg_of(job["tag"])
            if (not entry["valid"] or job["k"] >= entry["live_limit"]
                    or job["seq"] != (entry["seq_base"] + job["k"]) & 0xFFFF):
                event = ("drop", job)
            else:
                limit = time_limit(job["deadline"], t)
                if limit < need_of(cfg, job["layers"]):
                    event = ("erase", job)
                else:
                    phase = t % 4
                    for pe in range(self.num_pe):
                        if free_before(pe * 4 + phase):
                            event = ("dispatch", job, pe * 4 + phase, None)
                            break
            if event is not None:
                self.queue.popleft()

        # Budget window
        joins = event is not None and event[0] != "drop"
        self.pool.settle(t, (cfg["allowance"], cfg["window"], cfg["carry_over"]) if joins else None)
        compared_cfg = dict(cfg, window=self.compare_window) if joins and self.compared is not None else None
        if self.compared is not None:
            self.compared.settle(t, (cfg["allowance"], self.compare_window, cfg["carry_over"]) if joins else None)
        if joins:
            job = event[1]
            balance = cfg["allowance"]
            if event[0] == "dispatch":
                share = self.pool.share(cfg)
                want = max(cfg["floor_nodes"], cfg["allowance"] + share)
                budget = min(cfg["cap_nodes"], time_limit(job["deadline"], t), want)
                balance -= budget
                event = event[:3] + (budget,)
                grant = {"cycle": t, "seq": job["seq"], "allowance": cfg["allowance"],
                         "carry": cfg["carry_over"], "pool": self.pool.total, "share": share,
                         "budget": budget, "slid_savings": self.pool.slid_savings}
                if self.compared is not None:
                    grant["compared_share"] = self.compared.share(cfg)
                    grant["compared_budget"] = min(cfg["cap_nodes"], time_limit(job["deadline"], t),
                                                   max(cfg["floor_nodes"], cfg["allowance"] + grant["compared_share"]))
                self.grants.append(grant)
            serial = self.pool.join(t, job["seq"], cfg, balance, event[0] == "dispatch")
            if event[0] == "dispatch":
                self.budgets[job["seq"] % BUDGET_TABLE] = (event[3], serial)
            if self.compared is not None:
                compared_serial = self.compared.join(t, job["seq"], compared_cfg, balance, event[0] == "dispatch")
                if event[0] == "dispatch":
                    self.compared_serials[job["seq"] % BUDGET_TABLE] = compared_serial

        if abort:
            self.queue.clear()
            self.pool.abort(t)
            if self.compared is not None:
                self.compared.abort(t)
        if event:
            self.log.append((t,) + event)
        return event


# DISPATCH VECTORS

class StandIn:
    """Search array stand-in of the dispatcher vectors: min(n, B) visits per job."""

    def __init__(self, contexts):
        self.busy = {}
        self.free_from = [0] * contexts
        self.aborted = None

    def start(self, t, context, job, budget):
        nodes = min(job["n"], budget)
        self.busy[context] = (t + 4 * nodes + SEARCH_FIXED_LAT, job["seq"], nodes, job)
        self.free_from[context] = None

    def hand_over(self, t):
        # On the cycle after an abort pulse only a result that was ready on the pulse cycle leaves.
        last = t - 1 if self.aborted is not None else t
        ready = [(entry[0], context) for context, entry in self.busy.items() if entry[0] <= last]
        if not ready:
            return None
        _, context = min(ready)
        _, seq, nodes, _ = self.busy.pop(context)
        self.free_from[context] = t + 1
        return seq, nodes

    def abort(self, t):
        """Abort pulse on t: the array acts on it on t + 1, frees every context from t + 2, and
        can still hand over on t + 1 the one result that waited in its output buffer on t."""
        self.aborted = t

    def cut(self, t):
        """Drops every search on the cycle after the abort pulse, after that cycle's hand-over."""
        for context in list(self.busy):
            del self.busy[context]
            self.free_from[context] = t + 1
        self.aborted = None

    def kill(self, t, tag, limit):
        """Drops, at the end of cycle t, every search of the tag at or past a lowered live limit."""
        killed = []
        for context, entry in list(self.busy.items()):
            if entry[3]["tag"] == tag and entry[3]["k"] >= limit:
                del self.busy[context]
                self.free_from[context] = t + 1
                killed.append(entry[1])
        return killed

    def free(self, context, cycle):
        return self.free_from[context] is not None and self.free_from[context] <= cycle


def dispatch_case(rng, case):
    """Configuration, table and job arrivals of one dispatcher vector case."""
    base_cfg = {"allowance": 24, "floor_nodes": 4, "cap_nodes": 256, "window": 32, "share_shift": 2,
                "carry_over": 1, "search_mode": 0, "kbest_k": 4}
    cfgs = {0: dict(base_cfg), 1: dict(base_cfg, allowance=16, floor_nodes=8, search_mode=1, kbest_k=2,
                                         share_shift=1, window=16)}
    entries = [(0, 0, 1, 100, 3276), (0, 1, 1, 4000, 3276)]
    jobs = []
    aborts = []
    window = 600
    spacing = 12
    count = 160
    nodes = lambda: int(min(400, max(2, rng.geometric(1 / 40))))
    if case == "easy_hard":
        spacing, count = 2, 120
        cfgs[0].update(allowance=6, floor_nodes=2, share_shift=1)
        nodes_of = [20] * 60 + [400] * 60
    elif case == "tight":
        window = 160
    elif case == "abort":
        spacing, count = 3, 100
    elif case == "abort_ready":
        spacing, count = 3, 80
        nodes = lambda: int(rng.integers(2, 31))
    elif case == "need":
        spacing, count = 16, 96
    elif case == "nocarry":
        cfgs[0]["carry_over"] = 0
        cfgs[1]["carry_over"] = 0
    cycle = 20
    k = {0: 0, 1: 0}
    bases = {0: 100, 1: 4000}
    for index in range(count):
        tag = 0 if case == "easy_hard" else int(rng.random() < 0.3)
        layers = int(rng.integers(1, 5)) if case != "easy_hard" else 2
        n = nodes_of[index] if case == "easy_hard" else nodes()
        deadline = cycle - 9 + window - 128
        if case == "tight":
            deadline = cycle + int(rng.integers(0, 60))
        if case == "need":
            # Every other job is left one node short of its need on its first turn
            need = need_of(cfgs[tag], layers)
            short = index % 2
            deadline = cycle + 2 + SEARCH_FIXED_LAT + 4 * (need - short) + int(rng.integers(0, 4))
            n = int(rng.integers(1, need + 1))
        jobs.append({"cycle": cycle, "seq": (bases[tag] + k[tag]) & 0xFFFF, "tag": tag, "k": k[tag],
                     "deadline": deadline & 0xFFFFFFFF, "layers": layers, "n": n})
        k[tag] += 1
        cycle += spacing if case in ("easy_hard", "abort", "need") else int(rng.integers(2, 2 * spacing))
    flushes = []
    if case == "flush":
        # The pulse comes on the first cycle of the lowered limit, as for tag 0 on T + 49
        middle = jobs[len(jobs) // 2]["cycle"]
        before = sum(1 for job in jobs if job["tag"] == 0 and job["cycle"] <= middle)
        entries.append((middle, 0, 1, 100, max(1, before - 3)))
        flushes.append((middle, 0, max(1, before - 3)))
        entries.append((middle + 400, 0, 0, 100, 0))
        entries.append((middle + 420, 0, 1, 9000, 3276))
        renumbered = 0
        for job in jobs:
            if job["tag"] == 0 and job["cycle"] > middle + 420:
                job["k"] = renumbered
                job["seq"] = 9000 + renumbered
                renumbered += 1
    if case == "abort":
        abort = jobs[len(jobs) // 2]["cycle"] + 3
        aborts.append(abort)
        new_symbols_after_abort(abort, abort + 2, cfgs, entries, jobs)
    end = cycle + window + 200
    return cfgs, entries, jobs, aborts, end, flushes


# CUT CASES

class CutScenario:
    """Table, jobs, flush pulses and held contexts of a cut case, written as decisions of the
    timing unit. A decision visible on cycle v lowers the live limits on v and pulses the flush of
    tag j on v + j, and the search array drops the cut searches one cycle after each pulse."""

    def __init__(self, rng):
        self.rng = rng
        cfg = {"allowance": 24, "floor_nodes": 4, "cap_nodes": 256, "window": 32, "share_shift": 2,
               "carry_over": 1, "search_mode": 0, "kbest_k": 4}
        self.cfgs = {tag: dict(cfg) for tag in range(4)}
        self.entries = []
        self.jobs = []
        self.flushes = []
        self.kills = []
        self.holds = []
        self.bases = {}
        self.decisions = []  # flush pulse cycles of each decision
        self.end = 0
        self.expected = []  # (description, test of the dispatcher after the run)

    def symbol(self, cycle, tag, base, count):
        self.bases[tag] = base & 0xFFFF
        self.entries.append((cycle, tag, 1, base & 0xFFFF, count))

    def release(self, cycle, tag):
        self.entries.append((cycle, tag, 0, self.bases[tag], 0))

    def job(self, cycle, tag, k, lead=5000, n=None, layers=None):
        job = {"cycle": cycle, "seq": (self.bases[tag] + k) & 0xFFFF, "tag": tag, "k": k,
               "deadline": (cycle + lead) & 0xFFFFFFFF,
               "layers": int(self.rng.integers(1, 5)) if layers is None else layers,
               "n": int(min(200, max(2, self.rng.geometric(1 / 30)))) if n is None else n}
        self.jobs.append(job)
        return job

    def jobs_of(self, tag, first_k, count, cycle, gap, n=None):
        made = [self.job(cycle + index * gap, tag, first_k + index, n=n) for index in range(count)]
        return made, cycle + count * gap

    def stream(self, cycle, tag, first_k, count):
        """Jobs of a cutting symbol, with deadlines that a wait of about 100 cycles makes miss."""
        made = []
        for k in range(first_k, first_k + count):
            made.append(self.job(cycle, tag, k, lead=int(self.rng.integers(100, 160)),
                                 n=int(self.rng.integers(2, 12))))
            cycle += int(self.rng.integers(3, 9))
        return made, cycle

    def decide(self, visible, cuts, tag, count):
        """cuts maps each cut tag to its first flushed k, the oldest symbol first, and the new
        symbol on tag takes the seq of the oldest symbol's first cut RE."""
        oldest, first = next(iter(cuts.items()))
        self.decisions.append([visible + cut_tag for cut_tag in cuts])
        for cut_tag, k in cuts.items():
            self.entries.append((visible, cut_tag, 1, self.bases[cut_tag], k))
            self.flushes.append((visible + cut_tag, cut_tag, k))
            self.kills.append((visible + cut_tag + 1, cut_tag, k))
        self.symbol(visible, tag, self.bases[oldest] + first, count)

    def hold(self, first, last, mask=0xFF):
        self.holds.append((first, last, mask))

    def probe(self, end, num_pe, flushes=True):
        return run_dispatch(self.cfgs, self.entries, self.jobs, [], end, num_pe, self.kills,
                            flushes=self.flushes if flushes else (), holds=self.holds)["dispatcher"]

    def expect(self, description, test):
        self.expected.append((description, test))

    def expect_leave(self, job, cycle, kind):
        self.expect(f"seq {job['seq']} does not leave by {kind} on cycle {cycle}",
                    lambda dispatcher: leave_of(dispatcher, job) == (cycle, kind))

    def check(self, run):
        dispatcher = run["dispatcher"]
        for description, test in self.expected:
            if not test(dispatcher):
                raise RuntimeError(f"cut case: {description}")
        if dispatcher.deepest > READY_QUEUE_DEPTH - 2:
            raise RuntimeError(f"cut case: {dispatcher.deepest} jobs in the ready queue")

        # The capacity checks of the timing section keep the seqs in the queue less than 512 apart,
        # and the queue tells its jobs apart by their low nine bits, so the cases stay within that.
        queued = []
        for job in sorted(self.jobs, key=lambda job: job["cycle"]):
            queued = [other for other in queued
                      if leave_of(dispatcher, other)[0] is None or leave_of(dispatcher, other)[0] >= job["cycle"]]
            for other in queued:
                apart = (job["seq"] - other["seq"]) & 0xFFFF
                if min(apart, 0x10000 - apart) >= BUDGET_TABLE or apart == 0:
                    raise RuntimeError(f"cut case: seq {job['seq']} queued with seq {other['seq']}")
            queued.append(job)

        # Quiet input while a flush range holds a job
        for pulses in self.decisions:
            quiet_until = max(pulses) + 21
            for flush in pulses:
                held = [job for job in self.range_of(flush)
                        if leave_of(dispatcher, job)[0] is None or leave_of(dispatcher, job)[0] >= flush]
                if not held:
                    continue
                early = [job for job in self.jobs if flush < job["cycle"] < quiet_until]
                if early:
                    raise RuntimeError(f"cut case: seq {early[0]['seq']} presented on cycle {early[0]['cycle']} "
                                       f"while the range of the flush on {flush} holds seq {held[0]['seq']}")

                # A turn of a range job after f drops it, so the removal cycle cannot change an output
                for job in held:
                    cycle, kind = leave_of(dispatcher, job)
                    if cycle != flush and kind not in ("drop", "cut"):
                        raise RuntimeError(f"cut case: seq {job['seq']} of the range of the flush on {flush} "
                                           f"leaves by {kind} on cycle {cycle}")

    def range_of(self, flush):
        """Jobs presented on or before a flush cycle that lie in its range."""
        tag, k = next((tag, k) for cycle, tag, k in self.flushes if cycle == flush)
        base = [entry[3] for entry in sorted(self.entries) if entry[0] <= flush and entry[1] == tag][-1]
        point = (base + k) & 0xFFFF
        presented = [job for job in sorted(self.jobs, key=lambda job: job["cycle"]) if job["cycle"] <= flush]
        if not presented:
            return []
        distance = (presented[-1]["seq"] - point) & 0xFFFF
        if distance >= 1 << 15:
            return []
        return [job for job in presented if (job["seq"] - point) & 0xFFFF <= distance]


def leave_of(dispatcher, job):
    """Cycle and kind of a job's leave, a removal by a cut as "cut"."""
    for event in dispatcher.log:
        if event[2] is job:
            return event[0], event[1]
    for cycle, removed in dispatcher.removed:
        if removed is job:
            return cycle, "cut"
    return None, None


def cut_log_of(dispatcher, cycle):
    return next(entry for entry in dispatcher.cut_log if entry[0] == cycle)


def cut_queue(rng, num_pe):
    """A queue of some 400 live jobs of tag 0 behind two free contexts, cut just behind its head.
    The cutting symbol's jobs come from f + 23."""
    scenario = CutScenario(rng)
    scenario.symbol(0, 0, 65400, 3276)
    old, flush = scenario.jobs_of(0, 0, 420, 20, 2)
    flush -= 2
    scenario.hold(0, flush + 12, 0xEE)

    # The job at the head on the flush cycle is kept
    head = scenario.probe(flush, num_pe).queue[0][1]["k"]
    scenario.decide(flush, {0: head + 1}, 1, 3276)
    late, last = scenario.stream(flush + 23, 1, 0, 120)
    scenario.release(last + 400, 0)
    scenario.end = last + 800

    cut = old[head + 1:]
    scenario.expect("the cut range does not wrap", lambda _: cut[0]["seq"] > cut[-1]["seq"])
    scenario.expect(f"not every one of the {len(cut)} cut jobs removed",
                    lambda dispatcher: all(leave_of(dispatcher, job)[1] == "cut" for job in cut))
    scenario.expect("a job of the cutting symbol erased",
                    lambda dispatcher: all(leave_of(dispatcher, job)[1] == "dispatch" for job in late))

    # Without the pulse the cut jobs are dropped one per turn and the new jobs miss behind them
    without = scenario.probe(scenario.end, num_pe, flushes=False)
    missed = [job for job in late[:30] if leave_of(without, job)[1] != "erase"]
    if missed:
        raise RuntimeError(f"cut case: seq {missed[0]['seq']} meets its deadline without the flush")
    return scenario


def cut_tags(rng, num_pe):
    """One decision cuts three tags and empties the queue, the flush of the oldest removing every
    queued job that does not take a turn by f + 2. A second decision cuts two tags behind four
    live jobs that leave on f to f + 3."""
    scenario = CutScenario(rng)
    cycle = three_tags(scenario, num_pe, int(rng.integers(0, 1 << 16)))
    scenario.end = two_tags(scenario, cycle + 300) + 800
    return scenario


def three_tags(scenario, num_pe, base):
    scenario.symbol(0, 0, base, 150)
    scenario.symbol(0, 1, base + 150, 100)
    scenario.symbol(0, 2, base + 250, 1000)
    first, cycle = scenario.jobs_of(0, 0, 150, 20, 2)
    second, cycle = scenario.jobs_of(1, 0, 100, cycle, 2)
    third, cycle = scenario.jobs_of(2, 0, 80, cycle, 2)
    flush = cycle - 2
    scenario.hold(0, flush + 2, 0xFE)

    head = scenario.probe(flush, num_pe).queue[0][1]["k"]
    scenario.decide(flush, {0: head, 1: 0, 2: 0}, 3, 400)
    _, cycle = scenario.stream(flush + 23, 3, 0, 40)
    queued = first[head:] + second + third
    scenario.expect("a queued job of the cut tags left after f + 3",
                    lambda dispatcher: all(leave_of(dispatcher, job)[0] <= flush + 3 for job in queued))
    scenario.expect("fewer than 300 jobs removed",
                    lambda dispatcher: sum(1 for job in queued if leave_of(dispatcher, job)[1] == "cut") >= 300)
    for tag in range(3):
        scenario.release(flush + 300, tag)
    return cycle


def two_tags(scenario, start):
    scenario.symbol(start - 100, 0, scenario.bases[3] + 400, 300)
    scenario.symbol(start - 50, 1, scenario.bases[0] + 300, 300)
    older, cycle = scenario.jobs_of(0, 0, 40, start, 3)
    younger, cycle = scenario.jobs_of(1, 0, 40, cycle, 3)
    flush = cycle - 3

    # Contexts free from f - 1, so the kept head jobs take one phase each
    scenario.hold(start - 1, flush - 2)
    scenario.decide(flush, {0: 4, 1: 0}, 2, 300)
    _, cycle = scenario.stream(flush + 23, 2, 0, 40)
    for offset, job in enumerate(older[:4]):
        scenario.expect_leave(job, flush + offset, "dispatch")
    for job in older[4:] + younger:
        scenario.expect_leave(job, flush + 4, "cut")
    return cycle


def cut_edge(rng, num_pe):
    """First turns of range jobs on f + 1 to f + 3, cut ranges of more than 512 seqs across the
    16-bit wrap, a flush whose cut point lies beyond the newest seq with kept jobs arriving after
    it, a range of 819 seqs whose queued jobs lie beyond it in their low nine bits, and a range
    whose jobs have all left, followed at once by jobs of the cutting symbol."""
    scenario = CutScenario(rng)
    cycle = edge_cycles(scenario)
    cycle = not_rotated(scenario, cycle + 400, 2, 644, 0)
    cycle = wide_range(scenario, cycle + 400, 0, 1, 2)
    scenario.end = left_range(scenario, cycle + 400, 2, 3) + 800
    return scenario


def edge_cycles(scenario):
    scenario.symbol(0, 0, 65000, 1000)
    scenario.symbol(0, 1, 65000 + 1000, 500)
    flush = 80 + 29 * 3
    scenario.hold(0, flush + 1)
    # REs 300 to 698 of tag 0 gave no job, so the queue spans less than 512 seqs with d = 729.
    # The new symbol's early jobs take seqs near the tail of the range for the same reason.
    erased = scenario.job(20, 0, 699, lead=flush + 15 - 20, layers=2)
    cut_old, _ = scenario.jobs_of(0, 700, 20, 22, 2)
    cut_young, _ = scenario.jobs_of(1, 0, 30, 80, 3)
    scenario.decide(flush, {0: 300, 1: 0}, 2, 2000)
    _, cycle = scenario.stream(flush + 23, 2, 601, 40)
    scenario.expect_leave(erased, flush, "erase")
    scenario.expect_leave(cut_old[0], flush + 1, "drop")
    scenario.expect_leave(cut_old[1], flush + 2, "drop")
    for job in cut_old[2:] + cut_young:
        scenario.expect_leave(job, flush + 3, "cut")
    scenario.expect("the first cut range is not above 512 seqs across the wrap",
                    lambda dispatcher: 512 <= cut_log_of(dispatcher, flush)[2] < 1 << 15
                    and cut_log_of(dispatcher, flush)[1] > cut_young[-1]["seq"])
    scenario.release(flush + 300, 0)
    scenario.release(flush + 300, 1)
    return cycle


def not_rotated(scenario, start, tag, first_k, new_tag):
    """The REs from the cut point on were not rotated yet, so the newest seq lies behind it, and
    the kept REs still rotating give jobs on every cycle after the pulse."""
    kept, cycle = scenario.jobs_of(tag, first_k, 31, start, 2, n=3)
    flush = cycle - 2
    scenario.hold(start - 1, flush + 4)
    scenario.decide(flush, {tag: first_k + 40}, new_tag, 2000)
    rotating, _ = scenario.jobs_of(tag, first_k + 31, 9, flush + 1, 1, n=3)
    kept += rotating
    _, cycle = scenario.stream(flush + 23, new_tag, 0, 40)
    scenario.expect("a kept job removed by a flush with the newest seq behind its cut point",
                    lambda dispatcher: all(leave_of(dispatcher, job)[1] == "dispatch" for job in kept))
    scenario.expect("the cut point is not beyond the newest seq",
                    lambda dispatcher: cut_log_of(dispatcher, flush + tag)[2] >= 1 << 15)
    scenario.release(flush + 300, tag)
    return cycle


def wide_range(scenario, start, old_tag, young_tag, new_tag):
    """A cut range of 819 seqs behind a waiting head. REs 1200 to 1599 of the old tag and 1630 on
    gave no job, so the queue holds 50 jobs less than 512 seqs apart. Their distance from the cut
    point in the low nine bits is beyond that of the range, which only the full 16-bit test keeps."""
    scenario.symbol(start - 50, young_tag, scenario.bases[old_tag] + 2000, 100)
    cut_old, cycle = scenario.jobs_of(old_tag, 1600, 30, start, 2)
    cut_young, cycle = scenario.jobs_of(young_tag, 0, 20, cycle, 3)
    flush = cycle - 3
    scenario.hold(start - 1, flush + 6)
    scenario.decide(flush, {old_tag: 1200, young_tag: 0}, new_tag, 500)
    _, cycle = scenario.stream(flush + 23, new_tag, 0, 40)
    point = (scenario.bases[old_tag] + 1200) & 0xFFFF
    queued = cut_old + cut_young
    scenario.expect("no queued job lies beyond the range in its low nine bits",
                    lambda _: any((job["seq"] - point) % BUDGET_TABLE > 819 % BUDGET_TABLE for job in queued))
    scenario.expect_leave(cut_old[0], flush + 1, "drop")
    scenario.expect_leave(cut_old[1], flush + 2, "drop")
    for job in cut_old[2:] + cut_young:
        scenario.expect_leave(job, flush + 3, "cut")
    scenario.expect("the cut range is not 819 seqs",
                    lambda dispatcher: cut_log_of(dispatcher, flush + old_tag)[2] == 819)
    return cycle


def left_range(scenario, start, tag, new_tag):
    """Every job of the range was dispatched before the pulse, so the cutting symbol's jobs may
    come from f + 1."""
    gone, cycle = scenario.jobs_of(tag, 40, 10, start, 5, n=3)
    visible = cycle + 10
    flush = visible + tag
    scenario.decide(visible, {tag: 45}, new_tag, 300)
    follow, cycle = scenario.jobs_of(new_tag, 0, 10, flush + 1, 1, n=3)
    scenario.expect("a job of the range not dispatched before the decision",
                    lambda dispatcher: all(leave_of(dispatcher, job)[0] < visible
                                           and leave_of(dispatcher, job)[1] == "dispatch" for job in gone))
    scenario.expect("the range is not 4 seqs or a job was marked",
                    lambda dispatcher: cut_log_of(dispatcher, flush)[2:] == (4, 0))
    scenario.expect("a job of the cutting symbol not dispatched",
                    lambda dispatcher: all(leave_of(dispatcher, job)[1] == "dispatch" for job in follow))
    scenario.expect_leave(follow[0], flush + 3, "dispatch")
    return cycle


CUT_CASES = {"cut": cut_queue, "cut_tags": cut_tags, "cut_edge": cut_edge}


def check_need(log, jobs, cfgs):
    """Each job of the need case is taken on its first turn, at a time limit of need or need - 1."""
    outcome = {event[2]["seq"]: event for event in log if event[1] in ("dispatch", "erase")}
    for index, job in enumerate(jobs):
        need = need_of(cfgs[job["tag"]], job["layers"])
        event = outcome.get(job["seq"])
        expected = ("erase",) if index % 2 else ("dispatch", need)
        if event is None or event[0] != job["cycle"] + 2 or (event[1],) + tuple(event[4:]) != expected:
            raise RuntimeError(f"need case: job {job['seq']} got {event and event[:2]}, expected {expected}")


def new_symbols_after_abort(abort, first_new, cfgs, entries, jobs):
    """Tags 0 and 1 lose their live limits on the abort cycle, and tags 2 and 3 take over from
    a + 1 with their own seq_base. Jobs presented on first_new or later move to the new tags."""
    cfgs[2], cfgs[3] = dict(cfgs[0]), dict(cfgs[1])
    entries += [(abort, 0, 1, 100, 0), (abort, 1, 1, 4000, 0),
                (abort + 1, 2, 1, 7000, 3276), (abort + 1, 3, 1, 8000, 3276)]
    renumbered = {2: 0, 3: 0}
    for job in jobs:
        if job["cycle"] >= first_new:
            job["tag"] += 2
            job["k"] = renumbered[job["tag"]]
            job["seq"] = (7000 if job["tag"] == 2 else 8000) + job["k"]
            renumbered[job["tag"]] += 1


def place_ready_abort(rng, cfgs, entries, jobs, num_pe):
    """Abort cycle of the abort_ready case and the jobs of the new symbols after it.

    A probe run without the abort finds the cycles on which a result is still ready after that
    cycle's hand-over. Jobs presented later do not change what happens up to that hand-over, so
    an abort on such a cycle a leaves that result for a + 1."""
    first, last = jobs[len(jobs) // 2]["cycle"], jobs[-1]["cycle"]
    smallest_credit = 1 << max(cfg["share_shift"] for cfg in cfgs.values())
    for _ in range(20):
        probe = run_dispatch(cfgs, entries, jobs, [], last, num_pe)
        candidates = [t for t, (_, nodes, budget) in sorted(probe["waiting"].items())
                      if first <= t <= last and budget - nodes >= smallest_credit]
        if candidates:
            break

        # Two searches made to finish together, since chance gives one such cycle in about two runs
        starts = [(event[0], event[2], event[4]) for event in probe["dispatcher"].log
                  if event[1] == "dispatch" and event[0] >= first]
        pairs = []
        for index, (start, job, budget) in enumerate(starts):
            ready = start + SEARCH_FIXED_LAT + 4 * min(job["n"], budget)
            if ready > last or budget - min(job["n"], budget) < smallest_credit:
                continue
            for later_start, later_job, later_budget in starts[index + 1:]:
                nodes = (ready - later_start - SEARCH_FIXED_LAT) // 4
                if (later_start - start) % 4 == 0 and 2 <= nodes <= later_budget - smallest_credit:
                    pairs.append((later_job, nodes))
                    break
        if not pairs:
            # Searches too long to overlap in one phase, so one of them is halved and the probe runs again
            long_jobs = [job for _, job, _ in starts if job["n"] >= 8]
            if not long_jobs:
                break
            long_jobs[int(rng.integers(len(long_jobs)))]["n"] //= 2
            continue
        later_job, nodes = pairs[int(rng.integers(len(pairs)))]
        later_job["n"] = nodes
    if not candidates:
        raise RuntimeError("abort_ready case: no cycle leaves a result ready behind its hand-over")
    abort = candidates[int(rng.integers(len(candidates)))]

    # New symbols from a + 1 or a + 2, so a job leaves by a + 4 and M is set when C_(a+1) is due
    kept = [job for job in jobs if job["cycle"] <= abort]
    cycle = abort + int(rng.integers(1, 3))
    k = {0: 0, 1: 0}
    for _ in range(40):
        tag = int(rng.random() < 0.3)
        deadline = cycle - 9 + 600 - 128  # as in the random case
        kept.append({"cycle": cycle, "seq": 0, "tag": tag, "k": k[tag], "deadline": deadline,
                     "layers": int(rng.integers(1, 5)), "n": int(rng.integers(2, 31))})
        k[tag] += 1
        cycle += int(rng.integers(2, 6))
    new_symbols_after_abort(abort, abort + 1, cfgs, entries, kept)
    return kept, [abort], cycle + 800


def check_ready_abort(run, aborts, cfgs):
    """Each abort of the abort_ready case hands over a result with unused nodes on a + 1, and a job
    of a new symbol leaves by a + 4."""
    smallest_credit = 1 << max(cfg["share_shift"] for cfg in cfgs.values())
    for abort in aborts:
        handed = run["handed"].get(abort + 1)
        if handed is None or handed[2] - handed[1] < smallest_credit:
            raise RuntimeError(f"abort_ready case: no result with unused nodes on cycle {abort + 1}")
        if not any(abort + 2 <= event[0] <= abort + 4 and event[1] in ("dispatch", "erase")
                   for event in run["dispatcher"].log):
            raise RuntimeError(f"abort_ready case: no job leaves between {abort + 2} and {abort + 4}")


def run_dispatch(cfgs, entries, jobs, aborts, end, num_pe, kills=(), pool=None, flushes=(), holds=()):
    """Vector lines of one run, the dispatcher, the result handed over on each cycle and the result
    left ready after each cycle's hand-over, both as (seq, nodes, budget). kills holds (cycle, tag,
    limit) of the searches that the stand-in drops, flushes (cycle, tag, k) of the flush pulses and
    holds (first, last, mask) of the contexts shown busy from cycle first to last."""
    contexts = num_pe * 4
    dispatcher = Dispatcher(num_pe, pool)
    stand_in = StandIn(contexts)
    table = {0: {"valid": 0, "seq_base": 0, "live_limit": 0}, 1: {"valid": 0, "seq_base": 0, "live_limit": 0},
             2: {"valid": 0, "seq_base": 0, "live_limit": 0}, 3: {"valid": 0, "seq_base": 0, "live_limit": 0}}
    pending_entries = sorted(entries)
    pending_jobs = deque(sorted(jobs, key=lambda job: job["cycle"]))
    lines = [f"cfg {tag} {c['allowance']} {c['floor_nodes']} {c['cap_nodes']} {c['window']} "
             f"{c['share_shift']} {c['carry_over']} {c['search_mode']} {c['kbest_k']}"
             for tag, c in sorted(cfgs.items())]
    handed_at = {}
    waiting = {}
    killed = []
    free_mask_before = None
    previous_table = {tag: dict(value) for tag, value in table.items()}
    for t in range(end + 1):
        # Inputs on cycle t
        while pending_entries and pending_entries[0][0] == t:
            _, tag, valid, base, limit = pending_entries.pop(0)
            table[tag] = {"valid": valid, "seq_base": base, "live_limit": limit}
            lines.append(f"entry {t} {tag} {valid} {base} {limit}")
        mask = sum(1 << context for context in range(contexts) if stand_in.free(context, t))
        for first, last, held in holds:
            if first <= t <= last:
                mask &= ~held
        if mask != free_mask_before:
            lines.append(f"free {t} {mask:02x}")
        abort = t in aborts
        if abort:
            lines.append(f"abort {t}")
        handed = stand_in.hand_over(t)
        if stand_in.aborted is not None and stand_in.aborted < t:
            stand_in.cut(t)
        if handed:
            lines.append(f"result {t} {handed[0]} {handed[1]}")
            handed_at[t] = handed + (dispatcher.budgets[handed[0] % BUDGET_TABLE][0],)
            dispatcher.take_result(t, handed[0], handed[1])
        ready = sorted((entry[0], context) for context, entry in stand_in.busy.items() if entry[0] <= t)
        if ready:
            _, seq, nodes, _ = stand_in.busy[ready[0][1]]
            waiting[t] = (seq, nodes, dispatcher.budgets[seq % BUDGET_TABLE][0])
        while pending_jobs and pending_jobs[0]["cycle"] == t:
            job = pending_jobs.popleft()
            dispatcher.present(t, job)
            lines.append(f"job {t} {job['seq']} {job['tag']} {job['k']} {job['deadline']} {job['layers']} {job['n']}")
        for cycle, tag, k in flushes:
            if cycle == t:
                lines.append(f"flush {t} {tag} {k}")
                dispatcher.cut(t, (table[tag]["seq_base"] + k) & 0xFFFF)

        # Dispatcher turn, on the table and free status of cycle t - 1
        free_now = mask
        event = dispatcher.cycle(t, lambda tag: cfgs[tag], lambda tag: previous_table[tag],
                                 lambda context: bool((free_mask_before or 0) >> context & 1), abort)
        if event and event[0] == "dispatch":
            _, job, context, budget = event
            lines.append(f"dispatch {t} {job['seq']} {context} {budget}")
            stand_in.start(t, context, job, budget)
        elif event and event[0] == "erase":
            lines.append(f"erase {t} {event[1]['seq']}")
        if abort:
            stand_in.abort(t)
        for cycle, tag, limit in kills:
            if cycle == t:
                killed += stand_in.kill(t, tag, limit)
        free_mask_before = free_now
        previous_table = {tag: dict(value) for tag, value in table.items()}
    lines.append(f"end {end}")
    return {"lines": lines, "dispatcher": dispatcher, "handed": handed_at, "waiting": waiting, "killed": killed}


def generate_dispatch(rng, case, out, num_pe=2):
    import window_cases

    kills = []
    flushes = []
    holds = []
    if case in window_cases.CASES:
        cfgs, entries, jobs, aborts, kills, end = window_cases.build(rng, case, num_pe)
    elif case in CUT_CASES:
        scenario = CUT_CASES[case](rng, num_pe)
        cfgs, entries, jobs, aborts, end = scenario.cfgs, scenario.entries, scenario.jobs, [], scenario.end
        kills, flushes, holds = scenario.kills, scenario.flushes, scenario.holds
    else:
        cfgs, entries, jobs, aborts, end, flushes = dispatch_case(rng, case)
    if case == "abort_ready":
        jobs, aborts, end = place_ready_abort(rng, cfgs, entries, jobs, num_pe)
    run = run_dispatch(cfgs, entries, jobs, aborts, end, num_pe, kills, flushes=flushes, holds=holds)
    if case in CUT_CASES:
        scenario.check(run)
    if case == "need":
        check_need(run["dispatcher"].log, jobs, cfgs)
    if case == "abort_ready":
        check_ready_abort(run, aborts, cfgs)
    if case in window_cases.CASES:
        window_cases.check(case, run, cfgs, entries, jobs, aborts, end, num_pe)
    after_abort = sum(1 for abort in aborts if abort + 1 in run["handed"])
    out.write(f"# written by dv/model/gen_vectors.py dispatch --case {case}\n")
    out.write(f"# results handed over on the cycle after an abort: {after_abort}\n")
    out.write("\n".join(run["lines"]) + "\n")
