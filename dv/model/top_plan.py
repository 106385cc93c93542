import math

import numpy as np

import float_ref
import stimulus

# REGISTERS
CTRL, INPUT_LEAD = 0x004, 0x00C
CFG_LAYOUT, CFG_RE_COUNT, CFG_LATENCY, CFG_PACING = 0x040, 0x044, 0x048, 0x04C
CFG_SEARCH, CFG_BUDGET, CFG_POOL, CFG_LLR, CFG_ARM = 0x050, 0x054, 0x058, 0x05C, 0x060
DESC_ID, DESC_H_BASE, DESC_NOISE_BASE, DESC_SHAPE, DESC_PUSH = 0x0C0, 0x0C4, 0x0C8, 0x0CC, 0x0D0
COUNTERS = {
    "LATE_SAMPLE": 0x100, "LATE_CHANNEL": 0x104, "DESC_MISS": 0x108, "DUPLICATE": 0x10C,
    "SEQUENCE": 0x110, "PAST_LIMIT": 0x114, "DEADLINE_MISS": 0x118, "ERASURES": 0x11C,
    "FLUSHES": 0x120, "EGRESS_DROPS": 0x124, "AXI_ERRORS": 0x128, "SYMBOLS": 0x12C,
    "RES_OUT": 0x130, "NODES": 0x134, "CFG_ERRORS": 0x138, "REFUSED": 0x13C, "DESC_DISCARDS": 0x140,
}

DEFAULT_CFG = {
    "layers": 4, "ports": 8, "mods": [3, 3, 3, 3], "per_slot": 0, "group_size": 2, "re_count": 3276,
    "latency": 1024, "pacing": 0x3A000, "search_mode": 0, "kbest_k": 4, "search_clip": 0x80,
    "allowance": 84, "floor_nodes": 16, "cap_nodes": 256, "window": 255, "share_shift": 3,
    "carry_over": 1, "llr_scale": 0x40, "llr_clip": 127, "bit_order": 0,
}
GROUP_SIZES = (4, 6, 12)

# Budget cases reported even when they never happen, so that a definition can require them to be 0
ZERO_COUNTS = ("budget_from_pool", "nodes_from_pool", "pool_saving_applied")

RESET_RELEASE = 16  # rst_n rises on this cycle
INPUT_LEAD_DEFAULT = 128
SLOT_CYCLES = 166500
LONG_SYMBOL = 12054
H_REGION = 0x1000_0000
NOISE_REGION = 0x4000_0000
LOAD_STRIDE = 0x20000
NOISE_STRIDE = 0x1000
SAMPLE_LEAD = 48  # paced beats arrive this many cycles before the rotation slot
GROUP_COUNT_MAX = 1023  # DESC_SHAPE.group_count is 10 bits


def logic_start(release):
    """First cycle out of reset: rst_n is sampled by a two-flop synchronizer."""
    return release + 2


def nr_offset(symbol):
    return 0 if symbol == 0 else LONG_SYMBOL + ((symbol - 1) * 380175) // 32


def register_values(cfg):
    mods = sum(m << (8 + 2 * layer) for layer, m in enumerate(cfg["mods"]))
    return {
        CFG_LAYOUT: cfg["layers"] | cfg["ports"] << 4 | mods | cfg["per_slot"] << 16 | cfg["group_size"] << 20,
        CFG_RE_COUNT: cfg["re_count"],
        CFG_LATENCY: cfg["latency"],
        CFG_PACING: cfg["pacing"],
        CFG_SEARCH: cfg["search_mode"] | cfg["kbest_k"] << 4 | cfg["search_clip"] << 8,
        CFG_BUDGET: cfg["allowance"] | cfg["floor_nodes"] << 16,
        CFG_POOL: cfg["cap_nodes"] | cfg["window"] << 16 | cfg["share_shift"] << 24 | cfg["carry_over"] << 31,
        CFG_LLR: cfg["llr_scale"] | cfg["llr_clip"] << 8 | cfg["bit_order"] << 16,
    }


def group_count(cfg):
    return math.ceil(cfg["re_count"] / GROUP_SIZES[cfg["group_size"]])


class Unsupported(Exception):
    """The definition asks for something the model cannot predict exactly."""


# CHANNELS

def channel_kind(spec, group, groups):
    sequence = spec.get("sequence")
    if sequence == "easy_then_hard":
        return "easy" if group < groups // 2 else "hard"
    if sequence == "hard_block_then_easy":
        return None
    if sequence == "rank_deficient":
        return ("zero", "equal", "weak", "normal")[group % 4]
    if sequence is not None:
        raise Unsupported(f"channel sequence {sequence}")
    return "normal"


