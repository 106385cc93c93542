// Port shell of asd_qr_rot, written by syn/shell/gen_shell.py from syn/sub/asd_qr_rot.f.
/* verilator lint_off UNUSEDPARAM */
module asd_qr_rot
  import asd_pkg::*;
#(
    parameter  int          W             = 24,
    parameter  int          NUM_ITER      = 16,         // directions replayed, 16 or 14
    parameter  logic [17:0] ENTRY_GAIN    = 18'd24167,
    parameter  bit          SKIP_GAIN     = 1'b0,       // a skipped row is multiplied by K
    parameter  bit          PHASE         = 1'b1,       // clear: the row arrives turned
    parameter  bit          GIVENS        = 1'b1,       // clear: only the turned row leaves
    localparam int          MAX_ITER      = 16,
    localparam int          PHASE_STAGES  = 10,
    localparam int          GIVENS_STAGES = 9
) (
    input  logic                            clk,
    input  logic signed [            W-1:0] row_re,                // one cycle behind the diagonal
    input  logic signed [            W-1:0] row_im,
    input  logic                            first_g0,
    input  logic                            diag_rot_flip,
    input  logic        [ PHASE_STAGES-1:0] diag_rot_phase_skip,
    input  logic        [     MAX_ITER-1:0] diag_rot_phase_dir,
    input  logic        [GIVENS_STAGES-1:0] diag_rot_givens_skip,
    input  logic        [     MAX_ITER-1:0] diag_rot_givens_dir,
    output logic signed [            W-1:0] rot_state_re,
    output logic signed [            W-1:0] rot_state_im,
    output logic signed [            W-1:0] rot_next_re,
    output logic signed [            W-1:0] rot_next_im
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int IN_W = $bits(
      {
        row_re,
        row_im,
        first_g0,
        diag_rot_flip,
        diag_rot_phase_skip,
        diag_rot_phase_dir,
        diag_rot_givens_skip,
        diag_rot_givens_dir
      }
  );
  localparam int OUT_W = $bits({rot_state_re, rot_state_im, rot_next_re, rot_next_im});

  logic [ IN_W-1:0] in_bits;
  logic [OUT_W-1:0] out_bits;

  assign in_bits = {>>{row_re, row_im, first_g0, diag_rot_flip, diag_rot_phase_skip, diag_rot_phase_dir, diag_rot_givens_skip, diag_rot_givens_dir}};
  assign{>>{rot_state_re, rot_state_im, rot_next_re, rot_next_im}} = out_bits;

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
