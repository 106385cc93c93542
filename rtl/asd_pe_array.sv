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

  // CUT REGISTERS
  // Each group gets its own copy of the flush and abort pulses, one cycle late, so that no
  // path runs from the timing unit through the array.
  logic [NUM_GROUPS-1:0] cut_abort_q;
  logic [NUM_GROUPS-1:0] cut_flush_valid_q;
  sym_tag_t cut_flush_tag_q[NUM_GROUPS];
  logic [K_W-1:0] cut_flush_k_q[NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_cut
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_abort_q[g] <= 1'b0;
        cut_flush_valid_q[g] <= 1'b0;
        cut_flush_tag_q[g] <= '0;
        cut_flush_k_q[g] <= '0;
      end else begin
        cut_abort_q[g] <= tim_abort;
        cut_flush_valid_q[g] <= tim_flush_valid;
        cut_flush_tag_q[g] <= tim_flush_tag;
        cut_flush_k_q[g] <= tim_flush_k;
      end
    end
  end

  logic [NUM_PE-1:0] result_valid;
  logic [NUM_PE-1:0] result_ready;
  result_t result[NUM_PE];

  // PES
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    localparam int GROUP = p / COLLECT_GROUP;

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
        .tim_abort(cut_abort_q[GROUP]),
        .tim_flush_valid(cut_flush_valid_q[GROUP]),
        .tim_flush_tag(cut_flush_tag_q[GROUP]),
        .tim_flush_k(cut_flush_k_q[GROUP]),
        .result_valid(result_valid[p]),
        .result_ready(result_ready[p]),
        .result(result[p])
    );
  end

  // GROUP BUFFERS
  // Entry 0 is the head. The output grant takes the head that is left after the cut.
  logic [NUM_GROUPS-1:0] output_grant_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_GROUPS-1:0][1:0] group_valid;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_GROUPS-1:0] group_head_valid;
  logic [NUM_GROUPS-1:0] group_next_nonempty;
  result_t group_head[NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * COLLECT_GROUP;
    localparam int SIZE = (NUM_PE - FIRST < COLLECT_GROUP) ? NUM_PE - FIRST : COLLECT_GROUP;

    function automatic logic matched(sym_tag_t tag, logic [K_W-1:0] k);
      return cut_abort_q[g] ||
          (cut_flush_valid_q[g] && tag == cut_flush_tag_q[g] && k >= cut_flush_k_q[g]);
    endfunction

    logic [1:0] valid_q;
    result_t entry_q[2];
    logic [SIZE-1:0] grant_q;
    logic [PICK_W-1:0] last_q;
    logic [1:0] kept;
    logic second_valid;
    logic out_move;
    logic [SIZE-1:0] pe_kept;
    logic in_move;
    result_t in_result;
    logic [1:0] remain_valid;
    result_t remain[2];
    logic [1:0] next_valid;
    result_t next_entry[2];
    logic [PICK_N-1:0] candidate;
    logic space;
    logic grant;
    logic [PICK_W-1:0] pick;

    // Cut and output move
    assign kept = {
      valid_q[1] && !matched(entry_q[1].tag, entry_q[1].k),
      valid_q[0] && !matched(entry_q[0].tag, entry_q[0].k)
    };
    assign group_head_valid[g] = kept != '0;
    assign group_head[g] = kept[0] ? entry_q[0] : entry_q[1];
    assign second_valid = kept == 2'b11;
    assign out_move = output_grant_q[g] && group_head_valid[g];

    always_comb begin
      if (out_move) begin
        remain_valid = {1'b0, second_valid};
        remain[0] = entry_q[1];
      end else begin
        remain_valid = {second_valid, group_head_valid[g]};
        remain[0] = group_head[g];
      end
      remain[1] = entry_q[1];
    end

    // Granted PE
    always_comb begin
      in_result = '0;
      for (int i = 0; i < SIZE; i++) begin
        pe_kept[i] = result_valid[FIRST+i] && !matched(result[FIRST+i].tag, result[FIRST+i].k);
        in_result  = in_result | (grant_q[i] ? result[FIRST+i] : '0);
      end
    end

    assign in_move = (grant_q & pe_kept) != '0;

    always_comb begin
      next_valid = remain_valid;
      next_entry = remain;
      if (in_move) begin
        if (remain_valid[0]) begin
          next_valid[1] = 1'b1;
          next_entry[1] = in_result;
        end else begin
          next_valid[0] = 1'b1;
          next_entry[0] = in_result;
        end
      end
    end

    // Grant for the next cycle
    always_comb begin
      candidate = '0;
      for (int i = 0; i < SIZE; i++) begin
        candidate[i] = pe_kept[i] && !grant_q[i];
      end
    end

    assign space = !next_valid[1];
    assign grant = space && (candidate != '0);
    assign pick = round_robin(candidate, last_q);
    assign group_next_nonempty[g] = next_valid[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
        grant_q <= '0;
        last_q  <= PICK_W'(SIZE - 1);
      end else begin
        valid_q <= next_valid;
        for (int i = 0; i < SIZE; i++) begin
          grant_q[i] <= grant && pick == PICK_W'(i);
        end
        if (grant) begin
          last_q <= pick;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (next_valid[0]) begin
        entry_q[0] <= next_entry[0];
      end
      if (next_valid[1]) begin
        entry_q[1] <= next_entry[1];
      end
    end

    assign result_ready[FIRST+:SIZE] = grant_q;
    assign group_valid[g] = valid_q;
  end

  // OUTPUT BUFFER
  // The output buffer is never cut. Its head is the collector's output.
  logic [1:0] output_valid_q;
  result_t output_q[2];
  logic [PICK_W-1:0] output_last_q;
  logic output_taken;
  logic output_in;
  result_t output_in_result;
  logic [1:0] output_remain_valid;
  logic [1:0] output_next_valid;
  result_t output_next[2];
  logic [PICK_N-1:0] output_candidate;
  logic output_grant;
  logic [PICK_W-1:0] output_pick;

  assign output_taken = output_valid_q[0] && pe_llr_result_ready;
  assign output_in = (output_grant_q & group_head_valid) != '0;

  always_comb begin
    output_in_result = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      output_in_result = output_in_result | (output_grant_q[g] ? group_head[g] : '0);
    end
  end

  always_comb begin
    output_remain_valid = output_taken ? {1'b0, output_valid_q[1]} : output_valid_q;
    output_next_valid = output_remain_valid;
    output_next[0] = output_taken ? output_q[1] : output_q[0];
    output_next[1] = output_q[1];
    if (output_in) begin
      if (output_remain_valid[0]) begin
        output_next_valid[1] = 1'b1;
        output_next[1] = output_in_result;
      end else begin
        output_next_valid[0] = 1'b1;
        output_next[0] = output_in_result;
      end
    end
  end

  assign output_candidate = PICK_N'(group_next_nonempty);
  assign output_grant = !output_next_valid[1] && (output_candidate != '0);
  assign output_pick = round_robin(output_candidate, output_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= '0;
      output_grant_q <= '0;
      output_last_q  <= PICK_W'(NUM_GROUPS - 1);
    end else begin
      output_valid_q <= output_next_valid;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        output_grant_q[g] <= output_grant && output_pick == PICK_W'(g);
      end
      if (output_grant) begin
        output_last_q <= output_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (output_next_valid[0]) begin
      output_q[0] <= output_next[0];
    end
    if (output_next_valid[1]) begin
      output_q[1] <= output_next[1];
    end
  end

  assign pe_llr_result_valid = output_valid_q[0];
  assign pe_llr_result = output_q[0];

endmodule
