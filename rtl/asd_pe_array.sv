// Search PE array with per-context free status and the result collector.
module asd_pe_array
  import asd_pkg::*;
  import asd_pe_pkg::*;
#(
    parameter  int NUM_PE  = 24,
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W   = $clog2(NUM_CTX)
) (
    input logic   clk,
    input logic   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cycle_t tim_now, // only the issue phase in bits 1:0 is used
    /* verilator lint_on UNUSEDSIGNAL */

    // DISPATCH
    input  logic                    disp_pe_start_valid,
    input  logic      [  CTX_W-1:0] disp_pe_ctx,
    input  pe_start_t               disp_pe_start,
    output logic      [NUM_CTX-1:0] pe_disp_ctx_free,

    // FLUSH AND ABORT
    input logic               tim_abort,
    input logic               tim_flush_valid,
    input sym_tag_t           tim_flush_tag,
    input logic     [K_W-1:0] tim_flush_k,

    // RESULTS
    output logic    pe_llr_result_valid,
    input  logic    pe_llr_result_ready,
    output result_t pe_llr_result
);

  localparam int PE_W = (NUM_PE > 1) ? $clog2(NUM_PE) : 1;

  logic [NUM_PE-1:0] pe_result_valid;
  logic [NUM_PE-1:0] pe_result_ready;
  result_t pe_result[NUM_PE];

  // PES
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    logic start_valid;

    assign start_valid = disp_pe_start_valid && (((CTX_W + 1)'(disp_pe_ctx) >> CTX_LOCAL_W) == (CTX_W + 1)'(p));

    asd_pe u_pe (
        .clk(clk),
        .rst_n(rst_n),
        .tim_phase(tim_now[CTX_LOCAL_W-1:0]),
        .start_valid(start_valid),
        .start_ctx(disp_pe_ctx[CTX_LOCAL_W-1:0]),
        .start(disp_pe_start),
        .ctx_free(pe_disp_ctx_free[CTX_PER_PE*p+:CTX_PER_PE]),
        .tim_abort(tim_abort),
        .tim_flush_valid(tim_flush_valid),
        .tim_flush_tag(tim_flush_tag),
        .tim_flush_k(tim_flush_k),
        .result_valid(pe_result_valid[p]),
        .result_ready(pe_result_ready[p]),
        .result(pe_result[p])
    );
  end

  // COLLECTOR
  // One round robin over the PE result registers. A result that a flush
  // drops on this cycle is not a candidate.
  logic [PE_W-1:0] last_pick_q;
  logic output_valid_q;
  result_t output_q;
  logic [NUM_PE-1:0] candidate;
  logic [NUM_PE-1:0] after_last;
  logic [NUM_PE-1:0] grant;
  logic [PE_W-1:0] grant_index;
  logic collect;
  result_t granted;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      candidate[p] = pe_result_valid[p] && !tim_abort && !(tim_flush_valid &&
          pe_result[p].tag == tim_flush_tag && pe_result[p].k >= tim_flush_k);
      after_last[p] = candidate[p] && (p > int'(last_pick_q));
    end
  end

  // Round robin: the first candidate above the last pick, else the lowest
  always_comb begin
    logic [NUM_PE-1:0] candidates;
    candidates = (after_last != '0) ? after_last : candidate;
    grant = '0;
    grant_index = '0;
    for (int p = NUM_PE - 1; p >= 0; p--) begin
      if (candidates[p]) begin
        grant = '0;
        grant[p] = 1'b1;
        grant_index = PE_W'(p);
      end
    end
  end

  always_comb begin
    granted = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      granted = granted | (grant[p] ? pe_result[p] : '0);
    end
  end

  assign collect = (candidate != '0) && (!output_valid_q || pe_llr_result_ready);
  assign pe_result_ready = collect ? grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q <= PE_W'(NUM_PE - 1);
      output_valid_q <= 1'b0;
    end else begin
      if (collect) begin
        last_pick_q <= grant_index;
        output_valid_q <= 1'b1;
      end else if (pe_llr_result_ready) begin
        output_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (collect) begin
      output_q <= granted;
    end
  end

  assign pe_llr_result_valid = output_valid_q;
  assign pe_llr_result = output_q;

endmodule
