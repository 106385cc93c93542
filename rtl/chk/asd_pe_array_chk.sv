// Bound checker for asd_pe_array: start rules and the registered result collector.
module asd_pe_array_chk
  import asd_pkg::*;
#(
    parameter  int NUM_PE        = 24,
    localparam int NUM_CTX       = NUM_PE * CTX_PER_PE,
    localparam int CTX_W         = $clog2(NUM_CTX),
    localparam int COLLECT_GROUP = 6,
    localparam int NUM_GROUPS    = (NUM_PE + COLLECT_GROUP - 1) / COLLECT_GROUP,
    localparam int GROUP_PE      = (NUM_PE < COLLECT_GROUP) ? NUM_PE : COLLECT_GROUP
) (
    input logic clk,
    input logic rst_n,
    // The checker reads only the fields that it checks.
    /* verilator lint_off UNUSEDSIGNAL */
    input cycle_t tim_now,
    input logic disp_pe_start_valid,
    input logic [CTX_W-1:0] disp_pe_ctx,
    input pe_start_t disp_pe_start,
    input logic [NUM_CTX-1:0] pe_disp_ctx_free,
    input logic tim_abort,
    input logic tim_flush_valid,
    input sym_tag_t tim_flush_tag,
    input logic [K_W-1:0] tim_flush_k,
    input logic [NUM_PE-1:0] result_valid,
    input logic [NUM_PE-1:0] result_ready,
    input result_t result[NUM_PE],
    input logic [NUM_GROUPS-1:0] group_valid,
    input logic [NUM_GROUPS-1:0] group_drop,
    input logic [NUM_GROUPS-1:0] group_take,
    input logic pe_llr_result_valid,
    input logic pe_llr_result_ready,
    input result_t pe_llr_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ENTRIES = 512;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int AGE_W = 16;

  function automatic logic flushed(sym_tag_t tag, logic [K_W-1:0] k);
    return tim_abort || (tim_flush_valid && tag == tim_flush_tag && k >= tim_flush_k);
  endfunction

  logic held_q;
  result_t held_result_q;
  logic output_free;
  logic [NUM_GROUPS-1:0] group_candidate;
  logic [NUM_GROUPS-1:0] group_free;
  logic [NUM_PE-1:0] pe_candidate;
  logic [NUM_PE-1:0] pe_take;
  logic [NUM_GROUPS-1:0] group_load;

  assign output_free = !pe_llr_result_valid || pe_llr_result_ready;
  assign group_candidate = group_valid & ~group_drop;
  assign group_free = ~group_valid | group_take | group_drop;
  assign pe_take = result_valid & result_ready;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      pe_candidate[p] = result_valid[p] && !flushed(result[p].tag, result[p].k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= pe_llr_result_valid && !pe_llr_result_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_result_q <= pe_llr_result;
  end

  // STALL FLAGS
  // A hold bound applies only while the LLR unit has been ready on every cycle since the
  // result entered its register.
  logic [AGE_W-1:0] pe_hold_q[NUM_PE];
  logic [NUM_PE-1:0] pe_stalled_q;
  logic [AGE_W-1:0] group_hold_q[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] group_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_stalled_q <= '0;
      group_stalled_q <= '0;
      for (int p = 0; p < NUM_PE; p++) begin
        pe_hold_q[p] <= '0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_hold_q[g] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (!result_valid[p] || pe_take[p]) begin
          pe_hold_q[p] <= '0;
          pe_stalled_q[p] <= 1'b0;
        end else begin
          pe_hold_q[p] <= pe_hold_q[p] + 1'b1;
          pe_stalled_q[p] <= pe_stalled_q[p] || !pe_llr_result_ready;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (group_free[g]) begin
          group_hold_q[g] <= '0;
          group_stalled_q[g] <= 1'b0;
        end else begin
          group_hold_q[g] <= group_hold_q[g] + 1'b1;
          group_stalled_q[g] <= group_stalled_q[g] || !pe_llr_result_ready;
        end
      end
    end
  end

  // ROUND-ROBIN PASSES
  // Loads of a register that went to another source while this one was a candidate
  logic [AGE_W-1:0] pe_passed_q[NUM_PE];
  logic [AGE_W-1:0] group_passed_q[NUM_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PE; p++) begin
        pe_passed_q[p] <= '0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_passed_q[g] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (!pe_candidate[p] || pe_take[p]) begin
          pe_passed_q[p] <= '0;
        end else if (group_load[p/COLLECT_GROUP]) begin
          pe_passed_q[p] <= pe_passed_q[p] + 1'b1;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!group_candidate[g] || group_take[g]) begin
          group_passed_q[g] <= '0;
        end else if (group_take != '0) begin
          group_passed_q[g] <= group_passed_q[g] + 1'b1;
        end
      end
    end
  end

  // SCOREBOARD
  // Results between a PE register and the LLR unit, by seq mod 512
  logic [ENTRIES-1:0] inside_q;
  logic [ENTRIES-1:0] stalled_q;
  logic [AGE_W-1:0] age_q[ENTRIES];
  sym_tag_t tag_q[ENTRIES];
  logic [K_W-1:0] k_q[ENTRIES];
  logic [ENTRIES-1:0] entering;
  logic [ENTRIES-1:0] duplicate;
  logic [ENTRY_W-1:0] output_entry;

  assign output_entry = ENTRY_W'(pe_llr_result.seq);

  always_comb begin
    entering  = '0;
    duplicate = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      if (pe_take[p]) begin
        duplicate[ENTRY_W'(result[p].seq)] = entering[ENTRY_W'(result[p].seq)] ||
            inside_q[ENTRY_W'(result[p].seq)];
        entering[ENTRY_W'(result[p].seq)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q  <= '0;
      stalled_q <= '0;
    end else begin
      for (int s = 0; s < ENTRIES; s++) begin
        if (entering[s]) begin
          inside_q[s]  <= 1'b1;
          stalled_q[s] <= 1'b0;
        end else if (pe_llr_result_valid && output_entry == ENTRY_W'(s)) begin
          if (pe_llr_result_ready) begin
            inside_q[s] <= 1'b0;
          end
          stalled_q[s] <= stalled_q[s] || !pe_llr_result_ready;
        end else if (inside_q[s] && flushed(tag_q[s], k_q[s])) begin
          inside_q[s] <= 1'b0;
        end else begin
          stalled_q[s] <= stalled_q[s] || !pe_llr_result_ready;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ENTRIES; s++) begin
      age_q[s] <= entering[s] ? '0 : age_q[s] + 1'b1;
    end
    for (int p = 0; p < NUM_PE; p++) begin
      if (pe_take[p]) begin
        tag_q[ENTRY_W'(result[p].seq)] <= result[p].tag;
        k_q[ENTRY_W'(result[p].seq)]   <= result[p].k;
      end
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous
  // use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // START RULES
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> pe_disp_ctx_free[disp_pe_ctx]);

  a_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> disp_pe_ctx[1:0] == tim_now[1:0]);

  a_start_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> disp_pe_start.budget >= 1 && disp_pe_start.budget <= 256);

  a_start_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid |-> disp_pe_start.job.layers >= 1 &&
      int'(disp_pe_start.job.layers) <= MAX_LAYERS);

  a_start_kbest :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pe_start_valid && disp_pe_start.search_mode == SEARCH_KBEST |->
      disp_pe_start.kbest_k >= 1 && int'(disp_pe_start.kbest_k) <= KBEST_MAX);

  // ONE RESULT PER REGISTER
  a_output_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_take));

  a_output_take_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (group_take & ~group_candidate) == '0);

  a_output_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) group_take != '0 |-> output_free);

  a_output_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_free && group_candidate != '0 |-> group_take != '0);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> pe_llr_result_valid && pe_llr_result == held_result_q);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * COLLECT_GROUP;
    localparam int SIZE = (NUM_PE - FIRST < COLLECT_GROUP) ? NUM_PE - FIRST : COLLECT_GROUP;

    assign group_load[g] = result_ready[FIRST+:SIZE] != '0;

    a_group_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(result_ready[FIRST+:SIZE]));

    a_group_take_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
        (result_ready[FIRST+:SIZE] & ~pe_candidate[FIRST+:SIZE]) == '0);

    a_group_take_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_ready[FIRST+:SIZE] != '0 |-> group_free[g]);

    a_group_load_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_free[g] && pe_candidate[FIRST+:SIZE] != '0 |-> result_ready[FIRST+:SIZE] != '0);

    a_group_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(group_passed_q[g]) < NUM_GROUPS);

    a_group_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_valid[g] && !group_stalled_q[g] |-> int'(group_hold_q[g]) < NUM_GROUPS);
  end

  // FAIRNESS AND DELAY BOUND
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    a_pe_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(pe_passed_q[p]) < ((p / COLLECT_GROUP == NUM_GROUPS - 1) ?
                                NUM_PE - (NUM_GROUPS - 1) * COLLECT_GROUP : COLLECT_GROUP));

    a_pe_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[p] && !pe_stalled_q[p] |-> int'(pe_hold_q[p]) < GROUP_PE * NUM_GROUPS);
  end

  // NO LOSS OR DUPLICATION
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) duplicate == '0);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_llr_result_valid |-> inside_q[output_entry]);

  for (genvar s = 0; s < ENTRIES; s++) begin : g_seq
    a_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n)
        inside_q[s] && !stalled_q[s] |-> int'(age_q[s]) <= NUM_GROUPS);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
