// Q^H y products and sums of the rotation unit.
module asd_rotate_mac
  import asd_pkg::*;
#(
    localparam int PRE_W = IQ_W + 1  // pre-added sample operand
) (
    input logic clk,
    input logic rst_n,

    input  logic                                sample_load,   // R_k + 3
    input  logic    [ MAX_PORTS-1:0][ IQ_W-1:0] sample_b,      // y.q
    input  logic    [ MAX_PORTS-1:0][PRE_W-1:0] sample_minus,  // y.i - y.q
    input  logic    [ MAX_PORTS-1:0][PRE_W-1:0] sample_plus,   // y.i + y.q
    input  logic                                mac_first,     // R_k + 4
    input  logic                                mac_second,    // R_k + 5
    input  qh_row_t [MAX_LAYERS-1:0]            set_qh,
    output yt_t     [MAX_LAYERS-1:0]            mac_y          // on R_k + 8
);

  localparam int HALF_LEVELS = MAX_LAYERS / 2;
  localparam int PRE_DIGITS = (PRE_W + 1) / 2;  // radix-4 digits of a pre-added sample
  localparam int B_DIGITS = (IQ_W + 1) / 2;
  localparam int ACC_W = 36;  // eight products
  localparam int SUM_W = 37;  // sixteen products and the rounding constant
  localparam int ROUND_SHIFT = 15;  // LSB 2^-27 to 2^-12

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [PRE_DIGITS-1:0] pre_digits_t;
  typedef digit_t [B_DIGITS-1:0] b_digits_t;

  // The sign of every partial product is inverted and its weight subtracted once as a constant,
  // so no row is sign-extended across the tree.
  function automatic acc_t row_offset(input int multiplicand_w, input int digits);
    acc_t offset;
    offset = '0;
    for (int digit = 0; digit < digits; digit++) begin
      offset -= acc_t'(1) <<< (multiplicand_w + 2 * digit);
    end
    return offset;
  endfunction

  localparam acc_t PRE_OFFSET = acc_t'(MAX_PORTS) * row_offset(QH_W, PRE_DIGITS);
  localparam acc_t B_OFFSET = acc_t'(MAX_PORTS) * row_offset(
      PRE_W, B_DIGITS
  ) + (acc_t'(1) <<< (ROUND_SHIFT - 1));

  function automatic digit_t booth_digit(input logic [2:0] bits);
    digit_t digit;
    digit.neg = bits[2];
    digit.one = bits[1] ^ bits[0];
    digit.two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
    return digit;
  endfunction

  function automatic logic [QH_W:0] select_qh(input digit_t digit, input logic [QH_W-1:0] value);
    logic [QH_W:0] multiple;
    multiple = ({(QH_W + 1) {digit.one}} & {value[QH_W-1], value}) |
        ({(QH_W + 1) {digit.two}} & {value, 1'b0});
    multiple ^= {(QH_W + 1) {digit.neg}};
    return {~multiple[QH_W], multiple[QH_W-1:0]};
  endfunction

  function automatic logic [PRE_W:0] select_diff(input digit_t digit,
                                                 input logic [PRE_W-1:0] value);
    logic [PRE_W:0] multiple;
    multiple = ({(PRE_W + 1) {digit.one}} & {value[PRE_W-1], value}) |
        ({(PRE_W + 1) {digit.two}} & {value, 1'b0});
    multiple ^= {(PRE_W + 1) {digit.neg}};
    return {~multiple[PRE_W], multiple[PRE_W-1:0]};
  endfunction

  function automatic logic signed [YT_W-1:0] saturate_yt(input sum_t value);
    sum_t shifted;
    shifted = value >>> ROUND_SHIFT;
    if (shifted > SUM_W'((1 <<< (YT_W - 1)) - 1)) begin
      return YT_W'((1 <<< (YT_W - 1)) - 1);
    end else if (shifted < -SUM_W'(1 <<< (YT_W - 1))) begin
      return YT_W'(-(1 <<< (YT_W - 1)));
    end
    return YT_W'(shifted);
  endfunction

  // SAMPLE RECODING
  // Radix-4 Booth digits of the three sample operands, shared by every level. The digits are
  // registered and held for the two product cycles. Registering the samples instead lets the
  // mapper fold the recoding into every partial-product gate, which loads each sample bit with
  // about a hundred gates.
  pre_digits_t [MAX_PORTS-1:0] minus_digits;
  pre_digits_t [MAX_PORTS-1:0] plus_digits;
  b_digits_t   [MAX_PORTS-1:0] b_digits;

  always_ff @(posedge clk) begin
    if (sample_load) begin
      for (int port = 0; port < MAX_PORTS; port++) begin
        logic [PRE_W+1:0] minus_bits;
        logic [PRE_W+1:0] plus_bits;
        logic [ IQ_W+1:0] b_bits;
        minus_bits = {sample_minus[port][PRE_W-1], sample_minus[port], 1'b0};
        plus_bits = {sample_plus[port][PRE_W-1], sample_plus[port], 1'b0};
        b_bits = {sample_b[port][IQ_W-1], sample_b[port], 1'b0};
        for (int digit = 0; digit < PRE_DIGITS; digit++) begin
          minus_digits[port][digit] <= booth_digit(minus_bits[2*digit+:3]);
          plus_digits[port][digit]  <= booth_digit(plus_bits[2*digit+:3]);
        end
        for (int digit = 0; digit < B_DIGITS; digit++) begin
          b_digits[port][digit] <= booth_digit(b_bits[2*digit+:3]);
        end
      end
    end
  end

  // PRODUCT SUMS
  // One tree per sum of eight products, with the rounding constant in the common sum.
  logic acc_first_q;
  logic acc_second_q;
  acc_t [HALF_LEVELS-1:0] acc_real_q;  // c(a - b)
  acc_t [HALF_LEVELS-1:0] acc_imag_q;  // d(a + b)
  acc_t [HALF_LEVELS-1:0] acc_common_q;  // b(c - d)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_first_q  <= 1'b0;
      acc_second_q <= 1'b0;
    end else begin
      acc_first_q  <= mac_first;
      acc_second_q <= mac_second;
    end
  end

  // The coefficient difference is formed after the level select, once per product instead of once
  // per stored coefficient.
  always_ff @(posedge clk) begin
    for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
      acc_t real_sum;
      acc_t imag_sum;
      acc_t common_sum;
      int   level;
      level = mac_second ? half_level + HALF_LEVELS : half_level;
      real_sum = PRE_OFFSET;
      imag_sum = PRE_OFFSET;
      common_sum = B_OFFSET;
      for (int port = 0; port < MAX_PORTS; port++) begin
        qh_cplx_t coeff;
        logic [PRE_W-1:0] coeff_diff;
        coeff = set_qh[level][port];
        coeff_diff = PRE_W'(coeff.i) - PRE_W'(coeff.q);
        for (int digit = 0; digit < PRE_DIGITS; digit++) begin
          real_sum += acc_t'(select_qh(minus_digits[port][digit], coeff.i)) <<< (2 * digit);
          real_sum += acc_t'(minus_digits[port][digit].neg) <<< (2 * digit);
          imag_sum += acc_t'(select_qh(plus_digits[port][digit], coeff.q)) <<< (2 * digit);
          imag_sum += acc_t'(plus_digits[port][digit].neg) <<< (2 * digit);
        end
        for (int digit = 0; digit < B_DIGITS; digit++) begin
          common_sum += acc_t'(select_diff(b_digits[port][digit], coeff_diff)) <<< (2 * digit);
          common_sum += acc_t'(b_digits[port][digit].neg) <<< (2 * digit);
        end
      end
      acc_real_q[half_level]   <= real_sum;
      acc_imag_q[half_level]   <= imag_sum;
      acc_common_q[half_level] <= common_sum;
    end
  end

  // TOTALS
  // The totals are rounded and saturated on the cycle they are added, and the results wait one
  // cycle before they are kept per level.
  logic total_first_q;
  logic total_second_q;
  yt_t [HALF_LEVELS-1:0] total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_first_q  <= 1'b0;
      total_second_q <= 1'b0;
    end else begin
      total_first_q  <= acc_first_q;
      total_second_q <= acc_second_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
      total_q[half_level].i <= saturate_yt(
          SUM_W'(acc_real_q[half_level]) + SUM_W'(acc_common_q[half_level])
      );
      total_q[half_level].q <= saturate_yt(
          SUM_W'(acc_imag_q[half_level]) + SUM_W'(acc_common_q[half_level])
      );
    end
  end

  // LEVEL RESULTS
  yt_t [HALF_LEVELS-1:0] low_q;
  yt_t [HALF_LEVELS-1:0] high_q;

  always_ff @(posedge clk) begin
    if (total_first_q) begin
      low_q <= total_q;
    end
    if (total_second_q) begin
      high_q <= total_q;
    end
  end

  assign mac_y = {high_q, low_q};

endmodule
