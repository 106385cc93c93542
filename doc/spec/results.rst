Dispatcher, LLR unit and timed egress
-------------------------------------

These three units carry an RE from the end of rotation to the output port.
The dispatcher queues search jobs, gives each one a node budget and hands it
to a free search context. The LLR unit turns each search result into a word
of 8-bit LLRs. The timed egress keeps every word in a reorder buffer until
its output slot and writes it to ``m_axis_llr`` on exactly that cycle.

Cycles are counted as in the verification plan: a signal is "on cycle n"
when it has that value at rising edge n.

Dispatcher
~~~~~~~~~~

Ready queue
^^^^^^^^^^^

The rotation unit presents a job (``job_t``) on ``rot_disp_job_valid`` with
no ready signal. The job enters the ready queue on that cycle. The queue
holds ``READY_QUEUE_DEPTH`` (512) jobs in two single-port RAM banks, even
and odd entries, with a one-entry write buffer, a small prefetch buffer and
a head register in front of them, so an enqueue never blocks a dequeue and
the queue behaves as an ideal first-in first-out list. A read takes its bank
first, and a write that meets it waits one cycle in the write buffer.

Let c_J be the cycle on which job J was presented. Jobs leave in the order
they arrived, at most one per cycle. J can leave on cycle t only when

- t >= c_J + 2, and
- the job ahead of J left on a cycle before t.

The first cycle that meets both is J's first turn. On each turn the
dispatcher applies the rules below in order, and J either leaves on that
cycle or waits for the next one.

Cut
^^^

A flush of (tag e, kf) on ``tim_flush_valid``, ``tim_flush_tag`` and
``tim_flush_k`` on cycle f gives the cut point s = (E.seq_base + kf) mod
2^16, with E = ``tim_sym_table[e]`` on cycle f. Let n be the seq of the
latest job presented on or before cycle f, and d = (n - s) mod 2^16. If d is
below 2^15, the jobs J presented on or before cycle f with (J.seq - s) mod
2^16 <= d form the range of the flush. Every job of the range that is still
in the queue on cycle f + CUT_LAT is removed by then. A removed job takes no
turn, produces no output and joins no window. CUT_LAT is 16. A job of the
range whose first turn comes before its removal takes it. The drop rule
below drops it on every turn from T + 50 on, with T the strobe of the
cutting symbol. A turn on T + 49 reads the table of T + 48, before the live
limits fall, so it can still dispatch or erase a job of a cut RE, as
Sequence numbers across a cut in the timing section says. Flushes on
consecutive cycles, as one decision gives for several tags, are each
applied this way.

Cut REs that left the rotation unit as erasures, and jobs of cut REs that
have already left, hold seqs of the range without a job in the queue, and n
can be the seq of a job that an abort or an earlier cut has removed, so the
range can hold fewer than d + 1 jobs, or none. The jobs in the queue on any
cycle have seqs less than 512 apart, because the reorder-buffer and joint
checks of the timing section keep every RE's result collection ahead of the
rotation slot of the RE whose seq is 512 higher, and a job leaves the queue
before its result is taken. The queue tells its jobs apart by seq mod 512.

The timing section numbers a cutting symbol from the seq of the first RE it
cuts (Sequence numbers across a cut), so the jobs of the range are exactly
the queued jobs of the REs that the decision cuts: RE kf and later of e, and
every RE of the younger symbols that the same decision cuts. They are the
newest jobs in the queue. When the range of a flush holds a job, the kept
REs of the older symbols were all rotated before it, and no job is presented
after f until the first job of the cutting symbol, on R_0 + 9 >= T + 73. The
decision is on T + 48 and its flush pulses come on T + 49 to T + 52, so the
cut jobs are gone from the queue by T + 68, and the cutting symbol's jobs
never wait behind them. A stimulus that breaks either bound of this
subsection is outside the interface rules.

The configuration values A (``allowance``), FLOOR (``floor_nodes``), CAP
(``cap_nodes``), N (``window``), s (``share_shift``), carry-over
(``carry_over``), the search mode and K (``kbest_k``) are taken from
``tim_sym_table[J.tag].cfg``. The number of node visits that reach a leaf
set is

.. code-block:: text

   need = max(1, J.layers - 1)                depth-first mode
   need = kbest_k * max(1, J.layers - 1)      K-best mode

Dispatch rule
^^^^^^^^^^^^^

On a turn t of job J:

1. Drop. Let E be ``tim_sym_table[J.tag]`` on cycle t - 1. If E.valid is 0,
   or J.k >= E.live_limit, or J.seq differs from (E.seq_base + J.k) mod
   2^16, J leaves on cycle t with no output and does not join the budget
   window. This drops a job of a cut RE whose turn comes from T + 50 on and
   before the cut removes it, and the sequence test catches a job whose tag
   has since been given to a newer symbol.

