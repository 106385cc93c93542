Timing and error control
------------------------

The timing unit (``asd_timing``) turns each symbol strobe into a symbol
table entry and then, cycle by cycle, into the slot pulses that pace the
rest of the block. It checks the configuration of every strobe, binds the
symbol to a channel bank, cuts older symbols that the new timeline would
overlap, and carries out aborts. All of it is integer arithmetic on the
free-running cycle counter ``tim_now``.

Cycle counter and strobe time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tim_now`` is a 32-bit counter. It is 0 on the first cycle after the
synchronized reset is released and increments by one every cycle, wrapping
at 2^32. With ``rst_n`` high from cycle r, the synchronized reset is
released on cycle r + 2, so ``tim_now`` is 0 on cycle r + 2. All cycle
arithmetic below is modulo 2^32, and a difference is read as a signed
32-bit number.

T is the value of ``tim_now`` on the cycle on which ``sym_strobe`` is
sampled high while ``ENABLE`` is set. A strobe while the block is in reset
or while ``ENABLE`` is clear has no effect at all. It takes no tag, commits
no configuration and moves no counter.

A strobe sampled while enabled is either refused or accepted. It is refused
when one of these holds:

- the previous accepted strobe was sampled less than 49 cycles earlier
  (T - T_prev <= 48, the check of the previous strobe is still running);
- no symbol table entry is free.

A refused strobe creates no entry and commits no configuration. It sets
``STROBE_REFUSED`` and increments the refused-strobe counter. Every other
strobe is accepted. An accepted strobe commits the staged configuration if
it is armed (see the register section) and takes a tag.

The beats of a refused strobe belong to no tag. The timing unit keeps one
bit per symbol index (``tim_ing_refused``), which a refused strobe sets and
an accepted strobe clears, both from T + 1. While the bit of index s is set,
the ingest unit drops every beat that carries s and counts it in
PAST_LIMIT, even when an older table entry carries s (see the beat rules of
the ingest section). Such a beat is never written into the RE buffer and
never moves the sequence state of a tag, so it is never taken as a sample
of the next symbol. The source must send the last beat of a refused symbol
before it strobes the same index again, because the beats that follow an
accepted strobe belong to it.

Symbol table
~~~~~~~~~~~~

The table has four entries (``sym_entry_t``), one per two-bit symbol tag,
and is broadcast to every unit as ``tim_sym_table``.

- Tag allocation. Tags are scanned in the order last+1, last+2, last+3,
  last (modulo 4), where last is the tag of the previous accepted strobe,
  and the first free one is taken. After reset, last is 3, so the first
  strobe takes tag 0. An entry is free when it is not valid and not
  reserved by a running check.
- Visibility. The entry of a strobe sampled at T is written on the edge
  that ends cycle T + 48 and is visible from T + 49 (``STROBE_CHECK_CYCLES``
  is 48). Until then no unit can attribute a beat to the symbol.
- Contents. ``strobe_time`` is T, ``slot`` and ``symbol`` are ``sym_slot``
  and ``sym_index`` at T, ``cfg`` is the active configuration on cycle T + 1
  (so it already holds a commit made by this strobe), and ``input_lead`` is
  the INPUT_LEAD register on cycle T + 1.
- Sequence base. ``seq_base`` is a running 16-bit RE sequence number. The
  first accepted symbol after reset has base 0. A symbol that is accepted
  and not ignored takes the next base and advances it by its RE count
  (``cfg.re_count``). When its decision cuts older symbols, it takes instead
  the sequence number of the first RE it cuts, so that the numbers run on
  without a gap over the REs that are kept (see Sequence numbers across a
  cut). An ignored symbol gets the next base and does not advance it. An
  abort does not move the base.
- Live limit. ``live_limit`` is the number of REs that can still leave: the
  RE count for a normal symbol, the first flushed k after an overlap flush,
  and 0 for an ignored symbol or after an abort. It only decreases.
