// Port shell of asd_qr_rank, written by syn/shell/gen_shell.py from syn/sub/asd_qr_rank.f.
/* verilator lint_off UNUSEDPARAM */
module asd_qr_rank
  import asd_pkg::*;
  import asd_qr_pkg::*;
(
    input  logic                                    clk,
    input  logic  [MAX_LAYERS-1:0][1:0][HALF_W-1:0] rank_half_sum_s2,  // by column
    input  logic  [MAX_LAYERS-1:0]                  rank_inactive_s2,
    output perm_t                                   rank_perm_s3
);
  /* verilator lint_on UNUSEDPARAM */

  logic [179:0] in_bits;
  logic [  7:0] out_bits;

  assign in_bits = {>>{rank_half_sum_s2, rank_inactive_s2}};
  assign{>>{rank_perm_s3}} = out_bits;

  asd_shell_fold #(
      .IN_W (180),
      .OUT_W(8),
      .RESET(1'b0)
  ) u_fold (
      .clk     (clk),
      .rst_n   ('1),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
