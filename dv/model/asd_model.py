import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

import asd_pack
import collect
import control
import ingest
import llr
import qr
import rotate
import schedule
import search
import timing
import top_plan as plan
from top_definition import SETUP_AFTER_RELEASE, SETUP_BEFORE_FALL, DefinitionError, check_definition
from top_plan import Unsupported

X_ING = 8
EGRESS_LEAD = 8
CHECK_CYCLES = 48
RE_BUFFER = 1024
ROB_DEPTH = 512
FIFO_DEPTH = 64
LLR_LATENCY = 4
QR_LATENCY = 150
IRQ_RAW, IRQ_ENABLE, IRQ_STATUS = 0x010, 0x014, 0x018
IRQ_ENABLE_ALL = 0x1FFF
AFTER_ROTATION = 11  # DEADLINE_MISS pulse range of RE k, R_k + 11 to O_k - 157
APB_ADDRESS_BITS = 12
BEFORE_OUTPUT = 157
STRAY_SYMBOL = 15  # a symbol index that no definition strobes
MAX_GROUPS = 819  # groups per bank of the channel store
QUEUE_READ_MARGIN = 4  # cycles kept between a read of the queue count and a pop under either fetch bound

# Channel load timing bounds in cycles. The memory answers a burst within 256 cycles and may
# leave gaps between beats. The slow bound allows 16 cycles per group after a first burst of
# 900 cycles, the fast bound the QR rate of one group per 8 cycles.
FETCH_FIRST_GROUP = 900
FETCH_PER_GROUP_SLOW = 16
FETCH_PER_GROUP_FAST = 8
FETCH_AHEAD_GROUPS = 48  # 128 beats of buffer, the ten-group QR input and a margin

# Exact channel arrival with a fixed-latency memory. The specification fixes the QR start grid but
# not the delay from the fetch unit's claim to its first read or from a group's last beat to its
# offer to the QR. These windows are assumed, and a case is written only when every delay in them
# gives the same QR start.
ISSUE_DELAY = (0, 1)
OFFER_DELAY = (1, 5)
QR_GRID = 8
QR_START_LEAD = 4
QR_STORE_WRITE = 147  # qr_store_valid on start + 146, written on the cycle after
LATENCY_SEARCH = (32, 96)

PACKAGE = asd_pack.package()


def fetch_fast(groups):
    return FETCH_PER_GROUP_FAST * groups


def fetch_slow(groups):
    return FETCH_FIRST_GROUP + FETCH_PER_GROUP_SLOW * groups


class SymbolState:
    def __init__(self, index, spec, tag, strobe, cfg, input_lead):
        self.index = index
        self.spec = spec
        self.tag = tag
        self.strobe = strobe
        self.cfg = cfg
        self.input_lead = input_lead
        self.seq_base = 0
        self.seq_unwrapped = 0
        self.ignored = False
        self.failures = []
        self.reloads = False
        self.live = [(strobe + CHECK_CYCLES + 1, cfg["re_count"])]
        self.valid_from = strobe + CHECK_CYCLES + 1
        self.release = None
        self.load = None
        self.bound = None
        self.bank = 0
        self.channel_miss = False

    @property
    def slot(self):
        return self.spec["slot"]

    @property
    def symbol(self):
        return self.spec["symbol"]

    def live_limit(self, cycle):
        limit = 0
        for start, value in self.live:
            if start <= cycle:
                limit = value
        return limit

    def lower_limit(self, cycle, value):
        if value < self.final_limit():
            self.live.append((cycle, value))

    def final_limit(self):
        return self.live[-1][1]

    def valid(self, cycle):
        return self.release is not None and self.valid_from <= cycle < self.release

    def rotation_slot(self, k):
        return self.strobe + self.input_lead + timing.pace(k, self.cfg["pacing"])

    def output_slot(self, k):
        return self.strobe + self.cfg["latency"] + timing.pace(k, self.cfg["pacing"])

    def seq(self, k):
        return (self.seq_base + k) & 0xFFFF

    def rob_key(self, k):
        """Sequence number counted from reset without the 16-bit wrap."""
        return self.seq_unwrapped + k


