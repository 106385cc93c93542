from schedule import SEARCH_FIXED_LAT, new_symbols_after_abort, run_dispatch

BASE_CFG = {"allowance": 24, "floor_nodes": 4, "cap_nodes": 256, "window": 8, "share_shift": 1,
            "carry_over": 1, "search_mode": 0, "kbest_k": 4}
SEQ_BASES = {0: 100, 1: 4000}
CASES = ("expire", "credit_leave", "credit_clear", "first_after_clear", "mode_change", "carry_toggle",
         "abort_full", "flush_inflight", "n1", "nmax")


class Stream:
    """Job arrivals of tags 0 and 1, numbered from each tag's seq_base."""

    def __init__(self):
        self.jobs = []
        self.k = {0: 0, 1: 0}

    def add(self, cycle, tag, n, lead=1200, layers=2):
        k = self.k[tag]
        self.k[tag] += 1
        job = {"cycle": cycle, "seq": (SEQ_BASES[tag] + k) & 0xFFFF, "tag": tag, "k": k,
               "deadline": (cycle + lead) & 0xFFFFFFFF, "layers": layers, "n": n}
        self.jobs.append(job)
        return job


def credit_cycle(job, nodes):
    """Cycle on which the credit of a job that leaves on its first turn lands, with no other
    result ready on its hand-over cycle."""
    return job["cycle"] + 2 + 4 * nodes + SEARCH_FIXED_LAT + 3


def random_nodes(rng, mean):
    return int(min(200, max(2, rng.geometric(1 / mean))))


# CASES

