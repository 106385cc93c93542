// Simulation model of the fakeram7_64x256 macro.
module fakeram7_64x256 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [  6-1:0] addr_in,
    input  logic [256-1:0] wd_in,
    output logic [256-1:0] rd_out
);

  logic [256-1:0] mem_q[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Output is X after a write or an idle cycle, as on the macro.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
