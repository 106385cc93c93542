Known issues
============

Missed targets, features and runs not yet built or not run, and known
weaknesses are listed here, one bullet each. The test runner reads the test
entries and reports a failure of such a test as known only when the test
exits with status 1, which the tests use for a missed figure or check, and its
log holds no Python traceback. A crash, a time-out or any other status is a
failure, and so is a test entry that names no test of ``dv/tests.list``.

Missed targets
--------------

- ``accuracy``: 0.937 of the default-budget LLR bits are within 2 LSB of clipped max-log, pooled over 15 to 35 dB, below the required 0.95 (the cause is given below). The test exits with status 1 for this miss only while both hard-decision gaps meet their targets and the LLR figure, to three places, stays at or above this recorded 0.937. Any other missed figure exits with status 3.
- The LLR accuracy figure, measured with ``make accuracy`` on the model's leaf-set search, is 0.937 of bits (0.9366 before rounding) within 2 LSB of clipped max-log, pooled over 15 to 35 dB at 4 layers, 8 ports and 256-QAM with the default registers, below the requirement's 0.95. It is 0.785 at 15 dB, 0.904 at 20 dB, 0.995 at 25 dB, 0.999 at 30 dB and 1.000 at 35 dB with the budget window at its default N of 255 (0.996 at 25 dB with the former capped surplus). At 15 and 20 dB every RE uses its whole allowance of 84 visits (mean and 99th percentile), so the figure there is set by the budget. The mean falls to 33.6 visits per RE at 30 dB and 33.0 at 35 dB. The hard-decision gaps are -0.008 dB (4x4 16-QAM) and 0.000 dB (4-layer 256-QAM), and no RE of these runs missed its deadline. The search in the design is the second scheme measured against this target. Variants of its completion step (completion in decreasing bit order, completion of levels 2 and up only, two greedy branches below each flip, and combinations of these) were then tried in a copy of the model on the same symbols, and none of them reached 0.95. The loss is mostly at 15 dB, where completion already takes a large share of the 84 visits of every RE, so closing the gap needs more visits per RE at low SNR or a cheaper depth-first walk, not a different completion.
- ``top_fetch_rate``: the read data rate at the block's ports is 0.4597 beat per cycle from the 500th beat of a load of 819 groups to its last, below the required 0.5, and 0.4463 from the first address handshake to the last beat, with 256 cycles from every address handshake to the first beat (``python3 dv/tb/run_top.py top_fetch_rate``)
- ``top_fetch_rate_one_pe``: the figures of ``top_fetch_rate`` on the one-PE build, 0.4597 and 0.4463 beat per cycle against the required 0.5 (``python3 dv/tb/run_top.py top_fetch_rate_one_pe``)
- The channel fetch unit carries 0.5 beat per cycle only while each burst is outstanding for at most 256 cycles. A memory that returns the first beat of every burst 256 cycles after its address handshake, the largest latency of the testbench memory, with the beats of a burst back to back and ``arready`` high, gives a read data rate at the block's ports of 0.4597 beat per cycle from the 500th beat of a load of 819 groups (3,328 beats) to its last, and 0.4463 from the first address handshake to the last beat, on both builds (``python3 dv/tb/run_top.py top_fetch_rate``). The first eight bursts are issued together, so seven of them find the data channel busy and start up to 105 cycles late, which lowers the second figure. Both are below the QR's rate of one group per 8 cycles but above the 0.28 beat per cycle that a per-symbol reload of 819 groups needs. The test exits with status 3 when either rate falls below these figures.
- ``asd_pe`` synthesizes to 172,248 cells and 4 RAM macros with +0.291 ns of setup slack (``make synth-unit UNIT=asd_pe``), above its cell budget of 160,000 (the unit synthesis table of the README). The first version of the leaf set gave 191,576 cells and +0.232 ns (``make syn-unit UNIT=asd_pe FILES=rtl/asd_pe.f``). Its arithmetic (``asd_pe_leafset``) was then redesigned, down to 54,034 cells, with +0.872 ns for the leaf set, the merge and the soft-output state together (``make syn-unit UNIT=asd_pe_leaf FILES=syn/sub/asd_pe_leaf.f HIERARCHICAL=1``, 119,401 cells). What is left in the leaf set is mostly its pipeline registers (about 3,400 flops), the two products R_00 b and the two squares b^2, the multiples of c and eleven 54-bit sums. Further cuts need a binary search for the best point and one subtraction per flip point that gives both the choice and the cost. Without the leaf set the PE was 118,908 cells (``make syn-unit UNIT=asd_pe FILES=rtl/asd_pe.f``) against the earlier budget of 80,000. With its loop split into the stage modules ``asd_pe_s1`` to ``asd_pe_s4`` the flat PE comes to 174,154 cells and 4 RAM macros with +0.164 ns (``make syn-unit UNIT=asd_pe FILES=rtl/asd_pe.f``), against 169,819 and +0.197 ns for the same target on the RTL before the split. The elaborated designs have the same 11,878 flop bits and differ by twelve 4-bit multiplexers before mapping, so the growth comes from the mapping of a netlist in another order. With its leaf side split into modules as well, the same target gave 172,536 cells and +0.290 ns. The leaf merge that forms both outcomes of its label compare and selects last adds 3,399 cells (168,849 to 172,248 in ``make synth-unit UNIT=asd_pe``).
- The layout of ``asd_egress`` passes ``make pnr-report`` with a hold margin of 80 ps in its floorplan file (``syn/floorplan/asd_egress.mk``), where the flow's default is 20 ps, because detailed route took 33 ps of removal slack off its reset tree in the layout before. The margin took the hold buffers from 3,658 to 15,656 and the cells after layout from 40,640 to 52,641 (``make pnr-unit UNIT=asd_egress``).
- The layout of ``asd_re_ingest`` passes ``make pnr-report`` with +0.018 ns of hold slack at BC, the worst over every path including those from the input ports into the read addresses of its RAM macros (``make pnr-unit UNIT=asd_re_ingest``). The layout before it missed there by 0.059 ns, because detailed route took up to 79 ps off paths that the repair after global route had left at +0.020 ns, so the margin of those paths depends on detailed route. A run with a hold margin of 100 ps was stopped after an hour in the incremental global route that follows the hold repair.
- The RAM units on ring floorplans (``asd_egress``, ``asd_re_ingest``, ``asd_chan_store``, ``asd_dispatch_queue``, ``asd_dispatch_top`` and ``asd_chan_fetch``) lay out with a V1 cut every 0.54 um between the M1 and M2 rails (``syn/pdn_sparse_rail_vias.tcl``), where the platform's grid has one every 36 nm, to keep detailed route within memory. On ``asd_pe_nodes`` it gave the same routes and violations as the platform's grid in two iterations of detailed route. ``asd_chan_fetch``, ``asd_re_ingest`` and ``asd_egress`` have been laid out with it to the end, with no DRC violation and peaks of 9.0, 10.8 and 12.9 GB in detailed route, but the flow runs no IR drop analysis, so the drop along an M1 rail with fewer cuts is not checked. By the memory fit in the place and route section of the README, ``asd_chan_store`` (530 by 405 um, 114,600 um2 outside its macros) still needs about 13 GB with the sparse cuts, close to the 16 GB that one layout can take of the build machine's 24 GB, against 47 GB with the platform's grid.
- ``.ci/run`` took 33 minutes (1,951 s) in its last clean run, at commit 4e8524a with 66 top-level tests and 107 tests in all, on all eight cores of the build machine with no other job, above the half hour that CI aims at. A run at commit 32e33ac took 29 minutes (1,714 s) with two layouts on the machine for its first 26 minutes, so the time varies by some minutes from run to run. Most of the time is the coverage run, in which the model's top-level case writer and the top-level builds and simulations take the largest part. The suite has not been timed on two cores since commit 859a834, when it took 41 minutes (2,441 s) with 39 top-level tests on a clean clone limited to two cores (``taskset -c 0,1``, so ``JOBS`` is 2). The suite at commit 6f707c3, with 71 top-level tests and 114 tests in all, took 52 minutes (3,093 s) on a clean clone while two to four layouts and a gate-level check ran on the machine (load 10 to 37 on eight cores), so it has not been timed on an idle machine since commit 4e8524a. At commit 0f5bca0, with 119 tests, it took 46 minutes (2,756 s) on a clean clone beside two to four layouts, and at commit 97dd619, with 126 tests, 45 minutes (2,710 s) beside three layouts and a gate-level check. At commit 64ec3ef, with 132 tests, it took 18.5 minutes (1,109 s) on five of the eight cores (``taskset -c 0-4``) beside one layout, the first clean run under half an hour since commit 32e33ac. At commit 77035fd, with 136 tests, it took 28.9 minutes (1,735 s) on four cores (``taskset -c 0-3``) beside one layout. At commit b17b26f, with 146 tests, it took 37.1 minutes (2,224 s) on eight cores beside a run of top-level tests, above the half hour. At commit 7086dad, with 147 tests, it took 40.3 minutes (2,416 s) on eight cores beside four layouts.
- The layout of ``asd_chan_store`` fails in clock tree synthesis (``make pnr-unit UNIT=asd_chan_store``, its first run on its floorplan of 48 macros and 530 by 405 um). The repair after the tree left -50 ps of setup at the write data pins of the Q^H tiles and inserted hold buffers on 2,762 endpoints, and detailed placement then found no legal site for 387 cells (``DPL-0036``), 373 of them hold buffers meant for the 10 um pin channels at the foot of the bottom-edge input pins. Two causes were found in the layout. The macros are clocked at 859 to 1,186 ps and the flops at 955 to 1,305 ps at WC, and the inputs are referred to the earliest clock pin with a minimum delay of 0, so every input into a late flop needs up to 466 ps of hold delay (24,454 hold buffers in a rerun of the step, which took the cells from 57,978 to 82,442 and left -186 ps at ``store_fetch_bank_busy[1]``). The write data select of each tile is decided from ``qh_level_tile``, which comes from the read or write address, so the setup paths start at the ports ``rot_store_rd_valid`` and ``rot_store_rd_bank`` and run 1.66 ns to a tile in the far corner. Taking the select from the write buffer's own group would start those paths at a flop, and the clock spread needs a floorplan that keeps the flops near the macros they feed. Neither has been made.
- The layout of ``asd_pe_leaf_merge`` fails setup at WC by 30 ps (``make pnr-unit UNIT=asd_pe_leaf_merge``), on paths from ``l5_set`` to ``l5_offset``. The merge holds no register, so its run gives the logic 1.2 ns between the 0.9 ns input and output delays of the unit split, where inside the PE it sits between registers. The first layout, on the merge before it formed both outcomes of the label compare and selected last, missed by 42 ps from the labels through the compare. The second, on the present merge, missed by 30 ps from the other fields of the set, so the next mend has to shorten the bound and limit selects or move a register of the PE into the merge.

