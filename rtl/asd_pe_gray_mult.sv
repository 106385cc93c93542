// Shift-and-add product of a scaled R component with the odd point of a Gray label.
module asd_pe_gray_mult
  import asd_pkg::*;
#(
    localparam int PROD_W = RS_W + 5
) (
    input  logic signed [  RS_W-1:0] r,
    input  mod_e                     mod,
    input  logic        [       3:0] label,
    output logic signed [PROD_W-1:0] product
);

  logic [3:0] index;
  logic signed [PROD_W-1:0] r_ext;
  logic signed [PROD_W-1:0] index_sum;
  logic signed [PROD_W-1:0] offset;

  // GRAY TO BINARY
  assign index[3] = label[3];
  assign index[2] = index[3] ^ label[2];
  assign index[1] = index[2] ^ label[1];
  assign index[0] = index[1] ^ label[0];

  // SHIFT AND ADD
  // The point is 2n - (m - 1), so the product is the sum of 2^(k+1) R over
  // the set bits of n, less (m - 1) R.
  assign r_ext = PROD_W'(r);

  always_comb begin
    index_sum = '0;
    for (int k = 0; k < 4; k++) begin
      if (index[k]) begin
        index_sum = index_sum + (r_ext <<< (k + 1));
      end
    end
  end

  assign offset  = (r_ext <<< bits_per_axis(mod)) - r_ext;
  assign product = index_sum - offset;

endmodule
