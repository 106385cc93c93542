// Pruning radius of a child from the per-layer maxima and its path mask.
module asd_pe_radius
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input  logic        [MAX_LAYERS-1:0][MET_W-1:0] layer_max,
    input  logic        [   LEVEL_W-1:0]            level,
    input  logic        [MAX_LAYERS-1:0]            path_differs,  // path symbol differs from x_ML
    output logic signed [     MET_W-1:0]            radius
);

  logic signed [MET_W-1:0] masked[MAX_LAYERS];
  logic signed [MET_W-1:0] pair_max[2];

  // PATH MASK
  // Levels at or below the child's own level always count. Levels above it
  // count only where the path leaves x_ML.
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (l <= int'(level) || path_differs[l]) begin
        masked[l] = $signed(layer_max[l]);
      end else begin
        masked[l] = MET_LOW;
      end
    end
  end

  // MAXIMUM
  assign pair_max[0] = (masked[0] > masked[1]) ? masked[0] : masked[1];
  assign pair_max[1] = (masked[2] > masked[3]) ? masked[2] : masked[3];
  assign radius = (pair_max[0] > pair_max[1]) ? pair_max[0] : pair_max[1];

endmodule