Not built or not run
--------------------

- Of the 55 lines of ``syn/pnr.list``, 13 pass ``make pnr-report`` on the present sources, each laid out in a clean clone with ``make pnr-unit UNIT=<run>``: ``asd_rst_sync``, ``asd_dispatch_top``, ``asd_timing``, ``asd_pe_leafset_axis``, ``asd_pe_leafset_sum``, ``asd_pe_leaf_metric``, ``asd_pe_leaf_radius``, ``asd_qr_level_l0``, ``asd_qr_level_l1``, ``asd_qr_level_l2``, ``asd_qr_level_l3``, ``asd_qr_sort``, ``asd_qr_buffer``. 28 more passed on earlier builds of this release, all but ``asd_regs``, ``asd_chan_fetch`` and ``asd_port_gate`` before the comment of a field of ``asd_pkg`` changed, and 5 on older builds (``asd_qr_diag``, ``asd_qr_rot``, ``asd_qr_rot_q``, ``asd_rotate_group`` and ``asd_rotate_top``). Their folders are not on the build machine, so the report does not count them, and the README lists them with their figures. 9 lines have not passed on any build: ``asd_chan_store`` and ``asd_pe_leaf_merge`` fail (see missed targets), and ``asd_rotate_mac_row``, ``asd_dispatch_queue``, ``asd_llr_top``, ``asd_pe_array_pe4``, ``asd_pe_job_store``, ``asd_qr_fifo_l0``, ``asd_qr_rot_l0`` were not run to the end for machine time (``asd_dispatch_queue`` was killed by the out-of-memory handler in its first layout and was in detailed route in its second when the work ended). A whole ``make pnr`` has not been run. The layouts of this build took 2 to 105 minutes each on one to four cores of a shared machine, and the times tables of the README add up to more than a day of layouts.
- ``asd_pe_s4`` failed its first layout after clock tree synthesis, because it holds no register and its port delays had no clock pin to be referred to, and passed on its second attempt with the port delays on the ideal edge. ``asd_qr_out`` passed on its second attempt once the hold repair after clock tree synthesis could add more buffers than 20% of the instances (``syn/pnr_cts.tcl``). ``asd_pe_nodes`` reached even that limit of one buffer per instance after 2,513 hold buffers on its first attempt. The flow's macro placement had left the clock pins of its four RAM tiles in gaps that the halos filled, and detailed placement moved their clock buffers far enough that the tiles were clocked up to 84 ps after the flops. It passed on a ring floorplan of its own on the second attempt. ``asd_pe_result`` stopped in pin placement (1,762 ports) on its first attempt and passed on a die sized by its ports.
- The top of ``asd_pe`` is laid out by its modules as well: the context state, K-best lists, job store, node store and result each have a line, and the PE's own logic with port shells for all its modules but S4 has ``asd_pe_top`` (13,215 cells). With shells for the loop stages and the leaf side alone it came to 45,301 cells (``make syn-unit UNIT=asd_pe``), past the 40,000 of a layout here, and that run was stopped after three minutes. The sample recoding and level select of ``asd_rotate_mac`` and the rest of the ``asd_rotate`` top have a line of their own (``asd_rotate_top``, with port shells for the product rows and the group values). The level-0 unit rotator of the QR array is laid out with its row at ports, because no parameter of ``asd_qr_rot`` ties it to the constant of the array.
- ``make synth`` was run whole in a clean clone on a commit whose units equal those of this release but for the leaf merge of ``asd_pe``, and ``asd_pe``, ``asd_pe_array`` and ``asd_top`` were then synthesized again on the present RTL (``make synth-unit``). ``make synth-report`` passes on the result. A whole ``make synth`` has not been run on the present commit.
- ``asd_pe`` is not laid out whole (``make pnr``), because it is past 40,000 cells. The four stages of its loop (``asd_pe_s1`` to ``asd_pe_s4``, 4,362 to 11,182 cells) and the six modules of its leaf side are each under 40,000 cells in ``make syn-unit`` and have lines in ``syn/pnr.list``. The merge (``asd_pe_leaf_merge``) holds no register, so its own run times a path from input port to output port, which kept +0.053 ns of setup slack in synthesis. The split costs 8,988 cells in the hierarchical run of ``asd_pe_leaf`` (128,389 against 119,401), 7,707 of them in the leaf set, because logic no longer folds across the ports between its modules.
- ``asd_pe_array`` is not laid out at ``NUM_PE`` = 24, because with port shells for the PEs it is past the 40,000 cells of a layout here. ``syn/pnr.list`` runs it at ``NUM_PE`` = 4 instead (``asd_pe_array_pe4``).
- The hierarchical synthesis of ``asd_qr`` (``make synth-unit UNIT=asd_qr``) gives 947,586 cells with +1.077 ns on the RTL split into modules, the same cell count as its gate-level netlist, whose reset check and ``top_one_pe`` with the netlists of all eleven units in place pass (``make gate``).
- The full design has 5,513,417 cells and 230 RAM macros (``make synth``), 4.13 million of them in the 24 PEs and 0.95 million in the QR engine, so it is synthesized bottom-up, and place and route at full size is out of reach of the flow here. ``make pnr`` lays out units and cells of up to about 40,000 cells instead.

