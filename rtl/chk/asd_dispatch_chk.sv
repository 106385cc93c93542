// Bound checker for asd_dispatch: queue bound, one dispatch per free context, window pool.
module asd_dispatch_chk
  import asd_pkg::*;
#(
    parameter int NUM_PE = NUM_PE_MAX,
    parameter int QUEUE_DEPTH = READY_QUEUE_DEPTH,
    parameter int BUDGET_ENTRIES = ROB_DEPTH,
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W = $clog2(NUM_CTX),
    localparam int POOL_W = BUDGET_W + 9,
    localparam int BALANCE_W = BUDGET_W + 1
) (
    input logic clk,
    input logic rst_n,
    input cycle_t tim_now,
    input logic tim_abort,
    input logic tim_flush_valid,
    input sym_tag_t tim_flush_tag,
    input re_index_t tim_flush_k,
    // Only the sequence bases are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input logic [BUDGET_W-1:0] head_floor_q,
    input logic [7:0] head_window_q,
    input logic [3:0] head_shift_q,
    input logic head_carry_q,
    input logic pe_llr_result_valid,
    input re_seq_t pe_llr_result_seq,
    input logic [BUDGET_W-1:0] pe_llr_result_nodes,
    input logic window_clear,
    input logic [7:0] occupancy,
    input logic [7:0] window_size_q,
    input logic signed [BALANCE_W-1:0] join_balance,
    input logic signed [POOL_W-1:0] pool_q,
    input logic signed [POOL_W-1:0] pool_next,
    input logic signed [POOL_W+1:0] pool_base,
    input logic window_empty
);

  typedef logic signed [POOL_W+2:0] wide_t;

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

  // WINDOW SHADOW
  // The window is kept again as a list of entries by departure number and stepped through the
  // clear, credit, budget, join and leave of each turn. What a turn saw is registered on both
  // sides and compared on the next cycle.
  int shadow_depart[$];
  int shadow_balance[$];
  int shadow_allowance;
  int shadow_size;
  int shadow_carry;
  int departures;
  int table_budget[BUDGET_ENTRIES];
  int table_depart[BUDGET_ENTRIES];
  logic result_valid_q;
  logic credit_valid_q;
  int result_credit_q;
  int result_depart_q;
  int credit_amount_q;
  int credit_depart_q;

  logic checked_q;
  int seen_sum_q;  // pool of the turn, from the shadow
  int seen_pool_q;  // and from the design
  int seen_cap_q;
  logic dispatch_q;
  int budget_expected_q;
  int budget_q;
  int held_q;  // after the join and leave
  int held_cap_q;
  int size_q;

  function automatic int window_sum();
    int sum = 0;
    foreach (shadow_balance[index]) sum += shadow_balance[index];
    return sum;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_depart.delete();
      shadow_balance.delete();
      shadow_allowance <= 0;
      shadow_size <= 0;
      shadow_carry <= 0;
      departures <= 0;
      result_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
      checked_q <= 1'b0;
    end else begin
      automatic logic leaves = head_dispatch || head_erase;
      automatic logic joins = leaves && !tim_abort;
      automatic int   sum;
      automatic int   share;
      automatic int   want;
      automatic int   balance;
      /* verilator lint_off UNUSEDSIGNAL */
      automatic int   index;
      /* verilator lint_on UNUSEDSIGNAL */

      // Clear
      if (tim_abort || (leaves && (int'(head_allowance_q) != shadow_allowance ||
                                   int'(head_window_q) != shadow_size ||
                                   int'(head_carry_q) != shadow_carry))) begin
        shadow_depart.delete();
        shadow_balance.delete();
      end

      // Credit of a result taken two cycles ago
      if (credit_valid_q) begin
        foreach (shadow_depart[entry]) begin
          if (shadow_depart[entry] == credit_depart_q) begin
            /* verilator lint_off BLKSEQ */
            shadow_balance[entry] = shadow_balance[entry] + credit_amount_q;
            /* verilator lint_on BLKSEQ */
          end
        end
      end

      // Budget
      sum   = window_sum();
      share = (head_carry_q && sum > 0) ? (sum >> head_shift_q) : 0;
      want  = int'(head_allowance_q) + share;
      want  = (want > int'(head_floor_q)) ? want : int'(head_floor_q);
      checked_q <= 1'b1;
      seen_sum_q <= sum;
      seen_pool_q <= window_clear ? 0 : int'(pool_q);
      seen_cap_q <= shadow_depart.size() == 0 ? 0 : shadow_allowance * shadow_size;
      dispatch_q <= head_dispatch;
      budget_expected_q <= (want > int'(head_limit_q)) ? int'(head_limit_q) : want;
      budget_q <= int'(budget);

      // Join and leave
      if (joins) begin
        balance = head_dispatch ? int'(head_allowance_q) - int'(budget) : int'(head_allowance_q);
        if (head_dispatch) begin
          index = int'(head_seq) % BUDGET_ENTRIES;
          table_budget[index] <= int'(budget);
          table_depart[index] <= departures;
        end
        shadow_depart.push_back(departures);
        shadow_balance.push_back(balance);
        departures <= departures + 1;
        shadow_allowance <= int'(head_allowance_q);
        shadow_size <= int'(head_window_q);
        shadow_carry <= int'(head_carry_q);
        if (shadow_depart.size() > int'(head_window_q)) begin
          void'(shadow_depart.pop_front());
          void'(shadow_balance.pop_front());
        end
      end
      held_q <= window_sum();
      held_cap_q <= joins ? int'(head_allowance_q) * int'(head_window_q) :
          shadow_allowance * shadow_size;
      size_q <= shadow_depart.size();

      // Credit pipeline, from the results as they are taken
      index = int'(pe_llr_result_seq) % BUDGET_ENTRIES;
      result_valid_q  <= pe_llr_result_valid;
      result_credit_q <= table_budget[index] - int'(pe_llr_result_nodes);
      result_depart_q <= table_depart[index];
      credit_valid_q  <= result_valid_q;
      credit_amount_q <= result_credit_q;
      credit_depart_q <= result_depart_q;
    end
  end

  // The pool after a dispatch, from the plain formula rather than the rearranged one
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t plain_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [POOL_W-1:0] plain_next;

  always_comb begin
    plain_sum  = wide_t'(pool_base) + wide_t'(head_allowance_q) - wide_t'(budget);
    plain_next = window_empty ? '0 : POOL_W'(plain_sum);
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

  // A flush on cycle f covers the jobs presented on or before f and is applied on f + 4, after
  // that cycle's departure, to every job in range but the one in the head on the next cycle.
  // A job presented or an abort from f + 1 on cancels it. While a flush whose range holds a
  // queued job is in flight no job may be presented.
  localparam int CUT_STAGES = 4;

  re_seq_t last_seq_q;
  logic [CUT_STAGES-1:0] stage_valid_q;
  logic [CUT_STAGES-1:0] stage_held_q;
  re_seq_t stage_point_q[CUT_STAGES];
  re_seq_t stage_newest_q[CUT_STAGES];
  logic cut_cancel;

  assign cut_cancel = tim_abort || rot_disp_job_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_seq.delete();
      arrival_time.delete();
      last_seq_q <= '0;
      stage_valid_q <= '0;
      stage_held_q <= '0;
    end else begin
      automatic re_seq_t newest = rot_disp_job_valid ? rot_disp_job_seq : last_seq_q;
      automatic re_seq_t point = tim_sym_table[tim_flush_tag].seq_base + re_seq_t'(tim_flush_k);
      automatic re_seq_t span = newest - point;
      automatic logic held = 1'b0;
      if (rot_disp_job_valid) last_seq_q <= rot_disp_job_seq;
      if (tim_abort) begin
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
        if (stage_valid_q[CUT_STAGES-1] && !cut_cancel) begin
          automatic re_seq_t cut_point = stage_point_q[CUT_STAGES-1];
          automatic re_seq_t cut_span = stage_newest_q[CUT_STAGES-1] - cut_point;
          for (int index = arrival_seq.size() - 1; index >= 1; index--) begin
            if (re_seq_t'(arrival_seq[index] - cut_point) <= cut_span) begin
              arrival_seq.delete(index);
              arrival_time.delete(index);
            end
          end
        end
        for (int index = 1; index < arrival_seq.size(); index++) begin
          if (re_seq_t'(arrival_seq[index] - point) <= span) held = 1'b1;
        end
      end
      for (int stage = CUT_STAGES - 1; stage > 0; stage--) begin
        stage_valid_q[stage]  <= stage_valid_q[stage-1] && !cut_cancel;
        stage_held_q[stage]   <= stage_held_q[stage-1] && !cut_cancel;
        stage_point_q[stage]  <= stage_point_q[stage-1];
        stage_newest_q[stage] <= stage_newest_q[stage-1];
      end
      stage_valid_q[0] <= tim_flush_valid && !tim_abort && !span[SEQ_W-1];
      stage_held_q[0] <= tim_flush_valid && !tim_abort && !span[SEQ_W-1] && held;
      stage_point_q[0] <= point;
      stage_newest_q[0] <= newest;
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

  a_no_job_under_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_disp_job_valid |-> stage_held_q == '0);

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
  assert property (@(posedge clk) disable iff (!rst_n)
    head_dispatch && !tim_abort |-> pool_next == plain_next &&
        join_balance == BALANCE_W'(head_allowance_q) - BALANCE_W'(budget));

  a_pool_sum :
  assert property (@(posedge clk) disable iff (!rst_n) checked_q |-> seen_pool_q == seen_sum_q);

  a_budget_formula :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_q && dispatch_q |-> budget_q == budget_expected_q);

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
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_q |-> seen_pool_q <= seen_cap_q && held_q <= held_cap_q);

  a_window_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    occupancy <= window_size_q && (!checked_q || 32'(occupancy) == size_q));

  a_erase_not_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_dispatch && head_erase));

  /* verilator lint_on SYNCASYNCNET */

endmodule
