// Stand-in search PE for the collector test: four timed contexts and the PE result register.
module asd_pe
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The stand-in counts its own cycles, so the phase is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTX_LOCAL_W-1:0] tim_phase,
    /* verilator lint_on UNUSEDSIGNAL */

    // START
    input logic start_valid,
    input logic [CTX_LOCAL_W-1:0] start_ctx,
    // Only the identifying fields and the budget reach the result.
    /* verilator lint_off UNUSEDSIGNAL */
    input pe_start_t start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CTX_PER_PE-1:0] ctx_free,

    // FLUSH AND ABORT
    input logic               tim_abort,
    input logic               tim_flush_valid,
    input sym_tag_t           tim_flush_tag,
    input logic     [K_W-1:0] tim_flush_k,

    // RESULT
    output logic    result_valid,
    input  logic    result_ready,
    output result_t result
);

  localparam int COUNT_W = 11;

  function automatic logic flush_match(sym_tag_t tag, logic [K_W-1:0] k);
    return tim_abort || (tim_flush_valid && tag == tim_flush_tag && k >= tim_flush_k);
  endfunction

  // CONTEXTS
  // A context is busy from its start and finished once its count reaches zero.
  logic [CTX_PER_PE-1:0] busy_q;
  logic [COUNT_W-1:0] count_q[CTX_PER_PE];
  result_t ctx_result_q[CTX_PER_PE];
  logic [CTX_PER_PE-1:0] finished;
  logic [CTX_PER_PE-1:0] candidate;
  logic [CTX_PER_PE-1:0] ctx_drop;

  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      finished[c]  = busy_q[c] && count_q[c] == '0;
      ctx_drop[c]  = busy_q[c] && flush_match(ctx_result_q[c].tag, ctx_result_q[c].k);
      candidate[c] = finished[c] && !ctx_drop[c];
      ctx_free[c]  = !busy_q[c];
    end
  end

  // RESULT REGISTER
  logic valid_q;
  result_t result_q;
  logic [CTX_LOCAL_W-1:0] last_q;
  logic [CTX_LOCAL_W-1:0] pick;
  logic free;
  logic load;

  always_comb begin
    pick = '0;
    for (int c = CTX_PER_PE - 1; c >= 0; c--) begin
      if (candidate[c]) begin
        pick = CTX_LOCAL_W'(c);
      end
    end
    for (int c = CTX_PER_PE - 1; c >= 0; c--) begin
      if (candidate[c] && CTX_LOCAL_W'(c) > last_q) begin
        pick = CTX_LOCAL_W'(c);
      end
    end
  end

  assign free = !valid_q || result_ready || flush_match(result_q.tag, result_q.k);
  assign load = free && (candidate != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      last_q  <= CTX_LOCAL_W'(CTX_PER_PE - 1);
    end else if (load) begin
      valid_q <= 1'b1;
      last_q  <= pick;
    end else if (free) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      result_q <= ctx_result_q[pick];
    end
  end

  assign result_valid = valid_q;
  assign result = result_q;

  // CONTEXT UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        count_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (ctx_drop[c] || (load && pick == CTX_LOCAL_W'(c))) begin
          busy_q[c] <= 1'b0;
        end else if (start_valid && start_ctx == CTX_LOCAL_W'(c) && !flush_match(
                start.job.tag, start.job.k
            )) begin
          busy_q[c]  <= 1'b1;
          count_q[c] <= COUNT_W'(4 * int'(start.budget) + 8);
        end else if (busy_q[c] && count_q[c] != '0) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (start_valid && start_ctx == CTX_LOCAL_W'(c)) begin
        ctx_result_q[c] <= '0;
        ctx_result_q[c].seq <= start.job.seq;
        ctx_result_q[c].tag <= start.job.tag;
        ctx_result_q[c].k <= start.job.k;
        ctx_result_q[c].layers <= start.job.layers;
        ctx_result_q[c].inv_noise <= start.job.inv_noise;
        ctx_result_q[c].nodes <= start.budget;
      end
    end
  end

endmodule
