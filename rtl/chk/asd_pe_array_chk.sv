// Bound checker for asd_pe_array: start rules and the collector handshake.
module asd_pe_array_chk
  import asd_pkg::*;
#(
    parameter  int NUM_PE  = 24,
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W   = $clog2(NUM_CTX)
) (
    input logic clk,
    input logic rst_n,
    // The checker reads only the fields that it checks.
    /* verilator lint_off UNUSEDSIGNAL */
    input cycle_t tim_now,
    input logic disp_pe_start_valid,
    input logic [CTX_W-1:0] disp_pe_ctx,
    input pe_start_t disp_pe_start,
    input logic [NUM_CTX-1:0] pe_disp_ctx_free,
    input logic [NUM_PE-1:0] pe_candidate,  // PE result register valid and not dropped
    input logic [NUM_PE-1:0] pe_take,
    input logic pe_llr_result_valid,
    input logic pe_llr_result_ready,
    input result_t pe_llr_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic held_q;
  result_t held_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= pe_llr_result_valid && !pe_llr_result_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_result_q <= pe_llr_result;
  end

  // ROUND-ROBIN BOUND
  // Cycles on which the collector was free to pick and passed a waiting PE
  logic [$clog2(NUM_PE+1)-1:0] passed_q[NUM_PE];
  logic collector_free;

  assign collector_free = !pe_llr_result_valid || pe_llr_result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PE; p++) begin
        passed_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (!pe_candidate[p] || pe_take[p]) begin
          passed_q[p] <= '0;
        end else if (collector_free) begin
          passed_q[p] <= passed_q[p] + 1'b1;
        end
      end
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous
  // use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // START RULES
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> pe_disp_ctx_free[disp_pe_ctx]);

  a_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> disp_pe_ctx[1:0] == tim_now[1:0]);

  a_start_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> disp_pe_start.budget >= 1 && disp_pe_start.budget <= 256);

  a_start_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> disp_pe_start.job.layers >= 1 &&
      int'(disp_pe_start.job.layers) <= MAX_LAYERS);

  a_start_kbest :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid && disp_pe_start.search_mode == SEARCH_KBEST |->
      disp_pe_start.kbest_k >= 1 && int'(disp_pe_start.kbest_k) <= KBEST_MAX);

  // COLLECTOR
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pe_take));

  a_take_full :
  assert property (@(posedge clk) disable iff (!rst_n) (pe_take & ~pe_candidate) == '0);

  a_collect_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_candidate != '0 && (!pe_llr_result_valid || pe_llr_result_ready) |-> pe_take != '0);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> pe_llr_result_valid && pe_llr_result == held_result_q);

  for (genvar p = 0; p < NUM_PE; p++) begin : g_fair
    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) int'(passed_q[p]) < NUM_PE);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
