COLLECT_GROUP = 6
CONTEXTS_PER_PE = 4
BUFFER_DEPTH = 2


def group_count(num_pe):
    return -(-num_pe // COLLECT_GROUP)


def collect_max(num_pe):
    """Worst-case cycles from a finished search to the LLR unit taking its result."""
    round_length = min(num_pe, COLLECT_GROUP) * group_count(num_pe)
    return round_length + 4 * max(2, round_length) + 2 * group_count(num_pe)


def round_robin(pointer, candidates, size):
    """First candidate after pointer in increasing index, wrapping around."""
    return min(candidates, key=lambda index: (index - pointer - 1) % size)


class Collector:
    """PE registers, group and output buffers of the result collection with their registered
    grants, one step per cycle. Flushes and aborts reach the array one cycle after their pulse."""

    def __init__(self, num_pe):
        self.num_pe = num_pe
        self.groups = group_count(num_pe)
        self.members = [list(range(g * COLLECT_GROUP, min(num_pe, (g + 1) * COLLECT_GROUP)))
                        for g in range(self.groups)]
        self.contexts = {}                      # context: (finished cycle, result)
        self.pe_register = [None] * num_pe
        self.pe_pointer = [CONTEXTS_PER_PE - 1] * num_pe
        self.group_buffer = [[] for _ in range(self.groups)]   # head first
        self.group_pointer = [len(members) - 1 for members in self.members]
        self.group_grant = [None] * self.groups                # local index taken on the next cycle
        self.output = []                                       # head first
        self.output_pointer = self.groups - 1
        self.output_grant = None                               # group taken on the next cycle
        self.pending = (False, ())                             # pulses of the cycle before
        self.cut = (False, ())                                 # cut that the array applies now

    def start(self, context, finished, result):
        self.contexts[context] = (finished, result)

    def dropped(self, result):
        """The result matches the cut that the array applies on the current cycle."""
        abort, flushes = self.cut
        return abort or any(result["tag"] == tag and result["k"] >= first for tag, first in flushes)

    def held(self):
        """Results anywhere in the collection, contexts included."""
        return (len(self.contexts) + sum(r is not None for r in self.pe_register)
                + sum(len(buffer) for buffer in self.group_buffer) + len(self.output))

    def step(self, t, ready=True, abort=False, flushes=()):
        """Cycle t with the timing unit's pulses of t. Returns the result taken by the LLR unit,
        the contexts loaded into their PE registers and the contexts dropped, both free from
        t + 1. A start on t must be made after the step and checked with dropped()."""
        self.cut = self.pending
        self.pending = (abort, tuple(flushes))
        dropped = self.dropped

        # Output buffer
        taken = self.output[0] if self.output and ready else None
        next_output = self.output[1:] if taken is not None else list(self.output)

        # Group buffers
        next_group = [[r for r in buffer if not dropped(r)] for buffer in self.group_buffer]
        g = self.output_grant
        if g is not None and next_group[g]:
            next_output.append(next_group[g].pop(0))

        pe_taken = [False] * self.num_pe
        for g, members in enumerate(self.members):
            local = self.group_grant[g]
            if local is None:
                continue
            pe = members[local]
            pe_taken[pe] = True
            if self.pe_register[pe] is not None and not dropped(self.pe_register[pe]):
                next_group[g].append(self.pe_register[pe])

        # Grants for t + 1
        self.output_grant = None
        if len(next_output) < BUFFER_DEPTH:
            candidates = [g for g in range(self.groups) if next_group[g]]
            if candidates:
                self.output_grant = round_robin(self.output_pointer, candidates, self.groups)
                self.output_pointer = self.output_grant
        for g, members in enumerate(self.members):
            self.group_grant[g] = None
            if len(next_group[g]) >= BUFFER_DEPTH:
                continue
            candidates = [local for local, pe in enumerate(members)
                          if self.pe_register[pe] is not None and not pe_taken[pe]
                          and not dropped(self.pe_register[pe])]
            if candidates:
                self.group_grant[g] = round_robin(self.group_pointer[g], candidates, len(members))
                self.group_pointer[g] = self.group_grant[g]

        # PE registers
        loaded = []
        next_pe = list(self.pe_register)
        for pe in range(self.num_pe):
            held = self.pe_register[pe]
            if held is not None and not pe_taken[pe] and not dropped(held):
                continue
            next_pe[pe] = None
            candidates = [c for c in range(CONTEXTS_PER_PE)
                          if (pe * CONTEXTS_PER_PE + c) in self.contexts
                          and self.contexts[pe * CONTEXTS_PER_PE + c][0] <= t
                          and not dropped(self.contexts[pe * CONTEXTS_PER_PE + c][1])]
            if candidates:
                c = round_robin(self.pe_pointer[pe], candidates, CONTEXTS_PER_PE)
                context = pe * CONTEXTS_PER_PE + c
                next_pe[pe] = self.contexts.pop(context)[1]
                self.pe_pointer[pe] = c
                loaded.append(context)

        # Contexts, running or finished
        killed = [context for context, (_, result) in self.contexts.items() if dropped(result)]
        for context in killed:
            del self.contexts[context]

        self.output = next_output
        self.group_buffer = next_group
        self.pe_register = next_pe
        return taken, loaded, killed
