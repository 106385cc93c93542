// Bound checker for asd_pe: radius metrics, accepted leaves and the hard decision.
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

    // S4 visit
    input logic                             s4_live,
    input logic [CTX_LOCAL_W-1:0]           s4_ctx,
    input logic [    LEVEL_W-1:0]           s4_level,
    input logic [      PED_W-1:0]           s4_ped,
    input logic [ MAX_LAYERS-1:0][1:0][3:0] s4_labels, // leaf path, valid at level 0

    // Leaf pipeline L1
    input logic                    leaf_valid,
    input logic                    leaf_accept,
    input logic signed [MET_W-1:0] leaf_lambda,
    input leaf_t                   leaf,

    // Soft state
    input logic [CTX_PER_PE-1:0][MAX_BITS-1:0][MET_W-1:0] lam_bar_offset,  // from lam_ml
    input logic [CTX_PER_PE-1:0] lam_bar_fresh,
    input logic [CTX_PER_PE-1:0] layer_max_pending,  // metrics written, maxima not yet
    input logic signed [MET_W-1:0] lam_ml[CTX_PER_PE],
    input logic [MAX_LAYERS-1:0][1:0][3:0] x_ml[CTX_PER_PE],
    input logic [MAX_LAYERS-1:0][MET_W-1:0] layer_max[CTX_PER_PE],

    input logic                   result_write,
    input logic [CTX_LOCAL_W-1:0] result_ctx,

    // Result register
    input logic    result_valid,
    input logic    result_ready,
    input logic    result_drop,
    input result_t result,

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

  // JOBS
  pe_start_t jobs[CTX_PER_PE];
  logic signed [MET_W-1:0] lam_bar[CTX_PER_PE][MAX_BITS];

  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      for (int b = 0; b < MAX_BITS; b++) begin
        lam_bar[c][b] = lam_bar_fresh[c] ? MET_INF : lam_ml[c] + lam_bar_offset[c][b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      jobs[start_ctx] <= start;
    end
  end

  // INDEPENDENT METRIC
  function automatic logic signed [MET_W+1:0] point_norm(label_t label, mod_e mod);
    int index;
    int point;
    index = int'(to_index(label));
    point = 2 * index - ((1 << bits_per_axis(mod)) - 1);
    return (MET_W + 2)'(point * point);
  endfunction

  function automatic logic signed [MET_W+1:0] metric(job_t job, logic [PED_W-1:0] ped,
                                                     logic [MAX_LAYERS-1:0][1:0][3:0] labels);
    logic signed [MET_W+1:0] total;
    total = (MET_W + 2)'(ped);
    for (int level_index = 0; level_index < MAX_LAYERS; level_index++) begin
      if (level_index < int'(job.layers)) begin
        total = total - (MET_W + 2)'(job.bias[level_index]) *
            (point_norm(labels[level_index][0], job.level_mods[level_index]) +
             point_norm(labels[level_index][1], job.level_mods[level_index]));
      end
    end
    return total;
  endfunction

  // Pruning is exact only when the widening covers the largest bias sum
  function automatic logic widen_covers(job_t job);
    longint largest;
    largest = 0;
    for (int level_index = 0; level_index < MAX_LAYERS; level_index++) begin
      if (level_index < int'(job.layers)) begin
        largest += longint'(job.bias[level_index]) * 2 *
            longint'(((1 << bits_per_axis(job.level_mods[level_index])) - 1) ** 2);
      end
    end
    return longint'(job.widen) >= largest;
  endfunction

  function automatic logic signed [MET_W-1:0] used_max(logic [CTX_LOCAL_W-1:0] ctx, int level);
    logic signed [MET_W-1:0] largest;
    int unsigned bits;
    largest = MET_LOW;
    bits = bits_per_axis(jobs[ctx].job.level_mods[level]);
    for (int a = 0; a < 2; a++) begin
      for (int j = 0; j < 4; j++) begin
        if (j < int'(bits) && lam_bar[ctx][8*level+4*a+j] > largest) begin
          largest = lam_bar[ctx][8*level+4*a+j];
        end
      end
    end
    return largest;
  endfunction

  // MINIMUM LEAF TRACKER
  logic signed [MET_W+1:0] min_lambda_q[CTX_PER_PE];
  logic [MAX_LAYERS-1:0][1:0][3:0] min_labels_q[CTX_PER_PE];
  logic [MAX_LAYERS-1:0][1:0][3:0] visit_labels;
  logic signed [MET_W+1:0] visit_lambda;

  assign visit_labels = s4_labels;
  assign visit_lambda = metric(jobs[s4_ctx].job, s4_ped, visit_labels);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        min_lambda_q[c] <= (MET_W + 2)'(MET_INF);
        min_labels_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (start_accept && start_ctx == CTX_LOCAL_W'(c)) begin
          min_lambda_q[c] <= (MET_W + 2)'(MET_INF);
          min_labels_q[c] <= '0;
        end else if (s4_live && s4_ctx == CTX_LOCAL_W'(c) && s4_level == '0 &&
                     visit_lambda < min_lambda_q[c]) begin
          min_lambda_q[c] <= visit_lambda;
          min_labels_q[c] <= visit_labels;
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

  // ACCEPTED LEAF INSIDE THE RADIUS
  logic signed [MET_W+1:0] leaf_metric;

  assign leaf_metric = metric(jobs[leaf.ctx].job, leaf.ped, leaf.labels);

  a_leaf_metric :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid |-> leaf_metric == (MET_W + 2)'(leaf_lambda));

  a_leaf_in_radius :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_valid && leaf_accept |-> leaf_metric <= (MET_W + 2)'(leaf.radius));

  for (genvar c = 0; c < CTX_PER_PE; c++) begin : g_ctx
    logic init;
    assign init = start_accept && start_ctx == CTX_LOCAL_W'(c);

    // RADIUS METRICS NEVER GROW
    // The previous values are kept in flops, because $past inside these
    // generate blocks did not return the previous cycle's value in Verilator.
    logic init_previous_q;
    logic signed [MET_W-1:0] lam_ml_previous_q;
    logic signed [MET_W-1:0] lam_bar_previous_q[MAX_BITS];
    logic signed [MET_W-1:0] lam_ml_now;

    assign lam_ml_now = lam_ml[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_previous_q <= 1'b1;
      end else begin
        init_previous_q <= init;
      end
    end

    always_ff @(posedge clk) begin
      lam_ml_previous_q <= lam_ml_now;
      for (int b = 0; b < MAX_BITS; b++) begin
        lam_bar_previous_q[b] <= lam_bar[c][b];
      end
    end

    a_lam_ml_shrinks :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_previous_q |-> lam_ml_now <= lam_ml_previous_q);

    for (genvar b = 0; b < MAX_BITS; b++) begin : g_bit
      logic signed [MET_W-1:0] lam_bar_now;
      assign lam_bar_now = lam_bar[c][b];

      a_lam_bar_shrinks :
      assert property (@(posedge clk) disable iff (!rst_n)
          !init_previous_q |-> lam_bar_now <= lam_bar_previous_q[b]);
    end

    // PER-LAYER MAXIMA MATCH THE METRICS
    for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_level
      a_layer_max :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_busy[c] && !layer_max_pending[c] && l < int'(jobs[c].job.layers) |->
          $signed(
          layer_max[c][l]
      ) == used_max(
          CTX_LOCAL_W'(c), l
      ));
    end

    // HARD DECISION IS THE MINIMUM LEAF VISITED
    a_hard_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_write && result_ctx == CTX_LOCAL_W'(c) && !kill_ctx[c] &&
        lam_ml[c] != MET_INF && widen_covers(
        jobs[c].job
    ) |-> (MET_W + 2)'(lam_ml[c]) == min_lambda_q[c] && x_ml[c] == min_labels_q[c]);

    a_erasure_without_leaf :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_write && result_ctx == CTX_LOCAL_W'(c) && !kill_ctx[c] &&
        widen_covers(
        jobs[c].job
    ) && lam_ml[c] == MET_INF |-> min_lambda_q[c] == (MET_W + 2)'(MET_INF));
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
