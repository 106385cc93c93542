// One RE buffer bank: a two-port RAM, so an ingest write never waits for a rotation read.
module asd_re_bank #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    // Ingest writes
    input logic              write_valid,
    input logic [ADDR_W-1:0] write_addr,
    input logic [ WIDTH-1:0] write_data,

    // Rotation reads, data on the next cycle
    input  logic              read_valid,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  asd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (read_valid),
      .raddr(read_addr),
      .rdata(read_data),
      .we   (write_valid),
      .waddr(write_addr),
      .wdata(write_data)
  );

endmodule
