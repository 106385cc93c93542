// Proof harness of asd_dispatch: one PE, a four-entry RAM, a four-slot window and free stimulus.
module asd_dispatch_formal
  import asd_pkg::*;
(
    input logic clk,

    input logic                abort_in,
    input logic                job_in,
    input logic [         6:0] deadline_offset_in,
    input logic [         3:0] free_in,
    input logic [         3:0] release_in,
    input logic                result_in,
    input logic [         3:0] result_seq_in,
    input logic [BUDGET_W-1:0] result_nodes_in,
    input logic [         2:0] layers_in,
    input logic [BUDGET_W-1:0] allowance_in,
    input logic [BUDGET_W-1:0] floor_in,
    input logic [BUDGET_W-1:0] cap_in,
    input logic [         7:0] window_in,
    input logic [         3:0] shift_in,
    input logic                carry_in,
    input logic                mode_in,
    input logic [         3:0] kbest_in,
    input logic                tag_in,
    input logic [BUDGET_W-1:0] other_allowance_in,
    input logic [         7:0] other_window_in,
    input logic [         3:0] other_shift_in,
    input logic                other_carry_in,
    input logic                flush_in,
    input logic                flush_tag_in,
    input logic [         3:0] flush_k_in
);

  localparam int NUM_PE = 1;
  localparam int NUM_CTX = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int TRACKED = 16;
  localparam int MAX_PENDING = 9;
  localparam int WINDOW_SLOTS = 4;
  localparam int MAX_WINDOW = WINDOW_SLOTS - 1;
  localparam int POOL_W = BUDGET_W + 9;
  localparam int MAP_W = 4;

  // RESET AND TIME
  logic [1:0] reset_count_q = 2'd0;
  logic rst_n;
  cycle_t now_q = '0;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
    now_q <= now_q + 1'b1;
  end

  assign rst_n = (reset_count_q == 2'd3);

  // CONFIGURATION, FIXED FOR THE RUN
  // Tag 1 differs from tag 0 only in A, N, s and carry-over, so both have the same need.
  sym_cfg_t cfg_q;
  sym_cfg_t other_cfg_q;
  logic [BUDGET_W-1:0] other_allowance_q;
  logic [7:0] other_window_q;
  logic [3:0] other_shift_q;
  logic other_carry_q;
  logic [2:0] path;  // node visits down to the leaf set
  logic [6:0] need;

  always_ff @(posedge clk) begin
    if (reset_count_q == 2'd0) begin
      cfg_q <= '0;
      cfg_q.layers <= layers_in;
      cfg_q.allowance <= allowance_in;
      cfg_q.floor_nodes <= floor_in;
      cfg_q.cap_nodes <= cap_in;
      cfg_q.window <= window_in;
      cfg_q.share_shift <= shift_in;
      cfg_q.carry_over <= carry_in;
      cfg_q.search_mode <= search_mode_e'(mode_in);
      cfg_q.kbest_k <= kbest_in;
      cfg_q.re_count <= 13'd3276;
      other_allowance_q <= other_allowance_in;
      other_window_q <= other_window_in;
      other_shift_q <= other_shift_in;
      other_carry_q <= other_carry_in;
    end
  end

  always_comb begin
    other_cfg_q = cfg_q;
    other_cfg_q.allowance = other_allowance_q;
    other_cfg_q.window = other_window_q;
    other_cfg_q.share_shift = other_shift_q;
    other_cfg_q.carry_over = other_carry_q;
  end

  assign path = (cfg_q.layers > 3'd2) ? cfg_q.layers - 3'd1 : 3'd1;
  assign need = (cfg_q.search_mode == SEARCH_KBEST) ? 7'(cfg_q.kbest_k * path) : 7'(path);

  sym_entry_t [NUM_SYM_TAGS-1:0] table_entries;

  always_comb begin
    table_entries = '0;
    table_entries[0].valid = 1'b1;
    table_entries[0].cfg = cfg_q;
    table_entries[0].live_limit = 13'd3276;
    table_entries[1].valid = 1'b1;
    table_entries[1].cfg = other_cfg_q;
    table_entries[1].live_limit = 13'd3276;
  end

  // JOBS
  logic [3:0] seq_next_q = '0;
  logic [3:0] out_next_q = '0;
  cycle_t last_deadline_q = '0;
  cycle_t deadline_of_q[TRACKED];
  cycle_t arrival_of_q[TRACKED];
  logic tag_of_q[TRACKED];
  cycle_t last_leave_q = '0;
  logic left_once_q = 1'b0;
  logic rot_valid;
  job_t rot_job;
  cycle_t new_deadline;
  logic [4:0] pending;

  assign rot_valid = job_in && rst_n;
  assign new_deadline = now_q + cycle_t'(deadline_offset_in);
  assign pending = 5'(seq_next_q - out_next_q);

  always_comb begin
    rot_job = '0;
    rot_job.seq = re_seq_t'(seq_next_q);
    rot_job.tag = sym_tag_t'(tag_in);
    rot_job.k = re_index_t'(seq_next_q);
    rot_job.layers = cfg_q.layers;
    rot_job.deadline = new_deadline;
  end

  // CONTEXTS
  logic [NUM_CTX-1:0] busy_q = '0;
  logic [NUM_CTX-1:0] ctx_free;

  assign ctx_free = free_in & ~busy_q;

  // DESIGN
  logic disp_pe_start_valid;
  logic [1:0] disp_pe_ctx;
  pe_start_t disp_pe_start;
  logic disp_egr_erase_valid;
  erasure_t disp_egr_erase;
  logic disp_regs_deadline_miss;

  asd_dispatch #(
      .NUM_PE(NUM_PE),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .BUDGET_ENTRIES(TRACKED),
      .WINDOW_SLOTS(WINDOW_SLOTS),
      .CUT_MAP_W(MAP_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tim_now                (now_q),
      .tim_sym_table          (table_entries),
      .tim_abort              (abort_in && rst_n),
      .tim_flush_valid        (flush_in && rst_n),
      .tim_flush_tag          (sym_tag_t'(flush_tag_in)),
      .tim_flush_k            (re_index_t'(flush_k_in)),
      .rot_disp_job_valid     (rot_valid),
      .rot_disp_job           (rot_job),
      .pe_disp_ctx_free       (ctx_free),
      .pe_llr_result_valid    (result_in && rst_n),
      .pe_llr_result_seq      (re_seq_t'(result_seq_in)),
      .pe_llr_result_nodes    (result_nodes_in),
      .disp_pe_start_valid    (disp_pe_start_valid),
      .disp_pe_ctx            (disp_pe_ctx),
      .disp_pe_start          (disp_pe_start),
      .disp_egr_erase_valid   (disp_egr_erase_valid),
      .disp_egr_erase         (disp_egr_erase),
      .disp_regs_deadline_miss(disp_regs_deadline_miss)
  );

  // CUT
  // Both tags have seq_base 0, so a flush of k cuts from seq k. A flush on cycle f is applied
  // on f + 4 unless a job or an abort comes from f + 1 on. On the cycle after the apply, once
  // that cycle's job has left, the oldest job still waiting is in the head and is kept. Every
  // later job presented by the flush cycle with its seq in range is removed and never leaves.
  localparam int CUT_STAGES = 4;

  logic [CUT_STAGES-1:0] stage_valid_q = '0;
  logic [CUT_STAGES-1:0] stage_held_q = '0;  // the range held a waiting job on the flush cycle
  re_seq_t stage_point_q[CUT_STAGES];
  re_seq_t stage_newest_q[CUT_STAGES];
  logic flush_q = 1'b0;
  re_seq_t flush_point_q = '0;
  re_seq_t flush_newest_q = '0;
  logic [TRACKED-1:0] removed_q = '0;
  logic [3:0] after_leave;
  logic [3:0] oldest_kept;
  logic [TRACKED-1:0] cut_marks;
  re_seq_t flush_span;
  re_seq_t new_newest;
  re_seq_t new_span;
  logic new_held;
  logic cut_cancel;

  assign new_newest = rot_valid ? re_seq_t'(seq_next_q) : re_seq_t'(seq_next_q - 1'b1);
  assign new_span = new_newest - re_seq_t'(flush_k_in);
  assign cut_cancel = rot_valid || (abort_in && rst_n);

  always_comb begin
    new_held = 1'b0;
    for (int step = 0; step < TRACKED; step++) begin
      logic [3:0] index;
      index = 4'(out_next_q + 4'(step));
      if (((5'(step) < pending && !removed_q[index]) || (rot_valid && 5'(step) == pending)) &&
          re_seq_t'(re_seq_t'(index) - re_seq_t'(flush_k_in)) <= new_span) begin
        new_held = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = CUT_STAGES - 1; stage > 0; stage--) begin
      stage_valid_q[stage]  <= stage_valid_q[stage-1] && !cut_cancel;
      stage_held_q[stage]   <= stage_held_q[stage-1] && !cut_cancel;
      stage_point_q[stage]  <= stage_point_q[stage-1];
      stage_newest_q[stage] <= stage_newest_q[stage-1];
    end
    stage_valid_q[0] <= flush_in && rst_n && !abort_in;
    stage_held_q[0] <= flush_in && rst_n && !abort_in && !new_span[SEQ_W-1] && new_held;
    stage_point_q[0] <= re_seq_t'(flush_k_in);
    stage_newest_q[0] <= new_newest;
    flush_q <= stage_valid_q[CUT_STAGES-1] && !cut_cancel;
    flush_point_q <= stage_point_q[CUT_STAGES-1];
    flush_newest_q <= stage_newest_q[CUT_STAGES-1];
  end

  // BOOKKEEPING
  logic leave;
  logic [3:0] leave_seq;
  logic [NUM_CTX-1:0] free_before_q = '0;

  assign leave = disp_pe_start_valid || disp_egr_erase_valid;
  assign leave_seq = disp_pe_start_valid ? disp_pe_start.job.seq[3:0] : disp_egr_erase.seq[3:0];

  always_ff @(posedge clk) begin
    free_before_q <= ctx_free;
    if (rot_valid) begin
      seq_next_q <= seq_next_q + 1'b1;
      last_deadline_q <= new_deadline;
      deadline_of_q[seq_next_q] <= new_deadline;
      tag_of_q[seq_next_q] <= tag_in;
      arrival_of_q[seq_next_q] <= now_q;
    end
    if (leave) begin
      last_leave_q <= now_q;
      left_once_q  <= 1'b1;
    end
    if (abort_in && rst_n) begin
      out_next_q <= seq_next_q + 4'(rot_valid);
    end else if (leave) begin
      out_next_q <= after_leave;
    end
    if (rot_valid) begin
      removed_q[seq_next_q] <= 1'b0;
    end
    for (int index = 0; index < TRACKED; index++) begin
      if (cut_marks[index]) removed_q[index] <= 1'b1;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (disp_pe_start_valid && disp_pe_ctx == 2'(ctx)) busy_q[ctx] <= 1'b1;
      else if (release_in[ctx]) busy_q[ctx] <= 1'b0;
    end
  end

  assign flush_span = flush_newest_q - flush_point_q;

  always_comb begin
    logic found;
    logic seen_kept;
    after_leave = seq_next_q;
    found = 1'b0;
    for (int step = 1; step < TRACKED; step++) begin
      if (!found && 4'(out_next_q + 4'(step)) == seq_next_q) found = 1'b1;
      if (!found && !removed_q[4'(out_next_q+4'(step))]) begin
        after_leave = 4'(out_next_q + 4'(step));
        found = 1'b1;
      end
    end
    oldest_kept = leave ? after_leave : out_next_q;
    cut_marks = '0;
    seen_kept = 1'b0;
    for (int step = 0; step < TRACKED; step++) begin
      logic [3:0] index;
      index = 4'(oldest_kept + 4'(step));
      if (index == seq_next_q) seen_kept = 1'b1;
      if (!seen_kept && step != 0 && flush_q && !flush_span[SEQ_W-1] &&
          re_seq_t'(re_seq_t'(index) - flush_point_q) <= flush_span) begin
        cut_marks[index] = 1'b1;
      end
    end
  end

  // OLDEST PENDING JOB
  logic abort_q = 1'b0;

  always_ff @(posedge clk) abort_q <= abort_in && rst_n;

  logic oldest_due;
  logic signed [TIME_W-1:0] oldest_slack;
  logic [BUDGET_W-1:0] oldest_limit;
  logic [1:0] phase;
  logic signed [TIME_W-1:0] start_margin;
  logic signed [TIME_W-1:0] erase_slack;

  assign phase = now_q[1:0];
  assign oldest_due = rst_n && (pending != '0) && !abort_q &&
      (now_q >= arrival_of_q[out_next_q] + 2) && (!left_once_q || last_leave_q < now_q);
  assign oldest_slack = deadline_of_q[out_next_q] - now_q - cycle_t'(SEARCH_FIXED_LAT);
  assign oldest_limit = (oldest_slack < 0) ? '0 :
      (oldest_slack[TIME_W-1:2] > 511) ? 9'd511 : BUDGET_W'(oldest_slack[TIME_W-1:2]);
  assign start_margin = disp_pe_start.job.deadline - now_q - cycle_t'(SEARCH_FIXED_LAT) -
      (cycle_t'(disp_pe_start.budget) << 2);
  assign erase_slack = deadline_of_q[disp_egr_erase.seq[3:0]] - now_q - cycle_t'(SEARCH_FIXED_LAT);

  // WINDOW
  // The budget window by the results specification, from the outputs alone: clear, credit,
  // budget, join and leave of the job that left on this cycle. Entry 0 is the oldest.
  typedef logic signed [POOL_W-1:0] pool_t;
  typedef logic signed [BUDGET_W:0] balance_t;

  logic [7:0] departures_q = '0;
  logic [BUDGET_W-1:0] budget_of_q[TRACKED];
  logic [7:0] depart_of_q[TRACKED];
  logic [TRACKED-1:0] started_q = '0;
  logic [2:0] credit_valid_q = '0;
  logic [BUDGET_W-1:0] credit_amount_q[3];
  logic [7:0] credit_depart_q[3];
  logic [7:0] window_depart_q[MAX_WINDOW];
  balance_t window_balance_q[MAX_WINDOW];
  logic [1:0] window_count_q = '0;
  logic [BUDGET_W-1:0] window_allowance_q = '0;
  logic [7:0] window_size_q = '0;
  logic window_carry_q = 1'b0;

  sym_cfg_t leave_cfg;
  logic window_clear;
  logic [1:0] held_count;
  balance_t held_balance[MAX_WINDOW];
  pool_t pool;
  logic [BUDGET_W-1:0] pool_share;
  logic [BUDGET_W:0] pool_want;
  logic [BUDGET_W-1:0] start_limit;
  logic [BUDGET_W-1:0] budget_expected;
  balance_t join_balance;
  logic [2:0] joined_count;
  logic [7:0] joined_depart[MAX_WINDOW+1];
  balance_t joined_balance[MAX_WINDOW+1];
  logic window_shift;
  logic [1:0] window_count_next;
  pool_t seen_pool_q = '0;  // the design's pool as the turn of this cycle saw it
  balance_t seen_join_balance_q = '0;
  pool_t cap;
  logic signed [TIME_W-1:0] start_slack;

  assign leave_cfg = tag_of_q[leave_seq] ? other_cfg_q : cfg_q;
  assign window_clear = abort_q || (leave && (leave_cfg.allowance != window_allowance_q ||
      leave_cfg.window != window_size_q || leave_cfg.carry_over != window_carry_q));
  assign start_slack = disp_pe_start.job.deadline - now_q - cycle_t'(SEARCH_FIXED_LAT);
  assign start_limit = (start_slack < 0) ? '0 :
      (start_slack[TIME_W-1:2] > 511) ? 9'd511 : BUDGET_W'(start_slack[TIME_W-1:2]);
  // A_w times N_w, for N_w of at most 3
  assign cap = (window_size_q[1] ? pool_t'(window_allowance_q) << 1 : '0) +
      (window_size_q[0] ? pool_t'(window_allowance_q) : '0);

  always_comb begin
    held_count = window_clear ? 2'd0 : window_count_q;
    pool = '0;
    for (int entry = 0; entry < MAX_WINDOW; entry++) begin
      held_balance[entry] = window_balance_q[entry];
      if (credit_valid_q[2] && window_depart_q[entry] == credit_depart_q[2]) begin
        held_balance[entry] = window_balance_q[entry] + balance_t'(credit_amount_q[2]);
      end
      if (2'(entry) < held_count) pool = pool + pool_t'(held_balance[entry]);
    end

    // The budget is checked on the design's pool, which p_pool_sum ties to the balances held
    if (!leave_cfg.carry_over || seen_pool_q < 0) pool_share = '0;
    else if ((seen_pool_q >>> leave_cfg.share_shift) > 511) pool_share = 9'd511;
    else pool_share = BUDGET_W'(seen_pool_q >>> leave_cfg.share_shift);
    pool_want = (BUDGET_W + 1)'(leave_cfg.allowance) + (BUDGET_W + 1)'(pool_share);
    if (pool_want < (BUDGET_W + 1)'(leave_cfg.floor_nodes))
      pool_want = (BUDGET_W + 1)'(leave_cfg.floor_nodes);
    budget_expected = leave_cfg.cap_nodes;
    if (start_limit < budget_expected) budget_expected = start_limit;
    if (pool_want < (BUDGET_W + 1)'(budget_expected)) budget_expected = BUDGET_W'(pool_want);

    join_balance = disp_pe_start_valid ?
        balance_t'(leave_cfg.allowance) - balance_t'(disp_pe_start.budget) :
        balance_t'(leave_cfg.allowance);
    // Join behind the held entries, then the oldest leaves past N
    for (int entry = 0; entry <= MAX_WINDOW; entry++) begin
      if (entry < MAX_WINDOW && 2'(entry) < held_count) begin
        joined_depart[entry]  = window_depart_q[entry];
        joined_balance[entry] = held_balance[entry];
      end else begin
        joined_depart[entry]  = departures_q;
        joined_balance[entry] = join_balance;
      end
    end
    joined_count = 3'(held_count) + 3'(leave);
    window_shift = leave && joined_count > 3'(leave_cfg.window);
    window_count_next = 2'(joined_count - 3'(window_shift));
  end

  always_ff @(posedge clk) begin
    seen_pool_q <= u_dut.window_clear ? '0 : u_dut.pool_q;
    seen_join_balance_q <= u_dut.join_balance;
    if (result_in && rst_n) begin
      started_q[result_seq_in] <= 1'b0;
    end
    if (disp_pe_start_valid) begin
      budget_of_q[disp_pe_start.job.seq[3:0]] <= disp_pe_start.budget;
      depart_of_q[disp_pe_start.job.seq[3:0]] <= departures_q;
      started_q[disp_pe_start.job.seq[3:0]]   <= 1'b1;
    end
    credit_valid_q <= {credit_valid_q[1:0], result_in && rst_n};
    credit_amount_q[0] <= budget_of_q[result_seq_in] - result_nodes_in;
    credit_depart_q[0] <= depart_of_q[result_seq_in];
    credit_amount_q[1] <= credit_amount_q[0];
    credit_depart_q[1] <= credit_depart_q[0];
    credit_amount_q[2] <= credit_amount_q[1];
    credit_depart_q[2] <= credit_depart_q[1];

    window_count_q <= window_count_next;
    if (leave) begin
      departures_q <= departures_q + 1'b1;
      window_allowance_q <= leave_cfg.allowance;
      window_size_q <= leave_cfg.window;
      window_carry_q <= leave_cfg.carry_over;
    end
    for (int entry = 0; entry < MAX_WINDOW; entry++) begin
      window_depart_q[entry]  <= window_shift ? joined_depart[entry+1] : joined_depart[entry];
      window_balance_q[entry] <= window_shift ? joined_balance[entry+1] : joined_balance[entry];
    end
  end

  // ASSUMPTIONS
  always_comb begin
    if (rst_n) begin
      assume (cfg_q.layers >= 3'd1 && cfg_q.layers <= 3'd4);
      assume (cfg_q.kbest_k >= 4'd1 && cfg_q.kbest_k <= 4'd8);
      assume (cfg_q.allowance <= 9'd256);
      assume (cfg_q.floor_nodes >= 9'(need));
      assume (cfg_q.cap_nodes >= cfg_q.floor_nodes && cfg_q.cap_nodes <= 9'd256);
      assume (other_allowance_q <= 9'd256);
      assume (cfg_q.window <= 8'(MAX_WINDOW) && other_window_q <= 8'(MAX_WINDOW));
      assume (!result_in || (started_q[result_seq_in] &&
                             result_nodes_in <= budget_of_q[result_seq_in]));
      assume (!job_in || pending < 5'(MAX_PENDING));
      assume (!job_in || new_deadline >= last_deadline_q + 2);
      // No job is presented while a flush whose range holds a waiting job is in flight
      assume (!job_in || stage_held_q == '0);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Completion before the deadline
      p_started_in_time : assert (!disp_pe_start_valid || start_margin >= 0);
      p_budget_covers_need : assert (!disp_pe_start_valid || 7'(disp_pe_start.budget) >= need);
      p_budget_within_cap :
      assert (!disp_pe_start_valid || disp_pe_start.budget <= cfg_q.cap_nodes);
      p_erase_only_late : assert (!disp_egr_erase_valid || erase_slack < $signed(32'(need) << 2));
      // No loss and no duplication: jobs leave once, in arrival order
      p_leave_in_order : assert (!leave || (pending != '0 && leave_seq == out_next_q));
      p_one_outcome : assert (!(disp_pe_start_valid && disp_egr_erase_valid));
      p_quiet_after_abort : assert (!abort_q || !leave);
      // Progress: the oldest job leaves on its first turn that allows it
      p_late_oldest_erased :
      assert (!(oldest_due && oldest_limit < 9'(need)) ||
              (disp_egr_erase_valid && disp_egr_erase.seq[3:0] == out_next_q));
      p_due_oldest_dispatched :
      assert (!(oldest_due && oldest_limit >= 9'(need) && free_before_q[phase]) ||
              (disp_pe_start_valid && leave_seq == out_next_q));
      p_context_of_turn :
      assert (!disp_pe_start_valid || (disp_pe_ctx == phase && free_before_q[phase]));
      // Budget window
      p_pool_sum : assert (seen_pool_q == pool);
      p_budget_formula : assert (!disp_pe_start_valid || disp_pe_start.budget == budget_expected);
      p_pool_formula : assert (!disp_pe_start_valid || seen_join_balance_q == join_balance);
      p_pool_within_cap : assert (seen_pool_q <= cap);
      p_window_occupancy :
      assert (u_dut.occupancy == 8'(window_count_next) &&
              window_count_next <= 2'(leave ? leave_cfg.window : window_size_q));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (disp_pe_start_valid && pending == 5'd6);
      cover (disp_egr_erase_valid);
      cover (disp_pe_start_valid && disp_pe_start.budget > cfg_q.allowance);
      cover (leave && window_count_q == 2'(window_size_q) && window_size_q == 8'd3 &&
             credit_valid_q[2] && credit_depart_q[2] == window_depart_q[0] && !window_clear);
      cover (leave && window_clear && !abort_q && window_count_q != '0);
      cover (disp_pe_start_valid && pool < 0);
      cover ($countones(cut_marks) >= 2 && leave);
    end
  end

endmodule