def group_matrix(rng, kind, ports, layers):
    h = stimulus.channel_matrix(rng, ports, layers)
    if kind == "easy":
        h = stimulus.INPUT_GAIN * np.eye(ports, layers) * 1.5 + 0.05 * h
    elif kind == "hard":
        common = stimulus.channel_matrix(rng, ports, 1)
        h = common @ np.ones((1, layers)) + 0.08 * h
    elif kind == "zero" and layers > 1:
        h[:, rng.integers(0, layers)] = 0
    elif kind == "equal" and layers > 1:
        h[:, 1] = h[:, 0]
    elif kind == "weak":
        h[:, 0] *= 1e-3
    return h


class Load:
    """One channel descriptor with its memory contents."""

    def __init__(self, index, slot, symbol, cfg, spec, rng):
        self.index = index
        self.slot = slot
        self.symbol = symbol
        self.layers = cfg["layers"]
        self.ports = cfg["ports"]
        self.group_size = cfg["group_size"]
        self.groups = int(spec.get("groups", group_count(cfg)))
        if not group_count(cfg) <= self.groups <= GROUP_COUNT_MAX:
            raise Unsupported(f"a descriptor of {self.groups} groups for {group_count(cfg)} groups of REs")
        self.regularize = int(spec.get("regularize", 1))
        self.h_base = H_REGION + index * LOAD_STRIDE + int(spec.get("h_offset", 0))
        self.noise_base = NOISE_REGION + index * NOISE_STRIDE + int(spec.get("noise_offset", 0))
        if self.h_base % 128 or self.noise_base % 32:
            raise Unsupported(f"load {index} has a base that is not aligned")
        self.error_groups = set(spec.get("error_groups", []))
        self.error_noise_beats = set(spec.get("error_noise_beats", []))
        self.spec = spec
        self.h = []
        self.inv_noise = []
        self.noise_power = []
        garbage = bool(spec.get("garbage", False))
        model = spec.get("model", "rayleigh")
        hard_groups = -1
        if spec.get("sequence") == "hard_block_then_easy":
            hard_groups = math.ceil(spec.get("hard_res", 96) / GROUP_SIZES[self.group_size])
        for group in range(self.groups):
            if model == "fixed":
                h = np.array(spec["h"], dtype=complex).T
                power = float(spec["sigma2"])
                code = int(round(16.0 / power))
            elif model == "rayleigh":
                kind = channel_kind(spec, group, self.groups)
                if kind is None:
                    kind = "hard" if group < hard_groups else "easy"
                h = group_matrix(rng, kind, self.ports, self.layers)
                power = stimulus.noise_power(float(spec.get("snr_db", 25)), self.layers)
                code = stimulus.inv_noise_code(power)
            else:
                raise Unsupported(f"channel model {model}")
            override = spec.get("inv_noise")
            if override == "max":
                code = 0xFFFF
            elif override == "min":
                code = 0
            elif override is not None:
                code = int(override)
            full = np.zeros((8, 4), dtype=complex)
            full[:h.shape[0], :h.shape[1]] = h
            if garbage:
                filler = stimulus.channel_matrix(rng, 8, 4) * 2
                mask = np.ones((8, 4), dtype=bool)
                mask[:h.shape[0], :h.shape[1]] = False
                full[mask] = filler[mask]
            self.h.append(full)
            self.inv_noise.append(code)
            self.noise_power.append(power)

    @property
    def key(self):
        return (self.slot << 4) | self.symbol

    def group_error(self, group):
        return group in self.error_groups or group // 16 in self.error_noise_beats

    def qr_item(self, group, bank):
        item = stimulus.qr_item(self.h[group], self.inv_noise[group], self.layers, self.ports, self.regularize,
                                bank=bank, group=group, error=int(self.group_error(group)))
        return item

    def memory_beats(self):
        beats = {}
        for group in range(self.groups):
            for beat in range(4):
                data = 0
                for row in (2 * beat + 1, 2 * beat):
                    for col in range(3, -1, -1):
                        word = stimulus.iq(self.h[group][row, col])
                        data = (data << 32) | ((word["q"] & 0xFFFF) << 16) | (word["i"] & 0xFFFF)
                beats[self.h_base + 128 * group + 32 * beat] = data
        for beat in range(math.ceil(self.groups / 16)):
            data = 0
            for slot in range(15, -1, -1):
                group = 16 * beat + slot
                data = (data << 16) | (self.inv_noise[group] if group < self.groups else 0)
            beats[self.noise_base + 32 * beat] = data
        return beats

    def error_ranges(self):
        ranges = []
        for group in sorted(self.error_groups):
            ranges.append((self.h_base + 128 * group, self.h_base + 128 * group + 127))
        for beat in sorted(self.error_noise_beats):
            ranges.append((self.noise_base + 32 * beat, self.noise_base + 32 * beat + 31))
        return ranges

    def descriptor_writes(self):
        shape = (self.layers | self.ports << 4 | self.regularize << 8 | self.group_size << 12
                 | self.groups << 16)
        return [(DESC_ID, self.slot | self.symbol << 8), (DESC_H_BASE, self.h_base),
                (DESC_NOISE_BASE, self.noise_base), (DESC_SHAPE, shape), (DESC_PUSH, 1)]