def build(rng, case, num_pe):
    """Configuration, table, jobs, aborts, stand-in kills and last cycle of one window case."""
    cfgs = {0: dict(BASE_CFG), 1: dict(BASE_CFG)}
    entries = [(0, tag, 1, base, 3276) for tag, base in SEQ_BASES.items()]
    stream = Stream()
    aborts = []
    kills = []
    cycle = 20

    if case == "expire":
        # Tag 1 caps its budget at A, so its REs neither spend nor leave savings
        cfgs[1]["cap_nodes"] = 24
        for _ in range(20):
            stream.add(cycle, 0, 4)
            cycle += 8
        for tag, count, nodes in ((0, 2, 200), (1, 12, 100), (0, 6, 200)):
            for _ in range(count):
                stream.add(cycle, tag, nodes, lead=3000)
                cycle += 20

    elif case == "credit_leave":
        # With N = 4 the credit of job i lands when job i + 4 leaves, when the four gaps after
        # job i add up to 4 n + 15 cycles. The first jobs are periodic, the others take random
        # gaps and a node count that fits them when it can.
        cfgs[0].update(allowance=80, window=4, share_shift=0)
        gaps = [(14, 14, 14, 13)[index % 4] for index in range(24)]
        gaps += [int(rng.integers(6, 21)) for _ in range(40)]
        for index, gap in enumerate(gaps):
            span = sum(gaps[index:index + 4])
            nodes = (span - 15) // 4 if (span - 15) % 4 == 0 and span >= 23 else int(rng.integers(2, 30))
            stream.add(cycle, 0, nodes)
            cycle += gap

    elif case == "credit_clear":
        # The first job of the other tag leaves on the cycle the credit of the last job lands
        cfgs[0].update(allowance=40, share_shift=0)
        cfgs[1].update(allowance=60, share_shift=0)
        tag = 0
        for _ in range(7):
            for _ in range(6):
                last = stream.add(cycle, tag, 10)
                cycle += 7
            cycle = credit_cycle(last, 10) - 2
            tag ^= 1
        abort = cycle + 1
        aborts.append(abort)
        for index in range(8):
            stream.add(abort + 2 + 7 * index, 0, 10)
        cycle = abort + 80
        new_symbols_after_abort(abort, abort + 2, cfgs, entries, stream.jobs)

    elif case == "first_after_clear":
        # 32 credited entries of 190 nodes give S = 6,080 before each clear
        cfgs[0].update(allowance=200, window=32, share_shift=0)
        cfgs[1].update(allowance=40, window=32, share_shift=0)
        for tag, count in ((0, 40), (1, 12), (0, 40)):
            for _ in range(count):
                stream.add(cycle, tag, 10)
                cycle += 9
            cycle += 80
        abort = cycle - 20
        aborts.append(abort)
        for _ in range(8):
            stream.add(cycle, 1, 10)
            cycle += 9
        new_symbols_after_abort(abort, abort + 2, cfgs, entries, stream.jobs)

    elif case in ("mode_change", "carry_toggle"):
        if case == "mode_change":
            cfgs[1].update(allowance=60, window=4, share_shift=2, cap_nodes=128)
        else:
            cfgs[0]["window"] = cfgs[1]["window"] = 16
            cfgs[1]["carry_over"] = 0
        cfgs[0]["window"] = 16
        for block in range(8):
            for _ in range(int(rng.integers(20, 37))):
                easy = rng.random() < 0.5
                nodes = int(rng.integers(2, 11)) if easy else random_nodes(rng, 60)
                # A few jobs are erased on their first turn
                lead = 10 if rng.random() < 0.1 else 1200
                stream.add(cycle, block % 2, nodes, lead=lead)
                cycle += int(rng.integers(2, 7))

    elif case == "abort_full":
        for _ in range(90):
            stream.add(cycle, 0, int(rng.integers(10, 31)))
            cycle += int(rng.integers(10, 21))

        # The abort falls on a dispatch with a result of a window entry handed over on one of the
        # two cycles before, so its credit is due after the clear
        probe = run_dispatch(cfgs, entries, stream.jobs, [], cycle, num_pe)
        middle, late = stream.jobs[30]["cycle"], stream.jobs[60]["cycle"]
        leaves = [event for event in probe["dispatcher"].log if event[1] != "drop"]
        starts = []
        for index, event in enumerate(leaves):
            held = {leave[2]["seq"] for leave in leaves[max(0, index - 7):index + 1]}
            handed = [probe["handed"].get(event[0] - back, (None,))[0] for back in (1, 2)]
            if event[1] == "dispatch" and middle <= event[0] < late and held & set(handed):
                starts.append(event[0])
        abort = starts[int(rng.integers(len(starts)))]
        aborts.append(abort)
        new_symbols_after_abort(abort, abort + 2, cfgs, entries, stream.jobs)

    elif case == "flush_inflight":
        cfgs[0]["window"] = cfgs[1]["window"] = 16
        for index in range(120):
            nodes = int(rng.integers(2, 8)) if index < 40 else random_nodes(rng, 50)
            stream.add(cycle, int(rng.random() < 0.3), nodes)
            cycle += int(rng.integers(3, 7))

        # The live limit of tag 0 falls to the first k with a search in flight, on a cycle
        # with at least three of them
        probe = run_dispatch(cfgs, entries, stream.jobs, [], cycle, num_pe)
        finish = {seq: t for t, (seq, _, _) in probe["handed"].items()}
        starts = [(event[0], event[2]) for event in probe["dispatcher"].log if event[1] == "dispatch"]
        for flush in sorted({t for t, _ in starts if t > stream.jobs[60]["cycle"]}):
            running = [job for t, job in starts
                       if job["tag"] == 0 and t <= flush < finish.get(job["seq"], 1 << 40)]
            if len(running) >= 3:
                break
        limit = min(job["k"] for job in running)
        entries.append((flush, 0, 1, SEQ_BASES[0], limit))
        kills.append((flush, 0, limit))
        for job in stream.jobs:
            if job["cycle"] > flush and job["tag"] == 0:
                job["tag"] = 1
        renumber(stream.jobs, 1)

    elif case == "n1":
        cfgs[0].update(window=1, share_shift=0)
        cfgs[1].update(window=1, share_shift=0, floor_nodes=8)
        for _ in range(120):
            stream.add(cycle, int(rng.random() < 0.3), random_nodes(rng, 15))
            cycle += int(rng.integers(2, 40))

    elif case == "nmax":
        # Every balance at 510, then every one at -256, each over a full window of 255
        cfgs[0].update(allowance=511, floor_nodes=1, window=255, share_shift=0)
        cfgs[1].update(allowance=0, floor_nodes=256, window=255, share_shift=0)
        for _ in range(280):
            stream.add(cycle, 0, 1)
            cycle += int(rng.integers(2, 5))
        cycle += 40
        for _ in range(270):
            stream.add(cycle, 1, 256, lead=3000)
            cycle += 131

    else:
        raise ValueError(f"no window case {case}")
    return cfgs, entries, stream.jobs, aborts, kills, cycle + 1500


