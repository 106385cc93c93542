// Random record reads and writes on one asd_re_records, checked against a plain array.
module re_records_traffic #(
    parameter int DEPTH  = 512,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output int   checks,
    output logic done
);

  localparam int WIDTH = 7;
  localparam int ROWS = 128;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int SLOTS = DEPTH / ROWS;

  logic write_valid;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic read_valid;
  logic [ADDR_W-1:0] read_addr;
  logic [WIDTH-1:0] read_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_pending;
  logic [WIDTH-1:0] read_expected;
  int rows[3];

  // Hazard counts, each of which must be seen
  int held_writes;
  int merged_writes;
  int forwarded_reads;
  int same_entry_reads;

  asd_re_records #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(write_valid),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_valid(read_valid),
      .read_addr(read_addr),
      .read_data(read_data)
  );

  // The inputs are idle through reset, so the counts start at zero
  always @(posedge clk) begin
    held_writes <= held_writes + int'(u_dut.write_held);
    merged_writes <= merged_writes + int'(u_dut.write_valid && u_dut.write_merged);
    forwarded_reads <= forwarded_reads +
        int'(read_valid && u_dut.pending_kept && u_dut.pending_slots_q[u_dut.read_slot]);
  end

  // Reads and writes mostly fall in three rows, so that a write often meets a read of another
  // record in its row, and every few hundred cycles the rows move.
  function automatic logic [ADDR_W-1:0] pick_addr(int mode);
    int row = (mode < 85) ? rows[$urandom_range(2)] : $urandom_range(ROWS - 1);
    return ADDR_W'($urandom_range(SLOTS - 1) * ROWS + row);
  endfunction

  // The read of the previous cycle, if it was of a written record
  task automatic check_read(string what);
    if (read_pending) begin
      if (read_data !== read_expected)
        $fatal(1, "re_records %0d: %s %h, expected %h", DEPTH, what, read_data, read_expected);
      checks++;
    end
  endtask

  initial begin
    checks = 0;
    done = 1'b0;
    held_writes = 0;
    merged_writes = 0;
    forwarded_reads = 0;
    same_entry_reads = 0;
    write_valid = 1'b0;
    read_valid = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    read_pending = 1'b0;
    @(posedge rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // CHECK READ
      check_read($sformatf("read at cycle %0d", cycle));

      // NEXT ACCESS
      // A read of the entry written on the same cycle returns the earlier record.
      if (cycle % 256 == 0) begin
        for (int index = 0; index < 3; index++) rows[index] = $urandom_range(ROWS - 1);
      end
      read_valid = ($urandom_range(99) < ((cycle / 2000) % 2 == 0 ? 95 : 50));
      write_valid = ($urandom_range(99) < ((cycle / 3000) % 2 == 0 ? 90 : 40));
      read_addr = pick_addr($urandom_range(99));
      write_addr = pick_addr($urandom_range(99));
      write_data = WIDTH'($urandom());
      read_pending = read_valid && written[read_addr];
      read_expected = model[read_addr];
      if (read_pending && write_valid && (write_addr == read_addr)) same_entry_reads++;
      if (write_valid) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
      end
    end

    @(negedge clk);
    check_read("last read");
    write_valid  = 1'b0;
    read_valid   = 1'b0;
    read_pending = 1'b0;
    repeat (2) @(negedge clk);
    $display(
        "re_records %0d: %0d checks, %0d held, %0d merged, %0d forwarded, %0d same-entry reads",
        DEPTH, checks, held_writes, merged_writes, forwarded_reads, same_entry_reads);
    if (held_writes == 0 || merged_writes == 0 || forwarded_reads == 0 || same_entry_reads == 0)
      $fatal(1, "re_records %0d: a hazard case was never made", DEPTH);

    // DRAIN
    // With no reads the pending row goes to the RAM, and every record reads back from it.
    if (u_dut.pending_valid_q) $fatal(1, "re_records %0d: pending row kept without reads", DEPTH);
    for (int entry = 0; entry < DEPTH; entry++) begin
      @(negedge clk);
      check_read("read back");
      read_valid = 1'b1;
      read_addr = ADDR_W'(entry);
      read_pending = written[entry];
      read_expected = model[entry];
    end
    @(negedge clk);
    check_read("read back");
    read_valid = 1'b0;
    done = 1'b1;
  end

endmodule