- Release. An accepted symbol's entry is released (``valid`` falls) on
  cycle T + L + floor((re_count - 1) * P) + 1, the cycle after the output
  slot of its last RE as scheduled at the strobe. A flush or an abort does
  not bring the release forward, so every unit has dropped the tag's items
  long before the tag is reused. An ignored entry is released on
  T + 16,384 (``IGNORED_HOLD``), which outlasts the beats of any symbol.

A unit that holds items tagged with a symbol must discard every item whose
k is at or past that tag's live limit, and must have done so before the
entry is released.

Strobe checks
~~~~~~~~~~~~~

The checks run on the snapshot ``cfg`` and F = ``input_lead``. L, F and P
below are the snapshot's ``latency``, ``input_lead`` and ``pacing``, and
W = L - F as a signed 17-bit number. A strobe that fails any check in this
table is ignored (invalid configuration).

.. list-table:: Configuration checks at a strobe
   :header-rows: 1

   * - Check
     - Passes when
   * - layers
     - 1 <= layers <= 4
   * - ports
     - 2 <= ports <= 8 and layers <= ports
   * - group size
     - group_size is 4, 6 or 12 (code 3 fails)
   * - RE count
     - 1 <= re_count <= 3,276
   * - pacing
     - P >= 0x0002_0000
   * - input lead
     - F >= 64 (``F_MIN``)
   * - search window
     - 192 <= W <= 58,554 (``W_MIN``, ``W_MAX``)
   * - ready queue
     - (W + 96) * 65,536 <= (READY_QUEUE_DEPTH - 2) * P
   * - reorder buffer
     - (W + 96) * 65,536 <= (ROB_DEPTH - 2) * P
   * - joint
     - (W_e + 96) * 65,536 <= (ROB_DEPTH - 2) * P for every older entry e
       that is valid, not ignored and has a live limit above 0 on cycle
       T + 4, with W_e = e.L - e.F
   * - K-best size
     - search_mode is DF, or 1 <= kbest_k <= 8
   * - floor
     - floor_nodes >= need, with need = max(1, layers - 1) in DF and
       kbest_k * max(1, layers - 1) in K-best
   * - cap
     - cap_nodes <= 256 and cap_nodes >= floor_nodes
   * - LLR clip
     - llr_clip >= 1
   * - bank counts
     - the bound load is a descriptor miss, or its layer and port counts
       equal layers and ports

The constant 96 is NUM_PE * 4 for the default build of 24 PEs. Both depths
are 512, so the capacity checks read (W + 96) * 65,536 <= 510 * P, and the
product 510 * P equals (P << 9) - (P << 1). At the default settings
(W = 896, P = 3.625) the largest legal W is 1,752. At P = 2.0 it is 924.

The checks keep the result collection of every RE ahead of the rotation
slot of the RE 512 places later, which the dispatcher's budget table needs.
A result is taken by the LLR unit by D_k + COLLECT_MAX = R_k + W - E_TAIL +
COLLECT_MAX (the worst-case delay of the search section). COLLECT_MAX is
less than E_TAIL + NUM_PE * 4 for every NUM_PE from 1 to 24, so the result
is taken before R_k + W + NUM_PE * 4, and the check places that cycle
before R_(k+510).

The joint check carries the same bound across the boundary between two
symbols, where the RE 512 places later belongs to the newer symbol (see
Sequence numbers across a cut). It fails only when the new pacing is below
an older symbol's pacing and that symbol's W is near its own limit. At
W <= 924 it always passes, because P >= 2.0.

F_MIN covers the 48-cycle check, the bind and the rotation unit's read of
group 0 ahead of R_0. W_MIN keeps the output slot of every RE behind its
rotation slot by more than E_TAIL, so an erasure written at R_k always
reaches the reorder buffer before O_k - EGRESS_LEAD. At W = W_MIN a job's
time limit on its first turn (R_k + 11) is 6 nodes.

Overlap check and flush
~~~~~~~~~~~~~~~~~~~~~~~

An accepted strobe that is neither ignored nor aborted during its check is
also checked against every older entry e that is valid, not ignored and has
a live limit above 0 on cycle T + 48, and is not released on T + 49.
With the new symbol's first slots R_0 = T + F and O_0 = T + L, and e's first
slots e.R_0 = e.T + e.F and e.O_0 = e.T + e.L:

