// Port shell of asd_qr_diag, written by syn/shell/gen_shell.py from syn/sub/asd_qr_diag.f.
/* verilator lint_off UNUSEDPARAM */
module asd_qr_diag
  import asd_pkg::*;
#(
    parameter  int          W             = 24,
    parameter  logic [17:0] ENTRY_GAIN    = 18'd24167,
    localparam int          NUM_ITER      = 16,
    localparam int          PHASE_STAGES  = 10,         // entry gain, flip, eight iteration pairs
    localparam int          GIVENS_STAGES = 9           // eight iteration pairs, gain
) (
    input  logic                            clk,
    input  logic signed [            W-1:0] row_re,                // phase stage 0
    input  logic signed [            W-1:0] row_im,
    input  logic                            first_g0,              // Givens stage 0
    input  logic signed [            W-1:0] init_g0,
    output logic                            diag_rot_flip,
    output logic        [ PHASE_STAGES-1:0] diag_rot_phase_skip,
    output logic        [     NUM_ITER-1:0] diag_rot_phase_dir,
    output logic        [GIVENS_STAGES-1:0] diag_rot_givens_skip,
    output logic        [     NUM_ITER-1:0] diag_rot_givens_dir,
    output logic signed [            W-1:0] diag_state
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int IN_W = $bits({row_re, row_im, first_g0, init_g0});
  localparam int OUT_W = $bits(
      {
        diag_rot_flip,
        diag_rot_phase_skip,
        diag_rot_phase_dir,
        diag_rot_givens_skip,
        diag_rot_givens_dir,
        diag_state
      }
  );

  logic [ IN_W-1:0] in_bits;
  logic [OUT_W-1:0] out_bits;

  assign in_bits = {>>{row_re, row_im, first_g0, init_g0}};
  assign {>>{diag_rot_flip, diag_rot_phase_skip, diag_rot_phase_dir, diag_rot_givens_skip, diag_rot_givens_dir, diag_state}} = out_bits;

  asd_shell_fold #(
      .IN_W (IN_W),
      .OUT_W(OUT_W),
      .RESET(1'b0)
  ) u_fold (
      .clk     (clk),
      .rst_n   ('1),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
