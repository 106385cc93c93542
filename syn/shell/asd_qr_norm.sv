// Port shell of asd_qr_norm, written by syn/shell/gen_shell.py from syn/sub/asd_qr_norm.f.
/* verilator lint_off UNUSEDPARAM */
module asd_qr_norm
  import asd_pkg::*;
  import asd_qr_pkg::*;
(
    input  logic                                        clk,
    input  logic [MAX_PORTS-1:0][       1:0][TOP_W-1:0] norm_top_s1,       // top bits of masked h
    input  logic                                        norm_inactive_s1,  // column past the layers
    output logic [          1:0][HALF_W-1:0]            norm_half_sum_s2,
    output logic                                        norm_inactive_s2
);
  /* verilator lint_on UNUSEDPARAM */

  logic [160:0] in_bits;
  logic [ 44:0] out_bits;

  assign in_bits = {>>{norm_top_s1, norm_inactive_s1}};
  assign{>>{norm_half_sum_s2, norm_inactive_s2}} = out_bits;

  asd_shell_fold #(
      .IN_W (161),
      .OUT_W(45),
      .RESET(1'b0)
  ) u_fold (
      .clk     (clk),
      .rst_n   ('1),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
