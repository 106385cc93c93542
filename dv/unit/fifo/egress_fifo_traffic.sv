// Random traffic and short resets for one asd_egress_fifo instance, checked against a queue.
module egress_fifo_traffic #(
    parameter int WIDTH = 40,
    parameter int DEPTH = 8
) (
    input  logic clk,
    output int   checks,
    output int   resets,
    output int   resets_ram_head,  // rst_n fell while the head came from the RAM
    output int   resets_one_edge
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic rst_n;
  logic push_valid;
  logic [WIDTH-1:0] push_data;
  logic push_drop;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] expected[$];
  int unsigned push_percent;
  int unsigned pop_percent;
  int cycle;
  int next_reset;
  bit pop;
  bit push;

  asd_egress_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_drop(push_drop),
      .push_data(push_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  // The select of the output word has no reset of its own, so it must agree with the head
  // flag whenever a word is offered.
  task automatic check_select(string when);
    if (out_valid && u_fifo.head_select_q !== u_fifo.head_from_ram_q)
      $fatal(
          1,
          "egress fifo cycle %0d %s: select %b, head from RAM %b",
          cycle,
          when,
          u_fifo.head_select_q,
          u_fifo.head_from_ram_q
      );
  endtask

  // Inputs and checks on the falling edge, queue on the rising edge, as for asd_fifo. rst_n
  // falls 2 ns after a falling edge and rises on a falling edge, so that it is low across one
  // to three rising edges.
  initial begin
    checks = 0;
    resets = 0;
    resets_ram_head = 0;
    resets_one_edge = 0;
    cycle = 0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    out_ready = 1'b0;
    push_data = '0;
    push_percent = 50;
    pop_percent = 50;
    next_reset = 60;

    forever begin
      @(negedge clk);
      cycle++;
      if (cycle == 3) rst_n = 1'b1;

      // TRAFFIC MIX
      if (cycle % 150 == 0) begin
        push_percent = 10 + $urandom_range(80);
        pop_percent  = 10 + $urandom_range(80);
      end
      push_valid = ($urandom_range(99) < push_percent);
      out_ready  = ($urandom_range(99) < pop_percent);
      push_data  = WIDTH'({$urandom(), $urandom()});
      #1;

      // CHECK STATE
      if (!rst_n) begin
        if (out_valid !== 1'b0 || count !== '0)
          $fatal(
              1, "egress fifo cycle %0d: out_valid %b count %0d in reset", cycle, out_valid, count
          );
        checks++;
      end else begin
        if (out_valid !== (expected.size() != 0))
          $fatal(
              1, "egress fifo cycle %0d: out_valid %b, queue %0d", cycle, out_valid, expected.size()
          );
        if (int'(count) != expected.size())
          $fatal(1, "egress fifo cycle %0d: count %0d, queue %0d", cycle, count, expected.size());
        if (push_drop !== (push_valid && expected.size() == DEPTH))
          $fatal(1, "egress fifo cycle %0d: drop %b, queue %0d", cycle, push_drop, expected.size());
        if (out_valid && out_data !== expected[0])
          $fatal(1, "egress fifo cycle %0d: data %h, expected %h", cycle, out_data, expected[0]);
        check_select("before any fall");
        checks += 4;
      end
      pop  = out_valid && out_ready;
      push = push_valid && !push_drop;

      // RESET
      // Most resets wait for a head read from the RAM on the last edge, with the sink stalled
      // or taking it.
      if (rst_n && cycle >= next_reset &&
          (u_fifo.head_from_ram_q || cycle >= next_reset + 40)) begin
        int edges;
        edges = ($urandom_range(3) == 0) ? 1 + $urandom_range(2) : 1;
        resets++;
        if (u_fifo.head_from_ram_q) resets_ram_head++;
        if (edges == 1) resets_one_edge++;
        #1 rst_n = 1'b0;
        #1;
        if (out_valid !== 1'b0)
          $fatal(1, "egress fifo cycle %0d: out_valid %b after rst_n fell", cycle, out_valid);
        checks++;
        fork
          begin
            repeat (edges) @(negedge clk);
            rst_n = 1'b1;
          end
        join_none
        next_reset = cycle + edges + 20 + $urandom_range(200);
      end

      // QUEUE UPDATE
      @(posedge clk);
      if (!rst_n) begin
        expected.delete();
      end else begin
        if (pop) void'(expected.pop_front());
        if (push) expected.push_back(push_data);
      end
    end
  end

endmodule
