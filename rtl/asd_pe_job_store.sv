// Per-context job store of one search PE.
module asd_pe_job_store
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input  logic                        clk,
    input  logic                        write_valid,
    input  logic      [CTX_LOCAL_W-1:0] write_ctx,
    input  pe_start_t                   write_data,
    output pe_start_t                   entries    [CTX_PER_PE]
);

  // The entries hold data only. Every reader qualifies them with the
  // context state, which is reset.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (write_valid && write_ctx == CTX_LOCAL_W'(c)) begin
        entries[c] <= write_data;
      end
    end
  end

endmodule