.. code-block:: text

   dR = R_0 - e.R_0 - 2                      (signed 32-bit)
   dO = O_0 - e.O_0 - 2                      (signed 32-bit)
   d  = min(dR, dO)
   if d < 0:
       kf = 0
   else:
       m = 0
       for b in 12 downto 0:                 # 13 steps, one per 3 cycles
           c = m + 2^b
           if (c * e.P) >> 16 <= d:
               m = c
       kf = m + 1
   kf = min(kf, e.live_limit)

RE k of e is kept exactly when both of its slots are at least two cycles
before the new symbol's first slots (R_k <= R_0 - 2 and O_k <= O_0 - 2), so
kf is the first flushed k. If kf is below e's live limit, e's live limit
becomes kf, a flush of (e's tag, kf) is issued, ``FLUSH`` is set and the
flush counter is incremented by one. A symbol that is cut this way keeps its
REs 0 to kf - 1, and they leave on their normal cycles. An RE at or past kf
gets no further slot pulse and never leaves.

P >= 2 keeps the slots of one symbol at least two cycles apart, and this
rule keeps consecutive symbols apart, so at most one rotation slot and one
egress slot are pulsed on any cycle.

The default pacing never flushes at NR strobe spacing. With RE count 3,276
and P = 3.625 the last slot of a symbol is 11,871 cycles after its first, so
a strobe 11,880, 11,881 or 12,054 cycles later gives d = 11,878, 11,879 or
12,052, which is above 11,871, and kf equals the RE count.

Sequence numbers across a cut
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reorder buffer and the dispatcher's budget table have 512 entries
addressed by seq mod 512. The capacity checks keep every use of an entry by
an RE ahead of the first use by the RE whose seq is 512 higher. Within a
symbol that RE is 512 places later on the same timeline. Across symbols it
is so only while the numbers of the kept REs run without a gap, which is
why a symbol that cuts takes the seq of the first RE it cuts.

With the numbers of all cut REs counted instead, a new symbol B that cuts
fewer than 512 REs of A would give its RE i the seq of A's kept RE
re_count - 512 + i. That RE rotates only about (511 - c) * P cycles ahead of
B's RE i when c REs are cut, so B's first write lands in the entry before
A's RE is read and the read misses.

The base of a cutting symbol is the smallest e.seq_base + kf over the
entries e that its decision cuts, smallest as counted from the next base
backwards. At most three older entries are valid and not ignored at a
decision, so these values lie less than 3 * 3,276 below the next base and
the 16-bit distance back orders them. The oldest cut entry gives the
smallest value, since every younger symbol was numbered after its kept
REs. The next base becomes that base plus B's RE count.

B's RE i and A's RE kf - 512 + i then share an entry. A's RE is kept, its
slots are at least two cycles before B's first slots, and the 511 - i REs of
A after it are paced by P_A, so R_i(B) - R_(kf-512+i)(A) > (511 - i) * P_A
+ i * P_B >= 511 * min(P_A, P_B). The reorder-buffer check of A and the
joint check of B keep W_A + NUM_PE * 4 within 510 * min(P_A, P_B), so A's RE
has its result taken and its word read before B's RE rotates.

Symbols shorter than 512 REs can put several boundaries between two REs X
and Y whose seq differs by 512, and a boundary can be as short as two
cycles. Every symbol from X's to Y's still holds its table entry at the
decision of Y's symbol, because its output follows X's, so at most three
boundaries lie between them. Each costs at most P_min - 1 cycles against the
pacing, so R_Y - R_X > 509 * P_min + 2. The reorder-buffer check of X's
symbol and the joint checks of the later ones keep W_X + 96 at or below
510 * P_min. X's word is read on R_X + W_X - 8 and Y's first write is on
R_Y + 9, so the read stays ahead of the write for W_X up to 58,554, and the
result taken by R_X + W_X - 16 stays ahead of Y's dispatch as well. This is
``W_MAX`` of the search-window check. A larger W would need P above 115,
and its strobe is ignored, so the bound holds for every symbol that gets
slots.

B's RE i now carries exactly the seq of A's cut RE kf + i. A cut RE that
was rotated before the decision may still have items in flight, and every
one of them reaches the reorder buffer and the budget table by T + 57:

- the rotation unit judges an RE by the live limit on R_k + 8, so a cut RE
  gives its job or erasure on T + 49 at the latest;
- the dispatcher judges a turn by the table on the cycle before, so a cut
  job is erased (one write on that cycle) or started on T + 49 at the
  latest;
- the flush pulse comes on T + 52 at the latest, and the PE array drops
  every matching context and collection register one cycle later. A result
  of a cut RE that reaches the output buffer is taken by T + 53, so the
  last LLR word of a cut RE reaches the reorder buffer on T + 57.

B's REs write first on R_0 + 9 >= T + F_MIN + 9 = T + 73 (an erasure or a
job) and reach the budget table by a dispatch on R_0 + 11 at the earliest.
The last write of an entry wins, so B's own record is the one its read
finds. A stale record of a cut RE is never read, because a cut RE gets no
egress slot.

