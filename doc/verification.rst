Verification
============

The block is tested at its ports against the transaction-level reference
model in ``dv/model/``. For each top-level test the model reads a test
definition and writes a stimulus file, a memory image and an expected output
file. The testbench replays the stimulus on ``asd_top`` and compares every
LLR word, its ``tuser`` and the cycle on which it becomes valid. Expected
values come from the model, or for a few directed checks from values worked
out by hand. The testbench never computes an LLR itself.

Testbench
---------

The testbench ``tb_asd_top`` (``dv/tb/``) is module-based SystemVerilog
built with Verilator. It has one bus-functional model per interface and a
checker bound to the ports of ``asd_top``. Each model reads its own records
from the case files, so the same models serve the top-level tests and their
own self-test.

.. list-table:: Bus-functional models
   :header-rows: 1

   * - Module
     - Interface
     - Behaviour
   * - ``asd_tb_re_source``
     - ``s_axis_re``
     - drives each RE beat from its stimulus cycle on and holds it until
       ``tready``, and checks ``tready`` on every cycle a beat is offered
       against the take cycles of the stimulus
   * - ``asd_tb_axi_mem``
     - ``m_axi_ch``
     - read-only AXI4 memory loaded from the memory image, random latency of
       1 to 256 cycles or a fixed latency, up to eight bursts outstanding,
       bursts of different IDs returned out of order, random gaps between
       beats unless the image turns them off, error responses per address
       range, ``arready`` held low on the cycles of a ``hold`` record, own
       reset
   * - ``asd_tb_apb_master``
     - ``s_apb``
     - write, read and read-check tasks, and the register accesses of the
       stimulus file on their cycles. An access is held through a reset
       until ``pready``, or dropped when the stimulus says so
   * - ``asd_tb_strobe``
     - ``sym_strobe``, ``sym_slot``, ``sym_index``
     - single strobes and strobe trains at NR symbol spacing
   * - ``asd_tb_llr_sink``
     - ``m_axis_llr``
     - compares every word and its cycle with the expected file, requires
       ``tvalid`` low on the first cycle of a reset and the first word taken
       after it to start a symbol, optional random backpressure, optional
       log of every word taken
   * - ``asd_tb_top_chk``
     - all ports
     - handshake rules, reset behaviour and the output invariant as
       concurrent assertions
   * - ``asd_tb_desc_pop_chk``
     - ``fetch_regs_desc_pop``
     - bound to the channel fetch unit, compares the pop of the descriptor
       queue with the ``pop`` records of the stimulus

Every random choice comes from a seeded generator in the bus-functional
model that makes it, so a run is repeated exactly by its seeds. The memory
model keeps its pending responses across a reset of the block, as the
interconnect of a real system would. Its own reset is asserted only at the
start of a run. The block's ``rst_n`` falls before the first clock edge, so
every asynchronous reset on it acts, and the design starts from random
register contents (``--x-initial unique`` and ``+verilator+rand+reset+2``).

Cycle numbering
~~~~~~~~~~~~~~~

Cycle n is the clock period that ends with rising edge n of ``clk``, counted
from 0 at the first rising edge of the run. A signal is "on cycle n" when it
has that value at edge n. The testbench applies the inputs of cycle n at the
falling edge before edge n. The strobe accepted at edge T is therefore T in
the timeline of the interface specification, and ``tvalid`` of RE k must be
high at edge O_k for the first time. A fall of ``rst_n`` on cycle n is
driven 0.5 ns after edge n - 1 instead, within the input delay that the
interface allows for a reset of the block alone.

Cycle counter wrap
~~~~~~~~~~~~~~~~~~

The timeline of the interface specification is counted from the strobe, so
the words and cycles at the ports do not depend on the value of
``tim_now``. A test can therefore move the counter's wrap at 2^32 into its
run. With ``+tim_wrap=<cycle>`` the testbench writes a start value into the
two counter registers of ``asd_timing`` (``now_q`` and ``now_next_q``) on
the falling edge before the cycle on which ``tim_now`` is 8, which is
before any strobe. The value is chosen so that ``tim_now`` is 0 on the
given cycle. It keeps ``tim_now[1:0]``, because the dispatcher takes its
context phase from these bits and the model counts them from the reset, and
the wrap may therefore come up to three cycles later than asked. The model
is not told of the preset.

The testbench checks that ``tim_now`` is 0xFFFFFFFF on the cycle before the
wrap and 0 on it, and counts both checks. The runner places the wrap from
the definition key ``tim_now_wrap`` and fails a test whose wrap falls
before its first strobe or after its last expected word.

Verilator reports the write as a second driver of the two registers, and
``dv/tb/tb_asd_top.vlt`` waives that warning for them alone. When ``make
gate`` replaces ``asd_timing`` by its netlist, the testbench is built with
``ASD_TIMING_NETLIST`` defined, and a run that asks for the preset fails.

NR strobe spacing
~~~~~~~~~~~~~~~~~

A slot at 30 kHz lasts 166,500 cycles at 333 MHz. Symbol 0 of each slot is
the long symbol (12,054 cycles), and symbols 1 to 13 share the remaining
154,446 cycles. Strobe l of a slot (l from 0 to 13) falls on

.. code-block:: text

   start(0) = 0
   start(l) = 12054 + floor((l - 1) * 380175 / 32)      l = 1 .. 13

cycles after the slot's first strobe, and the next slot starts at 166,500.
Symbols 1 to 13 therefore last 11,880 or 11,881 cycles (seven and six of
them). A train may start at any symbol index and crosses slot boundaries
with the slot number incremented modulo 256.

Output timing under backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``m_axis_llr_tready`` high on every cycle, word i must first be valid on
its expected cycle E_i, which is O_k. When the sink holds ``tready`` low, a
word can only be presented once the one ahead of it has been taken, and we
check that word i first becomes valid on max(E_i, A_(i-1) + 1), where
A_(i-1) is the cycle on which word i-1 was taken. This follows from the
egress FIFO rules of the results section as long as no word is dropped.
Runs with random backpressure keep the stall rate low enough that the
64-entry FIFO never fills. A test that fills it uses ``ready`` records, so
the model knows which words are dropped and leaves them out of the expected
file.

Port checker
~~~~~~~~~~~~

``asd_tb_top_chk`` is bound to ``asd_top`` by ``dv/tb/asd_tb_top_bind.sv``.
We call R the first edge at which ``rst_n`` is high after a reset. A port
counts as out of reset from edge R + 2, once ``rst_n`` has been high at the
current edge and the two before it. ``rready`` rises on the cycle after the
first edge out of reset, so it must be low up to edge R + 2 and high from
R + 3 on.

The quiet time before the first channel read is counted as the fetch unit
counts it. Cycles with ``rvalid`` low are counted from R + 2, and a cycle
with ``rvalid`` high starts the count again. A read can be issued from the
cycle after the 256th quiet cycle and ``arvalid`` is high one cycle after
the issue, so with no stale beat the first read address is allowed from
R + 259.

The checker and the LLR sink judge the first edge of a run as well, unless
their parameter ``JUDGE_FIRST_EDGE`` is off. The reset terms of the checker
include the level of ``rst_n``, because its flops keep their random start
until the first edge when ``rst_n`` is low from time zero. The top-level
testbench turns the first edge off in both. A register behind the block's
reset synchronizer sees no falling reset edge when the synchronizer starts
at 0, so the block's ports can hold random values on that edge.

.. list-table:: Port assertions
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_quiet_in_reset``
     - ``s_axis_re_tready``, ``s_apb_pready``, ``m_axi_ch_arvalid`` and
       ``m_axis_llr_tvalid`` are low until the ports are out of reset
   * - ``a_re_valid_held``, ``a_re_payload_stable``
     - an RE beat stays valid and unchanged until taken
   * - ``a_apb_*``
     - setup is followed by access, the transfer is held until ``pready``
       (both out of reset only, because a reset may cut an access short),
       ``pready`` is high only on an access cycle and on the first one
       (no wait state), ``pslverr`` only with ``pready``
   * - ``a_ar_valid_held``, ``a_ar_payload_stable``
     - a read address stays valid and unchanged until taken
   * - ``a_ar_fixed_fields``, ``a_ar_id_zero``
     - ``arsize`` 5, ``arburst`` INCR, ``arcache`` 0011, ``arprot`` 000,
       ``arid`` 0
   * - ``a_ar_burst_length``, ``a_ar_aligned``, ``a_ar_no_4k_crossing``
     - at most 16 beats, beat-aligned, never across a 4 KB boundary
   * - ``a_ar_at_most_eight``
     - no read address while eight bursts are outstanding on the bus
   * - ``a_ar_after_quiet_time``
     - no read address before the quiet time above has passed
   * - ``a_r_ready_low_in_reset``, ``a_r_ready_after_reset``
     - ``rready`` low up to edge R + 2 and high on every cycle from R + 3
       until the next reset
   * - ``a_r_valid_held``, ``a_r_payload_stable``
     - the memory model's own response rules
   * - ``a_llr_valid_held``, ``a_llr_payload_stable``
     - an LLR word stays valid and unchanged until taken
   * - ``a_llr_keep_contiguous``, ``a_llr_unused_bytes_zero``
     - ``tkeep`` marks the low bytes, and bytes it does not mark are 0
   * - ``a_no_extra_word``, ``a_word_in_order``, ``a_lost_word_not_taken``
     - every word is one of the expected stream, in its order, by symbol
       index and k, and a word the stream marks as lost is never taken
   * - ``a_word_not_early``, ``a_word_not_late``
     - every word first becomes valid on its cycle, under the backpressure
       rule above

At the end of the run the testbench also requires that every expected word
has left, every RE beat was taken, every register access completed and
every strobe was driven.

The checker also holds the test plan's cover points at the ports. ``make
coverage`` counts their hits in the top-level tests from the coverage data
and fails if one is never hit.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_re_stalled``
     - an RE beat held while ``s_axis_re_tready`` is low
   * - ``c_apb_error``
     - an APB access completed with ``pslverr``
   * - ``c_ar_eight_outstanding``
     - eight bursts outstanding on the bus
   * - ``c_r_error_response``
     - a read beat taken with an error response
   * - ``c_reset_with_bursts_outstanding``
     - ``rst_n`` low while bursts are outstanding
   * - ``c_llr_stalled``
     - an LLR word held while ``m_axis_llr_tready`` is low
   * - ``c_llr_erasure``
     - an erasure word taken
   * - ``c_llr_partial_keep``
     - a word with unused bytes

Test plan
---------

The self-tests of the bus-functional models, the port checker and the case
file helpers pass. Every top-level test below whose status says so passes
against ``asd_top`` with every word on the model's cycle (``make coverage``).
The others are listed in the known issues.

Bus-functional model self-test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_bfm`` (``dv/unit/bfm/``, ``make unit-bfm``) connects the models to small
counterparts written for the test:

- The RE source drives 400 beats into a loopback that holds ``tready`` low
  on every seventh cycle and returns each beat five cycles after it was
  taken. The sink takes the words with 30 percent random stalls and must
  match the expected file in value and cycle.
- Four more sinks watch the same stream, each against an expected file with
  one planted fault (a wrong data bit, a cycle moved by three, a missing
  word, an extra word), and each must report exactly its fault.
- One more sink expects no word and sees ``tvalid`` high on the first edge
  of the run alone, and it must report that one extra word.
- The AXI memory answers 300 random bursts from a master that keeps up to 12
  in flight with random ``rready``. The master checks every beat's data,
  ``rresp`` and ``rlast``, the minimum latency, per-ID order, that at most
  eight bursts were outstanding and that eight were reached, that bursts
  were reordered, and that an address outside the image does not read as
  zero.
- The APB master runs the file's writes and read-checks against a register
  file with zero to two wait states, then the tasks. Three planted faults
  (a wrong read value, a wrong ``pslverr`` and a completion required on an
  idle cycle) must be reported.
- The strobe train across a slot boundary must land on cycles computed by
  hand, and the spacing function must give one 12,054-cycle symbol, six of
  11,881 and seven of 11,880 per slot.

