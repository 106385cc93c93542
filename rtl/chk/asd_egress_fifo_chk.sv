// Bound checker for asd_egress_fifo: occupancy, drops only when full, and first-in first-out order.
module asd_egress_fifo_chk #(
    parameter  int WIDTH   = 306,
    parameter  int DEPTH   = 64,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic [  WIDTH-1:0] push_data,
    input logic               push_drop,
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

  assign push = push_valid && !push_drop;
  assign pop  = out_valid && out_ready;

  // SHADOW QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q <= 0;
      model_tail_q <= 0;
      model_fill_q <= 0;
    end else begin
      if (push) begin
        model_q[model_tail_q] <= push_data;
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

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_drop |-> 32'(count) == DEPTH);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == model_fill_q);

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  // ORDER
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_data == model_q[model_head_q]);

  a_empty_falls_through :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && count == '0 |=> out_valid && out_data == $past(
      push_data
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
