// Simulation model of the fakeregfile_64x64 macro.
module fakeregfile_64x64 (
    input  logic          rclk,
    input  logic          ren_in,
    input  logic [ 6-1:0] raddr_in,
    output logic [64-1:0] rdata_out,
    input  logic          wclk,
    input  logic          wen_in,
    input  logic [ 6-1:0] waddr_in,
    input  logic [64-1:0] wdata_in,
    input  logic [64-1:0] wmask_in
);

  logic [64-1:0] mem_q[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
