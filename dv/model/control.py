import heapq

import timing
import top_plan as plan
from top_plan import Unsupported

CHECK_CYCLES = 48
BIND_REQUEST = 8
JOINT_CHECK = 4
IGNORED_HOLD = 16384
QUIET_CYCLES = 256


class HeldLoad:
    def __init__(self, load, bank, pop):
        self.load = load
        self.bank = bank
        self.pop = pop
        self.done = None
        self.hit = False
        self.discarded = None


def newer(a, b):
    return 1 <= (a - b) % 4096 <= 2047


class Control:
    """Registers, timing unit and channel fetch at the level of their decisions.

    The fetch of a load takes between fetch_fast(G) and fetch_slow(G) cycles. The whole run is
    made once with each, and a decision that differs between the two cannot be predicted.
    """

    def __init__(self, model, fetch_time, epoch_start, writes, strobes, pushes, aborts, quiet=QUIET_CYCLES):
        self.model = model
        self.fetch_time = fetch_time
        self.epoch_start = epoch_start
        self.events = []
        self.sequence = 0
        # A write acts from the cycle after its pready, which an access started in reset waits for
        for cycle, address, data in writes:
            self.schedule(model.access_end(cycle) + 1, "write", (address, data))
        for cycle, spec_index in strobes:
            self.schedule(cycle, "strobe", spec_index)
        for cycle, load in pushes:
            self.schedule(model.access_end(cycle) + 1, "push", load)
        for cycle in aborts:
            self.schedule(cycle, "abort", None)
        self.quiet = quiet
        self.schedule(epoch_start + quiet, "poll", None)

        self.enabled = False
        self.lead_writes = 0
        self.input_lead = 128
        self.staged = dict(plan.DEFAULT_CFG)
        self.active = dict(plan.DEFAULT_CFG)
        self.armed = False
        self.last_tag = 3
        self.last_accepted = None
        self.reserved = {}
        self.symbols = []
        self.by_tag = {}
        self.seq_next = 0
        self.seq_unwrapped = 0
        self.queue = []
        self.held = {}
        self.fetching = None
        self.last_request = None
        self.hold = None
        self.counters = {"SYMBOLS": 0, "CFG_ERRORS": 0, "REFUSED": 0, "FLUSHES": 0, "DESC_MISS": 0,
                         "DESC_DISCARDS": 0}
        self.loads_bound = []
        self.loads_held = []
        self.discarded = []
        self.pops = []
        self.push_cycles = []
        self.aborts = []
        self.flushes = []
        self.binds = []
        self.request_cycles = set()
        self.strobes_by_index = {}

    def schedule(self, cycle, kind, payload):
        self.sequence += 1
        order = {"write": 0, "abort": 1, "request": 2, "strobe": 3, "joint": 4, "decision": 5, "push": 6,
                 "poll": 7}[kind]
        heapq.heappush(self.events, (cycle, order, self.sequence, kind, payload))

    # REGISTER WRITES

    def on_write(self, cycle, address, data):
        if address == plan.CTRL:
            self.enabled = bool(data & 1)
            if data & 2:
                self.schedule(cycle, "abort", None)
        elif address == plan.INPUT_LEAD:
            if not self.enabled:
                self.input_lead = data & 0xFFFF
            else:
                self.lead_writes += 1
        elif plan.CFG_LAYOUT <= address <= plan.CFG_LLR:
            self.staged = decode(self.staged, address, data)
            self.armed = False
        elif address == plan.CFG_ARM:
            self.armed = bool(data & 1)

    # TAGS AND STROBES

    def tag_free(self, tag, cycle):
        symbol = self.by_tag.get(tag)
        if symbol is not None and cycle < symbol.release:
            return False
        reserved = self.reserved.get(tag)
        return reserved is None or cycle > reserved + CHECK_CYCLES

    def on_strobe(self, cycle, spec_index):
        if spec_index is None:
            # A strobe of no symbol in the definition, placed where it must have no effect
            if self.enabled:
                raise Unsupported(f"strobe without a symbol on cycle {cycle} while enabled")
            self.model.notes.append(f"strobe on cycle {cycle} while disabled")
            return
        spec = self.model.definition["symbols"][spec_index]
        if not self.enabled:
            self.model.notes.append(f"strobe of symbol {spec_index} while disabled")
            return
        if self.last_accepted is not None and cycle - self.last_accepted <= CHECK_CYCLES:
            self.refuse(cycle, spec)
            return
        tag = None
        for step in range(1, 5):
            candidate = (self.last_tag + step) % 4
            if self.tag_free(candidate, cycle):
                tag = candidate
                break
        if tag is None:
            self.refuse(cycle, spec)
            return
        self.strobes_by_index.setdefault(spec["symbol"], []).append((cycle, True))
        self.last_tag = tag
        self.last_accepted = cycle
        self.reserved[tag] = cycle
        if self.armed:
            self.active = dict(self.staged)
            self.armed = False
        cfg = dict(self.active)
        symbol = self.model.new_symbol(spec_index, spec, tag, cycle, cfg, self.input_lead)
        failures = timing.check_config(cfg, self.input_lead, self.model.num_pe)
        symbol.ignored = bool(failures)
        symbol.failures = failures
        symbol.reloads = not cfg["per_slot"] or self.hold is None or self.hold["slot"] != spec["slot"]
        self.schedule(cycle + JOINT_CHECK, "joint", symbol)
        if not symbol.ignored and symbol.reloads:
            key = (spec["slot"] << 4) | (0 if cfg["per_slot"] else spec["symbol"])
            self.schedule(cycle + BIND_REQUEST, "request", (symbol, key))
        self.schedule(cycle + CHECK_CYCLES, "decision", symbol)
        self.symbols.append(symbol)

    def refuse(self, cycle, spec):
        self.counters["REFUSED"] += 1
        self.strobes_by_index.setdefault(spec["symbol"], []).append((cycle, False))

    def refused_owner(self, symbol_index, cycle):
        """True when the last strobe of this symbol index before cycle was refused."""
        last = None
        for strobe, accepted in self.strobes_by_index.get(symbol_index, []):
            if strobe < cycle:
                last = accepted
        return last is False

    def on_joint(self, cycle, symbol):
        windows = [older.cfg["latency"] - older.input_lead for older in self.symbols
                   if older is not symbol and not older.ignored and older.valid(cycle)
                   and older.live_limit(cycle) > 0]
        if not timing.joint_ok(windows, symbol.cfg["pacing"], self.model.num_pe) and not symbol.ignored:
            symbol.ignored = True
            symbol.failures = ["joint"]

    def on_request(self, cycle, symbol, key):
        if symbol.ignored:
            return
        self.last_request = key
        self.request_cycles.add(cycle)
        self.poll(cycle, request=True)
        match = None
        for held in list(self.held.values()):
            if held.load.key == key:
                match = held
            elif not newer(held.load.key, key):
                self.release(cycle, held)
        symbol.request_key = key
        if match is not None:
            match.hit = True
            symbol.bound = match
            symbol.channel_miss = False
            symbol.load = match.load
            symbol.bank = match.bank
        else:
            symbol.bound = None
            symbol.channel_miss = True
            symbol.load = None
        self.binds.append((symbol.index, None if match is None else match.load.index))

    def release(self, cycle, held):
        del self.held[held.bank]
        if not held.hit:
            self.counters["DESC_DISCARDS"] += 1
            self.discarded.append((cycle, held.load.index))
            held.discarded = cycle
        held.released = cycle
        if self.fetching is held and not held.hit:
            self.fetching = None
        self.schedule(cycle + 1, "poll", None)

    def on_decision(self, cycle, symbol):
        cfg = symbol.cfg
        spec = symbol.spec
        if not symbol.ignored and not symbol.reloads:
            symbol.channel_miss = self.hold["miss"]
            symbol.load = self.hold["load"]
            symbol.bank = self.hold["bank"]
            symbol.bound = self.hold.get("held")
        if not symbol.ignored and symbol.load is not None:
            if symbol.load.layers != cfg["layers"] or symbol.load.ports != cfg["ports"]:
                symbol.ignored = True
                symbol.failures = ["bank counts"]

        # Slot hold
        bank_counts_only = symbol.ignored and symbol.failures == ["bank counts"]
        if cfg["per_slot"] and symbol.reloads and (not symbol.ignored or bank_counts_only):
            self.hold = {"slot": spec["slot"], "load": symbol.load, "bank": symbol.bank,
                         "miss": symbol.channel_miss, "held": symbol.bound}
        elif not cfg["per_slot"] and not symbol.ignored:
            self.hold = None

        if symbol.ignored:
            symbol.live = [(cycle + 1, 0)]
            symbol.release = symbol.strobe + IGNORED_HOLD
            symbol.seq_base = self.seq_next
            symbol.seq_unwrapped = self.seq_unwrapped
            self.counters["CFG_ERRORS"] += 1
            if symbol.bound is not None and symbol.bound.hit and not self.holds(symbol.bound):
                self.discard_hit(cycle, symbol.bound)
        else:
            symbol.release = (symbol.strobe + cfg["latency"]
                              + timing.pace(cfg["re_count"] - 1, cfg["pacing"]) + 1)
            self.counters["SYMBOLS"] += 1
            if symbol.channel_miss and symbol.reloads:
                self.counters["DESC_MISS"] += 1

            # Overlap flush of older symbols
            new_r0 = symbol.rotation_slot(0)
            new_o0 = symbol.output_slot(0)
            aborted = getattr(symbol, "aborted_in_check", False)
            cut_seqs = []
            for older in self.symbols:
                if aborted or older is symbol or older.ignored or not older.valid(cycle + 1):
                    continue
                limit = older.live_limit(cycle)
                if limit == 0:
                    continue
                first = timing.first_flushed(new_r0, new_o0, TimelineView(older, limit))
                if first < limit:
                    cut_seqs.append(older.seq_unwrapped + first)
                    older.lower_limit(cycle + 1, first)
                    self.counters["FLUSHES"] += 1
                    self.flushes.append((cycle + 1 + older.tag, older, first))
                    if first == 0 and older.bound is not None and older.bound.hit and not self.holds(older.bound):
                        self.discard_hit(cycle, older.bound)

            # A symbol that cuts is numbered from the first RE it cuts
            symbol.seq_unwrapped = min(cut_seqs, default=self.seq_unwrapped)
            symbol.seq_base = symbol.seq_unwrapped & 0xFFFF
            self.seq_unwrapped = symbol.seq_unwrapped + cfg["re_count"]
            self.seq_next = self.seq_unwrapped & 0xFFFF
        self.by_tag[symbol.tag] = symbol
        self.poll(cycle)

    def holds(self, held):
        return self.hold is not None and self.hold.get("held") is held

    def discard_hit(self, cycle, held):
        if self.held.get(held.bank) is held:
            del self.held[held.bank]
            held.released = cycle
            held.discarded = cycle
            if self.fetching is held:
                self.fetching = None
            self.schedule(cycle + 1, "poll", None)

    def on_abort(self, cycle):
        for symbol in self.symbols:
            if symbol.strobe < cycle and (symbol.release is None or cycle < symbol.release):
                symbol.lower_limit(cycle + 1, 0)
                if symbol.release is None:
                    symbol.aborted_in_check = True
        self.aborts.append(cycle)
        for symbol in self.symbols:
            if symbol.bound is not None and symbol.bound.hit and symbol.final_limit() == 0 \
                    and not self.holds(symbol.bound):
                self.discard_hit(cycle + 1, symbol.bound)

    # CHANNEL FETCH

    def bank_free_from(self, bank, cycle):
        """First cycle from which the store reports the bank free, as far as known at cycle."""
        if self.hold is not None and self.hold["bank"] == bank and self.hold["load"] is not None:
            return None
        free = cycle
        for symbol in self.symbols:
            if symbol.ignored or symbol.channel_miss or symbol.load is None or symbol.bank != bank:
                continue
            if symbol.release is None:
                return None
            limit = symbol.final_limit()
            if limit == 0:
                continue
            last_read = symbol.rotation_slot(limit - 1) + 2
            free = max(free, last_read + 1)
        return free

    def poll(self, cycle, request=False):
        if request or cycle in self.request_cycles:
            self.schedule(cycle + 1, "poll", None)
            return
        # The unit sees the head alone and pops it once per cycle, so the entry behind a
        # discarded head is looked at on the next cycle. The quiet time holds claims only.
        if self.pops and self.pops[-1] == cycle:
            self.schedule(cycle + 1, "poll", None)
            return
        if self.queue:
            _, load = self.queue[0]
            if self.last_request is not None and not newer(load.key, self.last_request):
                self.queue.pop(0)
                self.pops.append(cycle)
                self.counters["DESC_DISCARDS"] += 1
                self.discarded.append((cycle, load.index))
                if self.queue:
                    self.schedule(cycle + 1, "poll", None)
                return
            if cycle < self.epoch_start + self.quiet:
                return
            if self.fetching is not None and self.fetching.done > cycle:
                self.schedule(self.fetching.done, "poll", None)
                return
            self.fetching = None
            chosen = None
            wait = None
            for bank in (0, 1):
                if bank in self.held:
                    continue
                free = self.bank_free_from(bank, cycle)
                if free is None:
                    continue
                if free <= cycle:
                    chosen = bank
                    break
                wait = free if wait is None else min(wait, free)
            if chosen is None:
                if wait is not None:
                    self.schedule(wait, "poll", None)
                return
            self.queue.pop(0)
            self.pops.append(cycle)
            held = HeldLoad(load, chosen, cycle)
            held.done = cycle + self.fetch_time(load.groups)
            held.released = None
            self.held[chosen] = held
            self.loads_held.append(held)
            self.fetching = held
            load.pops = getattr(load, "pops", []) + [(cycle, chosen)]
            if self.queue:
                self.schedule(cycle + 1, "poll", None)

    def run(self, end):
        while self.events and self.events[0][0] <= end:
            cycle, _, _, kind, payload = heapq.heappop(self.events)
            if kind == "write":
                self.on_write(cycle, *payload)
            elif kind == "strobe":
                self.on_strobe(cycle, payload)
            elif kind == "request":
                self.on_request(cycle, *payload)
            elif kind == "joint":
                self.on_joint(cycle, payload)
            elif kind == "decision":
                self.on_decision(cycle, payload)
            elif kind == "push":
                if len(self.queue) >= 2:
                    raise Unsupported(f"descriptor push to a full queue on cycle {cycle}")
                self.queue.append((cycle, payload))
                self.push_cycles.append(cycle)
                self.poll(cycle)
            elif kind == "abort":
                self.on_abort(cycle)
            elif kind == "poll":
                self.poll(cycle)
        return self


