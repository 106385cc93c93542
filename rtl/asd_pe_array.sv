// Search PE array with per-context free status and the registered result collector.
module asd_pe_array
  import asd_pkg::*;
  import asd_pe_pkg::*;
#(
    parameter int NUM_PE = 24,
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W = $clog2(NUM_CTX),
    localparam int COLLECT_GROUP = 6,  // PEs per group
    localparam int NUM_GROUPS = (NUM_PE + COLLECT_GROUP - 1) / COLLECT_GROUP,
    localparam int PICK_N = 8,  // round-robin width
    localparam int PICK_W = $clog2(PICK_N)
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

  // First candidate above the last pick, else the lowest candidate
  function automatic logic [PICK_W-1:0] round_robin(logic [PICK_N-1:0] candidates,
                                                    logic [PICK_W-1:0] last);
    logic [PICK_W-1:0] pick;
    pick = '0;
    for (int i = PICK_N - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        pick = PICK_W'(i);
      end
    end
    for (int i = PICK_N - 1; i >= 0; i--) begin
      if (candidates[i] && PICK_W'(i) > last) begin
        pick = PICK_W'(i);
      end
    end
    return pick;
  endfunction

  function automatic logic dropped(sym_tag_t tag, logic [K_W-1:0] k);
    return tim_abort || (tim_flush_valid && tag == tim_flush_tag && k >= tim_flush_k);
  endfunction

  logic [NUM_PE-1:0] result_valid;
  logic [NUM_PE-1:0] result_ready;
  result_t result[NUM_PE];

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
        .result_valid(result_valid[p]),
        .result_ready(result_ready[p]),
        .result(result[p])
    );
  end

  // OUTPUT REGISTER
  logic output_valid_q;
  result_t output_q;
  logic [PICK_W-1:0] output_last_q;
  logic [NUM_GROUPS-1:0] group_valid;
  logic [NUM_GROUPS-1:0] group_drop;
  logic [NUM_GROUPS-1:0] group_candidate;
  logic [NUM_GROUPS-1:0] group_take;
  result_t group_result[NUM_GROUPS];
  logic output_free;
  logic output_load;
  logic [PICK_W-1:0] output_pick;
  result_t output_next;

  assign group_candidate = group_valid & ~group_drop;
  assign output_free = !output_valid_q || pe_llr_result_ready;
  assign output_load = output_free && (group_candidate != '0);
  assign output_pick = round_robin(PICK_N'(group_candidate), output_last_q);

  always_comb begin
    output_next = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_take[g] = output_load && (output_pick == PICK_W'(g));
      output_next   = output_next | ((output_pick == PICK_W'(g)) ? group_result[g] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
      output_last_q  <= PICK_W'(NUM_GROUPS - 1);
    end else if (output_load) begin
      output_valid_q <= 1'b1;
      output_last_q  <= output_pick;
    end else if (output_free) begin
      output_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (output_load) begin
      output_q <= output_next;
    end
  end

  assign pe_llr_result_valid = output_valid_q;
  assign pe_llr_result = output_q;

  // GROUP REGISTERS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * COLLECT_GROUP;
    localparam int SIZE = (NUM_PE - FIRST < COLLECT_GROUP) ? NUM_PE - FIRST : COLLECT_GROUP;

    logic [PICK_N-1:0] pe_candidate;
    logic valid_q;
    result_t result_q;
    logic [PICK_W-1:0] last_q;
    logic [PICK_W-1:0] pick;
    result_t next;
    logic drop;
    logic free;
    logic load;

    always_comb begin
      pe_candidate = '0;
      for (int i = 0; i < SIZE; i++) begin
        pe_candidate[i] = result_valid[FIRST+i] && !dropped(result[FIRST+i].tag, result[FIRST+i].k);
      end
    end

    always_comb begin
      next = '0;
      for (int i = 0; i < SIZE; i++) begin
        next = next | ((pick == PICK_W'(i)) ? result[FIRST+i] : '0);
      end
    end

    assign drop = valid_q && dropped(result_q.tag, result_q.k);
    assign free = !valid_q || group_take[g] || drop;
    assign load = free && (pe_candidate != '0);
    assign pick = round_robin(pe_candidate, last_q);

    for (genvar i = 0; i < SIZE; i++) begin : g_ready
      assign result_ready[FIRST+i] = load && (pick == PICK_W'(i));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        last_q  <= PICK_W'(SIZE - 1);
      end else if (load) begin
        valid_q <= 1'b1;
        last_q  <= pick;
      end else if (free) begin
        valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        result_q <= next;
      end
    end

    assign group_valid[g]  = valid_q;
    assign group_drop[g]   = drop;
    assign group_result[g] = result_q;
  end

endmodule
