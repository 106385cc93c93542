// Unit test of asd_dispatch_queue against an ideal first-in first-out list.
module tb_dispatch_queue;
  import asd_pkg::*;

  localparam int DEPTH = READY_QUEUE_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PTR_W = $clog2(DEPTH);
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

  asd_dispatch_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_job   (in_job),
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

  function automatic job_t new_job();
    job_t job;
    for (int word = 0; word < ($bits(job_t) + 31) / 32; word++) begin
      job[word*32+:32] = $urandom;
    end
    job.seq = re_seq_t'(next_seq);
    next_seq++;
    return job;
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
  // list then takes the cycle's push, pop and clear.
  task automatic step(input bit push, input bit want_pop, input clear_rule_e rule);
    int   visible;
    bit   clearing;
    job_t head;
    in_valid = push;
    if (push) in_job = new_job();
    visible = model_q.size() + int'(push);
    out_pop = want_pop && (visible != 0);
    clear   = 1'b0;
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

    if (clearing) begin
      model_q.delete();
    end else begin
      if (push) model_q.push_back(in_job);
      if (out_pop) void'(model_q.pop_front());
    end
    @(negedge clk);
    cycle_count++;
  endtask

  task automatic idle();
    in_valid = 1'b0;
    out_pop  = 1'b0;
    clear    = 1'b0;
  endtask

  // Reset is asserted between edges, so a write buffer filled on the last edge never drains.
  task automatic reset_now();
    idle();
    #2;
    if (u_dut.write_buffer_valid_q) resets_on_drain++;
    rst_n = 1'b0;
    model_q.delete();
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

  // RANDOM TRAFFIC
  task automatic random_traffic();
    int push_percent;
    int pop_percent;
    push_percent = 50;
    pop_percent  = 50;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      bit push;
      clear_rule_e rule;
      if (index % 1000 == 0) begin
        push_percent = 20 * $urandom_range(5, 1);
        pop_percent  = 20 * $urandom_range(5, 1);
      end
      if ($urandom_range(8999) == 0) reset_now();
      push = ($urandom_range(99) < push_percent) && (model_q.size() < DEPTH);
      rule = CLEAR_NEVER;
      if ($urandom_range(699) == 0) begin
        rule = clear_rule_e'($urandom_range(3, 1));
      end
      step(push, $urandom_range(99) < pop_percent, rule);
    end
  endtask

  // SEQUENCE
  initial begin
    checks = 0;
    errors = 0;
    next_seq = 0;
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
    random_traffic();
    drain();

    $display("storage events: %0d meets, %0d chained, %0d reads after a drain, %0d on one entry",
             meets, chained_meets, reads_after_drain, full_meets);
    $display("storage events: %0d clears on a meet, %0d clears on a drain, %0d resets on a drain",
             clears_on_meet, clears_on_drain, resets_on_drain);
    $display("storage events: %0d words not taken, %0d pass-throughs, %0d cycles at the depth",
             stalled_words, pass_throughs, depth_cycles);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
