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

  function automatic booth_digit_t booth_digit(input logic [2:0] bits);
    booth_digit_t digit;
    digit.neg = bits[2];
    digit.one = bits[1] ^ bits[0];
    digit.two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
    return digit;
  endfunction

  // SAMPLE RECODING
  // Radix-4 Booth digits of the three sample operands, shared by every level. The digits are
  // registered and held for the two product cycles. Registering the samples instead lets the
  // mapper fold the recoding into every partial-product gate, which loads each sample bit with
  // about a hundred gates.
  booth_digit_t [MAX_PORTS-1:0][PRE_DIGITS-1:0] minus_digits;
  booth_digit_t [MAX_PORTS-1:0][PRE_DIGITS-1:0] plus_digits;
  booth_digit_t [MAX_PORTS-1:0][  B_DIGITS-1:0] b_digits;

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

  // PRODUCT CYCLES
  logic acc_first_q;
  logic acc_second_q;
  logic total_first_q;
  logic total_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_first_q  <= 1'b0;
      acc_second_q <= 1'b0;
    end else begin
      acc_first_q  <= mac_first;
      acc_second_q <= mac_second;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_first_q  <= 1'b0;
      total_second_q <= 1'b0;
    end else begin
      total_first_q  <= acc_first_q;
      total_second_q <= acc_second_q;
    end
  end

  // ROWS
  // Row h takes level h on the first product cycle and level h + HALF_LEVELS on the second.
  qh_row_t [HALF_LEVELS-1:0] row_qh;
  yt_t [HALF_LEVELS-1:0] low_y;
  yt_t [HALF_LEVELS-1:0] high_y;

  always_comb begin
    for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
      row_qh[half_level] = mac_second ? set_qh[half_level+HALF_LEVELS] : set_qh[half_level];
    end
  end

  for (genvar half_level = 0; half_level < HALF_LEVELS; half_level++) begin : g_row
    asd_rotate_mac_row u_row (
        .clk         (clk),
        .minus_digits(minus_digits),
        .plus_digits (plus_digits),
        .b_digits    (b_digits),
        .qh          (row_qh[half_level]),
        .total_first (total_first_q),
        .total_second(total_second_q),
        .low_y       (low_y[half_level]),
        .high_y      (high_y[half_level])
    );
  end

  assign mac_y = {high_y, low_y};

endmodule