``dv/unit/bfm/gen_bfm_case.py`` writes the case in ``dv/tests/cases/bfm/``.

Port checker self-test
~~~~~~~~~~~~~~~~~~~~~~

``tb_topchk`` (``dv/unit/topchk/``, ``make unit-topchk``) drives the
checker's inputs directly from a script. ``rst_n`` is low from time zero,
and ``s_axis_re_tready`` is high on the first edge alone, where
``a_quiet_in_reset`` must fire. A first phase of legal traffic (``rready``
from R + 3, a stalled RE beat, single, back-to-back and error APB accesses,
eight bursts from R + 259, LLR words on their cycles with a stall) must
raise no failure. Then 32 violations are planted, one for each assertion but
``a_lost_word_not_taken`` and a second one for ``a_r_ready_low_in_reset``,
and each must fire within ten cycles of its start. In the reset that plants
``a_quiet_in_reset``, ``rready`` is raised for one cycle while ``rst_n`` is
low and again from R + 2, and both must fire ``a_r_ready_low_in_reset``.
After that reset a read address on R + 258 must fire
``a_ar_after_quiet_time``, and one on R + 259 must raise no failure. A
violation that cannot be made without breaking a second rule (an APB access
with a wait state, a stalled read beat) may also fire that rule and no
other. A second checker instance expects two more words than are sent and
must report exactly one as missing, and a third marks a word that is sent
and taken as lost at a reset and must report ``a_lost_word_not_taken`` for
it. In this test the checker records its failures instead of stopping
(parameter ``COUNT_ONLY``). The expected files are in
``dv/tests/cases/topchk/``.

Case files
~~~~~~~~~~

``dv/tb/asd_case.py`` holds the NR strobe schedule, a writer for the three
case files and a format check, for use by case writers. Run as a script
(test ``tb-case-format``) it checks the schedule against cycles worked out
by hand and checks that the format check finds two planted faults.

Result collection tests
~~~~~~~~~~~~~~~~~~~~~~~

The collector's rules of the search section (cycle rule, worst-case delay,
flush and abort) are tested below the top level by two tests. The model
self-test checks the reference model against the rules, and the unit test
checks ``asd_pe_array`` against a cycle model of the same rules written in
its testbench.

.. list-table:: Result collection tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``model-collect``
     - COLLECT_MAX is 128 at ``NUM_PE`` = 24 and 11 at one PE. A lone result
       finished on V is taken on V + 4. A flush pulsed on c kills a running
       context and a start of c on c + 1, drops a start on c + 1, lets a
       result in a group buffer on c leave on c + 1 and drops one that
       enters the group buffer on c. Bursts, random loads, random cuts and
       random LLR stalls at 24 PEs and one PE take every result exactly once
       or drop it by a matching cut, and with ready high no result exceeds
       COLLECT_MAX. The constructed worst case of the search section reaches
       exactly COLLECT_MAX at 24 PEs and at one PE.
   * - ``unit-pe-array``
     - One, seven and 24 PEs (stand-in PEs) under random dispatch, cuts and
       LLR stalls, and one and 24 PEs in bursts with ready high. Every cycle
       it compares ``pe_disp_ctx_free``, every PE's ``result_ready`` and the
       output with the cycle model and checks COLLECT_MAX in the bursts. The
       bound checker asserts that every ``result_ready`` and the output grant
       equal the round-robin pick over candidates of the cycle before, given
       room in the buffer on the current cycle (``a_ready_registered``,
       ``a_output_grant``), and that a result taken from a PE reaches the LLR
       unit within 2 * NUM_GROUPS cycles with ready high.

``model-collect`` also runs the directed cases of design review rows 42 to
44 (a flush meeting a finishing context, starts on and after the pulse
cycle, two flushes of different tags on consecutive cycles, an abort with a
result moving into the output buffer, a stalled output buffer), the
constructed worst case at every ``NUM_PE`` from 1 to 24, and 24 random
collection states each at 24 PEs and one PE, half of them with random
flushes. It also compares the model cycle by cycle with a second reading of
the cycle rule, written separately from the search section, at 1, 5, 7, 13
and 24 PEs under random starts, flushes, aborts and LLR stalls.

Dispatcher tests
~~~~~~~~~~~~~~~~

``unit-dispatch`` replays the model's dispatcher vectors on ``asd_dispatch``
and compares every start, context, budget and erasure with the model, cycle
by cycle. The vector cases are listed in the test vector section of the
results specification. ``unit-dispatch-abort-ready`` replays the
``abort_ready`` case at four seeds. The cases of the budget window are
directed, and the generator stops with an error unless the run holds the
situation of each one:

.. list-table:: Budget window cases
   :header-rows: 1

   * - Case
     - The generator requires
   * - ``expire``
     - the two early hard REs get a budget above A, the six late ones get
       no share and a budget of A, and the former capped surplus, run on
       the same jobs, gives at least one late hard RE a larger budget
   * - ``credit_leave``
     - at least ten credits applied on the cycle their entry leaves
   * - ``credit_clear``
     - at least five credits due on a clear by a change of A, and one on
       the clear after an abort
   * - ``first_after_clear``
     - a clear by a change of A and one after an abort, each with S of at
       least 6,000 before it, and a first dispatch after each with no share
       and a budget of 40, on the clear cycle itself for the change of A
   * - ``mode_change``
     - clears of a full window of 4 and of 16 entries with searches in
       flight, a credit dropped after a clear, and an erasure
   * - ``carry_toggle``
     - six clears by a change of carry-over, a dispatch with carry-over off
       and savings in the window, and a share within 60 cycles of a clear
   * - ``abort_full``
     - the clear on a + 1 empties a full window of 8 with searches in
       flight, a dispatch on a, a credit dropped by the abort, and no share
       for the first dispatch after it
   * - ``flush_inflight``
     - at least three searches dropped by the flush, none of them credited,
       their entries gone from the window, and a queued job of the cut REs
       dropped
   * - ``n1``
     - at least five credits applied, five dropped after their entry left,
       and five shares
   * - ``nmax``
     - S reaches exactly 510 * 255 and -256 * 255, and at least 20 entries
       leave a window of 255

The reference model checks on every join that the window holds at most N_w
entries, that each balance lies between -256 and 511 and that S lies
between -256 N_w and A_w N_w.

``unit-dispatch-queue`` drives the ready queue alone and compares
``out_valid``, the head job and ``count`` on every cycle with an ideal
first-in first-out list, under random pushes and pops, pops held off,
clears and resets. On every cycle it also checks that the bank a buffered
write drains to sees neither a read nor a second write. The queue's bound
checker asserts the same rule in every test that holds the queue
(``a_drain_misses_read``, ``a_bank_read_or_write``), because the RAM write
enable has no term of its own for a read. It counts the
storage events of the review of the queue tiling (a write meeting a read
of its bank, a drain and refill on one cycle, a read of the entry drained
the cycle before, a clear on a meet and on a drain, a reset with the
buffer full, 512 entries held) and fails when one of them never happens.
It also pulses cuts at random, on consecutive cycles and over the whole
queue, and its reference list removes the range of each cut on the cycle
the design applies it, within CUT_LAT and the two bounds that the Cut
subsection of the results section gives for legal stimuli.

RE buffer record RAMs
~~~~~~~~~~~~~~~~~~~~~

``unit-re-records`` drives a record RAM at the depth of a bank (512) and of
the hold copy (1,024) with random reads and writes, most of them in three
rows that move every 256 cycles, and compares every read with a plain
array in the testbench. It counts the storage events of the record tiling
(a write held in the pending row, a write merged into it, a read answered
from it, a read of the entry written on its cycle) and fails when one of
them never happens. It then reads every record back after the pending row
has drained. ``unit-re-records-macro`` runs the same traffic on the
``fakeregfile_128x64`` simulation model. The bound checker
``asd_re_records_chk`` asserts in every test that holds the unit that the
macro never writes the row it reads (``a_write_misses_read``), that a write
into another row than a kept pending row goes to the macro on its cycle
(``a_second_row_goes_out``), and that every read returns the record last
written before its cycle (``a_read_as_written``).

``unit-re-ingest`` binds a counter into each of its three record RAMs and
fails unless its scenarios make every case of the record RAM review: a
write beside a read of another record of its row (both banks and the hold
copy), a write and a read of one entry, a merge in the hold copy, a
forwarded read in the banks and in the hold copy, a hold copy row kept for
8 cycles or more, a bank write beside a
rotation read and beside a scrub read of its row, such a scrub write in the
era wrap, and a reset and an abort with a pending row. It prints the merges
of the bank RAMs without requiring them. The model
counts the same cases at the top level from its own cycles of writes,
offered beats and rotation reads (``hold_row_shared_on_write``,
``hold_row_kept_after_write``, ``hold_row_merged_write``,
``hold_read_of_waiting_record`` and ``record_row_read_on_write``).

Leaf set and search exactness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two model self-tests check the search model against enumerations written
from the search section alone (``dv/model/selftest_leafset.py``). They call
the model's leaf set and search and share no code with them.

.. list-table:: Search exactness tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``model-leafset``
     - 6,000 random level-1 nodes of every level-0 modulation, with b_0
       anywhere in the 25-bit range, on a decision boundary or next to one,
       R_00 positive, zero and negative, c positive, zero and negative (c =
       R_00^2 - 256 beta_0 with beta_0 below 2^20), and random PED and bias
       sum. Every leaf below the node is evaluated with the leaf metric. The
       best leaf must have the least metric and the largest index of the
       least cost on each axis, and phi of every level-0 bit must equal the
       least metric over the leaves whose bit differs from the best leaf's.
   * - ``model-unlimited``
     - 240 jobs of 1 to 4 layers with mixed modulations (weak channels with
       a small diagonal and a large bias, rank-deficient ones with a zero
       column or a zero or negative R_ii, random ones and rotated jobs from
       a QR at -5 to 25 dB), searched depth-first with a budget of 511,
       larger than the tree. Every leaf is enumerated with the PEDs rounded
       per level and the full bias sum. The search must end before the
       budget without an erasure, its x_ML must have the least metric, and
       each diff must equal the least metric over the leaves whose bit
       differs from x_ML, clipped at lambda_ML plus the clip, less
       lambda_ML. Of several leaves with the least metric any one is
       accepted as x_ML, and the diffs are taken against it.

``model-search`` (``dv/model/selftest_fixed.py``) has an exhaustive
reference of its own, also written from the search section, with the
interference, the PED increments and the leaf metric computed without the
model's search code. Its 60 max-log jobs have one or two layers of QPSK or
16-QAM at 0 to 25 dB. In every other two-layer job y_1 is moved by up to 8
LSB per axis so that the level-1 residuals of the best leaf sum to 128 mod
256, the rounding tie of the PED, and at least 10 jobs must end with the
best leaf on such a tie. The search must end within its budget of 511 with
lambda_ML equal to the least leaf metric, x_ML among the least leaves and
every diff as in ``model-unlimited``. The PED of every visit of these jobs
and of 120 random walks (depth-first and K-best, with raw and rotated jobs)
must equal the reference PED of its path. The test takes about 4 seconds.
With the rounding constant of the node increment in ``search.py`` changed
from 128 to 127 in a copy of the model, it fails 48 of its 6,374 checks.

Top-level tests
~~~~~~~~~~~~~~~

Each test is defined in ``dv/tests/cases/top/<test>.json`` and fails on any
mismatch of value or cycle. Unless the table says otherwise a test runs at 4
layers, 8 ports and 256-QAM with the register defaults, a per-symbol channel
and strobes at NR spacing. The last column names the design review finding
it covers, by number.

