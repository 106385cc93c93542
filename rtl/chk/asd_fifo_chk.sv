// Bound checker for asd_fifo: occupancy limits and first-in first-out order.
module asd_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  logic [WIDTH-1:0] model_q[DEPTH];
  int unsigned model_head_q;
  int unsigned model_tail_q;
  int unsigned model_fill_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // SHADOW QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q <= 0;
      model_tail_q <= 0;
      model_fill_q <= 0;
    end else begin
      if (push) begin
        model_q[model_tail_q] <= in_data;
        model_tail_q <= (model_tail_q + 1) % DEPTH;
      end
      if (pop) begin
        model_head_q <= (model_head_q + 1) % DEPTH;
      end
      model_fill_q <= model_fill_q + 32'(push) - 32'(pop);
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == DEPTH |-> !in_ready);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == model_fill_q);

  // ORDER
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_data == model_q[model_head_q]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
