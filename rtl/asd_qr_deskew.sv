// Deskew FIFOs of the QR engine for the first three levels and the fields of each group.
module asd_qr_deskew
  import asd_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic      [MAX_LAYERS-1:0]                 level_valid,
    input  logic      [MAX_LAYERS-1:0][       R_W-1:0] level_diag,
    input  r_cplx_t   [MAX_LAYERS-1:0][MAX_LAYERS-1:0] level_upper,         // [level][column]
    input  qh_row_t   [MAX_LAYERS-1:0]                 level_qh,
    input  logic                                       feed_deskew_start,
    input  qr_meta_t                                   feed_deskew_meta,
    output logic                                       deskew_out_collect,
    output qr_level_t [MAX_LAYERS-1:0]                 deskew_out_result,   // aligned, by level
    output qr_meta_t                                   deskew_out_meta
);

  localparam int META_DEPTH = 20;  // groups in flight, 146 / 8 rounded up, and a spare
  localparam int LEVEL0_DEPTH = 9;  // a push and a pop meet on one cycle, so one spare entry each
  localparam int LEVEL1_DEPTH = 6;
  localparam int LEVEL2_DEPTH = 4;

  // DESKEW
  // Levels finish 20 cycles apart, so the first three wait in FIFOs for the last one.
  qr_level_t [MAX_LAYERS-1:0] level_result;
  qr_level_t [MAX_LAYERS-2:0] level_head;
  logic [MAX_LAYERS-2:0] level_push_ready;
  logic [MAX_LAYERS-2:0] level_head_valid;
  logic collect;
  logic out_meta_valid;
  logic meta_push_ready;

  for (genvar i = 0; i < MAX_LAYERS; i++) begin : g_result
    assign level_result[i].diag  = level_diag[i];
    assign level_result[i].upper = level_upper[i];
    assign level_result[i].qh    = level_qh[i];
  end

  assign collect = level_valid[MAX_LAYERS-1];

  for (genvar i = 0; i < MAX_LAYERS - 1; i++) begin : g_deskew
    localparam int DEPTH = (i == 0) ? LEVEL0_DEPTH : (i == 1) ? LEVEL1_DEPTH : LEVEL2_DEPTH;
    logic [$clog2(DEPTH+1)-1:0] unused_count;

    asd_fifo #(
        .WIDTH($bits(qr_level_t)),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (level_valid[i]),
        .in_ready (level_push_ready[i]),
        .in_data  (level_result[i]),
        .out_valid(level_head_valid[i]),
        .out_ready(collect),
        .out_data (level_head[i]),
        .count    (unused_count)
    );
  end

  // GROUP FIELDS
  logic [$clog2(META_DEPTH+1)-1:0] unused_meta_count;

  asd_fifo #(
      .WIDTH($bits(qr_meta_t)),
      .DEPTH(META_DEPTH)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_deskew_start),
      .in_ready (meta_push_ready),
      .in_data  (feed_deskew_meta),
      .out_valid(out_meta_valid),
      .out_ready(collect),
      .out_data (deskew_out_meta),
      .count    (unused_meta_count)
  );

  assign deskew_out_collect = collect;
  assign deskew_out_result  = {level_result[MAX_LAYERS-1], level_head};

endmodule
