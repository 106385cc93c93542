// Strobe acceptance, tag reservation and the configuration checks of a new symbol.
module asd_timing_strobe
  import asd_pkg::*;
#(
    parameter  int NUM_PE = NUM_PE_MAX,
    localparam int STEP_W = 6            // check steps, counted in cycles after the strobe
) (
    input logic clk,
    input logic rst_n,
    input logic delayed_rst_n, // released one cycle after rst_n

    // Symbol strobe
    input logic                sym_strobe,
    input logic [  SLOT_W-1:0] sym_slot,
    input logic [SYMIDX_W-1:0] sym_index,

    // Register unit
    input sym_cfg_t             regs_tim_cfg,
    input logic     [LAT_W-1:0] regs_tim_input_lead,
    input logic                 regs_tim_enable,
    input logic                 abort_now,
    input cycle_t               now,

    // Symbol table and held slot load
    input sym_entry_t [NUM_SYM_TAGS-1:0] table_entries,
    input cycle_t     [NUM_SYM_TAGS-1:0] first_rot,
    input cycle_t     [NUM_SYM_TAGS-1:0] first_out,
    input logic                          hold_valid,
    input logic       [      SLOT_W-1:0] hold_slot,

    // Strobe state
    output logic                  strobe_seen,
    output logic                  strobe_accept,
    output sym_tag_t              tag_chosen,
    output logic                  busy_q,
    output logic     [STEP_W-1:0] step_q,
    output logic                  kill_q,
    output logic                  decide,
    output logic                  cut_start,

    // Pending strobe
    output sym_tag_t                pend_tag_q,
    output cycle_t                  pend_time_q,
    output logic     [  SLOT_W-1:0] pend_slot_q,
    output logic     [SYMIDX_W-1:0] pend_symbol_q,
    output sym_cfg_t                pend_cfg_q,
    output logic     [   LAT_W-1:0] pend_lead_q,

    // Check results
    output cycle_t                                new_first_rot_q,
    output cycle_t                                new_first_out_q,
    output cycle_t                                new_release_q,
    output logic                                  checks_ok_q,
    output logic                                  reload_q,
    output logic   [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_q,

    // Symbol indices whose last strobe was refused
    output logic [2**SYMIDX_W-1:0] refused_q
);

  // CONSTANTS
  localparam int F_MIN = 64;
  localparam int W_MIN = 192;
  localparam int W_MAX = 58554;  // reorder-buffer reuse across short symbols
  localparam int CAPACITY_MARGIN = NUM_PE * CTX_PER_PE;  // capacity checks, NUM_PE * 4 cycles
  localparam int HALF_W = PACE_W / 2;
  localparam int COUNT_W = K_W + 1;
  localparam int WINDOW_W = LAT_W + 1;
  localparam int CAP_W = PACE_W + 10;  // 510 * P
  localparam int NEED_W = 7;

  // Check steps
  localparam logic [STEP_W-1:0] STEP_SNAPSHOT = 6'd1;
  localparam logic [STEP_W-1:0] STEP_FIELDS = 6'd2;
  localparam logic [STEP_W-1:0] STEP_SPAN = 6'd3;
  localparam logic [STEP_W-1:0] STEP_LIMITS = 6'd4;
  localparam logic [STEP_W-1:0] STEP_CUT = 6'd5;
  localparam logic [STEP_W-1:0] STEP_DECIDE = 6'd48;

  // STROBE ACCEPTANCE
  sym_tag_t last_tag_q;
  logic tag_found;
  logic [NUM_SYM_TAGS-1:0] entry_valid;

  assign strobe_seen = sym_strobe && regs_tim_enable;

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      entry_valid[tag] = table_entries[tag].valid;
    end
  end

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

  assign strobe_accept = strobe_seen && !busy_q && tag_found;
  assign decide = busy_q && (step_q == STEP_DECIDE);
  assign cut_start = busy_q && (step_q == STEP_CUT);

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

  // REFUSED SYMBOL INDICES
  // The beats that follow a refused strobe carry its index and belong to no tag, so the ingest
  // drops that index until a strobe with it is accepted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else if (strobe_seen) begin
      refused_q[sym_index] <= !strobe_accept;
    end
  end

  // PENDING STROBE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_tag_q <= '0;
      pend_time_q <= '0;
      pend_slot_q <= '0;
      pend_symbol_q <= '0;
    end else if (strobe_accept) begin
      pend_tag_q <= tag_chosen;
      pend_time_q <= now;
      pend_slot_q <= sym_slot;
      pend_symbol_q <= sym_index;
    end
  end

  always_ff @(posedge clk or negedge delayed_rst_n) begin
    if (!delayed_rst_n) begin
      pend_cfg_q  <= '0;
      pend_lead_q <= '0;
    end else if (busy_q && step_q == STEP_SNAPSHOT) begin
      pend_cfg_q  <= regs_tim_cfg;
      pend_lead_q <= regs_tim_input_lead;
    end
  end

  // CONFIGURATION CHECKS
  logic fields_ok;
  logic [2:0] path;  // node visits down to the leaf set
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
    path = (pend_cfg_q.layers > 3'd2) ? pend_cfg_q.layers - 3'd1 : 3'd1;
    need = (pend_cfg_q.search_mode == SEARCH_KBEST)
        ? NEED_W'(pend_cfg_q.kbest_k * path) : NEED_W'(path);
    last_index = pend_cfg_q.re_count - 1'b1;
  end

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
  logic [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_rot_q;  // signed differences
  logic [NUM_SYM_TAGS-1:0][TIME_W-1:0] dist_out_q;
  logic [NUM_SYM_TAGS-1:0] joint_ok;

  // Joint check, the window of every live older symbol against the new pacing
  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      logic signed [WINDOW_W-1:0] older_window;
      logic [CAP_W-1:0] older_demand;
      older_window = $signed({1'b0, table_entries[tag].cfg.latency}) -
          $signed({1'b0, table_entries[tag].input_lead});
      older_demand = CAP_W'($unsigned(older_window + WINDOW_W'(CAPACITY_MARGIN))) << HALF_W;
      joint_ok[tag] = !table_entries[tag].valid || table_entries[tag].ignored
          || (table_entries[tag].live_limit == '0) || (older_demand <= rob_room_q);
    end
  end

  always_ff @(posedge clk or negedge delayed_rst_n) begin
    if (!delayed_rst_n) begin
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
          window_ok_q <= (window_q >= WINDOW_W'(W_MIN)) && (window_q <= WINDOW_W'(W_MAX));
          floor_ok_q <= (pend_cfg_q.floor_nodes >= BUDGET_W'(need_q));
          for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
            dist_rot_q[tag] <= new_first_rot_q - first_rot[tag] - 2;
            dist_out_q[tag] <= new_first_out_q - first_out[tag] - 2;
          end
        end
        STEP_LIMITS: begin
          checks_ok_q <= fields_ok_q && window_ok_q && floor_ok_q
              && (cap_demand_q <= queue_room_q) && (cap_demand_q <= rob_room_q) && (&joint_ok);
          new_release_q <= new_first_out_q + span_q + 1'b1;
          reload_q <= !pend_cfg_q.per_slot || !hold_valid || (hold_slot != pend_slot_q);
          for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
            dist_q[tag] <= ($signed(dist_rot_q[tag]) < $signed(dist_out_q[tag])) ? dist_rot_q[tag] :
                dist_out_q[tag];
          end
        end
        default: ;
      endcase
    end
  end

endmodule
