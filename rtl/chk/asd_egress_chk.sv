// Bound checker for asd_egress: bank ports, slot spacing and the output stream.
module asd_egress_chk
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tim_egr_slot_valid,
    // Only the sequence numbers of the slot and the writes are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input re_slot_t tim_egr_slot,
    input logic llr_egr_word_valid,
    input llr_word_t llr_egr_word,
    input logic rot_egr_erase_valid,
    input erasure_t rot_egr_erase,
    input logic disp_egr_erase_valid,
    input erasure_t disp_egr_erase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] bank_read,
    input logic [1:0] bank_write,
    input logic push_valid,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic [AXI_DATA_W-1:0] m_axis_llr_tdata,
    input logic [AXI_DATA_W/8-1:0] m_axis_llr_tkeep,
    input logic [1+SYMIDX_W+K_W-1:0] m_axis_llr_tuser,
    input logic m_axis_llr_tlast,
    input logic egr_tim_fatal
);

  localparam int ROB_INDEX_W = $clog2(ROB_DEPTH);

  logic [ROB_INDEX_W-1:0] word_index;
  logic [ROB_INDEX_W-1:0] rot_index;
  logic [ROB_INDEX_W-1:0] disp_index;

  assign word_index = llr_egr_word.seq[ROB_INDEX_W-1:0];
  assign rot_index  = rot_egr_erase.seq[ROB_INDEX_W-1:0];
  assign disp_index = disp_egr_erase.seq[ROB_INDEX_W-1:0];

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // SLOTS AND READS
  a_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tim_egr_slot_valid |=> !tim_egr_slot_valid);

  a_read_takes_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> bank_read[tim_egr_slot.seq[0]]);

  a_read_reaches_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> ##(EGRESS_LEAD - 1) push_valid);

  a_fatal_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) egr_tim_fatal |-> $past(tim_egr_slot_valid));

  // WRITES
  a_word_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid && !llr_egr_word.erasure |-> bank_write[llr_egr_word.seq[0]]);

  a_word_rot_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid && rot_egr_erase_valid |-> word_index != rot_index);

  a_word_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid && disp_egr_erase_valid |-> word_index != disp_index);

  a_rot_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_egr_erase_valid && disp_egr_erase_valid |-> rot_index != disp_index);

  // OUTPUT STREAM
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid &&
        $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));

  a_erasure_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && m_axis_llr_tuser[SYMIDX_W+K_W] |-> m_axis_llr_tdata == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
