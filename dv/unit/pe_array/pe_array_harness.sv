// One PE array under random dispatch, flushes and backpressure, checked against a collector model.
module pe_array_harness
  import asd_pkg::*;
#(
    parameter  int NUM_PE   = 1,
    parameter  int MAX_JOBS = 4096,
    localparam int NUM_CTX  = NUM_PE * CTX_PER_PE,
    localparam int CTX_W    = $clog2(NUM_CTX)
) (
    input  logic   clk,
    input  logic   rst_n,
    input  cycle_t tim_now,
    input  int     num_jobs,
    input  int     seed,
    output int     checks,
    output int     errors,
    output logic   finished
);

  // JOBS, FILLED BY THE TESTBENCH
  pe_start_t job_start[MAX_JOBS];
  result_t job_expect[MAX_JOBS];
  int job_cycles[MAX_JOBS];

  logic disp_pe_start_valid;
  logic [CTX_W-1:0] disp_pe_ctx;
  pe_start_t disp_pe_start;
  logic [NUM_CTX-1:0] pe_disp_ctx_free;
  logic tim_abort;
  logic tim_flush_valid;
  sym_tag_t tim_flush_tag;
  logic [K_W-1:0] tim_flush_k;
  logic pe_llr_result_valid;
  logic pe_llr_result_ready;
  result_t pe_llr_result;

  asd_pe_array #(
      .NUM_PE(NUM_PE)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .disp_pe_start_valid(disp_pe_start_valid),
      .disp_pe_ctx(disp_pe_ctx),
      .disp_pe_start(disp_pe_start),
      .pe_disp_ctx_free(pe_disp_ctx_free),
      .tim_abort(tim_abort),
      .tim_flush_valid(tim_flush_valid),
      .tim_flush_tag(tim_flush_tag),
      .tim_flush_k(tim_flush_k),
      .pe_llr_result_valid(pe_llr_result_valid),
      .pe_llr_result_ready(pe_llr_result_ready),
      .pe_llr_result(pe_llr_result)
  );

  // STIMULUS
  int next_job;
  int pick_draw;

  initial begin
    disp_pe_start_valid = 1'b0;
    disp_pe_ctx = '0;
    disp_pe_start = '0;
    tim_abort = 1'b0;
    tim_flush_valid = 1'b0;
    tim_flush_tag = '0;
    tim_flush_k = '0;
    pe_llr_result_ready = 1'b1;
    void'($urandom(seed + NUM_PE));
    wait (rst_n);
    forever begin
      int free_count;
      @(negedge clk);
      disp_pe_start_valid = 1'b0;
      tim_abort = ($urandom % 6000 == 0);
      tim_flush_valid = ($urandom % 700 == 0);
      tim_flush_tag = sym_tag_t'($urandom);
      tim_flush_k = K_W'($urandom);
      pe_llr_result_ready = ($urandom % 5 != 0);
      free_count = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pe_disp_ctx_free[c] && c % CTX_PER_PE == int'(tim_now[1:0])) begin
          free_count++;
        end
      end
      if (next_job < num_jobs && free_count > 0 && ($urandom % 6 != 0)) begin
        pick_draw = int'($urandom % free_count);
        for (int c = 0; c < NUM_CTX; c++) begin
          if (pe_disp_ctx_free[c] && c % CTX_PER_PE == int'(tim_now[1:0])) begin
            if (pick_draw == 0) begin
              disp_pe_ctx = CTX_W'(c);
            end
            pick_draw--;
          end
        end
        disp_pe_start_valid = 1'b1;
        disp_pe_start = job_start[next_job];
      end
    end
  end

  // COLLECTOR MODEL
  // A context is busy from its start until its PE result register loads it
  // or it is dropped, and it is finished from start plus the expected cycle
  // count. Each PE register and the output register load by round robin on
  // every cycle on which they are empty or taken. PE registers and contexts
  // are dropped by flushes and aborts, the output register never.
  logic model_busy[NUM_CTX];
  int model_job[NUM_CTX];
  cycle_t model_full_at[NUM_CTX];
  logic model_pe_valid[NUM_PE];
  int model_pe_job[NUM_PE];
  int model_pe_last[NUM_PE];
  logic model_out_valid;
  int model_out_job;
  int model_last;
  int resolved;

  function automatic logic dropped(logic [11:0] index);
    return tim_abort || (tim_flush_valid && job_start[index].job.tag == tim_flush_tag &&
                         job_start[index].job.k >= tim_flush_k);
  endfunction

  initial begin
    for (int c = 0; c < NUM_CTX; c++) begin
      model_busy[c] = 1'b0;
    end
    for (int p = 0; p < NUM_PE; p++) begin
      model_pe_valid[p] = 1'b0;
      model_pe_last[p]  = CTX_PER_PE - 1;
    end
    model_out_valid = 1'b0;
    model_last = NUM_PE - 1;
    resolved = 0;
    checks = 0;
    errors = 0;
    next_job = 0;
    wait (rst_n);
    forever begin
      logic [NUM_PE-1:0] pe_candidates;
      logic [NUM_PE-1:0] pe_above;
      int pick;
      @(posedge clk);

      // Free status seen by the dispatcher on this cycle
      for (int c = 0; c < NUM_CTX; c++) begin
        checks++;
        if (pe_disp_ctx_free[c] !== !model_busy[c]) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: context %0d free %0b, expected %0b", NUM_PE, tim_now, c,
                 pe_disp_ctx_free[c], !model_busy[c]);
        end
      end

      // Output register
      checks++;
      if (pe_llr_result_valid !== model_out_valid) begin
        errors++;
        $error("NUM_PE %0d cycle %0d: result valid %0b, expected %0b", NUM_PE, tim_now,
               pe_llr_result_valid, model_out_valid);
      end
      if (model_out_valid && pe_llr_result_ready) begin
        checks++;
        if (pe_llr_result !== job_expect[model_out_job]) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: job %0d result differs (nodes %0d expected %0d)", NUM_PE,
                 tim_now, model_out_job, pe_llr_result.nodes, job_expect[model_out_job].nodes);
        end
        model_out_valid = 1'b0;
        resolved++;
      end

      // Drops
      for (int c = 0; c < NUM_CTX; c++) begin
        if (model_busy[c] && dropped(12'(model_job[c]))) begin
          model_busy[c] = 1'b0;
          resolved++;
        end
      end
      for (int p = 0; p < NUM_PE; p++) begin
        if (model_pe_valid[p] && dropped(12'(model_pe_job[p]))) begin
          model_pe_valid[p] = 1'b0;
          resolved++;
        end
      end

      // Output register load from the PE registers
      pe_above = '0;
      for (int p = 0; p < NUM_PE; p++) begin
        pe_candidates[p] = model_pe_valid[p];
        pe_above[p] = pe_candidates[p] && (p > model_last);
      end
      if (pe_above != '0) begin
        pe_candidates = pe_above;
      end
      pick = -1;
      for (int p = NUM_PE - 1; p >= 0; p--) begin
        if (pe_candidates[p]) begin
          pick = p;
        end
      end
      if (pick >= 0 && !model_out_valid) begin
        model_out_valid = 1'b1;
        model_out_job = model_pe_job[pick];
        model_last = pick;
        model_pe_valid[pick] = 1'b0;
      end

      // PE register loads from the finished contexts
      for (int p = 0; p < NUM_PE; p++) begin
        logic [CTX_PER_PE-1:0] candidates;
        logic [CTX_PER_PE-1:0] above;
        int local_pick;
        for (int c = 0; c < CTX_PER_PE; c++) begin
          candidates[c] = model_busy[CTX_PER_PE*p+c] && (tim_now >= model_full_at[CTX_PER_PE*p+c]);
          above[c] = candidates[c] && (c > model_pe_last[p]);
        end
        if (above != '0) begin
          candidates = above;
        end
        local_pick = -1;
        for (int c = CTX_PER_PE - 1; c >= 0; c--) begin
          if (candidates[c]) begin
            local_pick = c;
          end
        end
        if (local_pick >= 0 && !model_pe_valid[p]) begin
          model_pe_valid[p] = 1'b1;
          model_pe_job[p] = model_job[CTX_PER_PE*p+local_pick];
          model_pe_last[p] = local_pick;
          model_busy[CTX_PER_PE*p+local_pick] = 1'b0;
        end
      end

      // Start
      if (disp_pe_start_valid) begin
        if (dropped(12'(next_job))) begin
          resolved++;
        end else begin
          model_busy[disp_pe_ctx] = 1'b1;
          model_job[disp_pe_ctx] = next_job;
          model_full_at[disp_pe_ctx] = tim_now + cycle_t'(job_cycles[next_job]);
        end
        next_job++;
      end

      if (errors > 10) begin
        $fatal(1, "NUM_PE %0d: too many errors", NUM_PE);
      end
    end
  end

  assign finished = (num_jobs > 0) && (resolved == num_jobs);

endmodule