Strobe pipeline
~~~~~~~~~~~~~~~

The check takes a fixed 48 cycles after the strobe. Every product in it is
split into 13 x 16-bit partial products, and no pipeline stage holds more
than one add.

.. list-table:: Strobe pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - T
     - strobe sampled, refusal decided and recorded for its symbol index,
       tag reserved, commit of an armed staged set
   * - T + 1
     - snapshot of the active configuration and F
   * - T + 2 to T + 4
     - configuration checks, span floor((re_count - 1) * P), overlap
       distances, joint check on T + 4
   * - T + 5 to T + 44
     - overlap search, one engine per older entry
   * - T + 8
     - bind request (reload strobes that passed the checks so far)
   * - T + 8 to T + 40
     - bind answer taken
   * - T + 41
     - bank counts compared
   * - T + 45 to T + 46
     - search results registered and compared with the live limits
   * - T + 47
     - sequence base of the new symbol if it cuts
   * - T + 48
     - decision: entry written, older live limits lowered, slot generators
       started, next base advanced
   * - T + 49 + j
     - flush pulse for the entry of tag j, if it was cut

The new symbol's first ingest deadline is T + F - 8 >= T + 56, after its
entry appears. Lowered limits are visible from T + 49. An RE cut for the
rotation timeline has its ingest deadline and rotation slot at or after
R_0 - 9 >= T + 55, and an RE cut for the output timeline has its egress
slot at or after O_0 - 1 - EGRESS_LEAD, so neither gets the slot that cut
it. An RE cut for the output timeline alone may already have been rotated,
and the units drop it by the live limit.

Slot generation
~~~~~~~~~~~~~~~

Each tag has three generators: rotation, egress and ingest deadline. Each
holds the next k, the next slot cycle and a 16-bit fraction. At the decision
they start with k = 0, fraction 0 and next cycle T + F (rotation),
T + L - EGRESS_LEAD (egress) or T + F - X_ING (ingest deadline). A generator
fires on the cycle ``tim_now`` equals its next cycle while k < live limit.
On a fire the fraction gets P[15:0] added, and the next cycle gets P[31:16]
plus the carry, so the n-th fire is on base + floor(n * P) exactly.

.. list-table:: Slot outputs
   :header-rows: 1

   * - Output
     - Pulse for RE k of tag t
   * - ``tim_rot_slot_valid`` and ``tim_rot_slot``
     - on R_k
   * - ``tim_egr_slot_valid`` and ``tim_egr_slot``
     - on O_k - EGRESS_LEAD (O_k - 8)
   * - ``tim_ing_expired[t]``
     - becomes k + 1 on R_k - X_ING + 1

A slot record (``re_slot_t``) holds the tag, k, the sequence number
(``seq_base + k`` modulo 2^16) and ``last``, which is set when k + 1 equals
the live limit on the cycle of the pulse. ``tim_ing_expired[t]`` is the
number of REs of tag t whose ingest deadline has passed. A beat for RE k of
tag t is late if it is accepted on a cycle on which k <
``tim_ing_expired[t]``. The count is 0 after the decision, reads 0 while the
entry is not valid and never passes the live limit.

