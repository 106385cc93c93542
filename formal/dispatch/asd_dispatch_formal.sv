// Proof harness of asd_dispatch: one PE, a four-entry RAM and free stimulus.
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
    input logic [         3:0] kbest_in
);

  localparam int NUM_PE = 1;
  localparam int NUM_CTX = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int TRACKED = 16;
  localparam int MAX_PENDING = 9;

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
  sym_cfg_t cfg_q;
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
    end
  end

  assign path = (cfg_q.layers > 3'd2) ? cfg_q.layers - 3'd1 : 3'd1;
  assign need = (cfg_q.search_mode == SEARCH_KBEST) ? 7'(cfg_q.kbest_k * path) : 7'(path);

  sym_entry_t [NUM_SYM_TAGS-1:0] table_entries;

  always_comb begin
    table_entries = '0;
    table_entries[0].valid = 1'b1;
    table_entries[0].cfg = cfg_q;
    table_entries[0].live_limit = 13'd3276;
  end

  // JOBS
  logic [3:0] seq_next_q = '0;
  logic [3:0] out_next_q = '0;
  cycle_t last_deadline_q = '0;
  cycle_t deadline_of_q[TRACKED];
  cycle_t arrival_of_q[TRACKED];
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
      .BUDGET_ENTRIES(TRACKED)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tim_now                (now_q),
      .tim_sym_table          (table_entries),
      .tim_abort              (abort_in && rst_n),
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
      arrival_of_q[seq_next_q] <= now_q;
    end
    if (leave) begin
      last_leave_q <= now_q;
      left_once_q  <= 1'b1;
    end
    if (abort_in && rst_n) begin
      out_next_q <= seq_next_q + 4'(rot_valid);
    end else if (leave) begin
      out_next_q <= out_next_q + 1'b1;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (disp_pe_start_valid && disp_pe_ctx == 2'(ctx)) busy_q[ctx] <= 1'b1;
      else if (release_in[ctx]) busy_q[ctx] <= 1'b0;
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

  // ASSUMPTIONS
  always_comb begin
    if (rst_n) begin
      assume (cfg_q.layers >= 3'd1 && cfg_q.layers <= 3'd4);
      assume (cfg_q.kbest_k >= 4'd1 && cfg_q.kbest_k <= 4'd8);
      assume (cfg_q.allowance <= 9'd256);
      assume (cfg_q.floor_nodes >= 9'(need));
      assume (cfg_q.cap_nodes >= cfg_q.floor_nodes && cfg_q.cap_nodes <= 9'd256);
      assume (!job_in || pending < 5'(MAX_PENDING));
      assume (!job_in || new_deadline >= last_deadline_q + 2);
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
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (disp_pe_start_valid && pending == 5'd6);
      cover (disp_egr_erase_valid);
      cover (disp_pe_start_valid && disp_pe_start.budget > cfg_q.allowance);
    end
  end

endmodule
