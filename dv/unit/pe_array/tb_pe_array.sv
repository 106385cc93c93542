// Unit testbench of the PE array collector at one, seven and 24 PEs with stand-in PEs.
module tb_pe_array;
  import asd_pkg::*;

  localparam int MAX_JOBS = 4096;
  localparam int NUM_HARNESS = 5;
  localparam int WATCHDOG_CYCLES = 400_000;

  logic clk;
  logic rst_n;
  cycle_t tim_now;
  int num_jobs;
  int seed;
  int checks[NUM_HARNESS];
  int errors[NUM_HARNESS];
  int max_delay[NUM_HARNESS];
  logic finished[NUM_HARNESS];

  // HARNESSES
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
      .max_delay(max_delay[0]),
      .finished(finished[0])
  );

  pe_array_harness #(
      .NUM_PE  (7),
      .MAX_JOBS(MAX_JOBS)
  ) u_seven (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .num_jobs(num_jobs),
      .seed(seed),
      .checks(checks[1]),
      .errors(errors[1]),
      .max_delay(max_delay[1]),
      .finished(finished[1])
  );

  pe_array_harness #(
      .NUM_PE  (24),
      .MAX_JOBS(MAX_JOBS)
  ) u_full (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .num_jobs(num_jobs),
      .seed(seed),
      .checks(checks[2]),
      .errors(errors[2]),
      .max_delay(max_delay[2]),
      .finished(finished[2])
  );

  pe_array_harness #(
      .NUM_PE  (1),
      .MAX_JOBS(MAX_JOBS),
      .BURST   (1'b1)
  ) u_one_burst (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .num_jobs(num_jobs),
      .seed(seed),
      .checks(checks[3]),
      .errors(errors[3]),
      .max_delay(max_delay[3]),
      .finished(finished[3])
  );

  pe_array_harness #(
      .NUM_PE  (24),
      .MAX_JOBS(MAX_JOBS),
      .BURST   (1'b1)
  ) u_full_burst (
      .clk(clk),
      .rst_n(rst_n),
      .tim_now(tim_now),
      .num_jobs(num_jobs),
      .seed(seed),
      .checks(checks[4]),
      .errors(errors[4]),
      .max_delay(max_delay[4]),
      .finished(finished[4])
  );

  initial begin
    if (!$value$plusargs("jobs=%d", num_jobs)) begin
      num_jobs = 3000;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (num_jobs < 1 || num_jobs > MAX_JOBS) begin
      $fatal(1, "+jobs=%0d outside 1 to %0d", num_jobs, MAX_JOBS);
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
    int   total_checks;
    int   total_errors;
    logic all_finished;
    wait (rst_n);
    fork
      begin
        do begin
          @(posedge clk);
          all_finished = 1'b1;
          for (int h = 0; h < NUM_HARNESS; h++) begin
            all_finished &= finished[h];
          end
        end while (!all_finished);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: jobs not finished");
      end
    join_any
    repeat (4) @(posedge clk);
    $display("longest collection: %0d cycles at NUM_PE = 1, %0d at NUM_PE = 24 (bursts, LLR ready)",
             max_delay[3], max_delay[4]);
    total_checks = 0;
    total_errors = 0;
    for (int h = 0; h < NUM_HARNESS; h++) begin
      total_checks += checks[h];
      total_errors += errors[h];
      if (checks[h] == 0) begin
        $fatal(1, "harness %0d made no checks", h);
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED (%0d checks)", total_checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED (%0d errors)", total_errors);
    end
  end

endmodule
