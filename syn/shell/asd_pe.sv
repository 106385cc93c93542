// Port shell of the search PE for synthesizing the PE array's collector without the search.
module asd_pe
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The shell has no issue loop and no flush of its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTX_LOCAL_W-1:0] tim_phase,
    /* verilator lint_on UNUSEDSIGNAL */

    // START
    input  logic                        start_valid,
    input  logic      [CTX_LOCAL_W-1:0] start_ctx,
    input  pe_start_t                   start,
    output logic      [ CTX_PER_PE-1:0] ctx_free,

    // FLUSH AND ABORT
    input logic               tim_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               tim_flush_valid,
    input sym_tag_t           tim_flush_tag,
    input logic     [K_W-1:0] tim_flush_k,
    /* verilator lint_on UNUSEDSIGNAL */

    // RESULT
    output logic    result_valid,
    input  logic    result_ready,
    output result_t result
);

  // Every result bit is loaded from its own bit of the start record or its inverse, so that
  // no bit of the collector's multiplexers is constant or merged with another.
  logic [CTX_PER_PE-1:0] busy_q;
  logic valid_q;
  result_t result_q;
  logic load;

  assign load = (!valid_q || result_ready) && (busy_q != '0) && !tim_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (tim_abort || (load && busy_q[c] && (busy_q & ((CTX_PER_PE'(1) << c) - 1'b1)) == '0)) begin
          busy_q[c] <= 1'b0;
        end else if (start_valid && start_ctx == CTX_LOCAL_W'(c)) begin
          busy_q[c] <= 1'b1;
        end
      end
      if (load) begin
        valid_q <= 1'b1;
      end else if (result_ready || tim_abort) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      result_q <= result_t'({start, ~start});
    end
  end

  assign ctx_free = ~busy_q;
  assign result_valid = valid_q;
  assign result = result_q;

endmodule
