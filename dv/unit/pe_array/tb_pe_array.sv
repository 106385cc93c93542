// Unit testbench of the PE array at one and two PEs against the model's search vectors.
module tb_pe_array;
  import asd_pkg::*;

  localparam int MAX_JOBS = 4096;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  cycle_t tim_now;
  int num_jobs;
  int seed;
  int checks[2];
  int errors[2];
  logic finished[2];

  pe_array_harness #(
      .NUM_PE  (1),
      .MAX_JOBS(MAX_JOBS)
  ) u_one (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .num_jobs(num_jobs),
      .seed(seed),
      .checks(checks[0]),
      .errors(errors[0]),
      .finished(finished[0])
  );

  pe_array_harness #(
      .NUM_PE  (2),
      .MAX_JOBS(MAX_JOBS)
  ) u_two (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .num_jobs(num_jobs),
      .seed(seed),
      .checks(checks[1]),
      .errors(errors[1]),
      .finished(finished[1])
  );

  // VECTORS
  initial begin
    string path;
    string mode;
    string line;
    int file;
    int fields;
    int line_number;
    pe_start_t start;
    result_t expect_result;
    int cycles;
    num_jobs = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=<file> given");
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "all";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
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
      fields = $sscanf(line, "%h %h %d", start, expect_result, cycles);
      if (fields != 3) begin
        $fatal(1, "unparsed line %0d in %s", line_number, path);
      end
      if (mode == "all" || (mode == "df") == (start.search_mode == SEARCH_DF)) begin
        u_one.job_start[num_jobs]  = start;
        u_one.job_expect[num_jobs] = expect_result;
        u_one.job_cycles[num_jobs] = cycles;
        u_two.job_start[num_jobs]  = start;
        u_two.job_expect[num_jobs] = expect_result;
        u_two.job_cycles[num_jobs] = cycles;
        num_jobs++;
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

  // END OF TEST
  initial begin
    wait (rst_n);
    fork
      begin
        wait (finished[0] && finished[1]);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: jobs not finished");
      end
    join_any
    repeat (4) @(posedge clk);
    if (errors[0] == 0 && errors[1] == 0 && checks[0] > 0 && checks[1] > 0) begin
      $display("TEST PASSED (%0d checks)", checks[0] + checks[1]);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED (%0d errors)", errors[0] + errors[1]);
    end
  end

endmodule
