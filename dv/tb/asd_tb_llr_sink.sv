module asd_tb_llr_sink
  import asd_tb_pkg::*;
#(
    parameter bit STOP_ON_ERROR = 1'b1,
    parameter int unsigned STALL_PERCENT = 0,
    parameter logic [31:0] STALL_SEED = 32'h1,
    parameter bit JUDGE_FIRST_EDGE = 1'b1
) (
    input  logic                clk,
    input  tb_cycle_t           cycle,
    input  logic                tvalid,
    input  logic                tready,
    input  logic        [255:0] tdata,
    input  logic        [ 31:0] tkeep,
    input  logic        [ 16:0] tuser,
    input  logic                tlast,
    output logic                ready_drive,  // tready this sink wants, used by one sink only
    output int unsigned         checks,
    output int unsigned         errors,
    output int unsigned         words_taken
);

  typedef struct {
    tb_cycle_t    cycle;
    logic [16:0]  user;
    logic         last;
    logic [31:0]  keep;
    logic [255:0] data;
    bit           lost;   // valid until a reset takes it away, never taken
  } word_t;

  typedef struct {
    tb_cycle_t cycle;
    logic      level;
  } level_t;

  word_t expected[$];
  level_t ready_levels[$];
  tb_cycle_t falls[$];  // cycles on which rst_n falls after a release
  string expected_path;

  // LOADING
  task automatic load_expected(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    word_t word;
    expected_path = path;
    while (next_record(
        fd, line, kind
    )) begin
      if (!(kind inside {"llr", "lost"})) bad_record(path, line);
      word.lost = kind == "lost";
      if ($sscanf(
              line,
              "%s %d %h %d %h %h",
              kind,
              word.cycle,
              word.user,
              word.last,
              word.keep,
              word.data
          ) != 6)
        bad_record(path, line);
      expected.push_back(word);
    end
    $fclose(fd);
  endtask

  task automatic load_ready(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    level_t entry;
    bit released;
    released = 1'b0;
    while (next_record(
        fd, line, kind
    )) begin
      if (!(kind inside {"ready", "rst"})) continue;
      if ($sscanf(line, "%s %d %d", kind, entry.cycle, entry.level) != 3) bad_record(path, line);
      if (kind == "ready") ready_levels.push_back(entry);
      else if (entry.level) released = 1'b1;
      else if (released) falls.push_back(entry.cycle);
    end
    $fclose(fd);
  endtask

  function automatic int unsigned expected_count();
    return expected.size();
  endfunction

  // READY
  // +llr_stall=<percent> and +llr_seed=<n> override the parameters. A nonzero percentage
  // replaces the ready records with seeded random stalls.
  initial begin
    int unsigned next_level;
    int unsigned stall_percent;
    logic [31:0] stall_state;
    next_level = 0;
    stall_percent = STALL_PERCENT;
    stall_state = STALL_SEED;
    void'($value$plusargs("llr_stall=%d", stall_percent));
    void'($value$plusargs("llr_seed=%d", stall_state));
    ready_drive = 1'b1;
    forever begin
      @(negedge clk);
      if (stall_percent != 0) begin
        stall_state = xorshift32(stall_state);
        ready_drive = (stall_state % 100) >= stall_percent;
      end else begin
        while (next_level < ready_levels.size() && ready_levels[next_level].cycle <= cycle) begin
          ready_drive = ready_levels[next_level].level;
          next_level++;
        end
      end
    end
  end

  // CHECKING
  int unsigned index;
  int unsigned error_count;
  int unsigned check_count;
  bit started;
  bit late_reported;
  bit any_taken;
  tb_cycle_t previous_taken;
  int log_fd;

  assign checks = check_count;
  assign errors = error_count;
  assign words_taken = index;

  function automatic void report(string text);
    error_count++;
    if (STOP_ON_ERROR) $fatal(1, "llr sink: %s", text);
    else $display("llr sink (%s): %s", expected_path, text);
  endfunction

  function automatic tb_cycle_t due_cycle();
    tb_cycle_t due = expected[index].cycle;
    if (any_taken && previous_taken + 1 > due) due = previous_taken + 1;
    return due;
  endfunction

  // +llr_log=<file> records every word taken, in the format of the expected file.
  initial begin
    string log_path;
    index = 0;
    error_count = 0;
    check_count = 0;
    started = 1'b0;
    late_reported = 1'b0;
    any_taken = 1'b0;
    previous_taken = 0;
    log_fd = 0;
    if ($value$plusargs("llr_log=%s", log_path)) begin
      log_fd = $fopen(log_path, "w");
      if (log_fd == 0) $fatal(1, "cannot write %s", log_path);
    end

    if (!JUDGE_FIRST_EDGE) @(posedge clk);
    forever begin
      @(posedge clk);
      if (tvalid && tready && log_fd != 0)
        $fdisplay(log_fd, "llr %0d %h %0d %h %h", cycle, tuser, tlast, tkeep, tdata);

      if (index >= expected.size()) begin
        if (tvalid && !started) begin
          report($sformatf("extra word at cycle %0d, tuser %h", cycle, tuser));
          started = 1'b1;
        end
      end else if (!started) begin
        if (tvalid) begin
          started = 1'b1;
          check_count++;
          if (expected[index].lost) check_word("lost word");
          if (cycle != due_cycle() && !late_reported)
            report($sformatf(
                   "word %0d (tuser %h) valid at cycle %0d, expected %0d",
                   index,
                   tuser,
                   cycle,
                   due_cycle()
                   ));
        end else if (cycle >= due_cycle() && !late_reported) begin
          late_reported = 1'b1;
          report($sformatf(
                 "word %0d (tuser %h) not valid at cycle %0d", index, expected[index].user, cycle));
        end
      end else if (!tvalid && expected[index].lost) begin
        index++;
        started = 1'b0;
        late_reported = 1'b0;
      end else if (!tvalid) begin
        report($sformatf("tvalid dropped before word %0d was taken at cycle %0d", index, cycle));
        started = 1'b0;
      end

      if (tvalid && tready) begin
        if (index < expected.size() && expected[index].lost) begin
          report($sformatf("word %0d, lost at a reset, taken at cycle %0d", index, cycle));
        end else if (index < expected.size()) begin
          check_count++;
          check_word("word");
        end
        index++;
        previous_taken = cycle;
        any_taken = 1'b1;
        started = 1'b0;
        late_reported = 1'b0;
      end
    end
  end

  // FRAMING ACROSS A RESET
  // A reset of the block alone withdraws tvalid on the first edge with rst_n low and ends the
  // symbol in flight without tlast, so the first word taken after it must start a symbol.
  initial begin
    int unsigned next_fall;
    bit after_fall;
    tb_cycle_t fall;
    next_fall = 0;
    after_fall = 1'b0;
    fall = 0;
    forever begin
      @(posedge clk);
      if (next_fall < falls.size() && cycle == falls[next_fall]) begin
        fall = falls[next_fall];
        next_fall++;
        after_fall = 1'b1;
        check_count++;
        if (tvalid) report($sformatf("tvalid high on cycle %0d, the first with rst_n low", cycle));
      end else if (after_fall && tvalid && tready) begin
        after_fall = 1'b0;
        check_count++;
        if (tuser[11:0] != '0)
          report($sformatf(
                 "the first word after the fall of rst_n on cycle %0d has subcarrier %0d, not 0",
                 fall,
                 tuser[11:0]
                 ));
      end
    end
  end

  function automatic void check_word(string name);
    if (tuser !== expected[index].user || tlast !== expected[index].last ||
        tkeep !== expected[index].keep || tdata !== expected[index].data)
      report($sformatf(
             "%s %0d at cycle %0d: got tuser %h tlast %0d tkeep %h tdata %h, expected tuser %h tlast %0d tkeep %h tdata %h",
             name,
             index,
             cycle,
             tuser,
             tlast,
             tkeep,
             tdata,
             expected[index].user,
             expected[index].last,
             expected[index].keep,
             expected[index].data
             ));
  endfunction

  // Called once at the end of the run to count words that never came.
  function automatic void finish();
    if (index < expected.size())
      report($sformatf(
             "%0d of %0d words missing, first tuser %h",
             expected.size() - index,
             expected.size(),
             expected[index].user
             ));
    if (log_fd != 0) $fclose(log_fd);
  endfunction

endmodule