2. Time limit. With D = J.deadline,

   .. code-block:: text

      slack = D - t - SEARCH_FIXED_LAT       signed, modulo 2^32
      TL(t) = 0                      if slack < 0
              min(511, slack >> 2)   otherwise

   SEARCH_FIXED_LAT is 12. A search dispatched on cycle t with budget B is
   finished in its context by cycle t + 12 + 4 * B (the context timing of
   the search section), so TL(t) is the largest budget whose search is
   finished by D.

3. Erasure. If TL(t) < need, J leaves on cycle t as an erasure. The
   dispatcher drives ``disp_egr_erase_valid`` on cycle t with {J.seq, J.tag,
   J.k, ``ERASE_SEARCH``} and pulses ``disp_regs_deadline_miss``. The RE
   counts as a search deadline miss. Its window entry starts with the
   balance A.

4. Dispatch. Otherwise, let phase = t mod 4 (``tim_now[1:0]`` on cycle t).
   The candidate contexts are c = pe * 4 + phase for pe = 0 to NUM_PE - 1,
   and c is free when ``pe_disp_ctx_free[c]`` is high on cycle t - 1. If a
   candidate is free, J is dispatched on cycle t to the free candidate with
   the lowest index. ``disp_pe_start_valid`` is high on cycle t with
   ``disp_pe_ctx`` = c and ``disp_pe_start`` = {J, B, search mode,
   K}. Its window entry starts with the balance A - B.

5. Wait. Otherwise J stays at the head, and cycle t + 1 is its next turn.

A dispatched context must show ``pe_disp_ctx_free`` low from cycle t + 1
until its search has ended and its result has left the context.

Budget
^^^^^^

Each job brings its own allowance A, and the allowance is pooled over a
sliding window of the last N REs to leave the ready queue. An RE joins the
window when it leaves dispatched or erased. A dropped job never joins it.
Every RE in the window holds one entry with a signed balance, and the
pool S is the sum of the balances held. The budget of a job J dispatched
on cycle t is

.. code-block:: text

   share = carry_over ? (max(0, S) >> s) : 0
   want  = max(FLOOR, A + share)
   B     = min(CAP, TL(t), want)

with S the value that step 3 below sees. The entry of a dispatched RE
starts with the balance A - B, which is negative when the share raised B
above A. The entry of an erased RE starts with A, because its whole
allowance is unused.

The unused part of a budget is credited to its entry when the search's
result is taken by the LLR unit. The dispatcher keeps B of every
dispatched job in a 512-entry table addressed by seq mod 512 and watches
the collector's output (``pe_llr_result_valid`` with the result's ``seq``
and ``nodes``). A result taken on cycle e carries the credit C = B - nodes
of its job, and the credit is applied on cycle e + 3. A search killed by a
flush or an abort returns no result and so no credit, and its entry keeps
A - B until it leaves.

The window also records A_w, N_w and carry_w, the values of A, N and
carry-over of the RE that joined it last. Every cycle t applies these steps
in order:

1. Clear. The window is emptied (no entries, S = 0) on cycle a + 1 after
   an abort pulsed on cycle a, and on a cycle t on which a job J leaves
   dispatched or erased with A, N or carry-over of its symbol other than
   A_w, N_w or carry_w.
2. Credit. If a credit is due on cycle t and its entry was in the window
   at the start of cycle t and was not cleared in step 1, the credit is
   added to the entry's balance and to S. Otherwise the credit is dropped.
   This holds also for an entry that leaves in step 5 of the same cycle.
3. Budget. A job J dispatched on cycle t takes its budget B from S as it
   stands after steps 1 and 2.
4. Join. A job J that leaves dispatched or erased on cycle t joins the
   window as its newest entry, its starting balance is added to S, and
   A_w, N_w and carry_w take J's values.
5. Leave. If the window then holds more than N_w entries, the oldest entry
   leaves, and its balance, with any credit of step 2, is taken out of S.

The window grows by at most one entry per cycle, and N_w changes only with
a clear, so at most one entry leaves per cycle. Unused nodes thus serve
only the next N REs, and an RE that took a share is charged against the
next N REs too. A credit for an entry that has left is dropped. A change of
A, N or carry-over on a strobe clears the window on the first RE of the new
symbol to leave, so balances of two allowances never mix and N never
shrinks under a full window.

N takes every value of its 8-bit field. With N = 0 an entry leaves on the
cycle it joins, so S stays 0 and the share is 0. A balance lies between
-256 and 511 and is held as a 10-bit signed number. S lies between
-256 * N and A * N and is held as an 18-bit signed number, which never
wraps. At reset the window is empty, S is 0 and A_w, N_w and carry_w are
0. With carry-over disabled the window is kept as above, but the share is
0.

An abort (``tim_abort`` on cycle a) empties the ready queue on cycle a,
including a job presented on cycle a, so no job leaves on cycle a + 1, and
later only jobs presented after a leave. The turn on cycle a itself runs as
usual, because it was decided on the cycle before, and its job joins the
window on cycle a. A start on cycle a is accepted by the PE array and
dropped there on a + 1, when the abort reaches the array, so it returns no
result. Every context is free from a + 2. The window is empty at the start
of cycle a + 2, and results taken on cycle a + 1 or earlier return no
credit.

