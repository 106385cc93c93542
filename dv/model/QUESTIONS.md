# Open questions on the specification

Each entry names the section, the question, and the assumption the model makes until the
section owner settles it in the specification.

## Interface: cycle numbering of `tim_now`

The issue phase of every search context is `tim_now mod 4`, so the model must know which
testbench cycle has `tim_now` = 0. The interface says the logic leaves reset on the second
rising edge after `rst_n` rises, and the timing section says `tim_now` is 0 on the first cycle
after the synchronized reset is released.

Assumption: with `rst_n` high from cycle r (the `rst r 1` record), `tim_now` is 0 on cycle
r + 2 and counts from there. Only the context choice and the budgets of scarce-context runs
(the one-PE build) depend on it.

## Results: dispatcher turn on the abort cycle

"An abort empties the ready queue on cycle a ... so no job leaves on cycle a + 1 or later."
It is not said whether the head job can still leave on cycle a itself.

Assumption: the turn on cycle a runs as usual (the head can be dispatched or erased), and the
queue is emptied at the end of the cycle. A start on cycle a is killed by the same abort in the
PE array, and its context is free from a + 1.

## Search: collector pointer after reset

The collector picks "the first full slot after the last one it picked". The value of "the last
one it picked" after reset is not given.

Assumption: it resets to the highest context index, so the first scan starts at context 0.

## Channel: discard of a queue head that is not newer than the last request

The fetch unit pops and discards a head that is not newer than the last bind request. The
section does not say whether this pulses `fetch_regs_desc_discard` (the DESC_DISCARDS counter),
which the register section describes as "descriptors discarded at a reload strobe".

Assumption: it does, one count per discarded head.

## Timing: slot hold for a per-slot strobe ignored for a reason other than bank counts

A hold starts at the decision of the first per-slot strobe of a slot that reloads, "even if
that strobe is then ignored for its bank counts". A strobe that fails another check sends no
bind request.

Assumption: such a strobe starts no hold and leaves an existing hold as it is. The next
per-slot strobe of the slot then reloads and binds symbol 0 of the slot.

## Results: erasure flag of an LLR word

The LLR unit copies `result.erasure` into the word, and the egress counts "an erasure word" on
entry to the FIFO.

Assumption: a word from a search that accepted no leaf counts as an erasure word (ERASURES and
the ERASURE interrupt), the same as a word formed from an erasure record.

## Channel: when a group counts as on chip

The model does not track the fetch unit cycle by cycle. It bounds when group g of a load is in
the channel store: no earlier than 8g + 150 cycles after the claim (the QR rate and latency), and
no later than 900 + 16(g + 1) + 150 cycles after it (a 256-cycle memory with gaps between beats).
A rotation read between the two bounds cannot be predicted, and the case writer stops with a
message instead of guessing.

## Requirements: conditions of the LLR accuracy figure

"Default-budget LLRs within 2 LSB of clipped floating-point max-log on 95% of bits" names no
SNR, channel or clip. The share of bits that meet it depends strongly on the SNR at 256-QAM,
because at low SNR a budget of 84 nodes leaves many bits without a counter-hypothesis.

Assumption in `accuracy.py`: 4 layers, 8 ports, 256-QAM, i.i.d. Rayleigh channels shared by 12
REs, the register defaults (search clip 8.0, LLR scale 1.0, clip 127), a fixed budget equal to
the default allowance of 84 nodes, and SNRs of 20, 25, 30 and 35 dB pooled. The reference is
the exact max-log of the same vector with each difference clipped to the search clip, from an
unconstrained floating-point single-tree search. The figure per SNR is written as well.
