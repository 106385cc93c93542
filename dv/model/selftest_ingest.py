import ingest

PACING = 0x40000  # P = 4.0
INPUT_LEAD = 128


class Entry:
    """A symbol table entry with the fields the ingest rules read."""

    def __init__(self, index, tag, symbol, strobe, re_count=2048, release=None):
        self.index = index
        self.tag = tag
        self.symbol = symbol
        self.strobe = strobe
        self.cfg = {"re_count": re_count, "pacing": PACING}
        self.valid_from = strobe + 49
        self.release = release if release is not None else strobe + 1024 + 4 * (re_count - 1) + 1
        self.live = [(self.valid_from, re_count)]

    def valid(self, cycle):
        return self.valid_from <= cycle < self.release

    def live_limit(self, cycle):
        limit = 0
        for start, value in self.live:
            if start <= cycle:
                limit = value
        return limit

    def rotation_slot(self, k):
        return self.strobe + INPUT_LEAD + ((k * PACING) >> 16)


def beat(cycle, symbol, k):
    return {"cycle": cycle, "symbol": symbol, "k": k}


def run(entries, beats, aborts=(), flushes=()):
    return ingest.Ingest(entries, list(aborts), list(flushes), 0).run(beats)


def outcome(unit, item):
    found = [(name, cycle) for record, name, cycle in unit.outcomes if record is item]
    return found[0] if found else None


def test_ingest(args, Checks):
    checks = Checks("model-ingest")
    current = Entry(0, 0, 3, 1000)

    def check(unit, item, name, cycle, what):
        got = outcome(unit, item)
        checks.check(got == (name, cycle), f"{what}: {got}, expected {(name, cycle)}")

    # Deadline R_k - X_ING, one cycle after it, and no entry before T + 49
    r10 = current.rotation_slot(10)
    beats = [beat(1040, 3, 0), beat(r10 - 8, 3, 10)]
    unit = run([current], beats)
    check(unit, beats[0], ingest.PAST_LIMIT, 1041, "beat before the entry appears")
    check(unit, beats[1], "written", r10 - 7, "beat on its deadline")
    checks.check(unit.read(current, 10) is beats[1], "the beat on its deadline is read")
    late = current.rotation_slot(11) - 7
    beats = [beat(late, 3, 11)]
    unit = run([current], beats)
    check(unit, beats[0], ingest.LATE, late + 1, "beat one cycle after its deadline")
    checks.check(unit.read(current, 11) is None, "a late beat leaves an erasure")

    # Past the live limit, which still raises the highest k
    beats = [beat(1100, 3, 2048), beat(1101, 3, 5)]
    unit = run([current], beats)
    check(unit, beats[0], ingest.PAST_LIMIT, 1101, "beat past the RE count")
    check(unit, beats[1], ingest.SEQUENCE, 1102, "beat below a past-limit beat")

    # A repeated beat is a duplicate while its entry holds it, and a sequence error after the hit
    r5 = current.rotation_slot(5)
    beats = [beat(1100, 3, 5), beat(1101, 3, 5), beat(r5, 3, 5), beat(r5 + 1, 3, 5)]
    unit = run([current], beats)
    check(unit, beats[0], "written", 1101, "first copy")
    check(unit, beats[1], ingest.DUPLICATE, 1102, "second copy at once")
    check(unit, beats[2], ingest.DUPLICATE, r5 + 1, "copy on the slot, held until R_k + 2")
    check(unit, beats[3], ingest.SEQUENCE, r5 + 2, "copy after the hit read")
    checks.check(unit.read(current, 5) is beats[0], "the first copy is read")
    checks.check(unit.cases == {"duplicate_on_hit_read": 1, "sequence_as_entry_frees": 1},
                 f"cases of the copies {unit.cases}")

    # Swapped and skipped beats
    beats = [beat(1100, 3, 8), beat(1101, 3, 7), beat(1102, 3, 20)]
    unit = run([current], beats)
    check(unit, beats[1], ingest.SEQUENCE, 1102, "beat below the highest k")
    check(unit, beats[2], "written", 1103, "beat that skips forward")
    checks.check(unit.read(current, 7) is None and unit.read(current, 9) is None, "swapped and skipped REs miss")

    # RE k + 1,024 waits for the hit of RE k, and tready stays low meanwhile
    r0 = current.rotation_slot(0)
    beats = [beat(1100, 3, 0), beat(1101, 3, 1024), beat(1102, 3, 1025)]
    unit = run([current], beats)
    check(unit, beats[1], "written", r0 + 2, "beat written on the cycle its entry is freed by the hit")
    checks.check(beats[2]["taken"] == r0 + 2, f"next beat taken on {beats[2]['taken']}, expected {r0 + 2}")
    checks.check(unit.cases.get("write_on_free_by_read") == 1, "write on free by read counted")
    checks.check(unit.read(current, 0) is beats[0] and unit.read(current, 1024) is beats[1], "both REs read")

    # A wait that outlasts the waiting RE's own slot is late at the write
    old = Entry(0, 0, 3, 1000)
    new = Entry(1, 1, 4, 5100)
    beats = [beat(5150, 4, 0), beat(5151, 3, 1024)]
    unit = run([old, new], beats)
    freed = new.rotation_slot(0) + 2
    check(unit, beats[1], ingest.LATE, freed, "beat that waited past its rotation read")
    checks.check(unit.cases.get("late_at_write") == 1, "late at the write counted")

    # A flush while the beat waits drops it as past-limit at the write
    cut = Entry(0, 0, 3, 1000)
    cut.live.append((1120, 1000))
    beats = [beat(1100, 3, 0), beat(1101, 3, 1024)]
    unit = run([cut], beats)
    check(unit, beats[1], ingest.PAST_LIMIT, cut.rotation_slot(0) + 2, "beat of a cut RE dropped at the write")

    # An abort frees the entries, and the beats that follow are past-limit
    beats = [beat(1100, 3, 0), beat(1101, 3, 1024), beat(1120, 3, 1)]
    aborted = Entry(0, 0, 3, 1000)
    aborted.live.append((1111, 0))
    unit = run([aborted], beats, aborts=[1110])
    check(unit, beats[1], ingest.PAST_LIMIT, 1111, "waiting beat when the abort lowers the limit")
    check(unit, beats[2], ingest.PAST_LIMIT, 1121, "beat after the abort")

    # The newest of two valid entries with one symbol index takes the beat
    first = Entry(0, 0, 3, 1000)
    second = Entry(1, 1, 3, 1000 + 300)
    first.live.append((1349, 0))
    beats = [beat(1400, 3, 0)]
    unit = run([first, second], beats)
    check(unit, beats[0], "written", 1401, "beat mapped to the newer entry")
    checks.check(unit.read(second, 0) is beats[0], "the newer entry's RE is read")

    # A new symbol on a reused tag starts with no highest k
    early = Entry(0, 0, 3, 1000, re_count=100, release=2000)
    reuse = Entry(1, 0, 3, 2000)
    beats = [beat(1100, 3, 50), beat(2100, 3, 0)]
    unit = run([early, reuse], beats)
    check(unit, beats[1], "written", 2101, "first beat of the tag's next symbol")

    # A counter read sees the pulses before its setup cycle
    beats = [beat(1100, 3, 9), beat(1101, 3, 9)]
    unit = run([current], beats)
    checks.check(unit.counter_value(ingest.DUPLICATE, 1102) == 0, "no pulse seen on its own cycle")
    checks.check(unit.counter_value(ingest.DUPLICATE, 1103) == 1, "pulse seen on the next cycle")
    checks.finish()