def renumber(jobs, tag):
    jobs.sort(key=lambda job: job["cycle"])
    k = 0
    for job in jobs:
        if job["tag"] == tag:
            job["k"] = k
            job["seq"] = (SEQ_BASES[tag] + k) & 0xFFFF
            k += 1


# CHECKS

def check(case, run, cfgs, entries, jobs, aborts, end, num_pe):
    """Stops with an error unless the run holds the situation its case is written for."""
    pool = run["dispatcher"].pool
    counts = pool.counts
    grants = run["dispatcher"].grants
    log = run["dispatcher"].log
    failures = []

    def need(condition, message):
        if not condition:
            failures.append(message)

    if case == "expire":
        hard = [grant for grant in grants if grant["seq"] in {job["seq"] for job in jobs if job["n"] == 200}]
        early, late = hard[:2], hard[2:]
        need(len(late) == 6, f"{len(late)} late hard jobs dispatched")
        need(all(grant["budget"] > grant["allowance"] for grant in early),
             "a hard job within N REs of the easy ones got no share")
        need(all(grant["share"] == 0 and grant["budget"] == grant["allowance"] for grant in late),
             "a hard job more than N REs after the easy ones got a share")
        capped = run_dispatch(cfgs, entries, jobs, aborts, end, num_pe, pool=CappedSurplus())
        former = {grant["seq"]: grant["budget"] for grant in capped["dispatcher"].grants}
        raised = [grant["seq"] for grant in late if former.get(grant["seq"], 0) > grant["budget"]]
        need(raised, "the capped surplus gives the late hard jobs the same budgets as the window")

    elif case == "credit_leave":
        need(counts.get("pool_credit_on_leave", 0) >= 10,
             f"{counts.get('pool_credit_on_leave', 0)} credits land as their entry leaves, 10 intended")

    elif case == "credit_clear":
        need(counts.get("pool_credit_on_config_clear", 0) >= 5,
             f"{counts.get('pool_credit_on_config_clear', 0)} credits land on a clear by a change of A")
        need(counts.get("pool_credit_on_abort_clear", 0) >= 1, "no credit lands on the clear after the abort")

    elif case == "first_after_clear":
        for kind in ("config", "abort"):
            large = [clear for clear in pool.clears if clear[1] == kind and clear[2] >= 6000]
            need(large, f"no {kind} clear with S of 6,000 or more")
            for clear in large:
                after = [grant for grant in grants if grant["cycle"] >= clear[0]][:1]
                need(after and after[0]["share"] == 0 and after[0]["budget"] == after[0]["allowance"] == 40,
                     f"the first dispatch after the {kind} clear on cycle {clear[0]} is not 40 nodes with no share")
                if kind == "config":
                    need(after and after[0]["cycle"] == clear[0], f"no dispatch on the clear cycle {clear[0]}")

    elif case == "mode_change":
        full = [clear for clear in pool.clears if clear[1] == "config" and clear[3] == clear[4] and clear[5] > 0]
        need({clear[4] for clear in full} >= {4, 16},
             "no clear of a full window of 4 and of 16 entries with searches in flight")
        need(counts.get("pool_credit_after_config_clear", 0) >= 1, "no credit dropped after a clear")
        need(any(event[1] == "erase" for event in log), "no erasure")

    elif case == "carry_toggle":
        need(counts.get("pool_clear_config", 0) >= 6, "fewer than six clears by a change of carry-over")
        need(any(not grant["carry"] and grant["pool"] >> 1 > 0 and grant["share"] == 0 for grant in grants),
             "no dispatch with carry-over off and savings in the window")
        clears = [clear[0] for clear in pool.clears]
        need(any(grant["carry"] and grant["share"] > 0 and any(0 < grant["cycle"] - t < 60 for t in clears)
                 for grant in grants), "no share soon after carry-over is switched on again")

    elif case == "abort_full":
        abort = aborts[0]
        clear = [clear for clear in pool.clears if clear[1] == "abort"]
        need(clear and clear[0][0] == abort + 1 and clear[0][3] == clear[0][4] == 8 and clear[0][5] > 0,
             "the abort does not clear a full window with searches in flight")
        need(any(event[0] == abort and event[1] == "dispatch" for event in log), "no dispatch on the abort cycle")
        dropped = counts.get("pool_credit_after_abort_clear", 0) + counts.get("pool_credit_on_abort_clear", 0)
        need(dropped >= 1, "no credit dropped by the abort")
        after = [grant for grant in grants if grant["cycle"] > abort][:1]
        need(after and after[0]["share"] == 0, "the first dispatch after the abort takes a share")

    elif case == "flush_inflight":
        killed = set(run["killed"])
        need(len(killed) >= 3, f"{len(killed)} searches dropped by the flush")
        credited = {seq for t, seq, outcome in pool.credit_log if outcome == "applied"}
        need(not killed & credited, "a dropped search returned a credit")
        left = {leave[1] for leave in pool.leaves if leave[3] is None}
        need(killed <= left, "an entry of a dropped search did not leave the window")
        need(any(event[1] == "drop" for event in log), "no queued job of the cut REs dropped")

    elif case == "n1":
        for name in ("pool_credit_applied", "pool_credit_after_leave"):
            need(counts.get(name, 0) >= 5, f"{counts.get(name, 0)} of {name}")
        need(sum(1 for grant in grants if grant["share"] > 0) >= 5, "fewer than five shares")

    elif case == "nmax":
        need(pool.highest == 510 * 255, f"S reaches {pool.highest}, not 510 * 255")
        need(pool.lowest == -256 * 255, f"S reaches {pool.lowest}, not -256 * 255")
        need(sum(1 for leave in pool.leaves if leave[4] == 255) >= 20, "fewer than 20 leaves at N = 255")

    if failures:
        raise RuntimeError(f"{case} case: " + "; ".join(failures))


class CappedSurplus:
    """The former budget rule, a surplus capped at A * N, to compare budgets with the window."""

    def __init__(self):
        self.total = 0
        self.cap = 0
        self.delta = 0
        self.new_cap = None
        self.abort_at = None
        self.credits = {}
        self.slid_savings = 0
        self.counts = {}

    def credit(self, cycle, serial, amount):
        self.credits[cycle] = amount

    def settle(self, t, leaving):
        # Update of cycle t - 1, whose credit is that of a result taken on t - 4
        if self.new_cap is not None:
            self.cap = self.new_cap
        credit = self.credits.pop(t - 4, 0)
        self.total = min(self.cap, max(0, self.total + self.delta + credit))
        self.delta, self.new_cap = 0, None
        if self.abort_at == t - 1:
            self.total = self.cap = 0
            self.credits = {}

    def share(self, cfg):
        return self.total >> cfg["share_shift"] if cfg["carry_over"] else 0

    def join(self, t, seq, cfg, balance, dispatched):
        self.delta = balance
        self.new_cap = cfg["allowance"] * cfg["window"] if cfg["carry_over"] else 0
        return None

    def abort(self, t):
        self.abort_at = t
