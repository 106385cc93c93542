// Bound checker for asd_regs: APB response timing, queue limits, commit and interrupt rules.
module asd_regs_chk
  import asd_pkg::*;
#(
    parameter int NUM_CFG_WORDS = 8,
    parameter int NUM_IRQ = 13
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_apb_psel,
    input logic                           s_apb_penable,
    input logic                           s_apb_pready,
    input logic                           s_apb_pslverr,
    input logic                           irq,
    input logic [      NUM_IRQ-1:0]       irq_raw_q,
    input logic [      NUM_IRQ-1:0]       irq_enable_q,
    input logic [              1:0]       desc_count_q,
    input logic                           fetch_regs_desc_pop,
    input logic                           regs_fetch_desc_valid,
    input logic                           commit,
    input logic                           staged_write,
    input logic                           write_arm,
    input logic                           s_apb_pstrb0,
    input logic                           s_apb_pwdata0,
    input logic                           arm_q,
    input logic [NUM_CFG_WORDS-1:0][31:0] staged_q,
    input logic [NUM_CFG_WORDS-1:0][31:0] active_q,
    input logic                           regs_tim_abort
);

  // SHADOW OF THE ACTIVE SET
  logic [NUM_CFG_WORDS-1:0][31:0] expected_active_q;
  logic arm_set;

  assign arm_set = write_arm && s_apb_pstrb0 && s_apb_pwdata0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_active_q <= '0;
    end else begin
      expected_active_q <= commit ? staged_q : active_q;
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // APB RESPONSE
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |=> !s_apb_pready);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_psel && !s_apb_penable |=> s_apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  // DESCRIPTOR QUEUE
  a_desc_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count_q <= 2'd2);

  a_pop_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_regs_desc_pop |-> regs_fetch_desc_valid);

  // COMMIT AND ARM
  a_active_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> active_q == expected_active_q);

  a_commit_clears_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit || staged_write) && !arm_set |=> !arm_q);

  a_arm_write_sets :
  assert property (@(posedge clk) disable iff (!rst_n) arm_set |=> arm_q);

  // INTERRUPT AND ABORT
  a_irq_is_enabled_raw :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_raw_q & irq_enable_q));

  a_abort_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tim_abort |=> !regs_tim_abort);

  /* verilator lint_on SYNCASYNCNET */

endmodule
