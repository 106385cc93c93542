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
  localparam int HALF_W = DIFF_W / 2;
  localparam int PART_W = HALF_W + GAIN_W + 1;
  localparam int PROD_W = DIFF_W + GAIN_W;
  localparam int MAG_W = 7;
  localparam int BYTES = AXI_DATA_W / 8;
  localparam logic [PART_W-1:0] ROUND_HALF = PART_W'(1) << (PROD_W - DIFF_W - 1);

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

  // STAGE 2: PARTIAL PRODUCTS
  // The 24 x 24 product is split at bit 12 of the difference to fit the cycle, and the
  // rounding constant rides on the low half.
  logic s2_valid;
  side_t s2_side;
  logic [MAG_W-1:0] s2_clip;
  logic [MAX_BITS-1:0][PART_W-1:0] s2_low;
  logic [MAX_BITS-1:0][PART_W-1:0] s2_high;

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
      for (int b = 0; b < MAX_BITS; b++) begin
        s2_low[b]  <= PART_W'(s1_diff[b][HALF_W-1:0] * s1_gain) + ROUND_HALF;
        s2_high[b] <= PART_W'(s1_diff[b][DIFF_W-1:HALF_W] * s1_gain);
      end
    end
  end

  // STAGE 3: ROUND AND CLIP
  logic s3_valid;
  side_t s3_side;
  logic [MAX_BITS-1:0][MAG_W-1:0] s3_mag;
  logic [MAX_BITS-1:0][MAG_W-1:0] mag;

  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      // The rounding shift drops the low half of the product.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PROD_W:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [PROD_W-DIFF_W:0] rounded;
      product = {s2_high[b], HALF_W'(0)} + (PROD_W + 1)'(s2_low[b]);
      rounded = product[PROD_W:DIFF_W];
      if (rounded > (PROD_W - DIFF_W + 1)'(s2_clip)) begin
        mag[b] = s2_clip;
      end else begin
        mag[b] = rounded[MAG_W-1:0];
      end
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
      s3_side <= s2_side;
      s3_mag  <= mag;
    end
  end

  // STAGE 4: LABEL AND PACK
  logic [BYTES-1:0][LLR_W-1:0] pack_data;
  logic [BYTES-1:0] pack_keep;

  always_comb begin
    logic [5:0] offset;
    pack_data = '0;
    offset = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      logic found;
      logic [1:0] level;
      logic [2:0] bits;
      found = 1'b0;
      level = '0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (3'(l) < s3_side.layers && s3_side.perm[l] == 2'(layer)) begin
          found = 1'b1;
          level = 2'(l);
        end
      end
      bits = 3'(bits_per_axis(s3_side.level_mods[level]));
      if (found) begin
        for (int j = 0; j < 2 * bits_per_axis(MOD_QAM256); j++) begin
          logic axis;
          logic [2:0] label_bit;
          logic [3:0] point;
          logic [3:0] label;
          logic hard_bit;
          logic [MAG_W-1:0] magnitude;
          case (s3_side.bit_order)
            2'd0: begin
              axis = (3'(j) >= bits);
              label_bit = axis ? 3'(j) - bits : 3'(j);
            end
            2'd1: begin
              axis = 1'(j);
              label_bit = 3'(j >> 1);
            end
            2'd2: begin
              axis = (3'(j) < bits);
              label_bit = axis ? 3'(j) : 3'(j) - bits;
            end
            default: begin
              axis = !1'(j);
              label_bit = 3'(j >> 1);
            end
          endcase
          point = s3_side.x_ml[level][axis];
          label = point ^ (point >> 1);
          hard_bit = label[2'(bits-3'd1-label_bit)];
          magnitude = s3_mag[{level, axis, label_bit[1:0]}];
          if (4'(j) < {bits, 1'b0} && !s3_side.erasure) begin
            pack_data[5'(offset+6'(j))] = hard_bit ? {1'b0, magnitude} : -{1'b0, magnitude};
          end
        end
        offset = offset + {2'b0, bits, 1'b0};
      end
    end
    pack_keep = '0;
    for (int n = 0; n < BYTES; n++) begin
      pack_keep[n] = (6'(n) < offset);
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
