// Merge of a resolved leaf set into the lambda_bar offsets of its context, in L5.
module asd_pe_leaf_merge
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    // RESOLVED SET AND OLD STATE
    input leaf_merge_in_t l5_set,
    input logic [MAX_LAYERS-1:0][1:0][3:0] l5_x_ml_old,
    input logic [MAX_BITS-1:0][PED_W-1:0] l5_offset_old,

    // MERGED OFFSETS
    output logic [MAX_BITS-1:0][PED_W-1:0] l5_offset
);

  localparam int COMPARE_W = PED_W + 2;

  // L5 DIFFERING BITS
  // x_ML of the context is the one before the merge, and the level-0 part of the
  // merge sees the new x_ML, which only changes the new-ML branch.
  logic [MAX_BITS-1:0] l5_differs;

  assign l5_differs = label_bits(l5_set.labels ^ l5_x_ml_old, l5_set.level_mods);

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
  // Both outcomes of the label compare are formed for every bit and the differing bit selects
  // between them last, because the compare is the latest input of a bit's merge.
  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [1:0][PED_W-1:0] merged;
      for (int d = 0; d < 2; d++) begin
        logic [PED_W-1:0] start;
        logic signed [COMPARE_W-1:0] bound;
        logic [PED_W-1:0] limit;
        start = (l5_set.new_ml && d == 1) ? '0 : l5_offset_old[b];
        if (b < 8) begin
          bound = l5_bound_flip[b%8][d];
          limit = l5_limit_flip[b%8][d];
        end else begin
          bound = l5_bound_upper[d];
          limit = l5_limit_upper[d];
        end
        merged[d] = ($signed({2'b00, start}) <= bound) ? start + l5_shift : limit;
      end
      l5_offset[b] = !l5_set.used[b] ? l5_offset_old[b] : merged[l5_differs[b]];
    end
  end

endmodule
