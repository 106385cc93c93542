// Unit test of the RE buffer's record RAMs, at the depths of a bank and of the hold copy.
module tb_re_records;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 4000;

  logic clk;
  logic rst_n;
  int checks[2];
  logic [1:0] done;

  re_records_traffic #(
      .DEPTH (512),
      .CYCLES(CYCLES)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[0]),
      .done(done[0])
  );

  re_records_traffic #(
      .DEPTH (1024),
      .CYCLES(CYCLES)
  ) u_hold_copy (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[1]),
      .done(done[1])
  );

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

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    wait (&done);
    if (checks[0] == 0 || checks[1] == 0) $fatal(1, "a record RAM ran no checks");
    $display("TEST PASSED (%0d checks)", checks[0] + checks[1]);
    $finish;
  end

endmodule
