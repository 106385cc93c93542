// Port shell of asd_rotate_mac_row, written by syn/shell/gen_shell.py from syn/sub/asd_rotate_mac_row.f.
/* verilator lint_off UNUSEDPARAM */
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
  /* verilator lint_on UNUSEDPARAM */

  logic [881:0] in_bits;
  logic [ 71:0] out_bits;

  assign in_bits = {>>{minus_digits, plus_digits, b_digits, qh, total_first, total_second}};
  assign{>>{low_y, high_y}} = out_bits;

  asd_shell_fold #(
      .IN_W (882),
      .OUT_W(72),
      .RESET(1'b0)
  ) u_fold (
      .clk     (clk),
      .rst_n   ('1),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
