// Unit test of the RAM wrappers as behavioural arrays.
module tb_ram;

  localparam int CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int NUM_RAMS = 6;

  logic clk;
  int checks[NUM_RAMS];
  logic [NUM_RAMS-1:0] done;
  int total;

  // SINGLE PORT
  ram_1p_traffic #(
      .DEPTH (16),
      .WIDTH (8),
      .CYCLES(CYCLES)
  ) u_1p_small (
      .clk(clk),
      .checks(checks[0]),
      .done(done[0])
  );

  ram_1p_traffic #(
      .DEPTH (1024),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_1p_wide (
      .clk(clk),
      .checks(checks[1]),
      .done(done[1])
  );

  ram_1p_traffic #(
      .DEPTH (4096),
      .WIDTH (39),
      .CYCLES(CYCLES)
  ) u_1p_deep (
      .clk(clk),
      .checks(checks[2]),
      .done(done[2])
  );

  ram_1p_traffic #(
      .DEPTH (100),
      .WIDTH (300),
      .CYCLES(CYCLES)
  ) u_1p_odd (
      .clk(clk),
      .checks(checks[3]),
      .done(done[3])
  );

  // ONE READ ONE WRITE
  ram_1r1w_traffic #(
      .DEPTH (512),
      .WIDTH (64),
      .CYCLES(CYCLES)
  ) u_1r1w_wide (
      .clk(clk),
      .checks(checks[4]),
      .done(done[4])
  );

  ram_1r1w_traffic #(
      .DEPTH (160),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_1r1w_odd (
      .clk(clk),
      .checks(checks[5]),
      .done(done[5])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    wait (&done);
    total = 0;
    for (int index = 0; index < NUM_RAMS; index++) begin
      if (checks[index] == 0) $fatal(1, "RAM %0d ran no checks", index);
      total += checks[index];
    end
    $display("TEST PASSED (%0d checks)", total);
    $finish;
  end

endmodule
