// Bound checker for asd_re_records: no macro write into the row being read, and reads as written.
module asd_re_records_chk #(
    parameter  int DEPTH      = 512,
    parameter  int WIDTH      = 7,
    parameter  int ROW_ADDR_W = 7,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  write_valid,
    input logic [    ADDR_W-1:0] write_addr,
    input logic [     WIDTH-1:0] write_data,
    input logic                  read_valid,
    input logic [    ADDR_W-1:0] read_addr,
    input logic [     WIDTH-1:0] read_data,
    input logic                  ram_write,
    input logic [ROW_ADDR_W-1:0] ram_write_row,
    input logic                  pending_kept,
    input logic                  write_direct
);

  // SHADOW RECORDS
  // A record counts as known once written after reset, because reset drops a pending row.
  logic [WIDTH-1:0] shadow_q[DEPTH];
  logic [DEPTH-1:0] known_q;
  logic check;
  logic [WIDTH-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (write_valid) begin
      known_q[write_addr] <= 1'b1;
    end
  end

  assign check = read_valid && known_q[read_addr];

  always_ff @(posedge clk) begin
    if (write_valid) begin
      shadow_q[write_addr] <= write_data;
    end
    expected_q <= shadow_q[read_addr];
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  a_write_misses_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_write && read_valid |-> ram_write_row != read_addr[ROW_ADDR_W-1:0]);

  a_second_row_goes_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_kept && write_valid && write_addr[ROW_ADDR_W-1:0] != read_addr[ROW_ADDR_W-1:0]
        |-> write_direct);

  // The check is taken on the cycle after the read, so that the first edge of a reset that
  // starts from random flop values disables it.
  a_read_as_written :
  assert property (@(posedge clk) disable iff (!rst_n) check |=> read_data == expected_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
