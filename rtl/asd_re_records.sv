// Entry records of the RE buffer, several to a RAM row, with one pending row beside the RAM.
module asd_re_records #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 7,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Record writes
    input logic              write_valid,
    input logic [ADDR_W-1:0] write_addr,
    input logic [ WIDTH-1:0] write_data,

    // Record reads, data on the next cycle
    input  logic              read_valid,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int ROWS = 128;  // rows of fakeregfile_128x64
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int MACRO_W = 64;
  localparam int SLOTS = DEPTH / ROWS;
  localparam int SLOT_W = $clog2(SLOTS);

  if (SLOTS < 2 || SLOTS * ROWS != DEPTH || SLOTS * WIDTH > MACRO_W) begin : g_bad_shape
    $error(
        "asd_re_records: %0d records of %0d bits do not pack into one 128x64 macro", DEPTH, WIDTH
    );
  end

  typedef logic [SLOTS-1:0][WIDTH-1:0] row_t;

  // ADDRESS SPLIT
  // Records 128 entries apart share a row, so a run of consecutive entries spreads over rows.
  logic [ROW_ADDR_W-1:0] write_row;
  logic [    SLOT_W-1:0] write_slot;
  logic [ROW_ADDR_W-1:0] read_row;
  logic [    SLOT_W-1:0] read_slot;

  assign write_row  = write_addr[ROW_ADDR_W-1:0];
  assign write_slot = write_addr[ADDR_W-1:ROW_ADDR_W];
  assign read_row   = read_addr[ROW_ADDR_W-1:0];
  assign read_slot  = read_addr[ADDR_W-1:ROW_ADDR_W];

  // PENDING ROW
  // The macro returns no defined row for a read of the row it writes, which would also spoil
  // the other records of that row. A write into the row being read is therefore held here
  // and goes to the macro on a later cycle, and reads of a held record are answered from
  // here. With one read per cycle, of two rows that wait at most one is blocked, so a single
  // pending row never overflows.
  logic pending_valid_q;
  logic [ROW_ADDR_W-1:0] pending_row_q;
  logic [SLOTS-1:0] pending_slots_q;
  row_t pending_data_q;
  logic pending_blocked;
  logic pending_kept;
  logic pending_out;
  logic write_merged;
  logic write_blocked;
  logic write_direct;
  logic write_held;

  assign pending_blocked = read_valid && (pending_row_q == read_row);
  assign pending_kept = pending_valid_q && pending_blocked;
  assign pending_out = pending_valid_q && !pending_blocked;
  assign write_merged = pending_valid_q && (write_row == pending_row_q);
  assign write_blocked = read_valid && (write_row == read_row);
  assign write_direct = write_valid && !pending_out && !write_merged && !write_blocked;
  assign write_held = write_valid && !write_direct && !(pending_out && write_merged);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= pending_kept || write_held;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_out || write_held) begin
      pending_slots_q <= (pending_kept ? pending_slots_q : '0) |
          (write_held ? SLOTS'(1) << write_slot : '0);
    end
    if (write_held) begin
      pending_row_q <= write_row;
      pending_data_q[write_slot] <= write_data;
    end
  end

  // MACRO WRITE
  logic ram_write;
  logic [ROW_ADDR_W-1:0] ram_write_row;
  logic [SLOTS-1:0] ram_write_slots;
  row_t ram_write_data;

  assign ram_write = pending_out || write_direct;
  assign ram_write_row = pending_out ? pending_row_q : write_row;

  always_comb begin
    ram_write_slots = pending_out ? pending_slots_q : '0;
    ram_write_data  = pending_data_q;
    if (write_direct || (write_valid && pending_out && write_merged)) begin
      ram_write_slots[write_slot] = 1'b1;
      ram_write_data[write_slot]  = write_data;
    end
  end

  // READ
  logic forward_q;
  logic [WIDTH-1:0] forward_data_q;
  logic [SLOT_W-1:0] read_slot_q;
  row_t ram_read_data;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      forward_q <= pending_kept && pending_slots_q[read_slot];
      forward_data_q <= pending_data_q[read_slot];
      read_slot_q <= read_slot;
    end
  end

  assign read_data = forward_q ? forward_data_q : ram_read_data[read_slot_q];

`ifdef ASD_SYN_FAKERAM

  // MACRO
  logic [MACRO_W-1:0] macro_mask;
  // The bits above the last slot are never written.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MACRO_W-1:0] macro_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    macro_mask = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      macro_mask[slot*WIDTH+:WIDTH] = {WIDTH{ram_write_slots[slot]}};
    end
  end

  fakeregfile_128x64 u_macro (
      .rclk(clk),
      .ren_in(read_valid),
      .raddr_in(read_row),
      .rdata_out(macro_read_data),
      .wclk(clk),
      .wen_in(ram_write),
      .waddr_in(ram_write_row),
      .wdata_in(MACRO_W'(ram_write_data)),
      .wmask_in(macro_mask)
  );

  assign ram_read_data = macro_read_data[SLOTS*WIDTH-1:0];

`else

  // BEHAVIOURAL ARRAY
  row_t mem_q[ROWS];
  row_t ram_read_data_q;

  always_ff @(posedge clk) begin
    if (ram_write) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (ram_write_slots[slot]) begin
          mem_q[ram_write_row][slot] <= ram_write_data[slot];
        end
      end
    end
  end

  // A read of the row written in the same cycle returns X, as the macro leaves it undefined.
  always_ff @(posedge clk) begin
    if (read_valid && !(ram_write && (ram_write_row == read_row))) begin
      ram_read_data_q <= mem_q[read_row];
    end else begin
      ram_read_data_q <= 'x;
    end
  end

  assign ram_read_data = ram_read_data_q;

`endif

endmodule
