// Reset synchronizer: asserts at once, releases on the second clock edge.
module asd_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic gate_sync_n
);

  // The last stage is the block's reset, so it is both a data flop here and an
  // asynchronous reset downstream.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // A copy of the last stage drives the port gates alone, so that the path from it to the
  // ports does not carry the load of every unit reset tree. It is held inverted in a flop that
  // sets on reset, because synthesis merges two flops of equal input and reset into one.
  logic gate_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_hold_q <= 1'b1;
    end else begin
      gate_hold_q <= !sync_q[0];
    end
  end

  assign rst_sync_n  = sync_q[1];
  assign gate_sync_n = !gate_hold_q;

endmodule
