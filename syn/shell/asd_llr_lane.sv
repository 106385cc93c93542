// Port shell of an LLR lane for synthesizing the LLR unit's top without the lanes.
module asd_llr_lane
  import asd_pkg::*;
#(
    localparam int GAIN_W = INV_NOISE_W + 8,
    localparam int MAG_W  = 7
) (
    input logic clk,

    input logic              s1_valid,
    input logic [GAIN_W-1:0] s1_gain,
    input logic [GAIN_W-1:0] gain_above,
    input logic              gain_long,
    input logic [DIFF_W-1:0] s1_diff,

    input logic             s2_valid,
    input logic [MAG_W-1:0] s2_clip,
    input logic             s2_hard_bit,

    output logic [LLR_W-1:0] s3_llr
);

  localparam int IN_W = 2 * GAIN_W + 1 + DIFF_W;
  localparam int CHUNKS = (IN_W + LLR_W - 1) / LLR_W;

  // Every input bit reaches the LLR through the lane's two register stages, so that the top
  // keeps every register and gate that feeds a lane, and no two lanes are merged.
  logic [CHUNKS*LLR_W-1:0] in_bits;
  logic [LLR_W-1:0] fold;
  logic [LLR_W-1:0] s2_fold;

  always_comb begin
    in_bits = (CHUNKS * LLR_W)'({s1_gain, gain_above, gain_long, s1_diff});
    fold = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      fold ^= in_bits[chunk*LLR_W+:LLR_W];
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_fold <= fold;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_llr <= s2_fold ^ {s2_hard_bit, s2_clip};
    end
  end

endmodule
