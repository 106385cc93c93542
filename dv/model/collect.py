COLLECT_GROUP = 6
CONTEXTS_PER_PE = 4


def group_count(num_pe):
    return -(-num_pe // COLLECT_GROUP)


def collect_max(num_pe):
    """Worst-case cycles from a finished search to the LLR unit taking its result."""
    group_size = min(num_pe, COLLECT_GROUP)
    return (5 * group_size + 1) * group_count(num_pe)


def round_robin(pointer, candidates, size):
    """First candidate after pointer in increasing index, wrapping around."""
    return min(candidates, key=lambda index: (index - pointer - 1) % size)


class Collector:
    """PE, group and output registers of the result collection, one step per cycle."""

    def __init__(self, num_pe):
        self.num_pe = num_pe
        self.groups = group_count(num_pe)
        self.members = [list(range(g * COLLECT_GROUP, min(num_pe, (g + 1) * COLLECT_GROUP)))
                        for g in range(self.groups)]
        self.contexts = {}                      # context: (finished cycle, result)
        self.pe_register = [None] * num_pe
        self.pe_pointer = [CONTEXTS_PER_PE - 1] * num_pe
        self.group_register = [None] * self.groups    # (local index, result)
        self.group_pointer = [len(members) - 1 for members in self.members]
        self.output = None
        self.output_pointer = self.groups - 1

    def start(self, context, finished, result):
        self.contexts[context] = (finished, result)

    def held(self):
        """Results anywhere in the collection, contexts included."""
        return (len(self.contexts) + sum(r is not None for r in self.pe_register)
                + sum(r is not None for r in self.group_register) + (self.output is not None))

    def step(self, t, ready=True, abort=False, flushes=()):
        """Cycle t. Returns the result taken by the LLR unit, the contexts loaded into their PE
        registers and the contexts dropped, both free from t + 1."""
        def dropped(result):
            return abort or any(result["tag"] == tag and result["k"] >= first for tag, first in flushes)

        # Output register
        taken = self.output if self.output is not None and ready else None
        output_free = self.output is None or taken is not None
        group_taken = [False] * self.groups
        next_output = None if output_free else self.output
        candidates = [g for g in range(self.groups)
                      if self.group_register[g] is not None and not dropped(self.group_register[g][1])]
        if output_free and candidates and not abort:
            g = round_robin(self.output_pointer, candidates, self.groups)
            next_output = self.group_register[g][1]
            self.output_pointer = g
            group_taken[g] = True

        # Group registers
        pe_taken = [False] * self.num_pe
        next_group = list(self.group_register)
        for g, members in enumerate(self.members):
            held = self.group_register[g]
            if held is not None and not group_taken[g] and not dropped(held[1]):
                continue
            next_group[g] = None
            candidates = [local for local, pe in enumerate(members)
                          if self.pe_register[pe] is not None and not dropped(self.pe_register[pe])]
            if candidates and not abort:
                local = round_robin(self.group_pointer[g], candidates, len(members))
                next_group[g] = (local, self.pe_register[members[local]])
                self.group_pointer[g] = local
                pe_taken[members[local]] = True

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
            if candidates and not abort:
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
        self.group_register = next_group
        self.pe_register = next_pe
        return taken, loaded, killed