Every case ends with a full read of every counter, IRQ_RAW and IRQ_STATUS,
and the testbench compares each with the model. The ingest counters
(LATE_SAMPLE, DUPLICATE, SEQUENCE and PAST_LIMIT), the take cycle of every
beat and the erasures that missing, late and dropped beats leave come from
the model's own ingest rules (``dv/model/ingest.py``), written from the
ingest section and not from the unit's testbench. Ingest events set no
interrupt bit. The model self-test ``model-ingest``
(``python3 dv/model/selftest.py ingest``) checks these rules against
outcomes and pulse cycles worked out by hand from the ingest section, for
beats on their deadline and one cycle after it, before their table entry,
past the live limit, repeated while their entry holds the RE and after the
hit, swapped, waiting for their entry, late or cut while waiting, after an
abort, on the newest of two entries with one symbol index and on a reused
tag.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Checks
     - Finding
     - Status
   * - ``top_normal``
     - one symbol
     -
     - passes
   * - ``top_apb_unmapped``
     - one symbol, then a read of the unmapped address 0x800, which must
       complete with ``pslverr`` and a read of 0 (cover point
       ``c_apb_error``)
     -
     - passes
   * - ``top_back_to_back``
     - two symbols, no flush and no deadline miss
     -
     - passes
   * - ``top_mixed_mod``
     - QPSK, 16-QAM, 64-QAM and 256-QAM on layers 0 to 3
     -
     - passes
   * - ``top_garbage``
     - 2 layers over 4 ports with nonzero garbage in the unused H columns
       and rows and in the unused sample ports
     - 6
     - passes
   * - ``top_slot_reuse``
     - one per-slot descriptor serves symbols 0 to 2
     - 2
     - passes
   * - ``top_one_pe``
     - ``NUM_PE`` = 1 with 16-QAM, P = 46.0 and 256 REs, no deadline miss
     -
     - passes
   * - ``top_one_pe_window_zero``
     - ``top_one_pe`` with a budget window of N = 0 and carry-over on, so
       every RE leaves the window on the cycle it joins
     -
     - passes
   * - ``top_throughput``
     - 20 symbols across a slot boundary, four at each SNR from 15 to 35 dB,
       no flush, no deadline miss, no erasure, no refused strobe
     - 1
     - passes
   * - ``top_mode_switch``
     - L and the reload pattern change on consecutive strobes with searches
       in flight, then K-best
     - 2
     - passes
   * - ``top_easy_then_hard``
     - easy groups then hard groups with carry-over, no deadline miss
     - 3
     - passes
   * - ``top_budget_policy``
     - allowance, floor, cap, window, share shift, carry-over and K = 8
       varied per symbol
     - 4
     - passes
   * - ``top_window_expiry``
     - P = 32.0, 360 REs, easy groups then hard groups with a budget window
       of N = 8, at least 3 hard REs that visit nodes from the window and
       100 that use up a budget with no share after the savings left the
       window (model counts ``nodes_from_pool`` and ``share_expired``)
     - 87
     - passes
   * - ``top_window_mode_switch``
     - A and N changed on two strobes (84 and 32, 60 and 12, 84 and 64)
       with searches of the previous symbol in flight, at least two clears
       of a full window and 20 credits of the previous symbol dropped after
       the clear
     - 85, 87
     - passes
   * - ``top_window_zero``
     - the symbol of ``top_window_expiry`` with N = 0, no budget above A
       and no credit applied, at least 150 credits of easy REs dropped
       after their entries left, at least 150 budgets that differ from
       those a window of 8 REs would give, and 3 hard REs that use up a
       budget below it (model counts ``pool_saving_after_leave``,
       ``budget_differs_compared``, ``used_up_below_compared``)
     -
     - passes
   * - ``top_window_abort_credit``
     - an abort at 35 dB with a full window of 255 and searches in flight,
       a credit with unused nodes due after the clear and dropped, then a
       symbol that starts with 96 hard REs, each of which uses up a budget
       of A with no share (model counts ``pool_saving_after_abort_clear``,
       ``used_up_after_abort_clear``)
     -
     - passes
   * - ``top_sigma_extremes``
     - 1/sigma^2 at its extreme codes, LLRs saturate at the clip
     - 5
     - passes
   * - ``top_b2b_min_p``
     - P = 2.0, W = 924, second strobe 6,600 cycles after the first
     - 7
     - passes
   * - ``top_late_one_cycle``
     - samples exactly on their ingest deadline and one cycle after it,
       including k = 1,024 and the last RE
     - 8
     - passes
   * - ``top_flush_mid_symbol``
     - an abort in mid-symbol and an overlap flush from an early strobe,
       each followed by a full symbol
     - 8
     - passes
   * - ``top_late_descriptor``
     - a descriptor pushed after its reload strobe, later symbols keep their
       own channels
     - 9
     - passes
   * - ``top_granularity_change``
     - per slot for symbols 0 and 1, then per symbol
     - 9
     - passes
   * - ``top_reset_traffic``
     - reset during a channel load and mid-symbol, a descriptor pushed on
       the first cycle after reset, then a full symbol
     - 10
     - passes
   * - ``top_reset_fetch``
     - reset while a channel load is being fetched, then an RE beat, a
       register write, a descriptor push, a strobe and the sink ready on
       the first cycle with ``rst_n`` high
     - 10
     - passes
   * - ``top_reset_search``
     - as ``top_reset_fetch``, with the reset while every PE searches
     - 10
     - passes
   * - ``top_reset_egress_full``
     - as ``top_reset_fetch``, with the reset while the sink holds the full
       egress FIFO
     - 10
     - passes
   * - ``top_reset_apb``
     - a reset in the access phase of a register write, which is dropped
       and written again after the reset, interrupt registers read at the
       end
     - 10
     - passes
   * - ``top_reset_early_power_on``
     - from power-on, CTRL.ENABLE written from the first cycle out of
       reset, a strobe on the last cycle without ENABLE and one on the
       first with it, the REs of that symbol at one beat per cycle from
       the first cycle they map to it (T + 49), then a symbol with its
       channel
     -
     - passes
   * - ``top_reset_early_traffic``
     - a reset while the REs of a symbol come in and a transfer on every
       port on the first cycle with ``rst_n`` high, then as
       ``top_reset_early_power_on`` with the write of CTRL.ENABLE held
       through the release
     -
     - passes
   * - ``top_reset_early_search``
     - a reset while every PE searches, then as
       ``top_reset_early_power_on``, with RE 0 sent on T + 48, one cycle
       before it can map to its symbol, and dropped as past-limit
     -
     - passes
   * - ``top_reset_bind_first``
     - from power-on, a descriptor pushed and CTRL.ENABLE written from the
       first cycle out of reset, and a strobe on R + 251, whose bind
       request on R + 259 must find the load that the fetch unit claims on
       R + 258, the first cycle after its quiet time. REs 0 to 419 are not
       sent, so that every RE sent has its channel on chip under the
       model's fetch bounds
     -
     - passes
   * - ``top_reset_bind_too_early``
     - as ``top_reset_bind_first`` with the strobe on R + 250, whose bind
       request falls on R + 258 and must miss, and the load then
       discarded
     -
     - passes
   * - ``top_stale_head_claim``
     - both banks taken while a symbol's descriptor and the next one's are
       pushed, and the symbol's bind request on the first cycle its bank is
       free again, so it misses. The pop records require the stale head to
       be popped on the next cycle and the descriptor behind it to be
       claimed on the cycle after, with no pop around them
     -
     - passes
   * - ``top_reset_apb_last_cycle``
     - a read of CFG_LAYOUT with its setup phase on R + 1 after power-on,
       and after a reset the write of CTRL.ENABLE on R + 1, both completing
       on R + 3, with strobes on R + 3 (no effect) and R + 4
     -
     - passes
   * - ``top_reset_ar_withdrawn``
     - as ``top_reset_fetch``, with ``arready`` held low from 60 cycles
       before the fall of ``rst_n`` to 10 cycles after it, so that a read
       address waits when it falls. The address must be the model's next
       burst and be withdrawn without a handshake, bursts must be
       outstanding and drain, and the handshakes on both sides of the
       reset follow the model's bursts
     -
     - passes
   * - ``top_reset_llr_withdrawn``
     - a reset while the sink holds ``tready`` low and a word of a symbol
       with earlier words taken waits, then a short symbol whose first word
       must start a new symbol
     -
     - passes
   * - ``top_reset_outputs_low``, ``top_reset_outputs_low_one_pe``
     - a reset of the block alone while ``s_apb_pready``,
       ``s_axis_re_tready``, ``m_axi_ch_arvalid`` with its address,
       ``m_axi_ch_rready`` and ``m_axis_llr_tvalid`` are high, then traffic
       on every port after the release. The testbench's reset check
       (``asd_tb_reset_out_chk``, in every top-level test) samples every
       output 2.5 ns after the edge before each fall of ``rst_n`` and at each
       edge until the synchronized reset is released, and requires 0 on each
       but the tied fields of the read address, which keep their constants,
       and the LLR payload
     -
     - passes
   * - ``top_reset_outputs_low_sync_hold``
     - the case of ``top_reset_outputs_low`` with the synchronized reset
       forced high from the edge before each fall of ``rst_n`` to the 2.5 ns
       sample, so that only the gates on the ``rst_n`` pin can take the
       ports low. The check fails unless the force was in effect at the
       sample of every fall
     -
     - passes
   * - ``top_reset_apb_held``
     - as the reset of ``top_reset_apb_last_cycle``, with the write of
       CTRL.ENABLE in its access phase when ``rst_n`` falls, held by the
       master and completing on R + 3
     -
     - passes
   * - ``top_reset_desc_push_held``
     - a write of DESC_PUSH in its access phase when ``rst_n`` falls, held
       by the master and completing on R + 3, which queues the descriptor of
       the registers' reset values. The queue count reads 1 on R + 4 and 2
       after the next push, the fetch unit issues no read for the
       descriptor, a strobe of slot 0, symbol 0 binds to it and is ignored
       for its bank counts, and two symbols with their own channels follow
     -
     - passes
   * - ``top_channel_arrival``
     - fixed-latency memory, groups of four REs reach the store from 11
       cycles after their first rotation read to 13 cycles before it,
       including on that read and one cycle after it
     -
     - passes
   * - ``top_axi_error_discarded``
     - error responses early and late in a load whose symbol is aborted
       during its fetch, only the early error burst counted
     -
     - passes
   * - ``top_re_skip_bank``
     - P = 2.0 and only even subcarriers, one beat per cycle into one RE
       buffer bank, ``tready`` checked on every offered cycle
     -
     - passes
   * - ``top_rob_parity_burst``
     - P = 2.0, a one-layer symbol fills the budget pool and a four-layer
       symbol of easy even and hard odd REs then draws on it, so the budgets
       of the hard REs fall by about one node per RE and their words reach
       the reorder buffer on consecutive cycles, at least 30 of them
     - 12
     - passes
   * - ``top_late_burst``
     - late samples make an erasure at every rotation slot for 600 REs
     - 12
     - passes
   * - ``top_slot0_ignored``
     - symbol 0 of a per-slot slot ignored for an invalid configuration
     - 13
     - passes
   * - ``top_slot0_aborted``
     - symbol 0 of a per-slot slot aborted
     - 13
     - passes
   * - ``top_mmse_bias``
     - the MMSE bias case, see below
     - 14
     - passes
   * - ``top_ignored_strobe_buffered``
     - an ignored strobe with 1,024 buffered REs, then a full symbol
       without erasures
     - 15
     - passes
   * - ``top_partial_config``
     - a strobe after a partial configuration write without ARM keeps the
       old set
     - 16
     - passes
   * - ``top_context_burst``
     - the one-PE build at P = 2.0 with a backlog, so all four contexts
       finish within four cycles while jobs wait, no result lost or
       overwritten
     - 17
     - passes
   * - ``top_omitted_re``
     - RE 5 never sent with a fast source, REs 1,029 and 2,053 are not
       erasures
     - 18
     - passes
   * - ``top_rank_deficient``
     - a zero column, two equal columns and a column far below the noise
     -
     - passes
   * - ``top_axi_errors``
     - error responses on one group's H and one noise beat, with 20 percent
       backpressure
     -
     - passes
   * - ``top_backpressure``
     - three symbols with 25 percent random backpressure, no drop
     -
     - passes
   * - ``top_egress_overflow``
     - ``tready`` low for 100 output slots, the FIFO fills and drops are
       counted
     -
     - passes
   * - ``top_llr_rounding``
     - 2 layers of 16-QAM over 4 ports at 10 dB with a search clip of
       15.94, so that 79 percent of the LLRs lie below the clip and their
       last bit depends on the LLR rounding
     -
     - passes
   * - ``top_kbest_k1``
     - K-best with K = 1 at ``NUM_PE`` = 24, with 256-QAM, QPSK, 64-QAM
       and 16-QAM on layers 0 to 3
     -
     - passes
   * - ``top_kbest8_floor``
     - K-best with K = 8 and allowance, FLOOR and CAP at 24 = 8 (L - 1),
       1,638 REs at 20 dB, no erasure
     - 55
     - passes
   * - ``top_floor_boundary``
     - FLOOR = 3 at 4 layers and FLOOR = 1 at 2 layers accepted, with every
       budget at one path, FLOOR = 2 and FLOOR = 0 ignored between them
     - 53
     - passes
   * - ``top_zero_column_unregularized``
     - ``regularize`` clear and a fixed channel with a zero column that
       sorts to level 0, the eight LLR bytes of that layer are zero
     - 54
     - passes
   * - ``top_pool_15db``, ``top_pool_20db``
     - two symbols at 15 dB or at 20 dB with the default budget registers,
       at least 500 REs with a budget from the pool and 500 that use up
       their budget, no deadline miss and no erasure
     -
     - fails, known issue (no RE leaves nodes for the pool)
   * - ``top_default_15db``, ``top_default_20db``
     - one symbol at 15 dB or at 20 dB, 4 layers of 256-QAM over 8 ports,
       the default budget registers, every word, cycle and ``tuser`` as the
       model gives, no deadline miss and no erasure
     -
     - passes
   * - ``top_ingest_flush_write``
     - P = 2.0, beats of a cut symbol written on the cycle before the flush
       and dropped at the write on the flush cycle, the new symbol's beats
       in entries that held cut REs
     - 28
     - passes
   * - ``top_ingest_tag_reuse``
     - a cut tag taken again on its release cycle while ignored strobes
       hold two tags, REs omitted over the stale entries, REs 2,024 to
       2,047 written early into entries of omitted REs
     - 24
     - passes
   * - ``top_ingest_boundary_entry``
     - RE 0 of a symbol two cycles after the last kept RE of the previous
       one in the same entry, its beat waiting for that entry
     - 26
     - passes
   * - ``top_ingest_read_phase``
     - beats offered on the cycle of the hit read of their entry's
       occupant, one cycle before and one cycle after it
     - 26
     - passes
   * - ``top_ingest_record_rows``
     - every 128th RE, so all beats share row 0 of the hold copy's record
       RAM, writes waiting beside it for the whole wait of the next beat,
       merged and read back from the pending row (model counts)
     - 98, 100, 101
     - passes
   * - ``top_ingest_record_rows_bank``
     - one PE at P = 46.0, REs 264 to 599 written on the rotation read of
       RE k - 256, in the same row of bank 0's record RAM (model count)
     - 98, 102
     - passes
   * - ``top_ingest_long_run``
     - 1,101 symbols in 138,000 cycles, 273 on tag 0 after a cut with
       499 buffered REs, 544 flushes, the last symbol on tag 0 reads over
       the stale entries (definition written by
       ``dv/tests/gen_long_runs.py``)
     - 24
     - passes
   * - ``top_egress_write_pairs``
     - P = 2.3, LLR words and erasures of both sources for one bank on one
       and on neighbouring cycles in both orders, LLR words of cut REs left
       in the buffer and one after the flush
     - 25
     - passes
   * - ``top_egress_seq_wrap``
     - stale LLR words of cut REs, then 22 symbols of erasures carry the seq
       of the kept REs past 65,536 onto the same 16-bit seq
     - 25
     - passes
   * - ``top_rob_seq_alias``
     - an early strobe cuts 300 REs of a symbol whose last kept REs must
       leave with their LLR words while the new symbol's first REs are
       erasures
     - 27
     - passes
   * - ``top_window_max``
     - W = 58,554 at P = 115.0, the largest window the reorder-buffer
       reuse bound allows, accepted and left in full
     - 34
     - passes
   * - ``top_window_past_max``
     - W = 58,555 with a pacing that passes the capacity checks, ignored
       with ``CFG_ERROR``, then a full default symbol
     - 34
     - passes
   * - ``top_refused_storm``
     - a running symbol and three ignored strobes fill the table, a strobe
       in the last check and one with no free tag are refused, and their
       beats carry the index of the running symbol and of the next one,
       which leaves in full
     - 35
     - passes
   * - ``top_flush_two_tags``
     - one strobe flushes two older symbols from k = 0 on consecutive
       pulses, each with searches running (P = 8.0, one per-slot channel
       load)
     - 43, 44
     - passes
   * - ``top_cut_queue``, ``top_cut_queue_one_pe``
     - INPUT_LEAD = 64. A symbol of 1,400 REs (4 layers, 8 ports,
       256-QAM, L = 988, P = 2.0, W = 924) and, 2,000 cycles later, a
       symbol of 100 REs (L = 256, W = 192) staged 3 cycles after the first
       strobe. The second decision cuts the first at kf = 634 on the output
       timeline with about 355 of its jobs queued. Every word and cycle, no
       FATAL or ABORT, and every DEADLINE_MISS pulse on the model's cycle
       within R_k + 11 to O_k - 157 (``--deadline-misses``, the testbench
       monitor ``asd_tb_deadline_miss_chk``)
     -
     - passes
   * - ``top_cut_queue_short``, ``top_cut_queue_short_one_pe``
     - the same with a first symbol of 600 REs and the second strobe 900
       cycles later
     -
     - passes
   * - ``top_cut_sweep``, ``top_cut_sweep_one_pe``
     - five long-window symbols, each cut by a short one at distances of
       700, 800, 1,300, 2,000 and 3,512 cycles, which keep 0, 34, 284, 634
       and 1,390 REs, with the pulse check on
     -
     - passes
   * - ``top_flush_output_buffer``
     - P = 2.0 and one per-slot channel load, a cut on the output timeline
       alone that meets a result of a cut RE in the output buffer, another
       in a PE register and a finished context
     - 45
     - passes
   * - ``top_flush_group_buffer``
     - the same one cycle later, with results of cut REs in a group buffer
       and a PE register
     - 45
     - passes
   * - ``top_abort_strobe_same_cycle``
     - a software abort with 95 searches running and a strobe sampled on the
       abort's sample cycle, one result of the aborted symbol taken from the
       output buffer as the abort reaches the array (one per-slot channel
       load)
     - 39, 46
     - passes
   * - ``top_ingest_error_mix_1``
     - three symbols of 1,500 REs with bad beats mixed in (seeds 1 to 3),
       the ingest counters read every 700 cycles
     -
     - passes
   * - ``top_ingest_error_mix_2``
     - P = 2.0, an early strobe cuts a symbol while its beats still come,
       bad beats in every symbol (seeds 11 to 13), the ingest counters
       read every 500 cycles
     -
     - passes
   * - ``top_ingest_error_mix_3``
     - bad beats in a symbol sent as fast as ``tready`` allows and in a
       paced symbol aborted at RE 600 (seeds 21 to 23), the ingest
       counters read every 600 cycles, a beat written on the cycle of a
       missed read of its entry
     -
     - passes
   * - ``top_ingest_late_at_write``
     - an early strobe keeps RE 3,072 of the previous symbol while RE 0 of
       the new one takes their shared entry first, so RE 3,072 waits past
       its own rotation read and is dropped as late at the write
     -
     - passes
   * - ``top_tim_now_wrap``
     - ``NUM_PE`` = 1 with the configuration of ``top_one_pe``, ``tim_now``
       crosses 2^32 300 cycles after the first strobe, between R_0 and O_0
       of that symbol, and the next strobe, after the wrap, cuts its tail
       (three symbols, one flush)
     -
     - passes
   * - ``top_groups_past_max``
     - per-symbol descriptors of 1,008, 1,009 and 1,023 groups for symbols
       of 3,276 REs in groups of four, every address handshake in the
       model's burst order, groups 0 to 818 kept by the store
     -
     - passes
   * - ``top_groups_past_max_slot``
     - per-slot descriptors of 1,023, 1,009 and 1,008 groups, each bound by
       two symbols of 1,024 REs, with H and noise bases placed so that
       bursts of both kinds are cut at a 4 KB boundary
     -
     - passes
   * - ``top_groups_past_max_one_pe``
     - ``NUM_PE`` = 1, per-symbol descriptors of 1,008, 1,009 and 1,023
       groups with the bases of ``top_groups_past_max_slot`` and symbols of
       256 REs of 16-QAM at P = 46.0
     -
     - passes
   * - ``top_fetch_rate``, ``top_fetch_rate_one_pe``
     - one per-slot load of 819 groups from a memory with 256 cycles from
       each address handshake to the first beat and no gap, read data rate
       at the ports at least 0.5 beat per cycle from the 500th beat
     -
     - fails, known issue (0.4597 beat per cycle)

