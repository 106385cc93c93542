// Symbol table, decision of a new symbol, overlap cuts and sequence bases.
module asd_timing_table
  import asd_pkg::*;
#(
    localparam int STEP_W = 6,
    localparam int CUT_W  = K_W + 2
) (
    input logic   clk,
    input logic   rst_n,
    input cycle_t now_next,
    input logic   abort_now,

    // Strobe check
    input logic                    busy_q,
    input logic     [  STEP_W-1:0] step_q,
    input logic                    decide,
    input logic                    kill_q,
    input logic                    checks_ok_q,
    input sym_tag_t                pend_tag_q,
    input cycle_t                  pend_time_q,
    input logic     [  SLOT_W-1:0] pend_slot_q,
    input logic     [SYMIDX_W-1:0] pend_symbol_q,
    input sym_cfg_t                pend_cfg_q,
    input logic     [   LAT_W-1:0] pend_lead_q,
    input cycle_t                  new_first_rot_q,
    input cycle_t                  new_first_out_q,
    input cycle_t                  new_release_q,

    // Binding
    input logic counts_ok_q,
    input logic new_bank,
    input logic new_miss,

    // Overlap search
    input logic [NUM_SYM_TAGS-1:0][CUT_W-1:0] cut_count,
    input logic [NUM_SYM_TAGS-1:0]            cut_busy,

    // Table and decision
    output sym_entry_t [NUM_SYM_TAGS-1:0]            table_q,
    output cycle_t     [NUM_SYM_TAGS-1:0]            first_rot_q,  // R_0
    output cycle_t     [NUM_SYM_TAGS-1:0]            first_out_q,  // O_0
    output logic       [NUM_SYM_TAGS-1:0]            releasing,
    output logic       [NUM_SYM_TAGS-1:0][    K_W:0] limit_next,
    output logic       [NUM_SYM_TAGS-1:0]            cut_apply,
    output logic       [NUM_SYM_TAGS-1:0][CUT_W-1:0] cut_count_q,
    output logic                                     accepted_ok,
    output logic       [           K_W:0]            new_limit
);

  localparam int IGNORED_HOLD = 16384;
  localparam int COUNT_W = K_W + 1;
  localparam logic [STEP_W-1:0] STEP_CUT_TAKE = 6'd45;
  localparam logic [STEP_W-1:0] STEP_CUT_COMPARE = 6'd46;
  localparam logic [STEP_W-1:0] STEP_SEQ_BASE = 6'd47;

  // SYMBOL TABLE STATE
  cycle_t [NUM_SYM_TAGS-1:0] release_q;

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      releasing[tag] = table_q[tag].valid && (now_next == release_q[tag]);
    end
  end

  // The search result and its compare with the live limit are registered ahead of the decision,
  // so the decision cycle only selects. A limit can only fall to 0 in between, by an abort,
  // and an abort cancels every cut anyway.
  logic [NUM_SYM_TAGS-1:0] cut_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_count_q <= '0;
      cut_below_q <= '0;
    end else if (busy_q) begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        if (step_q == STEP_CUT_TAKE) begin
          cut_count_q[tag] <= cut_count[tag];
        end
        if (step_q == STEP_CUT_COMPARE) begin
          cut_below_q[tag] <= !cut_busy[tag]
              && (cut_count_q[tag] < CUT_W'(table_q[tag].live_limit));
        end
      end
    end
  end

  // SEQUENCE BASE OF A CUTTING SYMBOL
  // Each cut entry offers e.seq_base + kf, kept as its distance back from the next base. The
  // largest distance is the first RE cut. The mask leaves out the release test of the decision,
  // because an entry that is cut cannot reach its release by T + 49.
  re_seq_t next_seq_q;
  re_seq_t [NUM_SYM_TAGS-1:0] cut_back_q;
  re_seq_t back_max;
  re_seq_t back_max_q;

  always_comb begin
    back_max = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (cut_below_q[tag] && table_q[tag].valid && !table_q[tag].ignored
          && (sym_tag_t'(tag) != pend_tag_q) && (cut_back_q[tag] > back_max)) begin
        back_max = cut_back_q[tag];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_back_q <= '0;
      back_max_q <= '0;
    end else if (busy_q) begin
      if (step_q == STEP_CUT_COMPARE) begin
        for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
          cut_back_q[tag] <= next_seq_q - table_q[tag].seq_base - re_seq_t'(cut_count_q[tag]);
        end
      end
      if (step_q == STEP_SEQ_BASE) back_max_q <= back_max;
    end
  end

  // DECISION
  logic killed;
  re_seq_t new_seq_base;

  always_comb begin
    accepted_ok = checks_ok_q && counts_ok_q;
    killed = kill_q || abort_now;
    new_limit = (accepted_ok && !killed) ? pend_cfg_q.re_count : '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      cut_apply[tag] = decide && accepted_ok && !killed && (sym_tag_t'(tag) != pend_tag_q)
          && table_q[tag].valid && !table_q[tag].ignored && !releasing[tag] && cut_below_q[tag];
    end
    new_seq_base = (|cut_apply) ? next_seq_q - back_max_q : next_seq_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else if (decide) begin
      if (accepted_ok) begin
        next_seq_q <= new_seq_base + re_seq_t'(pend_cfg_q.re_count);
      end
    end
  end

  // The generators judge a pulse one cycle ahead, so they must see the limit that this edge
  // writes, or an RE cut on the decision cycle would still get its next slot.
  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (abort_now) limit_next[tag] = '0;
      else if (cut_apply[tag]) limit_next[tag] = COUNT_W'(cut_count_q[tag]);
      else limit_next[tag] = table_q[tag].live_limit;
    end
  end

  // TABLE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
      first_rot_q <= '0;
      first_out_q <= '0;
      release_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        if (decide && sym_tag_t'(tag) == pend_tag_q) begin
          table_q[tag].valid <= 1'b1;
          table_q[tag].ignored <= !accepted_ok;
          table_q[tag].strobe_time <= pend_time_q;
          table_q[tag].slot <= pend_slot_q;
          table_q[tag].symbol <= pend_symbol_q;
          table_q[tag].cfg <= pend_cfg_q;
          table_q[tag].input_lead <= pend_lead_q;
          table_q[tag].bank <= new_bank;
          table_q[tag].channel_miss <= new_miss;
          table_q[tag].seq_base <= new_seq_base;
          table_q[tag].live_limit <= new_limit;
          first_rot_q[tag] <= new_first_rot_q;
          first_out_q[tag] <= new_first_out_q;
          release_q[tag] <= accepted_ok ? new_release_q : pend_time_q + cycle_t'(IGNORED_HOLD);
        end else begin
          if (releasing[tag]) begin
            table_q[tag].valid <= 1'b0;
          end
          table_q[tag].live_limit <= limit_next[tag];
        end
      end
    end
  end

endmodule
