// Dispatcher: ready queue, node budget from the window pool, and context assignment.
module asd_dispatch
  import asd_pkg::*;
#(
    parameter int NUM_PE = NUM_PE_MAX,
    parameter int QUEUE_DEPTH = READY_QUEUE_DEPTH,  // reduced only for proofs
    parameter int BUDGET_ENTRIES = ROB_DEPTH,
    parameter int WINDOW_SLOTS = 256,  // above the largest N, reduced only for proofs
    parameter int CUT_MAP_W = $clog2(READY_QUEUE_DEPTH),  // reduced only for proofs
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
    input logic tim_flush_valid,
    input sym_tag_t tim_flush_tag,
    input re_index_t tim_flush_k,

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

  localparam int POOL_W = BUDGET_W + 9;  // signed, -256 * N to A * N
  localparam int WIDE_W = POOL_W + 2;  // signed pool arithmetic
  localparam int BALANCE_W = BUDGET_W + 1;  // signed, -256 to 511
  localparam int DEPARTURE_W = 12;  // longer than any result's wait, counted in departures
  localparam int OCCUPANCY_W = 8;
  localparam int WINDOW_SLOT_W = $clog2(WINDOW_SLOTS);
  // Register-file macros hold the window stores, which in flops would take about 25,000 cells
  localparam int WINDOW_MACRO = 0;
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

  // CUT POINT
  // The entry is read on the flush cycle and the cut point is formed on the next one, where
  // the queue takes it.
  logic flush_valid_q;
  re_seq_t flush_base_q;
  re_index_t flush_k_q;
  re_seq_t cut_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= tim_flush_valid && !tim_abort;
    end
  end

  always_ff @(posedge clk) begin
    flush_base_q <= tim_sym_table[tim_flush_tag].seq_base;
    flush_k_q <= tim_flush_k;
  end

  assign cut_seq = flush_base_q + re_seq_t'(flush_k_q);

  asd_dispatch_queue #(
      .DEPTH(QUEUE_DEPTH),
      .MAP_W(CUT_MAP_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (tim_abort),
      .in_valid (rot_disp_job_valid),
      .in_job   (rot_disp_job),
      .cut_valid(flush_valid_q),
      .cut_seq  (cut_seq),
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
  logic [OCCUPANCY_W-1:0] head_window_q;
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
      head_window_q <= next_cfg.window;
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

  // WINDOW STATE
  // The window holds the entries oldest_q to depart_q - 1 by departure number, and the store
  // slot of an entry is the low bits of that number.
  logic [DEPARTURE_W-1:0] depart_q;
  logic [DEPARTURE_W-1:0] oldest_q;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [BUDGET_W-1:0] window_allowance_q;
  logic [OCCUPANCY_W-1:0] window_size_q;
  logic window_carry_q;
  logic window_join;
  logic window_clear;
  logic window_leave;
  logic window_empty;
  logic [DEPARTURE_W-1:0] oldest_next;
  logic [OCCUPANCY_W-1:0] occupancy_next;

  assign occupancy = OCCUPANCY_W'(depart_q - oldest_q);
  assign window_join = (head_dispatch || head_erase) && !tim_abort;
  assign window_clear = tim_abort || ((head_dispatch || head_erase) &&
      (head_allowance_q != window_allowance_q || head_window_q != window_size_q ||
       head_carry_q != window_carry_q));
  assign window_leave = window_join &&
      (window_clear ? (head_window_q == '0) : (occupancy == window_size_q));

  always_comb begin
    oldest_next = (window_clear ? depart_q : oldest_q) + DEPARTURE_W'(window_leave);
    occupancy_next = (window_clear ? '0 : occupancy) + OCCUPANCY_W'(window_join) -
        OCCUPANCY_W'(window_leave);
  end

  assign window_empty = (occupancy_next == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depart_q <= '0;
      oldest_q <= '0;
      window_allowance_q <= '0;
      window_size_q <= '0;
      window_carry_q <= 1'b0;
    end else begin
      depart_q <= depart_q + DEPARTURE_W'(window_join);
      oldest_q <= oldest_next;
      if (window_join) begin
        window_allowance_q <= head_allowance_q;
        window_size_q <= head_window_q;
        window_carry_q <= head_carry_q;
      end
    end
  end

  // BUDGET
  // pool_q is the pool after the credit of the turn being decided, but before its clear.
  logic signed [POOL_W-1:0] pool_q;
  logic [POOL_W-1:0] share;
  logic [POOL_W:0] want;
  logic [BUDGET_W-1:0] budget;

  always_comb begin
    if (head_carry_q && !window_clear && !pool_q[POOL_W-1]) begin
      share = POOL_W'(pool_q) >> head_shift_q;
    end else begin
      share = '0;
    end
  end

  assign want = (POOL_W + 1)'(head_allowance_q) + (POOL_W + 1)'(share);

  always_comb begin
    logic [POOL_W:0] raised;
    raised = (want > (POOL_W + 1)'(head_floor_q)) ? want : (POOL_W + 1)'(head_floor_q);
    budget = (raised > (POOL_W + 1)'(head_limit_q)) ? head_limit_q : BUDGET_W'(raised);
  end

  // STARTING BALANCE
  // A - min(X, max(FLOOR, A + share)) is taken as max(A - X, min(A - FLOOR, -share)), so the
  // pool's loop does not wait for the budget's own compare chain and subtraction.
  wide_t limit_balance;
  wide_t floor_balance;
  wide_t share_balance;
  wide_t spent_balance;
  logic signed [BALANCE_W-1:0] join_balance;

  always_comb begin
    limit_balance = wide_t'(head_allowance_q) - wide_t'(head_limit_q);
    floor_balance = wide_t'(head_allowance_q) - wide_t'(head_floor_q);
    share_balance = -wide_t'(share);
    spent_balance = (floor_balance < share_balance) ? floor_balance : share_balance;
    spent_balance = (limit_balance > spent_balance) ? limit_balance : spent_balance;
    join_balance  = head_dispatch ? BALANCE_W'(spent_balance) : BALANCE_W'(head_allowance_q);
  end

  // BALANCE STORE
  // Both stores are read one cycle ahead at the slot of the next oldest entry. A write to that
  // slot on the read cycle is taken from a bypass register instead.
  logic [WINDOW_SLOT_W-1:0] read_slot;
  logic [WINDOW_SLOT_W-1:0] join_slot;
  logic signed [BALANCE_W-1:0] balance_rdata;
  logic balance_bypass_q;
  logic signed [BALANCE_W-1:0] balance_bypass_data_q;
  logic signed [BALANCE_W-1:0] oldest_balance;

  assign read_slot = oldest_next[WINDOW_SLOT_W-1:0];
  assign join_slot = depart_q[WINDOW_SLOT_W-1:0];

  asd_ram_1r1w #(
      .DEPTH(WINDOW_SLOTS),
      .WIDTH(BALANCE_W),
      .MACRO(WINDOW_MACRO)
  ) u_balance_store (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_slot),
      .rdata(balance_rdata),
      .we   (window_join),
      .waddr(join_slot),
      .wdata(join_balance)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_bypass_q <= 1'b0;
    end else begin
      balance_bypass_q <= window_join && (join_slot == read_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (window_join) begin
      balance_bypass_data_q <= join_balance;
    end
  end

  // With the window empty the read slot belongs to the next entry to join, which at N = 0 is
  // also the entry that leaves. Its word is stale or never written, so it is read as 0.
  always_comb begin
    if (depart_q == oldest_q) begin
      oldest_balance = '0;
    end else if (balance_bypass_q) begin
      oldest_balance = balance_bypass_data_q;
    end else begin
      oldest_balance = balance_rdata;
    end
  end

  // CREDIT STORE
  // A credit is kept apart from the balance, with a flag per slot that the join of the slot
  // clears. The credit of an entry and a join never share a slot, because N < WINDOW_SLOTS.
  logic credit_valid_q;  // the credit of this turn's cycle, in the window at its start
  logic [BUDGET_W-1:0] credit_q;
  logic [DEPARTURE_W-1:0] credit_depart_q;
  logic credit_land;
  logic [WINDOW_SLOT_W-1:0] credit_slot;
  logic [WINDOW_SLOTS-1:0] credit_held_q;
  logic [BUDGET_W-1:0] credit_rdata;
  logic oldest_held_q;
  logic credit_bypass_q;
  logic [BUDGET_W-1:0] credit_bypass_data_q;
  logic [BUDGET_W-1:0] oldest_credit;

  assign credit_land = credit_valid_q && !window_clear;
  assign credit_slot = credit_depart_q[WINDOW_SLOT_W-1:0];

  asd_ram_1r1w #(
      .DEPTH(WINDOW_SLOTS),
      .WIDTH(BUDGET_W),
      .MACRO(WINDOW_MACRO)
  ) u_credit_store (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_slot),
      .rdata(credit_rdata),
      .we   (credit_land),
      .waddr(credit_slot),
      .wdata(credit_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_held_q   <= '0;
      oldest_held_q   <= 1'b0;
      credit_bypass_q <= 1'b0;
    end else begin
      if (credit_land) begin
        credit_held_q[credit_slot] <= 1'b1;
      end
      if (window_join) begin
        credit_held_q[join_slot] <= 1'b0;
      end
      if (credit_land && credit_slot == read_slot) begin
        oldest_held_q <= 1'b1;
      end else if (window_join && join_slot == read_slot) begin
        oldest_held_q <= 1'b0;
      end else begin
        oldest_held_q <= credit_held_q[read_slot];
      end
      credit_bypass_q <= credit_land && (credit_slot == read_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (credit_land) begin
      credit_bypass_data_q <= credit_q;
    end
  end

  always_comb begin
    if (!oldest_held_q) begin
      oldest_credit = '0;
    end else if (credit_bypass_q) begin
      oldest_credit = credit_bypass_data_q;
    end else begin
      oldest_credit = credit_rdata;
    end
  end

  // LEAVING ENTRY
  // The oldest entry leaves with its balance, its stored credit and a credit of this cycle.
  wide_t leave_total;

  always_comb begin
    leave_total = wide_t'(oldest_balance) + wide_t'(oldest_credit);
    if (credit_valid_q && credit_depart_q == oldest_q) begin
      leave_total = leave_total + wide_t'(credit_q);
    end
  end

  // CREDITS
  // The budget of each dispatched job is kept by sequence number, with its departure number,
  // until its result is taken.
  typedef struct packed {
    logic [DEPARTURE_W-1:0] depart;
    logic [BUDGET_W-1:0] budget;
  } budget_entry_t;

  logic result_valid_q;
  logic [BUDGET_W-1:0] result_nodes_q;
  budget_entry_t table_entry;
  budget_entry_t start_entry;
  logic [BUDGET_W-1:0] credit_amount;
  logic [DEPARTURE_W-1:0] credit_lag;
  logic credit_stays;

  // A credit counts only if its entry is still in the window at the start of its cycle.
  always_comb begin
    credit_amount = table_entry.budget - result_nodes_q;
    credit_lag = depart_q - table_entry.depart;
    credit_stays = result_valid_q && (credit_lag != '0) &&
        (credit_lag <= DEPARTURE_W'(occupancy)) && !window_clear &&
        !(window_leave && table_entry.depart == oldest_q);
  end

  // A result of an aborted job taken on the cycle after the abort fails the departure test,
  // because the clear has moved oldest_q past every entry of the aborted jobs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
    end else if (tim_abort) begin
      result_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
    end else begin
      result_valid_q <= pe_llr_result_valid;
      credit_valid_q <= credit_stays;
    end
  end

  always_ff @(posedge clk) begin
    if (pe_llr_result_valid) begin
      result_nodes_q <= pe_llr_result_nodes;
    end
    if (result_valid_q) begin
      credit_q <= credit_amount;
      credit_depart_q <= table_entry.depart;
    end
  end

  // The start's own join has already counted in depart_q
  assign start_entry.depart = depart_q - 1'b1;
  assign start_entry.budget = disp_pe_start.budget;

  asd_ram_1r1w #(
      .DEPTH(BUDGET_ENTRIES),
      .WIDTH($bits(budget_entry_t))
  ) u_budget_table (
      .clk  (clk),
      .re   (pe_llr_result_valid),
      .raddr(pe_llr_result_seq[TABLE_INDEX_W-1:0]),
      .rdata(table_entry),
      .we   (disp_pe_start_valid),
      .waddr(disp_pe_start.job.seq[TABLE_INDEX_W-1:0]),
      .wdata(start_entry)
  );

  // POOL
  // This turn's clear, join and leave, and the credit of the next turn
  wide_t credit_adjust;
  wide_t pool_base;
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t pool_sum;  // never wraps in POOL_W bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [POOL_W-1:0] pool_next;

  always_comb begin
    credit_adjust = credit_stays ? wide_t'(credit_amount) : '0;
    if (window_leave && !window_clear) begin
      credit_adjust = credit_adjust - leave_total;
    end
    pool_base = (window_clear ? '0 : wide_t'(pool_q)) + credit_adjust;
    pool_sum  = window_join ? pool_base + wide_t'(join_balance) : pool_base;
    pool_next = window_empty ? '0 : POOL_W'(pool_sum);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '0;
    end else begin
      pool_q <= pool_next;
    end
  end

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