Finding 11 (the PE loop timing) is checked only by synthesis and timing
of one PE at the floorplan stage, with 0.9 ns of delay on every input
(``make synth-unit UNIT=asd_pe``, +0.197 ns). The PE is not laid out.
Finding 4 also has the dispatcher's unit test.

The MMSE bias case has one layer over two ports, h = (1, 0), 16-QAM,
sigma^2 = 0.1 and every sample on the point (3 + 3j)/sqrt(10) without
noise. The amplitude bit of each axis then has a max-log LLR of
(0.4 - 0)/0.1 = 4.0 before the LLR scale, against 3.2 if the regularized
metric's bias were left in. With the default LLR scale of 4.0 the bytes of both
amplitude bits must have magnitude 16, not 13. The runner checks this in
the model's expected file before the design runs.

In ``top_zero_column_unregularized`` every leaf below a level-1 node has the
same metric, because R_00, b_0 and c are all zero, so every level-0 LLR is
zero. Layer 1 is the zero column, and the runner checks that bytes 8 to 15
of every word in the model's expected file are zero before the design
runs.

Budget window default
^^^^^^^^^^^^^^^^^^^^^

A credit counts only if its RE is still in the window 3 cycles after the
result is taken. At the default P of 3.625 cycles the last N REs leave the
queue within about 3.6 N cycles, while a search of B nodes takes 4 B + 12
cycles plus its collection. With N = 32 nearly every credit arrives after
its entry has left, so the pool stays empty and no budget rises above A.
The window N therefore resets to 255, the largest value of its field.

We measured the two budget tests in the model at the default registers,
with N written into the first symbol and into every symbol that sets it
(``python3 dv/model/window_sweep.py <test> <N> ...``). The ready queue has
a bound Q of 207 at the default L, F and P, and no run had a deadline miss
or an erasure.

.. list-table:: ``top_easy_then_hard``, 6,552 REs at 35 dB
   :header-rows: 1

   * - N
     - Credits applied
     - Budgets above A
     - Mean and largest budget
     - REs visiting more than A
     - Peak queue
   * - 32
     - 32
     - 0
     - 84.0, 84
     - 0
     - 19
   * - 64
     - 3,328
     - 3,268
     - 96.0, 133
     - 88
     - 47
   * - 128
     - 6,467
     - 3,275
     - 128.3, 182
     - 98
     - 68
   * - 192
     - 6,552
     - 3,325
     - 132.1, 182
     - 138
     - 95
   * - 255
     - 6,552
     - 3,504
     - 132.4, 182
     - 302
     - 111

Most raised budgets go to easy REs, which finish well inside them, and the
largest budget is set by the time limit. The savings of the easy groups
raise the first hard REs after the change, and with N = 255 about 300 REs
visit nodes from the pool.

