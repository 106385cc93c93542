// One PE array under random or burst dispatch, checked against a cycle model of the collector rule.
// Job numbers and loop indices address the job arrays with their low bits only.
/* verilator lint_off UNUSEDSIGNAL */
module pe_array_harness
  import asd_pkg::*;
#(
    parameter int NUM_PE = 1,
    parameter int MAX_JOBS = 4096,
    parameter bit BURST = 1'b0,  // LLR always ready, no flush, jobs finish in bursts
    localparam int NUM_CTX = NUM_PE * CTX_PER_PE,
    localparam int CTX_W = $clog2(NUM_CTX),
    localparam int COLLECT_GROUP = 6,
    localparam int NUM_GROUPS = (NUM_PE + COLLECT_GROUP - 1) / COLLECT_GROUP,
    localparam int GROUP_PE = (NUM_PE < COLLECT_GROUP) ? NUM_PE : COLLECT_GROUP,
    localparam int COLLECT_MAX = (5 * GROUP_PE + 1) * NUM_GROUPS
) (
    input  logic   clk,
    input  logic   rst_n,
    input  cycle_t tim_now,
    input  int     num_jobs,
    input  int     seed,
    output int     checks,
    output int     errors,
    output int     max_delay,
    output logic   finished
);

  localparam int BURST_PERIOD = 128;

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

  // JOBS
  pe_start_t job_start[MAX_JOBS];
  logic job_taken[MAX_JOBS];
  int next_job;

  function automatic result_t expected(int index);
    result_t result;
    result = '0;
    result.seq = job_start[index].job.seq;
    result.tag = job_start[index].job.tag;
    result.k = job_start[index].job.k;
    result.layers = job_start[index].job.layers;
    result.inv_noise = job_start[index].job.inv_noise;
    result.nodes = job_start[index].budget;
    return result;
  endfunction

  // STIMULUS
  initial begin
    void'($urandom(seed + 100 * NUM_PE + int'(BURST)));
    for (int n = 0; n < MAX_JOBS; n++) begin
      job_start[n] = '0;
      job_start[n].job.seq = re_seq_t'(n);
      job_start[n].job.tag = sym_tag_t'($urandom);
      job_start[n].job.k = K_W'($urandom);
      job_start[n].job.layers = 3'(1 + $urandom % 4);
      job_start[n].job.inv_noise = INV_NOISE_W'($urandom);
      job_taken[n] = 1'b0;
    end
    disp_pe_start_valid = 1'b0;
    disp_pe_ctx = '0;
    disp_pe_start = '0;
    tim_abort = 1'b0;
    tim_flush_valid = 1'b0;
    tim_flush_tag = '0;
    tim_flush_k = '0;
    pe_llr_result_ready = 1'b1;
    next_job = 0;
    wait (rst_n);
    forever begin
      int free_count;
      int pick_draw;
      int budget;
      @(negedge clk);
      disp_pe_start_valid = 1'b0;
      if (!BURST) begin
        tim_abort = ($urandom % 6000 == 0);
        tim_flush_valid = ($urandom % 500 == 0);
        tim_flush_tag = sym_tag_t'($urandom);
        tim_flush_k = K_W'($urandom);
        pe_llr_result_ready = ($urandom % 5 != 0);
      end
      free_count = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pe_disp_ctx_free[c] && c % CTX_PER_PE == int'(tim_now[1:0])) begin
          free_count++;
        end
      end
      if (next_job < num_jobs && free_count > 0 && (BURST || $urandom % 6 != 0)) begin
        // The burst mode takes the lowest free context and aims every job at the next
        // multiple of BURST_PERIOD, so that all of them finish within four cycles.
        pick_draw = BURST ? 0 : int'($urandom % free_count);
        for (int c = 0; c < NUM_CTX; c++) begin
          if (pe_disp_ctx_free[c] && c % CTX_PER_PE == int'(tim_now[1:0])) begin
            if (pick_draw == 0) begin
              disp_pe_ctx = CTX_W'(c);
            end
            pick_draw--;
          end
        end
        if (BURST) begin
          budget = ((int'(tim_now) + 13 + BURST_PERIOD - 1) / BURST_PERIOD) * BURST_PERIOD;
          budget = (budget - int'(tim_now) - 9) / 4;
        end else begin
          budget = 1 + int'($urandom % 12);
        end
        job_start[next_job].budget = BUDGET_W'(budget);
        disp_pe_start_valid = 1'b1;
        disp_pe_start = job_start[next_job];
      end
    end
  end

  // COLLECTOR MODEL
  // Collector state on the current cycle
  logic ctx_busy[NUM_CTX];
  int ctx_job[NUM_CTX];
  int ctx_done_at[NUM_CTX];
  logic pe_valid[NUM_PE];
  int pe_job[NUM_PE];
  int pe_last[NUM_PE];
  logic group_valid[NUM_GROUPS];
  int group_job[NUM_GROUPS];
  int group_last[NUM_GROUPS];
  logic out_valid;
  int out_job;
  int out_last;
  int done_at[MAX_JOBS];
  int resolved;

  function automatic logic dropped(int index);
    return tim_abort || (tim_flush_valid && job_start[index].job.tag == tim_flush_tag &&
                         job_start[index].job.k >= tim_flush_k);
  endfunction

  function automatic int group_size(int g);
    return (NUM_PE - g * COLLECT_GROUP < COLLECT_GROUP) ? NUM_PE - g * COLLECT_GROUP : COLLECT_GROUP;
  endfunction

  // First candidate after the last pick, wrapping around, or -1
  function automatic int first_after(logic candidates[], int last);
    int size;
    size = candidates.size();
    for (int step = 1; step <= size; step++) begin
      int index;
      index = last + step;
      if (index >= size) begin
        index -= size;
      end
      if (candidates[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  initial begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_busy[c] = 1'b0;
    end
    for (int p = 0; p < NUM_PE; p++) begin
      pe_valid[p] = 1'b0;
      pe_last[p]  = CTX_PER_PE - 1;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_valid[g] = 1'b0;
      group_last[g]  = group_size(g) - 1;
    end
    out_valid = 1'b0;
    out_last = NUM_GROUPS - 1;
    resolved = 0;
    checks = 0;
    errors = 0;
    max_delay = 0;
    wait (rst_n);
    forever begin
      int t;
      logic out_free;
      logic group_free[NUM_GROUPS];
      logic pe_free[NUM_PE];
      logic candidates[];
      int pick;
      @(posedge clk);
      t = int'(tim_now);

      // Outputs on this cycle
      for (int c = 0; c < NUM_CTX; c++) begin
        checks++;
        if (pe_disp_ctx_free[c] !== !ctx_busy[c]) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: context %0d free %0b, expected %0b", NUM_PE, t, c,
                 pe_disp_ctx_free[c], !ctx_busy[c]);
        end
      end
      checks++;
      if (pe_llr_result_valid !== out_valid) begin
        errors++;
        $error("NUM_PE %0d cycle %0d: result valid %0b, expected %0b", NUM_PE, t,
               pe_llr_result_valid, out_valid);
      end else if (out_valid) begin
        checks++;
        if (pe_llr_result !== expected(out_job)) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: result seq %0d, expected job %0d", NUM_PE, t,
                 pe_llr_result.seq, out_job);
        end
      end

      // Output register
      out_free = !out_valid || pe_llr_result_ready;
      if (out_valid && pe_llr_result_ready) begin
        checks++;
        if (job_taken[out_job]) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: job %0d taken twice", NUM_PE, t, out_job);
        end
        job_taken[out_job] = 1'b1;
        if (t - done_at[out_job] > max_delay) begin
          max_delay = t - done_at[out_job];
        end
        if (BURST && t - done_at[out_job] > COLLECT_MAX) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: job %0d taken %0d cycles after it finished", NUM_PE, t,
                 out_job, t - done_at[out_job]);
        end
        resolved++;
      end
      candidates = new[NUM_GROUPS];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        candidates[g] = group_valid[g] && !dropped(group_job[g]);
        group_free[g] = !group_valid[g] || dropped(group_job[g]);
      end
      pick = out_free ? first_after(candidates, out_last) : -1;
      if (pick >= 0) begin
        out_job = group_job[pick];
        out_last = pick;
        group_free[pick] = 1'b1;
      end
      out_valid = (pick >= 0) || !out_free;

      // Group registers
      for (int p = 0; p < NUM_PE; p++) begin
        pe_free[p] = !pe_valid[p] || dropped(pe_job[p]);
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        candidates = new[group_size(g)];
        for (int i = 0; i < group_size(g); i++) begin
          int p;
          p = g * COLLECT_GROUP + i;
          candidates[i] = pe_valid[p] && !dropped(pe_job[p]);
        end
        if (group_valid[g] && dropped(group_job[g])) begin
          resolved++;
        end
        pick = group_free[g] ? first_after(candidates, group_last[g]) : -1;
        if (pick >= 0) begin
          group_job[g] = pe_job[g*COLLECT_GROUP+pick];
          group_last[g] = pick;
          pe_free[g*COLLECT_GROUP+pick] = 1'b1;
        end
        group_valid[g] = (pick >= 0) || !group_free[g];
      end

      // PE registers
      for (int p = 0; p < NUM_PE; p++) begin
        candidates = new[CTX_PER_PE];
        for (int c = 0; c < CTX_PER_PE; c++) begin
          int index;
          index = p * CTX_PER_PE + c;
          candidates[c] = ctx_busy[index] && t >= ctx_done_at[index] && !dropped(ctx_job[index]);
        end
        if (pe_valid[p] && dropped(pe_job[p])) begin
          resolved++;
        end
        pick = pe_free[p] ? first_after(candidates, pe_last[p]) : -1;
        if (pick >= 0) begin
          pe_job[p] = ctx_job[p*CTX_PER_PE+pick];
          pe_last[p] = pick;
          ctx_busy[p*CTX_PER_PE+pick] = 1'b0;
        end
        pe_valid[p] = (pick >= 0) || !pe_free[p];
      end

      // Contexts
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_busy[c] && dropped(ctx_job[c])) begin
          ctx_busy[c] = 1'b0;
          resolved++;
        end
      end
      if (disp_pe_start_valid) begin
        if (dropped(next_job)) begin
          resolved++;
        end else begin
          ctx_busy[disp_pe_ctx] = 1'b1;
          ctx_job[disp_pe_ctx] = next_job;
          ctx_done_at[disp_pe_ctx] = t + 4 * int'(disp_pe_start.budget) + 9;
          done_at[next_job] = ctx_done_at[disp_pe_ctx];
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
/* verilator lint_on UNUSEDSIGNAL */
