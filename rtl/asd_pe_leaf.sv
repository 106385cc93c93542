// Leaf-update side pipeline and the soft-output state of the four contexts.
module asd_pe_leaf
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTEXT START AND KILL
    input logic                   init_valid,
    input logic [CTX_LOCAL_W-1:0] init_ctx,
    input logic [ CTX_PER_PE-1:0] kill_ctx,

    // LEAF FROM S4
    input logic  leaf_valid,
    input leaf_t leaf,

    // RADIUS READ IN S3
    input  logic [CTX_LOCAL_W-1:0]                 radius_ctx,
    output logic [ MAX_LAYERS-1:0][      1:0][3:0] radius_x_ml,
    output logic [ MAX_LAYERS-1:0][MET_W-1:0]      radius_layer_max,

    // RESULT READ
    input  logic [CTX_LOCAL_W-1:0]                  result_ctx,
    output logic [ MAX_LAYERS-1:0][       1:0][3:0] result_x_ml,
    output logic [   MAX_BITS-1:0][DIFF_W-1:0]      result_diff,
    output logic                                    result_erasure
);

  localparam int CLIP_W = MET_W + 1;
  localparam int THRESHOLD_W = MET_W + 2;

  // SOFT STATE
  logic signed [MET_W-1:0] lam_ml_q[CTX_PER_PE];
  logic [MAX_LAYERS-1:0][1:0][3:0] x_ml_q[CTX_PER_PE];
  logic [MAX_BITS-1:0] x_ml_bits_q[CTX_PER_PE];
  // Packed, so that synthesis keeps the metrics as flops rather than a memory
  logic [CTX_PER_PE-1:0][MAX_BITS-1:0][MET_W-1:0] lam_bar_offset_q;  // lambda_bar - lambda_ML
  logic [CTX_PER_PE-1:0] fresh_q;  // no leaf accepted yet, every lambda_bar reads as INF
  logic [MAX_LAYERS-1:0][MET_W-1:0] layer_max_q[CTX_PER_PE];

  // STAGE REGISTERS
  logic l1_valid_q;
  leaf_t l1_leaf_q;

  logic l2_valid_q;
  logic [CTX_LOCAL_W-1:0] l2_ctx_q;
  logic signed [MET_W-1:0] l2_lam_q;
  logic l2_new_ml_q;
  logic [MAX_BITS-1:0] l2_differs_q;
  logic [MAX_BITS-1:0] l2_used_q;
  logic signed [MET_W-1:0] l2_lam_ml_old_q;
  logic signed [MET_W-1:0] l2_lam_ml_new_q;
  logic signed [CLIP_W-1:0] l2_clip_bound_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] l2_x_ml_q;
  logic [MAX_BITS-1:0] l2_x_ml_bits_q;

  logic l3_valid_q;
  logic [CTX_LOCAL_W-1:0] l3_ctx_q;
  logic [MAX_LAYERS-1:0][1:0][MET_W-1:0] l3_pair_max_q;
  logic [MAX_LAYERS-1:0] l3_layer_used_q;
  logic signed [MET_W-1:0] l3_lam_ml_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] l3_x_ml_q;
  logic [MAX_BITS-1:0] l3_x_ml_bits_q;

  // L1 METRIC AND ACCEPTANCE
  logic signed [MET_W-1:0] l1_lam;
  logic l1_accept;
  logic l1_new_ml;
  logic signed [MET_W-1:0] l1_lam_ml_old;
  logic signed [MET_W-1:0] l1_lam_ml_new;

  assign l1_lam = $signed(MET_W'(l1_leaf_q.ped)) - $signed(MET_W'(l1_leaf_q.bias_sum));
  assign l1_accept = (l1_lam <= l1_leaf_q.radius);
  assign l1_lam_ml_old = lam_ml_q[l1_leaf_q.ctx];
  assign l1_new_ml = (l1_lam < l1_lam_ml_old);
  assign l1_lam_ml_new = l1_new_ml ? l1_lam : l1_lam_ml_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= leaf_valid && !kill_ctx[leaf.ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_valid) begin
      l1_leaf_q <= leaf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_q <= 1'b0;
    end else begin
      l2_valid_q <= l1_valid_q && l1_accept && !kill_ctx[l1_leaf_q.ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid_q) begin
      l2_ctx_q <= l1_leaf_q.ctx;
      l2_lam_q <= l1_lam;
      l2_new_ml_q <= l1_new_ml;
      l2_differs_q <= l1_leaf_q.label_bits ^ x_ml_bits_q[l1_leaf_q.ctx];
      l2_used_q <= l1_leaf_q.used;
      l2_lam_ml_old_q <= l1_lam_ml_old;
      l2_lam_ml_new_q <= l1_lam_ml_new;
      l2_clip_bound_q <= CLIP_W'(l1_lam_ml_new) + $signed(CLIP_W'({1'b0, l1_leaf_q.clip}));
      l2_x_ml_q <= l1_new_ml ? l1_leaf_q.labels : x_ml_q[l1_leaf_q.ctx];
      l2_x_ml_bits_q <= l1_new_ml ? l1_leaf_q.label_bits : x_ml_bits_q[l1_leaf_q.ctx];
    end
  end

  // L2 COUNTER-HYPOTHESIS UPDATE AND CLIP
  // The update of a used bit is min(lambda_bar, lambda, clip bound) where it
  // differs and min(lambda_bar, clip bound) elsewhere, so the two bounds are
  // taken once per leaf and each bit needs one compare. A differing bit of a
  // new x_ML takes min(old lambda_ML, clip bound).
  // Each lambda_bar is kept as its offset from lambda_ML, which takes the
  // subtractors off the result's flush-dependent select. A fresh context has
  // lambda_ML at INF, so its metrics start at offset zero, and no lambda_bar
  // falls below lambda_ML, so the offsets are unsigned.
  logic signed [CLIP_W-1:0] l2_lam_bound;
  logic signed [MET_W-1:0] l2_old_bound;
  logic [MET_W-1:0] l2_shift;
  logic signed [THRESHOLD_W-1:0] l2_lam_threshold;
  logic signed [THRESHOLD_W-1:0] l2_clip_threshold;
  logic [MET_W-1:0] l2_lam_offset;
  logic [MET_W-1:0] l2_clip_offset;
  logic [MET_W-1:0] l2_old_offset;
  logic [MAX_BITS-1:0][MET_W-1:0] l2_offset;

  assign l2_lam_bound = ($signed(
      CLIP_W'(l2_lam_q)
  ) > l2_clip_bound_q) ? l2_clip_bound_q : CLIP_W'(l2_lam_q);
  assign l2_old_bound = ($signed(
      CLIP_W'(l2_lam_ml_old_q)
  ) > l2_clip_bound_q) ? MET_W'(l2_clip_bound_q) : l2_lam_ml_old_q;

  assign l2_shift = MET_W'(l2_lam_ml_old_q - l2_lam_ml_new_q);
  assign l2_lam_threshold = THRESHOLD_W'(l2_lam_bound) - THRESHOLD_W'(l2_lam_ml_old_q);
  assign l2_clip_threshold = THRESHOLD_W'(l2_clip_bound_q) - THRESHOLD_W'(l2_lam_ml_old_q);
  assign l2_lam_offset = MET_W'(l2_lam_bound) - l2_lam_ml_new_q;
  assign l2_clip_offset = MET_W'(l2_clip_bound_q) - l2_lam_ml_new_q;
  assign l2_old_offset = l2_old_bound - l2_lam_ml_new_q;

  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [MET_W-1:0] current;
      logic [MET_W-1:0] kept;
      logic signed [THRESHOLD_W-1:0] threshold;
      current = fresh_q[l2_ctx_q] ? '0 : lam_bar_offset_q[l2_ctx_q][b];
      kept = current + l2_shift;
      threshold = l2_differs_q[b] ? l2_lam_threshold : l2_clip_threshold;
      if (!l2_used_q[b]) begin
        l2_offset[b] = kept;
      end else if (l2_differs_q[b] && l2_new_ml_q) begin
        l2_offset[b] = l2_old_offset;
      end else if ($signed({2'b00, current}) > threshold) begin
        l2_offset[b] = l2_differs_q[b] ? l2_lam_offset : l2_clip_offset;
      end else begin
        l2_offset[b] = kept;
      end
    end
  end

  // L2 METRIC WRITE
  // The metrics are written one cycle ahead of x_ML and the per-layer
  // maxima. Their next reader is the context's next leaf, at least four
  // cycles later, while the radius must see x_ML and the maxima of a leaf
  // only from the second visit after it.
  logic l2_write;

  assign l2_write = l2_valid_q && !kill_ctx[l2_ctx_q];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (l2_write && l2_ctx_q == CTX_LOCAL_W'(c)) begin
        lam_bar_offset_q[c] <= l2_offset;
      end
    end
  end

  // L2 PER-LAYER MAXIMUM, FIRST LEVELS
  // The maxima are taken over offsets, and lambda_ML is added back in L3.
  logic [MAX_LAYERS-1:0][1:0][MET_W-1:0] l2_pair_max;
  logic [MAX_LAYERS-1:0] l2_layer_used;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int h = 0; h < 2; h++) begin
        logic [MET_W-1:0] masked[4];
        logic [MET_W-1:0] first_max;
        logic [MET_W-1:0] second_max;
        for (int j = 0; j < 4; j++) begin
          masked[j] = l2_used_q[8*l+4*h+j] ? l2_offset[8*l+4*h+j] : '0;
        end
        first_max = (masked[0] > masked[1]) ? masked[0] : masked[1];
        second_max = (masked[2] > masked[3]) ? masked[2] : masked[3];
        l2_pair_max[l][h] = (first_max > second_max) ? first_max : second_max;
      end
      l2_layer_used[l] = (l2_used_q[8*l+:8] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_valid_q <= 1'b0;
    end else begin
      l3_valid_q <= l2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (l2_valid_q) begin
      l3_ctx_q <= l2_ctx_q;
      l3_pair_max_q <= l2_pair_max;
      l3_layer_used_q <= l2_layer_used;
      l3_lam_ml_q <= l2_lam_ml_new_q;
      l3_x_ml_q <= l2_x_ml_q;
      l3_x_ml_bits_q <= l2_x_ml_bits_q;
    end
  end

  // L3 STATE WRITE
  logic l3_write;
  logic [MAX_LAYERS-1:0][MET_W-1:0] l3_layer_max;

  assign l3_write = l3_valid_q && !kill_ctx[l3_ctx_q];

  // A layer without a used bit keeps MET_LOW
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic [MET_W-1:0] largest;
      largest = (l3_pair_max_q[l][0] > l3_pair_max_q[l][1]) ?
          l3_pair_max_q[l][0] : l3_pair_max_q[l][1];
      l3_layer_max[l] = l3_layer_used_q[l] ? l3_lam_ml_q + largest : MET_LOW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '1;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        lam_ml_q[c] <= MET_INF;
        x_ml_q[c] <= '0;
        x_ml_bits_q[c] <= '0;
        layer_max_q[c] <= {MAX_LAYERS{MET_INF}};
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (init_valid && init_ctx == CTX_LOCAL_W'(c)) begin
          fresh_q[c] <= 1'b1;
          lam_ml_q[c] <= MET_INF;
          x_ml_q[c] <= '0;
          x_ml_bits_q[c] <= '0;
          layer_max_q[c] <= {MAX_LAYERS{MET_INF}};
        end else begin
          if (l2_write && l2_ctx_q == CTX_LOCAL_W'(c)) begin
            fresh_q[c]  <= 1'b0;
            lam_ml_q[c] <= l2_lam_ml_new_q;
          end
          if (l3_write && l3_ctx_q == CTX_LOCAL_W'(c)) begin
            x_ml_q[c] <= l3_x_ml_q;
            x_ml_bits_q[c] <= l3_x_ml_bits_q;
            layer_max_q[c] <= l3_layer_max;
          end
        end
      end
    end
  end

  // READ PORTS
  assign radius_x_ml = x_ml_q[radius_ctx];
  assign radius_layer_max = layer_max_q[radius_ctx];
  assign result_x_ml = x_ml_q[result_ctx];
  assign result_erasure = (lam_ml_q[result_ctx] == MET_INF);

  // An erased result ignores the differences, so a fresh context needs no INF here
  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [MET_W-1:0] difference;
      difference = lam_bar_offset_q[result_ctx][b];
      result_diff[b] = (difference[MET_W-1:DIFF_W] != '0) ? '1 : difference[DIFF_W-1:0];
    end
  end

endmodule