In ``top_budget_policy`` (13,104 REs at 20 dB) all but three REs use up
their budget, so every credit is 0 nodes and no budget rises above A at any
N. Credits applied are 8 as the test is defined (N = 32, then 8), 32 at
N = 32, 3,292 at N = 64 and 12,971 at N = 128, 192 and 255, of 13,104
results. The mean budget stays 73.0, the largest 84 and the peak
queue 74. The test sets N itself, so the new default does not change it.

At the new default, ``top_throughput`` applies all 65,520 credits, raises
37,046 budgets above A and has 4,229 REs that visit more than A, with no
deadline miss or erasure, and the design matches the model in it.

The accuracy figures were measured with ``python3 dv/tb/run_accuracy.py
--window <N> --jobs 1 --vectors-16qam 3276 --vectors-256qam 3276``. This is
``make accuracy`` with one symbol per hard-decision point in place of
20,000 and 4,000 vectors, so its LLR symbols take other seeds than those of
the accuracy figures in the next section. No RE of either run missed its
deadline.

.. list-table:: Accuracy with the reduced vector count
   :header-rows: 1

   * - N
     - 16-QAM gap
     - 256-QAM gap
     - LLRs within 2 LSB
     - At 15, 20 and 25 dB
   * - 32
     - 0.265 dB
     - 0.094 dB
     - 93.57 percent
     - 79.2, 89.4 and 99.3 percent
   * - 255
     - -0.007 dB
     - 0.094 dB
     - 93.60 percent
     - 79.2, 89.4 and 99.5 percent

At 15 and 20 dB every LLR RE uses its whole allowance, so no node returns
to the pool and the LLR figure there does not depend on N. The 16-QAM gap
narrows because REs at 16 to 22 dB take nodes from the pool, with a 99th
percentile of 110 to 172 visits per RE against 84 to 90 at N = 32.

Accuracy
~~~~~~~~

``dv/tb/run_accuracy.py`` calls the model's accuracy script and prints the
requirements' accuracy figures with their targets. The throughput figure is
``top_throughput``. The figures are computed on the bit-exact model, which
matches the RTL word for word in the top-level tests, with whole symbols
run through the default budget policy and timeline. Run it with ``make
accuracy``.

The runner judges each figure against its own target and prints the verdict
on the figure's line. Its exit status tells the test runner which case
holds, and only status 1 is reported as the known failure of ``accuracy``.

.. list-table:: Exit status of ``run_accuracy.py``
   :header-rows: 1

   * - Status
     - Meaning
   * - 0
     - every figure meets its target
   * - 1
     - both hard-decision gaps meet their targets, and the LLR figure misses
       its target but, to three places, is at or above the figure recorded
       for it in the Known issues list
   * - 2
     - a figure was not measured (no results file, a figure missing, or a
       model script status other than 0 or 1)
   * - 3
     - a hard-decision gap misses its target, or the LLR figure is below
       its recorded figure

The recorded figure is ``LLR_RECORDED`` in the runner and changes only with
the Known issues entry of ``accuracy``. The self-test ``accuracy-verdict``
(``dv/tb/selftest_accuracy.py``) runs the runner against a stand-in model
script that writes given figures. It requires the status of the table for
each case, among them gaps of 3.0 and 2.0 dB with an LLR figure of 0.5
(status 3), good gaps with an LLR figure of 0.93 (status 3), good gaps with
the recorded figure (status 1) and every figure met (status 0), and it
requires each figure's line to show its target and its own verdict. It
takes about a second.

LLR accuracy conditions
^^^^^^^^^^^^^^^^^^^^^^^

The requirement gives the tolerance (2 LSB) and the share of bits (95
percent) but no operating point. We measure it at the operating point of
the throughput target:

- 4 layers, 8 ports and 256-QAM on every layer, with the register defaults
  and a regularized QR, so each RE gets the budget that the default
  allowance, pool and timeline give it;
- i.i.d. Rayleigh channels, one per group of 12 REs, and one whole symbol of
  3,276 REs at each SNR from 15 to 35 dB in 5 dB steps;
- every eighth RE compared, all 32 LLRs of it.

The reference is the exact max-log of the same quantized channel and
samples in floating point, from every candidate whose metric lies within
the RE's clip distance (its stored sigma^2 times the search clip) of the ML
metric. A bit without such a candidate gets the clip distance. Each
difference is divided by the sigma^2 of the stored 1/sigma^2 and multiplied
by the LLR scale. A bit counts when its LLR byte is within 2 LSB
of that value. The figure is reported for each SNR and pooled over every
bit of the five points, and the requirement applies to the pooled figure.

.. list-table:: Accuracy figures (``make accuracy``)
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - 4x4 16-QAM hard decision, gap to floating-point exhaustive ML at a
       vector error rate of 1e-2 (20,000 vectors per point)
     - 0.5 dB or less
     - -0.008 dB
   * - 4-layer 256-QAM hard decision, gap to an unconstrained
       floating-point sphere decoder
     - 1.0 dB or less
     - 0.000 dB
   * - default-budget LLRs within 2 LSB of clipped floating-point max-log,
       pooled over 15 to 35 dB
     - 95 percent of bits
     - 93.7 percent (missed)

.. list-table:: LLR figure per SNR (``make accuracy``)
   :header-rows: 1

   * - SNR
     - Bits within 2 LSB
   * - 15 dB
     - 78.5 percent
   * - 20 dB
     - 90.4 percent
   * - 25 dB
     - 99.5 percent
   * - 30 dB
     - 99.9 percent
   * - 35 dB
     - 100.0 percent

Mutant results
~~~~~~~~~~~~~~

The mutant table ``dv/mutants/table.tsv`` was drawn with seed 7
(``dv/mutants/draw.py --table dv/mutants/table.tsv --seed 7``), 15 control
and 15 data lines across every ``rtl/asd_*.sv`` file, and committed before
any run. The draw, the table and the runner are described under Mutants
below. The test of a row is the unit test with the smallest file list that
holds its file, passing over a unit test that stands in for one of the
design's modules, and ``top_one_pe`` where no unit test holds it.

.. list-table:: Mutant results (``make mutants JOBS=2``)
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 28
   * - waived (M11, M30)
     - 2
   * - left the table (no build, line gone)
     - 0

The first run killed 23 rows and took 39 minutes (``make mutants
JOBS=2`` on a shared machine), most of it in the five builds of the channel
fetch unit test. Seven rows survived it:

.. list-table:: Survivors of the first run
   :header-rows: 1

   * - Row
     - Fault
     - Action
   * - M02
     - ``asd_timing`` takes the cut count on every step but the take step
     - The timing unit test now steps a strobe gap one cycle at a time
       across the older symbol's last RE. Where the first overlapped k
       equals the live limit no flush is due, and the mutant flushes. Killed.
   * - M11
     - ``asd_timing`` resets ``counts_ok_q`` to 1
     - Waived with the reason in the table and in the known issues.
   * - M12
     - ``asd_re_ingest`` marks the other entries newer when an entry
       becomes valid
     - The ingest unit test now has a cut symbol and a newer symbol with
       the same index, whose beats must map to the newer entry. Killed.
   * - M16, M20, M23
     - a label of the Gray neighbor tables in ``asd_pe_pkg``
     - The PE array unit test runs a stand-in PE that never reads the
       tables. The rows were moved to ``unit-pe``, which kills all three,
       and the draw now passes over such a unit test.
   * - M30
     - ``asd_dispatch`` casts the allowance to ``POOL_W - 1`` bits
     - Waived. The mutant is equivalent, because ``head_allowance_q`` is
       ``BUDGET_W`` bits wide and the cast only zero-extends it, but ``eqy``
       on the whole unit (8,092 partitions) did not finish, and with the
       partitions merged it crashed.

The whole table was then run again. It passed with 28 rows killed and the
two waived rows surviving, in 15 minutes (``make mutants JOBS=2``).

Planted faults
~~~~~~~~~~~~~~

The faults below are deliberate test bugs. Each was applied to a copy of
``rtl/``, never to the design, and run against the test named in the table.
These are spot checks of the tests, made by hand. The rows of ``asd_rotate``
and ``asd_llr`` were made before the mutant table.

