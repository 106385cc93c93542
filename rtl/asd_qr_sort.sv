// Column norms of the masked channel and their stable ascending order.
module asd_qr_sort
  import asd_pkg::*;
(
    input  logic                                            clk,
    input  logic  [MAX_PORTS-1:0][MAX_LAYERS-1:0][1:0][9:0] sort_top_s1,     // top bits of masked h
    input  logic  [          2:0]                           sort_layers_s1,  // at most MAX_LAYERS
    output perm_t                                           sort_perm_s3
);

  localparam int HALF_W = 22;

  // COLUMN NORMS
  logic [MAX_LAYERS-1:0][1:0][HALF_W-1:0] column_half_sum_s2;
  logic [MAX_LAYERS-1:0] column_inactive_s2;

  for (genvar c = 0; c < MAX_LAYERS; c++) begin : g_column
    logic [MAX_PORTS-1:0][1:0][9:0] column_top_s1;
    logic column_inactive_s1;

    for (genvar r = 0; r < MAX_PORTS; r++) begin : g_row
      assign column_top_s1[r] = sort_top_s1[r][c];
    end

    assign column_inactive_s1 = (3'(c) >= sort_layers_s1);

    asd_qr_norm u_norm (
        .clk             (clk),
        .norm_top_s1     (column_top_s1),
        .norm_inactive_s1(column_inactive_s1),
        .norm_half_sum_s2(column_half_sum_s2[c]),
        .norm_inactive_s2(column_inactive_s2[c])
    );
  end

  // ORDER
  asd_qr_rank u_rank (
      .clk             (clk),
      .rank_half_sum_s2(column_half_sum_s2),
      .rank_inactive_s2(column_inactive_s2),
      .rank_perm_s3    (sort_perm_s3)
  );

endmodule
