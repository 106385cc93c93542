// Q^H y products and sums of the rotation unit.
module asd_rotate_mac
  import asd_pkg::*;
#(
    localparam int PRE_W = IQ_W + 1  // pre-added sample operand
) (
    input logic clk,
    input logic rst_n,

    input  logic                                               mac_first,     // R_k + 4
    input  logic                                               mac_second,    // R_k + 5
    input  logic    [ MAX_PORTS-1:0][     IQ_W-1:0]            sample_b,      // y.q
    input  logic    [ MAX_PORTS-1:0][    PRE_W-1:0]            sample_minus,  // y.i - y.q
    input  logic    [ MAX_PORTS-1:0][    PRE_W-1:0]            sample_plus,   // y.i + y.q
    input  qh_row_t [MAX_LAYERS-1:0]                           set_qh,
    input  logic    [MAX_LAYERS-1:0][MAX_PORTS-1:0][PRE_W-1:0] set_qh_diff,   // c - d
    output yt_t     [MAX_LAYERS-1:0]                           mac_y          // on R_k + 8
);

  localparam int HALF_LEVELS = MAX_LAYERS / 2;
  localparam int NUM_PARTS = 2;
  localparam int PORTS_PER_PART = MAX_PORTS / NUM_PARTS;
  localparam int ACC_W = IQ_W + PRE_W + 2;  // four products
  localparam int SUM_W = 38;  // sixteen products and the rounding constant
  localparam int ROUND_SHIFT = 15;  // LSB 2^-27 to 2^-12

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;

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
  // Each sum of four products is one adder tree, so no product is rounded or registered alone.
  logic acc_first_q;
  logic acc_second_q;
  acc_t [HALF_LEVELS-1:0][NUM_PARTS-1:0] acc_real_q;  // c(a - b)
  acc_t [HALF_LEVELS-1:0][NUM_PARTS-1:0] acc_imag_q;  // d(a + b)
  acc_t [HALF_LEVELS-1:0][NUM_PARTS-1:0] acc_common_q;  // b(c - d)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_first_q  <= 1'b0;
      acc_second_q <= 1'b0;
    end else begin
      acc_first_q  <= mac_first;
      acc_second_q <= mac_second;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_first || mac_second) begin
      for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          acc_t real_sum;
          acc_t imag_sum;
          acc_t common_sum;
          real_sum   = '0;
          imag_sum   = '0;
          common_sum = '0;
          for (int offset = 0; offset < PORTS_PER_PART; offset++) begin
            int port;
            qh_cplx_t coeff;
            logic signed [PRE_W-1:0] coeff_diff;
            port = part * PORTS_PER_PART + offset;
            coeff = set_qh[mac_second?half_level+HALF_LEVELS : half_level][port];
            coeff_diff = set_qh_diff[mac_second?half_level+HALF_LEVELS : half_level][port];
            real_sum += ACC_W'(coeff.i) * ACC_W'($signed(sample_minus[port]));
            imag_sum += ACC_W'(coeff.q) * ACC_W'($signed(sample_plus[port]));
            common_sum += ACC_W'($signed(sample_b[port])) * ACC_W'(coeff_diff);
          end
          acc_real_q[half_level][part]   <= real_sum;
          acc_imag_q[half_level][part]   <= imag_sum;
          acc_common_q[half_level][part] <= common_sum;
        end
      end
    end
  end

  // TOTALS WITH ROUNDING CONSTANT
  logic total_first_q;
  logic total_second_q;
  sum_t [HALF_LEVELS-1:0][1:0] total_q;  // [level][i/q]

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
    if (acc_first_q || acc_second_q) begin
      for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
        sum_t common;
        common = SUM_W'(acc_common_q[half_level][0]) + SUM_W'(acc_common_q[half_level][1]) +
            (SUM_W'(1) <<< (ROUND_SHIFT - 1));
        total_q[half_level][0] <= SUM_W'(acc_real_q[half_level][0]) +
            SUM_W'(acc_real_q[half_level][1]) + common;
        total_q[half_level][1] <= SUM_W'(acc_imag_q[half_level][0]) +
            SUM_W'(acc_imag_q[half_level][1]) + common;
      end
    end
  end

  // SHIFT AND SATURATE
  yt_t [HALF_LEVELS-1:0] low_q;
  yt_t [HALF_LEVELS-1:0] high_q;

  always_ff @(posedge clk) begin
    for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
      if (total_first_q) begin
        low_q[half_level].i <= saturate_yt(total_q[half_level][0]);
        low_q[half_level].q <= saturate_yt(total_q[half_level][1]);
      end
      if (total_second_q) begin
        high_q[half_level].i <= saturate_yt(total_q[half_level][0]);
        high_q[half_level].q <= saturate_yt(total_q[half_level][1]);
      end
    end
  end

  assign mac_y = {high_q, low_q};

endmodule