# Descriptor registers as a reset leaves them
DESC_RESET = {DESC_ID: 0, DESC_H_BASE: 0, DESC_NOISE_BASE: 0, DESC_SHAPE: 0}


class RegisterDescriptor:
    """A descriptor pushed from the descriptor registers as they stand, with no channel in memory.

    A push held through a reset acts on the registers as the reset left them, so it queues the
    descriptor of their reset values: slot 0, symbol 0, no layers, ports or groups.
    """

    def __init__(self, index, registers):
        ident, shape = registers[DESC_ID], registers[DESC_SHAPE]
        self.index = index
        self.slot = ident & 0xFF
        self.symbol = (ident >> 8) & 0xF
        self.h_base = registers[DESC_H_BASE]
        self.noise_base = registers[DESC_NOISE_BASE]
        self.layers = shape & 7
        self.ports = (shape >> 4) & 15
        self.regularize = (shape >> 8) & 1
        self.group_size = (shape >> 12) & 3
        self.groups = (shape >> 16) & 0x3FF
        if self.groups:
            raise Unsupported(f"a descriptor of {self.groups} groups pushed from the registers")
        self.error_groups = set()
        self.error_noise_beats = set()
        self.spec_index = None
        self.push_rule = "held"

    @property
    def key(self):
        return (self.slot << 4) | self.symbol

    def group_error(self, group):
        return False

    def error_ranges(self):
        return []

    def memory_beats(self):
        return {}


def symbol_samples(rng, load, cfg, sample_spec, k):
    """Transmitted indices (re * M + im per layer) and the beat's port samples."""
    group = k // GROUP_SIZES[load.group_size]
    layers = cfg["layers"]
    mods = cfg["mods"][:layers]
    h = load.h[group][:load.ports, :load.layers]
    points = sample_spec.get("points")
    if points:
        point = points[k % len(points)]
        indices = []
        symbols = []
        for mod in mods:
            side = 1 << (mod + 1)
            scale = float_ref.axis_levels(mod)[-1] / (side - 1)
            re_index = (point[0] + side - 1) // 2
            im_index = (point[1] + side - 1) // 2
            indices.append(re_index * side + im_index)
            symbols.append((point[0] + 1j * point[1]) * scale)
        y = h @ np.array(symbols)
    else:
        indices = float_ref.random_indices(rng, mods)
        symbols = np.array([float_ref.constellation(m)[0][i] for m, i in zip(mods, indices)])
        y = h @ symbols
    noisy = sample_spec.get("noise", True) and not points
    if "noisy_parity" in sample_spec:
        noisy = noisy and k % 2 == int(sample_spec["noisy_parity"]) and k >= int(sample_spec.get("noisy_from", 0))
    if noisy:
        power = load.noise_power[group]
        if "noisy_snr_db" in sample_spec:
            power = stimulus.noise_power(float(sample_spec["noisy_snr_db"]), layers)
        y = y + np.sqrt(power / 2) * (rng.standard_normal(len(y)) + 1j * rng.standard_normal(len(y)))
    garbage = None
    if sample_spec.get("garbage_ports"):
        garbage = stimulus.channel_matrix(rng, 8, 1)[:, 0] * 4
    full = np.zeros(8, dtype=complex)
    full[:len(y)] = y
    sample = stimulus.sample_vector(full[:cfg["ports"]], garbage)
    return [int(i) for i in indices], sample


def pack_sample(sample):
    data = 0
    for port in range(7, -1, -1):
        data = (data << 32) | ((sample[port]["q"] & 0xFFFF) << 16) | (sample[port]["i"] & 0xFFFF)
    return data
