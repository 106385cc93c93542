// Diagonal cell of the QR array, vectoring first in phase and then in magnitude.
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

  localparam int PAIRS = NUM_ITER / 2;
  localparam int PHASE_FIRST_PAIR = 2;
  localparam logic [17:0] GAIN_INVERSE = 18'd39797;
  localparam logic [2*QR_GAIN_DIGITS-1:0] ENTRY_DIGITS = qr_gain_digits(ENTRY_GAIN);
  localparam logic [2*QR_GAIN_DIGITS-1:0] INVERSE_DIGITS = qr_gain_digits(GAIN_INVERSE);

  // One vectoring micro-rotation, returning {dir, x, y}. A skipped row leaves both values alone.
  function automatic logic [2*W:0] vector_step(
      input logic signed [W-1:0] x, input logic signed [W-1:0] y, input int k, input logic skip);
    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] y_shift;
    logic dir;
    x_shift = x >>> k;
    y_shift = y >>> k;
    if (skip) begin
      x_shift = '0;
      y_shift = '0;
    end
    dir = y[W-1];
    if (dir) begin
      return {dir, x - y_shift, y + x_shift};
    end
    return {dir, x + y_shift, y - x_shift};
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

  // PHASE VECTORING
  // The skip test looks at the row as it arrives, before the entry gain.
  logic signed [W-1:0] phase_x_q[PHASE_STAGES];
  logic signed [W-1:0] phase_y_q[PHASE_STAGES];
  logic phase_skip_q[PHASE_STAGES];
  logic phase_flip_q;
  logic [1:0] phase_dir_q[PHASE_FIRST_PAIR:PHASE_STAGES-1];

  always_ff @(posedge clk) begin
    phase_skip_q[0] <= (row_re == '0) && (row_im == '0);
    phase_x_q[0]    <= gain(row_re, ENTRY_DIGITS);
    phase_y_q[0]    <= gain(row_im, ENTRY_DIGITS);
  end

  always_ff @(posedge clk) begin
    phase_skip_q[1] <= phase_skip_q[0];
    phase_flip_q    <= phase_x_q[0][W-1];
    phase_x_q[1]    <= phase_x_q[0][W-1] ? -phase_x_q[0] : phase_x_q[0];
    phase_y_q[1]    <= phase_x_q[0][W-1] ? -phase_y_q[0] : phase_y_q[0];
  end

  for (genvar s = PHASE_FIRST_PAIR; s < PHASE_STAGES; s++) begin : g_phase
    localparam int P = s - PHASE_FIRST_PAIR;
    logic [2*W:0] first_step;
    logic [2*W:0] second_step;

    assign first_step  = vector_step(phase_x_q[s-1], phase_y_q[s-1], 2 * P, 1'b0);
    assign second_step = vector_step(first_step[2*W-1:W], first_step[W-1:0], 2 * P + 1, 1'b0);

    always_ff @(posedge clk) begin
      phase_x_q[s]    <= second_step[2*W-1:W];
      phase_y_q[s]    <= second_step[W-1:0];
      phase_dir_q[s]  <= {second_step[2*W], first_step[2*W]};
      phase_skip_q[s] <= phase_skip_q[s-1];
    end
  end

  // GIVENS VECTORING LOOP
  logic signed [W-1:0] givens_x_q[GIVENS_STAGES];
  logic signed [W-1:0] givens_y_q[PAIRS];
  logic givens_skip_q[GIVENS_STAGES];
  logic [1:0] givens_dir_q[PAIRS];
  logic signed [W-1:0] loop_x;

  assign loop_x = first_g0 ? init_g0 : givens_x_q[GIVENS_STAGES-1];

  for (genvar s = 0; s < PAIRS; s++) begin : g_givens
    logic signed [W-1:0] stage_x;
    logic signed [W-1:0] stage_y;
    logic stage_skip;
    logic [2*W:0] first_step;
    logic [2*W:0] second_step;

    if (s == 0) begin : g_entry
      assign stage_x    = loop_x;
      assign stage_y    = phase_x_q[PHASE_STAGES-1];
      assign stage_skip = phase_skip_q[PHASE_STAGES-1];
    end else begin : g_chain
      assign stage_x    = givens_x_q[s-1];
      assign stage_y    = givens_y_q[s-1];
      assign stage_skip = givens_skip_q[s-1];
    end

    assign first_step = vector_step(stage_x, stage_y, 2 * s, stage_skip);
    assign second_step = vector_step(first_step[2*W-1:W], first_step[W-1:0], 2 * s + 1, stage_skip);

    always_ff @(posedge clk) begin
      givens_x_q[s]    <= second_step[2*W-1:W];
      givens_y_q[s]    <= second_step[W-1:0];
      givens_dir_q[s]  <= {second_step[2*W], first_step[2*W]};
      givens_skip_q[s] <= stage_skip;
    end
  end

  always_ff @(posedge clk) begin
    givens_x_q[GIVENS_STAGES-1] <= givens_skip_q[PAIRS-1] ? givens_x_q[PAIRS-1] : gain(
        givens_x_q[PAIRS-1], INVERSE_DIGITS
    );
    givens_skip_q[GIVENS_STAGES-1] <= givens_skip_q[PAIRS-1];
  end

  // DIRECTIONS TO THE ROTATION CELLS
  assign diag_rot_flip = phase_flip_q;

  for (genvar s = 0; s < PHASE_STAGES; s++) begin : g_phase_skip
    assign diag_rot_phase_skip[s] = phase_skip_q[s];
  end

  for (genvar s = 0; s < GIVENS_STAGES; s++) begin : g_givens_skip
    assign diag_rot_givens_skip[s] = givens_skip_q[s];
  end

  for (genvar s = 0; s < PAIRS; s++) begin : g_dirs
    assign diag_rot_phase_dir[2*s+1:2*s]  = phase_dir_q[s+PHASE_FIRST_PAIR];
    assign diag_rot_givens_dir[2*s+1:2*s] = givens_dir_q[s];
  end

  assign diag_state = givens_x_q[GIVENS_STAGES-1];

endmodule