Queue bound
^^^^^^^^^^^

TL(t) is 0 from cycle D - 15 on, so a job at the head leaves at the latest
on D - 15, and on its first turn if that comes later. A job ahead of J in
the queue is either a job of a cut RE, which the cut removes or which leaves
on a turn by f + CUT_LAT <= T + 68, in both cases before J is presented,
or a live job whose deadline is at least two cycles before D_J:
within a symbol by the pacing, and across symbols because every kept RE of
an older symbol has its output slot at least two cycles before the first
output slot of a newer one (timing section, Overlap check and flush). By
induction over the queue order, J's first turn is at the latest
max(c_J + 2, D_J - 16), and J leaves by D_J - 15. W_MIN keeps c_J + 2 below
D_J - 16. So a job that waits for a context never holds back a later job
past D - 15, although a later job of a symbol with a larger ``need`` can
find its own erasure point passed on its first turn and leaves then as an
erasure. A job of a cut RE never holds back a live job at all. The jobs in
the queue on a cycle t therefore rotated from t - W + 160 to t - 9, with
W = L - F of the oldest symbol that has a job queued. They are P apart
within a symbol and can be two cycles apart at a boundary between symbols,
so the occupancy is at most Q(W, P) for one symbol and Q(W, P) + 1 for
several, with P the smallest of their pacings:

.. code-block:: text

   Q(W, P) = floor((W - E_TAIL - SEARCH_FIXED_LAT) / P) + 3

The strobe check keeps Q within the queue by requiring

.. code-block:: text

   (W - E_TAIL - SEARCH_FIXED_LAT) * 2^16 < (READY_QUEUE_DEPTH - 2) * P

with P in its 16.16 register form. The ready-queue check of the timing
section, (W + 96) * 2^16 <= (READY_QUEUE_DEPTH - 2) * P, is stricter than
this, and the joint checks of the younger symbols keep W + NUM_PE * 4
within 510 times each of their pacings. With several symbols the bound
reaches 511 at NUM_PE = 24 and 512 at NUM_PE = 1, counting the job that
arrives. At the default L, F and P, Q is 207 of 512. An assertion checks
that the queue is never full when a job arrives.

The budget table entry of seq is written at dispatch and read when the
result is taken. The entry of seq + 512 cannot be written before that,
because the reorder-buffer and joint checks of the timing section keep every
RE's result collection ahead of the rotation slot of the RE whose seq is 512
higher.

Result collection and E_TAIL
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

E_TAIL (144 cycles) is the time from D_k to O_k. A search is finished in
its context by D_k, and the word must be in the reorder buffer one cycle
before the read on O_k - EGRESS_LEAD. E_TAIL covers:

- the result collection, at most COLLECT_MAX = 128 cycles from the cycle
  the search is finished to the cycle the LLR unit takes the result (the
  worst-case delay of the collector in the search section),
- the LLR unit, 4 cycles,
- one cycle before the reorder-buffer read, and
- the read lead, EGRESS_LEAD = 8 cycles.

That is 141 cycles, which leaves 3 cycles of margin. The collector's round
robins are fair per PE, and a finished context can have four results of its
own PE ahead of it, which is why COLLECT_MAX is more than one cycle per
context. Its grants are registered, so a PE is picked one cycle ahead, and
the target can find one result ahead of it in its group buffer. That costs
one more pick of the output round robin, so the bound is NUM_GROUPS cycles
longer than with single registers.

Ports
^^^^^

.. list-table:: Ports of ``asd_dispatch``
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronized reset
   * - ``tim_now``
     - in
     - ``cycle_t``
     - free-running cycle count
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [NUM_SYM_TAGS]``
     - symbol table
   * - ``tim_abort``
     - in
     - 1
     - abort pulse
   * - ``tim_flush_valid``, ``tim_flush_tag``, ``tim_flush_k``
     - in
     - 1, ``sym_tag_t``, ``re_index_t``
     - overlap flush of the REs of a tag from k on
   * - ``rot_disp_job_valid``
     - in
     - 1
     - job valid
   * - ``rot_disp_job``
     - in
     - ``job_t``
     - job
   * - ``pe_disp_ctx_free``
     - in
     - NUM_PE * 4
     - context free status
   * - ``pe_llr_result_valid``
     - in
     - 1
     - a result is taken by the LLR unit
   * - ``pe_llr_result_seq``
     - in
     - ``re_seq_t``
     - its seq
   * - ``pe_llr_result_nodes``
     - in
     - ``BUDGET_W``
     - its node count
   * - ``disp_pe_start_valid``
     - out
     - 1
     - dispatch
   * - ``disp_pe_ctx``
     - out
     - ``$clog2(NUM_PE * 4)``
     - context index, pe * 4 + phase
   * - ``disp_pe_start``
     - out
     - ``pe_start_t``
     - job, budget, mode and K
   * - ``disp_egr_erase_valid``
     - out
     - 1
     - search deadline miss
   * - ``disp_egr_erase``
     - out
     - ``erasure_t``
     - its erasure record
   * - ``disp_regs_deadline_miss``
     - out
     - 1
     - deadline-miss counter increment

