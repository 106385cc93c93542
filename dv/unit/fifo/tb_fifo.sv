// Unit test of asd_fifo at several depths and of asd_egress_fifo, with random traffic and resets.
module tb_fifo;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  logic clk;
  logic rst_n;
  int   checks_deep;
  int   checks_odd;
  int   checks_single;
  int   checks_egress;
  int   egress_resets;
  int   egress_resets_ram_head;
  int   egress_resets_one_edge;
  int   cycle;

  fifo_traffic #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_deep (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks_deep)
  );

  fifo_traffic #(
      .WIDTH(9),
      .DEPTH(5)
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks_odd)
  );

  fifo_traffic #(
      .WIDTH(33),
      .DEPTH(1)
  ) u_single (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks_single)
  );

  // The egress FIFO takes a reset of its own, more often and timed to its head
  egress_fifo_traffic #(
      .WIDTH(40),
      .DEPTH(8)
  ) u_egress (
      .clk(clk),
      .checks(checks_egress),
      .resets(egress_resets),
      .resets_ram_head(egress_resets_ram_head),
      .resets_one_edge(egress_resets_one_edge)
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

  // RESETS
  // Reset is asserted away from the clock edges, including in mid-traffic, and released on a
  // falling edge so that the first cycle after reset carries traffic.
  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 3000 == 1500) begin
        #2 rst_n = 1'b0;
        repeat (1 + $urandom_range(3)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (checks_deep == 0 || checks_odd == 0 || checks_single == 0 || checks_egress == 0)
      $fatal(1, "no checks ran");
    $display("egress fifo: %0d resets, %0d with the head from the RAM, %0d one edge wide",
             egress_resets, egress_resets_ram_head, egress_resets_one_edge);
    if (egress_resets_ram_head < 20 || egress_resets_one_edge < 20)
      $fatal(1, "egress fifo: too few resets of the wanted kinds");
    $display("TEST PASSED (%0d checks)", checks_deep + checks_odd + checks_single + checks_egress);
    $finish;
  end

endmodule
