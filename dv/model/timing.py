from dataclasses import dataclass, field

X_ING = 8
E_TAIL = 144
EGRESS_LEAD = 8
STROBE_CHECK_CYCLES = 48
IGNORED_HOLD = 16384
F_MIN = 64
W_MIN = 192
W_MAX = 58554
READY_QUEUE_DEPTH = 512
ROB_DEPTH = 512
MAX_RE = 3276
MASK32 = (1 << 32) - 1


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def pace(k, pacing):
    """floor(k * P) for a 16.16 pacing."""
    return (k * pacing) >> 16


@dataclass
class Symbol:
    tag: int
    strobe_time: int
    slot: int
    symbol: int
    cfg: dict
    input_lead: int
    seq_base: int
    ignored: bool = False
    live_limit: int = 0
    bank: int = 0
    channel_miss: bool = False
    load: object = None
    release: int = 0
    flushed_from: int = None
    errors: list = field(default_factory=list)

    @property
    def latency(self):
        return self.cfg["latency"]

    @property
    def pacing(self):
        return self.cfg["pacing"]

    def rotation_slot(self, k):
        return self.strobe_time + self.input_lead + pace(k, self.pacing)

    def output_slot(self, k):
        return self.strobe_time + self.latency + pace(k, self.pacing)

    def search_deadline(self, k):
        return self.output_slot(k) - E_TAIL

    def ingest_deadline(self, k):
        return self.rotation_slot(k) - X_ING

    def seq(self, k):
        return (self.seq_base + k) & 0xFFFF


def check_config(cfg, input_lead, num_pe=24):
    """Names of the strobe checks that fail, bank counts excepted."""
    failures = []
    collection = 4 * num_pe
    layers, ports = cfg["layers"], cfg["ports"]
    window = cfg["latency"] - input_lead
    pacing = cfg["pacing"]
    if not 1 <= layers <= 4:
        failures.append("layers")
    if not (2 <= ports <= 8 and layers <= ports):
        failures.append("ports")
    if cfg["group_size"] not in (0, 1, 2):
        failures.append("group size")
    if not 1 <= cfg["re_count"] <= MAX_RE:
        failures.append("RE count")
    if pacing < 0x20000:
        failures.append("pacing")
    if input_lead < F_MIN:
        failures.append("input lead")
    if not W_MIN <= window <= W_MAX:
        failures.append("search window")
    if (window + collection) * 65536 > (READY_QUEUE_DEPTH - 2) * pacing:
        failures.append("ready queue")
    if (window + collection) * 65536 > (ROB_DEPTH - 2) * pacing:
        failures.append("reorder buffer")
    kbest = cfg["search_mode"] == 1
    if kbest and not 1 <= cfg["kbest_k"] <= 8:
        failures.append("K-best size")
    path = max(1, layers - 1)
    need = cfg["kbest_k"] * path if kbest else path
    if cfg["floor_nodes"] < need:
        failures.append("floor")
    if not (cfg["cap_nodes"] <= 256 and cfg["cap_nodes"] >= cfg["floor_nodes"]):
        failures.append("cap")
    if cfg["llr_clip"] < 1:
        failures.append("LLR clip")
    return failures


def joint_ok(windows, pacing, num_pe=24):
    """The window W of every live older symbol against the new pacing."""
    return all((window + 4 * num_pe) * 65536 <= (ROB_DEPTH - 2) * pacing for window in windows)


def first_flushed(new_r0, new_o0, old):
    """First k of an older symbol whose slots reach the new symbol's first slots less two."""
    d_rot = signed32(new_r0 - old.rotation_slot(0) - 2)
    d_out = signed32(new_o0 - old.output_slot(0) - 2)
    distance = min(d_rot, d_out)
    if distance < 0:
        first = 0
    else:
        reach = 0
        for bit in range(12, -1, -1):
            candidate = reach + (1 << bit)
            if pace(candidate, old.pacing) <= distance:
                reach = candidate
        first = reach + 1
    return min(first, old.live_limit)