LLR unit
~~~~~~~~

The collector in the PE array presents at most one result per cycle on
``pe_llr_result_valid`` and ``pe_llr_result`` (``result_t``). The LLR unit
holds ``pe_llr_result_ready`` high from the second cycle after reset on, so
a result is taken on the cycle it is presented. Its word ``llr_egr_word`` is on
``llr_egr_word_valid`` exactly 4 cycles later, and ``llr_regs_nodes_valid``
with ``llr_regs_nodes`` passes the node count to the NODES counter on the
cycle the result is taken. The
scale, clip, bit order and RE count come from
``tim_sym_table[result.tag].cfg`` on the cycle the result is presented.

Arithmetic
^^^^^^^^^^

For every sorted level l below ``result.layers``, every axis a (0 for I, 1
for Q) and every label bit b below m = bits_per_axis(level_mods[l]), with
label bit 0 the most significant:

.. code-block:: text

   d     = diff[l*8 + a*4 + b]                  24-bit unsigned, LSB 2^-16
   g     = inv_noise * llr_scale                16 x 8 -> 24 bits, LSB 2^-8
   p     = d * g                                24 x 24 -> 48 bits, LSB 2^-24
   mag   = (p + 2^23) >> 24                     round half up, 25 bits
   mag   = min(mag, llr_clip)                   7 bits, 0 .. 127
   label = x_ml[l][a] ^ (x_ml[l][a] >> 1)       binary-reflected Gray, m bits
   bit   = (label >> (m - 1 - b)) & 1           hard decision of this bit
   llr   = bit ? +mag : -mag                    8-bit two's complement

A positive LLR favours bit 1. Because the rounding is applied to the
magnitude before the sign, it rounds half away from zero in the signed
result. No intermediate value overflows, and ``llr_clip`` of 0 gives all
zero LLRs. When ``result.erasure`` is set, every LLR is 0.

The difference d is lambda of the best leaf with the bit flipped less
lambda_ML, as in the max-log soft output of "Energy-Efficient VLSI Signal
Processing for Multi-Band MIMO Systems", section 6.2.2.

Labeling and packing
^^^^^^^^^^^^^^^^^^^^

The permutation is undone before packing. Sorted level l holds original
layer perm[l], and the word holds the original layers in ascending order.
Layer o has 2m bits, where m is bits_per_axis of the modulation of the level
that holds it, and its first LLR goes to byte off(o), the sum of 2m over the
original layers below o. Label bit b of axis a goes to bit position j of the
layer, and byte off(o) + j holds its LLR. ``llr_egr_word.data`` byte n is
bits 8n+7 to 8n.

.. list-table:: Bit orders (``cfg.bit_order``)
   :header-rows: 1

   * - Code
     - Order within a layer
     - Position j of label bit b, axis a
   * - 0
     - I bits, then Q bits, each most significant first
     - a * m + b
   * - 1
     - interleaved, I before Q
     - 2 * b + a
   * - 2
     - Q bits, then I bits, each most significant first
     - (1 - a) * m + b
   * - 3
     - interleaved, Q before I
     - 2 * b + (1 - a)

``keep`` has bit n set for every byte below the sum of 2m over all layers
below ``result.layers``, and data bytes at or above that sum are 0. For
four layers of 256-QAM every byte is used. The other fields of the word are
``seq``, ``tag``, ``k`` and ``erasure`` of the result, and ``last`` is set
when k equals ``re_count`` - 1.

Ports
^^^^^

.. list-table:: Ports of ``asd_llr``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronized reset
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [NUM_SYM_TAGS]``
     - symbol table
   * - ``pe_llr_result_valid``
     - in
     - 1
     - result valid
   * - ``pe_llr_result``
     - in
     - ``result_t``
     - result
   * - ``pe_llr_result_ready``
     - out
     - 1
     - high from the second cycle after reset
   * - ``llr_regs_nodes_valid``
     - out
     - 1
     - a result was taken
   * - ``llr_regs_nodes``
     - out
     - ``BUDGET_W``
     - its node count
   * - ``llr_egr_word_valid``
     - out
     - 1
     - word valid, 4 cycles after the result
   * - ``llr_egr_word``
     - out
     - ``llr_word_t``
     - packed word

Timed egress
~~~~~~~~~~~~

Reorder buffer
^^^^^^^^^^^^^^

The reorder buffer has ``ROB_DEPTH`` (512) entries, and RE sequence number
seq uses entry seq mod 512. Three sources write it, and each can write on
every cycle:

- ``llr_egr_word_valid`` with ``llr_egr_word``,
- ``rot_egr_erase_valid`` with ``rot_egr_erase`` (late sample or channel),
- ``disp_egr_erase_valid`` with ``disp_egr_erase`` (search deadline miss).

