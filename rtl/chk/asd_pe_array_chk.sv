// Bound checker for asd_pe_array: start rules, the cut delay and the registered result collector.
module asd_pe_array_chk
  import asd_pkg::*;
#(
    parameter  int NUM_PE        = 24,
    localparam int NUM_CTX       = NUM_PE * CTX_PER_PE,
    localparam int CTX_W         = $clog2(NUM_CTX),
    localparam int COLLECT_GROUP = 6,
    localparam int NUM_GROUPS    = (NUM_PE + COLLECT_GROUP - 1) / COLLECT_GROUP,
    localparam int GROUP_PE      = (NUM_PE < COLLECT_GROUP) ? NUM_PE : COLLECT_GROUP,
    localparam int ROUND         = GROUP_PE * NUM_GROUPS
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
    input logic [NUM_GROUPS-1:0][1:0] group_valid,
    input logic [1:0] output_valid,
    input result_t output_entry[2],
    input logic [NUM_GROUPS-1:0] output_grant,
    input logic pe_llr_result_valid,
    input logic pe_llr_result_ready,
    input result_t pe_llr_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ENTRIES = 512;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int AGE_W = 16;

  // CUT
  // The checker delays the timing unit's pulses itself.
  logic cut_abort_q;
  logic cut_flush_valid_q;
  sym_tag_t cut_flush_tag_q;
  logic [K_W-1:0] cut_flush_k_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_abort_q <= 1'b0;
      cut_flush_valid_q <= 1'b0;
      cut_flush_tag_q <= '0;
      cut_flush_k_q <= '0;
    end else begin
      cut_abort_q <= tim_abort;
      cut_flush_valid_q <= tim_flush_valid;
      cut_flush_tag_q <= tim_flush_tag;
      cut_flush_k_q <= tim_flush_k;
    end
  end

  function automatic logic matched(sym_tag_t tag, logic [K_W-1:0] k);
    return cut_abort_q || (cut_flush_valid_q && tag == cut_flush_tag_q && k >= cut_flush_k_q);
  endfunction

  // First index of candidates after last, wrapping around within size, as a one-hot vector
  function automatic logic [COLLECT_GROUP-1:0] pick_after(logic [COLLECT_GROUP-1:0] candidates,
                                                          int last, int size);
    logic [COLLECT_GROUP-1:0] pick;
    pick = '0;
    for (int step = size; step >= 1; step--) begin
      for (int i = 0; i < COLLECT_GROUP; i++) begin
        if (i == (last + step) % size && candidates[i]) begin
          pick = '0;
          pick[i] = 1'b1;
        end
      end
    end
    return pick;
  endfunction

  logic held_q;
  result_t held_result_q;
  logic [NUM_PE-1:0] pe_candidate;
  logic [NUM_PE-1:0] pe_candidate_q;
  logic [NUM_PE-1:0] pe_take;
  logic [NUM_PE-1:0] pe_enter;
  logic [NUM_GROUPS-1:0] group_nonempty;
  logic [NUM_GROUPS-1:0] group_granted;

  assign pe_take = result_valid & result_ready;

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      pe_candidate[p] = result_valid[p] && !result_ready[p] && !matched(result[p].tag, result[p].k);
      pe_enter[p] = pe_take[p] && !matched(result[p].tag, result[p].k);
    end
    group_granted = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_nonempty[g] = group_valid[g][0];
    end
    for (int p = 0; p < NUM_PE; p++) begin
      group_granted[p/COLLECT_GROUP] |= result_ready[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      pe_candidate_q <= '0;
    end else begin
      held_q <= pe_llr_result_valid && !pe_llr_result_ready;
      pe_candidate_q <= pe_candidate;
    end
  end

  always_ff @(posedge clk) begin
    held_result_q <= pe_llr_result;
  end

  // POINTERS
  // Last pick of each group and of the output, followed from the grants
  int group_last_q  [NUM_GROUPS];
  int output_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_last_q[g] <= ((NUM_PE - g * COLLECT_GROUP < COLLECT_GROUP) ?
                            NUM_PE - g * COLLECT_GROUP : COLLECT_GROUP) - 1;
      end
      output_last_q <= NUM_GROUPS - 1;
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (result_ready[p]) begin
          group_last_q[p/COLLECT_GROUP] <= p % COLLECT_GROUP;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (output_grant[g]) begin
          output_last_q <= g;
        end
      end
    end
  end

  // STALL FLAGS
  // A hold bound applies only while the LLR unit has been ready on every cycle since the cycle
  // before the result entered its register. One ready cycle leaves at most one result in the
  // output buffer, and the bounds start from there.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= pe_llr_result_ready;
    end
  end

  logic [AGE_W-1:0] pe_hold_q[NUM_PE];
  logic [NUM_PE-1:0] pe_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_stalled_q <= '0;
      for (int p = 0; p < NUM_PE; p++) begin
        pe_hold_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (!result_valid[p] || result_ready[p]) begin
          pe_hold_q[p] <= '0;
          pe_stalled_q[p] <= !pe_llr_result_ready || !ready_q;
        end else begin
          pe_hold_q[p] <= pe_hold_q[p] + 1'b1;
          pe_stalled_q[p] <= pe_stalled_q[p] || !pe_llr_result_ready;
        end
      end
    end
  end

  // ROUND-ROBIN PASSES
  // Grants of a level that went to another source while this one was a candidate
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
        if (!pe_candidate_q[p] || result_ready[p]) begin
          pe_passed_q[p] <= '0;
        end else if (group_granted[p/COLLECT_GROUP]) begin
          pe_passed_q[p] <= pe_passed_q[p] + 1'b1;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!group_nonempty[g] || output_grant[g]) begin
          group_passed_q[g] <= '0;
        end else if (output_grant != '0) begin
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
  logic [ENTRIES-1:0] in_output;
  logic [ENTRY_W-1:0] head_entry;

  assign head_entry = ENTRY_W'(pe_llr_result.seq);

  always_comb begin
    entering  = '0;
    duplicate = '0;
    in_output = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      if (pe_enter[p]) begin
        duplicate[ENTRY_W'(result[p].seq)] = entering[ENTRY_W'(result[p].seq)] ||
            inside_q[ENTRY_W'(result[p].seq)];
        entering[ENTRY_W'(result[p].seq)] = 1'b1;
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (output_valid[e]) begin
        in_output[ENTRY_W'(output_entry[e].seq)] = 1'b1;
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
          stalled_q[s] <= !pe_llr_result_ready || !ready_q;
        end else if (pe_llr_result_valid && head_entry == ENTRY_W'(s)) begin
          if (pe_llr_result_ready) begin
            inside_q[s] <= 1'b0;
          end
          stalled_q[s] <= stalled_q[s] || !pe_llr_result_ready;
        end else if (inside_q[s] && !in_output[s] && matched(tag_q[s], k_q[s])) begin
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
      if (pe_enter[p]) begin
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

  // OUTPUT BUFFER
  a_output_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) output_valid[1] |-> output_valid[0]);

  a_output_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_llr_result_valid == output_valid[0] &&
      (!output_valid[0] || pe_llr_result == output_entry[0]));

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> pe_llr_result_valid && pe_llr_result == held_result_q);

  // The output grant on a cycle is the pick over the groups that hold a result on that cycle,
  // so it is made from registers alone.
  a_output_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_grant == ((output_valid[1] || group_nonempty == '0) ? '0 :
                       NUM_GROUPS'(pick_after(
      COLLECT_GROUP'(group_nonempty), output_last_q, NUM_GROUPS
  ))));

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * COLLECT_GROUP;
    localparam int SIZE = (NUM_PE - FIRST < COLLECT_GROUP) ? NUM_PE - FIRST : COLLECT_GROUP;

    a_group_head_first :
    assert property (@(posedge clk) disable iff (!rst_n) group_valid[g][1] |-> group_valid[g][0]);

    // RESULT READY
    // The ready of a PE is its group's pick over the PEs that were candidates on the cycle
    // before, given room in the group buffer on this cycle. Nothing of the current cycle enters.
    a_ready_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_ready[FIRST+:SIZE] == ((group_valid[g][1] || pe_candidate_q[FIRST+:SIZE] == '0) ?
                                      '0 :
                                      SIZE'(pick_after(
        COLLECT_GROUP'(pe_candidate_q[FIRST+:SIZE]), group_last_q[g], SIZE
    ))));

    a_group_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(group_passed_q[g]) < NUM_GROUPS);
  end

  // FAIRNESS AND DELAY BOUND
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    a_pe_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(pe_passed_q[p]) < ((p / COLLECT_GROUP == NUM_GROUPS - 1) ?
                                NUM_PE - (NUM_GROUPS - 1) * COLLECT_GROUP : COLLECT_GROUP));

    a_pe_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[p] && !pe_stalled_q[p] |-> int'(pe_hold_q[p]) <= ROUND);
  end

  // NO LOSS OR DUPLICATION
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) duplicate == '0);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_llr_result_valid |-> inside_q[head_entry]);

  for (genvar s = 0; s < ENTRIES; s++) begin : g_seq
    a_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n)
        inside_q[s] && !stalled_q[s] |-> int'(age_q[s]) < 2 * NUM_GROUPS);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
