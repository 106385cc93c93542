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
  localparam int SUM_W = DIFF_W + 9;  // product modulo 2^33
  localparam int ROUND_BIT = DIFF_W - 1;
  localparam int HIGH_W = SUM_W - ROUND_BIT;  // sum bits from the rounding bit up
  localparam int SHORT_W = 16;  // narrower operand of a non-saturating product
  localparam int DIGITS = SHORT_W / 2 + 1;  // radix-4 digits of the narrower operand
  localparam int ROWS = DIGITS + 1;
  localparam int CSA_LEVELS = 5;
  localparam int MAG_W = 7;
  localparam int BYTES = AXI_DATA_W / 8;

  // Rows left after each carry-save level, and the 3:2 groups taken at each level
  localparam int LEVEL_ROWS[CSA_LEVELS+1] = '{10, 7, 5, 4, 3, 2};
  localparam int LEVEL_GROUPS[CSA_LEVELS] = '{3, 2, 1, 1, 1};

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

  // STAGE 2: PRODUCTS
  // A product whose operands have bit lengths summing to 33 or more is at least 2^31 and
  // saturates, which the leading-one test below catches. Every other product is below
  // 2^32 and has one operand of at most 16 bits: g when the gain is below 2^16, else d.
  // That operand is Booth-coded and the sum is formed modulo 2^33, which is then exact.
  // Only the carry into the rounding bit is kept from the low 23 bits, by a ripple chain
  // that fits the cycle.
  logic s2_valid;
  side_t s2_side;
  logic [MAG_W-1:0] s2_clip;
  logic [MAX_BITS-1:0][HIGH_W-1:0] s2_sum;
  logic [MAX_BITS-1:0][HIGH_W-1:0] s2_carry;
  logic [MAX_BITS-1:0] s2_carry_in;
  logic [MAX_BITS-1:0] s2_saturate;
  logic [GAIN_W-1:0] gain_above;  // bit k: the gain has a set bit at k or higher
  logic gain_long;
  logic [MAX_BITS-1:0][HIGH_W-1:0] sum_high;
  logic [MAX_BITS-1:0][HIGH_W-1:0] carry_high;
  logic [MAX_BITS-1:0] carry_in;
  logic [MAX_BITS-1:0] saturate;

  always_comb begin
    gain_above[GAIN_W-1] = s1_gain[GAIN_W-1];
    for (int k = GAIN_W - 2; k >= 0; k--) begin
      gain_above[k] = gain_above[k+1] || s1_gain[k];
    end
    gain_long = gain_above[SHORT_W];
  end

  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      logic [SHORT_W-1:0] short_operand;
      logic [DIFF_W-1:0] long_operand;
      logic [SHORT_W+2:0] padded;
      logic [SUM_W-1:0] tree[CSA_LEVELS+1][ROWS];
      logic carry;

      // Booth rows and their negation bits, with the rounding half in the last row
      short_operand = gain_long ? s1_diff[b][SHORT_W-1:0] : s1_gain[SHORT_W-1:0];
      long_operand = gain_long ? s1_gain : s1_diff[b];
      padded = {2'b00, short_operand, 1'b0};
      tree = '{default: '0};
      tree[0][ROWS-1][ROUND_BIT] = 1'b1;
      for (int k = 0; k < DIGITS; k++) begin
        logic [2:0] triple;
        logic one;
        logic two;
        logic negative;
        logic [GAIN_W:0] multiple;
        triple = padded[2*k+:3];
        one = triple[1] ^ triple[0];
        two = (triple == 3'b011) || (triple == 3'b100);
        negative = triple[2] && (triple != 3'b111);
        multiple = one ? {1'b0, long_operand} : (two ? {long_operand, 1'b0} : '0);
        tree[0][k] = (SUM_W'(multiple) ^ {SUM_W{negative}}) << (2 * k);
        tree[0][ROWS-1][2*k] = negative;
      end

      // Carry-save reduction to two rows
      for (int level = 0; level < CSA_LEVELS; level++) begin
        for (int group = 0; group < LEVEL_GROUPS[level]; group++) begin
          logic [SUM_W-1:0] x;
          logic [SUM_W-1:0] y;
          logic [SUM_W-1:0] z;
          x = tree[level][3*group];
          y = tree[level][3*group+1];
          z = tree[level][3*group+2];
          tree[level+1][2*group] = x ^ y ^ z;
          tree[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
        end
        for (int row = 3 * LEVEL_GROUPS[level]; row < LEVEL_ROWS[level]; row++) begin
          tree[level+1][row-LEVEL_GROUPS[level]] = tree[level][row];
        end
      end

      carry = 1'b0;
      for (int i = 0; i < ROUND_BIT; i++) begin
        logic x;
        logic y;
        x = tree[CSA_LEVELS][0][i];
        y = tree[CSA_LEVELS][1][i];
        carry = (x && y) || (x && carry) || (y && carry);
      end
      sum_high[b]   = tree[CSA_LEVELS][0][SUM_W-1:ROUND_BIT];
      carry_high[b] = tree[CSA_LEVELS][1][SUM_W-1:ROUND_BIT];
      carry_in[b]   = carry;

      // Bit lengths summing to 33 or more give a product of at least 2^31
      saturate[b]   = 1'b0;
      for (int i = SUM_W - 1 - GAIN_W; i < DIFF_W; i++) begin
        saturate[b] = saturate[b] || (s1_diff[b][i] && gain_above[SUM_W-2-i]);
      end
    end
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
      s2_sum <= sum_high;
      s2_carry <= carry_high;
      s2_carry_in <= carry_in;
      s2_saturate <= saturate;
    end
  end

  // STAGE 3: ROUND, CLIP AND SIGN
  logic s3_valid;
  pack_side_t s3_side;
  logic [MAX_BITS-1:0][LLR_W-1:0] s3_llr;
  logic [MAX_BITS-1:0][LLR_W-1:0] llr;

  always_comb begin
    for (int b = 0; b < MAX_BITS; b++) begin
      // The rounding bit itself is dropped by the shift.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [HIGH_W-1:0] high;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [HIGH_W-2:0] rounded;
      logic [MAG_W-1:0] magnitude;
      logic [1:0] level;
      logic axis;
      logic [1:0] label_bit;
      logic [2:0] bits;
      logic [3:0] point;
      logic [3:0] label;
      logic hard_bit;
      high = s2_sum[b] + s2_carry[b] + HIGH_W'(s2_carry_in[b]);
      rounded = high[HIGH_W-1:1];
      if (s2_saturate[b] || rounded > (HIGH_W - 1)'(s2_clip)) begin
        magnitude = s2_clip;
      end else begin
        magnitude = rounded[MAG_W-1:0];
      end

      // Hard decision of the label bit
      {level, axis, label_bit} = 5'(b);
      bits = 3'(bits_per_axis(s2_side.level_mods[level]));
      point = s2_side.x_ml[level][axis];
      label = point ^ (point >> 1);
      hard_bit = label[2'(bits-3'd1-{1'b0, label_bit})];
      llr[b] = hard_bit ? {1'b0, magnitude} : -{1'b0, magnitude};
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
      s3_llr <= llr;
    end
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