class TimelineView:
    """An older symbol as the overlap check sees it."""

    def __init__(self, symbol, limit):
        self.symbol = symbol
        self.live_limit = limit
        self.pacing = symbol.cfg["pacing"]

    def rotation_slot(self, k):
        return self.symbol.rotation_slot(k)

    def output_slot(self, k):
        return self.symbol.output_slot(k)


def decode(cfg, address, data):
    cfg = dict(cfg)
    if address == plan.CFG_LAYOUT:
        cfg["layers"] = data & 7
        cfg["ports"] = (data >> 4) & 15
        cfg["mods"] = [(data >> (8 + 2 * layer)) & 3 for layer in range(4)]
        cfg["per_slot"] = (data >> 16) & 1
        cfg["group_size"] = (data >> 20) & 3
    elif address == plan.CFG_RE_COUNT:
        cfg["re_count"] = data & 0x1FFF
    elif address == plan.CFG_LATENCY:
        cfg["latency"] = data & 0xFFFF
    elif address == plan.CFG_PACING:
        cfg["pacing"] = data
    elif address == plan.CFG_SEARCH:
        cfg["search_mode"] = data & 1
        cfg["kbest_k"] = (data >> 4) & 15
        cfg["search_clip"] = (data >> 8) & 0xFF
    elif address == plan.CFG_BUDGET:
        cfg["allowance"] = data & 0x1FF
        cfg["floor_nodes"] = (data >> 16) & 0x1FF
    elif address == plan.CFG_POOL:
        cfg["cap_nodes"] = data & 0x1FF
        cfg["window"] = (data >> 16) & 0xFF
        cfg["share_shift"] = (data >> 24) & 15
        cfg["carry_over"] = (data >> 31) & 1
    elif address == plan.CFG_LLR:
        cfg["llr_scale"] = data & 0xFF
        cfg["llr_clip"] = (data >> 8) & 0x7F
        cfg["bit_order"] = (data >> 16) & 3
    return cfg
