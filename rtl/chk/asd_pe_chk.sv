// Bound checker for asd_pe: radius, leaf sets, the hard decision and the budget.
module asd_pe_chk
  import asd_pkg::*;
  import asd_pe_pkg::*;
// The checker reads only the fields of the records that it checks.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic clk,
    input logic rst_n,

    input logic [CTX_LOCAL_W-1:0] tim_phase,
    input logic [CTX_LOCAL_W-1:0] phase,

    input logic                        start_accept,
    input logic      [CTX_LOCAL_W-1:0] start_ctx,
    input pe_start_t                   start,
    input logic      [ CTX_PER_PE-1:0] ctx_busy,
    input logic      [ CTX_PER_PE-1:0] kill_ctx,

    // Radius read in S3
    input logic                                   s3_valid,
    input logic [CTX_LOCAL_W-1:0]                 s3_ctx,
    input logic [ MAX_LAYERS-1:0][MET_W-1:0]      s3_layer_max,
    input logic [ MAX_LAYERS-1:0][      1:0][3:0] s3_x_ml,

    // S4 visit and leaf-set hand-over
    input logic                          s4_live,
    input logic        [CTX_LOCAL_W-1:0] s4_ctx,
    input logic        [     NODE_W-1:0] s4_nodes_next,
    input logic                          leafset_valid,
    input leafset_in_t                   leafset,

    // Result load and register
    input logic                                  result_write,
    input logic      [CTX_LOCAL_W-1:0]           result_ctx,
    input logic      [ MAX_LAYERS-1:0][1:0][3:0] result_x_ml,
    input logic                                  result_erasure,
    input job_head_t                             heads         [CTX_PER_PE],
    input logic                                  result_valid,
    input logic                                  result_ready,
    input logic                                  result_drop,
    input result_t                               result,

    // RAM handshakes
    input logic                   s1_valid,
    input logic                   s1_top,
    input logic                   node_read,
    input logic [CTX_LOCAL_W+3:0] node_read_addr,
    input logic [CTX_LOCAL_W+3:0] node_write_addr,
    input logic                   node_write,
    input logic [CTX_LOCAL_W-1:0] s4_node_ctx,

    // K-best slot lists
    input logic [3:0] survivor_count[CTX_PER_PE],
    input logic [3:0] cand_count[CTX_PER_PE],
    input logic [2:0] survivor_slot[CTX_PER_PE][KBEST_MAX],
    input logic [2:0] cand_slot[CTX_PER_PE][KBEST_MAX]
);

  // Cycles from a hand-over to the last cycle on which its merge can write
  localparam longint MERGE_LAST = 6;

  // JOBS
  pe_start_t jobs[CTX_PER_PE];

  always_ff @(posedge clk) begin
    if (start_accept) begin
      jobs[start_ctx] <= start;
    end
  end

  // INDEPENDENT LEAF SET
  // Best leaf of a hand-over, from the closed form of level 0
  function automatic longint point_value(int index, int width);
    return longint'(2 * index - ((1 << width) - 1));
  endfunction

  function automatic int best_point(longint u, longint c, int width);
    int count;
    count = 0;
    if (c <= 0) begin
      return (u >= 0) ? (1 << width) - 1 : 0;
    end
    for (int t = 2 - (1 << width); t <= (1 << width) - 2; t += 2) begin
      if (u >= c * longint'(t)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic longint best_metric(leafset_in_t entry, output logic [3:0] best_re,
                                         output logic [3:0] best_im);
    int width;
    longint sample[2];
    longint u;
    longint cost;
    longint total;
    int index[2];
    width = int'(bits_per_axis(entry.level_mods[0]));
    sample[0] = longint'(entry.b0.i);
    sample[1] = longint'(entry.b0.q);
    cost = 0;
    for (int a = 0; a < 2; a++) begin
      u = longint'(entry.r00) * sample[a];
      index[a] = best_point(u, longint'(entry.c0), width);
      cost += sample[a] * sample[a] - 2 * u * point_value(
          index[a], width
      ) + longint'(entry.c0) * point_value(
          index[a], width
      ) * point_value(
          index[a], width
      );
    end
    best_re = to_gray(4'(index[0]));
    best_im = to_gray(4'(index[1]));
    total   = longint'(entry.ped) - longint'(entry.bias_sum) + ((cost + 128) >>> 8);
    return (total > longint'(PED_MAX)) ? longint'(PED_MAX) : total;
  endfunction

  // Radius of a visit at the given level from the state that its S3 read
  function automatic longint visit_radius(
      logic [MAX_LAYERS-1:0][MET_W-1:0] layer_max, logic [MAX_LAYERS-1:0][1:0][3:0] x_ml,
      logic [MAX_LAYERS-1:0][1:0][3:0] labels, int level, int layers);
    longint largest;
    largest = longint'(MET_LOW);
    for (int l = 0; l < layers; l++) begin
      if ((l <= level || labels[l] != x_ml[l]) && longint'($signed(layer_max[l])) > largest) begin
        largest = longint'($signed(layer_max[l]));
      end
    end
    return largest;
  endfunction

  // S3 READ OF THE VISIT IN S4
  logic s4_read_q;
  logic [MAX_LAYERS-1:0][MET_W-1:0] s4_layer_max_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] s4_x_ml_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_read_q <= 1'b0;
    end else begin
      s4_read_q <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_layer_max_q <= s3_layer_max;
    s4_x_ml_q <= s3_x_ml;
  end

  // LEAF SETS OF EACH JOB
  longint handover_metric;
  logic [3:0] handover_best_re;
  logic [3:0] handover_best_im;
  logic handover_merges;
  logic [MAX_LAYERS-1:0][1:0][3:0] handover_path;
  logic signed [MET_W+1:0] least_metric_q[CTX_PER_PE];
  logic [MAX_LAYERS-1:0][1:0][3:0] least_path_q[CTX_PER_PE];
  logic merged_q[CTX_PER_PE];
  longint handover_cycle_q[CTX_PER_PE];
  re_seq_t handover_seq_q[CTX_PER_PE];
  logic handover_seen_q[CTX_PER_PE];
  longint cycle_q;

  always_comb begin
    handover_metric = best_metric(leafset, handover_best_re, handover_best_im);
    handover_merges = handover_metric <= longint'(leafset.radius);
    handover_path = leafset.labels;
    handover_path[0][0] = handover_best_re;
    handover_path[0][1] = handover_best_im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        least_metric_q[c] <= (MET_W + 2)'(MET_INF);
        least_path_q[c] <= '0;
        merged_q[c] <= 1'b0;
        handover_seen_q[c] <= 1'b0;
        handover_cycle_q[c] <= 0;
        handover_seq_q[c] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (kill_ctx[c]) begin
          handover_seen_q[c] <= 1'b0;
        end
        if (start_accept && start_ctx == CTX_LOCAL_W'(c)) begin
          handover_seen_q[c] <= 1'b0;
          least_metric_q[c] <= (MET_W + 2)'(MET_INF);
          least_path_q[c] <= '0;
          merged_q[c] <= 1'b0;
        end else if (leafset_valid && leafset.ctx == CTX_LOCAL_W'(c)) begin
          handover_seen_q[c]  <= 1'b1;
          handover_cycle_q[c] <= cycle_q;
          handover_seq_q[c]   <= heads[c].seq;
          if (handover_merges) begin
            merged_q[c] <= 1'b1;
            if (handover_metric < longint'(least_metric_q[c])) begin
              least_metric_q[c] <= (MET_W + 2)'(handover_metric);
              least_path_q[c]   <= handover_path;
            end
          end
        end
      end
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous
  // use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // LOCAL PHASE
  logic phase_settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_settled_q <= 1'b0;
    end else begin
      phase_settled_q <= 1'b1;
    end
  end

  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_settled_q |-> phase == tim_phase);

  // START AND BUDGET
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> !ctx_busy[start_ctx]);

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_live |-> s4_nodes_next != '0 && s4_nodes_next <= jobs[s4_ctx].budget);

  // LEAF-SET HAND-OVER
  // The radius handed over is the one that the visit read in S3, and the
  // job of the context is the one that issued the visit.
  a_leafset_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      leafset_valid |-> s4_read_q && leafset.ctx == s4_ctx);

  a_leafset_radius :
  assert property (@(posedge clk) disable iff (!rst_n)
      leafset_valid |-> longint'(leafset.radius) == visit_radius(
      s4_layer_max_q,
      s4_x_ml_q,
      leafset.labels,
      (jobs[leafset.ctx].job.layers == 3'd1) ? 0 : 1,
      int'(jobs[leafset.ctx].job.layers)
  ));

  a_leafset_own_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      leafset_valid |-> ctx_busy[leafset.ctx] && !kill_ctx[leafset.ctx]);

  for (genvar c = 0; c < CTX_PER_PE; c++) begin : g_ctx
    logic init;
    assign init = start_accept && start_ctx == CTX_LOCAL_W'(c);

    // A new job starts only after every leaf set of the last one has merged
    // or was dropped by a kill.
    a_leafset_before_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        init && handover_seen_q[c] |-> cycle_q - handover_cycle_q[c] > MERGE_LAST);

    a_leafset_before_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_write && result_ctx == CTX_LOCAL_W'(c) && handover_seen_q[c] |->
        cycle_q - handover_cycle_q[c] > MERGE_LAST && handover_seq_q[c] == heads[c].seq);

    // RADIUS METRICS NEVER GROW
    // Each S3 read of a context is compared with its last read in the same job.
    logic read;
    logic read_seen_q;
    logic [MAX_LAYERS-1:0][MET_W-1:0] read_previous_q;

    assign read = s3_valid && s3_ctx == CTX_LOCAL_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_seen_q <= 1'b0;
      end else if (init) begin
        read_seen_q <= 1'b0;
      end else if (read) begin
        read_seen_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        read_previous_q <= s3_layer_max;
      end
    end

    for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_level
      a_radius_shrinks :
      assert property (@(posedge clk) disable iff (!rst_n)
          read && read_seen_q && l < int'(jobs[c].job.layers) |->
          $signed(
          s3_layer_max[l]
      ) <= $signed(
          read_previous_q[l]
      ));
    end

    // HARD DECISION
    // x_ML is the path of the least best leaf of the merged leaf sets, the
    // first one merged among equals, and an erasure means none merged.
    a_hard_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_write && result_ctx == CTX_LOCAL_W'(c) && !kill_ctx[c] && merged_q[c] |->
        !result_erasure && result_x_ml == least_path_q[c]);

    a_erasure_without_leaf_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_write && result_ctx == CTX_LOCAL_W'(c) && !kill_ctx[c] && !merged_q[c] |->
        result_erasure);
  end

  // RESULT REGISTER
  // A result that is neither taken nor dropped stays for the next cycle
  logic result_held_q;
  result_t result_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_held_q <= 1'b0;
    end else begin
      result_held_q <= result_valid && !result_ready && !result_drop;
    end
  end

  always_ff @(posedge clk) begin
    result_previous_q <= result;
  end

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_held_q |-> result_valid && result == result_previous_q);

  a_result_nodes :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result.nodes != '0);

  // JOB STORE
  // The job store turns with the phase and takes a start for the context in S1 only
  a_start_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_settled_q && start_accept |-> start_ctx == phase);

  // NODE STORE PORTS
  logic node_read_q;
  logic [CTX_LOCAL_W-1:0] node_read_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_read_q <= 1'b0;
      node_read_ctx_q <= '0;
    end else begin
      node_read_q <= node_read;
      node_read_ctx_q <= node_read_addr[CTX_LOCAL_W+3:4];
    end
  end

  // Every visit below the root takes the node read on the cycle before it
  a_node_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_top |-> node_read_q && node_read_ctx_q == phase);

  // Each context reads and writes only its own nodes
  a_node_read_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_read |-> node_read_addr[CTX_LOCAL_W+3:4] == s4_node_ctx);

  a_node_write_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_write |-> node_write_addr[CTX_LOCAL_W+3:4] == s4_node_ctx);

  // K-BEST SLOT LISTS
  // The listed survivors and candidates of a context sit in distinct node slots.
  function automatic logic slots_distinct(logic [2:0] slots[KBEST_MAX], logic [3:0] count);
    for (int a = 0; a < KBEST_MAX; a++) begin
      for (int b = a + 1; b < KBEST_MAX; b++) begin
        if (b < int'(count) && slots[a] == slots[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  for (genvar c = 0; c < CTX_PER_PE; c++) begin : g_lists
    a_survivor_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_busy[c] && jobs[c].search_mode == SEARCH_KBEST |->
        int'(survivor_count[c]) <= int'(jobs[c].kbest_k) &&
        slots_distinct(
        survivor_slot[c], survivor_count[c]
    ));

    a_candidate_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_busy[c] && jobs[c].search_mode == SEARCH_KBEST |->
        int'(cand_count[c]) <= int'(jobs[c].kbest_k) &&
        slots_distinct(
        cand_slot[c], cand_count[c]
    ));
  end

  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
