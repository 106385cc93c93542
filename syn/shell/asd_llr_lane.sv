// Port shell of asd_llr_lane, written by syn/shell/gen_shell.py from syn/sub/asd_llr_lane.f.
/* verilator lint_off UNUSEDPARAM */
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
  /* verilator lint_on UNUSEDPARAM */

  logic [82:0] in_bits;
  logic [ 7:0] out_bits;

  assign in_bits = {>>{s1_valid, s1_gain, gain_above, gain_long, s1_diff, s2_valid, s2_clip, s2_hard_bit}};
  assign{>>{s3_llr}} = out_bits;

  asd_shell_fold #(
      .IN_W (83),
      .OUT_W(8),
      .RESET(1'b0)
  ) u_fold (
      .clk     (clk),
      .rst_n   ('1),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
