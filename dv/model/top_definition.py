import top_plan as plan


class DefinitionError(ValueError):
    """The definition holds a key that no reader takes, or misses one that a reader needs."""


class Record:
    def __init__(self, fields, required=(), single=False):
        self.fields = fields
        self.required = set(required)
        self.single = single  # exactly one of the fields, as in a strobe rule

    def check(self, value, where, errors):
        if not isinstance(value, dict):
            errors.append(f"{where}: an object is expected, not {value!r}")
            return
        for key in value:
            if key not in self.fields:
                errors.append(f"{where}: unknown key '{key}' (known: {', '.join(sorted(self.fields))})")
        for key in sorted(self.required - set(value)):
            errors.append(f"{where}: key '{key}' is missing")
        if self.single and len(value) != 1:
            errors.append(f"{where}: exactly one of {', '.join(sorted(self.fields))} is expected")
        for key, item in value.items():
            if self.fields.get(key) is not None:
                self.fields[key].check(item, f"{where}.{key}", errors)


class ListOf:
    def __init__(self, item):
        self.item = item

    def check(self, value, where, errors):
        if not isinstance(value, list):
            errors.append(f"{where}: a list is expected, not {value!r}")
            return
        for index, item in enumerate(value):
            self.item.check(item, f"{where}[{index}]", errors)


class Words:
    def __init__(self, *words):
        self.words = set(words)

    def check(self, value, where, errors):
        if value not in self.words:
            errors.append(f"{where}: '{value}' is not one of {', '.join(sorted(self.words))}")


class Either:
    """A word from a set, or an object of the given record."""

    def __init__(self, words, record):
        self.words = words
        self.record = record

    def check(self, value, where, errors):
        if isinstance(value, dict):
            self.record.check(value, where, errors)
        else:
            self.words.check(value, where, errors)


class Names:
    """An object keyed by names, each with a value the check accepts."""

    def __init__(self, names, least=None):
        self.names = names
        self.least = least

    def check(self, value, where, errors):
        if not isinstance(value, dict):
            errors.append(f"{where}: an object is expected, not {value!r}")
            return
        for name, item in value.items():
            if self.names is not None and name not in self.names:
                errors.append(f"{where}: unknown name '{name}'")
            if self.least is not None and (not isinstance(item, int) or item < self.least):
                errors.append(f"{where}.{name}: {item!r} is not an integer of at least {self.least}")


class Events:
    """Directed events, each with the keys of its action."""

    def __init__(self, actions):
        self.actions = actions

    def check(self, value, where, errors):
        if not isinstance(value, list):
            errors.append(f"{where}: a list is expected, not {value!r}")
            return
        for index, event in enumerate(value):
            place = f"{where}[{index}]"
            if not isinstance(event, dict):
                errors.append(f"{place}: an object is expected, not {event!r}")
                continue
            if event.get("action") not in self.actions:
                errors.append(f"{place}: action '{event.get('action')}' is not one of "
                              f"{', '.join(sorted(self.actions))}")
                known = set().union(*(record.fields for record in self.actions.values()))
                Record({key: None for key in known}).check(event, place, errors)
                continue
            self.actions[event["action"]].check(event, place, errors)


# KEYS READ BY THE MODEL AND THE RUNNER

ERRORS = Record({name: None for name in
                 ("seed", "skip", "reorder", "late", "on_deadline", "duplicate", "stray", "past_limit")},
                required=("seed",))

SAMPLES = Record({
    "timing": Words("paced", "fast"), "start": None, "count": None, "omit": None, "skip": None,
    "on_deadline": None, "one_cycle_late": None, "late_run": None, "stride": None, "at": None,
    "garbage_ports": None, "points": None, "noise": None, "noisy_parity": None, "noisy_from": None,
    "noisy_snr_db": None, "errors": ERRORS,
})

