// Input buffer of the QR engine, one bank per channel row.
module asd_qr_buffer
  import asd_pkg::*;
#(
    localparam int ENTRY_W = 4
) (
    input  logic                                 clk,
    input  logic                                 feed_buffer_write_s1,
    input  logic [  ENTRY_W-1:0]                 feed_buffer_entry_s1,
    input  iq_t  [MAX_PORTS-1:0][MAX_LAYERS-1:0] feed_buffer_h_s1,        // masked h[row][col]
    input  logic [  ENTRY_W-1:0]                 feed_buffer_read_entry,
    output iq_t  [MAX_PORTS-1:0][MAX_LAYERS-1:0] buffer_feed_rows         // read entry, every row
);

  // ROW BANKS
  for (genvar r = 0; r < MAX_PORTS; r++) begin : g_bank
    asd_qr_bank u_bank (
        .clk            (clk),
        .bank_write_s1  (feed_buffer_write_s1),
        .bank_entry_s1  (feed_buffer_entry_s1),
        .bank_row_s1    (feed_buffer_h_s1[r]),
        .bank_read_entry(feed_buffer_read_entry),
        .bank_read_row  (buffer_feed_rows[r])
    );
  end

endmodule
