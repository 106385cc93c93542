// Column norms of the masked channel and their stable ascending order.
module asd_qr_sort
  import asd_pkg::*;
(
    input  logic                                            clk,
    input  logic  [MAX_PORTS-1:0][MAX_LAYERS-1:0][1:0][9:0] sort_top_s1,     // top bits of masked h
    input  logic  [          2:0]                           sort_layers_s1,  // at most MAX_LAYERS
    output perm_t                                           sort_perm_s3
);

  localparam int NORM_W = 23;
  localparam int HALF_W = NORM_W - 1;
  localparam int KEY_W = NORM_W + 1;
  localparam int HALF_ROWS = MAX_PORTS / 2;

  function automatic logic [18:0] square_top(input logic signed [9:0] top);
    return 19'(top * top);
  endfunction

  // PARTIAL SUMS
  // Rows are summed in two halves so that each stage holds one adder tree.
  logic [MAX_LAYERS-1:0][1:0][HALF_W-1:0] half_sum_s2_q;
  logic [MAX_LAYERS-1:0] inactive_s2_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_LAYERS; c++) begin
      for (int half = 0; half < 2; half++) begin
        logic [HALF_W-1:0] sum;
        sum = '0;
        for (int r = half * HALF_ROWS; r < (half + 1) * HALF_ROWS; r++) begin
          sum = sum + HALF_W'(square_top(sort_top_s1[r][c][0])) +
              HALF_W'(square_top(sort_top_s1[r][c][1]));
        end
        half_sum_s2_q[c][half] <= sum;
      end
      inactive_s2_q[c] <= (3'(c) >= sort_layers_s1);
    end
  end

  // SORT KEYS
  logic [MAX_LAYERS-1:0][KEY_W-1:0] key_s3_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_LAYERS; c++) begin
      key_s3_q[c] <= {
        inactive_s2_q[c], NORM_W'(half_sum_s2_q[c][0]) + NORM_W'(half_sum_s2_q[c][1])
      };
    end
  end

  // RANK
  always_comb begin
    sort_perm_s3 = '0;
    for (int c = 0; c < MAX_LAYERS; c++) begin
      logic [1:0] rank;
      rank = '0;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        if ((key_s3_q[j] < key_s3_q[c]) || ((key_s3_q[j] == key_s3_q[c]) && (j < c))) begin
          rank = rank + 1'b1;
        end
      end
      sort_perm_s3[rank] = sort_perm_s3[rank] | 2'(c);
    end
  end

endmodule
