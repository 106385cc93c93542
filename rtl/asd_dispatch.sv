// Dispatcher: ready queue, node budget from the surplus pool, and context assignment.
module asd_dispatch
  import asd_pkg::*;
#(
    parameter int NUM_PE = NUM_PE_MAX,
    parameter int QUEUE_DEPTH = READY_QUEUE_DEPTH,  // reduced only for proofs
    parameter int BUDGET_ENTRIES = ROB_DEPTH,
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W = $clog2(NUM_CTX)
) (
    input logic clk,
    input logic rst_n,

    input cycle_t tim_now,
    // Only the budget fields of the configuration and the entry state are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tim_abort,

    input logic rot_disp_job_valid,
    input job_t rot_disp_job,

    input logic [NUM_CTX-1:0] pe_disp_ctx_free,
    input logic pe_llr_result_valid,
    // The budget table is indexed by the low sequence bits only.
    /* verilator lint_off UNUSEDSIGNAL */
    input re_seq_t pe_llr_result_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [BUDGET_W-1:0] pe_llr_result_nodes,

    output logic                  disp_pe_start_valid,
    output logic      [CTX_W-1:0] disp_pe_ctx,
    output pe_start_t             disp_pe_start,

    output logic     disp_egr_erase_valid,
    output erasure_t disp_egr_erase,
    output logic     disp_regs_deadline_miss
);

  localparam int POOL_W = BUDGET_W + 8;  // A * N
  localparam int WIDE_W = POOL_W + 2;  // signed pool arithmetic
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TABLE_INDEX_W = $clog2(BUDGET_ENTRIES);
  localparam logic [BUDGET_W-1:0] LIMIT_MAX = '1;
  localparam cycle_t SLACK_OFFSET = cycle_t'(SEARCH_FIXED_LAT + 2);

  typedef logic signed [WIDE_W-1:0] wide_t;

  // READY QUEUE
  logic queue_valid;
  job_t queue_job;
  logic queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;  // observed by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  asd_dispatch_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (tim_abort),
      .in_valid (rot_disp_job_valid),
      .in_job   (rot_disp_job),
      .out_valid(queue_valid),
      .out_job  (queue_job),
      .out_pop  (queue_pop),
      .count    (queue_count)
  );

  // HEAD REGISTER
  // Everything the turn needs that does not depend on the pool is prepared while the job
  // enters the head, with the time limit of the next cycle's turn.
  logic head_valid_q;
  job_t head_job_q;
  logic head_enough_q;
  logic [BUDGET_W-1:0] head_limit_q;  // min(CAP, TL)
  logic [BUDGET_W-1:0] head_allowance_q;
  logic [BUDGET_W-1:0] head_floor_q;
  logic [3:0] head_shift_q;
  logic head_carry_q;
  logic [POOL_W-1:0] head_pool_cap_q;
  search_mode_e head_mode_q;
  logic [3:0] head_kbest_q;
  re_seq_t head_base_q;

  logic head_leave;
  logic head_free;
  job_t next_job;
  /* verilator lint_off UNUSEDSIGNAL */
  sym_cfg_t next_cfg;  // budget fields only
  /* verilator lint_on UNUSEDSIGNAL */
  cycle_t next_slack;
  logic [BUDGET_W-1:0] next_limit;
  logic [BUDGET_W-1:0] next_time_limit;
  logic [2:0] next_path;  // node visits down to the leaf set
  logic [6:0] next_need;

  assign head_free = !head_valid_q || head_leave;
  assign queue_pop = head_free && queue_valid && !tim_abort;
  assign next_job  = head_free ? queue_job : head_job_q;
  assign next_cfg  = tim_sym_table[next_job.tag].cfg;

  always_comb begin
    next_slack = next_job.deadline - tim_now - SLACK_OFFSET;
    if (next_slack[TIME_W-1]) begin
      next_time_limit = '0;
    end else if (next_slack[TIME_W-1:2] > (TIME_W - 2)'(LIMIT_MAX)) begin
      next_time_limit = LIMIT_MAX;
    end else begin
      next_time_limit = BUDGET_W'(next_slack[TIME_W-1:2]);
    end

    next_path = (next_job.layers > 3'd2) ? next_job.layers - 3'd1 : 3'd1;
    if (next_cfg.search_mode == SEARCH_KBEST) begin
      next_need = 7'(next_cfg.kbest_k * next_path);
    end else begin
      next_need = 7'(next_path);
    end

    next_limit = (next_cfg.cap_nodes < next_time_limit) ? next_cfg.cap_nodes : next_time_limit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (tim_abort) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!head_free || queue_valid) begin
      head_job_q <= next_job;
      head_enough_q <= (next_time_limit >= BUDGET_W'(next_need));
      head_limit_q <= next_limit;
      head_allowance_q <= next_cfg.allowance;
      head_floor_q <= next_cfg.floor_nodes;
      head_shift_q <= next_cfg.share_shift;
      head_carry_q <= next_cfg.carry_over;
      head_pool_cap_q <= next_cfg.carry_over ? POOL_W'(next_cfg.allowance * next_cfg.window) : '0;
      head_mode_q <= next_cfg.search_mode;
      head_kbest_q <= next_cfg.kbest_k;
      head_base_q <= next_job.seq - re_seq_t'(next_job.k);
    end
  end

  // TURN
  /* verilator lint_off UNUSEDSIGNAL */
  sym_entry_t head_entry;  // entry state only
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_drop;
  logic head_erase;
  logic head_dispatch;
  logic [1:0] turn_phase;
  logic free_found;
  logic [CTX_W-1:0] free_ctx;

  assign head_entry = tim_sym_table[head_job_q.tag];
  assign head_drop = !head_entry.valid || ({1'b0, head_job_q.k} >= head_entry.live_limit) ||
      (head_entry.seq_base != head_base_q);
  assign turn_phase = tim_now[1:0] + 2'd1;

  always_comb begin
    free_found = 1'b0;
    free_ctx   = '0;
    for (int pe = NUM_PE - 1; pe >= 0; pe--) begin
      if (pe_disp_ctx_free[pe*CTX_PER_PE+int'(turn_phase)]) begin
        free_found = 1'b1;
        free_ctx   = CTX_W'(pe * CTX_PER_PE) | CTX_W'(turn_phase);
      end
    end
  end

  assign head_erase = head_valid_q && !head_drop && !head_enough_q;
  assign head_dispatch = head_valid_q && !head_drop && head_enough_q && free_found;
  assign head_leave = head_valid_q && (head_drop || !head_enough_q || free_found);

  // BUDGET AND POOL
  logic [POOL_W-1:0] pool_q;
  logic [POOL_W-1:0] pool_cap_q;
  logic [POOL_W-1:0] share;
  logic [POOL_W:0] want;
  logic [BUDGET_W-1:0] budget;
  logic credit_valid_q;
  logic [BUDGET_W-1:0] credit_q;
  logic [BUDGET_W-1:0] credit_amount;
  wide_t base;
  wide_t keep_all;
  wide_t by_limit;
  wide_t by_floor;
  wide_t by_share;
  wide_t spent;
  wide_t pool_sum;
  logic [POOL_W-1:0] pool_cap_next;
  logic [POOL_W-1:0] pool_next;

  assign credit_amount = credit_valid_q ? credit_q : '0;
  assign share = head_carry_q ? (pool_q >> head_shift_q) : '0;
  assign want = (POOL_W + 1)'(head_allowance_q) + (POOL_W + 1)'(share);

  always_comb begin
    logic [POOL_W:0] raised;
    raised = (want > (POOL_W + 1)'(head_floor_q)) ? want : (POOL_W + 1)'(head_floor_q);
    budget = (raised > (POOL_W + 1)'(head_limit_q)) ? head_limit_q : BUDGET_W'(raised);
  end

  // The pool after a dispatch is S + C + A - min(X, max(FLOOR, A + share)), which is
  // rearranged as max(S + C + A - X, min(S + C + A - FLOOR, S + C - share)) so that the
  // budget's own compare chain stays out of the pool's one-cycle loop.
  always_comb begin
    base = wide_t'(pool_q) + wide_t'(credit_amount);
    keep_all = base + wide_t'(head_allowance_q);
    by_limit = keep_all - wide_t'(head_limit_q);
    by_floor = keep_all - wide_t'(head_floor_q);
    by_share = base - wide_t'(share);
    spent = (by_floor < by_share) ? by_floor : by_share;
    spent = (by_limit > spent) ? by_limit : spent;

    if (head_dispatch) begin
      pool_sum = spent;
    end else if (head_erase) begin
      pool_sum = keep_all;
    end else begin
      pool_sum = base;
    end

    pool_cap_next = (head_dispatch || head_erase) ? head_pool_cap_q : pool_cap_q;
    if (pool_sum < 0) begin
      pool_next = '0;
    end else if (pool_sum > wide_t'(pool_cap_next)) begin
      pool_next = pool_cap_next;
    end else begin
      pool_next = POOL_W'(pool_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '0;
      pool_cap_q <= '0;
    end else if (tim_abort) begin
      pool_q <= '0;
      pool_cap_q <= '0;
    end else begin
      pool_q <= pool_next;
      pool_cap_q <= pool_cap_next;
    end
  end

  // CREDITS
  // The budget of each dispatched job is kept by sequence number until its result is taken.
  logic result_valid_q;
  logic [BUDGET_W-1:0] result_nodes_q;
  logic [BUDGET_W-1:0] table_budget;
  logic abort_q;

  // A result taken on the cycle after an abort still belongs to the aborted jobs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      result_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
    end else if (tim_abort) begin
      abort_q <= 1'b1;
      result_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
    end else begin
      abort_q <= 1'b0;
      result_valid_q <= pe_llr_result_valid && !abort_q;
      credit_valid_q <= result_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pe_llr_result_valid) begin
      result_nodes_q <= pe_llr_result_nodes;
    end
    if (result_valid_q) begin
      credit_q <= table_budget - result_nodes_q;
    end
  end

  asd_ram_1r1w #(
      .DEPTH(BUDGET_ENTRIES),
      .WIDTH(BUDGET_W)
  ) u_budget_table (
      .clk  (clk),
      .re   (pe_llr_result_valid),
      .raddr(pe_llr_result_seq[TABLE_INDEX_W-1:0]),
      .rdata(table_budget),
      .we   (disp_pe_start_valid),
      .waddr(disp_pe_start.job.seq[TABLE_INDEX_W-1:0]),
      .wdata(disp_pe_start.budget)
  );

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_pe_start_valid  <= 1'b0;
      disp_egr_erase_valid <= 1'b0;
    end else begin
      disp_pe_start_valid  <= head_dispatch && !tim_abort;
      disp_egr_erase_valid <= head_erase && !tim_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (head_dispatch) begin
      disp_pe_ctx <= free_ctx;
      disp_pe_start.job <= head_job_q;
      disp_pe_start.budget <= budget;
      disp_pe_start.search_mode <= head_mode_q;
      disp_pe_start.kbest_k <= head_kbest_q;
    end
    if (head_erase) begin
      disp_egr_erase.seq <= head_job_q.seq;
      disp_egr_erase.tag <= head_job_q.tag;
      disp_egr_erase.k <= head_job_q.k;
      disp_egr_erase.reason <= ERASE_SEARCH;
    end
  end

  assign disp_regs_deadline_miss = disp_egr_erase_valid;

endmodule
