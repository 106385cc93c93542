// Decision-plane slicer of one axis against boundaries scaled by R_ii.
module asd_pe_slicer
  import asd_pkg::*;
#(
    parameter int B_W = 25
) (
    input  logic signed [ B_W-1:0] value,
    input  logic signed [RS_W-1:0] r_diag,
    input  mod_e                   mod,
    input  logic        [     1:0] flip_bit,  // label bit of the flip child
    output logic        [     3:0] label,     // sliced point, Gray
    output logic                   step_up,   // first zig-zag step is upward
    output logic        [     3:0] flip       // flip child of the sliced point, Gray
);

  localparam int MULT_W = RS_W + 4;
  localparam int CMP_W = B_W + 2;
  localparam int NUM_T = 31;  // t = -15 .. 15

  logic signed [CMP_W-1:0] multiple[16];
  logic signed [CMP_W-1:0] value_ext;
  logic signed [CMP_W-1:0] value_neg;
  logic r_negative;
  logic signed [MULT_W-1:0] r_magnitude;
  logic signed [CMP_W-1:0] upper_value;  // tested against t |R| for t >= 0
  logic signed [CMP_W-1:0] lower_value;  // tested against |t| |R| for t < 0
  logic [NUM_T-1:0] above;
  logic [NUM_T+1:0] bounded;  // tests framed by a pass below and a fail above
  logic [NUM_T:0] edge_at;
  logic [3:0] half_span;

  // Tests passed inside the window when the first p tests pass
  function automatic logic [4:0] window_count(int p, logic [3:0] span);
    int low;
    low = 15 - int'(span);
    if (p <= low) begin
      return '0;
    end
    if (p - low > 2 * int'(span) + 1) begin
      return 5'(2 * int'(span) + 1);
    end
    return 5'(p - low);
  endfunction

  // MULTIPLES OF |R|
  assign r_negative  = r_diag[RS_W-1];
  assign r_magnitude = r_negative ? -MULT_W'(r_diag) : MULT_W'(r_diag);

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      multiple[k] = CMP_W'(r_magnitude * $signed(MULT_W'(k)));
    end
  end

  // BOUNDARY TESTS
  // Position p holds t = p - 15. The tests are v >= tR, or v <= tR for
  // negative R. Both are run against |t| |R| on v or -v, so that every test
  // has one direction and only positive multiples are formed.
  assign value_ext   = CMP_W'(value);
  assign value_neg   = -value_ext;
  assign upper_value = r_negative ? value_neg : value_ext;
  assign lower_value = r_negative ? value_ext : value_neg;

  always_comb begin
    for (int p = 0; p < NUM_T; p++) begin
      if (p >= 15) begin
        above[p] = upper_value >= multiple[p-15];
      end else begin
        above[p] = lower_value <= multiple[15-p];
      end
    end
  end

  // THERMOMETER EDGE
  // Every test reads u >= t |R| with u = v, or -v for negative R, so the tests
  // that pass are exactly those below one edge. Every output is read from that
  // edge through a table of its value per edge position. Label arithmetic
  // after the tests would lie on the critical path of S1.
  assign half_span = 4'((1 << bits_per_axis(mod)) - 1);

  assign bounded   = {1'b0, above, 1'b1};
  assign edge_at   = bounded[NUM_T:0] & ~bounded[NUM_T+1:1];

  // POINT AND FLIP CHILD PER EDGE
  always_comb begin
    logic [4:0] window;
    logic [3:0] point;
    label   = '0;
    step_up = 1'b0;
    flip    = '0;
    for (int p = 0; p <= NUM_T; p++) begin
      window = window_count(p, half_span);
      point = asd_pe_pkg::to_gray(window[4:1]);
      label = label | ({4{edge_at[p]}} & point);
      step_up = step_up | (edge_at[p] & window[0]);
      flip = flip | ({4{edge_at[p]}} & asd_pe_pkg::flip_label(point, window[0], mod, flip_bit));
    end
  end

endmodule