.. list-table:: Planted faults
   :header-rows: 1

   * - Unit
     - Old text
     - New text
     - Test
     - Result
   * - ``asd_rotate``
     - ``(SUM_W'(1) <<< (ROUND_SHIFT - 1))`` (the earlier array products)
     - ``(SUM_W'(1) <<< (ROUND_SHIFT - 2))``
     - ``unit-rotate``
     - fails (wrong y~ rounding)
   * - ``asd_rotate``
     - as above
     - as above
     - ``top_one_pe``
     - passes, the LLRs of that test do not depend on the last bit of y~
   * - ``asd_rotate``
     - ``) + (acc_t'(1) <<< (ROUND_SHIFT - 1));`` (the Booth products)
     - ``) + (acc_t'(1) <<< (ROUND_SHIFT - 2));``
     - ``unit-rotate``
     - fails (wrong y~ rounding)
   * - ``asd_llr``
     - ``pack_data[5'(offset+6'(j))] =``
     - ``pack_data[5'(offset+6'(j ^ 1))] =``
     - ``top_one_pe``
     - fails (two LLRs of a layer swapped)
   * - ``asd_llr``
     - ``tree[0][ROWS-1][ROUND_BIT] = 1'b1;``
     - ``tree[0][ROWS-1][ROUND_BIT-1] = 1'b1;``
     - ``unit-llr``
     - fails (wrong LLR rounding)
   * - ``asd_llr``
     - ``* s1_gain) + ROUND_HALF;`` (the earlier 24 x 24 product)
     - ``* s1_gain) + (ROUND_HALF >> 1);``
     - ``top_one_pe``
     - passes, every LLR of that test sits at the search clip
   * - ``asd_llr``
     - as above
     - as above
     - ``top_llr_rounding``
     - fails (the first word has LLRs one LSB smaller)
   * - ``asd_egress``
     - ``SOURCE_WORD: read_clash = word_take && (word_index == read_index);``
       and the same for the two erasure sources
     - ``SOURCE_WORD: read_clash = 1'b0;`` and the same for the two erasure
       sources
     - ``unit-egress``
     - fails (``read_cycle_rewrite``, no fatal pulse on the 32 rewritten
       reads, and 8 of them leave with the RE's data instead of an erasure)
   * - ``asd_dispatch``
     - ``if (next_slack[TIME_W-1]) begin``
     - ``if (next_slack[TIME_W-1] || next_job.deadline < tim_now) begin``
     - ``top_tim_now_wrap``
     - fails (a job whose deadline lies past the wrap is erased on cycle
       2,360, caught by ``a_erase_only_late``)
   * - ``asd_dispatch``
     - as above
     - as above
     - ``top_one_pe``
     - passes, no deadline of that test lies past a wrap
   * - ``asd_timing_slot``
     - ``(now_next == next_q)``
     - ``(now_next >= next_q)``
     - ``top_tim_now_wrap``
     - fails (the egress slots of the first symbol, which start past the
       wrap, are pulsed on consecutive cycles, caught by
       ``a_egr_two_apart`` on cycle 2,273)
   * - ``asd_timing_slot``
     - as above
     - as above
     - ``top_one_pe``
     - passes

The behavioural RAM returns a random word for a read of an address that is
written on the same cycle. That word almost never holds the read's seq, so
such a read would miss even without the rewrite rule of the results
section. The egress unit test therefore forces the word held before the
write onto the RAM's read register for that one read, as a read-first RAM
would return it. ``read_cycle_rewrite`` also fails unless exactly its 32
rewritten reads were handed their own record this way.

Coverage
--------

``make coverage`` runs every test of ``dv/tests.list`` once, with each unit
and top-level build instrumented for line, branch and user coverage
(``--coverage-line --coverage-user``), so the same run also decides pass or
fail. Each simulation writes its data to ``build/coverage/data/<test>/``.
``dv/coverage.py`` merges the files with ``verilator_coverage``, reads the
merged file and prints the figures per file of ``rtl/``. A source line is
hit when a statement block that spans it is entered in any instance of its
module, and a branch is an arm of an ``if`` or ``case`` in any instance.

The target is 90 percent of the lines and 90 percent of the branches, and
every cover point of the port checker hit in at least one top-level test.
The cover points count only in ``tb_asd_top``, because the checker's own
self-test drives its inputs without a design. Code outside the measure is
listed in ``dv/coverage_exclude.txt``, one path pattern (optionally with a
line range) and its reason per line. Today it holds the testbench, the bound
checkers, the simulation models of the RAM macros, and the RTL files that
Verilator does not instrument at all (packages, and files of instances and
continuous assignments only). The
target fails on a line of the merged data that cannot be parsed, on a file
of ``rtl/`` without coverage data, on an exclusion that matches nothing and
on a test that fails. The lines and branches that no test reaches are
written to ``build/coverage/missed.txt``.

.. list-table:: Coverage results (``make coverage``)
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - lines of ``rtl/``
     - 90 percent
     - 95.9 percent of 2,214
   * - branches of ``rtl/``
     - 90 percent
     - 97.6 percent of 1,030
   * - cover points of the port checker
     - every one hit
     - 8 of 8

In that run 104 tests passed and none failed, and ``accuracy``,
``top_pool_15db`` and ``top_pool_20db`` were reported as known failures. ``top_reset_fetch`` hits the cover point of a
reset with channel bursts outstanding. The RAM wrappers have the lowest
line figures (24 and 30 percent), because they choose their macro with
constant functions that run at elaboration, which Verilator counts as lines
that never execute. They stay in the measure.

Instrumentation costs little in the top-level simulations. ``top_normal``
simulated in 26 seconds with coverage (``make coverage``) and 29 seconds
without it (``make test``), on the same loaded machine. The unit tests take about twice as long, most of it in
building the instrumented model.

Formal proofs
-------------

The dispatcher and the egress are checked with SymbiYosys at small sizes,
every property by a bounded proof and a few without a bound (see the proof
results below).
Each harness in ``formal/`` drives the unit's inputs freely within the rules
that the results section of the interface specification gives for the other
units, keeps its own record of what went in, and states each property as a
labelled one-expression assertion about what comes out. The dispatcher
harness has one PE, a four-entry ready-queue RAM and up to nine jobs
pending. Its budget window has four slots (``WINDOW_SLOTS``), so N is held
to at most 3, and jobs carry one of two tags whose configurations differ
only in A, N, s and carry-over, so a change of tag clears the window. A
result is taken only for a started job, with at most B nodes, at any time
after its start, also after an abort. The harness keeps its own window of
entries from the outputs alone and reads the design's pool and occupancy by
hierarchical name. The egress harness has eight reorder-buffer entries and a
four-word FIFO, and any source can write an RE again, also on its read
cycle. Reads and writes carry any tag, and the table entry of every tag
can be valid or not on any cycle. Each property is also a concurrent assertion in the unit's
bound checker, so it runs in the unit test and in every top-level test.

.. list-table:: Dispatcher properties
   :header-rows: 1

   * - Harness assertion
     - Property
     - Bound checker assertion
   * - ``p_started_in_time``
     - a started job has its result by its deadline (start, fixed latency
       and four cycles per node of its budget)
     - ``a_start_before_deadline``
   * - ``p_budget_covers_need``, ``p_budget_within_cap``
     - a budget covers the job's need of the dispatch rule and stays within
       CAP and TL
     - ``a_budget_covers_need``
   * - ``p_erase_only_late``
     - a job is erased only when TL is below its need
     - ``a_erase_only_late``
   * - ``p_leave_in_order``
     - jobs leave once, in arrival order, so none is lost or duplicated
     - ``a_leave_in_arrival_order``, ``a_head_in_order``
   * - ``p_late_oldest_erased``
     - the oldest job is erased on its first turn once TL is below its need
     - ``a_oldest_at_head``, ``a_late_head_erased``
   * - ``p_due_oldest_dispatched``
     - the oldest job starts on its first turn with a free context
     - ``a_oldest_at_head``, ``a_free_context_taken``
   * - ``p_one_outcome``
     - a job is started or erased, never both
     - ``a_one_outcome``
   * - ``p_quiet_after_abort``
     - nothing leaves on the cycle after an abort
     - ``a_nothing_after_abort``
   * - ``p_context_of_turn``
     - a start names a context of the turn's phase that was free
     - ``a_phase_matches``, ``a_context_was_free``
   * - ``p_pool_sum``
     - the pool that a turn's budget sees equals the sum of the balances
       held in the window after its clear and credit
     - ``a_pool_sum``
   * - ``p_budget_formula``
     - a budget follows the budget rule from that pool
     - ``a_budget_formula``
   * - ``p_pool_formula``
     - a dispatched entry starts with A - B, although the design forms it
       as max(A - X, min(A - FLOOR, -share))
     - ``a_pool_formula``
   * - ``p_pool_within_cap``
     - the pool never exceeds A_w times N_w
     - ``a_pool_within_cap``
   * - ``p_window_occupancy``
     - the window holds at most N_w entries after every cycle, as many as
       the harness's own window
     - ``a_window_occupancy``

.. list-table:: Egress properties
   :header-rows: 1

   * - Harness assertion
     - Property
     - Bound checker assertion
   * - ``p_miss_iff_not_written``
     - a read misses exactly when its entry was not written by its tag since
       its last read, an abort or a cycle without that tag, or when the
       entry's last writer writes it again on the read cycle, so a word
       written before its slot is never missed
     - ``a_miss_iff_not_written``
   * - ``p_no_hit_on_stale``
     - a read hits only on a record of its own tag, written since that tag
       was last not valid
     - ``a_no_hit_on_stale``
   * - ``p_drop_only_when_full``
     - a word is dropped only at a full FIFO
     - ``a_drop_only_when_full``, ``a_drop_only_full``
   * - ``p_word_was_read``
     - no word leaves without a read behind it
     - ``a_word_was_read``
   * - ``p_word_in_read_order``, ``p_erasure_flag_kept``
     - words leave once, in read order, with the erasure flag of the last
       write of their entry
     - ``a_word_in_read_order``
   * - ``p_word_data_kept``
     - a word leaves with the data it was written with
     - ``a_word_data_kept``
   * - ``p_word_on_its_slot``
     - with an empty FIFO the word is valid on exactly O_k
     - ``a_word_on_its_slot``

``make formal`` runs three tasks of each harness, and a fourth of the
dispatcher, and fails unless each ends in a pass. A time-out, an undecided
proof or a missing tool is a failure.

- ``prove`` checks every property by bounded model checking from reset
  (smtbmc with Bitwuzla), but for the dispatcher's budget window.
- ``window`` checks the five budget window properties of the dispatcher
  in the same way, to a shorter bound. ``p_budget_formula`` is stated on
  the design's pool, which ``p_pool_sum`` ties to the balances held,
  because the solver did not finish step 11 in ten minutes with both
  stated on the harness's own sum.
- ``reach`` covers a dispatch with six jobs queued, an erasure, a budget
  above A, a credit on the cycle its entry leaves a full window of three,
  a clear by a change of tag, a dispatch at a negative pool, a taken data
  word, a drop, a miss, a read whose last writer
  writes its entry again on the read cycle, a hit on an entry that two
  sources wrote, a read over a record of another tag and a read over a
  record of its own tag that was retired, so that the assumptions leave the
  properties something to check.
- ``unbounded`` proves the properties that abc pdr closes within its
  300-second limit. Every other assertion is removed from that task by
  label.

.. list-table:: Proof results (``make formal``)
   :header-rows: 1

   * - Harness
     - Bounded proof of every property
     - Proved without a bound (abc pdr)
   * - dispatcher
     - 16 cycles from reset, and 12 for the five budget window properties
     - ``p_one_outcome``, ``p_quiet_after_abort``, ``p_context_of_turn``
   * - egress
     - 20 cycles from reset
     - ``p_drop_only_when_full``, ``p_word_was_read``, ``p_word_on_its_slot``,
       ``p_no_hit_on_stale``

The other properties hold to the bound only. abc pdr did not close them
within the task's 300-second limit, so they are left out of the
``unbounded`` task. Nor did it close ``p_window_occupancy``,
``p_pool_within_cap`` and ``p_pool_formula`` in 600 seconds. The
dispatcher's bounded proofs take most of the time of ``make formal``. On a
heavily loaded 8-core machine ``make formal-dispatch-prove`` took 947
seconds and ``make formal-dispatch-window`` 470 seconds.
The shortest bound that finds a design without the same-cycle credit of a
leaving entry is 12 cycles (the fault shows on step 11), so the window
task keeps that bound. A bound of 13 also passed, in 1,601 seconds on the
same machine, and is not kept because of its run time. The whole target has not been timed since the
budget window was added. The egress harness
turns its RAM models into
registers before the proof (``memory_map``), because the solver took far
longer on the reorder buffer's RAMs as arrays. Its bounded proof took 53
seconds before the tags were added and 64 seconds with them (``make
formal-egress-prove``), or 231 seconds while the machine was heavily
loaded. The four other runs take under a minute each.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` lists one-line faults of the RTL.
Each row is a deliberate test bug, applied by ``dv/mutants/run.py`` to a
copy of the repository's ``rtl/`` and ``dv/`` in ``build/mutants/<id>/``
and run there against the test the row names. The design itself is never
changed.

.. list-table:: Table columns (tab-separated, lines starting with ``#`` are comments)
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - M01, M02 and so on, in drawing order
   * - ``unit``, ``file``, ``line``
     - where the fault is placed
   * - ``kind``
     - ``control`` or ``data``
   * - ``test``
     - the test of ``dv/tests.list`` that must catch the fault
   * - ``old``, ``new``
     - the line without its indentation, before and after the fault
   * - ``result``
     - ``not run``, ``killed``, ``survived``, ``equivalent`` with the eqy or
       mcy run that shows it, or ``waived:`` with a reason

``dv/mutants/draw.py --table dv/mutants/table.tsv --seed <n>`` draws the
lines with ``shuf`` (its random source is derived from the seed), half from
control lines and half from data lines, across every ``rtl/asd_*.sv``.
Comments, declarations, port connections, blank lines and reset conditions
are not eligible. The fault of a line is the first operator of a fixed list
that applies, tried from a start chosen by the seed:

- ``==`` and ``!=`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``<=`` to
  ``<`` and ``>=`` to ``>`` in a comparison,
- ``+`` and ``-`` swapped, ``&&`` and ``||`` swapped, ``&`` and ``|``
  swapped,
- a sized constant off by one,
- an inverted ``if`` condition, a dropped enable (``if (1'b1)``),
- ``1'b1`` and ``1'b0`` swapped.

Operators are looked for right of an assignment, so a nonblocking ``<=``
stays. A file goes to the unit test with the smallest file list that holds
it, and to ``top_one_pe`` when no unit test does. Later draws only add
rows. A row leaves the table only when its mutant does not build or its line
is gone.

``make mutants`` runs every row in parallel (``JOBS``). The mutant's build
runs with ``-Wno-fatal``, so a warning that the fault causes does not stop
it. A test that fails on its own checks, an assertion or the testbench's
cycle watchdog kills the mutant. The runner counts a kill only when the
test's log holds the failure line of its simulation step (a simulation exit,
an error line or a missing ``TEST PASSED`` line), so a missing tool or a
vector generator that stops is reported as a test error. Each test of the
table also runs once on an unchanged copy, and the target fails when that run
fails, because such a test would kill every row. A build error or the
runner's wall-clock limit (1,800 seconds) is not a kill. The target fails when the table is
missing or empty, when a mutant does not build or its line is gone, and
when a mutant survives without an ``equivalent`` or ``waived`` result. At
most two rows may be waived. ``--record`` writes the outcomes into the
table's result column.

Test definitions
----------------

A definition is a JSON object. The model's case writer turns it into the
three case files, and the testbench reads only those.

.. list-table:: Definition keys
   :header-rows: 1

   * - Key
     - Meaning
   * - ``num_pe``
     - build parameter ``NUM_PE`` (24 or 1)
   * - ``description``
     - one sentence
   * - ``seed``
     - seed of the model's channels, symbols and noise, also used for the
       sink stalls and Verilator's random initial state
   * - ``mem_seed``
     - seed of the memory latencies and gaps (default 1)
   * - ``memory``
     - ``latency``, a fixed memory latency without gaps between beats, or
       ``"auto"`` for the smallest latency from 32 on at which the model
       can place the QR start of the first group exactly
   * - ``llr_stall``
     - percentage of cycles with ``tready`` low at random (default 0)
   * - ``symbols``
     - the strobes in order, see below
   * - ``events``
     - directed events: ``abort`` (``symbol``, ``k``) writes CTRL.ABORT so
       that it is sampled on R_k of that symbol, ``reset`` (``symbol``,
       ``k``, ``cycles``) pulls ``rst_n`` low on R_k for that many cycles,
       ``push_descriptor_after_reset`` (``symbol``) pushes that symbol's
       descriptor with its setup phase on the first cycle after reset,
       ``push_descriptor_at_fall`` writes DESC_PUSH in its access phase
       when the reset falls (below),
       ``access_after_reset`` offers a transfer on every port on that cycle
       (below), ``enable_after_reset`` (``access``) writes CTRL.ENABLE at
       the first moment out of the last reset (below),
       ``read_after_power_on`` (``access``) reads CFG_LAYOUT as the first
       access after the power-on reset (below). A ``reset`` may name
       what it must fall ``during``
       (``fetch``, ``search``, ``egress_full``, ``llr_cut``),
       ``"apb": "abandon"`` starts a register write whose access phase
       meets the reset and writes it again after the reset, and
       ``hold_arready`` (cycles before and after the fall) holds
       ``arready`` low across the fall (below)
   * - ``sink_ready``
     - ``tready`` levels from O_k of a symbol's RE on (``symbol``, ``k``,
       ``level``)
   * - ``counters``
     - counter values the test intends at the end of the run, by register
       name
   * - ``llr_check``
     - LLR bytes (``bytes``) whose magnitude must equal ``magnitude`` in
       every word that is not an erasure
   * - ``arrival_offsets``
     - offsets in cycles of a group's store write after its first rotation
       read that must occur in the case
   * - ``parity_burst``
     - least length of the longest run of LLR words of one seq parity that
       reach the egress at most two cycles apart
   * - ``model_counts``
     - least number of times each named case of the RE buffer or the
       reorder buffer occurs in the model's run (table below)
   * - ``model_counts_zero``
     - cases that must not occur in the model's run, from those it reports
       at 0 as well (``budget_from_pool``, ``nodes_from_pool``,
       ``pool_saving_applied``)
   * - ``compare_window``
     - N of a second budget window that the model keeps beside the real
       one, fed with the same balances, credits and aborts, to count the
       ``compared_`` cases below
   * - ``counter_reads``
     - interval in cycles of reads of LATE_SAMPLE, DUPLICATE, SEQUENCE and
       PAST_LIMIT from the first beat to 100 cycles after the last, each
       compared with the model's count of pulses before its setup cycle
   * - ``tim_now_wrap``
     - cycles from the first strobe to the cycle on which ``tim_now``
       crosses 2^32 (see the cycle counter wrap above)
   * - ``queue_pops``
     - ``true`` adds ``pop`` records for every pop of the descriptor queue
       that the model places on the same cycle under both fetch bounds, at
       level 1 on that cycle and level 0 on the cycles around it that no
       bound pops on
   * - ``read_bursts``
     - ``true`` adds an ``ar`` record to the memory image for every burst of
       the run in the order of the fetch unit's walk, load by load in claim
       order, and a ``cut`` record at the fall of a reset between the
       bursts before and after it. The model refuses it for a run with a
       discarded load of one or more groups.
   * - ``fetch_rate``
     - ``from_beat``, ``target``, ``known_from_beat`` and ``known_overall``
       for the read data rate at the ports (below)

.. list-table:: Symbol keys
   :header-rows: 1

   * - Key
     - Meaning
   * - ``slot``, ``symbol``
     - ``sym_slot`` and ``sym_index`` of the strobe
   * - ``strobe``
     - ``"nr"`` for the NR position after the previous strobe (the first
       strobe is placed by the model after setup), ``{"after": n}`` for n
       cycles after the previous strobe, ``{"after_reset": n}`` for n cycles
       after the last reset is released (the power-on reset in a test
       without a ``reset`` event), ``{"group_arrival": {"group": g,
       "offset": d}}`` for the first strobe with a fixed-latency memory, so
       that group g is written into the store d cycles after its first
       rotation read
   * - ``config``
     - staged fields written before the strobe, named as in the register
       section (``mods`` is a list of four codes, ``pacing`` a hexadecimal
       string). Fields not named keep their staged value.
   * - ``arm``
     - ``false`` leaves CFG_ARM clear after the writes (default ``true``)
   * - ``channel``
     - ``model`` (``rayleigh`` or ``fixed`` with ``h`` and ``sigma2``),
       ``snr_db``, and optionally ``garbage``, ``sequence`` (``easy_then_hard``,
       ``hard_block_then_easy`` with ``hard_res``, ``rank_deficient``),
       ``inv_noise`` (``max`` or ``min``), ``error_groups`` and
       ``error_noise_beats`` (memory error ranges), ``groups`` (the
       descriptor's group count, from the RE count up to 1,023) and
       ``h_offset`` and ``noise_offset`` (bytes added to the load's bases)
   * - ``descriptor``
     - ``"ahead"`` (default, pushed before the strobe), ``"reuse"`` (no
       descriptor, the slot's load serves the symbol), ``"none"``, or
       ``{"after_strobe": n}``
   * - ``samples``
     - ``timing`` (``paced`` ahead of each ingest deadline, or ``fast`` at one
       beat per cycle as ``tready`` allows), ``start`` (first beat relative
       to the strobe), ``count``, ``omit``, ``on_deadline``,
       ``one_cycle_late``, ``late_run`` (first k and count), ``stride`` (only
       every n-th k is sent), ``skip`` (runs of first k and count that are
       not sent), ``at`` (pairs of k and a cycle after the strobe on which
       that beat is offered), ``garbage_ports``, ``points`` and ``noise`` for
       directed samples, ``noisy_parity``, ``noisy_from`` and
       ``noisy_snr_db`` to add noise only to REs of one parity from a given
       k on, at another SNR, and ``errors`` (below)

The ``errors`` key of ``samples`` mixes bad beats into the stream from its
own ``seed``. Each beat in turn is skipped, swapped with the next one, sent
late, sent on its ingest deadline, sent twice or followed by a stray beat,
with the rate of each in percent (``skip``, ``reorder``, ``late``,
``on_deadline``, ``duplicate``, ``stray``). A late beat is offered 0 to 40
cycles after its deadline, and the beats behind it follow it. The second
copy of a repeated beat comes at once, after up to 60 other beats, or on
R_k or R_k + 1, so that it meets its RE in the buffer, on the cycle before
the hit read, on the read itself or after it. A stray beat carries symbol
index 15, which no definition strobes, and a random k.
``past_limit`` beats with k from the RE count on end the stream.

The case must end with a full read (mask ``ffffffff``) of every counter
named in ``counters``. Before simulation the runner fails the test if the
model's value of such a counter differs from the intended one, if a
directed reset, abort or ``sink_ready`` level has no record in the
stimulus, or if a sample named in ``on_deadline``, ``one_cycle_late``,
``omit`` or ``late_run`` is not offered as the key says, measured against
R_k - X_ING. It also fails the test when the model's summary shows that a
reset does not fall where its ``during`` says (a load being fetched, at
least 24 searches running, 64 words in the egress FIFO, or a waiting LLR
word of a symbol with earlier words taken and none with ``tlast``), when
``hold_arready`` has no ``hold`` record across the fall or no ``cut``
record on it, when an
offset of ``arrival_offsets`` does not occur, when the run of
``parity_burst`` is shorter, when a case of ``model_counts`` occurs fewer
times than intended, when a case of ``model_counts_zero`` occurs or is not
reported, or when a beat named in ``at`` is not both offered and taken on
its cycle.

With ``fetch_rate`` the testbench counts the read beats at the ports and
the runner forms two rates, from beat ``from_beat`` to the last beat and
from the first address handshake to the last beat, each over the cycles of
its span inclusive. A rate below ``known_from_beat`` or ``known_overall``
(the figures of the current design) exits with status 3, and a rate from
``from_beat`` below ``target`` exits with status 1.

The model counts these cases, per run, in ``model_counts`` of its summary.
Most of them describe entry histories of the RE buffer (entries of 1,024 by
k) and the reorder buffer (entries of 512 by seq) that break a scheme which
keeps entry records apart from the entries.

.. list-table:: Model counts
   :header-rows: 1

   * - Name
     - Case
   * - ``write_on_free_by_read``, ``write_on_free_by_cut``
     - a beat that waited is written on the first cycle its entry is free,
       after the occupant's hit or after a flush or an abort cut it
   * - ``flush_1_after_write``, ``flush_2_after_write``
     - a beat of a cut RE is written one or two cycles before the flush
       pulse of its tag
   * - ``write_on_rotation_slot``
     - a beat is written on its own rotation slot, the last cycle that is
       still on time
   * - ``write_on_missed_read``
     - a beat is written on the cycle of a rotation read of another RE of
       its entry, which misses
   * - ``miss_over_same_tag``, ``miss_over_flushed_same_tag``
     - a rotation read that must miss finds its entry last written by an
       earlier symbol on the same tag, or by a cut RE of one
   * - ``miss_over_same_tag_symbols_apart``
     - the largest number of uses of the tag between that write and the read
   * - ``miss_over_own_symbol``
     - a read that must miss finds RE k + 1,024 of its own symbol, written
       early
   * - ``symbols_on_one_tag``
     - the largest number of symbols that one tag carried
   * - ``<word>_and_<erasure>_same_cycle``, ``<a>_then_<b>_next_cycle``
     - an LLR word and an erasure (``rotation_erasure`` or
       ``search_erasure``) for one reorder-buffer bank on one cycle, or on
       neighbouring cycles in that order
   * - ``stale_<kind>``, ``stale_<kind>_after_cut``
     - a record that is never read, and one of them written after its RE
       was cut
   * - ``<kind>_over_stale_<kind>``, ``..._same_seq``
     - a read record whose entry's previous write is a record never read,
       and one with the same 16-bit seq
   * - ``<kind>_over_older_stale_<other>_same_seq``
     - a read record whose entry's last write of the other kind is a record
       never read with the same 16-bit seq, whatever came in between
   * - ``..._same_seq_wrapped``
     - the same, with the sequence number wrapped at 2^16 between the two
   * - ``seq_wraps``
     - how often the sequence number wrapped at 2^16 in the run
   * - ``on_deadline``, ``late_by_one_cycle``
     - a beat accepted on its ingest deadline R_k - X_ING, or one cycle
       after it
   * - ``duplicate_on_hit_read``, ``sequence_as_entry_frees``
     - a repeated beat accepted on the cycle of its RE's hit read, so still
       a duplicate, or one cycle later, so a sequence error
   * - ``late_at_write``, ``past_limit_at_write``
     - a beat that waited for its entry and is dropped at the write as
       late or as past-limit
   * - ``budget_from_pool``, ``budget_used_up``
     - a search dispatched with a budget above the allowance, and one whose
       node count equals its budget
   * - ``nodes_from_pool``, ``share_expired``
     - a search that visits more nodes than the allowance, and one that
       uses up a budget with no share although savings have left the budget
       window by sliding out since its last clear
   * - ``pool_clear_<kind>``, ``pool_clear_<kind>_full``,
       ``pool_clear_<kind>_in_flight``
     - a clear of the budget window by a change of A, N or carry-over
       (``config``) or after an abort (``abort``), one of a full window,
       and one with entries still waiting for their search's credit
   * - ``pool_credit_<outcome>``
     - a credit ``applied`` to its entry, applied ``on_leave`` of its entry,
       or dropped ``after_leave``, ``on_<kind>_clear`` or
       ``after_<kind>_clear``
   * - ``pool_saving_<outcome>``
     - the same for a credit above 0, from a search that left nodes unused
   * - ``compared_<case>``
     - a ``pool_`` case of the second window of ``compare_window``
   * - ``budget_differs_compared``, ``used_up_below_compared``
     - a search whose budget differs from the one the second window gives
       on its dispatch cycle, and one that uses up a budget below it
   * - ``first_after_abort_clear``, ``used_up_after_abort_clear``
     - the first search, and one of the first N_w REs, after an abort
       cleared a window whose S would have given a share, the second one
       using up a budget with no share
   * - ``counter_read_on_pulse``, ``counter_read_after_pulse``
     - a read of ``counter_reads`` with its setup phase on the cycle of a
       pulse of its counter, which it must not count yet, or on the cycle
       after it

With ``access_after_reset`` the case offers, on the first cycle with
``rst_n`` high again, a stale RE beat of the interrupted symbol, the first
register write of the next symbol's descriptor, a strobe and a ``ready``
level of 1 after a low level during the reset. The block is still in reset
on that cycle, so the model expects the beat to be taken three cycles later
and dropped as past-limit, the strobe to have no effect, and the register
write to complete once the block leaves reset. The runner checks that every
one of these records is on that cycle.

With ``enable_after_reset`` the first register access after the last
release of ``rst_n`` (cycle R) is a write of CTRL with ENABLE set. With
``"access": "setup"`` its setup phase is on R + 2, the first cycle out of
reset, and the port checker requires it to complete without a wait state.
With ``"held"`` it starts on R and is held through the release, and with
``"last_reset_cycle"`` it starts on R + 1 and has one wait state. With
``"fall"`` it starts on the last cycle before ``rst_n`` falls, so that its
access phase meets the fall, and the master holds it through the reset.
In every case ``pready`` comes on R + 3, and strobes are sampled from R + 4. The
model completes every access that starts before R + 2 on R + 3 and places
the next one after it. The case strobes the epoch's first symbol on R + 3,
where the strobe must have no effect, and again where its own rule places
it. A symbol strobed on R + 4 (``{"after_reset": 4}``) keeps the default
configuration, because no staged write can be armed before then, and it
is a descriptor miss, because the fetch unit claims no load before its
quiet time has passed. The runner checks that the write and the strobe on
R + 3 are on their cycles, that the case requires the write to complete on
R + 3 (a ``pready`` record), and that every strobe with an ``after_reset``
rule is on its cycle.

With ``push_descriptor_at_fall`` the write of DESC_PUSH starts on the last
cycle before the directed reset falls, and the master holds it through the
reset until ``pready`` on R + 3. It acts on the descriptor registers as the
reset left them, so the model queues a descriptor of slot 0, symbol 0 with no
layers, ports or groups from R + 4. After its quiet time the fetch unit
claims a bank for it and reads nothing. Software then pushes one descriptor
ahead of the epoch's first strobe instead of two, because the queue holds
two entries. The case reads DESC_PUSH on R + 4, after that push, and 64
cycles after the first strobe. The model gives each count from both fetch
bounds and refuses a read that they disagree on or that falls within four
cycles of a pop. The runner checks that the write is the only access from
its setup cycle to R + 3, that the case requires it to complete on R + 3,
that a descriptor register was written with a value other than its reset
value before the fall, and that the first access after the write reads
DESC_PUSH on R + 4 and expects one entry.

With ``read_after_power_on`` the first register access of the run is a
read of CFG_LAYOUT, with its setup phase placed by ``access`` as above from
the release of the power-on reset. No register can change before the edge
that ends R + 2, so the model expects the reset value of CFG_LAYOUT and
completion on R + 3. The runner checks that the read and its ``pready``
record are in the case.

The keys of a definition are checked at every level before anything else
(``dv/model/top_definition.py``). A key that neither the model nor the
runner reads, a missing key that one of them needs, an unknown counter name,
a strobe object with more than one rule and a word outside its set (``nr``,
``ahead``, ``reuse``, ``none``, ``paced``, ``fast``, the channel models and
sequences, the ``during`` cases and ``abandon``) are refused. The runner
then prints every error with its place, for example
``definition.symbols[0].samples: unknown key 'omitt'``, and fails the test
with exit status 2 before the model runs. The case writer refuses such a
definition in the same way. The names of ``model_counts`` are made by the
model at run time, so they are not checked against a list. A count below 1
is refused, and a name that the model never counts fails the intent check.
The names of ``model_counts_zero`` are checked against the short list of
cases that the model reports at 0 as well.

The self-test ``tb-definition-keys`` (``dv/tb/selftest_definition.py``)
requires that every definition in ``dv/tests/cases/top/``, ``model_smoke.json``,
the long-run definition of ``gen_long_runs.py`` and the accuracy definition
pass the check. In each of them it renames every key, at the first place of
each kind, and requires the check to name the renamed key at that place. It
then runs the runner and the case writer on the definitions of
``dv/tests/cases/definition/``, each with one misspelled inner key, and
requires exit status 2, the place of the key in the message and no case
written.

File formats
------------

Every file is plain text with one record per line. Fields are separated by
spaces. Cycles and small counts are decimal, and addresses, data and
``tuser`` are hexadecimal without a prefix or underscores and of any length
up to the field width. Lines that start with ``#`` and empty lines are
ignored. A file that a script writes says so in a comment on its first line.
A record that cannot be parsed stops the run with an error.

A case is a directory with three files: ``stimulus.txt``, ``memory.txt`` and
``expected.txt``.

Stimulus
~~~~~~~~

Records of one kind are in cycle order and keep their file order on equal
cycles.

.. list-table:: Stimulus records
   :header-rows: 1

   * - Record
     - Fields
     - Meaning
   * - ``rst``
     - cycle, level
     - ``rst_n`` has this level from the cycle on. The run starts with
       ``rst_n`` low.
   * - ``wr``
     - cycle, address, data, slverr
     - APB write with all byte strobes set. The setup phase is on the cycle,
       or on the cycle after the previous access phase ended if the bus is
       still busy. ``pslverr`` must equal slverr.
   * - ``rd``
     - cycle, address, expect, mask, slverr
     - APB read, timed like ``wr``. ``prdata & mask`` must equal
       ``expect & mask`` and ``pslverr`` must equal slverr.
   * - ``abandon``
     - cycle, count
     - from the cycle on, an access whose access phase meets a low
       ``rst_n`` is dropped without a check, and the run must drop exactly
       count accesses
   * - ``pready``
     - cycle, address
     - an APB access to the address must complete (``psel``, ``penable``
       and ``pready`` high) on exactly this cycle
   * - ``pop``
     - cycle, level
     - ``fetch_regs_desc_pop`` of the channel fetch unit must have this
       level on the cycle
   * - ``strobe``
     - cycle, slot, symbol
     - ``sym_strobe`` high for one cycle with ``sym_slot`` and
       ``sym_index``
   * - ``nr``
     - cycle, slot, symbol, count
     - a train of count strobes at NR spacing, the first on the cycle with
       the given slot and symbol
   * - ``re``
     - cycle, tuser, tdata
     - RE beat. ``tvalid`` rises on the cycle, or on the cycle after the
       previous beat was taken if that is later, and stays high until
       ``tready``.
   * - ``take``
     - cycle, tuser
     - the cycle on which the next beat, with this ``tuser``, must be taken.
       ``tready`` must be low on every earlier cycle the beat is offered.
       A case has one for every beat or none.
   * - ``ready``
     - cycle, level
     - ``m_axis_llr_tready`` level from the cycle on, when random
       backpressure is off. The level is 1 until the first record.
   * - ``end``
     - cycle
     - last cycle of the run. A word still expected then is an error.

An APB access that is under way when ``rst_n`` falls is held, and it
completes after the reset as the register section describes, unless an
``abandon`` record drops it.

Memory image
~~~~~~~~~~~~

.. list-table:: Memory records
   :header-rows: 1

   * - Record
     - Fields
     - Meaning
   * - ``m``
     - address, data
     - one 32-byte beat at a 32-byte aligned byte address, data bits 255:0
   * - ``err``
     - first, last, rresp
     - every beat whose address lies in [first, last] answers with this
       ``rresp`` (2 or 3) and the data of the beat
   * - ``lat``
     - minimum, maximum
     - read latency range in cycles from the address handshake to the first
       beat becoming eligible (default 1 and 256)
   * - ``gap``
     - percent
     - share of cycles on which a ready beat is held back (default 10)
   * - ``hold``
     - first, last
     - ``arready`` is low on every cycle from first to last
   * - ``cut``
     - cycle
     - ``rst_n`` of the block falls on the cycle. The ``ar`` records after
       it are the reads expected after the reset.
   * - ``ar``
     - address, arlen
     - the next address handshake expected, in order. With any ``ar``
       record every handshake is compared, and the run fails on a
       difference, an extra handshake or one never made.

A beat that the image does not list reads as a fixed pattern derived from
its address, so a read outside the loaded data is never silently zero.

The handshakes before a ``cut`` must be the first of the ``ar`` records
before it, and the rest of those records are dropped, because the reset
stops the fetch. When a ``hold`` covers the cycle before the fall, the
memory also requires a read address to wait on that cycle and to equal the
next expected read, ``arvalid`` low on the cycle of the fall, at least one
burst outstanding then, no later handshake of the withdrawn address, and
every burst returned by the end of the run.

Expected output
~~~~~~~~~~~~~~~

.. list-table:: Expected records
   :header-rows: 1

   * - Record
     - Fields
     - Meaning
   * - ``llr``
     - cycle, tuser, tlast, tkeep, tdata
     - one output word in output order and the cycle on which it must first
       be valid with ``tready`` high throughout
   * - ``lost``
     - cycle, tuser, tlast, tkeep, tdata
     - a word that becomes valid on the cycle, as ``llr``, and is taken away
       by a reset before the sink takes it

How to run
----------

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make unit-bfm``
     - the self-test of the bus-functional models
   * - ``python3 dv/tb/run_top.py <test>``
     - one top-level test
   * - ``python3 dv/tb/run_top.py <test> --definition <file>``
     - a top-level test whose definition a generator wrote
   * - ``python3 dv/tb/run_accuracy.py``
     - the accuracy figures
   * - ``python3 dv/tb/selftest_accuracy.py``
     - the self-test of the accuracy verdict
   * - ``make test``
     - every registered test
   * - ``make coverage``
     - every registered test with coverage, and the coverage figures
   * - ``make formal``
     - the bounded, cover and unbounded proofs of the dispatcher and the
       egress
   * - ``make mutants``
     - every row of the mutant table against its test
   * - ``make gate``
     - the synthesized unit netlists: reset from unknown state in Icarus,
       and ``top_one_pe`` with the netlists in place of the RTL
       (``GATE_TEST`` names another one-PE top test)

``run_top.py`` calls ``dv/model/top_case.py <definition> <directory>`` to
write the case into ``build/top/<test>/case/``, checks its format and its
agreement with the definition's intent, builds ``tb_asd_top`` for the test's ``NUM_PE`` under
``build/top/``, and runs it with the seeds of the definition. A test passes
only when the simulation exits with status 0, prints no error and ends with
``TEST PASSED`` and a nonzero check count. ``--case <directory>`` replays a
saved case, and ``--top-files <list>`` runs the test on another file list of
the design, for example a synthesized netlist. The words taken by the sink
are logged to ``build/top/<test>/llr_log.txt`` in the format of the expected
file.

``run_accuracy.py`` calls ``dv/model/accuracy.py --out <file>``, which writes
a JSON object with the keys ``hard_16qam_gap_db``, ``hard_256qam_gap_db``
and ``llr_within_2lsb``. Further options of ``run_accuracy.py`` go to the model
script as they are, for example ``--window <N>`` for the budget window of
every symbol, ``--jobs <n>`` for the number of worker processes and
``--vectors-16qam <n>`` for a shorter run.