class TopModel:
    def __init__(self, definition):
        check_definition(definition)
        self.definition = definition
        self.num_pe = int(definition.get("num_pe", 24))
        self.rng = np.random.default_rng(int(definition.get("seed", 1)))
        self.epoch_start = plan.logic_start(plan.RESET_RELEASE)
        self.writes = []
        self.reads = []
        self.register_reads = []
        self.completions = []
        self.pop_levels = []
        self.pushes = []
        self.aborts = []
        self.beats = []
        self.loads = []
        self.notes = []
        self.counters = {name: 0 for name in plan.COUNTERS}
        self.group_cache = {}
        self.collection_delays = []
        self.resets = [(0, 0), (plan.RESET_RELEASE, 1)]
        self.extra_strobes = []
        self.extra_levels = []
        self.abandoned = []
        self.fetch_end = 0
        self.memory_latency = definition.get("memory", {}).get("latency")
        self.word_arrivals = []
        self.model_counts = {}
        self.store_reads = {0: set(), 1: set()}
        self.arrival_offsets = {}
        self.reset_state = {}
        self.all_symbols = []
        self.epoch_controls = []
        self.queue_reads = []
        self.deadline_misses = []
        self.input_lead = int(definition.get("input_lead", plan.INPUT_LEAD_DEFAULT))
        self.irq_enable = definition.get("irq_enable")
        if self.irq_enable is not None:
            self.irq_enable = int(str(self.irq_enable), 0)
        for event in definition.get("events", []):
            if event["action"] not in ("abort", "reset", "push_descriptor_after_reset", "push_descriptor_at_fall",
                                       "access_after_reset", "enable_after_reset", "read_after_power_on"):
                raise Unsupported(f"event {event['action']}")
        if len([event for event in definition.get("events", []) if event["action"] == "reset"]) > 1:
            raise Unsupported("more than one reset")

    # APB SCHEDULE

    def access_end(self, setup):
        """Cycle on which pready completes an access whose setup phase is on the given cycle.

        pready comes from a flop that leaves reset with the rest of the logic, so an access that
        starts before the first cycle out of reset (R + 2) is held until R + 3. That includes an
        access whose setup cycle is the last one before rst_n falls.
        """
        end = setup + 1
        for cycle, level in self.resets:
            if level == 1 and cycle - 2 <= setup <= cycle + 1:
                end = cycle + 3
        # An access in its access phase when rst_n falls is held by the master until R + 3
        for (fall, low), (release, high) in zip(self.resets, self.resets[1:]):
            if low == 0 and high == 1 and fall - 1 <= setup <= release + 1:
                end = release + 3
        return end

    def taken_cycles(self):
        """Cycles held by the APB accesses already placed, from setup to pready."""
        taken = set()
        for cycle, _, _ in self.writes + self.reads + self.register_reads:
            taken |= set(range(cycle, self.access_end(cycle) + 1))
        return taken

    def free_setup(self, cycle, taken):
        """The first setup cycle from cycle on whose access meets none of the taken cycles."""
        while any(busy in taken for busy in range(cycle, self.access_end(cycle) + 1)):
            cycle += 1
        return cycle

    def place_writes(self, earliest, accesses, latest=None, reads=False):
        """Setup cycles two apart from earliest on, clear of the accesses already placed."""
        taken = self.taken_cycles()
        cycle = earliest
        placed = []
        for address, data in accesses:
            cycle = self.free_setup(cycle, taken)
            placed.append((cycle, address, data))
            taken |= set(range(cycle, self.access_end(cycle) + 1))
            cycle = self.access_end(cycle) + 1
        if latest is not None and placed and placed[-1][0] + 2 > latest:
            raise Unsupported(f"register writes from cycle {earliest} do not finish by cycle {latest}")
        if reads:
            self.reads += placed
        else:
            self.writes += placed
        return placed

    @staticmethod
    def config_fields(config):
        fields = {}
        for name, value in config.items():
            if name not in plan.DEFAULT_CFG:
                raise Unsupported(f"configuration field {name}")
            if name == "pacing" and isinstance(value, str):
                value = int(value, 16)
            fields[name] = [int(v) for v in value] if name == "mods" else int(value)
        return fields

    # PLAN

    def build(self):
        symbols = self.definition["symbols"]
        events = self.definition.get("events", [])
        reset = next((event for event in events if event["action"] == "reset"), None)
        after_reset = [index for index, spec in enumerate(symbols)
                       if isinstance(spec.get("strobe"), dict) and "after_reset" in spec["strobe"]]
        # Without a directed reset, a strobe after the reset is timed from the power-on release
        split = after_reset[0] if after_reset and reset is not None else len(symbols)
        if reset is not None and reset["symbol"] >= split:
            raise Unsupported("a reset in a symbol that follows the reset")
        self.epochs = [list(range(split))] + ([list(range(split, len(symbols)))] if split < len(symbols) else [])
        late_push = {event["symbol"] for event in events if event["action"] == "push_descriptor_after_reset"}
        access_after_reset = any(event["action"] == "access_after_reset" for event in events)
        if access_after_reset:
            if split == len(symbols):
                raise Unsupported("access after a reset without a symbol after it")
            late_push.add(split)
        enable = next((event for event in events if event["action"] == "enable_after_reset"), None)
        held_push = any(event["action"] == "push_descriptor_at_fall" for event in events)
        if held_push and (split == len(symbols) or enable is not None or reset.get("apb") == "abandon"):
            raise Unsupported("a DESC_PUSH held through the fall needs a reset with symbols after it, "
                              "and no other access made at the reset")

        # Staged sets, commits and loads; a reset returns the staged set to its defaults
        self.planned_cfg = []
        self.committed_cfg = []
        self.load_of = []
        config_accesses = []
        for members in self.epochs:
            staged = dict(plan.DEFAULT_CFG)
            active = dict(plan.DEFAULT_CFG)
            for position, index in enumerate(members):
                spec = symbols[index]
                before = plan.register_values(staged)
                staged.update(self.config_fields(spec.get("config", {})))
                after = plan.register_values(staged)
                accesses = [(address, value) for address, value in after.items()
                            if value != before[address] or (position == 0 and "config" in spec)]
                if accesses and spec.get("arm", True):
                    accesses.append((plan.CFG_ARM, 1))
                    active = dict(staged)
                config_accesses.append(accesses)
                self.planned_cfg.append(dict(staged))
                self.committed_cfg.append(dict(active))
                descriptor = spec.get("descriptor", "ahead")
                if descriptor in ("reuse", "none"):
                    self.load_of.append(None)
                    continue
                channel = spec.get("channel", {"model": "rayleigh", "snr_db": 25})
                symbol_index = 0 if staged["per_slot"] else spec["symbol"]
                load = plan.Load(len(self.loads), spec["slot"], symbol_index, staged, channel, self.rng)
                load.spec_index = index
                load.push_rule = "after_reset" if index in late_push else descriptor
                self.loads.append(load)
                self.load_of.append(load)

        # Strobe cycles, epoch by epoch
        cycles = []
        self.epoch_bounds = []
        epoch_start = self.epoch_start
        for number, members in enumerate(self.epochs):
            if number > 0:
                first_index = reset["symbol"]
                cfg = self.committed_cfg[first_index]
                reset_cycle = cycles[first_index] + self.input_lead + timing.pace(int(reset["k"]), cfg["pacing"])
                release = reset_cycle + int(reset["cycles"])
                self.resets += [(reset_cycle, 0), (release, 1)]
                self.epoch_bounds[-1][1] = reset_cycle
                epoch_start = plan.logic_start(release)
            epoch_loads = [self.load_of[index] for index in members if self.load_of[index] is not None]
            groups = sum(load.groups for load in epoch_loads[:2])
            first = epoch_start + 600 + fetch_slow(groups)
            slot_base = None
            for position, index in enumerate(members):
                spec = symbols[index]
                rule = spec.get("strobe", "nr")
                if isinstance(rule, dict) and "after_reset" in rule:
                    cycle = epoch_start - 2 + int(rule["after_reset"])
                    slot_base = cycle - plan.nr_offset(spec["symbol"])
                elif rule == "nr":
                    if position == 0:
                        slot_base = first - plan.nr_offset(spec["symbol"])
                    else:
                        slot_base += ((spec["slot"] - symbols[index - 1]["slot"]) % 256) * plan.SLOT_CYCLES
                    cycle = slot_base + plan.nr_offset(spec["symbol"])
                elif isinstance(rule, dict) and "after" in rule:
                    cycle = (cycles[-1] if position > 0 else first) + int(rule["after"])
                elif isinstance(rule, dict) and "group_arrival" in rule and position == 0 and number == 0:
                    cycle = self.place_for_arrival(index, rule["group_arrival"], epoch_start)
                    slot_base = cycle - plan.nr_offset(spec["symbol"])
                else:
                    raise Unsupported(f"strobe rule {rule}")
                cycles.append(cycle)
            self.epoch_bounds.append([epoch_start, None])
        self.strobe_cycles = cycles

        power_on_read = next((event for event in events if event["action"] == "read_after_power_on"), None)
        if power_on_read is not None:
            self.plan_read_after_power_on(power_on_read)

        # Aborts first, on their exact cycles
        for event in events:
            if event["action"] == "abort":
                index = event["symbol"]
                cfg = self.committed_cfg[index]
                sampled = cycles[index] + self.input_lead + timing.pace(int(event["k"]), cfg["pacing"])
                self.writes.append((sampled - 2, plan.CTRL, 3))
                self.aborts.append(sampled)

        # Register writes of each epoch
        for number, members in enumerate(self.epochs):
            epoch_start, epoch_end = self.epoch_bounds[number]
            release = epoch_start - 2
            epoch_loads = [self.load_of[index] for index in members if self.load_of[index] is not None]
            held = [self.plan_push_at_fall(number)] if held_push and number > 0 else []
            early = [load for load in epoch_loads if load.push_rule == "after_reset"]
            ahead = [load for load in epoch_loads if load.push_rule == "ahead"][:2 - len(held) - len(
                [load for load in epoch_loads if load.push_rule == "placed"])]
            if enable is not None and number == len(self.epochs) - 1:
                if self.settings():
                    raise Unsupported("INPUT_LEAD or IRQ_ENABLE set with ENABLE written after the reset")
                self.plan_enable_after_reset(enable, members, config_accesses, epoch_loads)
                continue
            if number > 0 and reset.get("apb") == "abandon":
                if self.irq_enable is not None:
                    raise Unsupported("IRQ_ENABLE set by the definition and by an abandoned write")
                # The access meets the falling reset and is lost, then software starts it again
                abandoned = (IRQ_ENABLE, IRQ_ENABLE_ALL)
                self.abandoned.append((self.epoch_bounds[0][1] - 1, *abandoned))
                self.place_writes(release, [abandoned])
            for load in early:
                placed = self.place_writes(release, load.descriptor_writes())
                self.pushes.append((placed[-1][0], load, number))
            initial = []
            for load in ahead:
                initial += load.descriptor_writes()
            initial += config_accesses[members[0]]
            initial += self.settings()
            initial.append((plan.CTRL, 1))
            placed = self.place_writes(epoch_start + 2, initial, cycles[members[0]] - 2)
            pushes = [cycle for cycle, address, _ in placed if address == plan.DESC_PUSH]
            for load, push in zip(ahead, pushes):
                self.pushes.append((push, load, number))
            for position in range(1, len(members)):
                index = members[position]
                offset = symbols[index].get("config_after")
                earliest = cycles[index - 1] + (60 if offset is None else int(offset))
                written = self.place_writes(earliest, list(config_accesses[index]), cycles[index] - 2)
                if offset is not None and (not written or written[0][0] != earliest):
                    raise Unsupported(f"the staged set of symbol {index} cannot be written from cycle {earliest}")
            if held:
                # The queue count with the software push behind the held one, and after the first decision
                self.place_queue_read(self.access_end(placed[-1][0]) + 1, number)
                self.place_queue_read(cycles[members[0]] + CHECK_CYCLES + 16, number)
            for load in epoch_loads:
                if load in ahead or load in early or load.push_rule == "placed":
                    continue
                index = load.spec_index
                if load.push_rule == "ahead":
                    earliest = cycles[index - 1] + 60 if index > members[0] else epoch_start + 2
                    latest = cycles[index] - 2
                else:
                    earliest = cycles[index] + int(load.push_rule["after_strobe"])
                    latest = None
                placed = self.place_writes(earliest, load.descriptor_writes(), latest)
                self.pushes.append((placed[-1][0], load, number))
            if epoch_end is not None and any(epoch_start <= cycle < epoch_end and cycle + 2 > epoch_end - 1
                                             for cycle, _, _ in self.writes):
                raise Unsupported("a register write meets the reset")

        # RE beats
        for index, spec in enumerate(symbols):
            self.plan_beats(index, spec)
        if access_after_reset:
            self.plan_access_after_reset(reset, split)
        for number, (epoch_start, epoch_end) in enumerate(self.epoch_bounds):
            if epoch_end is not None:
                self.beats = [beat for beat in self.beats
                              if beat["spec_index"] not in self.epochs[number] or beat["cycle"] < epoch_end - 2]

        # Ingest counters read while the beats come in
        every = self.definition.get("counter_reads")
        if every:
            if len(self.epochs) > 1:
                raise Unsupported("counter reads in a run with a reset")
            first = min(beat["cycle"] for beat in self.beats)
            last = max(beat["cycle"] for beat in self.beats) + 100
            for cycle in range(first, last, int(every)):
                self.place_writes(cycle, [(plan.COUNTERS[name], None) for name in ingest.COUNTERS], reads=True)

    def settings(self):
        """Writes of the definition's INPUT_LEAD and IRQ_ENABLE, made while ENABLE is still clear."""
        accesses = []
        if "input_lead" in self.definition:
            accesses.append((plan.INPUT_LEAD, self.input_lead))
        if self.irq_enable is not None:
            accesses.append((IRQ_ENABLE, self.irq_enable))
        return accesses

    def plan_enable_after_reset(self, enable, members, config_accesses, epoch_loads):
        """CTRL.ENABLE written at the first moment out of reset, and the writes of the epoch after it.

        The write has its setup phase on the first cycle out of reset, on the first cycle with
        rst_n high and held through the release, or on the last cycle before rst_n falls and held
        through the whole reset. In every case pready comes on R + 3 and strobes are sampled from
        R + 4. A strobe on R + 3 must still have no effect.
        """
        epoch_start = self.epoch_bounds[-1][0]
        release = epoch_start - 2
        if any(event.get("apb") == "abandon" for event in self.definition["events"]):
            raise Unsupported("an abandoned register write and ENABLE written after the reset")
        if enable["access"] == "fall":
            if len(self.epochs) < 2:
                raise Unsupported("a write held from the fall of rst_n without a directed reset")
            setup = self.epoch_bounds[-2][1] - SETUP_BEFORE_FALL
        else:
            setup = release + SETUP_AFTER_RELEASE[enable["access"]]
        placed = self.place_writes(setup, [(plan.CTRL, 1)])
        if placed[0][0] != setup:
            raise Unsupported(f"the write of CTRL.ENABLE cannot start on cycle {setup}")
        self.completions.append((self.access_end(setup), plan.CTRL))
        first = self.definition["symbols"][members[0]]
        self.extra_strobes.append((epoch_start + 1, first["slot"], first["symbol"]))
        for load in [load for load in epoch_loads if load.push_rule == "after_reset"]:
            pushed = self.place_writes(release, load.descriptor_writes())
            self.pushes.append((pushed[-1][0], load, len(self.epochs) - 1))
        if self.load_of[members[0]] is not None and self.load_of[members[0]].push_rule == "ahead":
            raise Unsupported("a descriptor pushed ahead of a strobe on the first cycle with ENABLE set")
        self.place_writes(epoch_start + 2, config_accesses[members[0]], self.strobe_cycles[members[0]] - 2)
        for position in range(1, len(members)):
            index = members[position]
            self.place_writes(self.strobe_cycles[index - 1] + 60, list(config_accesses[index]),
                              self.strobe_cycles[index] - 2)
        for load in epoch_loads:
            if load.push_rule == "after_reset":
                continue
            if load.push_rule != "ahead":
                raise Unsupported(f"descriptor rule {load.push_rule} with ENABLE written after the reset")
            index = load.spec_index
            earliest = self.strobe_cycles[index - 1] + 60 if index > members[1] else epoch_start + 2
            placed = self.place_writes(earliest, load.descriptor_writes(), self.strobe_cycles[index] - 2)
            self.pushes.append((placed[-1][0], load, len(self.epochs) - 1))

    def plan_push_at_fall(self, number):
        """A write of DESC_PUSH in its access phase when rst_n falls, held by the master until R + 3.

        It takes effect once, on the edge that ends R + 3, on the descriptor registers as the reset
        left them. The queue therefore holds the descriptor of their reset values from R + 4, ahead
        of every push that software makes after the reset, and a read of the count with its setup
        cycle on R + 4 finds it there, because the fetch unit pops nothing in its quiet time.
        """
        setup = self.epoch_bounds[number - 1][1] - SETUP_BEFORE_FALL
        placed = self.place_writes(setup, [(plan.DESC_PUSH, 1)])
        if placed[0][0] != setup:
            raise Unsupported(f"the write of DESC_PUSH cannot start on cycle {setup}")
        self.completions.append((self.access_end(setup), plan.DESC_PUSH))
        descriptor = plan.RegisterDescriptor(len(self.loads), plan.DESC_RESET)
        self.pushes.append((setup, descriptor, number))
        first = self.epoch_bounds[number][0] + 2
        if self.place_queue_read(first, number) != first:
            raise Unsupported(f"the read of the queue count cannot start on cycle {first}")
        return descriptor

    def place_queue_read(self, earliest, number):
        """A read of DESC_PUSH, whose value the fetch bounds give once the epoch has run."""
        cycle = self.free_setup(earliest, self.taken_cycles())
        self.register_reads.append((cycle, plan.DESC_PUSH, None))
        self.queue_reads.append((cycle, number))
        return cycle

    def queue_counts(self, number, runs):
        """Entries in the descriptor queue on the setup cycle of each read of the epoch.

        A push acts from the cycle after its access phase and a pop from the cycle after its
        pulse. A read is predicted only when both fetch bounds give the same count and no pop of
        either falls near it.
        """
        for cycle, epoch in self.queue_reads:
            if epoch != number:
                continue
            counts = set()
            for run in runs:
                counts.add(sum(push <= cycle for push in run.push_cycles) - sum(pop < cycle for pop in run.pops))
                if any(abs(pop - cycle) <= QUEUE_READ_MARGIN for pop in run.pops):
                    raise Unsupported(f"the read of the queue count on cycle {cycle} is near a pop")
            if len(counts) != 1:
                raise Unsupported(f"the queue count on cycle {cycle} depends on memory latency ({sorted(counts)})")
            index = self.register_reads.index((cycle, plan.DESC_PUSH, None))
            self.register_reads[index] = (cycle, plan.DESC_PUSH, counts.pop())

    def plan_read_after_power_on(self, event):
        """A read of CFG_LAYOUT from the release of the power-on reset, which returns its reset value.

        No register can change before the edge that ends R + 2, so the value on the setup cycle
        and on every cycle up to pready is the reset value.
        """
        setup = plan.RESET_RELEASE + SETUP_AFTER_RELEASE[event["access"]]
        busy = set()
        for cycle, _, _ in self.writes + self.reads + self.register_reads:
            busy |= set(range(cycle, self.access_end(cycle) + 1))
        if busy & set(range(setup, self.access_end(setup) + 1)):
            raise Unsupported(f"the read of CFG_LAYOUT cannot start on cycle {setup}")
        value = plan.register_values(plan.DEFAULT_CFG)[plan.CFG_LAYOUT]
        self.register_reads.append((setup, plan.CFG_LAYOUT, value))
        self.completions.append((self.access_end(setup), plan.CFG_LAYOUT))

    def place_for_arrival(self, index, rule, epoch_start):
        """Strobe cycle that puts the first rotation read of a group at an offset from its store write.

        The load is pushed after the quiet time, so that it is claimed on the cycle after the
        access phase of its push, and its arrivals follow the QR start grid.
        """
        if self.memory_latency is None:
            raise Unsupported("a group arrival rule without a fixed-latency memory")
        load = self.load_of[index]
        if load is None or load.push_rule != "ahead":
            raise Unsupported("a group arrival rule needs the symbol's own descriptor pushed ahead")
        placed = self.place_writes(epoch_start + control.QUIET_CYCLES + 16, load.descriptor_writes())
        load.push_rule = "placed"
        self.pushes.append((placed[-1][0], load, 0))
        load.claim = placed[-1][0] + 2
        if self.memory_latency == "auto":
            for latency in range(*LATENCY_SEARCH):
                if self.qr_first_start(load, latency, epoch_start) is not None:
                    self.memory_latency = latency
                    break
            else:
                raise Unsupported("no memory latency gives a single QR start for the first group")
        start = self.qr_first_start(load, int(self.memory_latency), epoch_start)
        if start is None:
            raise Unsupported(f"the first QR start of load {load.index} depends on delays the "
                              "specification leaves open")
        load.exact_writes = [start + QR_GRID * group + QR_STORE_WRITE for group in range(load.groups)]
        cfg = self.committed_cfg[index]
        group = int(rule["group"])
        first_k = next(k for k in range(cfg["re_count"]) if rotate.group_index(k, cfg["group_size"]) == group)
        read = load.exact_writes[group] - int(rule["offset"])
        return read - 2 - self.input_lead - timing.pace(first_k, cfg["pacing"])

    def qr_first_start(self, load, latency, epoch_start):
        """QR start of group 0, or None when the open delays allow more than one."""
        bursts = burst_walk(load)
        noise_beats = bursts[0][1]
        starts = set()
        for issue in ISSUE_DELAY:
            for offer in range(OFFER_DELAY[0], OFFER_DELAY[1] + 1):
                handshake = load.claim + issue + 1
                last_beat = handshake + latency + noise_beats + 3
                taken = last_beat + offer
                earliest = taken + QR_START_LEAD
                starts.add(earliest + (epoch_start - earliest) % QR_GRID)
        return starts.pop() if len(starts) == 1 else None

    def plan_access_after_reset(self, reset, first):
        """A beat, a strobe and the sink's ready on the first cycle with rst_n high again."""
        release = self.epoch_bounds[1][0] - 2
        reset_cycle = self.epoch_bounds[0][1]
        stale = self.definition["symbols"][reset["symbol"]]
        sample = [{"i": 0x0123 * (port + 1), "q": -0x0321 * (port + 1)} for port in range(8)]
        self.beats.append({"cycle": release, "symbol": stale["symbol"], "k": int(reset["k"]),
                           "sample": sample, "indices": None, "spec_index": first})
        spec = self.definition["symbols"][first]
        self.extra_strobes.append((release, spec["slot"], spec["symbol"]))
        self.extra_levels += [(reset_cycle, 0), (release, 1)]

    def plan_beats(self, index, spec):
        cfg = self.committed_cfg[index]
        samples = spec.get("samples", {})
        load = self.load_of[index]
        if load is None:
            previous = [other for other in self.load_of[:index] if other is not None]
            load = previous[-1] if previous else None
        if load is None:
            return
        strobe = self.strobe_cycles[index]
        count = int(samples.get("count", cfg["re_count"]))
        omit = set(samples.get("omit", []))
        for first, length in samples.get("skip", []):
            omit |= set(range(first, first + length))
        on_deadline = set(samples.get("on_deadline", []))
        late = set(samples.get("one_cycle_late", []))
        run = samples.get("late_run")
        if run:
            late |= set(range(run[0], run[0] + run[1]))
        fast = samples.get("timing", "paced") == "fast"
        start = strobe + int(samples.get("start", CHECK_CYCLES + 1))
        stride = int(samples.get("stride", 1))
        placed = {int(k): int(offset) for k, offset in samples.get("at", [])}
        generated = [plan.symbol_samples(self.rng, load, cfg, samples, k) for k in range(count)]
        stream = [(k, "paced") for k in range(count) if k not in omit and not k % stride]
        if "errors" in samples:
            stream = error_mix(stream, samples["errors"], cfg["re_count"])
        previous_cycle = None
        echoes = []

        def emit(k, cycle, symbol_index):
            nonlocal previous_cycle
            if previous_cycle is not None and not fast:
                cycle = max(cycle, previous_cycle + 1)
            previous_cycle = cycle
            indices, sample = generated[k % count]
            self.beats.append({"cycle": cycle, "symbol": symbol_index, "k": k, "sample": sample,
                               "indices": indices, "spec_index": index})

        for k, mode in stream:
            rotation = strobe + self.input_lead + timing.pace(k, cfg["pacing"])
            if isinstance(mode, str) and mode.startswith("echo") and not fast:
                echoes.append((rotation + int(mode[4:]), k))
                continue
            if k in placed:
                cycle = strobe + placed[k]
            elif fast:
                cycle = start
            elif mode in ("copy", "stray"):
                cycle = previous_cycle + 1
            elif k in on_deadline or mode == "on_deadline":
                cycle = rotation - X_ING
            elif k in late:
                cycle = rotation - X_ING + 1
            elif isinstance(mode, int):
                cycle = rotation - X_ING + 1 + mode
            else:
                # A short input lead would put the first beats ahead of the decision, which drops them
                cycle = max(rotation - plan.SAMPLE_LEAD, strobe + CHECK_CYCLES + 1)
            for target, echo_k in sorted(echoes):
                if target < cycle:
                    emit(echo_k, target, spec["symbol"])
                    echoes.remove((target, echo_k))
            emit(k, cycle, STRAY_SYMBOL if mode == "stray" else spec["symbol"])
        for target, echo_k in sorted(echoes):
            emit(echo_k, target, spec["symbol"])

    # SIMULATION

    def new_symbol(self, index, spec, tag, cycle, cfg, input_lead):
        return SymbolState(index, spec, tag, cycle, cfg, input_lead)

    def control_run(self, fetch_time, number, quiet):
        members = set(self.epochs[number])
        epoch_start, epoch_end = self.epoch_bounds[number]
        end = epoch_end if epoch_end is not None else max(self.strobe_cycles) + 40000
        writes = [write for write in self.writes if epoch_start - 2 <= self.access_end(write[0]) < end]
        strobes = [(cycle, index) for index, cycle in enumerate(self.strobe_cycles) if index in members]
        strobes += [(cycle, None) for cycle, _, _ in self.extra_strobes if epoch_start - 2 <= cycle < end]
        pushes = [(cycle, load) for cycle, load, epoch in self.pushes if epoch == number]
        return control.Control(self, fetch_time, epoch_start, writes, strobes, pushes, [], quiet).run(end)

    def run(self):
        self.build()
        self.expected = []
        for number in range(len(self.epochs)):
            self.run_epoch(number)

        # Counter reads on the cycle of a pulse, which they must not see, and on the cycle after
        names = {address: name for name, address in plan.COUNTERS.items()}
        for cycle, address, _ in self.reads:
            pulses = {pulse for pulse, name in self.ingest_unit.pulses if name == names[address]}
            if cycle in pulses:
                self.count("counter_read_on_pulse")
            if cycle - 1 in pulses:
                self.count("counter_read_after_pulse")
        return self

    def run_epoch(self, number):
        # Responses to reads issued before a reset keep the bus busy for a while after it
        quiet_slow = control.QUIET_CYCLES + (0 if number == 0 else 2 * 256 + 256)
        slow = self.control_run(fetch_slow, number, quiet_slow)
        fast = self.control_run(fetch_fast, number, control.QUIET_CYCLES)
        if slow.binds != fast.binds or slow.counters != fast.counters:
            raise Unsupported("channel binding depends on memory latency "
                              f"(slow {slow.binds} {slow.counters}, fast {fast.binds} {fast.counters})")
        if self.definition.get("queue_pops"):
            self.pop_levels += queue_pop_levels(slow.pops, fast.pops)
        self.epoch_start, self.epoch_end = self.epoch_bounds[number]
        self.epoch_beats = [beat for beat in self.beats if beat["spec_index"] in self.epochs[number]]
        self.control = slow
        self.fast_control = fast
        self.epoch_controls.append((slow, fast))
        self.queue_counts(number, (slow, fast))
        self.fetch_end = max([self.fetch_end] + [held.pop + fetch_slow(held.load.groups) for held in slow.loads_held])
        self.symbols = slow.symbols
        self.all_symbols += slow.symbols
        self.counters = {name: 0 for name in plan.COUNTERS}
        for name, value in slow.counters.items():
            self.counters[name] += value
        self.counters["AXI_ERRORS"] += self.axi_errors()

        if self.epoch_end is not None:
            self.reset_state["fetching"] = any(
                held.pop <= self.epoch_end and self.epoch_end + 300 <= held.pop + fetch_fast(held.load.groups)
                for held in fast.loads_held)
        self.run_ingest()
        jobs, erasures = self.rotate_all()
        rob = self.dispatch(jobs, erasures)
        self.egress(rob)
        self.count_buffer_cases()

    def read_bursts(self):
        """The bursts of each epoch in issue order, when the order does not depend on memory latency.

        Loads are fetched one at a time in claim order, and each load whole, unless it is discarded.
        An epoch that a reset ends issues only a prefix of its list, and the bounds may claim a
        different number of loads before the reset as long as one order extends the other.
        """
        epochs = []
        for number, (slow_run, fast_run) in enumerate(self.epoch_controls):
            cut = self.epoch_bounds[number][1] is not None
            slow_loads, fast_loads = slow_run.loads_held, fast_run.loads_held
            if cut:
                longer, shorter = sorted((slow_loads, fast_loads), key=len, reverse=True)
            else:
                longer, shorter = slow_loads, fast_loads
            order = [held.load.index for held in longer]
            if (order[:len(shorter)] if cut else order) != [held.load.index for held in shorter]:
                raise Unsupported("the claim order of the loads depends on memory latency")
            bursts = []
            # A load of no groups has no burst for its discard to stop
            for held in slow_loads + fast_loads:
                if held.discarded is not None and held.load.groups:
                    raise Unsupported(f"load {held.load.index} is discarded, so its fetch may stop early")
            for held in longer:
                bursts += [(address, beats - 1) for address, beats, _, _ in burst_walk(held.load)]
            epochs.append(bursts)
        return epochs

    def axi_errors(self):
        """Error bursts counted by the fetch unit.

        A discarded load counts only the bursts whose last beat arrived before the discard. A burst
        is placed between the fetch bounds: its beats arrive by the slow bound of its last group, and
        no earlier than the fast bound of its first group less what the beat buffer and the QR input
        can hold ahead.
        """
        total = 0
        for slow, fast in zip(self.control.loads_held, self.fast_control.loads_held):
            load = slow.load
            ranges = load.error_ranges()
            if not ranges:
                continue
            if fast.load is not load or fast.discarded != slow.discarded:
                raise Unsupported(f"the discard of load {load.index} depends on memory latency")
            for first, beats, first_group, last_group in burst_walk(load):
                last = first + 32 * beats - 1
                if not any(low <= last and first <= high for low, high in ranges):
                    continue
                if slow.discarded is None:
                    total += 1
                    continue
                latest = slow.pop + FETCH_FIRST_GROUP + FETCH_PER_GROUP_SLOW * (last_group + 1)
                earliest = fast.pop + FETCH_PER_GROUP_FAST * max(0, first_group - FETCH_AHEAD_GROUPS)
                if latest < slow.discarded:
                    total += 1
                elif earliest < slow.discarded:
                    raise Unsupported(f"an error burst of load {load.index} may or may not end before "
                                      f"its discard on cycle {slow.discarded}")
        return total

    def run_ingest(self):
        beats = sorted(self.epoch_beats, key=lambda item: item["cycle"])
        unit = ingest.Ingest(self.symbols, self.control.aborts, self.control.flushes, self.epoch_start,
                             self.control.refused_owner).run(beats)
        for name, value in unit.counters.items():
            self.counters[name] += value
        for name, value in unit.cases.items():
            self.count(name, value)
        self.ingest_unit = unit
        self.written = unit.written

    def group_word(self, load, group, bank):
        key = (load.index, group)
        if key not in self.group_cache:
            word = qr.sorted_qr(load.qr_item(group, bank))
            word.update(bank=0, group=0, error=0)
            self.group_cache[key] = word
        return self.group_cache[key]

    def group_valid(self, symbol, group, cycle):
        if symbol.channel_miss or symbol.load is None:
            return False
        load = symbol.load
        if load.group_error(group) or group >= MAX_GROUPS:
            return False
        if getattr(load, "exact_writes", None) is not None:
            return self.exact_group_valid(symbol, group, cycle)
        pops = {control_run: [pop for pop, bank in getattr(load, "pops", []) if bank == symbol.bank]
                for control_run in ("slow",)}
        slow_pop = symbol.bound.pop if symbol.bound is not None else None
        fast_symbol = self.fast_control.symbols[self.symbols.index(symbol)]
        fast_pop = fast_symbol.bound.pop if fast_symbol.bound is not None else None
        if slow_pop is None or fast_pop is None:
            raise Unsupported(f"symbol {symbol.index} bound without a fetched load")
        latest = slow_pop + FETCH_FIRST_GROUP + FETCH_PER_GROUP_SLOW * (group + 1) + QR_LATENCY
        earliest = fast_pop + FETCH_PER_GROUP_FAST * group + QR_LATENCY
        if latest <= cycle - 1:
            return True
        if earliest > cycle - 1:
            return False
        raise Unsupported(f"group {group} of symbol {symbol.index} may or may not be on chip at cycle {cycle}")

    def exact_group_valid(self, symbol, group, cycle):
        """The store write waits a cycle for a read of its bank, and a read sees writes before it."""
        load = symbol.load
        pops = [held.pop for held in self.control.loads_held if held.load is load]
        if pops != [load.claim] or symbol.bound is None or symbol.bound.pop != load.claim:
            raise Unsupported(f"load {load.index} is not claimed on cycle {load.claim} alone")
        write = load.exact_writes[group]
        if write in self.store_reads[symbol.bank]:
            write += 1
        self.arrival_offsets.setdefault(group, load.exact_writes[group] - cycle)
        return write <= cycle - 1

    def rotate_all(self):
        jobs = []
        erasures = []
        self.truth = {}
        register_set = {"key": None, "loaded": False}
        for symbol in self.symbols:
            if symbol.ignored:
                continue
            cfg = symbol.cfg
            exact = getattr(symbol.load, "exact_writes", None) is not None and not symbol.channel_miss
            for k in range(cfg["re_count"]):
                slot = symbol.rotation_slot(k)
                if k >= symbol.live_limit(slot):
                    continue
                group = rotate.group_index(k, cfg["group_size"])
                if exact:
                    # Group register set of the rotation unit, read again until a read finds the group
                    key = (symbol.tag, symbol.bank, group)
                    if key != register_set["key"] or not register_set["loaded"] or k == 0:
                        self.store_reads[symbol.bank].add(slot + 2)
                        register_set.update(key=key, loaded=self.group_valid(symbol, group, slot + 2))
                    channel_valid = register_set["loaded"]
                if k >= symbol.live_limit(slot + 8):
                    continue
                present = slot + 9
                record = {"seq": symbol.seq(k), "tag": symbol.tag, "k": k}
                beat = self.ingest_unit.read(symbol, k)
                if beat is None:
                    erasures.append((present, dict(record, reason=0), symbol))
                    continue
                if not (channel_valid if exact else self.group_valid(symbol, group, slot + 2)):
                    erasures.append((present, dict(record, reason=1), symbol))
                    self.counters["LATE_CHANNEL"] += 1
                    continue
                word = self.group_word(symbol.load, group, symbol.bank)
                deadline = rotate.job_deadline(slot - self.epoch_start, cfg["latency"], symbol.input_lead)
                job = rotate.form_job(word, beat["sample"], cfg, symbol.load.regularize,
                                      symbol.seq(k), symbol.tag, k, deadline)
                self.truth[(symbol.index, k)] = beat["indices"]
                jobs.append((present, job, symbol))
        return jobs, erasures

    # SEARCH ARRAY, DISPATCHER, COLLECTOR AND LLR UNIT

    def entry_at(self, tag, cycle):
        chosen = None
        for symbol in self.symbols:
            if symbol.tag == tag and symbol.valid(cycle):
                chosen = symbol
        return chosen

    def dispatch(self, jobs, erasures):
        rob = {}
        self.rob_writes = []
        for present, record, symbol in erasures:
            rob[(symbol.index, record["k"])] = (present, record["seq"], None)
            self.rob_writes.append((present, symbol.rob_key(record["k"]), "rotation_erasure", symbol, record["k"]))

        contexts = self.num_pe * 4
        compare_window = self.definition.get("compare_window")
        if compare_window is not None:
            compare_window = int(compare_window)
        dispatcher = schedule.Dispatcher(self.num_pe, compare_window=compare_window)
        for name in plan.ZERO_COUNTS:
            self.count(name, 0)
        clears_seen = 0
        since_abort = None
        collector = collect.Collector(self.num_pe)
        free_from = [0] * contexts
        finish_at = [0] * contexts
        aborts = {cycle + 1 for cycle in self.control.aborts}
        flushes = {}
        cut_points = {}
        for cycle, older, first in self.control.flushes:
            flushes.setdefault(cycle, []).append((older.tag, first))
            cut_points.setdefault(cycle, []).append((older.seq_base + first) & 0xFFFF)

        arrivals = {}
        for present, job, symbol in jobs:
            arrivals.setdefault(present, []).append(job)
        if not arrivals:
            return rob
        start = min(arrivals)
        end = max(arrivals) + 4 * 512 + 200
        offset = self.epoch_start
        empty_entry = {"valid": 0, "seq_base": 0, "live_limit": 0}
        self.results = {}

        for t in range(start, end):
            abort = t in aborts
            cut = flushes.get(t, [])

            # Collection and the LLR unit
            result, loaded, killed = collector.step(t, abort=abort, flushes=cut)
            for context in loaded + killed:
                free_from[context] = t + 1
            if result is not None:
                symbol = self.entry_at(result["tag"], t)
                word = llr.llr_word(result, symbol.cfg)
                rob[(symbol.index, result["k"])] = (t + LLR_LATENCY, result["seq"], word)
                self.rob_writes.append((t + LLR_LATENCY, symbol.rob_key(result["k"]), "word", symbol, result["k"]))
                self.word_arrivals.append((t + LLR_LATENCY, result["seq"] & 1))
                self.counters["NODES"] += result["nodes"]
                dispatcher.take_result(t - offset, result["seq"], result["nodes"])
                self.results[(symbol.index, result["k"])] = result
                self.collection_delays.append(t - result["finished"])

            for job in arrivals.get(t, []):
                dispatcher.present(t - offset, job)
            for point in cut_points.get(t, []):
                dispatcher.cut(t - offset, point)

            if t == self.epoch_end:
                self.reset_state["searches"] = sum(
                    1 for context in range(contexts)
                    if free_from[context] is None and finish_at[context] > t)

            def cfg_of(tag):
                symbol = self.entry_at(tag, t - 1)
                return symbol.cfg if symbol is not None else plan.DEFAULT_CFG

            def entry_before(tag):
                symbol = self.entry_at(tag, t - 1)
                if symbol is None:
                    return empty_entry
                return {"valid": 1, "seq_base": symbol.seq_base, "live_limit": symbol.live_limit(t - 1)}

            def free_before(context):
                return free_from[context] is not None and free_from[context] <= t - 1

            event = dispatcher.cycle(t - offset, cfg_of, entry_before, free_before, abort)
            clears = dispatcher.pool.clears
            if len(clears) > clears_seen:
                clears_seen = len(clears)
                since_abort = 0 if clears[-1][1] == "abort" else None
            near_abort_clear = since_abort is not None and since_abort < clears[-1][4]
            if event and event[0] == "dispatch":
                _, job, context, budget = event
                cfg = cfg_of(job["tag"])
                start_record = {"job": job, "budget": budget, "search_mode": cfg["search_mode"],
                                "kbest_k": cfg["kbest_k"]}
                result, cycles, _ = search.run_search(start_record)
                grant = dispatcher.grants[-1]
                if budget > cfg["allowance"]:
                    self.count("budget_from_pool")
                if result["nodes"] > cfg["allowance"]:
                    self.count("nodes_from_pool")
                if result["nodes"] == budget:
                    self.count("budget_used_up")
                    # A hard RE with no share after savings of earlier REs have left the window
                    if cfg["carry_over"] and grant["share"] == 0 and grant["slid_savings"] > 0:
                        self.count("share_expired")

                    # A hard RE that the compared window would have given more nodes
                    if grant.get("compared_budget", 0) > budget:
                        self.count("used_up_below_compared")

                # One of the first N_w REs after an abort cleared a window with a share in it
                if near_abort_clear and cfg["carry_over"] and clears[-1][2] >> cfg["share_shift"] > 0:
                    if since_abort == 0:
                        self.count("first_after_abort_clear")
                    if grant["share"] == 0 and result["nodes"] == budget:
                        self.count("used_up_after_abort_clear")
                if "compared_budget" in grant and grant["compared_budget"] != budget:
                    self.count("budget_differs_compared")
                if collector.dropped(job):
                    free_from[context] = t + 1
                else:
                    free_from[context] = None
                    finish_at[context] = t + cycles
                    collector.start(context, t + cycles, dict(result, finished=t + cycles))
            elif event and event[0] == "erase":
                job = event[1]
                symbol = self.entry_at(job["tag"], t - 1)
                rob[(symbol.index, job["k"])] = (t, job["seq"], None)
                self.rob_writes.append((t, symbol.rob_key(job["k"]), "search_erasure", symbol, job["k"]))
                self.counters["DEADLINE_MISS"] += 1
                self.deadline_misses.append((t, symbol.index, job["k"], symbol.rotation_slot(job["k"]) + AFTER_ROTATION,
                                             symbol.output_slot(job["k"]) - BEFORE_OUTPUT))
            if event and event[0] != "drop" and since_abort is not None:
                since_abort += 1
        for name, value in dispatcher.pool.counts.items():
            self.count(name, value)
        if dispatcher.compared is not None:
            for name, value in dispatcher.compared.counts.items():
                self.count(f"compared_{name}", value)
        return rob

    # EGRESS

    def rob_entry_state(self, index, pulse, read_cycles, abort_cycles):
        """Current write of a reorder-buffer entry as a read on pulse sees it, and whether its
        source writes the entry on that cycle. Writes of a tag that is not valid are left out of
        rob_entry_writes."""
        writes = self.rob_entry_writes.get(index, [])
        before = [item for item in writes if item[0] < pulse]
        if not before:
            return None, False
        cycle = before[-1][0]
        priority = {"word": 0, "search_erasure": 1, "rotation_erasure": 2}
        writer = min((item for item in before if item[0] == cycle), key=lambda item: priority[item[2]])
        if any(cycle <= read < pulse for read in read_cycles):
            return None, False
        if any(cycle <= abort < pulse for abort in abort_cycles):
            return None, False
        # A tag that is not valid on any cycle after the write retires the entry
        if pulse - 1 > cycle and not writer[3].valid(pulse - 1):
            return None, False
        clash = any(item[0] == pulse and item[2] == writer[2] for item in writes)
        return writer, clash

    def egress(self, rob):
        offers = []
        self.rob_reads = set()

        # Reads in slot order, then the entry state of each read as the results section defines it
        reads = []
        for symbol in self.symbols:
            if symbol.ignored:
                continue
            for k in range(symbol.cfg["re_count"]):
                pulse = symbol.output_slot(k) - EGRESS_LEAD
                if k < symbol.live_limit(pulse) and symbol.valid(pulse):
                    reads.append((pulse, symbol, k))
        reads.sort(key=lambda item: item[0])
        self.rob_entry_writes = {}
        for item in sorted(self.rob_writes, key=lambda item: item[0]):
            if self.entry_at(item[3].tag, item[0]) is item[3]:
                self.rob_entry_writes.setdefault(item[1] % ROB_DEPTH, []).append(item)
        read_cycles = {}
        for pulse, symbol, k in reads:
            read_cycles.setdefault(symbol.rob_key(k) % ROB_DEPTH, []).append(pulse)
        abort_cycles = sorted(cycle + 1 for cycle in self.control.aborts)

        for pulse, symbol, k in reads:
            cfg = symbol.cfg
            limit = symbol.live_limit(pulse)
            index = symbol.rob_key(k) % ROB_DEPTH
            writer, clash = self.rob_entry_state(index, pulse, read_cycles[index], abort_cycles)
            hit = (writer is not None and writer[3].tag == symbol.tag
                   and writer[3].seq(writer[4]) == symbol.seq(k) and not clash)
            if not hit:
                raise Unsupported(f"reorder-buffer miss for symbol {symbol.index} k {k}")
            if (writer[3].index, writer[4]) != (symbol.index, k):
                raise Unsupported(f"reorder-buffer entry {index} written by symbol "
                                  f"{writer[3].index} k {writer[4]} on cycle {writer[0]} "
                                  f"hits for symbol {symbol.index} k {k}")
            entry = rob[(symbol.index, k)]
            self.rob_reads.add((symbol.index, k))
            word = entry[2]
            if word is None:
                data, keep, erasure = 0, llr.erasure_keep(cfg["layers"], cfg["mods"]), 1
            else:
                data, keep, erasure = word["data"], word["keep"], word["erasure"]
            tuser = erasure << 16 | symbol.symbol << 12 | k
            last = int(k + 1 == limit)
            offers.append((symbol.output_slot(k), tuser, last, keep, data, erasure))
        offers.sort()

        # Egress FIFO against the sink's ready levels
        levels = self.sink_levels()
        held = []
        admitted = []
        taken_last = None
        words = 0
        for slot, tuser, last, keep, data, erasure in offers:
            offer_cycle = slot - 1
            held = [taken for taken in held if taken > offer_cycle - 1]
            if len(held) >= FIFO_DEPTH:
                self.counters["EGRESS_DROPS"] += 1
                continue
            if erasure:
                self.counters["ERASURES"] += 1
            present = slot if taken_last is None else max(slot, taken_last + 1)
            taken = next_ready(levels, present)
            held.append(taken)
            admitted.append((offer_cycle, taken))
            if self.epoch_end is not None and taken >= self.epoch_end:
                # The word at the head of the FIFO is valid at the port until the reset
                if present < self.epoch_end and (taken_last is None or taken_last < self.epoch_end):
                    self.expected.append((slot, tuser, last, keep, data, present, "lost"))
                    # A symbol cut by the reset has words taken before the waiting one, none with tlast
                    before = [item for item in self.expected[:-1] if item[6] == "llr" and item[0] >= self.epoch_start]
                    self.reset_state["llr_cut"] = bool(before) and not before[-1][2] and (
                        (before[-1][1] >> 12) & 0xF == (tuser >> 12) & 0xF)
                taken_last = taken
                continue
            taken_last = taken
            self.expected.append((slot, tuser, last, keep, data, taken, "llr"))
            words += 1
        self.counters["RES_OUT"] += words
        if self.epoch_end is not None:
            self.reset_state["fifo"] = sum(1 for offer, taken in admitted if offer < self.epoch_end <= taken)

    # CASES OF THE RE BUFFER AND THE REORDER BUFFER

    def count(self, name, value=1):
        self.model_counts[name] = self.model_counts.get(name, 0) + value

    def count_max(self, name, value):
        self.model_counts[name] = max(self.model_counts.get(name, 0), value)

    def count_buffer_cases(self):
        """Entry histories that break schemes which keep entry records apart from the entries."""
        # Symbols per tag, in strobe order
        ordinal = {}
        uses = {}
        for symbol in self.symbols:
            ordinal[symbol.index] = uses.get(symbol.tag, 0)
            uses[symbol.tag] = ordinal[symbol.index] + 1
        self.count_max("symbols_on_one_tag", max(uses.values(), default=0))

        # RE buffer: a rotation read that must miss, against the last RE written into its entry
        writes = {}
        for (index, k), (write, _) in self.written.items():
            writes.setdefault(k % RE_BUFFER, []).append((write, index, k))
        for entry in writes.values():
            entry.sort()
        by_index = {symbol.index: symbol for symbol in self.symbols}
        for symbol in self.symbols:
            if symbol.ignored:
                continue
            for k in range(symbol.cfg["re_count"]):
                slot = symbol.rotation_slot(k)
                if k >= symbol.live_limit(slot):
                    continue
                written = self.written.get((symbol.index, k))
                if written is not None and written[0] <= slot:
                    continue
                before = [item for item in writes.get(k % RE_BUFFER, []) if item[0] <= slot]
                if not before:
                    continue
                _, index, old_k = before[-1]
                old = by_index[index]
                if old.tag == symbol.tag and index != symbol.index:
                    self.count("miss_over_same_tag")
                    self.count_max("miss_over_same_tag_symbols_apart", ordinal[symbol.index] - ordinal[index])
                    if old_k >= old.final_limit():
                        self.count("miss_over_flushed_same_tag")
                if old.index == symbol.index:
                    self.count("miss_over_own_symbol")

        # Reorder buffer: an erasure and an LLR word for one bank on one cycle or on neighbouring
        # cycles, by the source of the erasure
        by_cycle = {}
        for cycle, key, kind, _, _ in self.rob_writes:
            by_cycle.setdefault(cycle, []).append((key % 2, kind))
        for cycle, items in by_cycle.items():
            for later_cycle, name in ((cycle, "same_cycle"), (cycle + 1, "next_cycle")):
                for bank, kind in items:
                    for other_bank, other_kind in by_cycle.get(later_cycle, []):
                        if bank != other_bank or (kind == "word") == (other_kind == "word"):
                            continue
                        if name == "same_cycle":
                            if kind == "word":
                                self.count(f"word_and_{other_kind}_same_cycle")
                        else:
                            self.count(f"{kind}_then_{other_kind}_next_cycle")

        # Reorder buffer: writes never read, and a read entry whose previous write is one of them
        cut = {}
        for key_cycle, key, kind, symbol, k in self.rob_writes:
            if (symbol.index, k) not in self.rob_reads:
                self.count(f"stale_{kind}")
                if k >= symbol.live_limit(key_cycle):
                    self.count(f"stale_{kind}_after_cut")
        for items in self.rob_entry_writes.values():
            for previous, current in zip(items, items[1:]):
                if (current[3].index, current[4]) not in self.rob_reads or (previous[3].index, previous[4]) in self.rob_reads:
                    continue
                if (current[1] - previous[1]) % 65536 == 0:
                    self.count(f"{current[2]}_over_stale_{previous[2]}_same_seq")
                else:
                    self.count(f"{current[2]}_over_stale_{previous[2]}")
        # Reorder buffer: a read entry whose last write of the other kind is a record never read
        # with the same 16-bit seq, whatever was written in between
        for items in self.rob_entry_writes.values():
            last = {}
            for cycle, key, kind, symbol, k in items:
                family = "word" if kind == "word" else "erasure"
                other = last.get("erasure" if family == "word" else "word")
                read = (symbol.index, k)
                if (read in self.rob_reads and other is not None and other[1] != read and other[1] not in self.rob_reads
                        and (key - other[0]) % 65536 == 0):
                    name = f"{family}_over_older_stale_{'erasure' if family == 'word' else 'word'}_same_seq"
                    self.count(name)
                    if key != other[0]:
                        self.count(name + "_wrapped")
                last[family] = (key, read)
        self.count_max("seq_wraps", max((key for _, key, _, _, _ in self.rob_writes), default=0) // 65536)

    def output_slot(self, index, k):
        for symbol in self.all_symbols:
            if symbol.index == index:
                return symbol.output_slot(k)
        cfg = self.committed_cfg[index]
        return self.strobe_cycles[index] + cfg["latency"] + timing.pace(k, cfg["pacing"])

    def sink_levels(self):
        levels = list(self.extra_levels)
        for item in self.definition.get("sink_ready", []):
            levels.append((self.output_slot(item["symbol"], int(item["k"])), int(item["level"])))
        return sorted(levels)

    def parity_burst(self):
        """Longest run of LLR words of one seq parity reaching the egress at most two cycles apart."""
        longest = run = 0
        previous = None
        for cycle, parity in sorted(self.word_arrivals):
            if previous is not None and parity == previous[1] and cycle - previous[0] <= 2:
                run += 1
            else:
                run = 1
            longest = max(longest, run)
            previous = (cycle, parity)
        return longest

    def irq_raw(self):
        """IRQ_RAW at the end of the run, from the events of the last epoch."""
        # Ingest drops move their counters only and set no bit
        counters = self.counters
        events = [counters["CFG_ERRORS"], counters["REFUSED"], counters["DESC_MISS"], counters["DESC_DISCARDS"],
                  0, self.control.lead_writes, len(self.control.aborts), 0, counters["AXI_ERRORS"],
                  counters["EGRESS_DROPS"], counters["FLUSHES"], counters["ERASURES"], counters["DEADLINE_MISS"]]
        return sum(1 << bit for bit, count in enumerate(events) if count)

    # FILES

    def write_case(self, out):
        out = Path(out)
        out.mkdir(parents=True, exist_ok=True)
        last_output = max((item[5] for item in self.expected), default=max(self.strobe_cycles) + 2000)
        # The closing reads wait for the last beat as well, whose drop can pulse a counter after the last word
        last_beat = max((max(beat["taken"], beat.get("write") or 0) for beat in self.beats), default=0)
        reads_start = max(last_output, self.fetch_end, last_beat) + 40
        stimulus = [f"# written by dv/model/asd_model.py for {self.definition.get('description', '')}".rstrip()]
        records = []
        for cycle, level in self.resets:
            records.append((cycle, 0, f"rst {cycle} {level}"))
        for cycle, address, data in sorted(self.writes + self.abandoned):
            records.append((cycle, 1, f"wr {cycle} {address:x} {data:x} 0"))
        if self.abandoned:
            records.append((self.abandoned[0][0], 1, f"abandon {self.abandoned[0][0]} {len(self.abandoned)}"))
        for index, cycle in enumerate(self.strobe_cycles):
            spec = self.definition["symbols"][index]
            records.append((cycle, 2, f"strobe {cycle} {spec['slot']} {spec['symbol']}"))
        for cycle, slot, symbol in self.extra_strobes:
            records.append((cycle, 2, f"strobe {cycle} {slot} {symbol}"))
        for beat in sorted(self.beats, key=lambda item: item["cycle"]):
            tuser = beat["symbol"] << 12 | beat["k"]
            records.append((beat["cycle"], 3, f"re {beat['cycle']} {tuser:x} {plan.pack_sample(beat['sample']):x}"))
            records.append((beat["taken"], 3, f"take {beat['taken']} {tuser:x}"))
        for cycle, level in self.sink_levels():
            records.append((cycle, 4, f"ready {cycle} {level}"))
        names = {address: name for name, address in plan.COUNTERS.items()}
        for cycle, address, _ in self.reads:
            value = self.ingest_unit.counter_value(names[address], cycle)
            records.append((cycle, 1, f"rd {cycle} {address:x} {value:x} ffffffff 0"))
        for cycle, address, value in self.register_reads:
            records.append((cycle, 1, f"rd {cycle} {address:x} {value:x} ffffffff 0"))
        for cycle, address in sorted(self.completions):
            records.append((cycle, 1, f"pready {cycle} {address:x}"))
        for cycle, level in sorted(self.pop_levels):
            records.append((cycle, 1, f"pop {cycle} {level}"))
        cycle = reads_start
        for name, address in plan.COUNTERS.items():
            records.append((cycle, 5, f"rd {cycle} {address:x} {self.counters[name]:x} ffffffff 0"))
            cycle += 2
        raw = self.irq_raw()
        interrupts = [(IRQ_RAW, raw), (IRQ_STATUS, 0)]
        enabled = IRQ_ENABLE_ALL if self.abandoned else self.irq_enable
        if enabled is not None:
            interrupts = [(IRQ_ENABLE, enabled), (IRQ_RAW, raw), (IRQ_STATUS, raw & enabled)]
        for address, value in interrupts:
            records.append((cycle, 5, f"rd {cycle} {address:x} {value:x} ffffffff 0"))
            cycle += 2
        # An unmapped address answers with pslverr and a read of 0
        if "unmapped_read" in self.definition:
            address = int(str(self.definition["unmapped_read"]), 0)
            # The counters end the register map
            if address <= max(plan.COUNTERS.values()) or address >= 1 << APB_ADDRESS_BITS:
                raise Unsupported(f"address {address:#x} is not an unmapped register address")
            records.append((cycle, 5, f"rd {cycle} {address:x} 0 ffffffff 1"))
            cycle += 2
        end = cycle + 20
        records.append((end, 6, f"end {end}"))
        records.sort(key=lambda item: (item[1], item[0]))
        (out / "stimulus.txt").write_text("\n".join(stimulus + [text for _, _, text in records]) + "\n")

        memory = ["# written by dv/model/asd_model.py"]
        if self.memory_latency is not None:
            memory += [f"lat {self.memory_latency} {self.memory_latency}", "gap 0"]
        reset = next((event for event in self.definition.get("events", []) if event["action"] == "reset"), None)
        fall = self.epoch_bounds[0][1] if reset is not None else None
        if reset is not None and "hold_arready" in reset:
            before, after = (int(value) for value in reset["hold_arready"])
            memory.append(f"hold {fall - before} {fall + after}")
        if self.definition.get("read_bursts"):
            for number, bursts in enumerate(self.read_bursts()):
                if number > 0:
                    memory.append(f"cut {self.epoch_bounds[number - 1][1]}")
                memory += [f"ar {address:x} {length}" for address, length in bursts]
        elif reset is not None and "hold_arready" in reset:
            memory.append(f"cut {fall}")
        owner = {}
        for load in self.loads:
            for address, data in sorted(load.memory_beats().items()):
                if owner.setdefault(address, load.index) != load.index:
                    raise Unsupported(f"loads {owner[address]} and {load.index} share the beat at {address:#x}")
                memory.append(f"m {address:x} {data:x}")
            for first, last in load.error_ranges():
                memory.append(f"err {first:x} {last:x} 2")
        (out / "memory.txt").write_text("\n".join(memory) + "\n")

        expected = ["# written by dv/model/asd_model.py"]
        for slot, tuser, last, keep, data, _, kind in self.expected:
            expected.append(f"{kind} {slot} {tuser:x} {last} {keep:x} {data:x}")
        (out / "expected.txt").write_text("\n".join(expected) + "\n")

        # Search erasures, one DEADLINE_MISS pulse each on the cycle of the erasure turn. A run
        # with a reset gets no list, because a turn near the fall may or may not come.
        if len(self.epochs) == 1:
            misses = ["# written by dv/model/asd_model.py: cycle, symbol, k, first and last cycle of the range"]
            misses += [f"miss {cycle} {index} {k} {first} {last}"
                       for cycle, index, k, first, last in sorted(self.deadline_misses)]
            (out / "deadline_misses.txt").write_text("\n".join(misses) + "\n")

        summary = {"counters": self.counters, "words": sum(item[6] == "llr" for item in self.expected), "notes": self.notes,
                   "longest_collection": max(self.collection_delays, default=0),
                   "reset_state": self.reset_state,
                   "parity_burst": self.parity_burst(),
                   "model_counts": dict(sorted(self.model_counts.items())),
                   "arrival_offsets": {str(group): offset for group, offset in sorted(self.arrival_offsets.items())}}
        (out / "model_summary.json").write_text(json.dumps(summary, indent=2) + "\n")


def error_mix(stream, errors, re_count):
    """The stream with beats skipped, swapped, late, on their deadline, repeated, stray or past the RE count.

    Rates are in percent per beat. A late beat is offered 0 to 40 cycles after its deadline. The
    second copy of a repeated beat follows the first at once or after up to 60 other beats, or is
    offered on the RE's rotation slot or the cycle after it, so that it is accepted on the cycle
    before the hit read of its RE or on the read itself.
    """
    rng = np.random.default_rng(int(errors["seed"]))
    kinds = ("skip", "reorder", "late", "on_deadline", "duplicate", "stray")
    bounds = np.cumsum([float(errors.get(kind, 0)) / 100 for kind in kinds])
    mixed = []
    copies = []
    position = 0
    while position < len(stream):
        k, mode = stream[position]
        draw = rng.random()
        kind = next((name for name, bound in zip(kinds, bounds) if draw < bound), None)
        step = [(k, mode)]
        if kind == "skip":
            step = []
        elif kind == "reorder" and position + 1 < len(stream):
            step = [stream[position + 1], (k, mode)]
            position += 1
        elif kind == "late":
            step = [(k, int(rng.choice([0, 0, 1, 2, 5, 12, 40])))]
        elif kind == "on_deadline":
            step = [(k, "on_deadline")]
        elif kind == "duplicate":
            draw = rng.random()
            if draw < 0.8:
                delay = 0 if draw < 0.4 else int(rng.integers(1, 61))
                copies.append((len(mixed) + delay, k))
            else:
                step.append((k, f"echo{int(rng.integers(0, 2))}"))
        elif kind == "stray":
            step.append((int(rng.integers(0, re_count)), "stray"))
        for item in step:
            mixed.append(item)
            due = [copy for copy in copies if copy[0] <= len(mixed) - 1]
            copies = [copy for copy in copies if copy[0] > len(mixed) - 1]
            mixed += [(copy_k, "copy") for _, copy_k in due]
        position += 1
    mixed += [(copy_k, "copy") for _, copy_k in copies]
    mixed += [(re_count + extra, "paced") for extra in range(int(errors.get("past_limit", 0)))]
    return mixed


def queue_pop_levels(slow, fast):
    """Levels of the descriptor queue's pop on the cycles both fetch bounds agree on.

    A pop that only one bound places is left unchecked, and so are its neighbours.
    """
    either = set(slow) | set(fast)
    levels = []
    for cycle in sorted(set(slow) & set(fast)):
        levels.append((cycle, 1))
        levels += [(near, 0) for near in (cycle - 1, cycle + 1) if near not in either]
    return sorted(set(levels))


def next_ready(levels, cycle):
    """First cycle at or after cycle on which tready is high."""
    level = 1
    for start, value in levels:
        if start <= cycle:
            level = value
    if level:
        return cycle
    for start, value in levels:
        if start > cycle and value:
            return start
    raise Unsupported("tready never returns high")


def burst_walk(load):
    """The fetch unit's bursts for a load: (first byte address, beats, first group, last group)."""
    groups = load.groups
    h, n = 0, 0
    bursts = []
    while h < groups or n < groups:
        if n <= h and n < groups:
            address = load.noise_base + 32 * (n // 16)
            to_boundary = (4096 - address % 4096) // 32
            beats = min(16, to_boundary, math.ceil((groups - n) / 16))
            end = min(groups, 16 * (n // 16 + beats))
            bursts.append((address, beats, n, end - 1))
            n = end
        else:
            address = load.h_base + 128 * h
            to_boundary = (4096 - address % 4096) // 128
            count = min(4, groups - h, to_boundary, n - h)
            bursts.append((address, 4 * count, h, h + count - 1))
            h += count
    return bursts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    definition = json.loads(Path(args.scenario).read_text())
    try:
        model = TopModel(definition).run()
    except DefinitionError as reason:
        print(f"asd_model: refused definition {args.scenario}:\n{reason}", file=sys.stderr)
        return 2
    except Unsupported as reason:
        print(f"asd_model: cannot predict this scenario: {reason}", file=sys.stderr)
        return 2
    model.write_case(args.out)
    print(f"asd_model: {len(model.expected)} words, counters {model.counters}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
