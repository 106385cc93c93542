Known issues
============

Failing tests, missed targets and features not yet built are listed here,
one bullet each. The test runner reads the test entries and reports their
failures as known.

- ``accuracy``: 0.807 of the default-budget LLR bits are within 2 LSB of clipped max-log, pooled over 15 to 35 dB, below the required 0.95 (the cause is given below)
- The port checker counts the 256-cycle quiet time before the first channel read from the first edge with ``rst_n`` high, so it accepts a read up to two cycles early, and it checks ``rready`` from one cycle after the other ports leave reset.
- The port checker and the LLR sink judge nothing on the first clock edge of a run, because flops whose reset is low from time zero see no falling ``rst_n`` edge in simulation and keep random values until that edge. A port that is active on that edge alone is not caught.
- The sink's cycle rule under backpressure assumes no word is dropped, so random backpressure runs are kept below the rate that fills the egress FIFO, and overflow is tested only with scheduled ``ready`` levels.
- No test makes a rotation read of an empty RE buffer entry meet an ingest write of that entry on the same cycle (a read of an omitted RE while RE k + 1,024 is written early). The ingest registers that the entry was written on the read cycle and counts the read as a miss with a zero sample, so the RAM's undefined word for that read is not used, but only reading the RTL shows it.
- The RE ingest unit test checks the RTL against a cycle model in its own testbench, written by the designer of the unit from the specification. No independent model of the ingest rules exists yet, and the random error mix runs on one seed.
- ``make elab`` finds undriven signals from the slang analysis and the Yosys check, which see whole signals only. Partly undriven vectors are caught by the Verilator lint alone.
- ``make syn-unit`` reports the setup slack at the end of the flow's floorplan stage, after its timing repair, and not that of the raw synthesized netlist.
- The ready queue keeps whole jobs (661 bits) in its RAM, 512 entries, instead of compact entries with a group cache, so it is large.
- A strobe refused by the timing unit (check still running, or all four symbol table entries valid) creates no table entry, so its beats cannot be attributed to a tag. Four valid entries take a strobe storm or several ignored strobes within one symbol time, because an ignored entry is held for 16,384 cycles and an aborted one until its scheduled release.
- The timing unit test answers every bind request, after 1 to 31 cycles. The no-answer case (treated as a descriptor miss at T + 40) is covered only by the checker assertion, not by a test.
- The capacity checks of the timing section bound the reuse of a reorder-buffer entry by the RE 512 seq later only for W up to 58,554 when symbols shorter than 512 REs put two or three boundaries between the two REs. A larger W needs a pacing above 115 cycles per RE, and no check refuses it. The reference model stops its case when a read finds its entry last written by another RE.
- The wrap of ``tim_now`` at 2^32 cycles is not simulated. The timing arithmetic is modulo 2^32 by construction, and no test runs long enough to cross it.
- The timing and register unit tests compare the RTL against cycle models written from the specification by the same designer, with different algorithms (a direct scan over k for the overlap cut, a direct product for every slot cycle). The top-level reference model is the independent check.
- The reference model follows the channel fetch exactly only for the first load of a test with a fixed-latency memory, and there it assumes windows for two delays the channel section leaves open (claim to first read, 0 or 1 cycle, and last beat of a group to its offer to the QR, 1 to 5 cycles). With the random-latency memory it bounds when each group reaches the store, and its case writer stops when a descriptor binding or a rotation read falls between the bounds.
- The LLR accuracy figure from ``dv/model/accuracy.py`` is 0.807 of bits within 2 LSB of clipped max-log, pooled over 15 to 35 dB at 4 layers, 8 ports and 256-QAM with the default registers, below the requirement's 0.95. It is 0.417 at 15 dB, 0.643 at 20 dB, 0.975 at 25 dB, 0.999 at 30 dB and 1.0 at 35 dB. At 15 and 20 dB an exact single-tree search within the default clip needs thousands of node visits per RE (4,500 on average at 20 dB), against the 84 that the array sustains at P = 3.625, so most bits of the upper levels leave at the search clip while their max-log LLR lies below it. The default budget policy cannot move nodes between REs that are all this hard. K-best with K = 4 as the default gives 0.835 (and a 16-QAM hard-decision gap of 0.41 dB). The hard-decision gaps are 0.05 dB (4x4 16-QAM) and 0.0 dB (4-layer 256-QAM). A second rule, tried in the reference model only, completes every path that differs from x_ML with one child per level and bounds the bias of the path's own symbols exactly. It reaches 0.852 pooled with a 16-QAM gap of 0.07 dB, still below 0.95, and it is not in the design or the model.
- The stored sigma^2 (UQ4.12) is about one LSB at 35 dB, so the clip distance of the search is 6.2 instead of 8.0 natural-log units there (25 instead of 32 LSB at the default LLR scale). The accuracy reference clips where the search clips, so this error is not counted in the LLR figure.
- The channel fetch unit carries 0.5 beat per cycle only while each burst is outstanding for at most 256 cycles. With 256 cycles from the address handshake to the first beat, the largest latency of the testbench memory, eight 16-beat bursts carry 0.47 beat per cycle (printed by ``unit-chan-fetch``). That is below the QR's rate of one group per 8 cycles but above the 0.28 beat per cycle that a per-symbol reload of 819 groups needs.
- The channel fetch unit keeps a whole 16-beat noise burst in flops (4,096 bits) and a 128-beat buffer in a two-port RAM, so that noise bursts have full length and eight bursts can be in flight with ``rready`` held high.
- The channel store keeps Q^H as four 819-word RAMs per bank, one per sorted level, so that a group is read in one cycle. That takes 16 tiles of the 256-word macro per bank where one 3,276-word RAM would take 13.
- The channel fetch, channel store and rotation unit tests are driven by testbench models of the memory, the QR, the timing unit and the RE buffer written by the designer of the units. Only the rotation arithmetic is checked against the reference model (``gen_vectors.py rotate``), and the fetch and store rules are checked against cycle models in the testbenches, written from the channel specification.
- The whole QR engine synthesizes to 958,421 cells and no RAM macro with 1.05 ns of setup slack (``make synth-unit UNIT=asd_qr``), 4% inside its budget of 1,000,000 cells. This is the count of the hierarchical netlist, because a flat run did not finish on this machine, and constants do not cross its kept module boundaries. The 24 Q cells of levels 1 to 3 take 413,000 of the cells (17,205 each), the six R cells 186,000, the eight Q cells of level 0 98,000, the four diagonal cells 74,000, the input buffer and the rest of the top 69,000, the column sort 48,000 and the deskew and metadata FIFOs 47,000. Each micro-rotation is mapped as an adder and a subtractor with a multiplexer, and a single adder with a conditional inversion came out larger with the flow's Kogge-Stone adders. The worst path runs from the input register through the masking into the partial sums of the column sort. The figure was measured before the signed-digit recoding of the gain constants moved from the two cells into the package. That move leaves the word-level netlist of both cells unchanged (compared after Yosys ``proc``, ``opt`` and ``wreduce``), but the engine has not been synthesized again since.
- The QR column sort keys use the top 10 bits of each H component. For weak channels (entries near 2^-7 of full scale) several columns can share a key and then keep their index order instead of their norm order.
- ``asd_pe`` synthesizes to 109,098 cells and 4 RAM macros (``make syn-unit UNIT=asd_pe FILES=rtl/asd_pe.f``), above the 80,000 cells that the architecture allows one PE. The largest part is the leaf pipeline with the soft-output state of the four contexts (32 counter-hypothesis metrics each, a 32-lane update and the result differences), followed by the partial-sum products, the slicers and the loop registers. In ``make synth`` the PE has 109,094 cells, and the array at ``NUM_PE`` = 24 with its 24 PEs has 2,657,697 cells (39,441 of them in the collector and its glue).
- ``asd_pe`` meets 3.0 ns at the slow corner with only 0.034 ns of setup slack at the floorplan stage (``make synth``), and this is the worst slack of the design. The path runs from the flush inputs, with 0.9 ns of input delay, through the context kill and the round robin of the result register to the multiplexer of the counter-hypothesis metrics and the 32 difference subtractors. The same round robin written as the array's shared function mapped this path 0.06 ns slower (-0.028 ns), so the result register keeps its own.
- The job store of a PE moves its four 589-bit entries by one place on every cycle, so that S1 reads its job without a multiplexer. These flops toggle on every cycle, which costs power that an addressed register file would not.
- ``unit-pe-array`` drives the array through stand-in PEs in its testbench that follow the PE's collection rule, not through ``asd_pe``.
- The PE's hard-decision assertion is checked only for jobs whose ``widen`` covers the largest bias sum, so the model's raw jobs with a smaller ``widen`` are compared with the model but not checked against the invariant.
- ``asd_llr`` synthesizes to 77,206 cells (``make syn-unit UNIT=asd_llr FILES=rtl/asd_llr.f``, +0.68 ns at 3.0 ns), above its budget of 60,000. Its 32 exact products per result are 16 x 24-bit Booth products with a saturation test, and most of the area is in them. A gain rounded to 12 significant bits, which changes the arithmetic, gave only 75,037 cells, so the arithmetic was kept.
- ``make elab`` keeps the hierarchy at NUM_PE=24 and leaves ``asd_pe`` as a black box there. A combinational loop through module ports is found by the flat NUM_PE=1 run only, and at full size by the Verilator lint alone.
- Most properties of the dispatcher and egress proofs hold only to a bound, 16 and 20 cycles from reset (``make formal``), with one PE, a four-entry ready-queue RAM, eight reorder-buffer entries and a four-word FIFO. abc pdr proves three properties of each harness without a bound (listed in the verification plan), and it did not close the others within the 300 seconds that ``make formal`` allows.
- ``make synth`` has been run on every line of ``syn/units.list`` and through ``make synth-report``, which passes. Its figures carry no wire delay or clock tree, and only the units and cells listed under place and route in the README have been laid out.
- ``make synth`` drops the parameters of a black-boxed instance without comparing them with the defaults its unit was built with. A top level at another ``NUM_PE`` would be timed against units built for 24.
- Writing the slow-corner timing model of a unit took 14 minutes for ``asd_dispatch`` (31,000 cells and 48 RAM macros) and 4 minutes for ``asd_chan_fetch``, against 6 minutes for ``asd_qr`` (about one million cells) and 2 minutes or less for every other unit (``make synth``, on a shared machine). The time follows the RAM macros and the port count more than the cell count.
- The timing models of ``make synth`` are written at the floorplan stage, with ideal clocks and no wire parasitics, so the paths between units are timed without the wires between them. Hold slack is not reported.
- Mutant M11 (``counts_ok_q <= 1'b1`` in the reset branch of ``asd_timing``) is waived. The register is written at the counts step of every check, before the decision step that alone reads it, and a check cannot start while another runs, so its reset value never reaches an output. An ``eqy`` run on the whole unit did not finish in 10 minutes, so the equivalence is argued, not proved.
- Mutant M30 (``want`` with the allowance cast to ``POOL_W - 1`` bits in ``asd_dispatch``) is waived. ``head_allowance_q`` is ``BUDGET_W`` bits wide, so the cast only zero-extends it and the sum is unchanged. ``eqy`` on the unit did not finish, and crashed with its partitions merged, so this equivalence is argued, not proved. No further row may be waived.
- The gate-level check of the synthesized netlist (one top-level test, and leaving reset from X in Icarus) is not built.
- The RE buffer keeps its entry records in RAM, one copy beside the samples in each bank and one in a hold copy of 1,024 words of 7 bits, so ``asd_re_ingest`` takes 48 RAM macros (``make syn-unit UNIT=asd_re_ingest FILES=rtl/asd_re_ingest.f``). Sixteen of them hold only records, which use 7 of each macro's 64 bits.
- The reorder buffer tells REs apart by their 16-bit seq. A record written by a flushed RE stays current until its entry is written or read again, so if no RE writes or reads that entry for the next 65,536 sequence numbers and the RE with the same seq then reaches its read without its own write, the read hits on the old record instead of missing. Every RE that gets a slot is written before it, so this needs a missing write as well. No test reaches it.
- A reorder-buffer read misses when the entry's last writer writes that entry again on the read cycle, because the RAM's output for that address is undefined. The behavioural RAM gives random data there, so the unit test would rarely notice if this rule were removed. The egress proof reaches the case, and it fails at step 6 when the rule is taken out.
- The egress checker's ``a_word_not_lost`` and ``a_read_takes_port`` restate the RTL's bank enables, so they fail only if those enables change. A lost or misplaced word is caught end to end by ``a_word_data_kept`` and ``a_word_on_its_slot``, which compare the output with the checker's own record of every write.
- The full design has 3,950,210 cells and 283 RAM macros (``make synth``), 2.66 million of them in the 24 PEs and 0.96 million in the QR engine, so it is synthesized bottom-up, and place and route at full size is out of reach of the flow here. ``make pnr`` lays out units and cells of up to about 40,000 cells instead.
- ``.ci/run`` has been timed on a clean clone limited to two cores of this 8-core machine (``taskset -c 0,1``, so ``JOBS`` is 2), not on a real 2-core machine, and other jobs ran on the remaining six cores meanwhile. At commit 859a834 it took 41 minutes (2,441 s): lint 73 s, coverage 1,645 s, elab 69 s, formal 244 s and mutants 410 s. The same run at commit e955367, before the build changes, took 77 minutes (4,649 s): lint 81 s, coverage 3,258 s, elab 79 s, formal 258 s and mutants 973 s. Most of the time is the coverage run, in which the model's top-level case writer runs for about 740 s, the top-level simulations take about 590 s of CPU time and the accuracy test about 180 s, and the builds most of the rest. The dispatcher's bounded proof alone takes about 250 s of the formal run. The RE ingest unit test was moved to -O1 after that run and has not been timed in a full run. Eight top-level tests were added after it (about 7 minutes of CPU time), and the last clean run on all eight cores took 15 minutes (924 s).
- A collection register that is taken can load again on the same cycle, so a PE's ``result_ready`` depends in that cycle on the round robins of the output and group registers, and the PE's load of a finished context follows it in the same cycle. ``make synth`` times this path through the PE's model. In an ``asd_pe_array`` run with the array's round robin written as a package function (logically the same, checked with a Yosys equivalence run), the worst path to a PE's ``result_ready`` started at the flush inputs (0.9 ns of input delay), reached the PE at 1.60 ns and had 0.91 ns of slack against the 0.50 ns setup time of the PE's model, and in the top-level run ``pe_llr_result_ready`` left ``asd_llr`` at 0.11 ns with 2.09 ns of slack into the array. The final ``make synth`` run reports only the worst path of each unit, which is not this one.
- ``asd_pe`` is not laid out (``make pnr``), because it is being reworked.
- ``asd_pe_array`` is not laid out at ``NUM_PE`` = 24, because with port shells for the PEs it is past the 40,000 cells of a layout here. ``syn/pnr.list`` runs it at ``NUM_PE`` = 4 instead (``asd_pe_array_pe4``).
- ``asd_llr`` is not laid out. It is past 40,000 cells and has no lane parameter or lane module to lay out at a reduced size.
- The column sort of the QR engine (``asd_qr_sort``, about 48,000 cells) and the top level of ``asd_qr`` (input buffer, masking, start schedule, row feed and output stage, about 69,000 cells) are not laid out. The sort is past 40,000 cells with no parameter to reduce it, and the top level is not a module of its own.
- Only the QR array cells of levels 1 to 3 are laid out. The level-0 cells, with their own gain constant and a Q cell that turns one constant, are not.
- Of the lines of ``syn/pnr.list``, only ``asd_regs`` had finished its layout when the README results were written, and ``asd_egress`` had failed. ``asd_re_ingest`` left -0.262 ns of hold slack at ``abort_q`` after the hold repair of its clock tree step and was still running. ``asd_re_ingest``, ``asd_chan_store``, ``asd_qr_diag``, ``asd_qr_rot``, ``asd_qr_rot_q``, ``asd_qr_noise``, ``asd_rotate_group``, ``asd_rotate_mac``, ``asd_chan_fetch``, ``asd_dispatch``, ``asd_timing`` and ``asd_pe_array_pe4`` have not been laid out yet.
- ``asd_egress`` fails its layout in clock tree synthesis (``make pnr-unit UNIT=asd_egress``). The hold repair reaches its buffer limit after 5,056 buffers with -0.394 ns of hold slack left at the write data inputs of the RAM macros. The failing paths start at the input ports and at ``rst_n``, whose 0 ns minimum delay is launched at the ideal clock edge, while the clock reaches the macros and flops 0.42 to 0.46 ns later. Other units with many input bits and a deep clock tree can be expected to fail the same way until the port delays account for the clock insertion delay of the unit that drives them. The SDC has not been changed for this.