The reorder-buffer capacity check of the timing section keeps two live REs
that share an entry apart in time, so writes from different sources on one
cycle name different entries.

Each source keeps its records in a RAM of its own, so every source has its
own write port and a write never waits. A small state per entry, held in
flops, names the source that wrote the entry last and the tag of that write.

.. list-table:: Reorder-buffer storage
   :header-rows: 1

   * - Store
     - Per entry
     - Implementation
   * - entry state
     - empty, LLR word, rotation erasure or dispatcher erasure (2 bits), and
       the writer's tag (2 bits)
     - flops
   * - word records
     - seq, erasure flag, ``keep`` and data of the LLR word (305 bits)
     - two banks of 256 words chosen by bit 0 of seq, ``asd_ram_1r1w``
   * - rotation records
     - seq (16 bits)
     - ``asd_ram_1r1w``, 512 words
   * - dispatcher records
     - seq (16 bits)
     - ``asd_ram_1r1w``, 512 words

A write is taken when ``tim_sym_table[tag].valid`` is set on its cycle for
the tag it carries. It then stores its record at the entry in its source's
RAM and sets the entry state to its source and its tag. A write of a tag
whose table entry is not valid is dropped, and neither the state nor any
RAM changes. Every LLR word is written, with or without the erasure flag.
The state alone decides which record is current. A record in another
source's RAM is never read while the state names a different source,
whatever seq it holds, so the last write to an entry wins as it would in
one shared record. An old record of a flushed RE therefore cannot win over
a later write to the same entry, even when it holds the same 16-bit seq. If
two sources named the same entry on one cycle, which needs that check to be
broken, the LLR word would win over the dispatcher erasure and that over
the rotation erasure.

The state of an entry is retired (set to empty) on every cycle on which
the table entry of its writer's tag is not valid. A tag is released only
after the last output slot of its symbol, and it stays free for at least
49 cycles before another symbol holds it (see the timing section), so the
current record of an entry always belongs to the symbol that still holds
the writer's tag. On each cycle an entry takes the first of these that
applies:

#. an abort sets it to empty,
#. a read of the entry sets it to empty,
#. a write that is taken sets it to its source and tag,
#. a writer's tag that is not valid sets it to empty,
#. otherwise it keeps its state.

Read and output timing
^^^^^^^^^^^^^^^^^^^^^^

The timing unit pulses ``tim_egr_slot_valid`` with ``tim_egr_slot`` (tag,
k, seq, last) on cycle O_k - EGRESS_LEAD for every RE that is not flushed.
On that cycle the egress reads the state of entry e = seq mod 512 and the
record at e in each of the three RAMs (the word record from the bank of
bit 0 of seq).

- Hit: the state names a source and the slot's tag, that source's record
  holds exactly seq, and that source takes no write of entry e on the read
  cycle. The word is the record's data and ``keep``, or an erasure word if
  the state names an erasure source or the word record has its erasure flag
  set.
- Miss: otherwise. The word is an erasure word, and the egress pulses
  ``egr_regs_fatal`` and ``egr_tim_fatal`` on cycle O_k - EGRESS_LEAD + 1.

The read sets the entry state to empty. This wins over a write of the same
entry on the read cycle, so such a write is lost. A write on cycle c is seen
by a read on cycle c + 1 or later, and a read on cycle c sees the state as
it was before c.

The outcome of a read of RE seq on cycle c for every order of the writes to
its entry:

.. list-table:: Read outcomes
   :header-rows: 1

   * - Writes to entry e
     - Read on c
   * - the RE's own write on c - 1 or earlier, and no write since
     - hit on the RE's own record
   * - an old record of a flushed RE, then the RE's own write
     - hit on the RE's own record, whichever sources wrote them
   * - the RE's own write, then a write of another RE before c
     - miss, because the current record holds another seq or tag
   * - the RE's own write on c only
     - miss, and the write is lost
   * - the RE's own write on c + 1 or later
     - miss, and the entry holds the late record afterwards
   * - the RE's own write, then an abort on c - 1 or earlier
     - miss
   * - a record of a flushed RE with the same seq, and no write of the RE
     - miss, because the record holds another tag, or its tag was released
       and the entry retired since
   * - no write since the entry's last read or an abort
     - miss

The tag in the entry state tells apart two REs with the same 16-bit seq.
A cut RE and the RE of the cutting symbol that takes its seq carry
different tags, because both symbols hold their table entries at the
decision. Any later RE with that seq and the cut RE's tag, whether it
follows the cut directly or 65,536 sequence numbers on, belongs to a symbol
that took the tag after the cut symbol released it, and the release has
retired every entry that the cut symbol wrote last. A record of a flushed
RE therefore never makes a read hit, also when the reading RE was never
written.

A word whose search accepted no leaf (``erasure`` set in the LLR word) is
an erasure word too, and so is every word read from an erasure record.
An erasure word has all-zero data, the erasure flag, and ``keep`` formed
from the symbol's configuration (``cfg.layers`` and ``cfg.mods``, one byte
per label bit) as in the LLR unit. Every word carries ``tuser`` =
{erasure, ``tim_sym_table[tag].symbol``, k} and ``tlast`` = last of the
slot.

