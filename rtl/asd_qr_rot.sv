// Rotation cell of the QR array, replaying the diagonal cell's rotations on one complex element.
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

  localparam int PAIRS = NUM_ITER / 2;
  localparam int PHASE_FIRST_PAIR = 2;  // after the entry and flip stages
  localparam logic [17:0] GAIN_INVERSE = 18'd39797;
  localparam logic [17:0] GAIN_FORWARD = 18'd107922;
  localparam logic [2*QR_GAIN_DIGITS-1:0] ENTRY_DIGITS = qr_gain_digits(ENTRY_GAIN);
  localparam logic [2*QR_GAIN_DIGITS-1:0] INVERSE_DIGITS = qr_gain_digits(GAIN_INVERSE);
  localparam logic [2*QR_GAIN_DIGITS-1:0] FORWARD_DIGITS = qr_gain_digits(GAIN_FORWARD);

  // One micro-rotation of (a, b) in the given direction, returning {a, b}.
  function automatic logic [2*W-1:0] rotate_step(input logic signed [W-1:0] a,
                                                 input logic signed [W-1:0] b, input int k,
                                                 input logic dir, input logic skip);
    logic signed [W-1:0] a_shift;
    logic signed [W-1:0] b_shift;
    a_shift = a >>> k;
    b_shift = b >>> k;
    if (skip) begin
      a_shift = '0;
      b_shift = '0;
    end
    if (dir) begin
      return {a - b_shift, b + a_shift};
    end
    return {a + b_shift, b - a_shift};
  endfunction

  function automatic logic [2*W-1:0] rotate_pair(input logic signed [W-1:0] a,
                                                 input logic signed [W-1:0] b, input int k,
                                                 input logic [1:0] dir, input logic skip);
    logic [2*W-1:0] first_step;
    first_step = rotate_step(a, b, k, dir[0], skip);
    return rotate_step(first_step[2*W-1:W], first_step[W-1:0], k + 1, dir[1], skip);
  endfunction

  // Rounded product with a gain constant
  function automatic logic signed [W-1:0] gain(input logic signed [W-1:0] value,
                                               input logic [2*QR_GAIN_DIGITS-1:0] digits);
    logic signed [W+18:0] product;
    product = (W + 19)'(32768);
    for (int k = 0; k < QR_GAIN_DIGITS; k++) begin
      if (digits[k]) begin
        product = product + ((W + 19)'(value) <<< k);
      end
      if (digits[QR_GAIN_DIGITS+k]) begin
        product = product - ((W + 19)'(value) <<< k);
      end
    end
    return product[W+15:16];
  endfunction

  // PHASE ROTATION
  logic signed [W-1:0] turned_re;
  logic signed [W-1:0] turned_im;

  if (PHASE) begin : g_phase
    logic signed [W-1:0] phase_re_q[PHASE_STAGES];
    logic signed [W-1:0] phase_im_q[PHASE_STAGES];

    // A skipped row keeps its value, except at level 0 where it takes the gain K.
    always_ff @(posedge clk) begin
      if (!diag_rot_phase_skip[0]) begin
        phase_re_q[0] <= gain(row_re, ENTRY_DIGITS);
        phase_im_q[0] <= gain(row_im, ENTRY_DIGITS);
      end else if (SKIP_GAIN) begin
        phase_re_q[0] <= gain(row_re, FORWARD_DIGITS);
        phase_im_q[0] <= gain(row_im, FORWARD_DIGITS);
      end else begin
        phase_re_q[0] <= row_re;
        phase_im_q[0] <= row_im;
      end
    end

    always_ff @(posedge clk) begin
      phase_re_q[1] <= diag_rot_flip ? -phase_re_q[0] : phase_re_q[0];
      phase_im_q[1] <= diag_rot_flip ? -phase_im_q[0] : phase_im_q[0];
    end

    for (genvar s = PHASE_FIRST_PAIR; s < PHASE_STAGES; s++) begin : g_stage
      localparam int P = s - PHASE_FIRST_PAIR;

      if (P < PAIRS) begin : g_pair
        logic [2*W-1:0] pair;

        assign pair = rotate_pair(
            phase_re_q[s-1],
            phase_im_q[s-1],
            2 * P,
            diag_rot_phase_dir[2*P+1:2*P],
            diag_rot_phase_skip[s]
        );

        always_ff @(posedge clk) begin
          phase_re_q[s] <= pair[2*W-1:W];
          phase_im_q[s] <= pair[W-1:0];
        end
      end else begin : g_delay
        always_ff @(posedge clk) begin
          phase_re_q[s] <= phase_re_q[s-1];
          phase_im_q[s] <= phase_im_q[s-1];
        end
      end
    end

    assign turned_re = phase_re_q[PHASE_STAGES-1];
    assign turned_im = phase_im_q[PHASE_STAGES-1];
  end else begin : g_turned
    assign turned_re = row_re;
    assign turned_im = row_im;
  end

  // GIVENS ROTATION LOOP
  // Real and imaginary parts are separate real pairs (state, incoming) turned by the same angle.
  if (GIVENS) begin : g_givens
    logic signed [W-1:0] state_re_q[GIVENS_STAGES];
    logic signed [W-1:0] state_im_q[GIVENS_STAGES];
    logic signed [W-1:0] next_re_q [GIVENS_STAGES];
    logic signed [W-1:0] next_im_q [GIVENS_STAGES];

    for (genvar s = 0; s < GIVENS_STAGES - 1; s++) begin : g_stage
      logic signed [W-1:0] stage_state_re;
      logic signed [W-1:0] stage_state_im;
      logic signed [W-1:0] stage_next_re;
      logic signed [W-1:0] stage_next_im;

      if (s == 0) begin : g_entry
        assign stage_state_re = first_g0 ? '0 : state_re_q[GIVENS_STAGES-1];
        assign stage_state_im = first_g0 ? '0 : state_im_q[GIVENS_STAGES-1];
        assign stage_next_re  = turned_re;
        assign stage_next_im  = turned_im;
      end else begin : g_chain
        assign stage_state_re = state_re_q[s-1];
        assign stage_state_im = state_im_q[s-1];
        assign stage_next_re  = next_re_q[s-1];
        assign stage_next_im  = next_im_q[s-1];
      end

      if (s < PAIRS) begin : g_pair
        logic [2*W-1:0] re_pair;
        logic [2*W-1:0] im_pair;

        assign re_pair = rotate_pair(
            stage_state_re,
            stage_next_re,
            2 * s,
            diag_rot_givens_dir[2*s+1:2*s],
            diag_rot_givens_skip[s]
        );
        assign im_pair = rotate_pair(
            stage_state_im,
            stage_next_im,
            2 * s,
            diag_rot_givens_dir[2*s+1:2*s],
            diag_rot_givens_skip[s]
        );

        always_ff @(posedge clk) begin
          state_re_q[s] <= re_pair[2*W-1:W];
          next_re_q[s]  <= re_pair[W-1:0];
          state_im_q[s] <= im_pair[2*W-1:W];
          next_im_q[s]  <= im_pair[W-1:0];
        end
      end else begin : g_delay
        always_ff @(posedge clk) begin
          state_re_q[s] <= stage_state_re;
          next_re_q[s]  <= stage_next_re;
          state_im_q[s] <= stage_state_im;
          next_im_q[s]  <= stage_next_im;
        end
      end
    end

    // The row leaves uncompensated, the next level's entry gain covers it.
    always_ff @(posedge clk) begin
      if (diag_rot_givens_skip[GIVENS_STAGES-1]) begin
        state_re_q[GIVENS_STAGES-1] <= state_re_q[GIVENS_STAGES-2];
        state_im_q[GIVENS_STAGES-1] <= state_im_q[GIVENS_STAGES-2];
      end else begin
        state_re_q[GIVENS_STAGES-1] <= gain(state_re_q[GIVENS_STAGES-2], INVERSE_DIGITS);
        state_im_q[GIVENS_STAGES-1] <= gain(state_im_q[GIVENS_STAGES-2], INVERSE_DIGITS);
      end
      next_re_q[GIVENS_STAGES-1] <= next_re_q[GIVENS_STAGES-2];
      next_im_q[GIVENS_STAGES-1] <= next_im_q[GIVENS_STAGES-2];
    end

    assign rot_state_re = state_re_q[GIVENS_STAGES-1];
    assign rot_state_im = state_im_q[GIVENS_STAGES-1];
    assign rot_next_re  = next_re_q[GIVENS_STAGES-1];
    assign rot_next_im  = next_im_q[GIVENS_STAGES-1];
  end else begin : g_phase_only
    assign rot_state_re = '0;
    assign rot_state_im = '0;
    assign rot_next_re  = turned_re;
    assign rot_next_im  = turned_im;
  end

  // Q cells replay fewer directions, and cells without a phase or Givens part leave their inputs.
  logic unused_inputs;
  assign unused_inputs = ^{
    first_g0, diag_rot_flip, diag_rot_phase_skip, diag_rot_phase_dir, diag_rot_givens_skip,
    diag_rot_givens_dir
  };

endmodule
