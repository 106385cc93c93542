// Unit test of asd_dispatch_queue against an ideal first-in first-out list with cuts.
module tb_dispatch_queue;
  import asd_pkg::*;

  localparam int DEPTH = READY_QUEUE_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PTR_W = $clog2(DEPTH);
  localparam int MAP_ENTRIES = 512;
  localparam int CUT_STAGES = 3;  // a cut is applied on its third cycle after arrival
  localparam int RANDOM_CYCLES = 60000;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef enum int {
    CLEAR_NEVER,
    CLEAR_NOW,
    CLEAR_ON_MEET,
    CLEAR_ON_DRAIN
  } clear_rule_e;

  logic clk;
  logic rst_n;
  logic clear;
  logic in_valid;
  job_t in_job;
  logic out_valid;
  job_t out_job;
  logic out_pop;
  logic [COUNT_W-1:0] count;
  logic cut_valid;
  re_seq_t cut_seq;

  asd_dispatch_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_job   (in_job),
      .cut_valid(cut_valid),
      .cut_seq  (cut_seq),
      .out_valid(out_valid),
      .out_job  (out_job),
      .out_pop  (out_pop),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // REFERENCE LIST
  job_t model_q[$];
  int unsigned next_seq;
  re_seq_t last_seq;
  int seq_step_max;  // largest seq step between arrivals
  bit restart_ok;  // no arrival since a live cut
  re_seq_t restart_seq;
  int cycle_count;
  int checks;
  int errors;

  // Storage events reached, each needed by a directed case
  int meets;
  int chained_meets;
  int reads_after_drain;
  int full_meets;
  int clears_on_meet;
  int clears_on_drain;
  int resets_on_drain;
  int stalled_words;
  int pass_throughs;
  int depth_cycles;

  // Cut events reached
  int cuts_live;
  int cuts_into_ram;
  int cuts_into_pending;
  int cuts_into_prefetch;
  int cuts_of_all;
  int cuts_of_all_on_departure;
  int cuts_in_a_row;
  int cuts_on_drain;
  int cuts_wide;
  int cuts_cancelled;
  int departures_in_cut;
  int jobs_cut;
  int restarts;
  int arrivals_held;
  bit cut_before;

  // Cuts in flight, oldest last
  bit stage_valid[CUT_STAGES];
  bit stage_held[CUT_STAGES];
  bit stage_wide[CUT_STAGES];
  re_seq_t stage_point[CUT_STAGES];
  re_seq_t stage_newest[CUT_STAGES];

  logic last_drain_valid;
  logic [PTR_W-1:0] last_drain_ptr;

  // A failure is counted and the run goes on, so one run lists every case that fails.
  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $display("ERROR: cycle %0d: %s", cycle_count, what);
      errors++;
    end
    checks++;
  endtask

  // Seqs rise by one or more per job, with the jobs in the queue spanning less than the map.
  // After a live cut the next job may take the cut point, as a cutting symbol does.
  function automatic job_t new_job();
    job_t job;
    int unsigned span;
    for (int word = 0; word < ($bits(job_t) + 31) / 32; word++) begin
      job[word*32+:32] = $urandom;
    end
    if (restart_ok && $urandom_range(1) == 0) begin
      next_seq = 32'(restart_seq);
      restarts++;
    end else if (seq_step_max > 1 && $urandom_range(3) == 0) begin
      next_seq += $urandom_range(seq_step_max - 1, 1);
    end
    if (model_q.size() != 0) begin
      span = int'(re_seq_t'(re_seq_t'(next_seq) - model_q[0].seq));
      if (span >= MAP_ENTRIES - 1) next_seq = 32'(model_q[0].seq) + model_q.size();
    end
    job.seq = re_seq_t'(next_seq);
    next_seq++;
    restart_ok = 1'b0;
    return job;
  endfunction

  function automatic bit in_cut(re_seq_t seq, re_seq_t point, re_seq_t newest);
    re_seq_t span;
    span = newest - point;
    return !span[SEQ_W-1] && (re_seq_t'(seq - point) <= span);
  endfunction

  // STORAGE WATCH
  // The write buffer drains on the cycle after it fills, so its bank must see neither a read
  // nor a second write on that cycle.
  task automatic watch_storage(input bit clearing);
    if (u_dut.write_buffer_valid_q) begin
      check(!(u_dut.ram_read && u_dut.read_ptr_q[0] == u_dut.write_buffer_bank_q),
            "read of the bank the write buffer drains to");
      check(!(u_dut.ram_write && u_dut.write_ptr_q[0] == u_dut.write_buffer_bank_q),
            "second write to the bank the write buffer drains to");
    end
    if (u_dut.write_meets_read && !clearing) meets++;
    if (u_dut.write_meets_read && u_dut.write_buffer_valid_q) chained_meets++;
    if (last_drain_valid && u_dut.ram_read && u_dut.read_ptr_q == last_drain_ptr)
      reads_after_drain++;
    if (u_dut.write_meets_read && u_dut.read_ptr_q == u_dut.write_ptr_q) full_meets++;
    if (clearing && u_dut.write_meets_read) clears_on_meet++;
    if (clearing && u_dut.write_buffer_valid_q) clears_on_drain++;
    if (u_dut.read_pending_q && !out_pop) stalled_words++;
    if (u_dut.pass_through) pass_throughs++;
    if (int'(count) == DEPTH) depth_cycles++;
    last_drain_valid = u_dut.write_buffer_valid_q && !clearing;
    last_drain_ptr   = {u_dut.write_buffer_row_q, u_dut.write_buffer_bank_q};
  endtask

  // ONE CYCLE
  // Inputs go in after the falling edge, the outputs are checked against the list, and the
  // list then takes the cycle's push, pop and clear. A cut covers the jobs presented before its
  // cycle and is applied on its third cycle after it, after that cycle's push and pop, when it
  // removes every job in range. A push or a clear cancels every cut in flight. While a cut whose
  // range held a queued job is in flight no job is pushed, as the timing unit guarantees.
  task automatic step(input bit push, input bit want_pop, input clear_rule_e rule);
    step_cut(push, want_pop, rule, 1'b0, '0);
  endtask

  function automatic bit range_holds_job(re_seq_t point);
    foreach (model_q[index]) begin
      if (in_cut(model_q[index].seq, point, last_seq)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic step_cut(input bit push, input bit want_pop, input clear_rule_e rule,
                          input bit cut, input re_seq_t point);
    int   visible;
    bit   clearing;
    bit   held;
    bit   cancel;
    bit   applying;
    bit   cut_held;
    job_t head;
    cut_held = cut && range_holds_job(point);
    held = cut_held;
    foreach (stage_held[stage]) held |= stage_valid[stage] && stage_held[stage];
    if (held && push) begin
      push = 1'b0;
      arrivals_held++;
    end
    in_valid = push;
    if (push) in_job = new_job();
    visible = model_q.size() + int'(push);
    out_pop = want_pop && (visible != 0);
    clear   = 1'b0;
    cut_valid = cut;
    cut_seq = point;
    #1;
    case (rule)
      CLEAR_NOW: clearing = 1'b1;
      CLEAR_ON_MEET: clearing = u_dut.write_meets_read;
      CLEAR_ON_DRAIN: clearing = u_dut.write_buffer_valid_q;
      default: clearing = 1'b0;
    endcase
    clear = clearing;
    #1;

    check(out_valid == (visible != 0), $sformatf(
          "out_valid %b with %0d jobs visible", out_valid, visible));
    if (visible != 0) begin
      head = (model_q.size() != 0) ? model_q[0] : in_job;
      check(out_job === head, $sformatf("head seq %0d, expected seq %0d", out_job.seq, head.seq));
    end
    check(int'(count) == model_q.size(), $sformatf("count %0d, expected %0d", count, model_q.size()
          ));
    watch_storage(clearing);
    if (cut && u_dut.write_buffer_valid_q) cuts_on_drain++;

    cancel = clearing || push;
    applying = stage_valid[CUT_STAGES-1] && !cancel;
    check(u_dut.cut_live == applying, $sformatf("cut applied %b, expected %b", u_dut.cut_live,
                                                applying));
    watch_cut(applying, stage_wide[CUT_STAGES-1]);
    if (cancel) begin
      foreach (stage_valid[stage]) if (stage_valid[stage]) cuts_cancelled++;
    end else begin
      foreach (stage_valid[stage]) if (stage_valid[stage] && out_pop) departures_in_cut++;
    end

    if (clearing) begin
      model_q.delete();
    end else begin
      if (push) model_q.push_back(in_job);
      if (out_pop) void'(model_q.pop_front());
      if (applying) begin
        for (int index = model_q.size() - 1; index >= 0; index--) begin
          if (in_cut(model_q[index].seq, stage_point[CUT_STAGES-1],
                     stage_newest[CUT_STAGES-1])) begin
            model_q.delete(index);
            jobs_cut++;
          end
        end
        restart_ok  = 1'b1;
        restart_seq = stage_point[CUT_STAGES-1];
      end
    end

    for (int stage = CUT_STAGES - 1; stage > 0; stage--) begin
      stage_valid[stage]  = stage_valid[stage-1] && !cancel;
      stage_held[stage]   = stage_held[stage-1];
      stage_wide[stage]   = stage_wide[stage-1];
      stage_point[stage]  = stage_point[stage-1];
      stage_newest[stage] = stage_newest[stage-1];
    end
    stage_valid[0]  = cut && in_cut(last_seq, point, last_seq) && !cancel;
    stage_held[0]   = cut_held;
    stage_wide[0]   = 32'(re_seq_t'(last_seq - point)) >= MAP_ENTRIES;
    stage_point[0]  = point;
    stage_newest[0] = last_seq;
    if (push) last_seq = in_job.seq;
    @(negedge clk);
    cycle_count++;
  endtask

  // Where on the tail an applied cut takes its jobs from
  task automatic watch_cut(input bit live, input bit wide);
    if (live) begin
      cuts_live++;
      if (u_dut.cut_all) begin
        cuts_of_all++;
        if (out_pop) cuts_of_all_on_departure++;
      end else begin
        if (u_dut.cut_ram != '0) cuts_into_ram++;
        if (u_dut.cut_pending) cuts_into_pending++;
        if (u_dut.cut_prefetch != '0) cuts_into_prefetch++;
      end
      if (cut_before) cuts_in_a_row++;
      if (wide) cuts_wide++;
    end
    cut_before = live;
  endtask

  // Idle cycles until no cut is in flight
  task automatic settle();
    repeat (CUT_STAGES) step(1'b0, 1'b0, CLEAR_NEVER);
  endtask

  task automatic idle();
    in_valid  = 1'b0;
    out_pop   = 1'b0;
    clear     = 1'b0;
    cut_valid = 1'b0;
    foreach (stage_valid[stage]) stage_valid[stage] = 1'b0;
  endtask

  // Reset is asserted between edges, so a write buffer filled on the last edge never drains.
  task automatic reset_now();
    idle();
    #2;
    if (u_dut.write_buffer_valid_q) resets_on_drain++;
    rst_n = 1'b0;
    model_q.delete();
    last_seq = '0;
    last_drain_valid = 1'b0;
    #1;
    check(!out_valid && count == '0, "queue empty in reset");
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic fill(input int jobs);
    repeat (jobs) step(1'b1, 1'b0, CLEAR_NEVER);
  endtask

  task automatic stream(input int cycles);
    repeat (cycles) step(1'b1, 1'b1, CLEAR_NEVER);
  endtask

  task automatic drain();
    while (model_q.size() != 0) step(1'b0, 1'b1, CLEAR_NEVER);
    step(1'b0, 1'b1, CLEAR_NEVER);
  endtask

  task automatic expect_reached(input int reached, input string what);
    check(reached != 0, $sformatf("case never reached: %s", what));
  endtask

  // DIRECTED CASES
  // An empty queue hands an arriving job straight to the head, on its own cycle or the next.
  task automatic case_pass_through();
    step(1'b1, 1'b1, CLEAR_NEVER);
    step(1'b1, 1'b0, CLEAR_NEVER);
    step(1'b0, 1'b1, CLEAR_NEVER);
    step(1'b1, 1'b0, CLEAR_NEVER);
    step(1'b1, 1'b1, CLEAR_NEVER);
    drain();
    expect_reached(pass_throughs, "pass-through of an arriving job");
  endtask

  // A push and a pop on every cycle over a backlog of one to twelve jobs. With an even RAM
  // count every write meets a read of its bank, the buffer drains while it fills again, and
  // with two words in the RAM the buffered entry is read on the cycle after it drains.
  task automatic case_stream();
    for (int backlog = 1; backlog <= 12; backlog++) begin
      fill(backlog);
      stream(64);
      drain();
    end
    expect_reached(meets, "write meets a read of its bank");
    expect_reached(chained_meets, "write buffer drains and fills on one cycle");
    expect_reached(reads_after_drain, "read of the entry drained on the cycle before");
  endtask

  // A push on every cycle while pops come in bursts of one to eight.
  task automatic case_bursts();
    int cycles;
    fill(16);
    cycles = 0;
    while (cycles < 600) begin
      int on;
      int off;
      on  = $urandom_range(8, 1);
      off = $urandom_range(5, 1);
      repeat (on) step(1'b1, 1'b1, CLEAR_NEVER);
      repeat (off) step(1'b1, 1'b0, CLEAR_NEVER);
      cycles += on + off;
    end
    while (model_q.size() != 0) begin
      repeat ($urandom_range(8, 1)) step(1'b0, 1'b1, CLEAR_NEVER);
      repeat ($urandom_range(3, 1)) step(1'b1, 1'b1, CLEAR_NEVER);
      step(1'b0, 1'b0, CLEAR_NEVER);
    end
  endtask

  // The head takes no word on the cycle a RAM read returns, so the word goes to the prefetch
  // buffer while writes keep coming.
  task automatic case_stall();
    int stalls_seen;
    stalls_seen = stalled_words;
    fill(12);
    for (int index = 0; index < 200; index++) begin
      step(1'b1, 1'(index % 2), CLEAR_NEVER);
    end
    for (int index = 0; index < 200; index++) begin
      step(1'(index % 4 != 3), 1'(index % 3 != 2), CLEAR_NEVER);
    end
    drain();
    expect_reached(stalled_words - stalls_seen, "read word not taken by the head");
  endtask

  // An abort on the cycle a write meets a read, and one on the cycle the buffer drains.
  task automatic case_clear();
    int meets_seen;
    int drains_seen;
    meets_seen  = clears_on_meet;
    drains_seen = clears_on_drain;
    fill(9);
    stream(20);
    while (clears_on_meet == meets_seen) step(1'b1, 1'b1, CLEAR_ON_MEET);
    check(model_q.size() == 0, "list empty after the clear");
    fill(9);
    stream(40);
    drain();
    fill(9);
    stream(20);
    while (clears_on_drain == drains_seen) step(1'b1, 1'b1, CLEAR_ON_DRAIN);
    fill(7);
    stream(40);
    drain();
    step(1'b1, 1'b0, CLEAR_NOW);
    step(1'b0, 1'b1, CLEAR_NEVER);
  endtask

  // A reset that falls while the write buffer is full, then traffic from empty.
  task automatic case_reset();
    fill(9);
    stream(20);
    while (!u_dut.write_buffer_valid_q) step(1'b1, 1'b1, CLEAR_NEVER);
    reset_now();
    expect_reached(resets_on_drain, "reset with the write buffer full");
    fill(7);
    stream(40);
    drain();
  endtask

  // The queue at its specified depth, with both pointers wrapping while it stays there.
  task automatic case_depth();
    fill(DEPTH);
    stream(2 * DEPTH + 40);
    expect_reached(depth_cycles, "count at the queue depth");
    drain();
  endtask

  // Every RAM word in use, so a read and a write meet on one entry on every cycle. The queue
  // then holds three jobs beyond its depth, in the prefetch buffer and the read in flight.
  task automatic case_ram_full();
    fill(DEPTH + 3);
    stream(300);
    drain();
    expect_reached(full_meets, "read and write of one entry");
  endtask

  // CUT CASES
  // A cut point at the seq of the job offset places from the newest one in the list, or
  // before every job when offset reaches past the oldest.
  function automatic re_seq_t point_back(int offset);
    if (model_q.size() == 0) return last_seq + 1'b1;
    if (offset >= model_q.size()) return model_q[0].seq - re_seq_t'(offset - model_q.size() + 1);
    return model_q[model_q.size()-1-offset].seq;
  endfunction

  // Every backlog from empty to past the prefetch buffer, cut at every depth, with and without
  // arrivals offered and departures taken until the cut is applied, then traffic from what is
  // left.
  task automatic case_cut_depths();
    for (int backlog = 0; backlog <= 12; backlog++) begin
      for (int offset = 0; offset <= backlog + 1; offset++) begin
        for (int mode = 0; mode < 4; mode++) begin
          fill(backlog);
          if (mode >= 2) step(1'b0, 1'b1, CLEAR_NEVER);
          step_cut(1'(mode % 2), 1'(mode >= 2), CLEAR_NEVER, 1'b1, point_back(offset));
          repeat (CUT_STAGES) step(1'(mode % 2), 1'(mode >= 2), CLEAR_NEVER);
          stream($urandom_range(4));
          drain();
        end
      end
    end
    expect_reached(cuts_into_ram, "cut reaches into the RAM");
    expect_reached(cuts_into_pending, "cut takes the word being read");
    expect_reached(cuts_into_prefetch, "cut reaches into the prefetch buffer");
    expect_reached(cuts_of_all, "cut empties the queue");
    expect_reached(cuts_of_all_on_departure, "cut empties the queue on a departure");
    expect_reached(departures_in_cut, "departure while a cut is in flight");
    expect_reached(arrivals_held, "arrival held back while a cut is in flight");
  endtask

  // Four cuts on consecutive cycles as one decision gives them, with pushes and pops on every
  // cycle, the points in every order.
  task automatic case_cut_burst();
    for (int round = 0; round < 200; round++) begin
      fill($urandom_range(60));
      stream($urandom_range(8));
      for (int index = 0; index < 4; index++) begin
        step_cut(1'($urandom_range(1)), 1'($urandom_range(1)), CLEAR_NEVER, 1'b1,
                 point_back($urandom_range(model_q.size() + 2)));
      end
      repeat ($urandom_range(6)) step(1'b1, 1'b1, CLEAR_NEVER);
      drain();
    end
    expect_reached(cuts_in_a_row, "cuts on consecutive cycles");
  endtask

  // A long queue cut deep into the RAM, a point more than the map below the newest job, and a
  // point ahead of the newest job, which cuts nothing.
  task automatic case_cut_long();
    fill(400);
    step_cut(1'b1, 1'b1, CLEAR_NEVER, 1'b1, point_back(355));
    stream(30);
    step_cut(1'b1, 1'b1, CLEAR_NEVER, 1'b1, last_seq + 16'd5);
    step_cut(1'b1, 1'b1, CLEAR_NEVER, 1'b1, last_seq - 16'd600);
    fill(300);
    step_cut(1'b0, 1'b0, CLEAR_NEVER, 1'b1, last_seq - 16'd40000);
    stream(20);
    drain();
    expect_reached(cuts_wide, "cut point more than the map below the newest job");
  endtask

  // A cut on the cycle the write buffer drains, whose buffered job is in range
  task automatic case_cut_drain();
    int seen;
    seen = cuts_on_drain;
    for (int backlog = 6; backlog <= 12 && cuts_on_drain == seen; backlog++) begin
      fill(backlog);
      for (int index = 0; index < 40 && cuts_on_drain == seen; index++) begin
        if (u_dut.write_buffer_valid_q) begin
          step_cut(1'b0, 1'b1, CLEAR_NEVER, 1'b1, point_back($urandom_range(3)));
        end else begin
          step(1'b1, 1'b1, CLEAR_NEVER);
        end
      end
      stream(20);
      drain();
    end
    expect_reached(cuts_on_drain - seen, "cut on the cycle the write buffer drains");
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic();
    int push_percent;
    int pop_percent;
    int cut_burst;
    push_percent = 50;
    pop_percent  = 50;
    cut_burst = 0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      bit push;
      clear_rule_e rule;
      if (index % 1000 == 0) begin
        push_percent = 20 * $urandom_range(5, 1);
        pop_percent  = 20 * $urandom_range(5, 1);
        seq_step_max = (index % 3000 == 0) ? 1 : $urandom_range(6, 2);
      end
      if ($urandom_range(8999) == 0) reset_now();
      push = ($urandom_range(99) < push_percent) && (model_q.size() < DEPTH);
      rule = CLEAR_NEVER;
      if ($urandom_range(699) == 0) begin
        rule = clear_rule_e'($urandom_range(3, 1));
      end
      if (cut_burst == 0 && $urandom_range(59) == 0) cut_burst = $urandom_range(4, 1);
      if (cut_burst != 0) begin
        re_seq_t point;
        case ($urandom_range(5))
          0: point = last_seq + re_seq_t'($urandom_range(3, 1));
          1: point = point_back(model_q.size() + $urandom_range(700));
          default: point = point_back($urandom_range(model_q.size()));
        endcase
        cut_burst--;
        step_cut(push, $urandom_range(99) < pop_percent, rule, 1'b1, point);
      end else begin
        step(push, $urandom_range(99) < pop_percent, rule);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    checks = 0;
    errors = 0;
    next_seq = 0;
    last_seq = '0;
    seq_step_max = 1;
    restart_ok = 1'b0;
    cut_before = 1'b0;
    cycle_count = 0;
    last_drain_valid = 1'b0;
    idle();
    in_job = '0;
    rst_n  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case_pass_through();
    case_stream();
    case_bursts();
    case_stall();
    case_clear();
    case_reset();
    case_depth();
    case_ram_full();
    case_cut_depths();
    case_cut_burst();
    case_cut_long();
    seq_step_max = 4;
    case_cut_depths();
    case_cut_drain();
    random_traffic();
    drain();
    expect_reached(cuts_cancelled, "cut cancelled by an arrival");

    $display("storage events: %0d meets, %0d chained, %0d reads after a drain, %0d on one entry",
             meets, chained_meets, reads_after_drain, full_meets);
    $display("storage events: %0d clears on a meet, %0d clears on a drain, %0d resets on a drain",
             clears_on_meet, clears_on_drain, resets_on_drain);
    $display("storage events: %0d words not taken, %0d pass-throughs, %0d cycles at the depth",
             stalled_words, pass_throughs, depth_cycles);
    $display("cut events: %0d live, %0d jobs cut, %0d into the RAM, %0d into the read word",
             cuts_live, jobs_cut, cuts_into_ram, cuts_into_pending);
    $display("cut events: %0d into the prefetch buffer, %0d of all, %0d of all on a departure",
             cuts_into_prefetch, cuts_of_all, cuts_of_all_on_departure);
    $display("cut events: %0d in a row, %0d on a drain, %0d wide, %0d restarts at the cut point",
             cuts_in_a_row, cuts_on_drain, cuts_wide, restarts);
    $display("cut events: %0d cancelled, %0d departures and %0d arrivals held while in flight",
             cuts_cancelled, departures_in_cut, arrivals_held);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
