// Unit test of asd_dispatch: replays the reference model's dispatcher runs cycle by cycle.
module tb_dispatch;
  import asd_pkg::*;

  localparam int NUM_PE = 2;
  localparam int NUM_CTX = NUM_PE * CTX_PER_PE;
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int WATCHDOG_CYCLES = 2000000;

  typedef struct {
    int seq;
    int tag;
    int k;
    longint deadline;
    int layers;
  } job_line_t;

  typedef struct {
    int seq;
    int ctx_index;
    int budget;
  } start_line_t;

  typedef struct {
    int valid;
    int seq_base;
    int live_limit;
  } entry_line_t;

  typedef struct {
    int seq;
    int nodes;
  } result_line_t;

  typedef struct {
    int tag;
    int k;
  } flush_line_t;

  // DUT
  logic clk;
  logic rst_n;
  cycle_t tim_now;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic tim_abort;
  logic tim_flush_valid;
  sym_tag_t tim_flush_tag;
  re_index_t tim_flush_k;
  logic rot_disp_job_valid;
  job_t rot_disp_job;
  logic [NUM_CTX-1:0] pe_disp_ctx_free;
  logic pe_llr_result_valid;
  re_seq_t pe_llr_result_seq;
  logic [BUDGET_W-1:0] pe_llr_result_nodes;
  logic disp_pe_start_valid;
  logic [CTX_W-1:0] disp_pe_ctx;
  pe_start_t disp_pe_start;
  logic disp_egr_erase_valid;
  erasure_t disp_egr_erase;
  logic disp_regs_deadline_miss;

  asd_dispatch #(
      .NUM_PE(NUM_PE)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tim_now                (tim_now),
      .tim_sym_table          (tim_sym_table),
      .tim_abort              (tim_abort),
      .tim_flush_valid        (tim_flush_valid),
      .tim_flush_tag          (tim_flush_tag),
      .tim_flush_k            (tim_flush_k),
      .rot_disp_job_valid     (rot_disp_job_valid),
      .rot_disp_job           (rot_disp_job),
      .pe_disp_ctx_free       (pe_disp_ctx_free),
      .pe_llr_result_valid    (pe_llr_result_valid),
      .pe_llr_result_seq      (pe_llr_result_seq),
      .pe_llr_result_nodes    (pe_llr_result_nodes),
      .disp_pe_start_valid    (disp_pe_start_valid),
      .disp_pe_ctx            (disp_pe_ctx),
      .disp_pe_start          (disp_pe_start),
      .disp_egr_erase_valid   (disp_egr_erase_valid),
      .disp_egr_erase         (disp_egr_erase),
      .disp_regs_deadline_miss(disp_regs_deadline_miss)
  );

  // RUN FILE
  sym_cfg_t cfg_of_tag[NUM_SYM_TAGS];
  job_line_t job_at[longint];
  start_line_t start_at[longint];
  int erase_at[longint];
  entry_line_t entry_at[longint][int];
  logic [NUM_CTX-1:0] free_at[longint];
  result_line_t result_at[longint];
  bit abort_at[longint];
  flush_line_t flush_at[longint];
  job_t driven_of_seq[int];
  longint end_cycle;
  bit cut_short;
  int checks;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  task automatic load(input string path);
    int fd;
    string line;
    string kind;
    int fields;
    longint cycle;
    int values[9];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open run file %s", path);
    end_cycle = -1;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      void'($sscanf(line, "%s", kind));
      case (kind)
        "cfg": begin
          fields = $sscanf(
              line,
              "cfg %d %d %d %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8]
          );
          if (fields != 9) $fatal(1, "unparsed line: %s", line);
          cfg_of_tag[values[0]] = '0;
          cfg_of_tag[values[0]].allowance = BUDGET_W'(values[1]);
          cfg_of_tag[values[0]].floor_nodes = BUDGET_W'(values[2]);
          cfg_of_tag[values[0]].cap_nodes = BUDGET_W'(values[3]);
          cfg_of_tag[values[0]].window = 8'(values[4]);
          cfg_of_tag[values[0]].share_shift = 4'(values[5]);
          cfg_of_tag[values[0]].carry_over = 1'(values[6]);
          cfg_of_tag[values[0]].search_mode = search_mode_e'(values[7]);
          cfg_of_tag[values[0]].kbest_k = 4'(values[8]);
        end
        "entry": begin
          fields = $sscanf(line, "entry %d %d %d %d %d", cycle, values[0], values[1], values[2],
                           values[3]);
          if (fields != 5) $fatal(1, "unparsed line: %s", line);
          entry_at[cycle][values[0]] = '{
              valid: values[1],
              seq_base: values[2],
              live_limit: values[3]
          };
        end
        "job": begin
          job_line_t job;
          fields = $sscanf(
              line,
              "job %d %d %d %d %d %d %d",
              cycle,
              job.seq,
              job.tag,
              job.k,
              job.deadline,
              job.layers,
              values[0]
          );
          if (fields != 7) $fatal(1, "unparsed line: %s", line);
          if (job_at.exists(cycle)) $fatal(1, "two jobs on cycle %0d", cycle);
          job_at[cycle] = job;
        end
        "free": begin
          logic [NUM_CTX-1:0] mask;
          fields = $sscanf(line, "free %d %h", cycle, mask);
          if (fields != 2) $fatal(1, "unparsed line: %s", line);
          free_at[cycle] = mask;
        end
        "result": begin
          result_line_t result;
          fields = $sscanf(line, "result %d %d %d", cycle, result.seq, result.nodes);
          if (fields != 3) $fatal(1, "unparsed line: %s", line);
          result_at[cycle] = result;
        end
        "abort": begin
          fields = $sscanf(line, "abort %d", cycle);
          if (fields != 1) $fatal(1, "unparsed line: %s", line);
          abort_at[cycle] = 1'b1;
        end
        "flush": begin
          flush_line_t flush;
          fields = $sscanf(line, "flush %d %d %d", cycle, flush.tag, flush.k);
          if (fields != 3) $fatal(1, "unparsed line: %s", line);
          if (flush_at.exists(cycle)) $fatal(1, "two flushes on cycle %0d", cycle);
          flush_at[cycle] = flush;
        end
        "dispatch": begin
          start_line_t start;
          fields = $sscanf(line, "dispatch %d %d %d %d", cycle, start.seq, start.ctx_index,
                           start.budget);
          if (fields != 4) $fatal(1, "unparsed line: %s", line);
          start_at[cycle] = start;
        end
        "erase": begin
          fields = $sscanf(line, "erase %d %d", cycle, values[0]);
          if (fields != 2) $fatal(1, "unparsed line: %s", line);
          erase_at[cycle] = values[0];
        end
        "end": begin
          fields = $sscanf(line, "end %d", end_cycle);
          if (fields != 1) $fatal(1, "unparsed line: %s", line);
        end
        default: $fatal(1, "unknown line: %s", line);
      endcase
    end
    $fclose(fd);
    if (end_cycle < 0) $fatal(1, "run file %s has no end line", path);
  endtask

  // REPLAY
  task automatic drive(input longint cycle);
    tim_now = cycle_t'(cycle);
    if (entry_at.exists(cycle)) begin
      foreach (entry_at[cycle][tag]) begin
        tim_sym_table[tag].valid = 1'(entry_at[cycle][tag].valid);
        tim_sym_table[tag].seq_base = re_seq_t'(entry_at[cycle][tag].seq_base);
        tim_sym_table[tag].live_limit = (K_W + 1)'(entry_at[cycle][tag].live_limit);
      end
    end
    if (free_at.exists(cycle)) pe_disp_ctx_free = free_at[cycle];
    tim_abort = abort_at.exists(cycle);
    tim_flush_valid = flush_at.exists(cycle);
    tim_flush_tag = tim_flush_valid ? sym_tag_t'(flush_at[cycle].tag) : '0;
    tim_flush_k = tim_flush_valid ? re_index_t'(flush_at[cycle].k) : '0;
    pe_llr_result_valid = result_at.exists(cycle);
    pe_llr_result_seq = pe_llr_result_valid ? re_seq_t'(result_at[cycle].seq) : '0;
    pe_llr_result_nodes = pe_llr_result_valid ? BUDGET_W'(result_at[cycle].nodes) : '0;
    rot_disp_job_valid = job_at.exists(cycle);
    if (rot_disp_job_valid) begin
      for (int bit_index = 0; bit_index < $bits(job_t); bit_index++) begin
        rot_disp_job[bit_index] = 1'($urandom);
      end
      rot_disp_job.seq = re_seq_t'(job_at[cycle].seq);
      rot_disp_job.tag = sym_tag_t'(job_at[cycle].tag);
      rot_disp_job.k = re_index_t'(job_at[cycle].k);
      rot_disp_job.deadline = cycle_t'(job_at[cycle].deadline);
      rot_disp_job.layers = 3'(job_at[cycle].layers);
      driven_of_seq[job_at[cycle].seq] = rot_disp_job;
    end
  endtask

  task automatic check(input longint cycle);
    if (start_at.exists(cycle)) begin
      if (!disp_pe_start_valid) begin
        fail($sformatf("no dispatch on cycle %0d, expected seq %0d", cycle, start_at[cycle].seq));
      end else begin
        if (int'(disp_pe_start.job.seq) != start_at[cycle].seq ||
            int'(disp_pe_ctx) != start_at[cycle].ctx_index ||
            int'(disp_pe_start.budget) != start_at[cycle].budget) begin
          fail($sformatf(
               "cycle %0d: dispatch seq %0d ctx_index %0d budget %0d, expected %0d %0d %0d",
               cycle,
               disp_pe_start.job.seq,
               disp_pe_ctx,
               disp_pe_start.budget,
               start_at[cycle].seq,
               start_at[cycle].ctx_index,
               start_at[cycle].budget
               ));
        end
        if (disp_pe_start.job !== driven_of_seq[int'(disp_pe_start.job.seq)]) begin
          fail($sformatf("cycle %0d: job of seq %0d not passed intact", cycle, disp_pe_start.job.seq
               ));
        end
        if (disp_pe_start.search_mode != cfg_of_tag[disp_pe_start.job.tag].search_mode ||
            disp_pe_start.kbest_k != cfg_of_tag[disp_pe_start.job.tag].kbest_k) begin
          fail($sformatf("cycle %0d: mode or K not from the configuration", cycle));
        end
      end
      checks++;
    end else if (disp_pe_start_valid) begin
      fail($sformatf("unexpected dispatch of seq %0d on cycle %0d", disp_pe_start.job.seq, cycle));
    end
    if (erase_at.exists(cycle)) begin
      if (!disp_egr_erase_valid || int'(disp_egr_erase.seq) != erase_at[cycle] ||
          disp_egr_erase.reason != ERASE_SEARCH || !disp_regs_deadline_miss ||
          disp_egr_erase.tag != driven_of_seq[erase_at[cycle]].tag ||
          disp_egr_erase.k != driven_of_seq[erase_at[cycle]].k) begin
        fail($sformatf("cycle %0d: erasure of seq %0d missing or wrong", cycle, erase_at[cycle]));
      end
      checks++;
    end else if (disp_egr_erase_valid || disp_regs_deadline_miss) begin
      fail($sformatf("unexpected erasure of seq %0d on cycle %0d", disp_egr_erase.seq, cycle));
    end
  endtask

  task automatic clear_run();
    job_at.delete();
    start_at.delete();
    erase_at.delete();
    entry_at.delete();
    free_at.delete();
    result_at.delete();
    abort_at.delete();
    flush_at.delete();
    driven_of_seq.delete();
  endtask

  task automatic replay(input string path, input longint stop);
    clear_run();
    load(path);
    play(path, stop);
  endtask

  // Every run starts with a reset, so a run cut short by stop leaves traffic in flight for it.
  task automatic play(input string name, input longint stop);
    #2 rst_n = 1'b0;
    #1;
    if (cut_short && (disp_pe_start_valid || disp_egr_erase_valid)) fail("output valid in reset");
    cut_short = (stop >= 0);
    tim_sym_table = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) tim_sym_table[tag].cfg = cfg_of_tag[tag];
    pe_disp_ctx_free = '0;
    drive(-1);
    repeat (2) @(negedge clk);

    // Cycle 0 is the first cycle after reset.
    for (longint cycle = 0; cycle <= end_cycle && (stop < 0 || cycle <= stop); cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      drive(cycle);
      #1;
      check(cycle);
    end
    $display("%s: %0d checks so far", name, checks);
  endtask

  // A job waits at the head with no free context while 300 jobs of an invalid tag pile up in
  // the RAM. After its erasure they are dropped one per cycle, and then eight jobs leave on
  // consecutive cycles, so the prefetch must keep up with one dequeue per cycle. The expected
  // cycles follow from the dispatch rule alone. Tag 0 is numbered from 200, so no two queued
  // seqs share their low nine bits, which the capacity checks of the timing unit guarantee.
  task automatic directed_burst();
    localparam longint ERASE_CYCLE = 985;  // first t with (1000 - t - 12) >> 2 below one visit
    localparam longint BACKLOG = 300;
    localparam int BASE = 200;
    logic [NUM_CTX-1:0] mask;
    longint cycle;
    clear_run();
    for (int tag = 0; tag < 2; tag++) begin
      cfg_of_tag[tag] = '0;
      cfg_of_tag[tag].allowance = 8;
      cfg_of_tag[tag].floor_nodes = 2;
      cfg_of_tag[tag].cap_nodes = 256;
      cfg_of_tag[tag].window = 4;
      cfg_of_tag[tag].kbest_k = 1;
    end
    entry_at[0][0] = '{valid: 1, seq_base: BASE, live_limit: 3276};
    entry_at[0][1] = '{valid: 0, seq_base: 5000, live_limit: 3276};
    free_at[0] = '0;
    job_at[0] = '{seq: BASE, tag: 0, k: 0, deadline: 1000, layers: 2};
    for (longint index = 0; index < BACKLOG; index++) begin
      job_at[2+index] = '{
          seq: 5000 + int'(index),
          tag: 1,
          k: int'(index),
          deadline: 100000,
          layers: 2
      };
    end
    for (int index = 1; index <= 8; index++) begin
      job_at[2+BACKLOG+longint'(index)-1] = '{
          seq: BASE + index,
          tag: 0,
          k: index,
          deadline: 100000,
          layers: 2
      };
    end
    erase_at[ERASE_CYCLE] = BASE;
    mask = '1;
    free_at[ERASE_CYCLE] = mask;
    cycle = ERASE_CYCLE + BACKLOG + 1;
    for (int index = 1; index <= 8; index++) begin
      int phase;
      int chosen;
      phase = int'(cycle % 4);
      chosen = (mask[phase] == 1'b1) ? phase : CTX_PER_PE + phase;
      start_at[cycle] = '{seq: BASE + index, ctx_index: chosen, budget: 8};
      mask[chosen] = 1'b0;
      free_at[cycle+1] = mask;
      cycle++;
    end
    end_cycle = cycle + 20;
    play("directed_burst", end_cycle);
  endtask

  // Jobs pile up while no context is free and then stream at up to one per cycle while the
  // RAM, the read in flight and the prefetch buffer all hold some of them. Each context is
  // free again three cycles after its start, so every turn from cycle 7 on finds PE 0 of its
  // phase free, and job J leaves on max(c_J + 2, previous leave + 1, 7).
  task automatic directed_stream();
    localparam longint FIRST_TURN = 7;
    localparam int JOBS = 60;
    longint arrival;
    longint leave;
    clear_run();
    cfg_of_tag[0] = '0;
    cfg_of_tag[0].allowance = 8;
    cfg_of_tag[0].floor_nodes = 2;
    cfg_of_tag[0].cap_nodes = 256;
    cfg_of_tag[0].window = 4;
    cfg_of_tag[0].kbest_k = 1;
    entry_at[0][0] = '{valid: 1, seq_base: 0, live_limit: 3276};
    arrival = 0;
    leave = FIRST_TURN - 1;
    for (int index = 0; index < JOBS; index++) begin
      int phase;
      job_at[arrival] = '{seq: index, tag: 0, k: index, deadline: 100000, layers: 2};
      leave = (arrival + 2 > leave + 1) ? arrival + 2 : leave + 1;
      phase = int'(leave % 4);
      start_at[leave] = '{seq: index, ctx_index: phase, budget: 8};
      arrival += (index < 6) ? 1 : (index < 30) ? 2 : longint'($urandom_range(1, 3));
    end
    end_cycle = leave + 20;
    for (longint cycle = 0; cycle <= end_cycle; cycle++) begin
      logic [NUM_CTX-1:0] mask;
      mask = '0;
      for (int ctx = 0; ctx < CTX_PER_PE; ctx++) begin
        mask[ctx] = (cycle > FIRST_TURN - 2);
        for (longint turn = cycle - 2; turn <= cycle; turn++) begin
          if (turn >= FIRST_TURN && start_at.exists(
                  turn
              ) && start_at[turn].ctx_index == ctx && turn < cycle) begin
            mask[ctx] = 1'b0;
          end
        end
      end
      free_at[cycle] = mask;
    end
    play("directed_stream", end_cycle);
  endtask

  initial begin
    string list;
    string path;
    int start;
    checks = 0;
    errors = 0;
    cut_short = 1'b0;
    rst_n = 1'b0;
    tim_sym_table = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) cfg_of_tag[tag] = '0;
    if (!$value$plusargs("runs=%s", list)) $fatal(1, "no +runs=<file>[,<file>...]");
    start = 0;
    for (int index = 0; index <= list.len(); index++) begin
      if (index == list.len() || list[index] == ",") begin
        path = list.substr(start, index - 1);
        // The first run is also cut in mid-traffic once before it runs in full.
        if (start == 0) replay(path, 400);
        replay(path, -1);
        start = index + 1;
      end
    end
    directed_burst();
    directed_stream();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checks == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
