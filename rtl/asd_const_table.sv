// Constellation factor and its square per modulation.
module asd_const_table
  import asd_pkg::*;
(
    input  mod_e        mod,
    output logic [15:0] factor,        // c, UQ0.16
    output logic [15:0] factor_square  // c^2, UQ0.16
);

  always_comb begin
    unique case (mod)
      MOD_QPSK: begin
        factor = 16'd46341;
        factor_square = 16'd32768;
      end
      MOD_QAM16: begin
        factor = 16'd20724;
        factor_square = 16'd6554;
      end
      MOD_QAM64: begin
        factor = 16'd10112;
        factor_square = 16'd1560;
      end
      default: begin
        factor = 16'd5026;
        factor_square = 16'd386;
      end
    endcase
  end

endmodule
