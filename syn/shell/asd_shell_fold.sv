// Register stage of a port shell, loaded with every input bit of the shell folded by XOR.
module asd_shell_fold #(
    parameter int IN_W  = 1,
    parameter int OUT_W = 1,
    parameter bit RESET = 1'b1
) (
    input logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,  // unused without RESET
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);

  logic [OUT_W-1:0] fold;

  // FOLD
  // Every further group of OUT_W input bits is rotated by one more place. Without it, two ports
  // that the parent drives from one net and that lie a whole number of groups apart cancel in
  // the XOR, and the logic behind them is removed.
  // Output bits past the input width take pairs of input bits, so that none is constant.
  always_comb begin
    fold = '0;
    for (int i = 0; i < IN_W; i++) begin
      fold[(i+i/OUT_W)%OUT_W] ^= in_bits[i];
    end
    for (int i = IN_W; i < OUT_W; i++) begin
      fold[i] = in_bits[i%IN_W] ^ in_bits[(i+1)%IN_W];
    end
  end

  // REGISTER
  if (RESET) begin : g_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_bits <= '0;
      end else begin
        out_bits <= fold;
      end
    end
  end else begin : g_no_reset
    always_ff @(posedge clk) begin
      out_bits <= fold;
    end
  end

endmodule
