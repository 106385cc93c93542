import bisect

X_ING = 8
RE_BUFFER = 1024
RECORD_ROWS = 128  # rows of a record RAM, one RAM per bank and the hold copy

# Outcomes, named as their counters
LATE, DUPLICATE, SEQUENCE, PAST_LIMIT = "LATE_SAMPLE", "DUPLICATE", "SEQUENCE", "PAST_LIMIT"
COUNTERS = (LATE, DUPLICATE, SEQUENCE, PAST_LIMIT)


class Occupant:
    """An RE written into a buffer entry, and the first cycle on which it no longer holds it."""

    def __init__(self, symbol, k, write, freed):
        self.symbol = symbol
        self.k = k
        self.write = write
        self.freed = freed

    def holds(self, symbol, k, cycle):
        return self.symbol is symbol and self.k == k and self.write < cycle < self.freed


class Ingest:
    """Beat rules, RE buffer entries and rotation reads of the ingest unit.

    symbols are the table entries of one reset epoch, with their tag, symbol index, validity,
    live limits and slots. aborts are the cycles on which the timing unit samples an abort, and
    flushes the overlap flush pulses as (cycle, symbol, first k). refused tells whether the last
    strobe of a symbol index before a cycle was refused by the timing unit.
    """

    def __init__(self, symbols, aborts, flushes, epoch_start, refused=lambda index, cycle: False):
        self.symbols = symbols
        self.refused = refused
        self.abort_pulses = sorted(cycle + 1 for cycle in aborts)
        self.flushes = flushes
        self.epoch_start = epoch_start
        self.entries = {}
        self.highest = {}
        self.written = {}
        self.occupants = {}
        self.pulses = []
        self.outcomes = []
        self.counters = {name: 0 for name in COUNTERS}
        self.cases = {}

    # SYMBOL TABLE

    def table_entry(self, symbol_index, cycle):
        """The valid entry that carries the symbol index, the newest one when several do."""
        chosen = None
        for symbol in self.symbols:
            if symbol.symbol == symbol_index and symbol.valid(cycle):
                if chosen is None or symbol.valid_from > chosen.valid_from:
                    chosen = symbol
        return chosen

    @staticmethod
    def expired(symbol, cycle):
        """tim_ing_expired of the symbol's tag: the REs whose deadline R_k - X_ING has passed."""
        if not symbol.valid(cycle):
            return 0
        low, high = 0, symbol.cfg["re_count"]
        while low < high:
            middle = (low + high) // 2
            if symbol.rotation_slot(middle) - X_ING + 1 <= cycle:
                low = middle + 1
            else:
                high = middle
        return min(low, symbol.live_limit(cycle))

    # ENTRY STATE

    def freed_cycle(self, symbol, k, write):
        """First cycle after the write on which the entry no longer holds RE k.

        The hit of the rotation read on R_k + 1 frees it from R_k + 2, a live limit that falls
        to k or below frees it on that cycle, the release of the tag on the release cycle, and
        an abort pulse on cycle a two cycles later.
        """
        freed = symbol.rotation_slot(k) + 2
        for start, value in symbol.live:
            if start > write and value <= k:
                freed = min(freed, start)
        if symbol.release is not None:
            freed = min(freed, symbol.release)
        for pulse in self.abort_pulses:
            if pulse >= write:
                freed = min(freed, pulse + 2)
                break
        return freed

    def holds(self, symbol, k, cycle):
        occupant = self.entries.get(k % RE_BUFFER)
        return occupant is not None and occupant.holds(symbol, k, cycle)

    def free_from(self, entry, cycle):
        occupant = self.entries.get(entry)
        if occupant is None:
            return cycle
        return max(cycle, occupant.freed)

    def missed_read_on(self, entry, cycle):
        """A rotation read of another RE of the entry on the cycle, which finds the entry free."""
        for symbol in self.symbols:
            for other in range(entry, symbol.cfg["re_count"], RE_BUFFER):
                slot = symbol.rotation_slot(other)
                if slot + 1 == cycle and other < symbol.live_limit(slot) and symbol.valid(slot):
                    return True
        return False

    def row_read_on(self, entry, cycle):
        """A rotation read on the cycle of another entry in the same row of the bank's record RAM."""
        stride = 2 * RECORD_ROWS
        for symbol in self.symbols:
            for other in range(entry % stride, symbol.cfg["re_count"], stride):
                if other % RE_BUFFER == entry:
                    continue
                slot = symbol.rotation_slot(other)
                if slot + 1 == cycle and other < symbol.live_limit(slot) and symbol.valid(slot):
                    return True
        return False

    def read(self, symbol, k):
        """Beat that the rotation read on R_k + 1 finds, or None for a miss (an erasure).

        An occupant is never replaced while it holds its RE, so its own record decides the hit.
        """
        occupant = self.occupants.get((symbol.index, k))
        if occupant is not None and occupant.holds(symbol, k, symbol.rotation_slot(k) + 1):
            return self.written[(symbol.index, k)][1]
        return None

    # BEATS

    def drop(self, beat, cycle, name):
        self.counters[name] += 1
        self.pulses.append((cycle, name))
        self.outcomes.append((beat, name, cycle))

    def count(self, name):
        self.cases[name] = self.cases.get(name, 0) + 1

    def run(self, beats):
        """Takes the beats in stream order and sets the cycle on which each is accepted."""
        ready = self.epoch_start + 1
        taken = None
        previous_slot = {}
        for beat in beats:
            offer = beat["cycle"] if taken is None else max(beat["cycle"], taken + 1)
            cycle = max(offer, ready)
            beat["taken"] = taken = cycle
            ready = cycle + 1
            self.classify(beat, cycle, previous_slot)
            if beat.get("write") is not None:
                ready = beat["write"]
        self.count_hold_rows(beats)
        return self

    def count_hold_rows(self, beats):
        """Record writes that meet a hold copy read of their row, which reads the offered beat.

        A write into the row being read waits until the first cycle on which the row is not
        read, later writes into it on those cycles merge with it, and reads of its entry on
        those cycles are answered from the waiting row.
        """
        offers = []
        taken = None
        for beat in beats:
            start = beat["cycle"] if taken is None else max(beat["cycle"], taken + 1)
            taken = beat["taken"]
            offers.append((start, taken, beat["k"] % RE_BUFFER))
        starts = [offer[0] for offer in offers]
        for beat in beats:
            if not beat.get("record_written"):
                continue
            write, entry = beat["write"], beat["k"] % RE_BUFFER
            row = entry % RECORD_ROWS
            index = bisect.bisect_right(starts, write) - 1
            if index < 0 or offers[index][1] < write or offers[index][2] % RECORD_ROWS != row:
                continue
            if offers[index][2] != entry:
                self.count("hold_row_shared_on_write")
            end = offers[index][1]
            while index + 1 < len(offers) and offers[index + 1][0] == end + 1 and \
                    offers[index + 1][2] % RECORD_ROWS == row:
                index += 1
                end = offers[index][1]
            if end == write:
                continue
            self.count("hold_row_kept_after_write")
            for other in beats:
                if other.get("record_written") and other is not beat and \
                        write < other["write"] <= end and other["k"] % RECORD_ROWS == row:
                    self.count("hold_row_merged_write")
            for start, last, other_entry in offers:
                if other_entry == entry and start <= end and last > write:
                    self.count("hold_read_of_waiting_record")

    def classify(self, beat, cycle, previous_slot):
        k = beat["k"]
        symbol = self.table_entry(beat["symbol"], cycle)

        # Rules 1 to 4, with the beats of a refused strobe's symbol index dropped ahead of them
        if symbol is None or self.refused(beat["symbol"], cycle):
            self.drop(beat, cycle + 1, PAST_LIMIT)
            return
        highest = self.highest.get(symbol.index)
        if k >= symbol.live_limit(cycle):
            self.highest[symbol.index] = k if highest is None else max(highest, k)
            self.drop(beat, cycle + 1, PAST_LIMIT)
            return
        if highest is not None and k <= highest:
            if self.holds(symbol, k, cycle + 1):
                self.drop(beat, cycle + 1, DUPLICATE)
                if cycle + 1 == symbol.rotation_slot(k) + 1:
                    self.count("duplicate_on_hit_read")
            else:
                self.drop(beat, cycle + 1, SEQUENCE)
                if self.holds(symbol, k, cycle):
                    self.count("sequence_as_entry_frees")
            return
        self.highest[symbol.index] = k
        if k < self.expired(symbol, cycle):
            self.drop(beat, cycle + 1, LATE)
            if cycle == symbol.rotation_slot(k) - X_ING + 1:
                self.count("late_by_one_cycle")
            return
        if cycle == symbol.rotation_slot(k) - X_ING:
            self.count("on_deadline")

        # Rule 5, on the first cycle the entry is free
        entry = k % RE_BUFFER
        write = self.free_from(entry, cycle + 1)
        beat["write"] = write
        if k >= symbol.live_limit(write) or not symbol.valid(write):
            self.drop(beat, write, PAST_LIMIT)
            self.count("past_limit_at_write")
            return
        if symbol.rotation_slot(k) + 1 <= write:
            self.drop(beat, write, LATE)
            self.count("late_at_write")
            return
        occupant = self.entries.get(entry)
        self.entries[entry] = Occupant(symbol, k, write, self.freed_cycle(symbol, k, write))
        self.occupants[(symbol.index, k)] = self.entries[entry]
        self.written[(symbol.index, k)] = (write, beat)
        beat["record_written"] = True
        self.outcomes.append((beat, "written", write))

        # Entry histories that the top-level tests ask for
        if occupant is not None and write == occupant.freed and write > cycle + 1:
            self.count("write_on_free_by_" + ("read" if write >= previous_slot[entry] + 2 else "cut"))
        if write == symbol.rotation_slot(k):
            self.count("write_on_rotation_slot")
        if self.missed_read_on(entry, write):
            self.count("write_on_missed_read")
        if self.row_read_on(entry, write):
            self.count("record_row_read_on_write")
        previous_slot[entry] = symbol.rotation_slot(k)
        for flush, older, first in self.flushes:
            if older is symbol and k >= first and 1 <= flush - write <= 2:
                self.count(f"flush_{flush - write}_after_write")

    # REGISTERS

    def counter_value(self, name, cycle):
        """Counter as a read with its setup phase on the cycle returns it."""
        return sum(1 for pulse, kind in self.pulses if kind == name and pulse < cycle)