The word is offered to the output FIFO on cycle O_k - 1. The FIFO holds up
to ``EGRESS_FIFO_DEPTH`` (64) words, counting the one presented on
``m_axis_llr``. A word offered on cycle c is held from cycle c + 1 on, and a
word taken on cycle c (``tvalid`` and ``tready`` high) is no longer held on
cycle c + 1.

- If the FIFO holds no word on cycle O_k - 1, ``m_axis_llr_tvalid`` is high
  with this word on exactly O_k.
- If it holds fewer than 64 words, the word leaves after those ahead of it.
- If it holds 64 words, the word is dropped and ``egr_regs_drop`` is high
  on cycle O_k - 1. The registers keep the sticky overflow error and
  raise the interrupt.

Writes on the read cycle
^^^^^^^^^^^^^^^^^^^^^^^^

The third condition of a hit is there because the RAM's output for an
address written on the same cycle is undefined. Let r = O_k - EGRESS_LEAD
be the read cycle of RE k. Every RE that is not flushed or aborted is
written exactly once, by one of the three sources, and within the
specification that write comes well before r:

.. list-table:: Latest write of RE k
   :header-rows: 1

   * - Source
     - Latest cycle
     - From
   * - rotation erasure
     - R_k + 9 = r - (W - 17), at most r - 175
     - rotation timeline, W >= W_MIN = 192
   * - dispatcher erasure
     - before D_k - SEARCH_FIXED_LAT, at most r - 149
     - queue bound of the dispatcher, D_k = O_k - E_TAIL
   * - LLR word
     - D_k + COLLECT_MAX + 4 = r - 4
     - search finished by D_k, collection, LLR unit

The other writes that can reach entry e are those of the REs whose seq
differs from k's by a multiple of 512, and of the cut and aborted REs:

- The RE 512 places earlier is written before its own read, which comes
  before r.
- The RE 512 places later is first written on its R + 9, after r, by the
  reorder-buffer and joint checks of the timing section.
- A cut RE writes by T + 57 of the cutting strobe, and the first read of
  the cutting symbol is on T + L - 8 >= T + 248. A cut RE with a seq 512
  higher than a kept RE is written after that RE's read, as above.
