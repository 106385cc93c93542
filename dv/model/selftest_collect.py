import numpy as np

import collect

CONTEXTS = collect.CONTEXTS_PER_PE
SEARCH_FIXED_LAT = 12


class Driver:
    """Starts searches as the dispatcher can (one per cycle, on the context's phase, from the
    second cycle after the context is free) and checks every result the LLR unit takes."""

    def __init__(self, num_pe, checks, name, ready=None):
        self.num_pe = num_pe
        self.collector = collect.Collector(num_pe)
        self.checks = checks
        self.name = name
        self.ready = ready
        self.stalled = ready is not None
        self.bound = collect.collect_max(num_pe)
        self.free_from = [0] * (num_pe * CONTEXTS)
        self.started = {}       # serial: (context, dispatch cycle, finish cycle, tag, k)
        self.taken = {}         # serial: cycle taken by the LLR unit
        self.cuts = []          # (cycle, tag, first k), first k 0 with every tag for an abort
        self.serial = 0
        self.worst = 0

    def free(self, context, t):
        return self.free_from[context] is not None and self.free_from[context] <= t - 1

    def start(self, t, context, nodes, tag=0):
        """A start on t, made after the step of t. A start that matches the cut applied on t is
        dropped and its context stays free."""
        finish = t + 4 * nodes + SEARCH_FIXED_LAT
        result = {"serial": self.serial, "tag": tag, "k": self.serial % 4096, "finished": finish}
        self.started[self.serial] = (context, t, finish, tag, result["k"])
        self.serial += 1
        if self.collector.dropped(result):
            self.free_from[context] = t + 1
            return
        self.free_from[context] = None
        self.collector.start(context, finish, result)

    def step(self, t, abort=False, flushes=()):
        ready = True if self.ready is None else self.ready(t)
        result, loaded, killed = self.collector.step(t, ready=ready, abort=abort, flushes=flushes)
        for context in loaded + killed:
            self.free_from[context] = t + 1
        if abort:
            self.cuts.append((t, None, 0))
        for tag, first in flushes:
            self.cuts.append((t, tag, first))
        if result is not None and result["serial"] >= 0:
            serial = result["serial"]
            self.checks.check(serial not in self.taken, f"{self.name}: result {serial} taken twice")
            self.taken[serial] = t
            delay = t - result["finished"]
            self.worst = max(self.worst, delay)
            if not self.stalled:
                self.checks.check(delay <= self.bound,
                                  f"{self.name}: result {serial} of context {self.started[serial][0]} "
                                  f"finished on {result['finished']} taken on {t}, {delay} cycles")

    def drain(self, t, limit=2000):
        end = t + limit
        while self.collector.held() and t < end:
            self.step(t)
            t += 1
        return t

    def finish(self):
        """Every result is taken exactly once, or dropped by a cut that matched it. A cut pulsed
        on c reaches the array on c + 1 and drops starts from that cycle on, and with the LLR unit
        ready a matching result is taken on c + 1 at the latest."""
        self.checks.check(self.collector.held() == 0, f"{self.name}: {self.collector.held()} results stuck")
        for serial, (context, dispatched, _, tag, k) in self.started.items():
            matching = [cycle for cycle, cut_tag, first in self.cuts
                        if cycle + 1 >= dispatched and (cut_tag is None or (cut_tag == tag and k >= first))]
            if serial in self.taken:
                late = [cycle for cycle in matching if cycle + 1 < self.taken[serial]]
                self.checks.check(self.stalled or not late, f"{self.name}: result {serial} taken on {self.taken[serial]} "
                                            f"after a cut on {late[:1]}")
            else:
                self.checks.check(bool(matching), f"{self.name}: result {serial} of context {context} lost")