Weaknesses
----------

- Width constants of the PE's loop (``NUM_LOWER``, ``BIT_W``, ``KBEST_INDEX_W``, ``KBEST_COUNT_W`` and ``NODE_ADDR_W``) are declared again in ``asd_pe``, its four loop stages and its context, K-best, node store and partial-sum modules, instead of once in ``asd_pe_pkg``.
- ``top_pool_15db``: with the default budget registers at 15 dB every RE uses its whole allowance of 84 visits, so no RE leaves nodes for the budget window and no budget is raised from it, against the test's 500. The test stops at this check before its simulation, and ``top_default_15db`` compares words, cycles and counters at this operating point
- ``top_pool_20db``: as ``top_pool_15db`` at 20 dB, where every RE also uses its whole allowance
- ``make synth`` gives the PE constraints of every unit, so the flush and start inputs of ``asd_pe`` have 0.9 ns of input delay, although they come from flops of the array. The worst path of the design (+0.197 ns) starts at such an input.
- The top-level testbench judges nothing on the first clock edge of a run (``JUDGE_FIRST_EDGE`` off in the port checker and the LLR sink), so a port that is active on that edge alone is not caught there. A register behind the block's reset synchronizer sees no falling reset edge in simulation when the synchronizer starts at 0, and keeps its random value until that edge (``m_axi_ch_rready`` was high on it in ``top_context_burst`` before the port gates). The port gates now hold every gated port low from the start of the run, and the reset check of the testbench judges them on that edge, but the port checker and the LLR sink still skip it. They judge the first edge in ``unit-topchk`` and ``unit-bfm``.
- The sink's cycle rule under backpressure assumes no word is dropped, so random backpressure runs are kept below the rate that fills the egress FIFO, and overflow is tested only with scheduled ``ready`` levels.
- Only ``top_ingest_error_mix_3`` makes a rotation read of an empty RE buffer entry meet an ingest write of that entry on the same cycle, and only once. The ingest registers that the entry was written on the read cycle and counts the read as a miss with a zero sample, so the RAM's undefined word for that read is not used. The test expects an erasure for the RE that is read, so a hit there would fail it.
- Only ``top_tim_now_wrap`` crosses the wrap of ``tim_now`` at 2^32, at one place in its run (300 cycles after the first strobe, between R_0 and O_0 of that symbol) and with ``NUM_PE`` = 1. The testbench presets the counter a few cycles after reset, so the preset cannot be made when ``make gate`` replaces ``asd_timing`` by its netlist.
- The RE ingest unit test checks the RTL against a cycle model in its own testbench, written with the RTL, and its random error mix runs on one seed. The top-level reference model has its own ingest rules (``dv/model/ingest.py``), written from the specification, and every top-level test compares the take cycle of every beat, the erasures and the four ingest counters at the end with them. Only the ``top_ingest_error_mix_*`` tests (three fixed seeds) read the ingest counters during the run. The two models are not compared with each other, and no test reads the STATUS register.
- ``make elab`` finds undriven signals from the slang analysis and the Yosys check, which see whole signals only. Partly undriven vectors are caught by the Verilator lint alone.
- ``make syn-unit`` reports the setup slack at the end of the flow's floorplan stage, after its timing repair, and not that of the raw synthesized netlist.
- The cut of the ready queue keeps a presence map of 512 flops, indexed by seq mod 512, with its range mask and a count over two cycles. It costs about 9,200 cells, and ``asd_dispatch`` synthesizes to 45,157 cells and 14 RAM macros with +0.561 ns (``make syn-unit UNIT=asd_dispatch FILES=rtl/asd_dispatch.f``, 36,576 before the cut and 35,993 with a map of four entries). That is past the 40,000 cells of a whole layout, so the unit is laid out in two lines of ``syn/pnr.list``, each on its own floorplan. ``asd_dispatch_queue`` holds the ready queue with its six RAM macros (35,388 cells, +1.00 ns), and ``asd_dispatch_top`` the rest of the unit with its eight register files and a port shell in place of the queue (11,228 cells, +0.47 ns). The unit has not been laid out on this or any earlier RTL, whole or in these parts. A register file of queued seqs with a binary search for the cut point would take less area, and has not been tried.
- The ready queue keeps whole jobs (671 bits) in its RAM, 512 entries, instead of compact entries with a group cache, so it is large. Its two single-port banks take six 256x256 macros, 16,758 um2 against 12,364 um2 for the 44 register files of the two-port RAM it replaced, and its write buffer and bank selects took ``asd_dispatch`` from 31,667 to 34,932 cells (``make syn-unit UNIT=asd_dispatch FILES=rtl/asd_dispatch.f``).
- The reference model stops its case when a reorder-buffer read finds its entry last written by another RE, so it predicts no word for such a read. The search-window check keeps every accepted symbol inside the bound of the timing section, so no test reaches it.
- A source that breaks the order rule of the timing section (the last beat of a symbol before the next strobe of its index) is not detected. Beats that carry the index of a refused strobe are dropped and counted in PAST_LIMIT, even when they belong to an older symbol of that index that is still live, whose REs then leave as erasures. Beats of a refused symbol that arrive after the same index is strobed again and accepted are taken as samples of the new symbol, because the block tells the beats apart by their index alone.
- The timing and register unit tests compare the RTL against cycle models written from the specification together with the RTL, with different algorithms (a direct scan over k for the overlap cut, a direct product for every slot cycle). The top-level reference model is the independent check.
- The reference model follows the channel fetch exactly only for the first load of a test with a fixed-latency memory, and there it assumes windows for two delays the channel section leaves open (claim to first read, 0 or 1 cycle, and last beat of a group to its offer to the QR, 1 to 5 cycles). With the random-latency memory it bounds when each group reaches the store, and its case writer stops when a descriptor binding or a rotation read falls between the bounds.
- The stored sigma^2 (UQ4.12) is about one LSB at 35 dB, so the clip distance of the search is 6.2 instead of 8.0 natural-log units there (25 instead of 32 LSB at the default LLR scale). The accuracy reference clips where the search clips, so this error is not counted in the LLR figure.
- The channel fetch unit keeps a whole 16-beat noise burst in flops (4,096 bits) and a 128-beat buffer in a two-port RAM, so that noise bursts have full length and eight bursts can be in flight with ``rready`` held high.
- The channel store keeps the Q^H words of a bank in one RAM of 13 tiles of the 256-word macro, where four RAMs of 819 words took 16. The select of the three tiles that two levels share and the read-data gate that ``asd_ram_1p`` puts on every single-row tiling cost about 8,200 cells, so ``asd_chan_store`` synthesizes to 35,681 cells and 48 RAM macros against 27,610 cells and 54 macros before (``make syn-unit UNIT=asd_chan_store FILES=rtl/asd_chan_store.f``).
- The channel fetch, channel store and rotation unit tests are driven by testbench models of the memory, the QR, the timing unit and the RE buffer written with the RTL. Only the rotation arithmetic is checked against the reference model (``gen_vectors.py rotate``), and the fetch and store rules are checked against cycle models in the testbenches, written from the channel specification.
- The whole QR engine synthesizes to 949,973 cells and no RAM macro with 1.05 ns of setup slack (``make synth-unit UNIT=asd_qr``, 958,421 before the signed-digit recoding moved into the package), 5% inside its budget of 1,000,000 cells. This is the count of the hierarchical netlist, because a flat run did not finish on this machine, and constants do not cross its kept module boundaries. The 24 Q cells of levels 1 to 3 take 413,000 of the cells (17,205 each), the six R cells 186,000, the eight Q cells of level 0 98,000, the four diagonal cells 74,000, the input buffer and the rest of the top 69,000, the column sort 48,000 and the deskew and metadata FIFOs 47,000. Each micro-rotation is mapped as an adder and a subtractor with a multiplexer, and a single adder with a conditional inversion came out larger with the flow's Kogge-Stone adders. The worst path runs from the input register through the masking into the partial sums of the column sort. The part figures above come from the 958,421-cell run of the same target, before the signed-digit recoding of the gain constants moved from the two cells into the package.
- The QR column sort keys use the top 10 bits of each H component. For weak channels (entries near 2^-7 of full scale) several columns can share a key and then keep their index order instead of their norm order.
- ``asd_pe`` meets 3.0 ns at the slow corner with 0.197 ns of setup slack at the floorplan stage (``make synth-unit UNIT=asd_pe``), on a path from the start port into the job store. The leaf set and the merge keep every lambda_bar as its offset from lambda_ML, so the differences of a result need only the saturation. ``make synth`` on the RTL of this release reports the same path and slack for the PE, and it is the worst path of the whole design.
- The job store of a PE is a register file of four entries, written by a start and read in S1 by the issue phase, so its flops toggle only on a write. Each of its bits needs a hold multiplexer and each of its outputs a 4:1 read multiplexer, which the ring it replaced did without. A RAM behind ``asd_ram_1r1w`` would not help, because the wrapper builds memories of fewer than 4,096 bits from flops.
- The figures of ``asd_pe`` above (``make synth-unit UNIT=asd_pe``) were taken before the slicer of S1 was changed, and have not been rerun since. The slicer now runs every boundary test in one direction against multiples of \|R\| and reads its count from the edge of the tests in place of an adder tree. That took ``asd_pe_s1`` alone from -0.017 ns to +0.229 ns of setup slack with 0.9 ns input delay, and from 11,708 to 11,019 cells. The sliced point, its first step and the flip child of a completion path are now read from that edge through a table per edge position, and the bias bases of a node are summed with every level's W(i) before the level picks one. That took ``asd_pe_s1`` to +0.699 ns and 11,182 cells, with the worst path still from ``s1_level`` into ``s2_sym_im_q``. Both changes were proved equal to the RTL before them for every input with Yosys (a miter of the old and new slicer with the flip child, and ``equiv_simple`` on every register input of S1). That proof is not part of ``make formal``.
- ``unit-pe-array`` drives the array through stand-in PEs in its testbench that follow the PE's collection rule, not through ``asd_pe``.
- ``make elab`` keeps the hierarchy at NUM_PE=24 and leaves ``asd_pe`` as a black box there. A combinational loop through module ports is found by the flat NUM_PE=1 run only, and at full size by the Verilator lint alone.
- Most properties of the dispatcher and egress proofs hold only to a bound, 16 and 20 cycles from reset (``make formal``), with one PE, a four-entry ready-queue RAM, eight reorder-buffer entries and a four-word FIFO. The five properties of the budget window (among them that S equals the sum of the balances held) are proved to 12 cycles only, in a task of their own with a four-slot window and N at most 3 (``make formal-dispatch-window``), because the solver did not finish step 11 within 10 minutes with the other properties beside them. A copy of the RTL without the same-cycle credit of a leaving entry fails at step 11, so 12 is the shortest bound that catches it. abc pdr proves three properties of the dispatcher harness and four of the egress harness without a bound (listed in the verification plan), and it did not close the others within the 300 seconds that ``make formal`` allows.
- ``make synth`` has been run on every line of ``syn/units.list`` and through ``make synth-report``, which passes. Its figures carry no wire delay or clock tree, and only the units and cells listed under place and route in the README have been laid out.
- ``make synth`` drops the parameters of a black-boxed instance without comparing them with the defaults its unit was built with. A top level at another ``NUM_PE`` would be timed against units built for 24.
- Writing the slow-corner timing model of a unit took 14.6 minutes for ``asd_dispatch`` (31,000 cells and 48 RAM macros), 2.9 minutes for ``asd_chan_fetch`` and 2.6 minutes for ``asd_qr`` (about one million cells), and 2 minutes or less for every other unit (``make synth``, on a shared machine). ``asd_re_ingest`` and ``asd_chan_store``, with 48 and 54 RAM macros, took a minute or less, so the time follows neither the cell count nor the macro count.
- The timing models of ``make synth`` are written at the floorplan stage, with ideal clocks and no wire parasitics, so the paths between units are timed without the wires between them. Hold slack is not reported.
- Mutant M11 (``counts_ok_q <= 1'b1`` in the reset branch of ``asd_timing_channel``) is waived. The register is written at the counts step of every check, before the decision step that alone reads it, and a check cannot start while another runs, so its reset value never reaches an output. An ``eqy`` run on the whole unit did not finish in 10 minutes, so the equivalence is argued, not proved.
- Mutant M30 (``want`` with the allowance cast to ``POOL_W - 1`` bits in ``asd_dispatch``) is waived. ``head_allowance_q`` is ``BUDGET_W`` bits wide, so the cast only zero-extends it and the sum is unchanged. ``eqy`` on the unit did not finish, and crashed with its partitions merged, so this equivalence is argued, not proved. No further row may be waived.
- ``rtl/asd_re_records.sv`` and the record RAM lines of ``asd_re_ingest`` have no row in the mutant table. A draw of six rows from them (``dv/mutants/draw.py --files``, seeds 31 and 32) was run before it was committed, against the rule that a table is committed before any run, so it was not kept. Five of its faults were killed, and one survived in ``unit-re-ingest``: the era of a tag stepped down instead of up (``era[tag] = era_q[tag] - era_t'(fresh[tag])``). We expect it to be equivalent, because an era is only ever compared for equality with the era of its tag and both directions come round after the same number of steps, but ``eqy`` matches registers by value and cannot prove a design whose eras are negated. The next draw is to be committed before it is run.
- The gate-level runs are zero-delay and carry no timing. The top test on the netlists takes the cell functions from the platform's Liberty files, not from its Verilog cell models, and Verilator starts those flops from two-state values, so only the Icarus reset check starts from X.
- In the top test of ``make gate`` every netlist module is a Verilator model library, whose wrapper updates every output from every input, so the run is slow. With all eleven netlists ``top_one_pe`` took 367 s to simulate its 81 us (``make gate``).
- The Icarus build of the reset check of ``asd_qr`` peaks at 8.77 GB (``make gate``), the most of any gate-level step, so it should not run beside another large job on a 24 GB machine.
- ``make gate`` synthesizes the units one at a time. Their eleven syntheses took 103 minutes together on the current RTL beside several layouts, so a netlist can be built ahead with ``make gate-netlist``, which ``make gate`` then reuses.
- The reset check of ``make gate`` holds every input of a unit at zero. A control output that becomes unknown only under other idle inputs or after traffic is not caught, and data outputs are not checked.
- The checkers bound into a unit (``rtl/chk``, ``dv/bind``) are left out when its netlist replaces the RTL in the top test of ``make gate``, because they look at RTL internals.
- The RE buffer keeps its entry records three times, in a record RAM per bank and in the hold copy, because up to three records are read on a cycle. Each record RAM is one macro with four or eight 7-bit records to a row, so ``asd_re_ingest`` takes 35 RAM macros, 3 of them for the records, against 48 when every bank word carried its record (``make syn-unit UNIT=asd_re_ingest FILES=rtl/asd_re_ingest.f``). The pending rows, row compares and slot selects of the record RAMs bring the unit from 20,271 to 22,187 cells, and the worst setup slack of that run fell from +0.34 ns to +0.14 ns. The worst path is the same as before, from ``hold_entry`` through the select of its valid bit to ``ing_regs_late``, and about 1.1 ns of it is one unbuffered net of ``hold_entry[7]`` that also drives the write address of the 32 sample tiles. The layout, the full-size synthesis and the gate-level netlist of the unit predate the record RAMs.
- No ingest test makes a merge in the record RAMs of the two banks. A bank row is read on two cycles in a row only where a rotation read and a scrub read of that row meet, and no scenario of ``unit-re-ingest`` or the top-level tests puts two writes into the row on those cycles, so ``unit-re-ingest`` prints that count (0) without requiring it. The merge of a bank RAM is driven only by ``unit-re-records`` and ``unit-re-records-macro`` at the depth of a bank. The merge of the hold copy is made by ``unit-re-ingest`` and ``top_ingest_record_rows``.
- The egress checker's ``a_word_not_lost`` and ``a_read_takes_port`` restate the RTL's bank enables, so they fail only if those enables change. A lost or misplaced word is caught end to end by ``a_word_data_kept`` and ``a_word_on_its_slot``, which compare the output with the checker's own record of every write.
- The array registers the flush and abort pulses once per group, but Yosys merges the four copies into one set of 16 flops, so in ``make syn-unit UNIT=asd_pe_array FILES=syn/shell/asd_pe_array.f`` a single copy drives all 24 PEs and the four group buffers. A ``keep`` attribute on the registers did not stop the merge. That run's worst setup path is no longer on the flush inputs but from ``pe_llr_result_ready`` into the output buffer, with 1.72 ns of slack (1.27 ns before the change, from the dispatch and flush inputs into the PEs).
- ``a_ready_registered`` in the array's checker compares every ``result_ready`` at the clock edge with the round-robin pick over the previous cycle's candidates. It cannot see a combinational path that gives the same value, so that ``result_ready`` is driven straight from the grant flops is shown by reading the RTL only.
- The radius of one node can rise when x_ML moves, because the set of path levels that differ from x_ML changes with it (the search section). What never grows is every metric that forms the radius (each lambda_bar and lambda_ML), and pruning stays exact, which ``model-unlimited`` and the PE checker test.
- In K-best mode the need of a job is K times max(1, L - 1) visits, although with one or two layers a single visit gives a hard decision. At K = 8, two layers and a time limit of 5 visits the RE is erased and counted as a search deadline miss, and a strobe with floor_nodes below 8 is ignored.
- With a search clip of 0 every bit is open at every completion test, so completion spends up to 48 visits per RE (four layers of 256-QAM) on differences that are all 0. Those nodes do not return to the pool.
- In K-best mode completion flips each bit against the sliced point below the first survivor of the level above, which need not lie on x_ML. Such a completion path can start on x_ML's own bit value and spend its visits without a counter-hypothesis. Depth-first mode is not affected, because its completion runs on the first descent, which is x_ML's path.
- ``top_rob_parity_burst`` takes the length of its parity burst (45 words against the 30 it requires) from the reference model's order of results. The testbench compares every word, its cycle and the node counters with the model, so a different order in the RTL would show there, but it does not record the cycles on which words enter the reorder buffer, so the burst itself is not observed in the RTL.
- The reference model treats a bank as claimable from the cycle after the last group read of its last symbol, one cycle before the channel store section releases it (two cycles after that read). No test places a claim on that cycle. ``top_stale_head_claim`` puts a bind request there, so its claim comes later under either reading.
- The open net check of ``syn/pnr_checks.tcl`` reads the network that the extraction builds from the wires, so it finds a pin that no wire of its net reaches. A short between two nets is left to the detailed router's DRC count.
- The open net count of the twenty-two layouts that were started before it joined ``6_checks.rpt`` was written afterwards by ``make pnr-retime`` from their routed databases, not by the layouts themselves. Each gave no open net, and their slack figures did not change.
- Seven of the passing layouts (``asd_qr_fifo_l2``, ``asd_qr_out``, ``asd_qr_fifo_meta``, ``asd_pe_context``, ``asd_pe_result``, ``asd_pe_s2`` and ``asd_pe_kbest``) were started before ``make pnr-unit`` wrote ``run.txt``. Their ``run.txt`` was written afterwards from the repository at the commit on which each started in a clean clone, as the layout queue logged it, and each was timed again with ``make pnr-retime`` for the clock and constraint checks. Their provenance thus rests on that log and not on the layout itself. The five earlier passes that the report no longer counts are listed in the README with their figures.
- The port delays of a layout are referred to the unit's own clock pins after clock tree synthesis (``syn/pnr_port_delays.tcl``). The clock pins of the RAM macros count among them, so a macro with a late clock sets the output reference, and a feedthrough from an input to an output must hold for the whole skew of the unit (about 90 ps of BC hold repair on the ``m_axis_llr_tready`` to ``egr_regs_word`` path of ``asd_egress`` after global route).
- The port gates of ``asd_top`` take every output but the tied read-address fields and the LLR payload low from the block's ``rst_n`` pin, and hold them low until the synchronized reset is released. Their layout alone passes with +0.662 ns at WC from the fall of ``rst_n`` to the ports (``make pnr-unit UNIT=asd_port_gate``). It is given 0.30 ns for the net from the block's pin to the gates and 0.10 ns of each unit's output budget, of which it leaves +0.011 ns at WC. Those allowances are checked by no layout, because the block is not laid out whole, and neither are the nets from the units to the gates and from the gates to the pins. The layouts of ``asd_regs``, ``asd_re_ingest``, ``asd_chan_fetch`` and ``asd_egress`` still give their outputs the whole 0.9 ns of output delay. Their present worst setup slack (at least +0.181 ns at WC) covers the 0.10 ns of the gates, but ``make pnr-report`` would pass a later layout of one of them with less (design review row 139). The width of the gate run (``WIDTH=79`` in ``syn/pnr.list``) is written by hand from the port list of ``asd_top``, and no check compares the two.
- The channel section does not say which of two held loads with the same key answers a bind. This happens when software pushes its own descriptor of slot 0, symbol 0 while the load of a DESC_PUSH held through a reset (all fields at their reset values) is still held, so ``top_reset_desc_push_held`` avoids it. Nor does the section say when a load of zero groups stops being fetched, which sets when the next descriptor can take a bank. The reference model accepts any time from 0 to 900 cycles there.
- The edge clears of ``read_valid_q``, ``table_valid_q``, ``occupant_fresh_q`` and ``era_q`` in the RE ingest can each be removed from a copy of the RTL without ``unit-re_ingest`` failing (design review row 127). Their inputs are low on every edge in reset, so the clears only set the power-on state, which the two-state unit simulation does not show. The gate-level reset check from X covers the ingest's control outputs only.
- The comment of the ``group_count`` field in ``rtl/asd_pkg.sv`` changed after most layouts of this release were made, and every layout hashes the package. A comment does not change a netlist, so those layouts were not made again. ``make pnr-report`` counts their sources as changed, and the README lists which runs were laid out after the change.
- The port gates take the synchronized reset from a second copy of the synchronizer's last stage (``gate_hold_q``), so that their path to the ports does not carry the reset load of the units in the top-level synthesis. The copy and ``sync_q[1]`` both sample the first stage, and when that stage is still settling at the next edge they can capture different values, so the gates can open one edge before or after the units leave reset. It is the event that the synchronizer's MTBF counts, and zero-delay simulation cannot show it (design review row 146). The reset output check requires the two equal at every edge.
- A run's ``run.txt`` covers its line, file list, sources and floorplan files, but not ``syn/config.mk``, ``syn/constraints.sdc`` or the layout scripts. After a change of those, ``make pnr PNR_ONLY=<run>`` passes with the other lines still timed under the old files (design review row 148).
- ``make pnr`` runs each layout in a process group of its own. Ctrl-C and SIGTERM stop them, but a SIGKILL of the queue leaves them running, and a rerun of the same line then removes a folder that an orphaned layout still writes (design review row 149).
- ``asd_top`` holds one gate of its own (``pe_llr_result_fire``), and ``asd_qr``, ``asd_qr_array`` and ``asd_qr_deskew`` hold sign extensions and constant selects. No layout line contains them, and the nets between the units are built in no layout either (design review row 150).
- The shell check (``syn-shell-parents``) filters the port-resizing warning of Yosys for every shell, not only those marked ``parameters``, reads only parameters declared with the ``parameter`` keyword, and does not see a tied output bit on an instance wider than the black box. No present file meets any of the three (design review row 151).
- The port shells keep the logic that feeds them only where the parent reads the fold bits it reaches. In the levels of the QR array, 27, 26, 17 and 9 input registers of the rotation cells at levels 0 to 3 reach only state bits below the rounding point and are removed, and fold registers fed only by nets that every Q cell of a level shares (``diag_rot_*``, ``first_g0``) are merged across the cells, so those nets drive fewer loads in the layout than in the array. In ``asd_pe_top`` the bits ``s3_own_base_q[27:20]`` of the S3 shell fold only into ``s4_open_q[7:0]``, which the PE top does not read, so those bits and the S2 shell registers behind them are not laid out. The shell check looks for nets that cancel in the fold, not for these.