- An aborted RE writes on a + 5 at the latest (``tim_abort`` on a, an
  LLR word taken from the collector's output buffer on a + 1), and no slot of an aborted
  symbol is pulsed after a. A symbol strobed on a or later has its first
  read 248 cycles or more after its strobe.

So in operation within these limits no write reaches an entry on its read
cycle, and the third condition never turns an RE that was searched in time
into an erasure. It acts only when a source writes later than its timeline
allows, for example an LLR word whose search ended after D_k. The read
misses in any case, because the word is not there before r, so the word
leaves as an erasure and the block aborts.

Beyond the reorder-buffer capacity bound (W above 58,554 with symbols
shorter than 512 REs) the RE 512 places later could also write the entry
before r, but a strobe with such a window is ignored (``W_MAX``, see
Sequence numbers across a cut in the timing section).

Aborts and flushes
^^^^^^^^^^^^^^^^^^

A flushed RE gets no slot pulse and therefore never leaves. An abort
(``tim_abort`` on cycle a) sets every entry state to empty on cycle a. This
wins over the writes of cycle a, so a read on cycle a + 1 or later finds
only writes made after a, and a read on cycle a still sees the entry as it
was before. Words already read, and words in the FIFO, still
leave. A miss asks for an abort but its own erasure word still leaves on
O_k.

A record that a cut or aborted RE wrote stays in its entry until the entry
is read or written again or the RE's tag is released. It never makes a read
hit, because its tag is not that of any later RE with the same seq until the
release has retired it.

Counters
^^^^^^^^

.. list-table:: Egress pulses to the registers
   :header-rows: 1

   * - Port
     - High on the cycle
   * - ``egr_regs_word``
     - a word is taken on ``m_axis_llr``
   * - ``egr_regs_erasure``
     - an erasure word enters the FIFO (O_k - 1)
   * - ``egr_regs_drop``
     - a word finds the FIFO full (O_k - 1)
   * - ``egr_regs_fatal``
     - after a read that missed

Ports
^^^^^

.. list-table:: Ports of ``asd_egress``
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronized reset
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [NUM_SYM_TAGS]``
     - symbol table
   * - ``tim_abort``
     - in
     - 1
     - abort pulse
   * - ``tim_egr_slot_valid``
     - in
     - 1
     - read pulse, O_k - EGRESS_LEAD
   * - ``tim_egr_slot``
     - in
     - ``re_slot_t``
     - RE to read
   * - ``llr_egr_word_valid``
     - in
     - 1
     - LLR word valid
   * - ``llr_egr_word``
     - in
     - ``llr_word_t``
     - LLR word
   * - ``rot_egr_erase_valid``
     - in
     - 1
     - rotation erasure valid
   * - ``rot_egr_erase``
     - in
     - ``erasure_t``
     - rotation erasure
   * - ``disp_egr_erase_valid``
     - in
     - 1
     - dispatcher erasure valid
   * - ``disp_egr_erase``
     - in
     - ``erasure_t``
     - dispatcher erasure
   * - ``m_axis_llr_tvalid``
     - out
     - 1
     - output word valid
   * - ``m_axis_llr_tready``
     - in
     - 1
     - output word ready
   * - ``m_axis_llr_tdata``
     - out
     - 256
     - 32 LLRs
   * - ``m_axis_llr_tkeep``
     - out
     - 32
     - used bytes
   * - ``m_axis_llr_tuser``
     - out
     - 17
     - erasure, symbol index, k
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - last RE of the symbol
   * - ``egr_tim_fatal``
     - out
     - 1
     - abort request after a miss
   * - ``egr_regs_word``, ``egr_regs_erasure``, ``egr_regs_drop``,
       ``egr_regs_fatal``
     - out
     - 1 each
     - counter pulses above

Write buffer bound
^^^^^^^^^^^^^^^^^^

We use two-port banks because a one-port bank with a small write buffer
can lose a word. With reads first, the buffer of a one-port bank grows by
one word on every cycle on which the bank is read while a word for it
arrives, and shrinks only on a cycle with neither. The worst case comes
from the rates:

- the LLR unit writes at most one word per cycle into the word banks,
  and erasure records go to RAMs of their own;
- the searches of one parity can end together, for example hard REs of
  one parity after a run of easy REs has filled the budget pool, so their
  shares shrink alike, and the collector can then hand over their results
  on every cycle for as long as it has some waiting, which is up to
  NUM_PE * 4 = 96 results and more when further searches end meanwhile;
- the slot reads alternate banks except at a symbol boundary, so one bank
  is read about once every 2P cycles (once in 4 at P = 2.0).

A run of 96 words for one bank at P = 2.0 meets about 24 reads of that
bank, and a longer run meets more. An eight-word buffer overflows after
about 32 cycles of such a run, and a buffer sized for the whole run would
need well over 24 words of 305 bits in each bank. The two-port banks take
every word on the cycle it arrives, so no word can be lost.

The record RAMs add no drain time. A record written on cycle c is read
from its RAM by a read on c + 1 or later, as the entry state is, so the
egress needs nothing in E_TAIL beyond the one cycle and the read lead that
the E_TAIL budget of the dispatcher section already holds. A bound checker
asserts that every write goes into its source's RAM and the entry state on
its arrival cycle.

Test vectors
~~~~~~~~~~~~

The unit tests of the dispatcher and the LLR unit replay files that the
reference model writes. Values are lowercase hexadecimal padded to the full
width of their record, most significant digit first, or decimal where the
table says so. Fields are separated by single spaces.

``dv/model/gen_vectors.py llr --seed <s> --count <n> --out <file>`` writes
one result per line:

.. list-table:: LLR vector line
   :header-rows: 1

   * - Field
     - Format
   * - packed ``result_t``
     - hexadecimal
   * - ``llr_scale``
     - hexadecimal, 2 digits
   * - ``llr_clip``
     - decimal
   * - ``bit_order``
     - decimal
   * - ``re_count``
     - decimal
   * - expected packed ``llr_word_t``
     - hexadecimal, 80 digits

The lines cover every modulation on every level, mixed modulations, every
bit order, one to four layers with random permutations, erasure results,
differences of 0 and 2^24 - 1, and 1/sigma^2 of 0, 1 and 0xFFFF, so both
saturation and zero are reached.

``dv/model/gen_vectors.py dispatch --seed <s> --case <name> --out <file>``
writes a port-level run of the dispatcher with ``NUM_PE`` = 2 (eight
contexts), so contexts are scarce. The search array is replaced by a
stand-in. A job carries its own node count n (the visits its search would
take without a limit). A start on cycle t with budget B visits
min(n, B) nodes, and its result is ready on cycle t + 4 min(n, B) + 12. The
stand-in hands over at most one result per cycle, the earliest ready first
and the lowest context index among equals, and a context shows free again
from the cycle after its result is handed over. On an abort pulsed on cycle
a the stand-in follows the abort rows of the flush and abort table in the
search section. It takes a start on a and drops it, hands over on a + 1 only
a result that was ready on a, and frees every context from a + 2. Cycle
numbers equal ``tim_now``.

.. list-table:: Dispatch vector lines, in cycle order
   :header-rows: 1

   * - Line
     - Fields (decimal unless noted)
     - Meaning
   * - ``cfg``
     - tag, allowance, floor, cap, window, shift, carry, mode, K
     - configuration of a tag for the whole run
   * - ``entry``
     - cycle, tag, valid, seq_base, live_limit
     - table entry state from the cycle on
   * - ``job``
     - cycle, seq, tag, k, deadline, layers, n
     - ``rot_disp_job_valid`` on the cycle
   * - ``free``
     - cycle, mask (hexadecimal, 2 digits)
     - ``pe_disp_ctx_free`` from the cycle on
   * - ``result``
     - cycle, seq, nodes
     - ``pe_llr_result_valid`` on the cycle
   * - ``abort``
     - cycle
     - ``tim_abort`` on the cycle
   * - ``flush``
     - cycle, tag, k
     - ``tim_flush_valid`` with ``tim_flush_tag`` and ``tim_flush_k`` on the
       cycle
   * - ``dispatch``
     - cycle, seq, context, budget
     - expected start
   * - ``erase``
     - cycle, seq
     - expected erasure
   * - ``end``
     - cycle
     - last cycle of the run

Every start and erasure of the design must match a ``dispatch`` or
``erase`` line exactly, and there must be no others. The cases are
``random`` (mixed node counts, carry-over on), ``easy_hard`` (a run of
REs with n of 20 followed by a run with n of 400, at one job every two
cycles), ``tight`` (deadlines that leave time limits below the need for
some jobs), ``flush`` (a live limit lowered while jobs of the tag are
queued, with its flush pulse, and a tag reused with a new seq_base),
``cut`` (about 400 queued jobs of a tag waiting for two free contexts, its
tail cut behind the head and removed at once across the seq wrap, then the
cutting symbol's jobs, which are erased if they wait behind the cut jobs),
``cut_tags`` (three tags flushed on consecutive cycles that empty the queue,
with turns of range jobs on f + 1 and f + 2, then two tags cut behind kept
jobs that leave on every cycle from f to f + 3), ``cut_edge`` (first turns
of range jobs on f + 1, f + 2 and f + 3, cut ranges of 729 and 819 seqs
holding every queued job, one across the seq wrap, a cut point beyond the
newest seq with kept jobs arriving right after f, and a range whose jobs
have all left, followed at once by jobs of the cutting symbol), ``abort``
(an abort with jobs queued and searches in flight), ``abort_ready`` (an
abort on a cycle a that leaves a result with unused nodes ready behind its
hand-over, so the result is handed over on a + 1 and returns no credit,
while a job of a new symbol leaves by a + 4), ``nocarry`` (carry-over
disabled) and ``need`` (every job has a time limit of exactly its need on
its first turn and is dispatched with that budget, or one less and is
erased). When the range of a flush on f holds a queued job, no cut case
presents a job after f until 21 cycles after the last pulse of its decision.

The cases of the budget window are:

- ``expire``: easy REs, two hard REs within N REs of them that take a
  share, twelve REs of a tag whose CAP equals A, then hard REs that get no
  share. The former surplus capped at A * N gives at least one of the late
  hard REs a larger budget.
- ``credit_leave``: A = 80, N = 4 and s = 0, with arrival gaps that land
  credits on the cycle their own entry leaves, at least ten times.
- ``credit_clear``: two tags that differ in A alternate, and the first job
  of each block leaves on the cycle the credit of the last job of the
  block before lands. The run ends with an abort pulsed the cycle before
  such a credit.
- ``first_after_clear``: 32 credited entries of 190 nodes (S = 6,080),
  then a job with A = 40 that is dispatched on the clear cycle, and the
  same before an abort, each with a budget of 40.
- ``mode_change``: blocks of two tags with A = 24, N = 16 and A = 60,
  N = 4, switched with a full window and searches in flight, some jobs
  erased.
- ``carry_toggle``: blocks of two tags that differ only in carry-over.
- ``abort_full``: an abort on a cycle with a dispatch and a full window of
  8, with a result of a window entry handed over one or two cycles before.
- ``flush_inflight``: the live limit of a tag is lowered while at least
  three of its searches are in flight. In this case the stand-in drops, at
  the end of the cycle on which the limit falls, every search of that tag
  at or past the new limit, including one started on that cycle, and
  frees its context from the next cycle. The entries of those searches
  leave the window without a credit.
- ``n1``: N = 1 with random gaps.
- ``nmax``: N = 255, first with A = 511 until every balance is 510 and S
  = 130,050, then with A = 0 and a FLOOR of 256 until S = -65,280.

The generator stops with an error when the run of a case does not hold
the situation it is written for.

Proofs
~~~~~~

We prove the dispatcher and the egress with SymbiYosys at small sizes, by
bounded model checking from reset and, for some properties, without a bound.
Each harness in ``formal/`` drives every
input freely within the rules that this section gives for the other units,
and each property is a one-expression assertion there. The same properties
are written as concurrent assertions in the bound checkers, which run in
every unit test.

The properties, the assertions that repeat them in the bound checkers, and
the depth and result of each proof are listed in the formal proofs section
of the verification plan.

An earlier version of the ready queue failed the dispatcher proof at depth
17. A job that arrived while a RAM read was in flight went into the RAM and
reached the head one cycle late. The queue now serves the word in flight
directly and puts such an arrival into the prefetch buffer behind it, and
the directed stream case of the unit test repeats the failing sequence.
