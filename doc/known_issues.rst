Known issues
============

Failing tests, missed targets and features not yet built are listed here,
one bullet each. The test runner reads the test entries and reports their
failures as known.

- ``accuracy``: 0.931 of the default-budget LLR bits are within 2 LSB of clipped max-log, below the required 0.95 (the low-SNR cause is given below)
- The port checker counts the 256-cycle quiet time before the first channel read from the first edge with ``rst_n`` high, so it accepts a read up to two cycles early, and it checks ``rready`` from one cycle after the other ports leave reset.
- The port checker and the LLR sink judge nothing on the first clock edge of a run, because flops whose reset is low from time zero see no falling ``rst_n`` edge in simulation and keep random values until that edge. A port that is active on that edge alone is not caught.
- The APB master holds an access through a reset until ``pready``, so no test abandons an access at reset and starts it again.
- The sink's cycle rule under backpressure assumes no word is dropped, so random backpressure runs are kept below the rate that fills the egress FIFO, and overflow is tested only with scheduled ``ready`` levels.
- ``s_axis_re_tready`` can also fall when the write buffer of an RE buffer bank is full, which needs a run of beats that skip subcarriers so that one bank takes a beat on most cycles. The architecture allows back-pressure only for an entry that still holds an RE.
- The RE ingest unit test checks the RTL against a cycle model in its own testbench, written by the designer of the unit from the specification. No independent model of the ingest rules exists yet, and the random error mix runs on one seed.
- ``make elab`` finds undriven signals from the slang analysis and the Yosys check, which see whole signals only. Partly undriven vectors are caught by the Verilator lint alone.
- ``make syn-unit`` reports the setup slack at the end of the flow's floorplan stage, after its timing repair, and not that of the raw synthesized netlist.
- The egress write buffer of a reorder-buffer bank holds eight words. Words for one bank arriving on nearly every cycle for about 32 cycles would overflow it, and the lost word's read would then miss. A bound checker asserts that this never happens, and no unit test reaches it.
- The ready queue keeps whole jobs (661 bits) in its RAM, 512 entries, instead of compact entries with a group cache, so it is large.
- A strobe refused by the timing unit (check still running, or all four symbol table entries valid) creates no table entry, so its beats cannot be attributed to a tag. Four valid entries take a strobe storm or several ignored strobes within one symbol time, because an ignored entry is held for 16,384 cycles and an aborted one until its scheduled release.
- The timing unit test answers every bind request, after 1 to 31 cycles. The no-answer case (treated as a descriptor miss at T + 40) is covered only by the checker assertion, not by a test.
- The wrap of ``tim_now`` at 2^32 cycles is not simulated. The timing arithmetic is modulo 2^32 by construction, and no test runs long enough to cross it.
- The timing and register unit tests compare the RTL against cycle models written from the specification by the same designer, with different algorithms (a direct scan over k for the overlap cut, a direct product for every slot cycle). The top-level reference model is the independent check.
- The reference model bounds the cycle on which each channel group reaches the store (fastest and slowest fetch) instead of following the fetch unit cycle by cycle. Its case writer stops on a definition whose descriptor binding or group presence at a rotation read falls between the two bounds, so no top-level test places a group's arrival close to its first rotation read.
- The reference model assumes that the write buffer of an RE buffer bank never fills, so it does not predict the ``tready`` drop of a stream of beats that skip subcarriers into one bank.
- The reference model's counters assume that every channel load it binds is fetched to its end, so an AXI error on a load that is discarded in mid-fetch would be miscounted. No test has one.
- ``asd_re_ingest`` synthesizes to about 78,000 cells besides its four RAM macros, most of them in the (tag, k) flops of the 1,024 buffer entries, their two lookups and the flush compare. A tag RAM would be much smaller but needs another way to free a flushed symbol's entries.
- The LLR accuracy figure from ``dv/model/accuracy.py`` is 0.931 of bits within 2 LSB of clipped max-log, below the requirement's 0.95. It is 0.73 at 20 dB, 0.99 at 25 dB and 1.0 at 30 and 35 dB (4 layers, 8 ports, 256-QAM, default registers), because at low SNR the default budget leaves bits without a counter-hypothesis. The hard-decision gaps are 0.05 dB (4x4 16-QAM) and 0.0 dB (4-layer 256-QAM).
- The channel fetch unit carries 0.5 beat per cycle only while each burst is outstanding for at most 256 cycles. With 256 cycles from the address handshake to the first beat, the largest latency of the testbench memory, eight 16-beat bursts carry 0.47 beat per cycle (printed by ``unit-chan-fetch``). That is below the QR's rate of one group per 8 cycles but above the 0.28 beat per cycle that a per-symbol reload of 819 groups needs.
- The channel fetch unit keeps a whole 16-beat noise burst in flops (4,096 bits) and a 128-beat buffer in a two-port RAM, so that noise bursts have full length and eight bursts can be in flight with ``rready`` held high.
- The channel store keeps Q^H as four 819-word RAMs per bank, one per sorted level, so that a group is read in one cycle. That takes 16 tiles of the 256-word macro per bank where one 3,276-word RAM would take 13.
- The channel fetch, channel store and rotation unit tests are driven by testbench models of the memory, the QR, the timing unit and the RE buffer written by the designer of the units. Only the rotation arithmetic is checked against the reference model (``gen_vectors.py rotate``), and the fetch and store rules are checked against cycle models in the testbenches, written from the channel specification.
- The sorted QR array is large. One 24-bit rotation cell synthesizes to about 35,000 cells and the diagonal cell to about 20,000, so the whole engine (4 diagonal, 6 R and 32 Q rotation cells) projects to about 1.2 million cells. Its largest level (318,507 cells), its cells and its front end have been synthesized, never the engine as a whole.
- The QR column sort keys use the top 10 bits of each H component. For weak channels (entries near 2^-7 of full scale) several columns can share a key and then keep their index order instead of their norm order.
- The K-best survivor and candidate lists are held in flops, 15,296 bits per PE and 367,104 bits at ``NUM_PE`` = 24, on top of the depth-first datapath, and the PE array has not been synthesized at full size.
- The collector's one-of-96 result multiplexer (875-bit records at ``NUM_PE`` = 24) has not been synthesized or timed.
- The PE's hard-decision assertion is checked only for jobs whose ``widen`` covers the largest bias sum, so the model's raw jobs with a smaller ``widen`` are compared with the model but not checked against the invariant.
- The LLR unit synthesizes to about 124,000 cells, because it multiplies all 32 differences of a result in parallel with full 24 x 24 products. It meets 3.0 ns at the slow corner at the floorplan stage, but its area is large for one result per cycle.
- ``make elab`` keeps the hierarchy at NUM_PE=24 and leaves ``asd_pe`` as a black box there. A combinational loop through module ports is found by the flat NUM_PE=1 run only, and at full size by the Verilator lint alone.
- ``asd_rotate`` synthesizes to about 151,000 cells (``make syn-unit``, 1.05 ns of setup slack at the slow corner). The 48 multipliers of y~ and the 21 of the per-group values are rebuilt for every RE, and the per-group values travel with each RE through four pipeline stages instead of being held once per group.
- The bank claim of the channel fetch unit depends in the same cycle on ``store_fetch_bank_busy``, which the channel store forms without a register from the symbol table, and the claim clears 819 valid bits in the store. That path crosses two units and has only been timed unit by unit, because the top-level step of ``make synth`` has not been run.
- The timed egress synthesizes to about 76,000 cells. Most of it is the reorder-buffer entry state (valid, erasure and sequence bits of 512 entries in flops, with three write ports) and the six-stage delay line of 306-bit words before the FIFO.
- The proofs of the dispatcher and the egress are bounded, at 16 and 20 cycles from reset with one PE, a four-entry ready-queue RAM, eight reorder-buffer entries and a four-word FIFO. They are not part of ``dv/tests.list`` because each run takes several minutes.
- With the default LLR scale (1.0) and search clip (8.0), every LLR of a 16-QAM symbol at 20 dB and above sits at the clip of 8, and the LLR step is one natural-log unit. The LLR arithmetic is checked bit for bit by ``unit-llr``, but a planted half-size LLR rounding constant passes ``top_one_pe``, whose LLRs are all at the clip.
- The full design projects to about nine million cells (24 PEs of about 299,000 and a QR engine of about 1.2 million), so place and route at full size is out of reach of the flow here, and ``make pnr`` does not exist yet.
- ``make synth`` has not been run in full. The five small units (``asd_regs``, ``asd_timing``, ``asd_dispatch``, ``asd_chan_fetch``, ``asd_chan_store``) and ``asd_pe`` have been run, and the black-box path was checked with ``syn/units_check.list``. The other large units and the top-level step, which needs a model of every unit, have not been run, so there is no whole-design figure and the paths between units are not timed yet.
- ``make synth`` drops the parameters of a black-boxed instance without comparing them with the defaults its unit was built with. A top level at another ``NUM_PE`` would be timed against units built for 24.
- Writing a timing model took 9 minutes per corner for ``asd_dispatch`` (31,000 cells and 48 RAM macros) but 2 minutes for ``asd_pe`` (299,000 cells, no RAM macro). The time does not follow the cell count, so it is not known for the other large units.
- The timing models of ``make synth`` are written at the floorplan stage, with ideal clocks and no wire parasitics, so the paths between units are timed without the wires between them. Hold slack is not reported.
- The coverage target (90 percent of lines and branches with the test plan's cover points) is not built.
- The mutant campaign (30 one-line faults drawn across the units, with its table and runner) is not built. Only the planted faults listed in the verification plan have been run.
- The bounded proofs of the dispatcher and the egress run with ``make formal`` but are not yet part of CI, and no property of them is proved unbounded.
- The gate-level check of the synthesized netlist (one top-level test, and leaving reset from X in Icarus) is not built.
