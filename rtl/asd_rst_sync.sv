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
  // ports does not carry the load of every unit reset tree. The keep stops synthesis from
  // merging it with its twin.
  (* keep *) logic gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
      gate_q <= 1'b0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
      gate_q <= sync_q[0];
    end
  end

  assign rst_sync_n  = sync_q[1];
  assign gate_sync_n = gate_q;

endmodule
