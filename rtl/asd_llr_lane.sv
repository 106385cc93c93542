// One LLR lane: product, round, clip and sign of one metric difference.
module asd_llr_lane
  import asd_pkg::*;
#(
    localparam int GAIN_W = INV_NOISE_W + 8,  // 1/sigma^2 times scale, LSB 2^-8
    localparam int MAG_W  = 7
) (
    input logic clk,

    input logic              s1_valid,
    input logic [GAIN_W-1:0] s1_gain,
    input logic [GAIN_W-1:0] gain_above,  // bit k: the gain has a set bit at k or higher
    input logic              gain_long,   // the gain is 2^16 or more
    input logic [DIFF_W-1:0] s1_diff,

    input logic             s2_valid,
    input logic [MAG_W-1:0] s2_clip,
    input logic             s2_hard_bit,

    output logic [LLR_W-1:0] s3_llr
);

  localparam int SUM_W = DIFF_W + 9;  // product modulo 2^33
  localparam int ROUND_BIT = DIFF_W - 1;
  localparam int HIGH_W = SUM_W - ROUND_BIT;  // sum bits from the rounding bit up
  localparam int SHORT_W = 16;  // narrower operand of a non-saturating product
  localparam int DIGITS = SHORT_W / 2 + 1;  // radix-4 digits of the narrower operand
  localparam int ROWS = DIGITS + 1;
  localparam int CSA_LEVELS = 5;

  // Rows left after each carry-save level, and the 3:2 groups taken at each level
  localparam int LEVEL_ROWS[CSA_LEVELS+1] = '{10, 7, 5, 4, 3, 2};
  localparam int LEVEL_GROUPS[CSA_LEVELS] = '{3, 2, 1, 1, 1};

  // Sum of the -2^(2k+25) terms that replace the sign extension of every Booth row
  function automatic logic [SUM_W-1:0] sign_constant();
    logic [SUM_W-1:0] total;
    total = '0;
    for (int k = 0; k < DIGITS; k++) begin
      if (2 * k + GAIN_W + 1 < SUM_W) begin
        total -= SUM_W'(1) << (2 * k + GAIN_W + 1);
      end
    end
    return total;
  endfunction

  localparam logic [SUM_W-1:0] SIGN_CONSTANT = sign_constant();

  // STAGE 2: PRODUCT
  // A product whose operands have bit lengths summing to 33 or more is at least 2^31 and
  // saturates, which the leading-one test below catches. Every other product is below
  // 2^32 and has one operand of at most 16 bits: g when the gain is below 2^16, else d.
  // That operand is Booth-coded and the sum is formed modulo 2^33, which is then exact.
  // Only the carry into the rounding bit is kept from the low 23 bits, by a ripple chain
  // that fits the cycle.
  logic [HIGH_W-1:0] s2_sum;
  logic [HIGH_W-1:0] s2_carry;
  logic s2_carry_in;
  logic s2_saturate;
  logic [HIGH_W-1:0] sum_high;
  logic [HIGH_W-1:0] carry_high;
  logic carry_in;
  logic saturate;

  always_comb begin
    logic [SHORT_W-1:0] short_operand;
    logic [DIFF_W-1:0] long_operand;
    logic [SHORT_W+2:0] padded;
    logic [SUM_W-1:0] tree[CSA_LEVELS+1][ROWS];
    logic carry;

    // Booth rows and their negation bits, with the rounding half in the last row
    // The sign extension of each row is replaced by ~negative above its top bit. The
    // -2^(2k+25) terms this leaves are added once as SIGN_CONSTANT in the last row, whose
    // bits (25, 26, 28, 30, 32) are clear of the negation and rounding bits.
    short_operand = gain_long ? s1_diff[SHORT_W-1:0] : s1_gain[SHORT_W-1:0];
    long_operand = gain_long ? s1_gain : s1_diff;
    padded = {2'b00, short_operand, 1'b0};
    tree = '{default: '0};
    tree[0][ROWS-1] = SIGN_CONSTANT;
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
      tree[0][k] = SUM_W'(multiple ^ {(GAIN_W + 1) {negative}}) << (2 * k);
      if (2 * k + GAIN_W + 1 < SUM_W) begin
        tree[0][k][2*k+GAIN_W+1] = !negative;
      end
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
    sum_high   = tree[CSA_LEVELS][0][SUM_W-1:ROUND_BIT];
    carry_high = tree[CSA_LEVELS][1][SUM_W-1:ROUND_BIT];
    carry_in   = carry;

    // Bit lengths summing to 33 or more give a product of at least 2^31
    saturate   = 1'b0;
    for (int i = SUM_W - 1 - GAIN_W; i < DIFF_W; i++) begin
      saturate = saturate || (s1_diff[i] && gain_above[SUM_W-2-i]);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_sum <= sum_high;
      s2_carry <= carry_high;
      s2_carry_in <= carry_in;
      s2_saturate <= saturate;
    end
  end

  // STAGE 3: ROUND, CLIP AND SIGN
  logic [LLR_W-1:0] llr;

  always_comb begin
    // The rounding bit itself is dropped by the shift.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HIGH_W-1:0] high;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [HIGH_W-2:0] rounded;
    logic [ MAG_W-1:0] magnitude;
    high = s2_sum + s2_carry + HIGH_W'(s2_carry_in);
    rounded = high[HIGH_W-1:1];
    if (s2_saturate || rounded > (HIGH_W - 1)'(s2_clip)) begin
      magnitude = s2_clip;
    end else begin
      magnitude = rounded[MAG_W-1:0];
    end
    llr = s2_hard_bit ? {1'b0, magnitude} : -{1'b0, magnitude};
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_llr <= llr;
    end
  end

endmodule
