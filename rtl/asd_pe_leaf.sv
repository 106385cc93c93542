// Leaf-set side pipeline and the soft-output state of the four contexts.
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

    // LEVEL-1 VISIT FROM S4
    input logic        leafset_valid,
    input leafset_in_t leafset,

    // RADIUS READ IN S3
    input  logic [CTX_LOCAL_W-1:0]                 radius_ctx,
    output logic [ MAX_LAYERS-1:0][      1:0][3:0] radius_x_ml,
    output logic [ MAX_LAYERS-1:0][MET_W-1:0]      radius_layer_max,
    output logic [   MAX_BITS-1:0]                 radius_open,

    // RESULT READ
    input  logic [CTX_LOCAL_W-1:0]                  result_ctx,
    output logic [ MAX_LAYERS-1:0][       1:0][3:0] result_x_ml,
    output logic [   MAX_BITS-1:0][DIFF_W-1:0]      result_diff,
    output logic                                    result_erasure
);

  localparam int COMPARE_W = PED_W + 2;
  localparam int PAIRS = MAX_BITS / 2;

  // SOFT STATE
  // lambda_bar is held as its offset from lambda_ML. After a merge every used
  // offset is at most the clip, so PED_W bits hold it. A start writes offset zero
  // with lambda_ML at INF, which reads as lambda_bar at INF.
  logic signed [MET_W-1:0] lambda_ml_q[CTX_PER_PE];
  logic [CTX_PER_PE-1:0][MAX_BITS-1:0][PED_W-1:0] offset_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] x_ml_q[CTX_PER_PE];
  logic [MAX_LAYERS-1:0][MET_W-1:0] layer_max_q[CTX_PER_PE];
  logic [MAX_BITS-1:0] open_q[CTX_PER_PE];

  // LEAF SET, L1 TO L4
  logic [CTX_LOCAL_W-1:0] state_ctx;
  logic l5_valid;
  leafset_merge_t l5_set;

  asd_pe_leafset u_leafset (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_ctx       (kill_ctx),
      .leafset_valid  (leafset_valid),
      .leafset        (leafset),
      .state_ctx      (state_ctx),
      .state_lambda_ml(lambda_ml_q[state_ctx]),
      .resolved_valid (l5_valid),
      .resolved       (l5_set)
  );

  // L5 DIFFERING BITS
  // x_ML of the context is the one before the merge, and the level-0 part of the
  // merge sees the new x_ML, which only changes the new-ML branch.
  logic [MAX_LAYERS-1:0][1:0][3:0] l5_x_ml_old;
  logic [MAX_BITS-1:0] l5_differs;
  logic [MAX_BITS-1:0][PED_W-1:0] l5_offset_old;

  assign l5_x_ml_old = x_ml_q[l5_set.ctx];
  assign l5_differs = label_bits(l5_set.labels ^ l5_x_ml_old, l5_set.level_mods);
  assign l5_offset_old = offset_q[l5_set.ctx];

  // L5 BOUNDS AND LIMITS
  // Both branches take min(A + shift, limit) per bit, with A the old offset (zero for a
  // differing bit of a new x_ML) and shift zero when lambda_ML is kept. A + shift is the
  // smaller one exactly when A is at most the bound of the bit's class, which is the
  // limit less the shift. The results lie between zero and the clip, so the sums are
  // formed modulo 2^PED_W and the bounds are clamped to PED_W + 2 bits.
  function automatic logic signed [COMPARE_W-1:0] clamp(logic signed [RADIUS_W-1:0] threshold);
    if (threshold < 0) return '1;
    if (threshold > RADIUS_W'(1 << PED_W)) return COMPARE_W'(1 << PED_W);
    return COMPARE_W'(threshold);
  endfunction

  logic [PED_W-1:0] l5_shift;
  logic signed [COMPARE_W-1:0] l5_clip_bound;
  logic signed [COMPARE_W-1:0] l5_threshold;
  logic signed [COMPARE_W-1:0] l5_bound_upper[2];  // same label bit, differing
  logic [PED_W-1:0] l5_limit_upper[2];
  logic signed [COMPARE_W-1:0] l5_bound_flip[8][2];
  logic [PED_W-1:0] l5_limit_flip[8][2];

  assign l5_shift = l5_set.new_ml ? PED_W'(l5_set.shift) : '0;
  assign l5_clip_bound = $signed({2'b00, l5_set.clip});
  assign l5_threshold = clamp(l5_set.replace_threshold);
  assign l5_bound_upper[0] = l5_set.new_ml ? l5_threshold : l5_clip_bound;
  assign l5_limit_upper[0] = l5_set.clip;
  assign l5_bound_upper[1] = l5_set.new_ml ? l5_threshold : $signed({2'b00, l5_set.keep_cap});
  assign l5_limit_upper[1] = l5_set.new_ml ? l5_set.clip : l5_set.keep_cap;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      logic open;
      logic signed [COMPARE_W-1:0] replace_bound;
      logic [PED_W-1:0] replace_limit;
      logic [PED_W-1:0] keep_limit;
      open = !l5_set.flip_over[k];
      replace_bound = open ? clamp($signed(l5_set.replace_threshold_flip[k])) : l5_threshold;
      replace_limit = open ? PED_W'(l5_set.replace_threshold_flip[k]) + PED_W'(l5_set.shift) :
          l5_set.clip;
      keep_limit = open ? l5_set.keep_cap_flip[k] : l5_set.clip;
      l5_bound_flip[k][0] = l5_set.new_ml ? replace_bound : $signed({2'b00, keep_limit});
      l5_limit_flip[k][0] = l5_set.new_ml ? replace_limit : keep_limit;
      l5_bound_flip[k][1] = l5_set.new_ml ? replace_bound : $signed({2'b00, l5_set.keep_cap});
      l5_limit_flip[k][1] = l5_set.new_ml ? replace_limit : l5_set.keep_cap;
    end
  end

  // L5 MERGE
  // After a merge no used offset is above the clip, so a bit is open when its offset
  // equals the clip.
  logic [MAX_BITS-1:0][PED_W-1:0] l5_offset;
  logic [MAX_BITS-1:0] l5_open;

  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [PED_W-1:0] start;
      logic signed [COMPARE_W-1:0] bound;
      logic [PED_W-1:0] limit;
      start = (l5_set.new_ml && l5_differs[b]) ? '0 : l5_offset_old[b];
      if (b < 8) begin
        bound = l5_bound_flip[b%8][l5_differs[b]];
        limit = l5_limit_flip[b%8][l5_differs[b]];
      end else begin
        bound = l5_bound_upper[l5_differs[b]];
        limit = l5_limit_upper[l5_differs[b]];
      end
      if (!l5_set.used[b]) begin
        l5_offset[b] = l5_offset_old[b];
      end else if ($signed({2'b00, start}) <= bound) begin
        l5_offset[b] = start + l5_shift;
      end else begin
        l5_offset[b] = limit;
      end
      l5_open[b] = !l5_set.used[b] || (l5_offset[b] == l5_set.clip);
    end
  end

  // L5 PAIR MAXIMA
  logic [PAIRS-1:0][PED_W-1:0] l5_pair_max;
  logic [MAX_LAYERS-1:0] l5_level_used;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      logic [PED_W-1:0] first;
      logic [PED_W-1:0] second;
      first = l5_set.used[2*p] ? l5_offset[2*p] : '0;
      second = l5_set.used[2*p+1] ? l5_offset[2*p+1] : '0;
      l5_pair_max[p] = (first > second) ? first : second;
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      l5_level_used[l] = (l5_set.used[8*l+:8] != '0);
    end
  end

  // L5 METRIC WRITE
  // The metrics are written a cycle ahead of x_ML, the maxima and the open bits.
  // The context's next leaf set reads them four cycles later at the earliest.
  logic l5_write;

  assign l5_write = l5_valid && !kill_ctx[l5_set.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        lambda_ml_q[c] <= MET_INF;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (init_valid && init_ctx == CTX_LOCAL_W'(c)) begin
          lambda_ml_q[c] <= MET_INF;
        end else if (l5_write && l5_set.ctx == CTX_LOCAL_W'(c)) begin
          lambda_ml_q[c] <= l5_set.lambda_ml;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (init_valid && init_ctx == CTX_LOCAL_W'(c)) begin
        offset_q[c] <= '0;
      end else if (l5_write && l5_set.ctx == CTX_LOCAL_W'(c)) begin
        offset_q[c] <= l5_offset;
      end
    end
  end

  logic l6_valid_q;
  logic [CTX_LOCAL_W-1:0] l6_ctx_q;
  logic signed [MET_W-1:0] l6_lambda_ml_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] l6_x_ml_q;
  logic [PAIRS-1:0][PED_W-1:0] l6_pair_max_q;
  logic [MAX_LAYERS-1:0] l6_level_used_q;
  logic [MAX_BITS-1:0] l6_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l6_valid_q <= 1'b0;
    end else begin
      l6_valid_q <= l5_write;
    end
  end

  always_ff @(posedge clk) begin
    if (l5_valid) begin
      l6_ctx_q <= l5_set.ctx;
      l6_lambda_ml_q <= l5_set.lambda_ml;
      l6_x_ml_q <= l5_set.new_ml ? l5_set.labels : l5_x_ml_old;
      l6_pair_max_q <= l5_pair_max;
      l6_level_used_q <= l5_level_used;
      l6_open_q <= l5_open;
    end
  end

  // L6 PER-LAYER MAXIMA
  // The four pair maxima of a level are compared all at once. A level without a used
  // bit keeps MET_LOW.
  logic [MAX_LAYERS-1:0][MET_W-1:0] l6_layer_max;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic [3:0][PED_W-1:0] value;
      logic [3:0] largest;
      logic [PED_W-1:0] maximum;
      value   = l6_pair_max_q[4*l+:4];
      largest = '1;
      for (int i = 0; i < 4; i++) begin
        for (int k = i + 1; k < 4; k++) begin
          if (value[k] > value[i]) begin
            largest[i] = 1'b0;
          end else begin
            largest[k] = 1'b0;
          end
        end
      end
      maximum = '0;
      for (int i = 0; i < 4; i++) begin
        maximum = maximum | ({PED_W{largest[i]}} & value[i]);
      end
      l6_layer_max[l] = l6_level_used_q[l] ? l6_lambda_ml_q + MET_W'(maximum) : MET_LOW;
    end
  end

  // L6 RADIUS-SIDE WRITE
  logic l6_write;

  assign l6_write = l6_valid_q && !kill_ctx[l6_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        x_ml_q[c] <= '0;
        layer_max_q[c] <= {MAX_LAYERS{MET_INF}};
        open_q[c] <= '1;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (init_valid && init_ctx == CTX_LOCAL_W'(c)) begin
          x_ml_q[c] <= '0;
          layer_max_q[c] <= {MAX_LAYERS{MET_INF}};
          open_q[c] <= '1;
        end else if (l6_write && l6_ctx_q == CTX_LOCAL_W'(c)) begin
          x_ml_q[c] <= l6_x_ml_q;
          layer_max_q[c] <= l6_layer_max;
          open_q[c] <= l6_open_q;
        end
      end
    end
  end

  // READ PORTS
  assign radius_x_ml = x_ml_q[radius_ctx];
  assign radius_layer_max = layer_max_q[radius_ctx];
  assign radius_open = open_q[radius_ctx];
  assign result_x_ml = x_ml_q[result_ctx];
  assign result_erasure = (lambda_ml_q[result_ctx] == MET_INF);

  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [PED_W-1:0] difference;
      difference = offset_q[result_ctx][b];
      result_diff[b] = (difference[PED_W-1:DIFF_W] != '0) ? '1 : difference[DIFF_W-1:0];
    end
  end

endmodule
