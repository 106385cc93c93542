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
    output logic                                 tim_abort
);

  // CONSTANTS
  localparam int F_MIN = 64;
  localparam int W_MIN = 192;
  localparam int CAPACITY_MARGIN = NUM_PE * CTX_PER_PE;  // capacity checks, NUM_PE * 4 cycles
  localparam int IGNORED_HOLD = 16384;
  localparam int HALF_W = PACE_W / 2;
  localparam int COUNT_W = K_W + 1;
  localparam int CUT_W = K_W + 2;
  localparam int WINDOW_W = LAT_W + 1;
  localparam int CAP_W = PACE_W + 10;  // 510 * P
  localparam int NEED_W = 7;

  // Check steps, counted in cycles after the strobe
  localparam int STEP_W = 6;
  localparam logic [STEP_W-1:0] STEP_SNAPSHOT = 6'd1;
  localparam logic [STEP_W-1:0] STEP_FIELDS = 6'd2;
  localparam logic [STEP_W-1:0] STEP_SPAN = 6'd3;
  localparam logic [STEP_W-1:0] STEP_LIMITS = 6'd4;
  localparam logic [STEP_W-1:0] STEP_CUT = 6'd5;
  localparam logic [STEP_W-1:0] STEP_BIND = 6'd8;
  localparam logic [STEP_W-1:0] STEP_BIND_LAST = 6'd40;
  localparam logic [STEP_W-1:0] STEP_COUNTS = 6'd41;
  localparam logic [STEP_W-1:0] STEP_CUT_TAKE = 6'd45;
  localparam logic [STEP_W-1:0] STEP_CUT_COMPARE = 6'd46;
  localparam logic [STEP_W-1:0] STEP_SEQ_BASE = 6'd47;
  localparam logic [STEP_W-1:0] STEP_DECIDE = 6'd48;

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

  // SYMBOL TABLE STATE
  sym_entry_t [NUM_SYM_TAGS-1:0] table_q;
  cycle_t [NUM_SYM_TAGS-1:0] first_rot_q;  // R_0
  cycle_t [NUM_SYM_TAGS-1:0] first_out_q;  // O_0
  cycle_t [NUM_SYM_TAGS-1:0] release_q;
  logic [NUM_SYM_TAGS-1:0] releasing;
  logic [NUM_SYM_TAGS-1:0] entry_valid;

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      entry_valid[tag] = table_q[tag].valid;
      releasing[tag]   = table_q[tag].valid && (now_next_q == release_q[tag]);
    end
  end

  // STROBE ACCEPTANCE
  logic abort_now;
  logic strobe_seen;
  logic strobe_accept;
  logic tag_found;
  sym_tag_t tag_chosen;
  sym_tag_t last_tag_q;
  logic busy_q;
  logic kill_q;
  logic [STEP_W-1:0] step_q;

  assign abort_now   = regs_tim_abort || egr_tim_fatal;
  assign strobe_seen = sym_strobe && regs_tim_enable;

  // Free tags are scanned from the one after the last allocated.
  always_comb begin
    tag_found  = 1'b0;
    tag_chosen = last_tag_q;
    for (int offset = NUM_SYM_TAGS; offset >= 1; offset--) begin
      sym_tag_t candidate;
      candidate = last_tag_q + sym_tag_t'(offset);
      if (!entry_valid[candidate]) begin
        tag_found  = 1'b1;
        tag_chosen = candidate;
      end
    end
  end

  assign strobe_accept   = strobe_seen && !busy_q && tag_found;
  assign tim_regs_commit = strobe_accept;

  logic decide;
  logic at_step_cut;

  assign decide = busy_q && (step_q == STEP_DECIDE);
  assign at_step_cut = busy_q && (step_q == STEP_CUT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      kill_q <= 1'b0;
      last_tag_q <= sym_tag_t'(NUM_SYM_TAGS - 1);
    end else begin
      if (strobe_accept) begin
        busy_q <= 1'b1;
        step_q <= STEP_SNAPSHOT;
        kill_q <= 1'b0;
        last_tag_q <= tag_chosen;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (abort_now) kill_q <= 1'b1;
        if (decide) busy_q <= 1'b0;
      end
    end
  end

  // PENDING STROBE
  sym_tag_t pend_tag_q;
  cycle_t pend_time_q;
  logic [SLOT_W-1:0] pend_slot_q;
  logic [SYMIDX_W-1:0] pend_symbol_q;
  sym_cfg_t pend_cfg_q;
  logic [LAT_W-1:0] pend_lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_tag_q <= '0;
      pend_time_q <= '0;
      pend_slot_q <= '0;
      pend_symbol_q <= '0;
      pend_cfg_q <= '0;
      pend_lead_q <= '0;
    end else begin
      if (strobe_accept) begin
        pend_tag_q <= tag_chosen;
        pend_time_q <= now_q;
        pend_slot_q <= sym_slot;
        pend_symbol_q <= sym_index;
      end
      if (busy_q && step_q == STEP_SNAPSHOT) begin
        pend_cfg_q  <= regs_tim_cfg;
        pend_lead_q <= regs_tim_input_lead;
      end
    end
  end

  // HELD SLOT LOAD
  logic hold_valid_q;
  logic [SLOT_W-1:0] hold_slot_q;
  logic hold_bank_q;
  logic hold_miss_q;
  logic [2:0] hold_layers_q;
  logic [3:0] hold_ports_q;

  // CONFIGURATION CHECKS
  logic fields_ok;
  logic [NEED_W-1:0] need;
  logic [COUNT_W-1:0] last_index;

  always_comb begin
    fields_ok = (pend_cfg_q.layers >= 3'd1) && (pend_cfg_q.layers <= 3'(MAX_LAYERS))
        && (pend_cfg_q.ports >= 4'd2) && (pend_cfg_q.ports <= 4'(MAX_PORTS))
        && (4'(pend_cfg_q.layers) <= pend_cfg_q.ports)
        && (pend_cfg_q.group_size != 2'd3)
        && (pend_cfg_q.re_count >= COUNT_W'(1)) && (pend_cfg_q.re_count <= COUNT_W'(MAX_RE))
        && (pend_cfg_q.pacing >= P_MIN)
        && (pend_cfg_q.search_mode == SEARCH_DF
            || (pend_cfg_q.kbest_k >= 4'd1 && pend_cfg_q.kbest_k <= 4'(KBEST_MAX)))
        && (pend_cfg_q.cap_nodes <= BUDGET_W'(256))
        && (pend_cfg_q.cap_nodes >= pend_cfg_q.floor_nodes)
        && (pend_cfg_q.llr_clip != '0)
        && (pend_lead_q >= LAT_W'(F_MIN));
    need = (pend_cfg_q.search_mode == SEARCH_KBEST)
        ? NEED_W'(pend_cfg_q.kbest_k * pend_cfg_q.layers) : NEED_W'(pend_cfg_q.layers);
    last_index = pend_cfg_q.re_count - 1'b1;
  end

  cycle_t new_first_rot_q;
  cycle_t new_first_out_q;
  logic signed [WINDOW_W-1:0] window_q;
  logic fields_ok_q;
  logic [NEED_W-1:0] need_q;
  logic [COUNT_W+HALF_W-1:0] span_high_q;
  logic [COUNT_W-1:0] span_low_q;
  cycle_t span_q;
  logic [CAP_W-1:0] cap_demand_q;
  logic [CAP_W-1:0] queue_room_q;
  logic [CAP_W-1:0] rob_room_q;
  logic window_ok_q;
  logic floor_ok_q;
  logic checks_ok_q;
  cycle_t new_release_q;
  logic reload_q;
  logic [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_rot_q;  // signed differences
  logic [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_out_q;
  logic [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_q;
  logic [NUM_SYM_TAGS-1:0] joint_ok;

  // Joint check, the window of every live older symbol against the new pacing
  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      logic signed [WINDOW_W-1:0] older_window;
      logic [CAP_W-1:0] older_demand;
      older_window = $signed({1'b0, table_q[tag].cfg.latency}) -
          $signed({1'b0, table_q[tag].input_lead});
      older_demand = CAP_W'($unsigned(older_window + WINDOW_W'(CAPACITY_MARGIN))) << HALF_W;
      joint_ok[tag] = !table_q[tag].valid || table_q[tag].ignored
          || (table_q[tag].live_limit == '0) || (older_demand <= rob_room_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_first_rot_q <= '0;
      new_first_out_q <= '0;
      window_q <= '0;
      fields_ok_q <= 1'b0;
      need_q <= '0;
      span_high_q <= '0;
      span_low_q <= '0;
      span_q <= '0;
      cap_demand_q <= '0;
      queue_room_q <= '0;
      rob_room_q <= '0;
      window_ok_q <= 1'b0;
      floor_ok_q <= 1'b0;
      checks_ok_q <= 1'b0;
      new_release_q <= '0;
      reload_q <= 1'b0;
      dist_rot_q <= '0;
      dist_out_q <= '0;
      dist_q <= '0;
    end else if (busy_q) begin
      unique case (step_q)
        STEP_FIELDS: begin
          new_first_rot_q <= pend_time_q + cycle_t'(pend_lead_q);
          new_first_out_q <= pend_time_q + cycle_t'(pend_cfg_q.latency);
          window_q <= $signed({1'b0, pend_cfg_q.latency}) - $signed({1'b0, pend_lead_q});
          fields_ok_q <= fields_ok;
          need_q <= need;
          span_high_q <= last_index * pend_cfg_q.pacing[PACE_W-1:HALF_W];
          span_low_q <= COUNT_W'(((COUNT_W + HALF_W)'(last_index)
              * (COUNT_W + HALF_W)'(pend_cfg_q.pacing[HALF_W-1:0])) >> HALF_W);
        end
        STEP_SPAN: begin
          span_q <= cycle_t'(span_high_q) + cycle_t'(span_low_q);
          cap_demand_q <= CAP_W'($unsigned(window_q + WINDOW_W'(CAPACITY_MARGIN))) << HALF_W;
          queue_room_q <= CAP_W'(pend_cfg_q.pacing) * CAP_W'(READY_QUEUE_DEPTH - 2);
          rob_room_q <= CAP_W'(pend_cfg_q.pacing) * CAP_W'(ROB_DEPTH - 2);
          window_ok_q <= (window_q >= WINDOW_W'(W_MIN));
          floor_ok_q <= (pend_cfg_q.floor_nodes >= BUDGET_W'(need_q));
          for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
            dist_rot_q[tag] <= new_first_rot_q - first_rot_q[tag] - 2;
            dist_out_q[tag] <= new_first_out_q - first_out_q[tag] - 2;
          end
        end
        STEP_LIMITS: begin
          checks_ok_q <= fields_ok_q && window_ok_q && floor_ok_q
              && (cap_demand_q <= queue_room_q) && (cap_demand_q <= rob_room_q) && (&joint_ok);
          new_release_q <= new_first_out_q + span_q + 1'b1;
          reload_q <= !pend_cfg_q.per_slot || !tim_hold_valid || (hold_slot_q != pend_slot_q);
          for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
            dist_q[tag] <= ($signed(dist_rot_q[tag]) < $signed(dist_out_q[tag])) ? dist_rot_q[tag] :
                dist_out_q[tag];
          end
        end
        default: ;
      endcase
    end
  end

  // OVERLAP SEARCH
  logic [NUM_SYM_TAGS-1:0][CUT_W-1:0] cut_count;
  logic [NUM_SYM_TAGS-1:0] cut_busy;

  for (genvar tag = 0; tag < NUM_SYM_TAGS; tag++) begin : g_cut
    asd_timing_cut u_cut (
        .clk(clk),
        .rst_n(rst_n),
        .start(at_step_cut),
        .distance($signed(dist_q[tag])),
        .pacing(table_q[tag].cfg.pacing),
        .busy(cut_busy[tag]),
        .count(cut_count[tag])
    );
  end

  // The search result and its compare with the live limit are registered ahead of the decision,
  // so the decision cycle only selects. A limit can only fall to 0 in between, by an abort,
  // and an abort cancels every cut anyway.
  logic [NUM_SYM_TAGS-1:0][CUT_W-1:0] cut_count_q;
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

  // CHANNEL BINDING
  logic bind_valid_q;
  logic bind_wait_q;
  logic bind_got_q;
  logic bind_hit_q;
  logic bind_bank_q;
  logic [2:0] bind_layers_q;
  logic [3:0] bind_ports_q;
  logic counts_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_valid_q <= 1'b0;
      bind_wait_q <= 1'b0;
      bind_got_q <= 1'b0;
      bind_hit_q <= 1'b0;
      bind_bank_q <= 1'b0;
      bind_layers_q <= '0;
      bind_ports_q <= '0;
      counts_ok_q <= 1'b0;
    end else begin
      bind_valid_q <= busy_q && (step_q == STEP_BIND - 1'b1) && checks_ok_q && reload_q;
      if (strobe_accept) begin
        bind_got_q <= 1'b0;
        bind_hit_q <= 1'b0;
      end
      if (busy_q && step_q == STEP_BIND - 1'b1) begin
        bind_wait_q <= checks_ok_q && reload_q;
      end else if (bind_wait_q && fetch_tim_bind_valid) begin
        bind_wait_q <= 1'b0;
        bind_got_q <= 1'b1;
        bind_hit_q <= fetch_tim_bind_hit;
        bind_bank_q <= fetch_tim_bind_bank;
        bind_layers_q <= fetch_tim_bind_layers;
        bind_ports_q <= fetch_tim_bind_ports;
      end else if (busy_q && step_q == STEP_BIND_LAST) begin
        bind_wait_q <= 1'b0;
      end
      if (busy_q && step_q == STEP_COUNTS) begin
        if (reload_q) begin
          counts_ok_q <= !(bind_got_q && bind_hit_q)
              || (bind_layers_q == pend_cfg_q.layers && bind_ports_q == pend_cfg_q.ports);
        end else begin
          counts_ok_q <= hold_miss_q
              || (hold_layers_q == pend_cfg_q.layers && hold_ports_q == pend_cfg_q.ports);
        end
      end
    end
  end

  assign tim_bind_valid  = bind_valid_q;
  assign tim_bind_tag    = pend_tag_q;
  assign tim_bind_slot   = pend_slot_q;
  assign tim_bind_symbol = pend_cfg_q.per_slot ? '0 : pend_symbol_q;

  // DECISION
  logic accepted_ok;
  logic killed;
  logic bound_hit;
  logic new_bank;
  logic new_miss;
  logic [COUNT_W-1:0] new_limit;
  logic [NUM_SYM_TAGS-1:0] cut_apply;
  re_seq_t new_seq_base;

  always_comb begin
    accepted_ok = checks_ok_q && counts_ok_q;
    killed = kill_q || abort_now;
    bound_hit = bind_got_q && bind_hit_q;
    if (!checks_ok_q) begin
      new_bank = 1'b0;
      new_miss = 1'b1;
    end else if (reload_q) begin
      new_bank = bind_bank_q;
      new_miss = !bound_hit;
    end else begin
      new_bank = hold_bank_q;
      new_miss = hold_miss_q;
    end
    new_limit = (accepted_ok && !killed) ? pend_cfg_q.re_count : '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      cut_apply[tag] = decide && accepted_ok && !killed && (sym_tag_t'(tag) != pend_tag_q)
          && table_q[tag].valid && !table_q[tag].ignored && !releasing[tag] && cut_below_q[tag];
    end
    new_seq_base = (|cut_apply) ? next_seq_q - back_max_q : next_seq_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_slot_q <= '0;
      hold_bank_q <= 1'b0;
      hold_miss_q <= 1'b0;
      hold_layers_q <= '0;
      hold_ports_q <= '0;
      next_seq_q <= '0;
    end else if (decide) begin
      if (checks_ok_q && !pend_cfg_q.per_slot) begin
        hold_valid_q <= 1'b0;
      end else if (checks_ok_q && reload_q) begin
        hold_valid_q  <= 1'b1;
        hold_slot_q   <= pend_slot_q;
        hold_bank_q   <= bind_bank_q;
        hold_miss_q   <= !bound_hit;
        hold_layers_q <= bind_layers_q;
        hold_ports_q  <= bind_ports_q;
      end
      if (accepted_ok) begin
        next_seq_q <= new_seq_base + re_seq_t'(pend_cfg_q.re_count);
      end
    end
  end

  assign tim_hold_valid = hold_valid_q;
  assign tim_hold_bank  = hold_bank_q;

  // The generators judge a pulse one cycle ahead, so they must see the limit that this edge
  // writes, or an RE cut on the decision cycle would still get its next slot.
  logic [NUM_SYM_TAGS-1:0][COUNT_W-1:0] limit_next;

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
        .rst_n(rst_n),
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
        .rst_n(rst_n),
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
        .rst_n(rst_n),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      flush_run_q <= 1'b0;
      flush_step_q <= '0;
      flush_pending_q <= '0;
      flush_k_q <= '0;
      refused_q <= 1'b0;
      cfg_error_q <= 1'b0;
      symbol_q <= 1'b0;
      desc_miss_q <= 1'b0;
      abort_q <= 1'b0;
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
      refused_q <= strobe_seen && !strobe_accept;
      cfg_error_q <= decide && !accepted_ok;
      symbol_q <= decide && accepted_ok;
      desc_miss_q <= decide && checks_ok_q && reload_q && !bound_hit;
      abort_q <= abort_now;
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