CHANNEL = Record({
    "model": Words("rayleigh", "fixed"), "snr_db": None, "h": None, "sigma2": None, "garbage": None,
    "sequence": Words("easy_then_hard", "hard_block_then_easy", "rank_deficient"), "hard_res": None,
    "inv_noise": None, "regularize": None, "error_groups": None, "error_noise_beats": None, "groups": None,
    "h_offset": None, "noise_offset": None,
})

STROBE = Either(Words("nr"), Record({
    "after": None, "after_reset": None,
    "group_arrival": Record({"group": None, "offset": None}, required=("group", "offset")),
}, single=True))

SYMBOL = Record({
    "slot": None, "symbol": None, "strobe": STROBE, "arm": None,
    "config": Record({name: None for name in plan.DEFAULT_CFG}), "config_after": None,
    "descriptor": Either(Words("ahead", "reuse", "none"),
                         Record({"after_strobe": None}, required=("after_strobe",))),
    "channel": CHANNEL, "samples": SAMPLES,
}, required=("slot", "symbol"))

# Setup cycle of an access made at a release of rst_n, counted from the release. An access made
# at the fall has its setup cycle on the last cycle before rst_n falls and is held through the reset.
SETUP_AFTER_RELEASE = {"held": 0, "last_reset_cycle": 1, "setup": 2}
SETUP_BEFORE_FALL = 1
RELEASE_ACCESS = Words(*SETUP_AFTER_RELEASE)
HELD_ACCESS = Words(*SETUP_AFTER_RELEASE, "fall")

EVENTS = Events({
    "abort": Record({"action": None, "symbol": None, "k": None}, required=("symbol", "k")),
    "reset": Record({"action": None, "symbol": None, "k": None, "cycles": None,
                     "during": ListOf(Words("fetch", "search", "egress_full", "llr_cut")), "apb": Words("abandon"),
                     "hold_arready": None},
                    required=("symbol", "k", "cycles")),
    "push_descriptor_after_reset": Record({"action": None, "symbol": None}, required=("symbol",)),
    "push_descriptor_at_fall": Record({"action": None}),
    "access_after_reset": Record({"action": None}),
    "enable_after_reset": Record({"action": None, "access": HELD_ACCESS}, required=("access",)),
    "read_after_power_on": Record({"action": None, "access": RELEASE_ACCESS}, required=("access",)),
})

# model_counts names the model's cases, which it counts under names made at run time. A name it
# never counts fails the runner's check, so only a count below 1, which could not fail, is refused.
# model_counts_zero takes only the names the model reports at 0 as well.
DEFINITION = Record({
    "description": None, "num_pe": None, "seed": None, "mem_seed": None, "input_lead": None, "irq_enable": None,
    "unmapped_read": None,
    "llr_stall": None, "counter_reads": None, "parity_burst": None, "arrival_offsets": None,
    "tim_now_wrap": None, "compare_window": None, "queue_pops": None, "read_bursts": None,
    "fetch_rate": Record({"from_beat": None, "target": None, "known_from_beat": None, "known_overall": None},
                         required=("from_beat", "target", "known_from_beat", "known_overall")),
    "memory": Record({"latency": None}, required=("latency",)),
    "symbols": ListOf(SYMBOL), "events": EVENTS,
    "sink_ready": ListOf(Record({"symbol": None, "k": None, "level": None}, required=("symbol", "k", "level"))),
    "counters": Names(set(plan.COUNTERS)),
    "model_counts": Names(None, least=1),
    "model_counts_zero": ListOf(Words(*plan.ZERO_COUNTS)),
    "llr_check": Record({"bytes": None, "magnitude": None}, required=("bytes", "magnitude")),
}, required=("symbols",))


def definition_errors(definition):
    errors = []
    DEFINITION.check(definition, "definition", errors)
    return errors


def check_definition(definition):
    errors = definition_errors(definition)
    if errors:
        raise DefinitionError("\n".join(errors))
