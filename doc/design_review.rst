Design review
=============

The plan was reviewed before design work with only the requirements and
the plan at hand. Concrete cases were worked through it (requests meeting
on one state, full queues, errors and resets in mid-operation) and its
budgets were recomputed. A second review of the revised plan added rows 13 to
18. Rows 19 to 23 come from the review of the registered result collector,
the two-port RAM banks of the ingest and the egress, and the QR arithmetic
with a shorter Q part, and rows 24 and 25 from the review of two storage
schemes for the RE buffer and the reorder buffer that were then not adopted.
Rows 26 to 31 come from the review of the two schemes that were adopted
later, with top-level tests written against the specification before the
schemes were known. Those tests also drive the cases of rows 24 and 25 at
the top level (``top_ingest_long_run``, ``top_ingest_tag_reuse`` and
``top_egress_seq_wrap``). All of them are settled. Rows 32 and 33 are
integrity gaps of the reorder buffer, and rows 34 to 36 were open cases of
the timing unit. All five are closed. Rows 37 to 50 come from the review of
the registered collection grants with the one-cycle flush delay and of the
writer's tag in the reorder buffer. Rows 37 to 41 are faults in the text and
in one unit test, and rows 42 to 50 are cases that were worked through and
hold.
Rows 51 to 55 come from the review of the plan of the search with the
leaf set, and rows 56 to 65 from the review of its specification. Rows 66 to
127 come from the later reviews of the reworked PE, the layout port delays,
the ready-queue and Q^H tilings, the sliding-window pool, the record RAMs of
the RE buffer and the reset assertion rule, rows 128 to 135 from the
review of the ready-queue cut, and rows 136 to 145 from the review of the
reset gates at the ports. Each of these reviews is listed in its own
section after the table below.
Every fix below is in the specification, and in the RTL where the design
changed, and none of them eases a requirement.
The last column names the test, make target or other check that covers
the case. A test in ``dv/`` has its status in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - NR symbols at 30 kHz last 11,880 cycles (13 of 14). A pacing of 3.63
       gives an output span of 11,888 cycles, so the next symbol's first slot
       lands on RE 3,273 and the overlap rule drops two or three REs on most
       symbols. Strobes at the average spacing hide it.
     - critical
     - Default P is 3.625 (span 11,871). Both new first slots must be at
       least two cycles after the old last slots. The testbench strobes at
       NR spacing (11,880, 11,881 and 12,054 cycles).
     - ``top_throughput``
   * - 2
     - With the rotation slot at O_k - W and W per symbol, raising W on a
       strobe put the new R_0 598 cycles before the old last rotation, so
       165 old REs rotated with the new channel. Group 0 of a reload symbol
       was also preloaded from the old bank.
     - major
     - R_k = T + F + floor(kP) with a static lead F, so W = L - F. Banks are
       bound to symbols and every read carries its symbol's bank. The writer
       gets a bank back only after the last read of the last symbol bound
       to it.
     - ``top_slot_reuse``, ``top_mode_switch``
   * - 3
     - Carry-over let the pool grow to A*N. Hard REs after easy ones then got
       about 205 nodes each and queued about 93 jobs, more than a 64-entry
       ready queue, and rotation cannot stall.
     - critical
     - The ready queue is sized to the bound that FIFO order and the time
       limit give, and held in SRAM. The strobe check keeps W inside the
       bound. An assertion says the queue is never full at a rotation slot.
     - ``top_easy_then_hard``, ``unit-dispatch``
   * - 4
     - Credits added at enqueue let the head job take min(CAP, pool), so in a
       backlog about a third of dispatches got only FLOOR. FLOOR below the
       layer count gave an RE with no leaf and no reorder-buffer entry.
     - major
     - Each job brings its own allowance and takes a share of a surplus that
       holds only what earlier REs left unused. FLOOR >= max(1, layers - 1)
       (K times that in K-best) is checked at the strobe.
     - ``top_budget_policy``, ``unit-dispatch``
   * - 5
     - The search clip needs sigma^2 and the LLR unit needs 1/sigma^2, the
       permutation and the modulations, but only 1/sigma^2 and the
       permutation were stored and the result carried none of them. The last
       RE's bank has gone back to the writer by the time its result arrives.
     - major
     - The QR stores sigma^2 per group. The job carries the clip distance and
       the result carries 1/sigma^2, the permutation and the modulations.
     - ``top_sigma_extremes``
   * - 6
     - The QR was never told the layer or port count. With two layers and
       stale estimates in columns 2 and 3, the sort put the stale columns at
       the root and every LLR was wrong with no flag.
     - major
     - The descriptor carries both counts, the QR excludes the rest, the bank
       keeps the counts, and a strobe whose counts differ from its bank's is
       an invalid configuration.
     - ``top_garbage``, ``unit-qr``
   * - 7
     - The reorder buffer was addressed by k. 3,276 is not a multiple of 512,
       so at P = 2.0 and W = 500 RE j of a new symbol overwrote live RE
       3,072+j of the old one.
     - critical
     - Address by a running RE sequence number, stored in the entry and
       compared on read.
     - ``top_b2b_min_p``, ``unit-egress``
   * - 8
     - A beat accepted one cycle past its deadline was written after its
       slot, stayed valid and was taken as RE k+1,024. After a mid-symbol
       flush the old symbol's remaining beats filled the buffer and the next
       symbol never got in.
     - critical
     - Late is decided by cycle against the ingest deadline. Each symbol has
       a live limit. The rotation unit frees each entry at its slot (see
       row 18 for when).
     - ``top_late_one_cycle``, ``top_flush_mid_symbol``, ``unit-re-ingest``
   * - 9
     - A late descriptor was consumed by the next reload strobe, so every
       later symbol used the previous symbol's channel and no counter moved.
       An ignored strobe, a granularity change or an abort did the same.
     - critical
     - Descriptors name the slot and symbol they serve. A reload strobe
       discards older heads and binds only a match. Without one its REs are
       late-channel erasures. Loads of aborted or ignored symbols are
       discarded (see row 13 for per-slot mode).
     - ``top_late_descriptor``, ``top_granularity_change``
   * - 10
     - A reset in mid-load left 128 beats outstanding. The first new read
       received the stale beats and the outstanding count underflowed.
     - major
     - After reset the fetch unit holds rready high, drops beats with
       nothing outstanding, and issues no read until the bus has been quiet
       for the maximum memory latency.
     - ``top_reset_traffic``, ``top_reset_fetch``, ``unit-chan-fetch``
   * - 11
     - The PE loop as listed takes about 12 ns, 14 ns with the radius
       select, against 11.2 ns usable in four stages at 333 MHz.
     - major
     - The partial-sum update is speculative, the radius is selected from
       the path mask, and the leaf update has its own side pipeline.
     - ``make synth-unit UNIT=asd_pe`` (+0.197 ns)
   * - 12
     - The reorder buffer's one-port banks had two fixed-time users, the
       egress read and an erasure write. At P = 3.63 and W = 800 they collide
       on about 30% of REs, and bursts of LLR writes had no port.
     - major
     - Each bank is a two-port RAM, so a write never waits for a read. A
       small write buffer per bank was the first fix, but a burst of words
       of one parity overflows any buffer of useful depth (the egress part
       of the results section derives the bound).
     - ``top_late_burst``, ``unit-egress``, ``top_rob_parity_burst``
   * - 13
     - In per-slot mode an ignored or aborted symbol 0 discarded the slot's
       load. Symbol 1 was not a reload strobe and reused the previous slot's
       bank, so symbols 1 to 13 left with the old channel and no flag, or
       with none.
     - major
     - The first accepted strobe of a slot performs the reload and binding.
       In per-slot mode the slot's load is kept through an ignored strobe or
       an abort until the slot ends.
     - ``top_slot0_ignored``, ``top_slot0_aborted``, ``unit-timing``
   * - 14
     - The regularized metric is |y - Hs|^2 + sigma^2 |s|^2. With one layer,
       h = 1, 16-QAM, sigma^2 = 0.1 and y on 3/sqrt(10), the amplitude bit's
       max-log LLR is 4.0 but the metric with its bias left in gives 3.2.
       The error does not shrink with SNR and hits half of the bits, beyond
       the 2 LSB target.
     - major
     - The job carries sigma^2 c^2 per level. The search subtracts
       sigma^2 |s|^2 from the leaf metric and widens the pruning radius by
       the largest value that term can take.
     - ``top_mmse_bias``
   * - 15
     - An ignored strobe had no timeline, so its buffered samples were never
       freed. Beat 1,024 then waited forever behind entry 0, and the next
       symbol's samples were blocked or taken as its own.
     - major
     - An ignored strobe gets its own symbol tag with live limit 0. Its
       entries are freed and its remaining beats are dropped until a newer
       symbol's beat arrives.
     - ``top_ignored_strobe_buffered``, ``unit-re-ingest``
   * - 16
     - A strobe between two APB writes committed a half-written
       configuration (new modulation with the old LLR scale) with no flag.
     - major
     - An arm bit, written last. A strobe commits the staged set only when
       armed and clears the bit. Any later staged write clears it too.
     - ``top_partial_config``, ``unit-regs``
   * - 17
     - All contexts could end within four cycles while the collector needs
       one cycle per result. A context re-dispatched at once could finish a
       second search before its first result was collected.
     - major
     - A context is free only when its result has been loaded into its
       PE's result register. The dispatch rule, the model and the queue
       bound include the collection delay.
     - ``top_context_burst``, ``unit-pe-array``
   * - 18
     - Freeing the entry at R_k whether or not it held RE k deleted a newer
       RE accepted early into the empty entry of an omitted RE, and repeated
       every 1,024 REs while the source stayed ahead.
     - major
     - At R_k the entry is freed only if it holds that symbol tag and k.
       Otherwise only RE k leaves as an erasure.
     - ``top_omitted_re``, ``unit-re-ingest``
   * - 19
     - The egress section still says that E_TAIL covers 109 cycles
       (collection 96, LLR unit 4, one cycle, EGRESS_LEAD 8) with 19 cycles
       of margin. The collector section makes E_TAIL 144 with 124 cycles of
       collection, 137 in all and 7 of margin. A testbench or checker sized
       from the egress text allows 28 cycles too few for collection.
     - minor
     - The write buffer paragraph refers to the E_TAIL budget of the
       dispatcher section instead of repeating it. The conclusion (no word
       is lost with two-port banks) stands.
     - ``model-collect``, ``unit-egress``
   * - 20
     - ``top_b2b_min_p`` runs P = 2.0 at the largest window of the capacity
       checks, L = 1,052 (W = 924). Checks written with W + 124 would ignore
       both strobes, so the test would write no LLR word and check only
       ignored strobes.
     - minor
     - The checks keep W + NUM_PE * 4. A result is taken by D_k +
       COLLECT_MAX = R_k + W - 16, which is before R_k + W + 96, so the
       collection of every RE still ends before the rotation slot of the RE
       510 places later. The test keeps W = 924.
     - ``top_b2b_min_p``
   * - 21
     - With the two-port RE buffer an omitted RE leaves its entry empty. At
       P = 2.0 and F = 128, a stream that sends every RE on consecutive
       cycles from T + 49 but omits RE 945 has RE 1,969 written into entry
       945 on cycle T + 2,019, which is R_945 + 1, the cycle of the rotation
       read of RE 945. The RAM wrapper returns X for a read of the address
       written on that cycle.
     - minor
     - None in the specification, which decides a hit from the entry state
       and requires a zero sample on a miss. The ingest RTL registers the hit
       and selects a zero sample on a miss, so the RAM output of that read is
       never used.
     - ``top_ingest_error_mix_3`` (once, listed in the known issues)
   * - 22
     - The QR text says the gain of 14 iterations differs from K by less
       than 2^-28. The difference is 3.8e-9, just above 2^-28 (3.7e-9). Only
       the relative difference, 2.3e-9, is below it.
     - minor
     - Say "relative difference". It changes no output bit, because the Q
       part keeps 16 fraction bits.
     - ``model-qr``
   * - 23
     - The Q^H error budget of 8 LSB does not hold for a column that is
       weaker than the noise. With one layer, three ports, ``regularize``
       = 1, ``inv_noise`` = 65,535 and every entry of the column 2 LSB, Q^H
       is off by 45.7 LSB from a floating-point QR of the same matrix (23.6
       LSB at ``inv_noise`` = 16,000). The previous arithmetic gave 12.0 and
       3.3. After the entry compensation the diagonal input is a few dozen
       internal LSB, so the phase CORDIC stops turning after about six steps
       while its later direction bits still turn the Q part in full.
     - minor
     - Every case above 8 LSB that we found has a column norm below sigma,
       where the layer carries little information. The QR section should
       limit its budget to columns whose norm is above sigma.
     - ``unit-qr`` (bit-exact rows of this kind), ``model-qr`` for columns
       above the noise
   * - 24
     - A scheme that kept the RE buffer's (tag, k) as entry records in RAM,
       with a 12-bit generation per tag and stale entries judged on read,
       let a stale record pass as live after the generation wrapped. Tag 0
       carries 1,100 REs, an overlap flush cuts it at k = 600, and 4,095
       further symbols of one RE on tag 0 never read entries 1 to 75 and
       600 to 1,023. The next symbol on tag 0 then sees those entries as
       live: its reads of REs 600 to 1,023 hit with the old samples, and its
       beat for RE 1 waits 3,301 cycles, so nearly the whole symbol is lost.
       At the shortest legal symbols this takes 3.2 ms. The checker of that
       scheme restated the RTL's own live test, so it could not see it.
     - major
     - The scheme is not adopted, and the entries keep (tag, k) in flops
       with the parallel flush compare. A later attempt needs a background
       scrub of stale records and a checker with its own occupant model.
       The records went to RAM later with both: a 3-bit era per tag, a
       scrub that clears a stale record within 1,025 cycles while an era
       takes at least 1,848 cycles to come back, and a checker whose use
       count does not wrap (the ingest section).
     - ``unit-re-ingest`` (era wrap after a cut)
   * - 25
     - A scheme that kept the reorder buffer's entry state as one record per
       write source in RAM decided a hit by any source whose record held
       the seq. A stale LLR word of a flushed RE then won over a current
       erasure of the RE with the same 16-bit seq 65,536 REs later, and the
       word left with old data and no erasure flag.
     - minor
     - The scheme was not adopted. The records are now kept per source in
       RAM with a two-bit state per entry in flops that names the source of
       the last write, and a read compares only that source's record, so the
       last write of an entry wins and a stale record of another source is
       never read.
     - ``unit-egress`` (stale records with the same seq from every pair of
       sources), the egress proof (any source may write an RE again)
   * - 26
     - With the RE buffer records in RAM, a hit first freed its entry from
       r + 2. RE 0 of a symbol whose rotation slot is two cycles after the
       last kept RE of the previous symbol, in the same entry (RE 1,024,
       2,048 or 3,072 of it), waits for that entry when its beat comes early,
       and it was then written on the cycle of its own read and dropped as
       late, although accepted long before R_0 - X_ING.
     - major
     - Settled. A hit frees the entry from r + 1 again, and a beat that waits
       for it takes the hit as the free and is written on r + 1.
     - ``top_ingest_boundary_entry``, ``top_ingest_read_phase``
   * - 27
     - The sequence base advances by the RE count of a cut symbol, so after a
       cut of c REs the next symbol's RE i is 512 seq above the cut symbol's
       RE count - 512 + i, which is kept when c < 512, and it rotates only
       about (511 - c) * P cycles later. At the default L and P a cut of 300
       REs lets the new symbol's first erasures overwrite the reorder-buffer
       entries of kept REs before they are read. The first such read misses
       and aborts the block. The dispatcher's budget table aliases the same
       way. Cuts of about 270 to 511 REs do it at the default settings, and
       cuts just under a multiple of 512 when words arrive late.
     - major
     - A symbol that cuts takes the seq of the first RE it cuts, so the
       numbers of kept REs run without a gap. Every item of a cut RE
       reaches the buffers by T + 57, before the first write of the new
       symbol on T + 73. A joint check holds each live older symbol's W
       against the new pacing.
     - ``top_rob_seq_alias``, ``unit-timing``
   * - 28
     - The RE buffer records scheme frees the entry of a cut RE when its
       live limit falls (T + 49) instead of two cycles after the flush pulse
       (T + 51 + tag), and after an abort from the pulse instead of two
       cycles later. Both move the take cycle of a waiting beat at the
       ports, so the reference model and every test with take records had
       to follow.
     - minor
     - Settled. The model frees entries on the new cycles, and the top-level
       tests with waiting beats were run again on it.
     - ``top_ingest_flush_write``, ``top_omitted_re``, ``top_flush_mid_symbol``
   * - 29
     - The era of a tag was defined as a count of the cycles on which its
       table entry becomes valid, without saying whether the count on that
       cycle already includes it. If it does not, a not yet scrubbed record
       of the tag's previous use looks current for one cycle, and a beat
       accepted on T + 48 into that entry waits one cycle.
     - minor
     - Settled. The era counts up to and including the current cycle, and a
       record of the previous use is stale from the cycle the entry becomes
       valid again.
     - ``unit-re-ingest`` (the checker's occupant model)
   * - 30
     - The RE buffer record comes out of its RAM on r + 1, but the hit is
       defined on r. With the live limit of r + 1, an RE cut on the output
       timeline only, whose limit falls on r + 1, would miss instead of hit.
       Such an RE never leaves, so it is not visible at the ports.
     - minor
     - Settled. The table, the live limit and the era of cycle r are
       registered on r, and only the record compare is made on r + 1.
     - ``unit-re-ingest`` (the checker's occupant model)
   * - 31
     - With one record RAM per source, the results section said that writes
       of different sources on one cycle always name different entries.
       That holds only through the reorder-buffer capacity check, which
       row 27 breaks.
     - minor
     - Settled. The section gives it as a consequence of the capacity check
       and applies the priority order only when that check is broken.
     - ``top_rob_seq_alias``
   * - 32
     - A record that a flushed RE wrote stayed current until its entry was
       read or written again, and a read compared only the source and the
       16-bit seq. A read of an RE with that seq and no write of its own
       then hit and left with the flushed RE's word. This is the RE of the
       cutting symbol that takes a cut RE's seq, or an RE 65,536 sequence
       numbers later when the entry was not used in between. It needs a
       missing write as well, which the timing unit does not produce.
     - minor
     - The entry state keeps the writer's tag next to its source, and a read
       hits only on a record of its own tag. A write of a tag whose table
       entry is not valid is dropped, and an entry whose writer's tag is not
       valid is emptied, so the release of a tag retires every record of
       its symbol.
     - ``unit-egress`` (``flushed_records``), the egress proof
       (``p_no_hit_on_stale``)
   * - 33
     - A read misses when the source of the entry's current record writes
       the entry again on the read cycle. The results section said only that
       in legal operation this is the RE's own late write, and it did not
       show whether an RE searched in time can be turned into an erasure
       this way.
     - minor
     - Settled without an RTL change. The section now gives the latest
       write of each source against the read cycle r (rotation erasure
       r - 175, dispatcher erasure r - 149, LLR word r - 4) and the writes
       of other REs to the entry, so within the timing checks no write meets
       a read. The rule acts only on a write later than its own timeline,
       and the read misses then in any case. A strobe with a window beyond
       the reorder-buffer capacity bound is ignored (row 34).
     - ``unit-egress`` (``read_cycle_rewrite``), the egress proof
       (``p_miss_iff_not_written``)
   * - 34
     - The capacity checks bound the reuse of a reorder-buffer entry across
       two or three short symbols only for W up to 58,554. A strobe with a
       larger W and a pacing above 115 passed every check, and the word of
       an RE could be read after the RE 512 seq later had written its entry.
     - major
     - The search-window check fails for W above 58,554 (``W_MAX``), so the
       strobe is ignored with ``CFG_ERROR`` like any invalid configuration.
     - ``top_window_max``, ``top_window_past_max``, ``unit-timing``
   * - 35
     - A refused strobe creates no table entry, but its beats still carry a
       symbol index. Where an older live entry carried the same index, they
       were taken as that symbol's samples or counted as sequence errors
       against it, and the specification did not say what happens to them.
     - major
     - The timing unit keeps one bit per symbol index (``tim_ing_refused``),
       set by a refused strobe and cleared by an accepted one. The ingest
       unit drops every beat of a set index as past-limit.
     - ``top_refused_storm``, ``unit-timing``
   * - 36
     - A bind request that the channel fetch unit never answers is taken as a
       descriptor miss on T + 40, but no test made a request go unanswered.
       Only the checker assertion stood for the case.
     - minor
     - No design change. The timing unit test leaves one request without an
       answer and checks the miss, the ``DESC_MISS`` pulse and the slots of
       the symbol against its model.
     - ``unit-timing``
   * - 37
     - The collection bound went from 124 to 128 cycles, but three places
       keep the old figures. The timing section says that the result of RE
       X is taken by R_X + W_X - 20, and at 24 PEs the constructed worst
       case (every PE register and group buffer full on V, every context
       finished, the target last in its PE and group round robins) takes it
       on V + 128, which is R_X + W_X - 16. Row 20 still gives R_k + W - 20,
       and the note below this table still gives V + 124 and 7 cycles of
       margin in E_TAIL.
     - minor
     - The figures are now R_X + W_X - 16, R_k + W - 16, V + 128 (V + 11
       with one PE) and 3 cycles of margin. The conclusions stand, because the result is still
       taken 8 cycles before the read on R_X + W_X - 8.
     - ``model-collect``
   * - 38
     - The E_TAIL paragraph says that the group and the output buffer each
       add up to NUM_GROUPS cycles to the collection. At 24 PEs the previous
       bound (5 G + 1) NUM_GROUPS is 124 and the new one 128, so the two
       levels add NUM_GROUPS in all, and per level they would give 132.
     - minor
     - The paragraph now says that the target can find one result ahead of
       it in its group buffer, which costs one more pick of the output round
       robin, so the bound grows by NUM_GROUPS cycles.
     - ``model-collect`` (constructed worst case at every ``NUM_PE`` from 1
       to 24)
   * - 39
     - The abort paragraph of the dispatcher section says that results taken
       on cycle a or earlier return no credit. With the cut one cycle late, a
       result of the aborted symbol that enters the output buffer on a is
       taken on a + 1, and its credit C_(a+1) reaches S_(a+5).
     - minor
     - The paragraph now says "a + 1 or earlier", and the dispatcher drops
       a result taken on the cycle after an abort as well as one taken on
       it. No word changes at the top level, because M_(a+2) is 0 and no
       job leaves before the first rotation slot of a strobe sampled on
       a - 1 or later, at least 64 cycles on, so the credit is clipped to 0.
     - ``top_abort_strobe_same_cycle``, ``model-collect`` (abort case),
       ``unit-dispatch-abort-ready``
   * - 40
     - The stand-in array of the dispatcher vectors still follows the old
       abort rule: on abort cycle a it hands over no result, discards a start
       and frees every context from a + 1. The array now takes a start on a,
       can hand over one result on a + 1 and frees the contexts from a + 2,
       so ``unit-dispatch`` never gives the dispatcher a result on a + 1.
     - minor
     - The stand-in now follows the abort rows of the flush and abort table
       of the search section. The ``abort_ready`` vector case hands over a
       result on a + 1 on four seeds.
     - ``unit-dispatch`` (abort case), ``unit-dispatch-abort-ready``,
       ``top_abort_strobe_same_cycle`` at the top level
   * - 41
     - The reorder-buffer write bounds of the writer's tag change use the
       previous collector. With COLLECT_MAX = 128, a search finished on D_k
       has its word written by D_k + 132 = r - 4, not r - 8. A cut RE writes
       by T + 57, not T + 56, and an aborted RE by a + 5 from the output
       buffer, not a + 4 from the output register (one such result is taken
       on a + 1 in ``top_abort_strobe_same_cycle``). That change's own row
       on the write on the read cycle repeats r - 8.
     - minor
     - The three figures are updated in the results section. The
       conclusions stand: r - 4 is before r, T + 57 is before the first read
       of the cutting symbol on T + 248, and no slot of an aborted tag is
       pulsed from a on.
     - ``model-collect`` for COLLECT_MAX, the rest by reading the sections
   * - 42
     - A flush pulsed on c matches a context that finishes on c. If the PE
       register is empty, the context loads on c, is free from c + 1 and the
       register is dropped on c + 1 before any grant can move it. If the
       register holds another result, the context stays finished, is killed
       on c + 1 and is free from c + 2.
     - none
     - Holds as the flush and abort table says.
     - ``model-collect`` (directed cases)
   * - 43
     - A start on the pulse cycle c is taken, killed on c + 1 and free from
       c + 2, and a start on c + 1 is dropped. The cut acts on c + 1 alone,
       so a matching start on c + 2 would survive.
     - none
     - Holds, because no cut job can start after c. The lowered limits are
       visible from T + 49, so the dispatcher starts a cut job on T + 49 at
       the latest, and the first flush pulse comes on T + 49.
     - ``model-collect`` (directed cases), ``top_flush_two_tags``
   * - 44
     - Flushes of tag 0 pulsed on 200 and of tag 1 on 201, one PE. Result A
       (tag 0) moves to the output buffer on 200 and is taken on 201. Result
       B (tag 1) moves to the output buffer on 201, when only tag 0 is cut,
       and is taken on 202. Result C (tag 1) enters the group buffer on 201
       and is dropped there on 202. Context D (tag 0, finished on 201) is
       killed on 201, and context E (tag 1, finished on 201) loads on 201 and
       is dropped from the register on 202.
     - none
     - Holds. Each cut acts on its own cycle, and the last result of each
       tag leaves on the cycle after its own pulse.
     - ``model-collect`` (directed cases), ``top_flush_two_tags``
   * - 45
     - A result of a cut RE in the output buffer or a group buffer when the
       flush reaches the array.
     - none
     - Holds. With ready high the output buffer names a group only when it
       will hold at most one result, so it never holds two, and a matching
       result in it is taken on c + 1. The last word of a cut RE is written
       by T + 57, before the first write of the cutting symbol on T + 73.
       The LLR unit lowers ready only on the first cycle after reset, when
       no result can have reached it, and nothing else stalls the collector.
     - ``top_flush_output_buffer``, ``top_flush_group_buffer``,
       ``model-collect`` (stalled output buffer, random stalls)
   * - 46
     - A software abort at RE 203 with 95 contexts running and a new strobe
       sampled on the abort's own sample cycle A. The pulse comes on A + 1
       and reaches the array on A + 2, which drops the contexts and a result
       in a PE register and takes one result of the aborted symbol from the
       output buffer.
     - none
     - Holds. The new strobe is processed in full, its first rotation slot
       is at least 64 cycles after A, and every context is free from A + 3.
     - ``top_abort_strobe_same_cycle``
   * - 47
     - Recomputed COLLECT_MAX. Is there a pattern that takes longer than 128
       cycles at 24 PEs?
     - none
     - None found. The constructed case reaches the formula exactly at 1 to
       6 PEs and at multiples of 6, and stays below it at other sizes. Random
       start states with every context finishing within three cycles, half
       of them with random flushes, reach 128 at 24 PEs and 10 at one PE.
       E_TAIL holds 128 + 4 + 1 + 8 = 141 of 144 cycles, and COLLECT_MAX is
       below E_TAIL + NUM_PE * 4 at every size, as the capacity checks need.
     - ``model-collect``
   * - 48
     - Reset in mid-collection, and the first cycle after it, when the LLR
       unit holds ready low.
     - none
     - Holds. Reset clears the flush and abort registers of the array, and
       no result can reach the output buffer within a cycle of reset.
     - ``top_reset_search`` (not run in this review)
   * - 49
     - Writer's tag in the reorder-buffer entry state: a tag released and
       reused within the life of a record, and a write of a cut RE on the
       cycle its tag is released.
     - none
     - Holds. A tag released on X is not valid from X to X + 48 at least,
       so every entry it wrote last is retired on X, a write on X is
       dropped, and the next holder first writes on its R_0 + 9 >= X + 73.
       In operation no write comes that late. A cut RE writes by T + 57,
       and its symbol keeps its tag until after the RE's scheduled output
       slot, which is T + 255 or later. A word written on e + 4 belongs to
       an RE whose symbol is released on e + 17 or later.
     - by reading the results and timing sections only
   * - 50
     - Writer's tag: a record of a cut RE and the 65,536 seq wrap, and an
       abort on a read cycle.
     - none
     - Holds. An RE with the same 16-bit seq and the cut RE's tag belongs
       to a later holder of the tag, so the release has retired the record
       before it. No read falls on an abort cycle, because the pulse on
       A + 1 comes after the last slot of every aborted tag and a newer
       symbol reads first on T + 248 or later. If both met, the abort would
       win and the read would see the state of the cycle before.
     - by reading the results and timing sections only

Noted and not a fault: at L = 1,024 and F = 128 the time limit on a job's
first turn (R_k + 11) is (752 - 23) >> 2 = 182 nodes, so the cap of 256 takes
effect only above an L of about 1,320. This follows from four cycles per node.

Also noted and not a fault: the collection bound is tight. With every
register full, every context finished, the PE register loaded on V - 1 and
the target context last in all three round robins, a result finished on V is
taken on exactly V + 128 at ``NUM_PE`` = 24 (V + 11 with one PE) since the
grants were registered (V + 124 and V + 6 before), and no burst, random or
flush pattern in ``model-collect`` goes beyond it. The 3
cycles of margin in E_TAIL are therefore all there is, and any change to the
collector must recompute COLLECT_MAX and E_TAIL.

Review of the search with the leaf set
--------------------------------------

The search was changed so that every visit of a level-1 node resolves the
whole level-0 subtree below it in closed form, pruning uses the bias of each
path, and a completion pass gives every bit of the upper levels a path that
can carry its counter-hypothesis. The change was worked through once with
the requirements and the plan. The per-axis comparisons and the per-bit
minima of the leaf set held, including when x_ML moves during a merge. The
five rows below are the faults that were found. Each fix is in the
specification and in the model, and the RTL follows it in the PE, the
dispatcher and the rotation unit.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 51
     - Ending a row on the child's own bias breaks the stopping rule,
       because that bound is not monotone along a row. On a weak level (R =
       1, beta = 0.06 in grid units, b = 13.95) the row visits children 13,
       15 and 11 with PEDs 0.90, 1.10 and 8.70, which less their own bias
       are -9.24, -12.40 and 1.44. A row ended at child 13 never reaches
       child 15, which is inside, and an unlimited search can finish as
       exhausted without the ML leaf.
     - major
     - Rows and levels end on the sibling bound, the PED less the parent's
       bias sum, the largest bias of the child's level and the largest bias
       of every level below. It is the same function of the PED for every
       sibling. The exact bound of the child's own path decides only
       whether the walk descends or takes the leaf set.
     - ``model-unlimited``, ``accuracy``
   * - 52
     - A leaf set is ready about three side-pipeline stages after b_0 is
       known. The last leaf set of job A could merge after its context was
       freed and given job B, and overwrite B's new lambda_ML, x_ML and
       radius, or A's result could leave without it. A flush that kills a
       context with a leaf set in flight does the same to its next job.
     - major
     - A context stays busy until its last leaf set has merged, and every
       side-pipeline stage drops the entries of a killed context. The drain
       is part of SEARCH_FIXED_LAT (12) and of the model's schedule.
     - ``unit-pe`` (a new job on the first free cycle after a level-1
       visit, a flush and an abort with a leaf set in flight) and the PE
       checker's property that a leaf set merges only into the job that
       issued it
   * - 53
     - The erasure rule and the FLOOR check still counted L visits per
       path. At 4 layers with a time limit of 3, three visits reach level 1
       and its leaf set, yet the RE was erased and counted as a deadline
       miss, and a strobe with FLOOR = 3 was ignored.
     - minor
     - One path takes max(1, L - 1) visits, K times that in K-best, in the
       erasure rule, the FLOOR check and the model.
     - ``unit-dispatch`` (time limit of exactly L - 1),
       ``top_floor_boundary``
   * - 54
     - The bias weight was not defined with regularization off. A zero
       column at level 0 gives R_00 = 0 and b_0 = 0. A regularized beta
       then makes c = -beta, the concave branch picks the end points, and
       the second Gray bit of each axis gets an LLR of about one scale unit
       where max-log gives zero. The job carried neither c nor beta.
     - minor
     - beta_l is sigma^2 times the square of the level's constellation
       factor with regularization on and zero with it off. The rotation
       unit forms c0 from the same rounded R_00 that the search multiplies
       with b, and the job carries c0 and every level's beta.
     - ``top_zero_column_unregularized``, ``top_rank_deficient``,
       ``model-leafset``
   * - 55
     - K-best with K = 8 and a budget equal to a FLOOR of 32 at 4 layers.
       The leaf set of the first level-1 survivor started completion, which
       can ask for up to 48 visits, so the other seven survivors never
       reached a leaf set.
     - minor
     - In K-best mode completion starts after the last visit of level 1 and
       is paid from the budget left beyond the reserve.
     - ``top_kbest8_floor``, ``unit-pe-kbest``

The specification of the change was then worked through again with
numeric cases, using an independent sequential implementation of the text
written for the review. Its leaf-set choices matched brute force on random
axes (QPSK to 256-QAM, R_00 zero and negative, c from -1 to 2, exact ties),
and its results matched exhaustive clipped max-log on unlimited searches on
weak and rank-deficient channels. Neither comparison is kept in the
repository, and ``model-leafset`` and ``model-unlimited`` make checks of the
same kind on the reference model. The visibility window of a merge, the
reuse of a context after a finish, a flush, an abort
or a restart on the first free cycle, and the dispatcher's time limit and
queue bound at the new search latency also held. The skip test of
completion must read the open bits with the radius in S3, because a read
in S4 sees one more merge and changes the node counts. Rows 56 to 65 are
the faults found.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 56
     - The level-0 loop of the merge was written with differs() against
       the old x_ML, while the sentence after it said the new one. One
       layer of 64-QAM with R_00 = 687, beta_0 = 0, b_0 = (-1684, -8068) and
       clip 36,377 gives x = (2, 0) against an old x_ML of (0, 0). As
       written, two real-axis bits stayed at the clip (78,421) where max-log
       gives 53,465 and 45,371.
     - serious
     - The loop compares the label bits of x with x_ML after the branch,
       and the pseudo-code says so.
     - ``model-unlimited``, ``unit-pe-leaf``, ``unit-pe``
   * - 57
     - The timing section gave a time limit of 7 at W = W_MIN, which is 6
       with SEARCH_FIXED_LAT = 12 (slack 48 - 11 - 12 = 25).
     - minor
     - The figure is 6.
     - text only, the time limit itself is checked by ``unit-dispatch``
   * - 58
     - The stand-in array of the dispatcher vectors still finished a job on
       t + 4 min(n, B) + 9, so a job given its whole time limit never
       finished exactly on its deadline.
     - minor
     - The stand-in uses SEARCH_FIXED_LAT, defined once in the model.
     - ``unit-dispatch``
   * - 59
     - In K-best mode the need is K times max(1, L - 1), although with one
       or two layers a single visit gives a hard decision. At K = 8, L = 2
       and a time limit of 5 the RE is erased and counted as a deadline
       miss, and a strobe with floor_nodes from 1 to 7 is ignored.
     - minor
     - None. The dispatch rule of the results section sets the need of
       K-best to K paths. Listed in the known issues.
     - none
   * - 60
     - With a search clip of 0 every bit is open at every skip test, so
       completion spends up to 48 visits (four layers of 256-QAM) on
       differences that are all 0.
     - minor
     - None. A clip of 0 passes the strobe check and gives zero LLRs in
       any case. Listed in the known issues.
     - none
   * - 61
     - The leaf set section said the leaf metric equals the old one. With a
       level-0 residual of 2^17 or more and p - B below 0 they differ,
       because level 0 has no residual limit and PED_MAX is applied after
       the bias is removed.
     - minor
     - The text states the rule as it is and why the cheapest leaf has the
       least metric.
     - ``model-leafset``
   * - 62
     - The text said that the radius only shrinks. A node's radius can
       rise when x_ML moves (lambda_ML 100, clip 50, a level-1 child on
       x_ML[2] with radius 120 has 140 after a merge that moves s_2).
     - minor
     - The invariant is that every metric forming the radius never grows.
       Pruning stays exact, which the unlimited search shows.
     - ``model-unlimited``, the PE checker
   * - 63
     - The results section still bounded the dispatcher's erasure write at
       r - 146 and the known issues still described the leaf set as not
       built.
     - minor
     - r - 149, and the known issues follow the design.
     - text only
   * - 64
     - In K-best mode completion flips a bit against n0 below the first
       survivor, which need not lie on x_ML. With three layers of QPSK,
       K = 4 and a budget of 31, the paths for bits 8 and 16 started on
       x_ML's own bit value and both bits stayed at the clip.
     - minor
     - None. x_ML is not yet visible to the first completion decision in
       depth-first mode, so the flip is taken against n0 in both modes.
       Listed in the known issues.
     - none
   * - 65
     - The dispatcher proof still required a budget of L visits (K times L
       in K-best), so a correct dispatcher that sends a job with B = L - 1
       fails ``p_budget_covers_need``.
     - minor
     - The harness and the property text use the new need.
     - ``make formal``

Before release 1.0 the reworked PE was reviewed once more by trying to
break it with directed unit cases. The vectors come from the model through
``gen_vectors.py search`` (``--case corner`` and ``--case sweep``), and the
testbench of ``unit-pe`` compares every result word, ``ctx_free`` and
``result_valid`` on every cycle, so a result on a cycle other than d + 4N +
12 or for another job fails. Rows 66 to 70 are the cases that were tried.
All of them hold, and the RTL was not changed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 66
     - Values at the ends of their formats, which the random vectors leave
       far inside: b_0 up to 11,927,552 (25-bit field), R_00 b_0 up to
       1.56e12, F up to 1.93e14, c from about -2^28 to 2^34, leaf metrics down to
       -1.59e9 with beta = 2^20 - 1, clips of 0 and 2^26 - 1, and PED,
       increment and leaf metric saturated at PED_MAX with the radius at
       and below PED_MAX. The random vectors of ``unit-pe``,
       ``unit-pe-cuts`` and ``unit-pe-kbest`` reach b_0 of 3.9 million and
       metrics of -2.5 million at most.
     - none
     - Holds. 4,000 jobs match the model.
     - ``unit-pe-corner``
   * - 67
     - Exact ties: samples on slicer boundaries, u = c h at the leaf-set
       midpoints, equal second-point distances of the two axes, omega and
       sigma equal to the radius (8,480 and 8,669 visits against 4 and 2 in
       the random vectors), lambda* equal to lambda_ML or to the radius, and
       phi equal to the radius.
     - none
     - Holds.
     - ``unit-pe-corner``
   * - 68
     - The budget ends on every possible visit. 31 jobs, depth-first and
       K-best with K from 1 to 8 at 2 to 4 layers, each run with every
       budget from 1 to one past its unlimited node count, so that 463 runs
       end on a completion visit and the others on every other kind of
       visit from the first descent on.
     - none
     - Holds. Result and finish cycle match for all 4,000 runs.
     - ``unit-pe-sweep``
   * - 69
     - A flush or an abort in the last 12 cycles of a job (the last leaf
       set in any stage of the side pipeline, the context waiting or
       finished), on a finished context that waits for the PE register, on
       a result in the register, and on a cycle with a start, both with the
       start's job matched and not. Every context is busy on 9,829 cycles
       of the run.
     - none
     - Holds. The testbench takes ``+endcuts``, and the test fails when a
       kind of cut never happens. With ``+cutsweep`` every second job of
       the budget sweeps is cut on a random cycle of its run (431 in the
       search, 136 in the drain), and the test fails unless each of the 13
       cycles before the finish was cut at least once.
     - ``unit-pe-endcuts``, ``unit-pe-cutsweep``
   * - 70
     - Whether the PE checker fails when its property is broken. In a copy
       of the RTL the merge replaced x_ML on an equal best metric, and
       ``a_hard_decision`` fired on the corner vectors before any result
       was compared. In a second copy a context went from waiting straight
       to finished, one phase early, and ``a_leafset_before_result`` fired
       on the first job.
     - none
     - Holds. The copies were built and run by hand and are not in the
       mutant table.
     - none

Review of the layout port delays
--------------------------------

After clock tree synthesis a layout refers the minimum and maximum delays of
every input to the earliest register clock pin of the unit and those of every
output to the latest, and the maximum delays grow by the skew between them.
We tried to break this scheme on copies of finished databases, with OpenROAD
runs on the routed ``asd_qr_noise`` (``make pnr-retime UNIT=asd_qr_noise``
and OpenROAD sessions by hand on its ``6_final.odb`` and SPEF) and on
``asd_egress`` after global route (``5_1_grt.odb`` with placement
parasitics, 33 register file macros and 4,278 flops), and on
``asd_qr_diag`` after clock tree synthesis and after routing. The review
ran no layout of its own, and the ``asd_qr_diag`` layout of row 82 is an
earlier one. Only ``make pnr-retime`` can be repeated from the repository.
Every other OpenROAD run named in the last column was such a session by
hand, and nothing in the repository holds it. Rows 71 to 73 are fixed in
``syn/pnr_port_delays.tcl``, and so is row 81. Rows 74 to 76, 80 and 82
hold, rows 77 and 78 are noted, and row 79 is fixed in the final report
hook.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 71
     - ``get_property arrival_min_rise`` and ``arrival_max_rise`` give the
       extremes over both corners, so the skew was the latest WC arrival
       less the earliest BC arrival. In ``asd_qr_noise`` it came to 44.6 ps,
       where the skew of each corner is 8.9 ps (WC) and 4.8 ps (BC). In
       ``asd_egress`` it was 241.0 ps against 125.2 ps and 128.1 ps, and a
       combinational path from ``m_axis_llr_tready`` to ``egr_regs_word``
       lost 242 ps of WC setup slack (681.5 ps instead of 923.1 ps).
       On ``4_cts.odb`` of ``asd_qr_diag`` it was 104.9 ps against 35.7 ps
       and 26.6 ps, and WC setup came to 244.8 ps instead of 326.4 ps.
     - major
     - The arrivals are read per corner with ``report_arrival -scene``, and
       the maximum delays grow by the largest gap of any corner between
       the reference pin and that corner's extreme. WC setup of the
       retimed ``asd_qr_noise`` goes from 892.2 ps to 932.6 ps.
     - ``make pnr-retime UNIT=asd_qr_noise``, OpenROAD runs on
       ``asd_egress`` ``5_1_grt.odb`` and ``asd_qr_diag`` ``4_cts.odb``
   * - 72
     - The pin with the earliest arrival over both corners need not be the
       earliest at each corner. In ``asd_egress`` the earliest BC pin is a
       flop that arrives at 407.4 ps at WC, where a macro read clock
       arrives at 397.5 ps. Input hold and the removal check of ``rst_n``
       at WC were 9.9 ps optimistic.
     - major
     - The minimum input delay is offset so that the launch falls on the
       earliest pin of every corner (-9.9 ps in ``asd_egress``). The
       corner that the pin does not represent is then judged with some
       margin (9.9 ps at BC).
     - OpenROAD run on ``asd_egress`` ``5_1_grt.odb``
   * - 73
     - OpenSTA reads the early arrival of the reference pin on hold paths
       and its late arrival on setup paths, at outputs as at inputs. Output
       hold was therefore judged against the early arrival of the latest
       pin, 78.25 ps at WC where its late arrival is 83.09 ps, and 40.82 ps
       at BC where another pin is latest at 43.30 ps. Output hold was 4.8 ps
       (WC) and 2.5 ps (BC) optimistic in ``asd_qr_noise``.
     - minor
     - The minimum output delay is negative by that difference (-4.8 ps in
       ``asd_qr_noise``, -27.8 ps in ``asd_egress``), and the report with
       ``-format full_clock_expanded`` now shows the capture at 83.09 ps.
     - OpenROAD run on the routed ``asd_qr_noise``
   * - 74
     - A port has a single reference pin for a clock edge. A
       ``set_input_delay -add_delay -reference_pin`` to a second pin moves
       every delay of that port to the second pin, including a maximum
       delay set without a reference. The minimum and maximum delays can
       not be referred to different pins, nor each corner to its own pin.
     - none
     - None. The procedure removes the old delays first and reaches the
       extremes through offsets from one pin.
     - OpenROAD run on the routed ``asd_qr_noise``, read back with
       ``write_sdc``
   * - 75
     - ``unset_input_delay -clock clk`` removes the minimum and maximum
       delays with their reference pin, and a plain ``set_input_delay``
       from the repository SDC replaces the referred delays of
       ``6_1_fill.sdc``, so the retime starts from the ideal edge. A
       retime of ``asd_qr_noise`` with referred delays in ``6_1_fill.sdc``
       gives the same figures as one without.
     - none
     - None.
     - ``make pnr-retime UNIT=asd_qr_noise`` on both copies
   * - 76
     - A reference pin that no longer exists makes ``read_sdc`` fail with
       STA-0130, so a stage never falls back to the ideal edge without
       notice. Global route of ``asd_qr_diag``, which repairs after the
       hook, read 298 referred lines of ``4_cts.sdc`` without a warning. The SDC written by the
       hook (with its negative minimum output delay) reads back on the
       final database.
     - none
     - None.
     - OpenROAD run with a missing pin, log of ``asd_qr_diag`` global
       route
   * - 77
     - The fakeram and register file macros have no ``ff`` group, yet
       ``all_registers -clock_pins`` returns their ``clk``, ``rclk`` and
       ``wclk`` pins. In ``asd_egress`` a read clock sets the earliest pin at
       WC and the latest pin at both corners (522.7 ps, where the latest
       flop is at 490.1 ps), so the outputs need 33 ps more hold delay than
       the flops alone would ask. A unit whose only clocked elements are
       macros still finds pins.
     - minor
     - None. Macro clock pins are sinks of the same tree and stay in.
     - OpenROAD run on ``asd_egress`` ``5_1_grt.odb``
   * - 78
     - A combinational path from an input to an output is launched at the
       earliest pin and captured at the latest, so its hold needs the whole
       skew of the unit. In ``asd_egress`` the path from
       ``m_axis_llr_tready`` to ``egr_regs_word`` has 52 ps of logic at BC
       and -91.2 ps of BC hold (-53.5 ps before the change), so repair
       must add about 90 ps of delay to it.
     - minor
     - None. This is what the scheme asks of a feedthrough.
     - OpenROAD run on ``asd_egress`` ``5_1_grt.odb``
   * - 79
     - The flow's final checks use the pins and delays fixed at clock tree
       synthesis in ``4_cts.sdc``, while ``make pnr-retime`` refers them
       again on the routed tree. Referred on ``4_cts.odb`` of
       ``asd_qr_noise`` with placement parasitics, the latest pin moves
       from ``entry_square_s3_q[17]`` to ``entry_s2_q[2]``, and WC output
       hold is 115.4 ps with the first and 114.0 ps with the second, so the
       two targets judge the same layout slightly differently. In the laid
       out ``asd_qr_diag`` both pins move after routing, and the earliest
       WC arrival drops from 191.4 ps to 149.7 ps.
     - minor
     - The final report hook (``syn/pnr_final.tcl``) refers the delays
       again on the routed tree before ``syn/pnr_checks.tcl``, as the
       retime does.
     - OpenROAD runs on ``asd_qr_noise`` ``4_cts.odb`` and ``6_final.odb``
   * - 80
     - OpenROAD crashes (signal 11 in ``enqueueRefPinInputDelays``) when a
       plain ``set_input_delay``, such as a ``read_sdc`` of the repository
       SDC, replaces referred delays after timing has been updated with
       them. It also crashes on ``get_property arrival_min_rise`` before
       the timing graph is built. Neither order occurs in the hook or the
       retime, and calling the procedure twice is safe.
     - none
     - None. A script that reads an SDC after the referral must first
       remove the referred delays with ``unset_input_delay`` and
       ``unset_output_delay``.
     - OpenROAD runs on the routed ``asd_qr_noise``
   * - 81
     - A register clock pin behind an inverter has its rising arrival from
       the falling clock edge, about half a period late. With an inverter
       placed before the clock pin of one flop of ``asd_qr_noise``, the old
       procedure took that pin as the latest at 1,610.9 ps, set a maximum
       delay of 2,466.0 ps and gave -1,898.7 ps of WC setup. No unit has a
       falling-edge clock today.
     - major
     - Only arrivals from the rising edge of ``clk`` are read, and a pin
       without one is left out and counted in the log. The same case then
       refers to ``entry_square_s3_q[17]`` with a maximum of 909.9 ps.
     - OpenROAD run on ``asd_qr_noise`` ``6_final.odb`` with the inverter
       added
   * - 82
     - The retime must agree with the flow's own checks when nothing has
       changed. ``asd_qr_diag`` was laid out with the minimum delays
       referred and a maximum of 900 ps. Timed from ``6_final.odb``, its
       SPEF and ``6_1_fill.sdc`` alone, it gives the flow's figures exactly
       (353.8 ps and 21.9 ps at WC, 1,308.5 ps and 7.4 ps at BC). With the
       repository SDC and the referral of row 71, ``make pnr-retime`` gives
       339.0 ps, 20.0 ps, 1,293.6 ps and 5.7 ps. The procedure before that
       change gave 264.3 ps, 21.2 ps, 1,218.9 ps and 7.0 ps, with 90 ps of
       skew over both corners where the routed tree has 26.8 ps at WC and
       15.6 ps at BC.
     - none
     - None.
     - ``make pnr-retime UNIT=asd_qr_diag`` on a copy, OpenROAD runs with
       ``syn/pnr_checks.tcl`` on the same copy

Review of the ready-queue and Q^H tilings
-----------------------------------------

The ready queue now keeps its entries in two single-port banks by entry
parity, with a one-entry write buffer in front of them, and the channel
store keeps the Q^H words of a bank in one RAM of 13 tiles of 256 words,
with sorted level L of group g at word 819 L + g. We tried to break both
with cases worked cycle by cycle and wrote each case as a directed unit
case. No fault was found, and the RTL was not changed. Rows 83 to 88 are
the queue cases and rows 89 to 92 the channel store cases. All of them
hold.

Both queue pointers move by one on every access, so two reads on
consecutive cycles are on different banks, and so are two writes. A write
meets a read of its bank only when the two pointers have the same parity,
and then the buffered write drains on the next cycle, on which a read or a
write can only be on the other bank. A read of a bank is at least two
entries behind a write of it, so a buffered entry is read at the earliest
on the cycle after it drains.

The queue cases are in a queue-level testbench of their own
(``unit-dispatch-queue``). It compares ``out_valid``, the head job and
``count`` on every cycle with an ideal first-in first-out list, and it
checks on every cycle that the bank a write buffer drains to sees neither a
read nor a second write. It counts the storage events that each case needs
and fails when one of them never happens. In a copy of the RTL with the
bank compare of the write buffer inverted, the head check failed on cycle
298.

The dispatcher proof passes at depth 16 (``make formal-dispatch-prove``,
472 s), and so do its cover run (``make formal-dispatch-reach``, 14 s) and
its unbounded run (``make formal-dispatch-unbounded``, 25 s). Its harness
has a four-entry queue RAM, which is two banks of two words. On a copy with
covers added to the queue, the cover run reached a write that meets a read
on step 11, a buffer that drains and fills on one cycle and a clear on a
drain on step 12, and a read of the entry drained on the cycle before on
step 13. The in-order property of the bounded proof therefore sees these
events. A read and a write of one entry, with every RAM word in use, was
not reached in 16 steps, so only the unit test covers it. The unbounded run
keeps three properties, none of which looks at the queue's data.

The four Q^H words of a group are 819 words apart, more than three tiles,
so no two share a tile. In the three tiles that two levels share (tiles 3,
6 and 9), the lower level holds groups from 768, 717 and 666 up and the
upper level groups up to 204, 153 and 102, and the two ranges never
overlap. The channel store cases extend ``unit-chan-store``, whose model
compares every word that a read returns.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 83
     - A push and a pop on every cycle over a backlog of 1 to 12 jobs. With
       five jobs queued the prefetch buffer settles at two, one read is in
       flight and two words sit in the RAM. Write W then meets the read of
       W - 2 on cycle t and waits in the buffer, drains on t + 1 beside the
       read of W - 1 on the other bank, and is read on t + 2. With an even
       RAM count every write is buffered, and the buffer drains and fills
       again on one cycle.
     - none
     - Holds.
     - ``unit-dispatch-queue`` (stream case, 12 backlogs of 64 cycles)
   * - 84
     - Reads in bursts and reads whose word the head does not take. A push
       on every cycle with pops in bursts of 1 to 8 cycles and gaps of 1 to
       5, then pops on every second cycle and on two of three. On a cycle
       without a pop the word of the read in flight goes to the prefetch
       buffer, and the next read waits for room there.
     - none
     - Holds.
     - ``unit-dispatch-queue`` (burst and stall cases)
   * - 85
     - Two writes of one bank back to back while a read of that bank is in
       flight, and a second write to the bank of a full write buffer. Entries
       of one parity are never consecutive, so the write after a buffered one
       is on the other bank, and the read after the one it met is too.
     - none
     - Holds. The testbench checks the draining bank on every cycle of the
       run. The RAM write enable therefore takes no term for a read, and
       the queue checker asserts that no bank is read and written on one
       cycle and that a drain never meets a read of its bank.
     - ``unit-dispatch-queue`` (every case and 60,000 random cycles), the
       queue checker (``a_bank_read_or_write``, ``a_drain_misses_read``)
   * - 86
     - A clear or a reset with a buffered write. A clear on the cycle of
       the meet drops the buffer with the rest of the queue. A clear on
       the drain cycle lets the stale word reach its row, which the queue
       writes again before any read because the pointers restart at 0. A
       reset that falls while the buffer is full drops it.
     - none
     - Holds.
     - ``unit-dispatch-queue`` (clear and reset cases, random clears and
       resets)
   * - 87
     - A read of the entry in the write buffer on an empty queue, by an
       enqueue and a dequeue on the same or the next cycle. The job goes to
       the head or the prefetch buffer and never to the RAM, which is
       written only behind at least four older jobs.
     - none
     - Holds.
     - ``unit-dispatch-queue`` (pass-through case)
   * - 88
     - The depth limit. 512 jobs queued with ``count`` at 512, then 1,064
       cycles of push and pop at that occupancy, in which both pointers
       wrap. With three more jobs every RAM word is in use, the read and the
       write pointer are equal, and a read and a write meet on one entry on
       every cycle. The read takes the old word and the write drains one
       cycle later. The dispatcher never fills the queue that far, but it is
       the only state in which the two meet on one entry.
     - none
     - Holds.
     - ``unit-dispatch-queue`` (depth and full-RAM cases)
   * - 89
     - Tile selection of every group of both banks. On the read cycle each
       level must select only tile floor((819 L + g) / 256), counted in the
       testbench from the word address, and the four levels four different
       tiles.
     - none
     - Holds.
     - ``unit-chan-store`` (tile map case)
   * - 90
     - Tile edges. The 26 groups with a word on the first or the last word
       of a tile, among them 0 and 818, whose words sit side by side in the
       shared tiles (words 50 and 51 of tile 3, 101 and 102 of tile 6, 152
       and 153 of tile 9). They are written on both banks in rising and then
       in falling order and read back after each pass, so a word written to
       a neighbour shows in either direction.
     - none
     - Holds.
     - ``unit-chan-store`` (tile edge case)
   * - 91
     - A read and a write of one bank on one cycle, where the two groups
       have words side by side in the shared tiles (818 written under a
       read of 0, and the reverse) or on both sides of a tile edge (205 and
       204, whose level-1 words are word 0 of tile 4 and word 255 of tile
       3). The read returns the old group and the write lands one cycle
       later.
     - none
     - Holds.
     - ``unit-chan-store`` (same-bank case)
   * - 92
     - The bank swap. Reads alternate between the banks every second cycle
       on a group that holds other data in each. A write drains beside a
       read of the other bank without waiting, and a write drains on the
       response cycle of a read of its own bank into tiles other than the
       read's (group 600 after a read of 301), while the response still
       comes from the read's tiles. Bank 0 is then claimed and reloaded
       while bank 1 is read.
     - none
     - Holds.
     - ``unit-chan-store`` (bank swap case)

Review of the sliding-window pool
---------------------------------

The budget pool was changed from a surplus capped at A times N to a window
of the last N REs, in which every RE holds its own balance and S is the sum
of the balances held. The change was worked through with numeric cases on a
window whose balances sit in a store read one cycle and written the next.
Rows 93 to 95 are cycles on which a credit, a clear and a budget meet, and
each of them leaks nodes into S that no entry holds when the steps of a
cycle run in another order. The results section now fixes that order
(clear, credit, budget, join, leave). Rows 96 and 97 hold.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 93
     - A credit lands on the cycle its own entry leaves. With A = 80, N = 4
       and s = 0, RE 1 takes B = 80, so its balance is 0, and visits 10
       nodes. Its credit of 70 lands on the cycle RE 5 leaves the queue and
       pushes RE 1 out of the window. A store read before its write on that
       cycle subtracts the old balance 0 while the credit adds 70, so S
       keeps 70 nodes that no entry holds. After five such coincidences S
       is 350, above A * N = 320.
     - major
     - The credit is added to its entry and to S in step 2, even when the
       entry leaves in step 5 of the same cycle, and the entry leaves with
       its credit. The budget of step 3 sees the credit.
     - ``unit-dispatch`` (``credit_leave``), and the dispatcher checker's
       assertion and the bounded proof (``p_pool_sum``) that S equals the
       sum of the balances held
   * - 94
     - A credit lands on a clear cycle. A credit applied after the clear
       of that cycle goes into S of the emptied window, although its entry
       has gone with the clear, and S again holds nodes of no entry.
     - major
     - The clear is step 1, and a credit is applied only to an entry that
       was in the window at the start of the cycle and was not cleared in
       step 1. Any other credit is dropped.
     - ``unit-dispatch`` (``credit_clear``), the same assertion and proof
   * - 95
     - The first dispatch after a clear takes its budget from S before the
       clear. The old window holds S = 6,000, and the first job of a symbol
       with A = 40 leaves on the clear cycle. With s = 0 it gets B = 256
       where the rule gives 40, and its balance of -216 is charged to the
       new window, which leaks in the same way as row 94.
     - major
     - The budget is step 3 and reads S after the clear of step 1, and the
       window is empty at the start of a + 2 after an abort on a.
     - ``unit-dispatch`` (``first_after_clear``, ``abort_full``),
       ``top_window_mode_switch``, the same assertion and proof
   * - 96
     - CAP below one path (max(1, L - 1) visits, K times that in K-best)
       would give a dispatched RE a budget that reaches no leaf set,
       whatever the window holds.
     - none
     - Holds. The strobe check refuses cap_nodes < floor_nodes, and FLOOR
       is at least one path.
     - the strobe-check tests (``unit-timing``, ``top_floor_boundary``)
   * - 97
     - A credit lands only while its entry is in the window, so the order
       in which the collector hands results to the LLR unit sets the
       budgets of later REs. A model with another order would expect other
       budgets.
     - none
     - Holds. The search section fixes the collector's round robins, and
       the model follows them.
     - the top-level tests, among them ``top_window_expiry`` and
       ``top_window_mode_switch``

Review of the record RAMs of the RE buffer
------------------------------------------

The entry records of the RE buffer moved from the sample words into three
record RAMs, each one ``fakeregfile_128x64`` with four or eight records to a
row and a pending row beside it. We worked through the cases where the
packed rows could change what the ports of the ingest show, and drove each
of them with a test that counts it and fails when it never happens. The
unit test counts the events inside the record RAMs, and the two top-level
tests count them in the model, whose cycle of every write and offered beat
is independent of the RTL. No case broke the design. Row 108 is a note on
the RTL, not a fault.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 98
     - A write meets a read of another record in its row. In the hold
       copy, beat k is written while beat k + 128 is offered. In a bank,
       RE k is written on the cycle of the rotation read of RE k - 256,
       or while the scrub pointer is in its row. A masked write into the
       row being read would spoil the other records of the read.
     - none
     - Holds. The write waits in the pending row and the read comes from
       the macro, which holds every other record of the row. A write into
       another row than a kept pending row goes to the macro on its cycle,
       so one pending row is enough.
     - ``top_ingest_record_rows`` (24 such writes in the hold copy),
       ``top_ingest_record_rows_bank`` (336 in bank 0), ``unit-re-ingest``,
       ``a_write_misses_read`` and ``a_second_row_goes_out``
   * - 99
     - A write and a read of the same entry on one cycle. The read used to
       be undefined and now returns the earlier record.
     - none
     - Holds. The rotation read, the scrub and the hold decision still
       exclude that record (``read_live``, ``scrub_valid`` and the
       occupant bypass), so the earlier record is never used.
     - ``unit-re-ingest`` (64 in the banks, 82 in the hold copy),
       ``unit-re-records``
   * - 100
     - Two writes into a row that stays read. The second merges into the
       pending row, and a lost slot would leave a stale record.
     - none
     - Holds. The slots of a kept row are kept and the new slot is added.
       A bank row is read on two cycles in a row only where a rotation
       read and a scrub read of that row meet. No ingest test puts two
       writes into the row on those cycles, so the merge of the bank RAMs
       is driven by the record RAM test alone.
     - ``top_ingest_record_rows`` (hold copy), ``unit-re-ingest`` (7 in the
       hold copy), ``unit-re-records`` (bank depth)
   * - 101
     - A long wait with ``tvalid`` high. The hold copy reads one row for
       as long as the offered beat waits, so a record written into that
       row stays pending, and the beats offered meanwhile read it.
     - none
     - Holds. The row stays pending as long as it is read and is written
       on the first cycle it is not. With every beat in row 0 the pending
       row took all eight slots, and each repeat or later beat of a
       waiting entry was answered from it.
     - ``top_ingest_record_rows`` (27 reads of a waiting record),
       ``unit-re-ingest`` (1,885 forwarded reads, a row kept for 1,792
       cycles)
   * - 102
     - A rotation read of bank b and a write into its row of bank b on the
       same cycle, while the other bank scrubs.
     - none
     - Holds. The write waits for one cycle, then the row is not read and
       the pending row goes to the macro. The other bank's record RAM is
       not involved.
     - ``top_ingest_record_rows_bank``, ``unit-re-ingest`` (1 in bank 0,
       25 in bank 1, and 168 and 132 writes beside a scrub read)
   * - 103
     - A bank record read on the cycle after its write, where the write met
       the scrub in its row. The second symbol of two that read the same
       entries two cycles apart writes each entry on the cycle after the
       first symbol's hit, and its own read of that entry follows.
     - none
     - Holds. The row is read again on the next cycle, so it stays pending
       and the read is answered from it, and the hit is taken.
     - ``unit-re-ingest`` (second symbol two cycles after the first at
       P = 8, 8 forwarded bank reads)
   * - 104
     - Reset right after a held write. The pending row is dropped, so the
       RAM keeps the record from before the write.
     - none
     - Holds. Every entry is free after reset, and a record is read only
       for a valid entry.
     - ``unit-re-ingest`` (reset with a pending row), ``a_read_as_written``
       on records written after reset
   * - 105
     - Abort while a record waits in a pending row. The record is written
       into the macro after the abort.
     - none
     - Holds. The abort frees the entries but the record stays the one
       last written, as the earlier RAM would hold it, and a newer write
       merges over it.
     - ``unit-re-ingest`` (beats 128 entries apart, round 1)
   * - 106
     - Era wrap and the scrub meeting a write. A scrub read of a record
       written on that cycle now returns the earlier record.
     - none
     - Holds. That word is skipped as before, and the next pass of the
       pointer clears it if it is stale.
     - ``unit-re-ingest`` (14 writes beside a scrub read in the era wrap,
       and the scrub meets a write scenario)
   * - 107
     - X from the RAM reaching logic. The behavioural array and the macro
       model return X when no read is made, and the pending data of an
       unwritten slot is X.
     - none
     - Holds. The banks read on every cycle, the hold copy's data is used
       only on the cycle after an accepted beat, which was read, and the
       pending data is selected only for a slot whose pending bit is set.
     - ``unit-re-records-macro``, ``a_read_as_written``
   * - 108
     - The merge of a write into a pending row that leaves on the same
       cycle (``write_merged`` with ``pending_out``) is not needed. Without
       it the write would be held and written one cycle later, which is
       also correct.
     - none
     - Not changed. We expect a mutant of that term to survive as an
       equivalent, which we have not proven.
     - reading of the RTL
   * - 109
     - Targeted faults in a copy of ``asd_re_records``: forwarding off,
       forwarded data of the wrong slot, the collision check on the entry
       instead of the row, the pending row released while it is read, a
       merge that drops the earlier slots, and no collision check.
     - none
     - Each was caught, by the read compare or ``a_write_misses_read`` of
       ``unit-re-records``, by ``a_write_misses_read`` in
       ``top_ingest_record_rows_bank`` and by the reference model's take
       cycles in ``top_ingest_record_rows``. They were chosen by hand for
       the review and are not rows of the mutant table.
     - ``unit-re-records``, ``top_ingest_record_rows``,
       ``top_ingest_record_rows_bank``

Review of the reset assertion rule
----------------------------------

The reset paragraph of the interface gains a rule for a reset of the block
alone, while the memory, the APB master, the RE source and the LLR sink
keep running. ``rst_n`` is then asserted synchronously to ``clk``, within
the input delay of the other inputs, and an asynchronous assertion comes
only with the resets of every interface attached to the block. The release
may come at any time and goes through the two-flop synchronizer. Sign-off
times ``rst_n`` through the clear pins to the output ports, so every port
shows its reset state on the first edge after ``rst_n`` falls, and the
paths inside the block are left untimed.

We worked the rule through against the specification and the top-level
reset tests. An RE beat in its handshake, ``irq``, read beats still to
come, the delayed-reset flops of the channel store and the RE ingest, and
RAM writes on the cycle ``rst_n`` falls hold as the specification stands.
The delayed flops are cleared at once, because the flop they take their
reset from is cleared by the synchronized reset. A RAM word that takes
garbage on the falling cycle is never read as valid, because every
readable entry has a valid bit or tag in flops that the reset clears, and
no RAM holds anything that must outlive a reset of the block alone. Rows
110, 111, 115 and 116 are settled in the reset paragraph of the interface
and row 112 in the register section. Row 113 is fixed in the layout
checks. Row 114 is an open gap in the sign-off, and the reset paragraph
states what the layout checks leave untimed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 110
     - A reset of the block alone while a read address waits, with
       ``m_axi_ch_arvalid`` high and ``m_axi_ch_arready`` low on the edge
       before ``rst_n`` falls. ``arvalid`` is low on the next edge without
       a handshake, which AXI4 allows only under ARESETn, and the memory's
       ARESETn stays high. The port checker does not judge
       ``a_ar_valid_held`` while the ports are in reset.
     - major
     - No design change, because the same flop must be cleared at
       power-on. The reset paragraph says that such a reset can withdraw
       ``arvalid`` and that the memory port must take a cycle with
       ``arvalid`` low as no transfer, as a slave or register slice does
       that acts only on ``arvalid`` and ``arready`` both high. Bursts
       taken before the fall are drained as the channel section says.
     - ``top_reset_ar_withdrawn`` (the memory holds ``arready`` low across
       the fall, the waiting address is withdrawn without a handshake and
       the bursts outstanding at the fall drain)
   * - 111
     - A reset of the block alone while an LLR word waits, with
       ``m_axis_llr_tvalid`` high and ``m_axis_llr_tready`` low.
       ``tvalid`` is low on the next edge, which AXI4-Stream allows only
       under the sink's own reset, and the words of every symbol in flight
       end without ``tlast``. A sink that frames symbols by ``tlast`` joins
       the cut symbol to the first one after the reset.
     - major
     - No design change. The reset paragraph says that the sink must take
       a cycle with ``tvalid`` low as no transfer, that the words of a cut
       symbol end without ``tlast``, and that the first word after the
       reset starts a new symbol, as its ``tuser`` shows.
     - ``top_reset_llr_withdrawn`` (framing across the reset),
       ``top_reset_egress_full`` (the waiting word is marked lost and
       never taken, ``a_lost_word_not_taken``)
   * - 112
     - An APB write in its access phase when ``rst_n`` falls, with the
       master running. ``pready`` is low on the next edge, and APB4 gives
       the master no way to drop the access, so it holds it until
       ``pready`` on r + 3 and the write acts on the registers as the
       reset left them. A held DESC_PUSH pushes a descriptor of slot 0,
       symbol 0 with no layers, ports or groups, and a reload strobe of
       that slot and symbol can bind to it and is then ignored for its bank
       counts. The register section calls such an access lost and has the
       master start it again, which performs it a second time.
     - major
     - The register section now says that an access under way when
       ``rst_n`` falls is held by a master that keeps running and completes
       on r + 3, so a read returns the reset value and a write takes effect
       once, on the registers after the reset, and that only a master reset
       with the block loses the access. Software that resets the block
       alone lets such a write complete before it programs the block
       again.
     - ``top_reset_apb_held`` for a write of CTRL.ENABLE,
       ``top_reset_desc_push_held`` for a write of DESC_PUSH, whose
       descriptor of reset values is claimed without a read and binds a
       strobe of slot 0, symbol 0 that is then ignored for its bank counts
   * - 113
     - The layout check of the rule fails a run only when no block port at
       all is reached from ``rst_n`` through a clear pin, and it counts
       every output bit alike, also those that no clear reaches (the tied
       fields of the read address). A handshake port whose flop has lost
       its clear then passes beside one that is reached. The reset section
       of ``syn/pnr_checks.tcl``, run in ``sta`` on two ASAP7 flops with
       0.9 ns port delays, one with a clear driving ``m_axi_ch_rready`` and
       one without driving ``m_axi_ch_arvalid``, writes ``reset_assertion
       ports 2 reached 1``, and ``syn/pnr_report.py`` accepts it.
     - minor
     - The check counts the six handshake ports that the reset clears
       (``s_apb_pready``, ``irq``, ``s_axis_re_tready``,
       ``m_axi_ch_arvalid``, ``m_axi_ch_rready`` and
       ``m_axis_llr_tvalid``) on their own, and the report fails a run
       that has one of them as a port and does not reach it.
     - ``syn-pnr-report`` (a run with one of two handshake ports reached
       fails), the layouts of ``asd_regs`` and ``asd_chan_fetch`` (2 of 2
       each), and ``a_quiet_in_reset`` in every top-level test for the
       RTL
   * - 114
     - No layout holds the block's ports. The layout check starts from the
       ``rst_n`` pin of a unit, which carries the synchronized reset, with
       the 0.9 ns input delay of every other input, and ``asd_top`` is only
       synthesized, with its units as black boxes and ``rst_n``
       false-pathed. The clear-to-output delay of the synchronizer's last
       flop and the reset net between the units lie on the path of the rule
       and are timed nowhere. ``asd_regs``, ``asd_re_ingest``,
       ``asd_chan_fetch`` and ``asd_egress``, which drive the ports that the
       reset clears, are given the whole 1.2 ns between the input and output
       delays.
     - major
     - The reset paragraph says that the layout checks time the path from
       the ``rst_n`` pin of each unit and that the synchronizer and the
       block's reset net are not timed. A budget for that part is open. It
       needs a share of the cycle taken from the units' ``rst_n`` input
       delay, which can be checked only in a layout of ``asd_top``, and
       none is made.
     - none
   * - 115
     - A release that is not synchronous to ``clk``, which the rule
       allows. The register and ingest sections put the first access and
       the first beat on r + 3 and ``tim_now`` = 0 on r + 2, with ``rst_n``
       high from cycle r. When ``rst_n`` rises inside the setup and hold
       window of the synchronizer's first flop, that flop can take it on
       either edge, so the rise alone does not fix r.
     - minor
     - The reset paragraph says that for such a release r starts with the
       first edge at which the synchronizer takes ``rst_n`` as high, which
       can be one edge after the one that follows the rise.
     - ``top_reset_apb_last_cycle`` and ``top_reset_early_traffic`` for a
       release half a cycle before an edge, as the testbench gives every
       reset. A zero-delay simulation cannot release inside the window
   * - 116
     - A reset that rises again soon after it falls. The rule lets the
       release come at any time, also before the next edge, but the clear
       pins of the synchronizer have a minimum pulse width (``RESETN`` of
       the ASAP7 flops). A shorter pulse can leave the synchronizer's
       output with a runt pulse, which clears some flops and not others.
     - minor
     - The reset paragraph says that ``rst_n`` must stay low across at
       least one rising edge of ``clk``.
     - none. Every reset of the top-level tests lasts several cycles
   * - 117
     - A reset of the RE ingest that falls between two edges in mid-traffic
       and is low across a single edge. Most flops behind
       ``s_axis_re_tready`` are now cleared on the edge from
       ``sync_rst_n_q``, so until that edge the holding register, the entry
       valid bits and the read request keep their state, while the table
       empties and the source keeps offering beats.
     - none
     - Holds. ``tready`` falls within the cycle through ``live_q``, no
       counter pulse or read answer comes from before the fall, and a later
       use of the same tag with the same era finds none of the entries
       written before it. The beat offered on the first cycle after the
       release is taken and dropped as past-limit, because the table is
       empty. Copies of the RTL without the clear of ``entry_valid_q``,
       without the clear of ``hold_q``, without ``live_q`` in ``hold_leave``
       or without the clear of the read answer each fail the scenario.
     - ``unit-re_ingest`` (one-edge reset in mid-traffic, rounds 0 and 1)
   * - 118
     - A beat in the holding register when ``rst_n`` falls. The register is
       cleared on the next edge only and the table empties at once, so the
       beat would leave on the cycle of the fall as a past-limit beat.
     - none
     - Holds. ``hold_leave`` is gated by ``live_q``, so the beat is neither
       written nor counted. A copy of the RTL without that term pulses
       ``ing_regs_past_limit`` on the cycle of the fall.
     - ``unit-re_ingest`` (reset in mid-traffic, and both rounds of the
       one-edge reset, with the beat just taken and with the beat waiting
       for a held entry)
   * - 119
     - A rotation read whose answer is due on the cycle of the fall or on
       the release cycle of a one-edge reset. ``read_valid_q`` is cleared
       on the edge, while the record of the request may still match.
     - none
     - Holds. The answer flop is cleared at once through
       ``delayed_rst_n_q`` and stays clear across the release edge, and
       ``read_valid_q`` is cleared on the edge before that, so no hit comes
       out. The unit test also requires the answer to stay low while
       ``rst_n`` is low.
     - ``unit-re_ingest`` (answer due on the cycle of the fall in round 1
       and on the release cycle in round 0). A copy without the clear of
       the answer fails on the release cycle
   * - 120
     - An assertion late in the cycle, or asynchronous at power-on. The fall
       reaches the D pins of the edge-cleared flops through the clear arc
       of ``sync_rst_n_q`` and a fanout of about 1,100 flops, which no check
       times, so some of them can miss the first edge.
     - none
     - Holds. ``sync_rst_n_q`` is low at every edge up to and including
       the one after the release, so each of these flops is cleared again
       by an edge at which the clear is an ordinary timed path. Until then
       ``live_q`` keeps ``tready``, the writes and the counter pulses low
       and ``delayed_rst_n_q`` holds the read answer. A late fall can leave
       at most a RAM word or record written on the first edge, whose valid
       bit the next edge clears.
     - none. A zero-delay simulation clears every flop on the first edge
   * - 121
     - A release of ``rst_n`` that is not synchronous to ``clk``, now that
       the ingest leaves reset from three flops.
     - none
     - Holds. The ``rst_n`` of the units is the last stage of the
       synchronizer, which rises just after an edge, so ``live_q``,
       ``delayed_rst_n_q`` and ``sync_rst_n_q`` leave reset on the same
       edge. The release at the block's port is row 115.
     - none. No unit sees an asynchronous release
   * - 122
     - A table entry that becomes valid on the release cycle.
       ``table_valid_q`` and ``era_q`` are cleared on that edge while
       ``newer_q`` is not, so the entry counts as fresh on two cycles, and
       an entry that becomes valid on the second of them is ordered by tag
       number instead of by age.
     - none
     - Not reachable. The timing unit is reset with the ingest, and a table
       entry becomes valid only after an accepted strobe, which needs
       ``ENABLE`` set by an APB write that completes on r + 3 at the
       earliest. The reset comment of the RTL rests on this.
     - none, for that reason
   * - 123
     - Power-on from an unknown state. The edge-cleared flops are unknown
       until the first edge with ``sync_rst_n_q`` low, and ``occupant_q``
       has no reset.
     - none
     - Holds. ``live_q`` keeps ``tready`` and the counter pulses low until
       then. The reset check of ``dv/gate/run_gate.py`` passes on a
       synthesized netlist of this RTL, with 1,075 checks of five control
       outputs.
     - the reset check of ``make gate``
   * - 124
     - A flop in the cone of ``s_axis_re_tready`` that still has a clear
       pin. The record RAMs take their reset from ``delayed_rst_n_q``, and
       ``newer_q``, the scrub state and ``abort_q`` are still cleared by
       ``rst_n``.
     - none
     - Holds. In the synthesized netlist the combinational cone of
       ``s_axis_re_tready`` holds 1,120 flops, the three record macros and
       ``tim_sym_table``, and ``live_q`` is the only one of the flops with a
       clear pin. The pending row flag of a record RAM reaches its read data
       only through ``forward_q``, and the other flops cleared by ``rst_n``
       feed D pins and macro inputs alone.
     - reading of the netlist. The layout check (``make pnr-unit``) times
       the path
   * - 125
     - Synthesis could merge ``live_q``, ``delayed_rst_n_q`` and
       ``sync_rst_n_q``, which have the same D input and clear.
     - none
     - Holds. The synthesized netlist keeps the three as separate flops,
       each with the keep attribute. A merge of ``sync_rst_n_q`` with
       either of the others would add no clear pin to the port path,
       because it drives only D pins, so only a merge of ``live_q`` with
       ``delayed_rst_n_q`` would matter.
     - reading of the netlist
   * - 126
     - ``head_select_q`` of the egress FIFO has no reset and copies
       ``head_from_ram_q``, which has one. The two could differ while an
       LLR word is offered.
     - none
     - Holds. Both take ``ram_read`` on every edge with ``rst_n`` high.
       While ``rst_n`` is low, ``head_from_ram_q`` is cleared and
       ``head_select_q`` takes ``ram_read``, which is low because
       ``ram_count_q`` is cleared too, so the two agree after the first
       edge of any reset. Between the fall and that edge they can differ,
       but ``head_reg_valid_q`` is cleared as well and ``tvalid`` is low. A
       copy whose select holds through the reset also passes, because the
       first edge after the release sets it before a word can be offered.
     - ``unit-fifo`` (164 resets of the egress FIFO, 150 of them with the
       head read from the RAM and 145 one edge wide, with the select
       compared with the head flag whenever a word is offered). Copies with
       a select that holds while the head is kept, or lags by a cycle, fail
   * - 127
     - Copies of the RTL without the edge clear of ``read_valid_q``,
       ``table_valid_q``, ``occupant_fresh_q`` or ``era_q`` still pass
       ``unit-re_ingest``.
     - none
     - Not changed. The first three take a low D input on every edge in
       reset, because the rotation reads stop, the table empties and no
       beat is accepted, and an era that goes on counting across a reset
       only leaves the older records stale sooner. The clears set the
       power-on state, which a two-state simulation does not show.
     - none, for that reason

Review of the ready-queue cut
-----------------------------

The ready queue now removes the jobs of cut REs at once when a flush is
pulsed, instead of dropping them one per turn at the head, and the queue
bound counts the deadlines of live jobs only. The change follows a case on
the default build. A symbol of 1,400 REs (4 layers, 256-QAM, L = 988,
P = 2.0, W = 924) strobed on T - 2,000 was cut at kf = 634 by a symbol of
100 REs (L = 256, W = 192) strobed on T. About 355 jobs of REs 634 to 988
waited behind the kept jobs, so RE 0 of the new symbol reached the head
after its reorder-buffer read on T + 248, and the read missed.

We tried to break the new rules with timelines worked through by hand
against the results, timing and register sections, and read the RTL of the
other units that carry items of cut REs. Row 128 is a fault in the removal
rule and rows 129 to 131 are faults in the text. Their fixes are in the
results section. Rows 132 to 135 hold, and row 133 adds a sentence to the
Cut paragraph of that section.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 128
     - A removed job counts as having left on f + CUT_LAT - 1 for the job
       behind it, also when the job ahead of the removed ones is still
       waiting. In the case above on one PE, kept RE 633 of the old symbol
       has D = T + 110 and a need of 3, so it can wait at the head for the
       context of its phase until T + 86. RE 0 of the new symbol is
       presented on T + 73, and the rule gives it its first turn on T + 75
       while RE 633 is still at the head. Two jobs then take turns on one
       cycle, and the newer one can be dispatched first.
     - major
     - The Cut subsection no longer says when a removed job left. The
       removal only has to be complete by f + CUT_LAT (16 cycles), and it
       states the bound that the timing unit keeps: when the range of a
       flush holds a queued job, no job is presented after f until the
       cutting symbol's first job on T + 73, after every removal. The
       design removes the range from the tail of the queue, and its
       checkers assert the bound (``a_no_job_under_cut``,
       ``a_no_arrival_under_cut``).
     - ``top_cut_queue_one_pe``, ``unit-dispatch`` (case ``cut``)
   * - 129
     - The Cut paragraph puts the first job of the cutting symbol on
       R_0 + 8 >= T + 72. The rotation unit presents a job on R_k + 9.
     - minor
     - The paragraph reads R_0 + 9 >= T + 73, as the timing section does.
       The conclusion is unchanged.
     - none, a fault in the text only
   * - 130
     - A job of the cut range whose turn falls on T + 49 reads the table of
       T + 48, before the live limits fall, so it is dispatched or erased,
       and an erasure pulses DEADLINE_MISS for an RE that never leaves. The
       Cut paragraph and the drop rule say that the drop rule drops every
       cut job that takes a turn, and the queue bound sorts the jobs ahead
       of a job J into removed jobs and live jobs, which leaves out the cut
       jobs that take a turn.
     - minor
     - The Cut paragraph says that such a job is dropped on a turn from
       T + 50 on and can still be dispatched or erased on T + 49, as
       Sequence numbers across a cut in the timing section says. The queue
       bound names the cut jobs that take a turn. They leave by
       f + CUT_LAT <= T + 68, and no live job is presented behind them
       before T + 73.
     - ``top_cut_sweep``, ``top_cut_sweep_one_pe``, ``top_flush_two_tags``
   * - 131
     - The occupancy bound Q(W, P) is written for one symbol. The last kept
       RE of a symbol and the first RE of the next can rotate two cycles
       apart instead of P, so each boundary in the queue can add a job.
       With four symbols at W = 45,298 and P = 89.0078, the smallest P that
       the ready-queue check allows at that W with ``NUM_PE`` = 24, and
       boundaries two cycles apart, 511 jobs can be queued on one cycle
       where Q is 510. With one PE the figures are 512 and 511 (W = 44,623,
       P = 87.5039).
     - minor
     - The queue bound says that the jobs queued on cycle t rotated from
       t - W + 160 to t - 9, with W of the oldest symbol that has a job
       queued. Its own ready-queue check and the joint checks of the
       younger symbols keep W + NUM_PE * 4 within 510 times each pacing in
       the queue, and the occupancy is at most Q(W, P) + 1 with the
       smallest of them. That is 511 at ``NUM_PE`` = 24 and 512 at
       ``NUM_PE`` = 1, counting the job that arrives, so the queue is never
       full when a job arrives.
     - none. The worst case needs the head to wait for a context across the
       whole window, which searches of at most 12 + 4 * 256 cycles do not
       allow
   * - 132
     - Whether the jobs from s to n are exactly the jobs of the cut REs. We
       tried a decision that cuts two older symbols (the older at kf, the
       younger from 0), a symbol cut a second time after its first cutter
       was cut whole, ignored strobes between the symbols, a range across
       seq 65,535, cut REs that left the rotation unit as erasures, and
       jobs of REs cut by an earlier decision whose seqs the cutting symbol
       took over.
     - none
     - Holds. A symbol keeps only REs whose slots are at least two cycles
       before the first slots of every younger one, so the REs that a
       decision cuts are the last ones in rotation order, and their seqs
       run without a gap from s to the next base. An RE cut on the rotation
       timeline rotates on R_0 - 1 >= T + 63 or later and gives no job, and
       every other cut RE gives its job by T + 49. The jobs of the range
       are therefore the newest in the queue, and no job follows them
       before T + 73. A removal therefore takes a tail of the queue and
       never a live job. The jobs of an earlier cut have left by then.
     - ``top_cut_sweep`` and ``top_cut_sweep_one_pe`` (cuts that keep 0,
       34, 284, 634 and 1,390 REs), ``top_flush_two_tags`` (two tags cut
       from k = 0 by one decision), ``top_egress_seq_wrap`` (cuts across
       seq 65,535), ``unit-dispatch`` (cases ``cut`` and ``cut_tags``). No
       top-level test cuts one symbol twice
   * - 133
     - The seq n and the range it gives, where they differ from the jobs in
       the queue. n can name a job presented long before the flush: after
       a run of symbols whose REs are all erasures, after an abort that
       emptied the queue, before any job since reset, or a job of an
       earlier cut. d is then below 2^15 for about half of the cut points
       while no job of the range is queued. The range can also hold fewer
       jobs than d + 1, because cut REs with late samples or channels are
       erasures and cut jobs that took a turn have left. We also tried
       flushes on consecutive cycles, an abort between the decision and
       its flush pulses, and an abort on f + 1.
     - none
     - Holds. The rule removes the queued jobs whose seq lies in the range,
       and in each case these are exactly the cut jobs still queued, or
       none. An abort empties the queue, and no cut job is presented after
       it. A removal that moved the tail back by d + 1 entries would take
       live jobs, or more jobs than the queue holds, so the Cut paragraph
       says that the range can hold fewer than d + 1 jobs and that n need
       not be queued.
     - ``top_egress_seq_wrap`` (cut points of 22 symbols without samples
       pass a stale n, and jobs on every third RE of the first cut range),
       ``top_flush_two_tags`` (flushes on consecutive cycles),
       ``unit-dispatch`` (case ``cut_edge``). No top-level test has an
       abort between a decision and its flush pulses
   * - 134
     - The premises of the induction in the queue bound. We tried a kept RE
       whose output slot is two cycles before the new symbol's first,
       symbols at W = 192, a K-best symbol with K = 8 behind a depth-first
       one, and the wrap of ``tim_now``.
     - none
     - Holds. The deadline of every job is O_k - E_TAIL, so the overlap
       rule gives two cycles between symbols and P >= 2 gives two within
       one. TL is 0 from D - 15, and c_J + 2 = R_k + 11 lies below
       D_J - 16 = R_k + W - 160 for every W above 171. The last search
       erasure of RE k comes on D_k - 15 = O_k - 159 at the latest, within
       the DEADLINE_MISS range of R_k + 11 to O_k - 157 and on r - 151,
       before the r - 149 of the latest-write table. A K-best job with a
       need of 24 behind a depth-first job that waits to its last turn
       finds its erasure point (D - 107) passed and leaves as an erasure
       by D - 16, as the queue bound allows.
     - ``top_cut_queue_short``, ``top_cut_queue_short_one_pe``,
       ``top_cut_sweep`` and ``top_cut_sweep_one_pe`` (every DEADLINE_MISS
       pulse against its range), ``top_tim_now_wrap``. No test puts a
       K-best symbol behind a depth-first one at a cut
   * - 135
     - Other places where items of cut REs wait beside live ones on their
       way to the reorder buffer: the PE contexts and job stores, the PE
       registers, group buffers and output buffer of the collector, the LLR
       unit, the write path and output FIFO of the egress, the RE buffer
       and the rotation unit.
     - none
     - Holds. The ready queue is the only first-in first-out list among
       them. Each context has its own issue phase and job store, so a
       search of a cut RE delays no other search. The collector bound
       holds for any mix of results, and a cut only removes results. The
       LLR unit is a fixed 4-cycle pipeline, each reorder-buffer source
       writes its own RAM on the arrival cycle, and the output FIFO takes
       only words of slots, which cut REs never get. The RE buffer frees
       the entry of a cut RE on the cycle its live limit falls, and the
       rotation unit takes one RE per slot.
     - ``top_flush_output_buffer``, ``top_flush_group_buffer``,
       ``top_ingest_flush_write``, ``unit-pe-cuts``, ``model-collect``

Review of the reset gates at the ports
--------------------------------------

Every output of the block but the tied fields of the read address and the
LLR payload now goes through an AND gate with the block's own ``rst_n`` pin
(``asd_port_gate``, 79 bits). For a reset of the block alone the ports then
fall within the cycle through the gates, and the synchronizer, the reset net
to the units and their clear pins leave the path of the rule. The gates are
laid out alone in the run ``asd_port_gate``, with 0.30 ns added to the input
delay of ``rst_n`` for the net from the block's pin and 0.10 ns of a unit's
output budget left to the gate. This answers row 114 for the ports.

We tried to break the scheme with the release at any time, the units still
out of reset on the edge after the fall, short pulses, the timing
allowances and the checks that a chip team would run. We read the RTL of
``asd_top``, the gates, the synchronizer and the units that drive the gated
ports. Every gated unit output is 0 while its unit is in reset, also before
the first edge at power-on, because each is decided by flops with an
asynchronous clear (``pready_q``, ``pslverr_q``, ``prdata_q``, the interrupt
flops, ``live_q``, the address flops and ``m_axi_ch_rready`` of the fetch,
and the head valid flops of the output FIFO). Rows 137, 142 and 144 hold.
Row 138 is a fault in the reset paragraph of the interface. Rows 136 and
139 to 141 leave parts of the path in no layout or outside the run's stamp,
and rows 143 and 145 are open for the chip team.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 136
     - The release of ``rst_n`` before the clears have reached the units.
       The gates let the ports go at the rise of ``rst_n``, and a port then
       shows its unit's output, which is 0 only once the synchronizer's clear
       has crossed the reset net of the whole block and the clear pin and
       output logic of the unit. The rule allows a fall 0.9 ns after an edge
       and a rise just after the next edge, so that path must end within
       about 2.1 ns. Otherwise a port that was high at the fall (for example
       ``m_axi_ch_arvalid`` with its address) rises again at the release,
       not on a clock edge, and falls when the clear arrives. No layout
       times the path, and the interface now calls it off the assertion
       path.
     - minor
     - Each gate takes the synchronized reset as well (``rst_n`` and
       ``rst_sync_n``), so the ports stay low until the synchronized
       release, one to two edges after the rise, when the clears have long
       acted and the units still drive 0. The fall stays on the pin. The
       new input releases on an edge and is timed in the gate run as an
       input of a unit is (0.9 ns).
     - layout run ``asd_port_gate`` for the timing. Zero-delay simulation
       clears the units together with the pin, so no test shows the race
   * - 137
     - The units still out of reset on the edge after the fall, which the
       untimed reset net of row 136 allows. Each port is low at that edge,
       but its unit acts on its own output. ``asd_regs`` commits an APB
       write with ``s_apb_pready`` low at the port, the fetch counts an
       address handshake and takes a read beat that the memory did not
       see, the egress pops an LLR word that the sink did not take, and the
       ingest takes an RE beat into ``hold_q`` that the source still offers.
     - none
     - Holds. Every flop that these transfers change is cleared by the
       synchronized reset, which stays low for at least two more edges, or
       is read only behind a valid bit or tag that it clears. The master
       holds its access and completes it once on r + 3, on the registers
       after the reset, as rows 112 and ``top_reset_apb_held`` have it. The
       memory keeps the beat that ``m_axi_ch_rready`` refused, and the quiet
       time after the reset drains it with the other outstanding bursts. The
       popped word is one of the words that the reset cuts. A beat in
       ``hold_q`` is not written once ``live_q`` is low, and the entry valid
       bits that would make a written record readable clear on the next
       edges. We propose to
       hold the synchronized reset high in
       ``top_reset_outputs_low_sync_hold`` until after the edge that
       follows the fall, so that a test has the units act on that edge.
     - reading of the RTL. ``top_reset_apb_held``,
       ``top_reset_desc_push_held``, ``top_reset_ar_withdrawn`` and
       ``top_reset_llr_withdrawn`` for the accesses and transfers held
       across the reset. ``top_reset_outputs_low_sync_hold`` keeps the units
       out of reset only up to 2.5 ns after the edge before the fall, so no
       test has a unit act on the edge after it
   * - 138
     - The reset paragraph says that the gates hold the ports low until the
       units leave reset, when every flop behind a gated port is at its
       reset value of 0. The gates let go at the rise of ``rst_n``, and from
       then until the synchronized release the units hold the ports low.
       Not every flop behind a gated port is at 0 either.
       ``s_axis_re_tready`` is also decided from ``hold_q`` and the entry
       valid bits, which clear on edges, and from ``occupant_q``, which has
       no reset. It is low because ``live_q`` is.
     - minor
     - The paragraph says that the gates hold the ports low until the
       synchronized release (row 136) and that every unit output behind a
       gate is 0 while its unit is in reset, so the ports change only on
       edges after the release.
     - ``a_quiet_in_reset`` for ``s_axis_re_tready``, ``s_apb_pready``,
       ``m_axi_ch_arvalid`` and ``m_axis_llr_tvalid`` on the edges up to
       the release. Nothing judges the other gated ports between the rise
       and the release, because ``top_reset_outputs_low`` samples only while
       ``rst_n`` is low
   * - 139
     - The gate's 0.10 ns is taken from the output budget of
       ``asd_regs``, ``asd_re_ingest``, ``asd_chan_fetch`` and
       ``asd_egress``, but their runs are still constrained with the whole
       budget (0.9 ns output delay). The +0.181 ns is the worst setup slack
       of the present layout of ``asd_re_ingest``, and ``make pnr-report``
       passes a later layout of any of the four with less. The same 0.10 ns
       must also hold the wires from the unit pins to the gates and on to
       the block's ports, of which the gate run leaves 0.015 ns at WC.
     - minor
     - Open. We propose to raise the maximum output delay of the gated
       outputs in the runs of those four units by ``GATE_DATA_ALLOWANCE``,
       so that their own layouts keep the gate's share. Until then the
       figure in the README is checked by hand after each layout.
     - none
   * - 140
     - The 0.30 ns for the net from the block's ``rst_n`` pin to the gates
       is not derived from a floorplan of the block. In the block the gates
       sit by four groups of ports, which can lie on different edges, while
       the gate run places all of them on a die of 25 um. The run has
       +0.624 ns of setup slack beyond the allowance, so the net may in fact
       take about 0.92 ns at WC, and no layout holds it.
     - minor
     - Open. The interface should give the allowance as a budget of the
       block's layout, derived from the distance between the pin and the
       port groups when the block is placed, and the gate run keeps it.
     - ``asd_port_gate`` (+0.624 ns WC and +0.776 ns BC from the fall of
       ``rst_n`` with the allowance), for the gates alone
   * - 141
     - The allowances are set in ``syn/config.mk``, and the budgets and
       checks of the gate run in ``syn/constraints.sdc`` and
       ``syn/pnr_checks.tcl``. None of these files is in the digests of the
       run's ``run.txt``, which cover the file list, the sources and the
       floorplan file. After a change of either allowance,
       ``make pnr-report`` still reads the earlier layout of
       ``asd_port_gate`` as the present one and passes it.
     - minor
     - ``RESET_INPUT_EXTRA`` and ``DATA_INPUT_BUDGET`` are set in
       ``syn/floorplan/asd_port_gate.mk`` itself, which the stamp covers,
       and ``syn/config.mk`` holds no copy of them. The SDC and the checks
       are shared by every run and stay outside the stamp, as before.
     - ``make pnr-report`` on the line ``asd_port_gate``
   * - 142
     - Hold at the neighbours on the edge before the fall. The gate is the
       only path from an input of the block to an output, and the rule lets
       ``rst_n`` fall right at the edge (0 ns minimum input delay). A port
       then falls 0.058 ns after the edge at BC, with no clock-to-output
       delay ahead of the gate.
     - none
     - Holds against the minimum output delay of 0 ns that every port has.
       The net from the pin to the gates only adds to it. A chip team must
       still budget the path from the reset source through the block to
       the neighbours as a feedthrough, because it is not launched by the
       block's clock tree.
     - ``asd_port_gate`` (hold +0.133 ns WC and +0.058 ns BC from the fall
       of ``rst_n``)
   * - 143
     - A low pulse on ``rst_n`` that is too short to clear the synchronizer,
       which the rule forbids. An AND gate can pass a pulse that is too
       short for a clear pin, so a pulse across an edge can show a ready or
       valid low to a neighbour while the units, never reset, complete the
       transfer. The fetch then counts an address that the memory did not
       take and waits for its burst, an APB write is performed twice (a
       DESC_PUSH pushes two descriptors), and an LLR word is lost or an RE
       beat taken twice.
     - minor
     - The reset paragraph says that ``rst_n`` must be free of glitches,
       for example driven from a flop. No design change.
     - none, a rule of the interface
   * - 144
     - The LLR payload is left ungated. AXI4-Stream lets every sink read
       ``tdata``, ``tkeep``, ``tuser`` and ``tlast`` only with ``tvalid``,
       and the payload comes from the head register and the RAM output of
       the egress FIFO, so it changes only on edges and not at the release.
       The same holds for ``m_axi_ch_araddr`` and ``m_axi_ch_arlen`` with
       ``arvalid`` and for ``s_apb_prdata`` and ``s_apb_pslverr`` with
       ``pready``, and ``asd_regs`` already drives the last two 0 while
       ``pready_q`` is low. These 73 data bits are gated anyway, which puts
       73 loads on ``rst_n`` and a gate into 73 paths that need no change at
       the fall.
     - none
     - Holds. We propose to gate only ``s_apb_pready``, ``irq``,
       ``s_axis_re_tready``, ``m_axi_ch_arvalid``, ``m_axi_ch_rready`` and
       ``m_axis_llr_tvalid``, and to let the data ports keep their values
       until the units clear them, as the reset paragraph allowed before.
       That needs the paragraph and the reset output checker changed
       together.
     - ``top_reset_llr_withdrawn`` (framing across the reset),
       ``top_reset_outputs_low`` (every gated port low while ``rst_n`` is
       low)
   * - 145
     - Checks that a chip team runs. A reset-domain crossing check sees
       ``rst_n`` drive 79 outputs through logic, into neighbours that stay
       out of reset, and flags each one unless ``rst_n`` is declared as
       asserted on the clock for a reset of the block alone. For test, the
       ``rst_n`` input of each gate and its buffer tree can be observed only
       with ``rst_n`` low and the unit output high, but ``rst_n`` low also
       clears the units through the synchronizer, which has no test-mode
       bypass. Stuck-at-1 faults there cannot be detected. Verilator
       ``-Wall`` and slang take ``rst_n`` as data without a warning.
     - minor
     - Open. The crossing needs a waiver that cites the reset rule of the
       interface. Scan insertion, when it is added, needs a test-mode
       bypass of the synchronizer so that the gates can be tested.
     - ``make lint`` (clean, and blind to both). Nothing checks reset
       crossings or test coverage, because the flow has no scan insertion

Review of the layout flow changes
---------------------------------

The port gates now take the synchronized reset from a flop of their own in
the synchronizer (``gate_hold_q``, set by ``rst_n`` and loaded with the
inverse of the first stage), because in the top-level synthesis the gates
shared the net of the last stage with the reset pins of the eleven units and
their path to the ports carried that load. The dispatcher, the levels of the
QR array, the column sort and the input buffer of the QR engine and the
reset synchronizer got lines of their own in the run list, a port shell can
tie an output that its parent never reads, and ``make pnr`` runs its
layouts through a queue with a memory budget. The leaf merge forms both
outcomes of the label compare and selects last.

We tried to break these changes with reset releases at any time, netlist
effects of the shells, killed and partial layout runs and a module by module
walk of the run list. A proof with ``sat -tempinduct`` after ``async2sync``
holds ``gate_sync_n`` equal to ``rst_sync_n`` on every cycle from any state,
the miter of the old and new leaf merge is unsatisfiable in ABC, and no path
was found by which a failed or killed layout counts as passed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 146
     - ``sync_q[1]`` and ``gate_hold_q`` both sample the first stage. When
       that stage is still settling at the next edge, the two can capture
       different values, and the port gates then open one edge before or
       after the units leave reset. A single last stage would capture one
       value for both.
     - minor
     - Open. The event is the one that the synchronizer's MTBF counts, so
       it is as rare as a failure of the synchronizer itself. A single last
       stage with a kept buffer for the gates would remove it, once the
       flow can keep such a buffer through synthesis.
     - Not testable in zero-delay simulation. The reset output check
       requires the two equal at every edge outside the forced hold
   * - 147
     - The reset output check took either reset low as reset and forced
       both high under ``+reset_sync_hold``, so a gate copy released an
       edge late or early went unseen.
     - moderate
     - Fixed. The check compares the gate copy with the reset at every
       edge outside the hold. With the copy loaded from the last stage (one
       edge late), ``top_reset_outputs_low_one_pe`` fails on cycle 17.
     - every top-level test (``asd_tb_reset_out_chk``)
   * - 148
     - A run's stamp covers its file list, sources and floorplan files but
       not ``syn/config.mk``, the SDC or the layout scripts. After a change
       of the SDC, ``make pnr PNR_ONLY=<run>`` passes with every other line
       still timed under the old SDC.
     - moderate
     - Open. Listed in the known issues. The stamp should also hash the
       flow files that every run reads.
     - ``syn-pnr-report`` (sources, file list and floorplan cases only)
   * - 149
     - Each layout of the queue runs in its own process group. A hard kill
       of ``make pnr`` (SIGKILL) leaves the layouts running, and a rerun
       then removes a folder that an orphaned layout still writes.
     - minor
     - Open. Listed in the known issues. Ctrl-C and SIGTERM stop the
       layouts.
     - ``syn-pnr-queue`` (Ctrl-C cases)
   * - 150
     - ``asd_top`` holds one AND gate of its own
       (``pe_llr_result_fire``), and the QR containers hold sign
       extensions and constant selects. No layout line contains them.
     - minor
     - Open. Listed in the known issues. The nets between units are built
       in no layout either, because the block is not laid out whole.
     - none
   * - 151
     - The shell check filters the port-resizing warning for every shell,
       reads only parameters declared with the ``parameter`` keyword, and
       does not see a tied output bit on an instance wider than the black
       box. No present file meets any of the three.
     - minor
     - Open. Listed in the known issues.
     - ``syn-shell-parents``
   * - 152
     - The new leaf merge combines both outcomes with ternaries, so an X
       on ``used`` or on a compare gives X where the old ``if`` chain
       picked a branch. Verilator and the miter are two-state and cannot
       see it.
     - minor
     - Holds. The gate-level check runs netlists, whose X behaviour does
       not follow the RTL statements, and the RTL tests are two-state.
     - none
