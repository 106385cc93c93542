// Counts of the record RAM hazards that the ingest traffic makes, bound into every asd_re_records.
module records_cases #(
    parameter  int DEPTH      = 512,
    parameter  int SLOTS      = 4,
    parameter  int ROW_ADDR_W = 7,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  write_valid,
    input logic [    ADDR_W-1:0] write_addr,
    input logic                  read_valid,
    input logic [    ADDR_W-1:0] read_addr,
    input logic                  pending_valid_q,
    input logic                  pending_kept,
    input logic                  write_merged,
    input logic [     SLOTS-1:0] pending_slots_q,
    input logic [ROW_ADDR_W-1:0] read_row,
    input logic [ROW_ADDR_W-1:0] write_row
);

  int shared_row;  // write beside a read of another record of its row
  int same_entry;  // write and read of one record
  int merged;  // second write into a row that stays read
  int forwarded;  // read answered from the pending row
  int kept_run;
  int longest_kept;  // cycles in a row the pending row was kept
  int reset_pending;  // reset with a write still pending

  logic [ADDR_W-ROW_ADDR_W-1:0] read_slot;

  assign read_slot = read_addr[ADDR_W-1:ROW_ADDR_W];

  initial begin
    shared_row = 0;
    same_entry = 0;
    merged = 0;
    forwarded = 0;
    kept_run = 0;
    longest_kept = 0;
    reset_pending = 0;
  end

  always @(posedge clk) begin
    if (write_valid && read_valid && write_row == read_row && write_addr != read_addr)
      shared_row <= shared_row + 1;
    if (write_valid && read_valid && write_addr == read_addr) same_entry <= same_entry + 1;
    if (write_valid && write_merged && pending_kept) merged <= merged + 1;
    if (read_valid && pending_kept && pending_slots_q[read_slot]) forwarded <= forwarded + 1;
    kept_run <= pending_kept ? kept_run + 1 : 0;
    if (pending_kept && kept_run + 1 > longest_kept) longest_kept <= kept_run + 1;
  end

  // The reset clears the pending row at once, so its state is taken at the falling edge
  always @(negedge rst_n) begin
    if (pending_valid_q) reset_pending <= reset_pending + 1;
  end

endmodule

bind asd_re_records records_cases #(
    .DEPTH(DEPTH),
    .SLOTS(SLOTS),
    .ROW_ADDR_W(ROW_ADDR_W)
) u_records_cases (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_addr(write_addr),
    .read_valid(read_valid),
    .read_addr(read_addr),
    .pending_valid_q(pending_valid_q),
    .pending_kept(pending_kept),
    .write_merged(write_merged),
    .pending_slots_q(pending_slots_q),
    .read_row(read_row),
    .write_row(write_row)
);
