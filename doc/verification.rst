Verification
============

The block is verified at its ports against the transaction-level reference
model in ``dv/model/``. The model reads a test definition, writes a stimulus
file, a memory image and an expected output file, and the top-level
testbench replays the stimulus on ``asd_top`` and compares every LLR word,
its ``tuser`` and the cycle on which it becomes valid. Expected values come
from the model only. The testbench never computes an LLR itself.

Testbench
---------

The testbench ``tb_asd_top`` (``dv/tb/``) is module-based SystemVerilog
built with Verilator. It holds one bus-functional model per interface and a
checker bound to the ports of ``asd_top``.

.. list-table:: Bus-functional models
   :header-rows: 1

   * - Module
     - Interface
     - Behaviour
   * - ``asd_tb_re_source``
     - ``s_axis_re``
     - drives each RE beat from its stimulus cycle on and holds it until
       ``tready``
   * - ``asd_tb_axi_mem``
     - ``m_axi_ch``
     - read-only AXI4 memory loaded from the memory image, random latency of
       1 to 256 cycles from a fixed seed, up to eight bursts outstanding,
       error responses per address range, own reset
   * - ``asd_tb_apb_master``
     - ``s_apb``
     - write, read and read-check tasks, and the register accesses of the
       stimulus file on their cycles
   * - ``asd_tb_strobe``
     - ``sym_strobe``, ``sym_slot``, ``sym_index``
     - single strobes and strobe trains at NR symbol spacing
   * - ``asd_tb_llr_sink``
     - ``m_axis_llr``
     - records every word with its cycle and compares it with the expected
       file, optional random backpressure from a fixed seed
   * - ``asd_tb_top_chk``
     - all ports
     - handshake rules, reset behaviour and the output invariant as
       concurrent assertions

The memory model keeps its pending responses across a reset of the block,
because the interconnect in a real system does the same. Its own reset is
driven only at the start of a run.

Cycle numbering
~~~~~~~~~~~~~~~

Cycle n is the clock period that ends with rising edge n of ``clk``, counted
from 0 at the first rising edge of the run. A signal is "on cycle n" when it
has that value at edge n. The testbench applies the inputs of cycle n at the
falling edge before edge n. The symbol strobe accepted at edge T therefore
gives T in the timeline of the interface specification, and ``tvalid`` of RE
k must be high at edge O_k for the first time.

NR strobe spacing
~~~~~~~~~~~~~~~~~

A slot at 30 kHz lasts 166,500 cycles at 333 MHz. Symbol 0 of each slot is
the long symbol (12,054 cycles), and symbols 1 to 13 share the remaining
154,446 cycles. Strobe l of a slot (l from 0 to 13) falls on

.. code-block:: text

   start(0) = 0
   start(l) = 12054 + floor((l - 1) * 380175 / 32)      l = 1 .. 13

cycles after the slot's first strobe, and the next slot starts at 166,500.
Symbol durations in a slot are therefore 12,054, then 11,880 or 11,881.
A train may start at any symbol index and crosses slot boundaries with the
slot number incremented modulo 256.

Output timing under backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``m_axis_llr_tready`` high on every cycle, word i must first be valid
on its expected cycle E_i, which is O_k. When the sink holds ``tready`` low,
the word can only move once the previous word has left, and we check that
word i first becomes valid on max(E_i, A_(i-1) + 1), where A_(i-1) is the
cycle on which word i-1 was taken. Backpressure runs keep the stall rate low
enough that the 64-entry egress FIFO never fills.

File formats
------------

Every file is plain text with one record per line. Fields are separated by
spaces. Cycles and small counts are decimal, and addresses, data and
``tuser`` are hexadecimal without a prefix or underscores and of any length
up to the field width. Lines that start with ``#`` and empty lines are
ignored. A file that a script writes says so in a comment on its first line.
A record that cannot be parsed stops the run with an error.

A test case is a directory with three files: ``stimulus.txt``,
``memory.txt`` and ``expected.txt``.

Stimulus
~~~~~~~~

Records are in cycle order. Records of one kind with equal cycles keep their
file order.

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
   * - ``ready``
     - cycle, level
     - ``m_axis_llr_tready`` level from the cycle on, when random
       backpressure is off. The level is 1 until the first record.
   * - ``end``
     - cycle
     - last cycle of the run. Words still expected or arriving after it are
       errors.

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
       data beat (default 1 and 256)

A beat that the image does not list reads as a fixed pattern derived from its
address, so a read outside the loaded data is never silently zero.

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

Test definitions
----------------

A top-level test is defined by ``dv/tests/top/<test>.json``. The model's case
writer turns it into a test case, and the testbench only reads the files
above. The definition holds the build (``num_pe``), the seeds, the sink
backpressure, and a list of symbols with their configuration, channel and
sample timing, plus the directed events of the test.

How to run
----------

A top-level test runs from the repository root with

.. code-block:: text

   python3 dv/tb/run_top.py <test>

which calls the model's case writer, builds ``tb_asd_top`` for the test's
``NUM_PE`` under ``build/top/``, and runs it. The test passes only when the
simulation prints ``TEST PASSED`` with a nonzero check count and exits with
status 0. The self-test of the bus-functional models runs as ``make
unit-bfm``.
