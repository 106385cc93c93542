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
    localparam int ROUND = GROUP_PE * NUM_GROUPS,
    localparam int COLLECT_MAX = ROUND + 4 * ((ROUND > 2) ? ROUND : 2) + 2 * NUM_GROUPS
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
  // Collector state on the current cycle. The cut is the flush or abort of the cycle before.
  logic ctx_busy[NUM_CTX];
  int ctx_job[NUM_CTX];
  int ctx_done_at[NUM_CTX];
  logic pe_valid[NUM_PE];
  int pe_job[NUM_PE];
  int pe_last[NUM_PE];
  int group_count[NUM_GROUPS];
  int group_job[NUM_GROUPS][2];
  int group_grant[NUM_GROUPS];
  int group_last[NUM_GROUPS];
  int out_count;
  int out_job[2];
  int out_grant;
  int out_last;
  logic cut_abort;
  logic cut_flush_valid;
  sym_tag_t cut_flush_tag;
  logic [K_W-1:0] cut_flush_k;
  int done_at[MAX_JOBS];
  int resolved;

  function automatic logic dropped(int index);
    return cut_abort || (cut_flush_valid && job_start[index].job.tag == cut_flush_tag &&
                         job_start[index].job.k >= cut_flush_k);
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
      group_count[g] = 0;
      group_grant[g] = -1;
      group_last[g]  = group_size(g) - 1;
    end
    out_count = 0;
    out_grant = -1;
    out_last = NUM_GROUPS - 1;
    cut_abort = 1'b0;
    cut_flush_valid = 1'b0;
    cut_flush_tag = '0;
    cut_flush_k = '0;
    resolved = 0;
    checks = 0;
    errors = 0;
    max_delay = 0;
    wait (rst_n);
    forever begin
      int t;
      logic pe_taken[NUM_PE];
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
      for (int p = 0; p < NUM_PE; p++) begin
        checks++;
        if (u_array.result_ready[p] !== (group_grant[p/COLLECT_GROUP] == p % COLLECT_GROUP)) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: result_ready of PE %0d is %0b", NUM_PE, t, p,
                 u_array.result_ready[p]);
        end
      end
      checks++;
      if (pe_llr_result_valid !== (out_count > 0)) begin
        errors++;
        $error("NUM_PE %0d cycle %0d: result valid %0b, expected %0b", NUM_PE, t,
               pe_llr_result_valid, out_count > 0);
      end else if (out_count > 0) begin
        checks++;
        if (pe_llr_result !== expected(out_job[0])) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: result seq %0d, expected job %0d", NUM_PE, t,
                 pe_llr_result.seq, out_job[0]);
        end
      end

      // Output buffer
      if (out_count > 0 && pe_llr_result_ready) begin
        checks++;
        if (job_taken[out_job[0]]) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: job %0d taken twice", NUM_PE, t, out_job[0]);
        end
        job_taken[out_job[0]] = 1'b1;
        if (t - done_at[out_job[0]] > max_delay) begin
          max_delay = t - done_at[out_job[0]];
        end
        if (BURST && t - done_at[out_job[0]] > COLLECT_MAX) begin
          errors++;
          $error("NUM_PE %0d cycle %0d: job %0d taken %0d cycles after it finished", NUM_PE, t,
                 out_job[0], t - done_at[out_job[0]]);
        end
        resolved++;
        out_job[0] = out_job[1];
        out_count--;
      end

      // Group buffers: cut, then the output grant
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int kept;
        kept = 0;
        for (int e = 0; e < group_count[g]; e++) begin
          if (dropped(group_job[g][e])) begin
            resolved++;
          end else begin
            group_job[g][kept] = group_job[g][e];
            kept++;
          end
        end
        group_count[g] = kept;
      end
      if (out_grant >= 0 && group_count[out_grant] > 0) begin
        out_job[out_count] = group_job[out_grant][0];
        out_count++;
        group_job[out_grant][0] = group_job[out_grant][1];
        group_count[out_grant]--;
      end

      // Group grants of this cycle
      for (int p = 0; p < NUM_PE; p++) begin
        pe_taken[p] = 1'b0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (group_grant[g] >= 0) begin
          int p;
          p = g * COLLECT_GROUP + group_grant[g];
          pe_taken[p] = 1'b1;
          if (pe_valid[p] && !dropped(pe_job[p])) begin
            group_job[g][group_count[g]] = pe_job[p];
            group_count[g]++;
          end
        end
      end

      // Grants for the next cycle
      out_grant = -1;
      if (out_count < 2) begin
        candidates = new[NUM_GROUPS];
        for (int g = 0; g < NUM_GROUPS; g++) begin
          candidates[g] = group_count[g] > 0;
        end
        out_grant = first_after(candidates, out_last);
        if (out_grant >= 0) begin
          out_last = out_grant;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_grant[g] = -1;
        if (group_count[g] < 2) begin
          candidates = new[group_size(g)];
          for (int i = 0; i < group_size(g); i++) begin
            int p;
            p = g * COLLECT_GROUP + i;
            candidates[i] = pe_valid[p] && !pe_taken[p] && !dropped(pe_job[p]);
          end
          group_grant[g] = first_after(candidates, group_last[g]);
          if (group_grant[g] >= 0) begin
            group_last[g] = group_grant[g];
          end
        end
      end

      // PE registers
      for (int p = 0; p < NUM_PE; p++) begin
        logic pe_free;
        if (pe_valid[p] && dropped(pe_job[p])) begin
          resolved++;
        end
        pe_free = !pe_valid[p] || pe_taken[p] || dropped(pe_job[p]);
        candidates = new[CTX_PER_PE];
        for (int c = 0; c < CTX_PER_PE; c++) begin
          int index;
          index = p * CTX_PER_PE + c;
          candidates[c] = ctx_busy[index] && t >= ctx_done_at[index] && !dropped(ctx_job[index]);
        end
        pick = pe_free ? first_after(candidates, pe_last[p]) : -1;
        if (pick >= 0) begin
          pe_job[p] = ctx_job[p*CTX_PER_PE+pick];
          pe_last[p] = pick;
          ctx_busy[p*CTX_PER_PE+pick] = 1'b0;
        end
        pe_valid[p] = (pick >= 0) || !pe_free;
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

      // Cut of the next cycle
      cut_abort = tim_abort;
      cut_flush_valid = tim_flush_valid;
      cut_flush_tag = tim_flush_tag;
      cut_flush_k = tim_flush_k;

      if (errors > 10) begin
        $fatal(1, "NUM_PE %0d: too many errors", NUM_PE);
      end
    end
  end

  assign finished = (num_jobs > 0) && (resolved == num_jobs);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
