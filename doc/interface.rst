Arverne-SD interface specification
==================================

Arverne-SD is a soft-output MIMO sphere detector. It takes one to four
spatial layers over two to eight receive ports, QPSK to 256-QAM per layer,
and writes one word of max-log LLRs per resource element (RE). Every output
word is written on a cycle that is fixed when the symbol strobe arrives. The
search between rotation and output is the only part with a variable length,
and its node budget is cut so that it always ends before the RE's output
slot.

This document is what is seen at the ports and registers. The reference
model and the top-level tests are written from it and from the sections it
includes. The algorithmic source is the dissertation "Energy-Efficient VLSI
Signal Processing for Multi-Band MIMO Systems" (chapter 4 for slicing,
enumeration, Gray-domain products and data interleaving, section 4.2.5 for
the R storage, section 6.2.2 for the max-log LLR and the three-multiplier
complex product).

Clock, reset and build parameters
---------------------------------

The block has one clock, ``clk`` (333 MHz), and one active-low asynchronous
reset, ``rst_n``. The release of ``rst_n`` is synchronized inside the block
with a two-flop synchronizer, so the logic leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. APB runs on ``clk``. While ``rst_n``
is low, and until the synchronized reset is released, no port accepts a
transfer: ``s_axis_re_tready`` and ``s_apb_pready`` are low,
``m_axi_ch_arvalid`` and ``m_axis_llr_tvalid`` are low. RAM contents are
never reset, and every RAM entry that can be read has a valid bit or a
generation tag held in reset flops.

Every output port goes low as soon as ``rst_n`` falls, through a gate on the
``rst_n`` pin itself, and the same gate holds it low until the synchronized
reset is released on a clock edge. The exceptions are the tied fields of
the read address, and the LLR payload (``tdata``, ``tkeep``, ``tuser`` and
``tlast``), which is not reset and is read only with ``tvalid``. The flops
behind the ports clear when the synchronized reset reaches them, and some
state inside the units is cleared on the rising edges of ``clk`` while the
reset is low. Every unit output behind a gate is 0 while its unit is in
reset, so the ports change only on clock edges after the release.
``rst_n`` must be free of glitches, for example driven from a flop, because
a pulse too short for the synchronizer still passes the gates. When the
block is reset alone while
the memory, the APB master, the RE source and the LLR sink keep running,
``rst_n`` must fall within 0.9 ns after a rising edge of ``clk``, the input
delay of the other inputs. An asynchronous assertion is allowed only together
with the resets of every interface attached to the block (at power-on, for
example), and the release can come at any time. ``rst_n`` must stay low across
at least one rising edge of ``clk``. For a release that is not synchronous to
``clk``, the cycle r from which the sections below count (``rst_n`` high from
cycle r) starts with the first edge at which the synchronizer takes ``rst_n``
as high, which can be one edge after the one that follows the rise.

The layout of the gates alone (``make pnr-unit UNIT=asd_port_gate``) times
the fall of ``rst_n`` through them to the ports at both corners. Its
maximum input delay of ``rst_n`` is raised by 0.30 ns for the net from the
block's pin to the gates, and 0.10 ns of each unit's output budget is given
to the gates. The synchronizer and the reset nets from it to the units are
off the assertion path. The gates take the synchronized reset from a copy of
the synchronizer's last stage that drives nothing else, so the release
reaches the ports without the load of the unit reset nets. The synchronizer
is laid out alone (``make pnr-unit UNIT=asd_rst_sync``). The layout of each unit still times its own clears
from its ``rst_n`` pin to its ports. The nets between the pins, the gates
and the units are built in no layout, because the block is not laid out
whole.

A reset of the block alone can withdraw ``m_axi_ch_arvalid`` and
``m_axis_llr_tvalid`` before their handshakes. The memory port and the LLR
sink must take a cycle with the valid low as no transfer, whatever was
offered before it. The words of a symbol cut by the reset end without
``tlast``, and the first word after the reset starts a new symbol, as its
``tuser`` shows.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_PE``
     - 24
     - search PEs, four contexts each
   * - ``MAX_LAYERS``
     - 4
     - layers per RE
   * - ``MAX_PORTS``
     - 8
     - receive ports per RE
   * - ``MAX_GROUPS``
     - 819
     - channel groups per load
   * - ``KBEST_MAX``
     - 8
     - survivors per level in K-best mode

Ports
-----

