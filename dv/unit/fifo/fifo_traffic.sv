// Random traffic for one asd_fifo instance, checked against a queue.
module fifo_traffic #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    output int   checks
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] expected[$];
  int unsigned in_percent;
  int unsigned out_percent;
  int cycle;

  asd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  // Outputs depend on state only, so they are compared and the next inputs are chosen on the
  // falling edge. The queue follows the handshake on the rising edge, where the reset that the
  // DUT sees is known.
  initial begin
    checks = 0;
    cycle = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    in_percent = 50;
    out_percent = 50;

    forever begin
      @(negedge clk);
      cycle++;

      // CHECK STATE
      if (!rst_n) begin
        expected.delete();
      end else begin
        if (out_valid !== (expected.size() != 0))
          $fatal(1, "depth %0d: out_valid %b, queue %0d", DEPTH, out_valid, expected.size());
        if (in_ready !== (expected.size() < DEPTH))
          $fatal(1, "depth %0d: in_ready %b, queue %0d", DEPTH, in_ready, expected.size());
        if (int'(count) != expected.size())
          $fatal(1, "depth %0d: count %0d, queue %0d", DEPTH, count, expected.size());
        if (out_valid && out_data !== expected[0])
          $fatal(1, "depth %0d: data %h, expected %h", DEPTH, out_data, expected[0]);
        checks += 3 + int'(out_valid);
      end

      // TRAFFIC MIX
      if (cycle % 200 == 0) begin
        in_percent  = 10 + $urandom_range(80);
        out_percent = 10 + $urandom_range(80);
      end
      in_valid  = ($urandom_range(99) < in_percent);
      out_ready = ($urandom_range(99) < out_percent);
      in_data   = WIDTH'($urandom());

      // QUEUE UPDATE
      @(posedge clk);
      if (!rst_n) begin
        expected.delete();
      end else begin
        if (out_valid && out_ready) void'(expected.pop_front());
        if (in_valid && in_ready) expected.push_back(in_data);
      end
    end
  end

endmodule
