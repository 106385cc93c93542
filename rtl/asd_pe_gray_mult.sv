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
  logic positive;
  logic [2:0] half;  // the point is +-(2 half + 1)
  logic signed [PROD_W-1:0] r_ext;
  logic signed [PROD_W-1:0] magnitude;

  // GRAY TO BINARY
  assign index[3] = label[3];
  assign index[2] = index[3] ^ label[2];
  assign index[1] = index[2] ^ label[1];
  assign index[0] = index[1] ^ label[0];

  // SIGN AND MAGNITUDE OF THE POINT
  // The top index bit of the modulation gives the sign. The bits below it
  // count up from the origin, inverted on the negative side.
  always_comb begin
    case (mod)
      MOD_QPSK: begin
        positive = index[0];
        half = '0;
      end
      MOD_QAM16: begin
        positive = index[1];
        half = {2'b00, index[0] ^ !index[1]};
      end
      MOD_QAM64: begin
        positive = index[2];
        half = {1'b0, index[1:0] ^ {2{!index[2]}}};
      end
      default: begin
        positive = index[3];
        half = index[2:0] ^ {3{!index[3]}};
      end
    endcase
  end

  // SHIFT AND ADD
  assign r_ext = PROD_W'(r);
  assign magnitude = r_ext + ({PROD_W{half[0]}} & (r_ext <<< 1)) +
      ({PROD_W{half[1]}} & (r_ext <<< 2)) + ({PROD_W{half[2]}} & (r_ext <<< 3));
  assign product = positive ? magnitude : -magnitude;

endmodule