Channel binding
~~~~~~~~~~~~~~~

A symbol is bound to a channel bank at its decision. A strobe reloads when:

- its configuration is per symbol (``per_slot`` clear), or
- it is per slot and no slot load is held for its ``sym_slot``.

A strobe that passed every check except bank counts and reloads sends one
bind request on T + 8 with its tag, slot and symbol. In per-slot mode the
request names symbol 0 whatever ``sym_index`` is, because the slot's
descriptor names symbol 0. The channel fetch unit answers once within 32
cycles with the bank and either a hit (with the load's layer and port
counts) or a descriptor miss. A request without an answer by T + 40 counts
as a miss and fails an assertion.

.. list-table:: Bind handshake
   :header-rows: 1

   * - Signal
     - Dir at timing
     - Meaning
   * - ``tim_bind_valid``
     - out
     - one-cycle request
   * - ``tim_bind_tag``
     - out
     - tag of the new symbol
   * - ``tim_bind_slot``
     - out
     - slot number
   * - ``tim_bind_symbol``
     - out
     - symbol index, 0 in per-slot mode
   * - ``fetch_tim_bind_valid``
     - in
     - one-cycle answer
   * - ``fetch_tim_bind_hit``
     - in
     - a descriptor matched
   * - ``fetch_tim_bind_bank``
     - in
     - bank of the load
   * - ``fetch_tim_bind_layers``
     - in
     - layer count of the load
   * - ``fetch_tim_bind_ports``
     - in
     - port count of the load

A per-slot strobe that does not reload takes the held load (bank, miss flag
and counts) without a request. The held load starts at the decision of the
first per-slot strobe of a slot that reloads, even if that strobe is then
ignored for its bank counts. A strobe that fails any other check sends no
request and leaves the held load as it is, so the next per-slot strobe of
the slot reloads and binds symbol 0. The held load is kept through ignored
strobes and aborts. It ends at the decision of a strobe that reloads for
another slot or of a per-symbol strobe that passed its checks. ``tim_hold_valid`` and
``tim_hold_bank`` show it, so the channel store keeps that bank.

An ignored entry that sent no request has bank 0 and ``channel_miss`` set.
On a miss the entry has ``channel_miss`` set, every group of the symbol is
treated as invalid and its REs leave as late-channel erasures. The miss
raises ``DESC_MISS`` and the descriptor-miss counter, for the reloading
strobe only. A bank whose only symbols are ignored or have live limit 0 is
free for the writer once no held load names it.

Abort
~~~~~

An abort comes from a write of CTRL.ABORT or from a fatal error
(``egr_tim_fatal``, a reorder-buffer entry missing or stale at read). Let A
be the cycle on which the timing unit samples it. A software abort is
sampled on the cycle after the APB access phase of the write.

- Every entry valid on A, and every symbol whose strobe was sampled before A
  and is still in its check, gets live limit 0 (flushed from k = 0).
- ``tim_abort`` is pulsed on A + 1, and the limits read 0 from A + 1. No
  slot of a flushed tag is pulsed from A + 1 on, and its
  ``tim_ing_expired`` count reads 0.
- ``ABORT`` is set, and ``FATAL`` as well for a fatal error.
- Every unit must drop the items of the flushed tags within 1,024 cycles
  (``ABORT_DRAIN_CYCLES``) and must have killed its search contexts by then.
- A strobe sampled on A or later is processed in full. It takes a free tag,
  and it is not touched by the abort.

Entries keep their release time, so after an abort the tags come free on
their usual cycles. At NR strobe spacing at most two entries are valid at
once, so a strobe that follows an abort finds a free tag unless ignored
strobes hold the other two.

Reset
~~~~~

Reset empties the symbol table, stops every slot generator and overlap
search, drops the held per-slot load and the refused symbol indices, sets
the sequence base to 0 and last to 3. A strobe sampled on the first cycle
after the release (T = 0) is handled like any other, although in the block
``ENABLE`` is set from cycle r + 4 at the earliest.