.. list-table:: Ports of ``asd_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asserted as given under Clock, reset and build
       parameters
   * - ``s_apb_paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 select
   * - ``s_apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB4 write
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``s_apb_pready``
     - out
     - 1
     - APB4 ready
   * - ``s_apb_prdata``
     - out
     - 32
     - APB4 read data
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB4 error
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high
   * - ``sym_strobe``
     - in
     - 1
     - symbol strobe, one cycle
   * - ``sym_slot``
     - in
     - 8
     - slot number of the strobed symbol
   * - ``sym_index``
     - in
     - 4
     - symbol index within the slot, 0 to 13
   * - ``s_axis_re_tvalid``
     - in
     - 1
     - RE stream valid
   * - ``s_axis_re_tready``
     - out
     - 1
     - RE stream ready
   * - ``s_axis_re_tdata``
     - in
     - 256
     - eight ports of 16-bit I and Q
   * - ``s_axis_re_tuser``
     - in
     - 16
     - symbol index (15:12) and subcarrier index (11:0)
   * - ``m_axi_ch_arvalid``
     - out
     - 1
     - channel read address valid
   * - ``m_axi_ch_arready``
     - in
     - 1
     - channel read address ready
   * - ``m_axi_ch_araddr``
     - out
     - 32
     - byte address
   * - ``m_axi_ch_arlen``
     - out
     - 8
     - burst length less one
   * - ``m_axi_ch_arsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_ch_arburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_ch_arid``
     - out
     - 3
     - read ID
   * - ``m_axi_ch_arcache``
     - out
     - 4
     - always 0011
   * - ``m_axi_ch_arprot``
     - out
     - 3
     - always 000
   * - ``m_axi_ch_rvalid``
     - in
     - 1
     - read data valid
   * - ``m_axi_ch_rready``
     - out
     - 1
     - read data ready
   * - ``m_axi_ch_rdata``
     - in
     - 256
     - read data
   * - ``m_axi_ch_rresp``
     - in
     - 2
     - read response
   * - ``m_axi_ch_rlast``
     - in
     - 1
     - last beat of a burst
   * - ``m_axi_ch_rid``
     - in
     - 3
     - read ID
   * - ``m_axis_llr_tvalid``
     - out
     - 1
     - LLR word valid
   * - ``m_axis_llr_tready``
     - in
     - 1
     - LLR word ready
   * - ``m_axis_llr_tdata``
     - out
     - 256
     - 32 LLRs of 8 bits
   * - ``m_axis_llr_tkeep``
     - out
     - 32
     - used bytes
   * - ``m_axis_llr_tuser``
     - out
     - 17
     - erasure (16), symbol index (15:12), subcarrier index (11:0)
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - last RE of the symbol

A beat of ``s_axis_re_tdata`` carries port p in bits ``32p+31:32p``, with I
in the lower and Q in the upper 16 bits, both signed Q2.13. Ports at or above
the symbol's port count are ignored. A beat is accepted on a cycle with
``tvalid`` and ``tready`` both high.

Timeline
--------

Let T be the cycle on which ``sym_strobe`` is sampled high and accepted, L
and P the latency and pacing of the symbol's configuration, and F the static
input lead. For RE k of the symbol:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - rotation slot
     - R_k = T + F + floor(k * P)
   * - latest ingest acceptance
     - R_k - X_ING
   * - search must have ended
     - D_k = O_k - E_TAIL
   * - output word valid
     - O_k = T + L + floor(k * P)

P is unsigned 16.16, so floor(k * P) is ``(k * P) >> 16``. X_ING is 8 and
E_TAIL is 144. With an empty output FIFO and ``m_axis_llr_tready`` high,
``m_axis_llr_tvalid`` rises on exactly O_k for every RE, including erasures.
The default P is 3.625 (``0x0003_A000``). Its output span,
floor(3275 * 3.625) = 11,871 cycles, fits the short NR symbols at 333 MHz
(13 symbols of a half-millisecond last 11,880 or 11,881 cycles and one lasts
12,054), and it still averages 91.7 M RE/s over a slot.

The rules checked at a strobe, the symbol table and the consumers of each
slot are given in the timing section below.

.. include:: spec/timing.rst

.. include:: spec/registers.rst

.. include:: spec/ingest.rst

.. include:: spec/channel.rst

.. include:: spec/qr.rst

.. include:: spec/search.rst

.. include:: spec/results.rst
