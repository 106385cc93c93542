// Unit testbench of one search PE against the reference model's search vectors.
module tb_pe;
  import asd_pkg::*;
  import asd_pe_pkg::*;

  localparam int MAX_JOBS = 8192;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  cycle_t tim_now;

  logic start_valid;
  logic [1:0] start_ctx;
  pe_start_t start;
  logic [CTX_PER_PE-1:0] ctx_free;
  logic tim_abort;
  logic tim_flush_valid;
  sym_tag_t tim_flush_tag;
  logic [K_W-1:0] tim_flush_k;
  logic result_valid;
  logic result_ready;
  result_t result;

  asd_pe u_pe (
      .clk(clk),
      .rst_n(rst_n),
      .tim_phase(tim_now[1:0]),
      .start_valid(start_valid),
      .start_ctx(start_ctx),
      .start(start),
      .ctx_free(ctx_free),
      .tim_abort(tim_abort),
      .tim_flush_valid(tim_flush_valid),
      .tim_flush_tag(tim_flush_tag),
      .tim_flush_k(tim_flush_k),
      .result_valid(result_valid),
      .result_ready(result_ready),
      .result(result)
  );

  // VECTORS
  pe_start_t job_start[MAX_JOBS];
  result_t job_expect[MAX_JOBS];
  int job_cycles[MAX_JOBS];
  int num_jobs;
  int checks;
  int errors;
  int seed;
  int cut_rate;  // cuts per thousand completion visits, 0 for none
  int end_cut_rate;  // cuts per thousand cycles at the end of a job, 0 for none
  int sweep_period;  // every n-th job is cut on a random cycle of its run, 0 for none

  initial begin
    string path;
    string mode;
    int file;
    int fields;
    int line_number;
    string line;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=<file> given");
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "all";
    end
    if (mode != "all" && mode != "df" && mode != "kbest") begin
      $fatal(1, "+mode must be all, df or kbest");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cuts=%d", cut_rate)) begin
      cut_rate = 0;
    end
    if (!$value$plusargs("endcuts=%d", end_cut_rate)) begin
      end_cut_rate = 0;
    end
    if (!$value$plusargs("cutsweep=%d", sweep_period)) begin
      sweep_period = 0;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    num_jobs = 0;
    line_number = 0;
    while (!$feof(
        file
    ) && num_jobs < MAX_JOBS) begin
      line = "";
      void'($fgets(line, file));
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      fields = $sscanf(line, "%h %h %d", job_start[num_jobs], job_expect[num_jobs],
                       job_cycles[num_jobs]);
      if (fields != 3) begin
        $fatal(1, "unparsed line %0d in %s", line_number, path);
      end
      if (mode == "all" || (mode == "df") == (job_start[num_jobs].search_mode == SEARCH_DF)) begin
        num_jobs++;
      end
    end
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() > 0 && line[0] != "#" && line[0] != "\n") begin
        $fatal(1, "%s holds more than %0d jobs", path, MAX_JOBS);
      end
    end
    $fclose(file);
    if (num_jobs == 0) begin
      $fatal(1, "no jobs in %s", path);
    end
  end

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_now <= '0;
    end else begin
      tim_now <= tim_now + 1'b1;
    end
  end

  // RESULT REGISTER MODEL STATE
  logic model_busy[CTX_PER_PE];
  int model_job[CTX_PER_PE];
  cycle_t model_finished_at[CTX_PER_PE];
  logic model_valid;
  int model_result_job;
  int model_last;

  // DISPATCH
  // With +cuts, a flush of one running job's tag and k or an abort is pulsed
  // while a leaf set of the job is in flight or while it walks a completion
  // path. The PE takes the cut on the cycle it is driven.
  int next_job;
  int done_jobs;
  int handover_age[CTX_PER_PE];
  int cuts_leafset_flush;
  int cuts_leafset_abort;
  int cuts_path_flush;
  int cuts_path_abort;
  int cuts_drain;
  int cuts_finished;
  int cuts_register;
  int cuts_start_dropped;
  int cuts_start_kept;
  int cycles_all_busy;
  logic sweep_armed[CTX_PER_PE];
  cycle_t sweep_at[CTX_PER_PE];
  int sweep_job[CTX_PER_PE];
  int sweep_search_hits;
  int sweep_end_count;
  logic [12:0] sweep_end_hits;  // bit i: a cut i cycles before the job's finish
  int path_visits;
  int path_descents;
  int restarts_after_leafset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        handover_age[c] <= 1000;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (u_pe.leafset_valid && u_pe.leafset.ctx == 2'(c)) begin
          handover_age[c] <= 0;
        end else if (handover_age[c] < 1000) begin
          handover_age[c] <= handover_age[c] + 1;
        end
      end
    end
  end

  function automatic logic cut_matches(logic abort, sym_tag_t tag, logic [K_W-1:0] k0,
                                       sym_tag_t job_tag, logic [K_W-1:0] job_k);
    return abort || (job_tag == tag && job_k >= k0);
  endfunction

  initial begin
    start_valid = 1'b0;
    start_ctx = '0;
    start = '0;
    result_ready = 1'b0;
    tim_abort = 1'b0;
    tim_flush_valid = 1'b0;
    tim_flush_tag = '0;
    tim_flush_k = '0;
    next_job = 0;
    void'($urandom(seed));
    wait (rst_n);
    forever begin
      @(negedge clk);
      start_valid = 1'b0;
      tim_abort = 1'b0;
      tim_flush_valid = 1'b0;
      result_ready = ($urandom % 4 != 0);
      if (cut_rate > 0) begin
        for (int c = 0; c < CTX_PER_PE; c++) begin
          logic in_flight;
          logic on_path;
          in_flight = model_busy[c] && handover_age[c] < 5 && !u_pe.ctx_done[c];
          on_path   = model_busy[c] && u_pe.s4_live && u_pe.s4_ctx_q == 2'(c) && u_pe.s4_path_q;
          // A job hands over far more leaf sets than it walks completion
          // paths, so the leaf-set cuts take a twentieth of the rate.
          if (!tim_abort && !tim_flush_valid && (in_flight || on_path) &&
              ($urandom % 20000 < (on_path ? 20 : 1) * cut_rate)) begin
            if ($urandom % 4 == 0) begin
              tim_abort = 1'b1;
              if (on_path) cuts_path_abort++;
              else cuts_leafset_abort++;
            end else begin
              tim_flush_valid = 1'b1;
              tim_flush_tag = job_start[model_job[c]].job.tag;
              tim_flush_k = job_start[model_job[c]].job.k;
              if (on_path) cuts_path_flush++;
              else cuts_leafset_flush++;
            end
          end
        end
      end
      // With +endcuts, a flush or an abort is pulsed in the last 12 cycles
      // of a job, while its finished context waits for the register, or
      // while its result sits in the register.
      if (end_cut_rate > 0) begin
        for (int c = 0; c < CTX_PER_PE; c++) begin
          if (!tim_abort && !tim_flush_valid && model_busy[c] &&
              tim_now + 12 >= model_finished_at[c] && ($urandom % 1000 < end_cut_rate)) begin
            cut_job(job_start[model_job[c]].job.tag, job_start[model_job[c]].job.k);
            if (tim_now >= model_finished_at[c]) cuts_finished++;
            else cuts_drain++;
          end
        end
        if (!tim_abort && !tim_flush_valid && model_valid && ($urandom % 1000 < end_cut_rate)) begin
          cut_job(job_start[model_result_job].job.tag, job_start[model_result_job].job.k);
          cuts_register++;
        end
      end
      // With +cutsweep, every n-th job is cut on a random cycle from its start
      // to one past its finish, half of them within the drain, and the run
      // must cut every cycle of the drain.
      if (sweep_period > 0) begin
        for (int c = 0; c < CTX_PER_PE; c++) begin
          int remaining;
          if (sweep_armed[c] && tim_now >= sweep_at[c] && !tim_abort && !tim_flush_valid) begin
            sweep_armed[c] = 1'b0;
            cut_job(job_start[sweep_job[c]].job.tag, job_start[sweep_job[c]].job.k);
            remaining = int'(model_finished_at[c] - tim_now);
            if (model_busy[c] && model_job[c] == sweep_job[c] && remaining >= 0) begin
              if (remaining <= 12) begin
                sweep_end_hits[remaining] = 1'b1;
                sweep_end_count++;
              end else begin
                sweep_search_hits++;
              end
            end
          end
        end
      end
      if (next_job < num_jobs && ctx_free[tim_now[1:0]] && ($urandom % 8 != 0)) begin
        start_valid = 1'b1;
        start_ctx = tim_now[1:0];
        start = job_start[next_job];
      end
    end
  end

  task automatic cut_job(sym_tag_t tag, logic [K_W-1:0] k);
    if ($urandom % 4 == 0) begin
      tim_abort = 1'b1;
    end else begin
      tim_flush_valid = 1'b1;
      tim_flush_tag = tag;
      tim_flush_k = k;
    end
  endtask

  // RESULT REGISTER MODEL
  // A context is finished from its start plus the expected cycle count. On
  // every cycle on which the register is empty or taken, the first finished
  // context after the one loaded last is loaded and is free on the next cycle.

  initial begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      model_busy[c] = 1'b0;
    end
    model_valid = 1'b0;
    model_last = CTX_PER_PE - 1;
    path_visits = 0;
    path_descents = 0;
    restarts_after_leafset = 0;
    cuts_leafset_flush = 0;
    cuts_leafset_abort = 0;
    cuts_path_flush = 0;
    cuts_path_abort = 0;
    cuts_drain = 0;
    cuts_finished = 0;
    cuts_register = 0;
    cuts_start_dropped = 0;
    cuts_start_kept = 0;
    cycles_all_busy = 0;
    sweep_search_hits = 0;
    sweep_end_count = 0;
    sweep_end_hits = '0;
    for (int c = 0; c < CTX_PER_PE; c++) begin
      sweep_armed[c] = 1'b0;
    end
    checks = 0;
    errors = 0;
    done_jobs = 0;
    wait (rst_n);
    forever begin
      logic [CTX_PER_PE-1:0] candidates;
      logic [CTX_PER_PE-1:0] above;
      int pick;
      @(posedge clk);

      for (int c = 0; c < CTX_PER_PE; c++) begin
        checks++;
        if (ctx_free[c] !== !model_busy[c]) begin
          errors++;
          $error("cycle %0d: context %0d free %0b, expected %0b", tim_now, c, ctx_free[c],
                 !model_busy[c]);
        end
      end

      checks++;
      if (result_valid !== model_valid) begin
        errors++;
        $error("cycle %0d: result valid %0b, expected %0b", tim_now, result_valid, model_valid);
      end
      if (model_valid && cut_matches(
              tim_abort,
              tim_flush_tag,
              tim_flush_k,
              job_start[model_result_job].job.tag,
              job_start[model_result_job].job.k
          ) && (tim_abort || tim_flush_valid)) begin
        model_valid = 1'b0;
        done_jobs++;
      end else if (model_valid && result_ready) begin
        check_result(model_result_job);
        model_valid = 1'b0;
        done_jobs++;
      end

      // Cut contexts are free on the next cycle and never report
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (model_busy[c] && (tim_abort || tim_flush_valid) && cut_matches(
                tim_abort,
                tim_flush_tag,
                tim_flush_k,
                job_start[model_job[c]].job.tag,
                job_start[model_job[c]].job.k
            )) begin
          model_busy[c] = 1'b0;
          done_jobs++;
        end
      end

      if (model_busy[0] && model_busy[1] && model_busy[2] && model_busy[3]) begin
        cycles_all_busy++;
      end
      if (u_pe.s4_live && u_pe.s4_path_q) begin
        path_visits++;
      end
      if (u_pe.s4_live && u_pe.s4_path == PATH_DESCEND) begin
        path_descents++;
      end

      candidates = '0;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        candidates[c] = model_busy[c] && (tim_now >= model_finished_at[c]);
      end
      above = '0;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        above[c] = candidates[c] && (c > model_last);
      end
      if (above != '0) begin
        candidates = above;
      end
      pick = -1;
      for (int c = CTX_PER_PE - 1; c >= 0; c--) begin
        if (candidates[c]) begin
          pick = c;
        end
      end
      if (pick >= 0 && !model_valid) begin
        model_valid = 1'b1;
        model_result_job = model_job[pick];
        model_last = pick;
        model_busy[pick] = 1'b0;
      end

      if (start_valid && (tim_abort || tim_flush_valid) && cut_matches(
              tim_abort,
              tim_flush_tag,
              tim_flush_k,
              job_start[next_job].job.tag,
              job_start[next_job].job.k
          )) begin
        cuts_start_dropped++;
        done_jobs++;
        next_job <= next_job + 1;
      end else if (start_valid) begin
        if (tim_abort || tim_flush_valid) begin
          cuts_start_kept++;
        end
        if (handover_age[start_ctx] <= 16) begin
          restarts_after_leafset++;
        end
        model_busy[start_ctx] = 1'b1;
        model_job[start_ctx] = next_job;
        model_finished_at[start_ctx] = tim_now + cycle_t'(job_cycles[next_job]);
        if (sweep_period > 0 && next_job % sweep_period == 0) begin
          sweep_armed[start_ctx] = 1'b1;
          sweep_job[start_ctx] = next_job;
          sweep_at[start_ctx] = tim_now + 1 + cycle_t'(($urandom % 2 == 0) ?
              $urandom % (job_cycles[next_job] + 2) : job_cycles[next_job] - 13 + $urandom % 15);
        end
        next_job <= next_job + 1;
      end

      if (errors > 10) begin
        $fatal(1, "too many errors");
      end
    end
  end

  task automatic check_result(int index);
    checks++;
    if (result !== job_expect[index]) begin
      errors++;
      $error("job %0d: result differs (nodes %0d expected %0d, erasure %0b expected %0b)", index,
             result.nodes, job_expect[index].nodes, result.erasure, job_expect[index].erasure);
      for (int b = 0; b < MAX_BITS; b++) begin
        if (result.diff[b] !== job_expect[index].diff[b]) begin
          $display("  diff[%0d] %0d expected %0d", b, result.diff[b], job_expect[index].diff[b]);
        end
      end
      if (result.x_ml !== job_expect[index].x_ml) begin
        $display("  x_ml %h expected %h", result.x_ml, job_expect[index].x_ml);
      end
    end
  endtask

  // END OF TEST
  initial begin
    wait (rst_n);
    fork
      begin
        wait (num_jobs > 0 && done_jobs == num_jobs);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d jobs done", done_jobs, num_jobs);
      end
    join_any
    repeat (4) @(posedge clk);
    $display("completion visits %0d, descents %0d, restarts after a leaf set %0d", path_visits,
             path_descents, restarts_after_leafset);
    checks++;
    if (restarts_after_leafset == 0) begin
      errors++;
      $error("no context restarted right after a leaf set");
    end
    if (cut_rate > 0) begin
      $display("cuts with a leaf set in flight: %0d flush, %0d abort", cuts_leafset_flush,
               cuts_leafset_abort);
      $display("cuts on a completion path: %0d flush, %0d abort", cuts_path_flush, cuts_path_abort);
      checks++;
      if (cuts_leafset_flush == 0 || cuts_leafset_abort == 0 || cuts_path_flush == 0 ||
          cuts_path_abort == 0) begin
        errors++;
        $error("a kind of cut never happened");
      end
    end
    if (end_cut_rate > 0) begin
      $display("end cuts: %0d draining, %0d finished, %0d in the register", cuts_drain,
               cuts_finished, cuts_register);
      $display("starts on a cut cycle: %0d dropped, %0d kept, cycles with every context busy %0d",
               cuts_start_dropped, cuts_start_kept, cycles_all_busy);
      checks++;
      if (cuts_drain == 0 || cuts_finished == 0 || cuts_register == 0 || cuts_start_dropped == 0 ||
          cuts_start_kept == 0 || cycles_all_busy == 0) begin
        errors++;
        $error("a kind of end cut never happened");
      end
    end
    if (sweep_period > 0) begin
      $display("swept cuts: %0d in the search, %0d in the drain, cycles before the finish hit %b",
               sweep_search_hits, sweep_end_count, sweep_end_hits);
      checks++;
      if (sweep_search_hits == 0 || sweep_end_hits != '1) begin
        errors++;
        $error("a swept cut missed the search or a cycle of the drain");
      end
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
  end

endmodule
