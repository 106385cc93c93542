// LLR unit: scales, rounds, clips, labels and packs one search result per cycle.
module asd_llr
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the LLR fields of the configuration snapshot are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    pe_llr_result_valid,
    input  result_t pe_llr_result,
    output logic    pe_llr_result_ready,

    output logic                llr_regs_nodes_valid,
    output logic [BUDGET_W-1:0] llr_regs_nodes,

    output logic      llr_egr_word_valid,
    output llr_word_t llr_egr_word
);

  localparam int GAIN_W = INV_NOISE_W + 8;  // 1/sigma^2 times scale, LSB 2^-8
  localparam int SHORT_W = 16;  // a gain below 2^SHORT_W is the Booth-coded operand
  localparam int MAG_W = 7;
  localparam int BYTES = AXI_DATA_W / 8;

  typedef logic [MAX_LAYERS-1:0][1:0][3:0] point_vec_t;

  // Fields that ride along with the arithmetic
  typedef struct packed {
    re_seq_t seq;
    sym_tag_t tag;
    re_index_t k;
    logic erasure;
    logic last;
    logic [2:0] layers;
    mod_e [MAX_LAYERS-1:0] level_mods;
    point_vec_t x_ml;
    perm_t perm;
    logic [1:0] bit_order;
  } side_t;

  // The hard decisions are taken in stage 3, so x_ml stops there.
  typedef struct packed {
    re_seq_t seq;
    sym_tag_t tag;
    re_index_t k;
    logic erasure;
    logic last;
    logic [2:0] layers;
    mod_e [MAX_LAYERS-1:0] level_mods;
    perm_t perm;
    logic [1:0] bit_order;
  } pack_side_t;

  // STAGE 1: GAIN
  logic s1_valid;
  side_t s1_side;
  logic [GAIN_W-1:0] s1_gain;
  logic [MAG_W-1:0] s1_clip;
  logic [MAX_BITS-1:0][DIFF_W-1:0] s1_diff;

  logic [7:0] in_scale;
  logic [MAG_W-1:0] in_clip;
  logic [K_W:0] in_count;
  side_t in_side;

  logic s1_ready_q;

  assign pe_llr_result_ready = s1_ready_q;
  assign llr_regs_nodes_valid = pe_llr_result_valid && pe_llr_result_ready;
  assign llr_regs_nodes = pe_llr_result.nodes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_ready_q <= 1'b0;
    end else begin
      s1_ready_q <= 1'b1;
    end
  end

  always_comb begin
    in_scale = tim_sym_table[pe_llr_result.tag].cfg.llr_scale;
    in_clip = tim_sym_table[pe_llr_result.tag].cfg.llr_clip;
    in_count = tim_sym_table[pe_llr_result.tag].cfg.re_count;
    in_side.seq = pe_llr_result.seq;
    in_side.tag = pe_llr_result.tag;
    in_side.k = pe_llr_result.k;
    in_side.erasure = pe_llr_result.erasure;
    in_side.last = ({1'b0, pe_llr_result.k} == in_count - 1'b1);
    in_side.layers = pe_llr_result.layers;
    in_side.level_mods = pe_llr_result.level_mods;
    in_side.x_ml = pe_llr_result.x_ml;
    in_side.perm = pe_llr_result.perm;
    in_side.bit_order = tim_sym_table[pe_llr_result.tag].cfg.bit_order;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= pe_llr_result_valid && pe_llr_result_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (pe_llr_result_valid) begin
      s1_side <= in_side;
      s1_gain <= pe_llr_result.inv_noise * in_scale;
      s1_clip <= in_clip;
      s1_diff <= pe_llr_result.diff;
    end
  end

  // STAGE 2: GAIN PREFIX AND SIDE FIELDS
  logic s2_valid;
  side_t s2_side;
  logic [MAG_W-1:0] s2_clip;
  logic [GAIN_W-1:0] gain_above;  // bit k: the gain has a set bit at k or higher
  logic gain_long;

  always_comb begin
    gain_above[GAIN_W-1] = s1_gain[GAIN_W-1];
    for (int k = GAIN_W - 2; k >= 0; k--) begin
      gain_above[k] = gain_above[k+1] || s1_gain[k];
    end
    gain_long = gain_above[SHORT_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_side <= s1_side;
      s2_clip <= s1_clip;
    end
  end

  // STAGE 3: HARD DECISIONS AND LANES
  logic s3_valid;
  pack_side_t s3_side;
  logic [MAX_BITS-1:0][LLR_W-1:0] s3_llr;
  logic [MAX_BITS-1:0] hard_bit;

  // Hard decision of each label bit
  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [1:0] level;
      logic axis;
      logic [1:0] label_bit;
      logic [2:0] bits;
      logic [3:0] point;
      logic [3:0] label;
      {level, axis, label_bit} = 5'(b);
      bits = 3'(bits_per_axis(s2_side.level_mods[level]));
      point = s2_side.x_ml[level][axis];
      label = point ^ (point >> 1);
      hard_bit[b] = label[2'(bits-3'd1-{1'b0, label_bit})];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_side.seq <= s2_side.seq;
      s3_side.tag <= s2_side.tag;
      s3_side.k <= s2_side.k;
      s3_side.erasure <= s2_side.erasure;
      s3_side.last <= s2_side.last;
      s3_side.layers <= s2_side.layers;
      s3_side.level_mods <= s2_side.level_mods;
      s3_side.perm <= s2_side.perm;
      s3_side.bit_order <= s2_side.bit_order;
    end
  end

  // LANES
  // Stages 2 and 3 of every LLR, one lane each
  for (genvar b = 0; b < MAX_BITS; b++) begin : g_lane
    asd_llr_lane u_lane (
        .clk        (clk),
        .s1_valid   (s1_valid),
        .s1_gain    (s1_gain),
        .gain_above (gain_above),
        .gain_long  (gain_long),
        .s1_diff    (s1_diff[b]),
        .s2_valid   (s2_valid),
        .s2_clip    (s2_clip),
        .s2_hard_bit(hard_bit[b]),
        .s3_llr     (s3_llr[b])
    );
  end

  // STAGE 4: LABEL AND PACK
  // Each byte finds its original layer from the running layer offsets and then reads one of
  // the 32 signed LLRs.
  localparam int OFFSET_W = $clog2(BYTES + 1);

  logic [MAX_LAYERS-1:0][1:0] layer_level;  // sorted level holding each original layer
  logic [MAX_LAYERS:0][OFFSET_W-1:0] layer_offset;
  logic [BYTES-1:0][LLR_W-1:0] pack_data;
  logic [BYTES-1:0] pack_keep;

  always_comb begin
    logic [OFFSET_W-1:0] offset;
    offset = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      logic found;
      layer_offset[layer] = offset;
      found = 1'b0;
      layer_level[layer] = '0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (3'(l) < s3_side.layers && s3_side.perm[l] == 2'(layer)) begin
          found = 1'b1;
          layer_level[layer] = 2'(l);
        end
      end
      if (found) begin
        offset = offset + OFFSET_W'(2 * bits_per_axis(s3_side.level_mods[layer_level[layer]]));
      end
    end
    layer_offset[MAX_LAYERS] = offset;
  end

  always_comb begin
    for (int n = 0; n < BYTES; n++) begin
      logic [1:0] layer;
      logic [1:0] level;
      logic [2:0] bits;
      logic [2:0] j;
      logic axis;
      logic [1:0] label_bit;
      layer = '0;
      for (int k = 1; k < MAX_LAYERS; k++) begin
        if (OFFSET_W'(n) >= layer_offset[k]) begin
          layer = 2'(k);
        end
      end
      j = 3'(OFFSET_W'(n) - layer_offset[layer]);
      level = layer_level[layer];
      bits = 3'(bits_per_axis(s3_side.level_mods[level]));
      case (s3_side.bit_order)
        2'd0: begin
          axis = (j >= bits);
          label_bit = 2'(axis ? j - bits : j);
        end
        2'd1: begin
          axis = j[0];
          label_bit = 2'(j >> 1);
        end
        2'd2: begin
          axis = (j < bits);
          label_bit = 2'(axis ? j : j - bits);
        end
        default: begin
          axis = !j[0];
          label_bit = 2'(j >> 1);
        end
      endcase
      pack_keep[n] = OFFSET_W'(n) < layer_offset[MAX_LAYERS];
      pack_data[n] = (pack_keep[n] && !s3_side.erasure) ? s3_llr[{level, axis, label_bit}] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_egr_word_valid <= 1'b0;
    end else begin
      llr_egr_word_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      llr_egr_word.seq <= s3_side.seq;
      llr_egr_word.tag <= s3_side.tag;
      llr_egr_word.k <= s3_side.k;
      llr_egr_word.erasure <= s3_side.erasure;
      llr_egr_word.last <= s3_side.last;
      llr_egr_word.keep <= pack_keep;
      llr_egr_word.data <= pack_data;
    end
  end

endmodule