def burst(checks, num_pe, rng, name, spread=4):
    """Every context finishes within spread cycles, dispatched one per cycle beforehand."""
    driver = Driver(num_pe, checks, name)
    contexts = num_pe * CONTEXTS
    target = 4 * contexts + 200
    order = list(rng.permutation(contexts))
    t = 0
    for _ in range(3):
        pending = list(order)
        limit = t + 20 * contexts + 2000
        while pending and t < limit:
            driver.step(t)
            for context in list(pending):
                phase = context % CONTEXTS
                if t % CONTEXTS != phase or not driver.free(context, t):
                    continue
                finish = target + (phase + 1 - target) % CONTEXTS
                finish += CONTEXTS * int(rng.integers(0, max(1, spread // CONTEXTS)))
                nodes = (finish - t - SEARCH_FIXED_LAT) // CONTEXTS
                if nodes < 1:
                    continue
                driver.start(t, context, nodes)
                pending.remove(context)
                break
            t += 1
        checks.check(not pending, f"{name}: {len(pending)} contexts never free")
        t = driver.drain(t)
        target = t + 4 * contexts + 200
    driver.finish()
    checks.check(driver.serial == 3 * contexts, f"{name}: {driver.serial} jobs")
    return driver


def random_load(checks, num_pe, rng, name, cycles, mean_nodes, cuts=False, ready=None):
    """One start per cycle on the first free context of the phase, with random node counts and,
    if asked, random flushes and aborts."""
    driver = Driver(num_pe, checks, name, ready)
    for t in range(cycles):
        abort = cuts and rng.random() < 0.002
        flushes = []
        if cuts and rng.random() < 0.01:
            flushes = [(int(rng.integers(0, 4)), int(rng.integers(0, 4096)))]
        driver.step(t, abort=abort, flushes=flushes)
        if rng.random() < 0.9:
            phase = t % CONTEXTS
            for pe in range(num_pe):
                context = pe * CONTEXTS + phase
                if driver.free(context, t):
                    nodes = int(min(256, max(1, rng.geometric(1 / mean_nodes))))
                    driver.start(t, context, nodes, tag=int(rng.integers(0, 4)))
                    break
    driver.ready = None
    driver.drain(cycles)
    driver.finish()
    return driver


def constructed_worst(checks, num_pe, name):
    """The state of the bound's argument on cycle V: every PE register and group buffer full,
    every context finished, the target finishing on V and last in its PE and group round robins,
    and its group granted by the output on V + NUM_GROUPS - 2. Other contexts come back as soon
    as one start per cycle allows."""
    driver = Driver(num_pe, checks, name)
    collector = driver.collector
    target_group = 0
    target_local = len(collector.members[target_group]) - 1
    target_pe = collector.members[target_group][target_local]
    target = target_pe * CONTEXTS
    finish = 1001
    placeholder = -1
    for g in range(collector.groups):
        collector.group_buffer[g] = []
        for _ in range(collect.BUFFER_DEPTH):
            collector.group_buffer[g].append({"serial": placeholder, "tag": 0, "k": 0, "finished": 0})
            placeholder -= 1
    for pe in range(num_pe):
        collector.pe_register[pe] = {"serial": placeholder, "tag": 0, "k": 0, "finished": 0}
        placeholder -= 1
    collector.output_grant = (target_group + 1) % collector.groups
    collector.output_pointer = collector.output_grant
    collector.group_pointer[target_group] = target_local
    collector.pe_pointer[target_pe] = 0
    for context in range(num_pe * CONTEXTS):
        dispatched = finish - 4 - SEARCH_FIXED_LAT - (context != target)
        driver.start(dispatched, context, 1)
    target_serial = target
    t = finish
    while target_serial not in driver.taken and t < finish + 4 * driver.bound:
        driver.step(t)
        for context in range(num_pe * CONTEXTS):
            if t % CONTEXTS == context % CONTEXTS and driver.free(context, t):
                driver.start(t, context, 1)
                break
        t += 1
    delay = driver.taken.get(target_serial, t) - finish
    driver.drain(t)
    driver.finish()
    return driver, delay


def cut_timing(checks):
    """Directed cases of a flush pulsed on cycle 200 with one PE and LLR ready."""
    failures = []
    match = {"tag": 1, "k": 10}
    other = {"tag": 1, "k": 9}

    # Running context and a start on the pulse cycle: killed on 201, free from 202
    collector = collect.Collector(1)
    collector.start(0, 300, dict(match))
    collector.step(199)
    collector.step(200, flushes=[(1, 10)])
    collector.start(1, 300, dict(match))
    _, _, killed = collector.step(201)
    if sorted(killed) != [0, 1]:
        failures.append(f"contexts killed on 201: {killed}")

    # A start on the cycle after the pulse is dropped
    collector = collect.Collector(1)
    collector.step(200, flushes=[(1, 10)])
    collector.step(201)
    if not collector.dropped(dict(match)) or collector.dropped(dict(other)):
        failures.append("start on 201 not judged by the flush of 200")

    # A result in a group buffer on the pulse cycle moves to the output and leaves on 201,
    # and one in the PE register reaches the group buffer and is dropped there on 201.
    collector = collect.Collector(1)
    collector.group_buffer[0] = [dict(match, serial=1)]
    collector.output_grant = 0
    collector.output_pointer = 0
    collector.pe_register[0] = dict(match, serial=2)
    collector.group_grant[0] = 0
    collector.group_pointer[0] = 0
    taken = {}
    for t in range(200, 210):
        result = collector.step(t, flushes=[(1, 10)] if t == 200 else [])[0]
        if result is not None:
            taken[result["serial"]] = t
    if taken != {1: 201} or collector.held():
        failures.append(f"results taken {taken}, {collector.held()} held")
    for failure in failures:
        checks.check(False, failure)
    return failures


def meeting_cases(checks):
    """Directed cases of cuts that meet other operations on one PE, traced by hand from the cycle
    rule. Returns the failures."""
    failures = []

    def result(serial, tag, k=0):
        return {"serial": serial, "tag": tag, "k": k, "finished": 0}

    # Flush pulsed on the cycle a matching context finishes, with the PE register empty: the
    # context loads on 200 and the register is dropped on 201.
    collector = collect.Collector(1)
    collector.start(0, 200, result(1, 2))
    _, loaded, _ = collector.step(200, flushes=[(2, 0)])
    taken, _, killed = collector.step(201)
    if loaded != [0] or taken is not None or killed or collector.held():
        failures.append(f"finish on the pulse: loaded {loaded}, taken {taken}, killed {killed}, "
                        f"{collector.held()} held")

    # The same with the PE register busy: the context is killed on 201 and free from 202
    collector = collect.Collector(1)
    collector.pe_register[0] = result(2, 1)
    collector.start(0, 200, result(3, 2))
    _, loaded, _ = collector.step(200, flushes=[(2, 0)])
    _, loaded_next, killed = collector.step(201)
    if loaded or loaded_next or killed != [0]:
        failures.append(f"finish on the pulse behind a full register: loaded {loaded} and "
                        f"{loaded_next}, killed {killed}")

    # A cut acts on one cycle only, so a matching start two cycles after the pulse survives
    collector = collect.Collector(1)
    collector.step(200, flushes=[(2, 0)])
    collector.step(201)
    collector.step(202)
    if collector.dropped(result(4, 2)):
        failures.append("a start two cycles after the pulse is dropped")

    # Flushes of tag 0 on 200 and of tag 1 on 201. Results 10 (tag 0) and 11 (tag 1) leave
    # through the output buffer on 201 and 202, and 12 (tag 1) enters the group buffer on 201
    # and is dropped there on 202. Context 1 (tag 0) finishes on 201 and is killed, and
    # context 2 (tag 1) loads on 201 and is dropped from the register on 202.
    collector = collect.Collector(1)
    collector.group_buffer[0] = [result(10, 0), result(11, 1)]
    collector.output_grant = 0
    collector.output_pointer = 0
    collector.pe_register[0] = result(12, 1)
    collector.group_pointer[0] = 0
    collector.start(1, 201, result(13, 0))
    collector.start(2, 201, result(14, 1))
    events = []
    for t, flushes in ((200, [(0, 0)]), (201, [(1, 0)]), (202, []), (203, []), (204, [])):
        taken, loaded, killed = collector.step(t, flushes=flushes)
        events.append((t, taken["serial"] if taken else None, loaded, killed))
    expected = [(200, None, [], []), (201, 10, [2], [1]), (202, 11, [], []), (203, None, [], []),
                (204, None, [], [])]
    if events != expected or collector.held():
        failures.append(f"consecutive flushes: {events}, {collector.held()} held")

    # Abort pulsed on 200: the result moving into the output buffer on 200 leaves on 201,
    # everything else is dropped on 201 and every context is free from 202
    collector = collect.Collector(1)
    collector.group_buffer[0] = [result(20, 3), result(21, 3)]
    collector.output_grant = 0
    collector.output_pointer = 0
    collector.start(0, 190, result(22, 0))
    collector.start(1, 300, result(23, 1))
    collector.pe_register[0] = result(24, 2)
    events = []
    for t in range(200, 204):
        taken, loaded, killed = collector.step(t, abort=(t == 200))
        events.append((t, taken["serial"] if taken else None, loaded, sorted(killed)))
    expected = [(200, None, [], []), (201, 20, [], [0, 1]), (202, None, [], []), (203, None, [], [])]
    if events != expected or collector.held():
        failures.append(f"abort: {events}, {collector.held()} held")

    # With the LLR unit stalled a matching result in the output buffer stays until it is taken
    collector = collect.Collector(1)
    collector.output = [result(30, 1), result(31, 1)]
    taken = []
    for t in range(200, 206):
        outcome = collector.step(t, ready=t >= 203, flushes=[(1, 0)] if t == 200 else [])[0]
        if outcome is not None:
            taken.append((t, outcome["serial"]))
    if taken != [(203, 30), (204, 31)]:
        failures.append(f"stalled output buffer: taken {taken}")

    for failure in failures:
        checks.check(False, failure)
    return failures


def random_states(checks, num_pe, rng, trials):
    """Random collection states, every context finishing within three cycles of V and starts as
    fast as the dispatcher allows, with random flushes in half the trials. The longest
    collection is returned."""
    worst = 0
    for trial in range(trials):
        driver = Driver(num_pe, checks, f"random state {num_pe} PE trial {trial}")
        collector = driver.collector
        finish = 1000
        placeholder = [-1]

        def filler():
            placeholder[0] -= 1
            return {"serial": placeholder[0], "tag": int(rng.integers(0, 4)),
                    "k": int(rng.integers(0, 4096)), "finished": 0}

        for g in range(collector.groups):
            collector.group_buffer[g] = [filler() for _ in range(int(rng.choice([0, 1, 2, 2])))]
            collector.group_pointer[g] = int(rng.integers(len(collector.members[g])))
            if len(collector.group_buffer[g]) < collect.BUFFER_DEPTH and rng.random() < 0.7:
                collector.group_grant[g] = int(rng.integers(len(collector.members[g])))
        for pe in range(num_pe):
            collector.pe_register[pe] = filler() if rng.random() < 0.9 else None
            collector.pe_pointer[pe] = int(rng.integers(CONTEXTS))
        collector.output_pointer = int(rng.integers(collector.groups))
        holding = [g for g in range(collector.groups) if collector.group_buffer[g]]
        if holding:
            collector.output_grant = int(rng.choice(holding))
        for context in range(num_pe * CONTEXTS):
            finished = finish - int(rng.integers(0, 3))
            driver.start(finished - 4 - SEARCH_FIXED_LAT, context, 1, tag=int(rng.integers(0, 4)))
        cuts = trial % 2 == 1
        for t in range(finish - 3, finish + 400):
            flushes = []
            if cuts and rng.random() < 0.03:
                flushes = [(int(rng.integers(0, 4)), int(rng.integers(0, 4096)))]
            driver.step(t, flushes=flushes)
            phase = t % CONTEXTS
            free = [pe for pe in range(num_pe) if driver.free(pe * CONTEXTS + phase, t)]
            if t >= finish and free:
                pe = free[int(rng.integers(len(free)))]
                driver.start(t, pe * CONTEXTS + phase, int(rng.integers(1, 3)), tag=int(rng.integers(0, 4)))
        driver.drain(finish + 400)
        driver.finish()
        worst = max(worst, driver.worst)
    return worst


class SecondReading:
    """The cycle rule of the collector written again from the search section, one list per
    level, to compare with collect.Collector cycle by cycle."""

    def __init__(self, num_pe):
        self.num_pe = num_pe
        self.groups = collect.group_count(num_pe)
        self.sizes = [min(num_pe, (g + 1) * collect.COLLECT_GROUP) - g * collect.COLLECT_GROUP
                      for g in range(self.groups)]
        self.contexts = [[None] * CONTEXTS for _ in range(num_pe)]
        self.registers = [None] * num_pe
        self.register_pointers = [CONTEXTS - 1] * num_pe
        self.buffers = [[] for _ in range(self.groups)]
        self.group_pointers = [size - 1 for size in self.sizes]
        self.group_grants = [None] * self.groups
        self.output = []
        self.output_pointer = self.groups - 1
        self.output_grant = None
        self.registered_cut = None

    @staticmethod
    def pick(pointer, candidates, size):
        for step in range(1, size + 1):
            index = (pointer + step) % size
            if index in candidates:
                return index
        return None

    def cycle(self, t, ready, pulse, starts):
        """pulse is None, "abort" or (tag, first k). starts are (context, finish, result)."""
        cut = self.registered_cut
        self.registered_cut = pulse

        def matched(result):
            if result is None or cut is None:
                return False
            return cut == "abort" or (result["tag"] == cut[0] and result["k"] >= cut[1])

        taken = self.output.pop(0) if self.output and ready else None
        buffers = [[result for result in buffer if not matched(result)] for buffer in self.buffers]
        if self.output_grant is not None and buffers[self.output_grant]:
            self.output.append(buffers[self.output_grant].pop(0))
        granted = [False] * self.num_pe
        for g, local in enumerate(self.group_grants):
            if local is None:
                continue
            pe = g * collect.COLLECT_GROUP + local
            granted[pe] = True
            if self.registers[pe] is not None and not matched(self.registers[pe]):
                buffers[g].append(self.registers[pe])

        # Grants for the next cycle
        self.output_grant = None
        if len(self.output) <= 1:
            self.output_grant = self.pick(self.output_pointer,
                                          {g for g in range(self.groups) if buffers[g]}, self.groups)
            if self.output_grant is not None:
                self.output_pointer = self.output_grant
        for g in range(self.groups):
            self.group_grants[g] = None
            if len(buffers[g]) > 1:
                continue
            first = g * collect.COLLECT_GROUP
            candidates = {pe - first for pe in range(first, first + self.sizes[g])
                          if self.registers[pe] is not None and not matched(self.registers[pe])
                          and not granted[pe]}
            self.group_grants[g] = self.pick(self.group_pointers[g], candidates, self.sizes[g])
            if self.group_grants[g] is not None:
                self.group_pointers[g] = self.group_grants[g]

        # PE registers and contexts
        loaded, killed = [], []
        for pe in range(self.num_pe):
            if self.registers[pe] is not None and not granted[pe] and not matched(self.registers[pe]):
                continue
            self.registers[pe] = None
            candidates = {c for c in range(CONTEXTS) if self.contexts[pe][c] is not None
                          and self.contexts[pe][c][0] <= t and not matched(self.contexts[pe][c][1])}
            c = self.pick(self.register_pointers[pe], candidates, CONTEXTS)
            if c is not None:
                self.registers[pe] = self.contexts[pe][c][1]
                self.contexts[pe][c] = None
                self.register_pointers[pe] = c
                loaded.append(pe * CONTEXTS + c)
        for pe in range(self.num_pe):
            for c in range(CONTEXTS):
                if self.contexts[pe][c] is not None and matched(self.contexts[pe][c][1]):
                    self.contexts[pe][c] = None
                    killed.append(pe * CONTEXTS + c)
        for context, finish, result in starts:
            if not matched(result):
                self.contexts[context // CONTEXTS][context % CONTEXTS] = (finish, result)
        self.buffers = buffers
        return taken, sorted(loaded), sorted(killed)


def second_reading(checks, num_pe, rng, cycles):
    """Random starts, flushes, aborts and LLR stalls into both readings. Returns the first
    cycle on which they differ, or None."""
    model = collect.Collector(num_pe)
    reading = SecondReading(num_pe)
    busy = set()
    free_from = {}
    serial = 0
    for t in range(cycles):
        ready = rng.random() < 0.8
        pulse, abort, flushes = None, False, ()
        draw = rng.random()
        if draw < 0.003:
            pulse, abort = "abort", True
        elif draw < 0.03:
            pulse = (int(rng.integers(0, 4)), int(rng.integers(0, 64)))
            flushes = (pulse,)
        starts = []
        phase = t % CONTEXTS
        free = [pe * CONTEXTS + phase for pe in range(num_pe)
                if pe * CONTEXTS + phase not in busy and free_from.get(pe * CONTEXTS + phase, 0) <= t - 1]
        if free and rng.random() < 0.9:
            result = {"serial": serial, "tag": int(rng.integers(0, 4)), "k": int(rng.integers(0, 64))}
            serial += 1
            starts.append((free[0], t + CONTEXTS * int(rng.integers(1, 8)) + SEARCH_FIXED_LAT, result))
        other = reading.cycle(t, ready, pulse, starts)
        taken, loaded, killed = model.step(t, ready=ready, abort=abort, flushes=flushes)
        for context, finish, result in starts:
            if model.dropped(result):
                free_from[context] = t + 1
            else:
                model.start(context, finish, result)
                busy.add(context)
        if (taken, sorted(loaded), sorted(killed)) != other:
            checks.check(False, f"second reading at {num_pe} PE differs on cycle {t}")
            return t
        for context in loaded + killed:
            busy.discard(context)
            free_from[context] = t + 1
    return None


def test_collect(args, Checks):
    checks = Checks("model-collect")
    rng = np.random.default_rng(args.seed)

    checks.check(collect.collect_max(24) == 128, "COLLECT_MAX at 24 PEs")
    checks.check(collect.collect_max(1) == 11, "COLLECT_MAX at one PE")

    # Shortest path through empty registers
    collector = collect.Collector(24)
    collector.start(5, 100, {"tag": 0, "k": 0})
    taken = [t for t in range(90, 110) if collector.step(t)[0] is not None]
    checks.check(taken == [104], f"lone result taken on {taken}, not 104")

    # A flush pulsed on 200 reaches the array on 201
    checks.check(cut_timing(checks) == [], "cut timing")
    checks.check(meeting_cases(checks) == [], "cuts meeting other operations")
    for num_pe in (1, 5, 7, 13, 24):
        second_reading(checks, num_pe, rng, 4000)

    # Constructed worst case at every size, exact where the bound is reached
    for num_pe in range(1, 25):
        _, delay = constructed_worst(checks, num_pe, f"worst {num_pe} PE")
        exact = num_pe <= collect.COLLECT_GROUP or num_pe % collect.COLLECT_GROUP == 0
        checks.check(delay == collect.collect_max(num_pe) if exact else delay <= collect.collect_max(num_pe),
                     f"constructed worst case at {num_pe} PE takes {delay} cycles")

    worst = {}
    for num_pe in (24, 1):
        for round_ in range(4):
            driver = burst(checks, num_pe, rng, f"burst {num_pe} PE round {round_}")
            worst[("burst", num_pe)] = max(worst.get(("burst", num_pe), 0), driver.worst)
        for mean in (1, 4, 20):
            driver = random_load(checks, num_pe, rng, f"random {num_pe} PE mean {mean}", 6000, mean)
            worst[("random", num_pe)] = max(worst.get(("random", num_pe), 0), driver.worst)
        random_load(checks, num_pe, rng, f"cuts {num_pe} PE", 20000, 2, cuts=True)
        random_load(checks, num_pe, rng, f"stalls {num_pe} PE", 6000, 2, cuts=True,
                    ready=lambda t: rng.random() < 0.7)
        driver, delay = constructed_worst(checks, num_pe, f"worst {num_pe} PE")
        worst[("constructed", num_pe)] = delay
        worst[("random state", num_pe)] = random_states(checks, num_pe, rng, 24)
        checks.check(delay == collect.collect_max(num_pe),
                     f"constructed worst case at {num_pe} PE takes {delay} cycles")
    for (kind, num_pe), value in sorted(worst.items()):
        print(f"- {kind} {num_pe} PE: longest collection {value} cycles of {collect.collect_max(num_pe)}")
    checks.finish()
