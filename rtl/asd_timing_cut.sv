// Search for the first RE of an older symbol that a new timeline overlaps.
module asd_timing_cut
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     start,
    input logic signed [TIME_W-1:0] distance,  // d, the largest offset floor(k*P) that is kept
    input logic        [PACE_W-1:0] pacing,

    output logic           busy,
    output logic [K_W+1:0] count  // first flushed k before the live-limit clamp
);

  localparam int CAND_W = K_W + 1;  // candidate k, 0 to 8191
  localparam int HALF_W = PACE_W / 2;
  localparam int PART_W = CAND_W + HALF_W;
  localparam int WHOLE_W = PART_W + 1;  // integer part of candidate * P
  localparam int BIT_W = $clog2(CAND_W);

  typedef enum logic [1:0] {
    PHASE_MULTIPLY,
    PHASE_SUM,
    PHASE_COMPARE
  } phase_e;

  logic                      running_q;
  logic                      negative_q;
  phase_e                    phase_q;
  logic        [  BIT_W-1:0] bit_q;
  logic        [ CAND_W-1:0] kept_q;
  logic signed [ TIME_W-1:0] distance_q;
  logic        [ PACE_W-1:0] pacing_q;
  logic        [ PART_W-1:0] part_high_q;
  logic        [ CAND_W-1:0] part_low_q;  // candidate * P[15:0] >> 16
  logic        [WHOLE_W-1:0] whole_q;
  logic        [ CAND_W-1:0] candidate;
  logic                      candidate_kept;

  // One bit of k is decided every three cycles, so no stage holds more than a 13 x 16 multiply
  // or one 30-bit add.
  assign candidate = kept_q | (CAND_W'(1) << bit_q);
  assign candidate_kept = TIME_W'(whole_q) <= $unsigned(distance_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      negative_q  <= 1'b0;
      phase_q     <= PHASE_MULTIPLY;
      bit_q       <= '0;
      kept_q      <= '0;
      distance_q  <= '0;
      pacing_q    <= '0;
      part_high_q <= '0;
      part_low_q  <= '0;
      whole_q     <= '0;
    end else if (start) begin
      running_q  <= (distance >= 0);
      negative_q <= (distance < 0);
      phase_q    <= PHASE_MULTIPLY;
      bit_q      <= BIT_W'(CAND_W - 1);
      kept_q     <= '0;
      distance_q <= distance;
      pacing_q   <= pacing;
    end else if (running_q) begin
      unique case (phase_q)
        PHASE_MULTIPLY: begin
          part_high_q <= candidate * pacing_q[PACE_W-1:HALF_W];
          part_low_q  <= CAND_W'((PART_W'(candidate) * PART_W'(pacing_q[HALF_W-1:0])) >> HALF_W);
          phase_q     <= PHASE_SUM;
        end
        PHASE_SUM: begin
          whole_q <= WHOLE_W'(part_high_q) + WHOLE_W'(part_low_q);
          phase_q <= PHASE_COMPARE;
        end
        default: begin
          if (candidate_kept) begin
            kept_q <= candidate;
          end
          if (bit_q == '0) begin
            running_q <= 1'b0;
          end else begin
            bit_q <= bit_q - 1'b1;
          end
          phase_q <= PHASE_MULTIPLY;
        end
      endcase
    end
  end

  assign busy  = running_q;
  assign count = negative_q ? '0 : {1'b0, kept_q} + 1'b1;

endmodule
