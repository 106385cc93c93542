// Bound checker for asd_dispatch: queue bound, one dispatch per free context, pool arithmetic.
module asd_dispatch_chk
  import asd_pkg::*;
#(
    parameter int NUM_PE = NUM_PE_MAX,
    parameter int QUEUE_DEPTH = READY_QUEUE_DEPTH,
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W = $clog2(NUM_CTX),
    localparam int POOL_W = BUDGET_W + 8
) (
    input logic clk,
    input logic rst_n,
    input cycle_t tim_now,
    input logic tim_abort,
    input logic rot_disp_job_valid,
    input re_seq_t rot_disp_job_seq,
    input logic [NUM_CTX-1:0] pe_disp_ctx_free,
    input logic disp_pe_start_valid,
    input logic [CTX_W-1:0] disp_pe_ctx,
    input logic [BUDGET_W-1:0] disp_pe_start_budget,
    input cycle_t disp_pe_start_deadline,
    input logic disp_egr_erase_valid,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic head_valid_q,
    input re_seq_t head_seq,
    input cycle_t head_deadline,
    input logic [2:0] head_layers,
    input logic head_kbest_mode,
    input logic [3:0] head_kbest_q,
    input logic [BUDGET_W-1:0] head_limit_q,
    input logic head_dispatch,
    input logic head_erase,
    input logic head_drop,
    input logic head_leave,
    input logic [BUDGET_W-1:0] budget,
    input logic [BUDGET_W-1:0] head_allowance_q,
    input logic [BUDGET_W-1:0] credit_amount,
    input logic [POOL_W-1:0] pool_q,
    input logic [POOL_W-1:0] pool_cap_next,
    input logic [POOL_W-1:0] pool_next
);

  typedef logic signed [POOL_W+2:0] wide_t;

  wide_t plain_sum;
  logic [2:0] head_path;
  logic [6:0] head_need;
  logic signed [TIME_W-1:0] head_slack;

  // Need and slack of the head for the turn on the next cycle
  assign head_path  = (head_layers > 3'd2) ? head_layers - 3'd1 : 3'd1;
  assign head_need  = head_kbest_mode ? 7'(head_kbest_q * head_path) : 7'(head_path);
  assign head_slack = head_deadline - tim_now - cycle_t'(SEARCH_FIXED_LAT + 1);

  logic [NUM_CTX-1:0] free_before_q;

  always_ff @(posedge clk) begin
    free_before_q <= pe_disp_ctx_free;
  end

  logic [POOL_W-1:0] plain_next;

  // The pool after a dispatch, from the plain formula rather than the rearranged one
  always_comb begin
    plain_sum = wide_t'(pool_q) + wide_t'(credit_amount) + wide_t'(head_allowance_q) -
        wide_t'(budget);
    if (plain_sum < 0) plain_next = '0;
    else if (plain_sum > wide_t'(pool_cap_next)) plain_next = pool_cap_next;
    else plain_next = POOL_W'(plain_sum);
  end

  // ARRIVAL ORDER
  // Jobs not yet gone from the head, oldest first, with the cycle each one arrived
  re_seq_t arrival_seq[$];
  cycle_t arrival_time[$];
  logic front_valid;
  re_seq_t front_seq;
  cycle_t front_time;

  always_comb begin
    front_valid = arrival_seq.size() != 0;
    front_seq   = front_valid ? arrival_seq[0] : '0;
    front_time  = front_valid ? arrival_time[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_seq.delete();
      arrival_time.delete();
    end else if (tim_abort) begin
      arrival_seq.delete();
      arrival_time.delete();
    end else begin
      if (head_leave && front_valid) begin
        arrival_seq.pop_front();
        arrival_time.pop_front();
      end
      if (rot_disp_job_valid) begin
        arrival_seq.push_back(rot_disp_job_seq);
        arrival_time.push_back(tim_now);
      end
    end
  end

  // CONTEXTS OF THE NEXT TURN
  logic [1:0] turn_phase;
  logic turn_free;

  assign turn_phase = tim_now[1:0] + 2'd1;

  always_comb begin
    turn_free = 1'b0;
    for (int pe = 0; pe < NUM_PE; pe++) begin
      turn_free |= pe_disp_ctx_free[pe*CTX_PER_PE+int'(turn_phase)];
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // READY QUEUE
  a_queue_not_full_at_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_disp_job_valid |-> 32'(queue_count) + 32'(head_valid_q) < QUEUE_DEPTH);

  // DISPATCH
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(disp_pe_start_valid && disp_egr_erase_valid));

  a_phase_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_pe_start_valid |-> disp_pe_ctx[1:0] == tim_now[1:0]);

  a_context_was_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_pe_start_valid |-> free_before_q[disp_pe_ctx]);

  a_start_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) disp_pe_start_valid |-> $signed(
      disp_pe_start_deadline - tim_now - cycle_t'(SEARCH_FIXED_LAT) -
        (cycle_t'(disp_pe_start_budget) << 2)
  ) >= 0);

  a_budget_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_pe_start_valid |-> disp_pe_start_budget != '0);

  a_leave_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_leave && !tim_abort |-> front_valid && head_seq == front_seq);

  a_oldest_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    front_valid && front_time != tim_now |-> head_valid_q && head_seq == front_seq);

  a_free_context_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    front_valid && front_time != tim_now && !head_drop && turn_free &&
        head_slack >= $signed(
      32'(head_need) << 2
  ) |-> head_dispatch);

  a_nothing_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_abort |=> !disp_pe_start_valid && !disp_egr_erase_valid);

  // POOL
  a_pool_formula :
  assert property (@(posedge clk) disable iff (!rst_n) head_dispatch |-> pool_next == plain_next);

  a_erase_only_late :
  assert property (@(posedge clk) disable iff (!rst_n) head_erase |-> head_slack < $signed(
      32'(head_need) << 2
  ));

  a_late_head_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !head_drop && head_slack < $signed(
      32'(head_need) << 2
  ) |-> head_erase);

  a_budget_covers_need :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_dispatch |-> budget >= BUDGET_W'(head_need) && budget <= head_limit_q);

  a_pool_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) pool_next <= pool_cap_next);

  a_erase_not_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_dispatch && head_erase));

  /* verilator lint_on SYNCASYNCNET */

endmodule