Only the cycle counter, the strobe acceptance state (the running check, its
step, the last tag, the refused indices and the tag, time, slot and symbol of
the pending strobe) and the abort and refused pulses take their reset from
``rst_n``. The rest takes it from a flop that releases one cycle after
``rst_n``. None of it can change on the first cycle after the release,
because no check is running and no entry, generator or search is active.
The earliest write to it is the configuration snapshot of a strobe at
T = 0, on the edge that ends T + 1, so the later release is not seen at the
ports.

Errors recorded by the timing unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Recorded as
   * - invalid configuration at a strobe
     - entry with ``ignored`` set and live limit 0, previous symbols
       continue, no flush
     - ``CFG_ERROR`` status, config-error counter
   * - strobe during a check or with no free tag
     - strobe refused, its beats dropped by the ingest unit
     - ``STROBE_REFUSED`` status, refused counter, PAST_LIMIT counter for
       each beat
   * - new timeline overlaps an older one
     - older REs from kf on flushed
     - ``FLUSH`` status, flush counter (one per cut symbol)
   * - reload strobe with no matching descriptor
     - ``channel_miss``, every RE a late-channel erasure
     - ``DESC_MISS`` status, descriptor-miss counter
   * - software abort or fatal error
     - every in-flight symbol flushed
     - ``ABORT`` status, ``FATAL`` status for a fatal error

Every accepted symbol that is not ignored is counted in SYMBOLS, whether or
not it is flushed later.

Module ports
~~~~~~~~~~~~

``asd_timing`` has one parameter, ``NUM_PE`` (default 24), which sets the
constant of the capacity checks to ``NUM_PE * 4`` cycles.

.. list-table:: Ports of ``asd_timing``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronized reset
   * - ``sym_strobe``, ``sym_slot``, ``sym_index``
     - in
     - 1, 8, 4
     - symbol strobe from the top level
   * - ``regs_tim_cfg``
     - in
     - ``sym_cfg_t``
     - active configuration
   * - ``regs_tim_input_lead``
     - in
     - 16
     - F
   * - ``regs_tim_enable``
     - in
     - 1
     - CTRL.ENABLE
   * - ``regs_tim_abort``
     - in
     - 1
     - software abort pulse
   * - ``tim_regs_commit``
     - out
     - 1
     - accepted strobe, combinational on T
   * - ``tim_regs_idle``, ``tim_regs_live``
     - out
     - 1, 4
     - status
   * - ``tim_regs_cfg_error``, ``tim_regs_refused``, ``tim_regs_desc_miss``,
       ``tim_regs_flush``, ``tim_regs_abort``, ``tim_regs_symbol``
     - out
     - 1 each
     - event pulses for counters and interrupts
   * - ``egr_tim_fatal``
     - in
     - 1
     - fatal error pulse
   * - ``tim_bind_*``, ``fetch_tim_bind_*``
     - out, in
     - see the bind table
     - channel binding
   * - ``tim_hold_valid``, ``tim_hold_bank``
     - out
     - 1, 1
     - held per-slot load
   * - ``tim_now``
     - out
     - ``cycle_t``
     - cycle counter
   * - ``tim_sym_table``
     - out
     - ``sym_entry_t`` x 4
     - symbol table
   * - ``tim_rot_slot_valid``, ``tim_rot_slot``
     - out
     - 1, ``re_slot_t``
     - rotation slot
   * - ``tim_egr_slot_valid``, ``tim_egr_slot``
     - out
     - 1, ``re_slot_t``
     - egress slot
   * - ``tim_ing_expired``
     - out
     - 13 x 4
     - expired ingest deadlines per tag
   * - ``tim_flush_valid``, ``tim_flush_tag``, ``tim_flush_k``
     - out
     - 1, ``sym_tag_t``, ``re_index_t``
     - overlap flush
   * - ``tim_abort``
     - out
     - 1
     - abort pulse
   * - ``tim_ing_refused``
     - out
     - 16
     - per symbol index, the last strobe sampled with it was refused
