// Symbol strobe checks, symbol table, slot generation, flush and abort.
module asd_timing
  import asd_pkg::*;
#(
    parameter int NUM_PE = NUM_PE_MAX
) (
    input logic clk,
    input logic rst_n,

    // Symbol strobe
    input logic                sym_strobe,
    input logic [  SLOT_W-1:0] sym_slot,
    input logic [SYMIDX_W-1:0] sym_index,

    // Register unit
    input  sym_cfg_t                    regs_tim_cfg,
    input  logic     [       LAT_W-1:0] regs_tim_input_lead,
    input  logic                        regs_tim_enable,
    input  logic                        regs_tim_abort,
    output logic                        tim_regs_commit,
    output logic                        tim_regs_idle,
    output logic     [NUM_SYM_TAGS-1:0] tim_regs_live,
    output logic                        tim_regs_cfg_error,
    output logic                        tim_regs_refused,
    output logic                        tim_regs_desc_miss,
    output logic                        tim_regs_flush,
    output logic                        tim_regs_abort,
    output logic                        tim_regs_symbol,

    // Fatal error from egress
    input logic egr_tim_fatal,

    // Channel binding
    output logic                    tim_bind_valid,
    output sym_tag_t                tim_bind_tag,
    output logic     [  SLOT_W-1:0] tim_bind_slot,
    output logic     [SYMIDX_W-1:0] tim_bind_symbol,
    input  logic                    fetch_tim_bind_valid,
    input  logic                    fetch_tim_bind_hit,
    input  logic                    fetch_tim_bind_bank,
    input  logic     [         2:0] fetch_tim_bind_layers,
    input  logic     [         3:0] fetch_tim_bind_ports,
    output logic                    tim_hold_valid,
    output logic                    tim_hold_bank,

    // Broadcast to the units
    output cycle_t                               tim_now,
    output sym_entry_t [NUM_SYM_TAGS-1:0]        tim_sym_table,
    output logic                                 tim_rot_slot_valid,
    output re_slot_t                             tim_rot_slot,
    output logic                                 tim_egr_slot_valid,
    output re_slot_t                             tim_egr_slot,
    output logic       [NUM_SYM_TAGS-1:0][K_W:0] tim_ing_expired,
    output logic                                 tim_flush_valid,
    output sym_tag_t                             tim_flush_tag,
    output re_index_t                            tim_flush_k,
    output logic                                 tim_abort,
    output logic       [ 2**SYMIDX_W-1:0]        tim_ing_refused
);

  // CONSTANTS
  localparam int STEP_W = 6;
  localparam int COUNT_W = K_W + 1;
  localparam int CUT_W = K_W + 2;

  // RESET RELEASE
  // Everything but the cycle counter, the strobe acceptance and the event pulses takes its reset
  // from delayed_rst_n_q, one cycle after rst_n, to keep the reset port off their recovery
  // checks. None of that state can change on the first cycle out of reset, because no check is
  // running, and the bind flags that a strobe on that cycle clears are clear already.
  logic delayed_rst_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed_rst_n_q <= 1'b0;
    end else begin
      delayed_rst_n_q <= 1'b1;
    end
  end

  // CYCLE COUNTER
  cycle_t now_q;
  cycle_t now_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      now_next_q <= cycle_t'(1);
    end else begin
      now_q <= now_next_q;
      now_next_q <= now_next_q + 1'b1;
    end
  end

  assign tim_now = now_q;

  // STROBE CHECK
  logic abort_now;
  logic strobe_seen;
  logic strobe_accept;
  sym_tag_t tag_chosen;
  logic busy_q;
  logic [STEP_W-1:0] step_q;
  logic kill_q;
  logic decide;
  logic cut_start;
  sym_tag_t pend_tag_q;
  cycle_t pend_time_q;
  logic [SLOT_W-1:0] pend_slot_q;
  logic [SYMIDX_W-1:0] pend_symbol_q;
  sym_cfg_t pend_cfg_q;
  logic [LAT_W-1:0] pend_lead_q;
  cycle_t new_first_rot_q;
  cycle_t new_first_out_q;
  cycle_t new_release_q;
  logic checks_ok_q;
  logic reload_q;
  logic [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_q;
  sym_entry_t [NUM_SYM_TAGS-1:0] table_q;
  cycle_t [NUM_SYM_TAGS-1:0] first_rot_q;
  cycle_t [NUM_SYM_TAGS-1:0] first_out_q;
  logic hold_valid_q;
  logic [SLOT_W-1:0] hold_slot_q;
  logic hold_bank_q;

  assign abort_now = regs_tim_abort || egr_tim_fatal;

  asd_timing_strobe #(
      .NUM_PE(NUM_PE)
  ) u_strobe (
      .clk(clk),
      .rst_n(rst_n),
      .delayed_rst_n(delayed_rst_n_q),
      .sym_strobe(sym_strobe),
      .sym_slot(sym_slot),
      .sym_index(sym_index),
      .regs_tim_cfg(regs_tim_cfg),
      .regs_tim_input_lead(regs_tim_input_lead),
      .regs_tim_enable(regs_tim_enable),
      .abort_now(abort_now),
      .now(now_q),
      .table_entries(table_q),
      .first_rot(first_rot_q),
      .first_out(first_out_q),
      .hold_valid(hold_valid_q),
      .hold_slot(hold_slot_q),
      .strobe_seen(strobe_seen),
      .strobe_accept(strobe_accept),
      .tag_chosen(tag_chosen),
      .busy_q(busy_q),
      .step_q(step_q),
      .kill_q(kill_q),
      .decide(decide),
      .cut_start(cut_start),
      .pend_tag_q(pend_tag_q),
      .pend_time_q(pend_time_q),
      .pend_slot_q(pend_slot_q),
      .pend_symbol_q(pend_symbol_q),
      .pend_cfg_q(pend_cfg_q),
      .pend_lead_q(pend_lead_q),
      .new_first_rot_q(new_first_rot_q),
      .new_first_out_q(new_first_out_q),
      .new_release_q(new_release_q),
      .checks_ok_q(checks_ok_q),
      .reload_q(reload_q),
      .dist_q(dist_q),
      .refused_q(tim_ing_refused)
  );

  assign tim_regs_commit = strobe_accept;

  // OVERLAP SEARCH
  logic [NUM_SYM_TAGS-1:0][CUT_W-1:0] cut_count;
  logic [NUM_SYM_TAGS-1:0] cut_busy;

  for (genvar tag = 0; tag < NUM_SYM_TAGS; tag++) begin : g_cut
    asd_timing_cut u_cut (
        .clk(clk),
        .rst_n(delayed_rst_n_q),
        .start(cut_start),
        .distance($signed(dist_q[tag])),
        .pacing(table_q[tag].cfg.pacing),
        .busy(cut_busy[tag]),
        .count(cut_count[tag])
    );
  end

  // CHANNEL BINDING
  logic counts_ok_q;
  logic bound_hit;
  logic new_bank;
  logic new_miss;

  asd_timing_channel u_channel (
      .clk(clk),
      .rst_n(delayed_rst_n_q),
      .strobe_accept(strobe_accept),
      .busy_q(busy_q),
      .step_q(step_q),
      .decide(decide),
      .checks_ok_q(checks_ok_q),
      .reload_q(reload_q),
      .pend_slot_q(pend_slot_q),
      .pend_layers(pend_cfg_q.layers),
      .pend_ports(pend_cfg_q.ports),
      .pend_per_slot(pend_cfg_q.per_slot),
      .fetch_tim_bind_valid(fetch_tim_bind_valid),
      .fetch_tim_bind_hit(fetch_tim_bind_hit),
      .fetch_tim_bind_bank(fetch_tim_bind_bank),
      .fetch_tim_bind_layers(fetch_tim_bind_layers),
      .fetch_tim_bind_ports(fetch_tim_bind_ports),
      .bind_valid_q(tim_bind_valid),
      .counts_ok_q(counts_ok_q),
      .bound_hit(bound_hit),
      .new_bank(new_bank),
      .new_miss(new_miss),
      .hold_valid_q(hold_valid_q),
      .hold_slot_q(hold_slot_q),
      .hold_bank_q(hold_bank_q)
  );

  assign tim_bind_tag = pend_tag_q;
  assign tim_bind_slot = pend_slot_q;
  assign tim_bind_symbol = pend_cfg_q.per_slot ? '0 : pend_symbol_q;
  assign tim_hold_valid = hold_valid_q;
  assign tim_hold_bank = hold_bank_q;

  // SYMBOL TABLE
  logic [NUM_SYM_TAGS-1:0] releasing;
  logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] limit_next;
  logic [NUM_SYM_TAGS-1:0] cut_apply;
  logic [NUM_SYM_TAGS-1:0][CUT_W-1:0] cut_count_q;
  logic accepted_ok;
  logic [COUNT_W-1:0] new_limit;
  logic [NUM_SYM_TAGS-1:0] entry_valid;

  asd_timing_table u_table (
      .clk(clk),
      .rst_n(delayed_rst_n_q),
      .now_next(now_next_q),
      .abort_now(abort_now),
      .busy_q(busy_q),
      .step_q(step_q),
      .decide(decide),
      .kill_q(kill_q),
      .checks_ok_q(checks_ok_q),
      .pend_tag_q(pend_tag_q),
      .pend_time_q(pend_time_q),
      .pend_slot_q(pend_slot_q),
      .pend_symbol_q(pend_symbol_q),
      .pend_cfg_q(pend_cfg_q),
      .pend_lead_q(pend_lead_q),
      .new_first_rot_q(new_first_rot_q),
      .new_first_out_q(new_first_out_q),
      .new_release_q(new_release_q),
      .counts_ok_q(counts_ok_q),
      .new_bank(new_bank),
      .new_miss(new_miss),
      .cut_count(cut_count),
      .cut_busy(cut_busy),
      .table_q(table_q),
      .first_rot_q(first_rot_q),
      .first_out_q(first_out_q),
      .releasing(releasing),
      .limit_next(limit_next),
      .cut_apply(cut_apply),
      .cut_count_q(cut_count_q),
      .accepted_ok(accepted_ok),
      .new_limit(new_limit)
  );

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      entry_valid[tag] = table_q[tag].valid;
    end
  end

  assign tim_sym_table = table_q;
  assign tim_regs_live = entry_valid;
  assign tim_regs_idle = !busy_q && (entry_valid == '0);

  // SLOT GENERATORS
  logic [NUM_SYM_TAGS-1:0] gen_start;
  logic [NUM_SYM_TAGS-1:0] rot_fire;
  logic [NUM_SYM_TAGS-1:0] egr_fire;
  logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] rot_count;
  logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] egr_count;
  logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] ing_count;
  logic [NUM_SYM_TAGS-1:0] ing_fire_unused;

  for (genvar tag = 0; tag < NUM_SYM_TAGS; tag++) begin : g_slot
    assign gen_start[tag] = decide && (pend_tag_q == sym_tag_t'(tag)) && (new_limit != '0);

    asd_timing_slot u_rot (
        .clk(clk),
        .rst_n(delayed_rst_n_q),
        .start(gen_start[tag]),
        .start_time(new_first_rot_q),
        .clear(releasing[tag]),
        .pacing(table_q[tag].cfg.pacing),
        .limit(limit_next[tag]),
        .now_next(now_next_q),
        .fire(rot_fire[tag]),
        .count(rot_count[tag])
    );

    asd_timing_slot u_egr (
        .clk(clk),
        .rst_n(delayed_rst_n_q),
        .start(gen_start[tag]),
        .start_time(new_first_out_q - cycle_t'(EGRESS_LEAD)),
        .clear(releasing[tag]),
        .pacing(table_q[tag].cfg.pacing),
        .limit(limit_next[tag]),
        .now_next(now_next_q),
        .fire(egr_fire[tag]),
        .count(egr_count[tag])
    );

    // The count, not the pulse, is the output here. Starting one cycle late makes it step on
    // the cycle after each ingest deadline.
    asd_timing_slot u_ing (
        .clk(clk),
        .rst_n(delayed_rst_n_q),
        .start(gen_start[tag]),
        .start_time(new_first_rot_q - cycle_t'(X_ING) + 1'b1),
        .clear(releasing[tag]),
        .pacing(table_q[tag].cfg.pacing),
        .limit(limit_next[tag]),
        .now_next(now_next_q),
        .fire(ing_fire_unused[tag]),
        .count(ing_count[tag])
    );

    assign tim_ing_expired[tag] = !table_q[tag].valid ? '0
        : (ing_count[tag] > table_q[tag].live_limit) ? table_q[tag].live_limit : ing_count[tag];
  end

  // SLOT OUTPUTS
  function automatic re_slot_t slot_record(input logic [NUM_SYM_TAGS-1:0] fire,
                                           input logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] count,
                                           input logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] limit,
                                           input sym_entry_t [NUM_SYM_TAGS-1:0] entries);
    re_slot_t record;
    record = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (fire[tag]) begin
        record.tag  = sym_tag_t'(tag);
        record.k    = re_index_t'(count[tag]);
        record.seq  = entries[tag].seq_base + re_seq_t'(count[tag]);
        record.last = (count[tag] + 1'b1) == limit[tag];
      end
    end
    return record;
  endfunction

  logic rot_valid_q;
  logic egr_valid_q;
  re_slot_t rot_slot_q;
  re_slot_t egr_slot_q;

  always_ff @(posedge clk or negedge delayed_rst_n_q) begin
    if (!delayed_rst_n_q) begin
      rot_valid_q <= 1'b0;
      egr_valid_q <= 1'b0;
      rot_slot_q  <= '0;
      egr_slot_q  <= '0;
    end else begin
      rot_valid_q <= |rot_fire;
      egr_valid_q <= |egr_fire;
      if (|rot_fire) rot_slot_q <= slot_record(rot_fire, rot_count, limit_next, table_q);
      if (|egr_fire) egr_slot_q <= slot_record(egr_fire, egr_count, limit_next, table_q);
    end
  end

  assign tim_rot_slot_valid = rot_valid_q;
  assign tim_rot_slot = rot_slot_q;
  assign tim_egr_slot_valid = egr_valid_q;
  assign tim_egr_slot = egr_slot_q;

  // FLUSH AND EVENT PULSES
  logic flush_run_q;
  sym_tag_t flush_step_q;
  logic [NUM_SYM_TAGS-1:0] flush_pending_q;
  re_index_t [NUM_SYM_TAGS-1:0] flush_k_q;
  logic refused_q;
  logic cfg_error_q;
  logic symbol_q;
  logic desc_miss_q;
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      abort_q   <= 1'b0;
    end else begin
      refused_q <= strobe_seen && !strobe_accept;
      abort_q   <= abort_now;
    end
  end

  always_ff @(posedge clk or negedge delayed_rst_n_q) begin
    if (!delayed_rst_n_q) begin
      flush_run_q <= 1'b0;
      flush_step_q <= '0;
      flush_pending_q <= '0;
      flush_k_q <= '0;
      cfg_error_q <= 1'b0;
      symbol_q <= 1'b0;
      desc_miss_q <= 1'b0;
    end else begin
      if (decide) begin
        flush_run_q <= 1'b1;
        flush_step_q <= '0;
        flush_pending_q <= cut_apply;
        for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
          flush_k_q[tag] <= re_index_t'(cut_count_q[tag]);
        end
      end else if (flush_run_q) begin
        flush_step_q <= flush_step_q + 1'b1;
        if (flush_step_q == sym_tag_t'(NUM_SYM_TAGS - 1)) flush_run_q <= 1'b0;
      end
      cfg_error_q <= decide && !accepted_ok;
      symbol_q <= decide && accepted_ok;
      desc_miss_q <= decide && checks_ok_q && reload_q && !bound_hit;
    end
  end

  assign tim_flush_valid = flush_run_q && flush_pending_q[flush_step_q];
  assign tim_flush_tag = flush_step_q;
  assign tim_flush_k = flush_k_q[flush_step_q];
  assign tim_abort = abort_q;

  assign tim_regs_refused = refused_q;
  assign tim_regs_cfg_error = cfg_error_q;
  assign tim_regs_symbol = symbol_q;
  assign tim_regs_desc_miss = desc_miss_q;
  assign tim_regs_flush = tim_flush_valid;
  assign tim_regs_abort = abort_q;

endmodule
