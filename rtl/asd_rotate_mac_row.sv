// Q^H y products and sums of two rotated levels, one level per product cycle.
module asd_rotate_mac_row
  import asd_pkg::*;
#(
    localparam int PRE_W = IQ_W + 1,  // pre-added sample operand
    localparam int PRE_DIGITS = (PRE_W + 1) / 2,  // radix-4 digits of a pre-added sample
    localparam int B_DIGITS = (IQ_W + 1) / 2
) (
    input logic clk,

    input booth_digit_t [MAX_PORTS-1:0][PRE_DIGITS-1:0] minus_digits,  // y.i - y.q
    input booth_digit_t [MAX_PORTS-1:0][PRE_DIGITS-1:0] plus_digits,  // y.i + y.q
    input booth_digit_t [MAX_PORTS-1:0][B_DIGITS-1:0] b_digits,  // y.q
    input qh_row_t qh,  // level of the product cycle
    input logic total_first,
    input logic total_second,
    output yt_t low_y,  // on R_k + 8
    output yt_t high_y
);

  localparam int ACC_W = 36;  // eight products
  localparam int SUM_W = 37;  // sixteen products and the rounding constant
  localparam int ROUND_SHIFT = 15;  // LSB 2^-27 to 2^-12

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;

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

  function automatic logic [QH_W:0] select_qh(input booth_digit_t digit,
                                              input logic [QH_W-1:0] value);
    logic [QH_W:0] multiple;
    multiple = ({(QH_W + 1) {digit.one}} & {value[QH_W-1], value}) |
        ({(QH_W + 1) {digit.two}} & {value, 1'b0});
    multiple ^= {(QH_W + 1) {digit.neg}};
    return {~multiple[QH_W], multiple[QH_W-1:0]};
  endfunction

  function automatic logic [PRE_W:0] select_diff(input booth_digit_t digit,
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

  // PRODUCT SUMS
  // One tree per sum of eight products, with the rounding constant in the common sum.
  acc_t acc_real_q;  // c(a - b)
  acc_t acc_imag_q;  // d(a + b)
  acc_t acc_common_q;  // b(c - d)

  // The coefficient difference is formed after the level select, once per product instead of once
  // per stored coefficient.
  always_ff @(posedge clk) begin
    acc_t real_sum;
    acc_t imag_sum;
    acc_t common_sum;
    real_sum   = PRE_OFFSET;
    imag_sum   = PRE_OFFSET;
    common_sum = B_OFFSET;
    for (int port = 0; port < MAX_PORTS; port++) begin
      qh_cplx_t coeff;
      logic [PRE_W-1:0] coeff_diff;
      coeff = qh[port];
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
    acc_real_q   <= real_sum;
    acc_imag_q   <= imag_sum;
    acc_common_q <= common_sum;
  end

  // TOTALS
  // The totals are rounded and saturated on the cycle they are added, and the results wait one
  // cycle before they are kept per level.
  yt_t total_q;

  always_ff @(posedge clk) begin
    total_q.i <= saturate_yt(SUM_W'(acc_real_q) + SUM_W'(acc_common_q));
    total_q.q <= saturate_yt(SUM_W'(acc_imag_q) + SUM_W'(acc_common_q));
  end

  // LEVEL RESULTS
  yt_t low_q;
  yt_t high_q;

  always_ff @(posedge clk) begin
    if (total_first) begin
      low_q <= total_q;
    end
    if (total_second) begin
      high_q <= total_q;
    end
  end

  assign low_y  = low_q;
  assign high_y = high_q;

endmodule
