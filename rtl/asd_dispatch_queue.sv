// Ready queue of the dispatcher: two single-port RAM banks behind a four-entry prefetch buffer.
module asd_dispatch_queue
  import asd_pkg::*;
#(
    parameter  int DEPTH   = READY_QUEUE_DEPTH,
    parameter  int MAP_W   = $clog2(READY_QUEUE_DEPTH),  // reduced only for proofs
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic in_valid,
    input job_t in_job,

    input logic    cut_valid,
    input re_seq_t cut_seq,

    output logic out_valid,
    output job_t out_job,
    input  logic out_pop,

    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int NUM_BANKS = 2;
  localparam int BANK_DEPTH = DEPTH / NUM_BANKS;
  localparam int ROW_W = PTR_W - 1;
  // Three 256x256 tiles per bank, where the smallest area would take 22 of the 128x64 macro
  localparam int BANK_MACRO = 0;
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  // PREFETCH BUFFER
  job_t [PREFETCH_DEPTH-1:0] prefetch_job_q;
  logic [PREFETCH_PTR_W-1:0] prefetch_head_q;
  logic [PREFETCH_PTR_W-1:0] prefetch_tail_q;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count_q;

  // RAM STATE
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic read_pending_q;
  job_t ram_rdata;

  logic prefetch_empty;
  logic all_empty;
  logic pass_through;
  logic prefetch_pop;
  logic pending_pop;
  logic pending_push;
  logic arrival_push;
  logic [PREFETCH_COUNT_W-1:0] room_count;
  logic [PREFETCH_PTR_W-1:0] arrival_slot;
  logic ram_write;
  logic ram_read;
  logic cut_live;
  logic cut_all;
  logic [COUNT_W-1:0] ram_count_next;
  logic [COUNT_W-1:0] cut_ram;
  logic cut_pending;
  logic [PREFETCH_COUNT_W-1:0] cut_prefetch;

  assign prefetch_empty = (prefetch_count_q == '0);
  assign all_empty = prefetch_empty && (ram_count_q == '0) && !read_pending_q;

  // The head is the oldest of the prefetch buffer, the RAM word being read and the arriving
  // job, so a job can leave the cycle after it arrives and a RAM word the cycle after its read.
  assign out_valid = !prefetch_empty || read_pending_q || (all_empty && in_valid);
  always_comb begin
    if (!prefetch_empty) begin
      out_job = prefetch_job_q[prefetch_head_q];
    end else if (read_pending_q) begin
      out_job = ram_rdata;
    end else begin
      out_job = in_job;
    end
  end

  assign prefetch_pop = !prefetch_empty && out_pop;
  assign pending_pop = prefetch_empty && read_pending_q && out_pop;
  assign pass_through = all_empty && in_valid && out_pop;
  assign pending_push = read_pending_q && !pending_pop;

  // An arrival joins the prefetch buffer behind a word read on the same cycle, so the RAM is
  // used only while the buffer is full or older jobs wait in it.
  assign room_count = prefetch_count_q - PREFETCH_COUNT_W'(prefetch_pop) +
      PREFETCH_COUNT_W'(pending_push);
  assign arrival_push = in_valid && !pass_through && (ram_count_q == '0) &&
      (room_count != PREFETCH_COUNT_W'(PREFETCH_DEPTH));
  assign arrival_slot = prefetch_tail_q + PREFETCH_PTR_W'(pending_push);
  assign ram_write = in_valid && !pass_through && !arrival_push;

  assign ram_read = (ram_count_q != '0) &&
      (32'(prefetch_count_q) + 32'(read_pending_q) < PREFETCH_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
    end else if (clear || cut_all) begin
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
    end else begin
      if (prefetch_pop) begin
        prefetch_head_q <= prefetch_head_q + 1'b1;
      end
      prefetch_tail_q <= prefetch_tail_q + PREFETCH_PTR_W'(pending_push) +
          PREFETCH_PTR_W'(arrival_push) - PREFETCH_PTR_W'(cut_prefetch);
      prefetch_count_q <= room_count + PREFETCH_COUNT_W'(arrival_push) - cut_prefetch;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) begin
      prefetch_job_q[prefetch_tail_q] <= ram_rdata;
    end
    if (arrival_push) begin
      prefetch_job_q[arrival_slot] <= in_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (clear || cut_all) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      write_ptr_q <= write_ptr_q + PTR_W'(ram_write) - PTR_W'(cut_ram);
      ram_count_q <= ram_count_next - cut_ram;
      read_pending_q <= ram_read && !cut_pending;
    end
  end

  assign count = ram_count_q + COUNT_W'(prefetch_count_q) + COUNT_W'(read_pending_q);

  // CUT
  // A cut on cycle c takes off the tail the queued jobs presented before c whose seqs lie from
  // cut_seq to the newest of them. The map holds one bit per queued job at seq[MAP_W-1:0]. On
  // c + 1 the jobs in range are counted by groups of rows and cleared from the map, on c + 2
  // the group counts are summed, and on c + 3 that many jobs, or all that are left, are taken
  // off the tail after the cycle's departure. The range is the newest jobs of the queue, so
  // a removal by count stays exact while jobs leave for the head, and a cut on each cycle
  // counts only what the cuts before it left in the map.
  //
  // A cut whose range holds a queued job is followed by no arrival until it is applied. An
  // arrival or a clear therefore cancels every cut in flight, whose ranges then hold no queued
  // job, and a later arrival never enters a count.
  localparam int COL_W = MAP_W / 2;
  localparam int ROW_SEL_W = MAP_W - COL_W;
  localparam int MAP_COLS = 2 ** COL_W;
  localparam int MAP_ROWS = 2 ** ROW_SEL_W;
  localparam int GROUP_ROWS = (MAP_ROWS >= 4) ? 4 : MAP_ROWS;
  localparam int NUM_GROUPS = MAP_ROWS / GROUP_ROWS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_ROWS * MAP_COLS + 1);
  localparam int CUT_COUNT_W = MAP_W + 1;

  re_seq_t last_seq_q;
  logic [MAP_ROWS-1:0][MAP_COLS-1:0] map_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_q <= '0;
    end else if (in_valid) begin
      last_seq_q <= in_job.seq;
    end
  end

  // Stages
  re_seq_t cut_span;
  logic cut_cancel;
  logic count_stage_q;
  logic sum_stage_q;
  logic apply_stage_q;
  logic [MAP_W-1:0] cut_low_q;
  logic cut_wide_q;

  assign cut_span = last_seq_q - cut_seq;
  assign cut_cancel = clear || in_valid;
  assign cut_live = apply_stage_q && !cut_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_stage_q <= 1'b0;
      sum_stage_q <= 1'b0;
      apply_stage_q <= 1'b0;
    end else if (cut_cancel) begin
      count_stage_q <= 1'b0;
      sum_stage_q <= 1'b0;
      apply_stage_q <= 1'b0;
    end else begin
      count_stage_q <= cut_valid && !cut_span[SEQ_W-1];
      sum_stage_q <= count_stage_q;
      apply_stage_q <= sum_stage_q;
    end
  end

  always_ff @(posedge clk) begin
    cut_low_q  <= cut_seq[MAP_W-1:0];
    cut_wide_q <= (cut_span[SEQ_W-2:MAP_W] != '0);
  end

  // Range mask from row and column codes of both ends
  logic [ROW_SEL_W-1:0] low_row;
  logic [ROW_SEL_W-1:0] high_row;
  logic [COL_W-1:0] low_col;
  logic [COL_W-1:0] high_col;
  logic same_row;
  logic cut_wrap;
  logic [MAP_ROWS-1:0] row_full;
  logic [MAP_ROWS-1:0] row_low;
  logic [MAP_ROWS-1:0] row_high;
  logic [MAP_COLS-1:0] col_low;
  logic [MAP_COLS-1:0] col_high;
  logic [MAP_ROWS-1:0][MAP_COLS-1:0] cut_mask;

  assign {low_row, low_col} = cut_low_q;
  assign {high_row, high_col} = last_seq_q[MAP_W-1:0];
  assign same_row = (low_row == high_row);
  assign cut_wrap = (cut_low_q > last_seq_q[MAP_W-1:0]);

  // The low end's row takes col_low and the high end's row col_high. When both ends share a
  // row, col_low holds the range of that row, and a wrapping range fills every other row.
  always_comb begin
    for (int col = 0; col < MAP_COLS; col++) begin
      logic from_low;
      logic to_high;
      from_low = (COL_W'(col) >= low_col);
      to_high  = (COL_W'(col) <= high_col);
      col_high[col] = to_high;
      if (!same_row) begin
        col_low[col] = from_low;
      end else if (cut_wrap) begin
        col_low[col] = from_low || to_high;
      end else begin
        col_low[col] = from_low && to_high;
      end
    end
    for (int row = 0; row < MAP_ROWS; row++) begin
      logic above_low;
      logic below_high;
      above_low = (ROW_SEL_W'(row) > low_row);
      below_high = (ROW_SEL_W'(row) < high_row);
      row_low[row] = count_stage_q && (low_row == ROW_SEL_W'(row));
      row_high[row] = count_stage_q && (high_row == ROW_SEL_W'(row)) && !same_row;
      row_full[row] = count_stage_q && (cut_wide_q ||
          (cut_wrap ? (above_low || below_high) : (above_low && below_high)));
    end
    for (int row = 0; row < MAP_ROWS; row++) begin
      for (int col = 0; col < MAP_COLS; col++) begin
        cut_mask[row][col] = row_full[row] || (row_low[row] && col_low[col]) ||
            (row_high[row] && col_high[col]);
      end
    end
  end

  // Map update, from row and column decodes of the arriving and the departing seq
  logic [MAP_ROWS-1:0] set_row;
  logic [MAP_COLS-1:0] set_col;
  logic [MAP_ROWS-1:0] take_row;
  logic [MAP_COLS-1:0] take_col;
  logic map_set;
  logic map_take;

  assign map_set  = in_valid && !pass_through;
  assign map_take = out_pop && !pass_through;

  always_comb begin
    for (int row = 0; row < MAP_ROWS; row++) begin
      set_row[row]  = map_set && (in_job.seq[MAP_W-1:COL_W] == ROW_SEL_W'(row));
      take_row[row] = map_take && (out_job.seq[MAP_W-1:COL_W] == ROW_SEL_W'(row));
    end
    for (int col = 0; col < MAP_COLS; col++) begin
      set_col[col]  = (in_job.seq[COL_W-1:0] == COL_W'(col));
      take_col[col] = (out_job.seq[COL_W-1:0] == COL_W'(col));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
    end else if (clear) begin
      map_q <= '0;
    end else begin
      for (int row = 0; row < MAP_ROWS; row++) begin
        for (int col = 0; col < MAP_COLS; col++) begin
          map_q[row][col] <= (set_row[row] && set_col[col]) || (map_q[row][col] &&
              !(take_row[row] && take_col[col]) && !cut_mask[row][col]);
        end
      end
    end
  end

  // Count of jobs in range, by groups of rows and then in total
  logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic [CUT_COUNT_W-1:0] cut_count_q;

  always_ff @(posedge clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [GROUP_COUNT_W-1:0] group_count;
      group_count = '0;
      for (int row = group * GROUP_ROWS; row < (group + 1) * GROUP_ROWS; row++) begin
        for (int col = 0; col < MAP_COLS; col++) begin
          group_count = group_count + GROUP_COUNT_W'(map_q[row][col] && cut_mask[row][col]);
        end
      end
      group_count_q[group] <= group_count;
    end
  end

  always_ff @(posedge clk) begin
    logic [CUT_COUNT_W-1:0] total;
    total = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      total = total + CUT_COUNT_W'(group_count_q[group]);
    end
    cut_count_q <= total;
  end

  // Removal from the tail: the RAM words first, then the word being read, then the prefetch
  // buffer. With every job that is left in range the queue is emptied as on a clear.
  logic [COUNT_W-1:0] queue_left;
  logic [COUNT_W-1:0] cut_total;
  logic [COUNT_W-1:0] cut_rest;

  assign queue_left = count - COUNT_W'(out_pop);
  assign cut_total = COUNT_W'(cut_count_q);
  assign cut_all = cut_live && (cut_total >= queue_left);
  assign ram_count_next = ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);

  always_comb begin
    cut_ram  = '0;
    cut_rest = '0;
    if (cut_live) begin
      cut_ram  = (cut_total > ram_count_next) ? ram_count_next : cut_total;
      cut_rest = cut_total - cut_ram;
    end
    cut_pending  = ram_read && (cut_rest != '0);
    cut_prefetch = PREFETCH_COUNT_W'(cut_rest) - PREFETCH_COUNT_W'(cut_pending);
  end

  // STORAGE
  // Entries alternate between the banks, and a read takes its bank before a write. A write that
  // meets a read of its bank waits one cycle in the write buffer. The next read is on the other
  // bank, so the buffer always drains on the following cycle, and it never holds the entry
  // that read wants, because a read is at least two entries behind a write of its bank.
  logic write_buffer_valid_q;
  logic write_buffer_bank_q;
  logic [ROW_W-1:0] write_buffer_row_q;
  job_t write_buffer_job_q;
  logic write_meets_read;
  logic read_bank_q;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_write;
  job_t [NUM_BANKS-1:0] bank_rdata;

  assign write_meets_read = ram_write && ram_read && (write_ptr_q[0] == read_ptr_q[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer_valid_q <= 1'b0;
    end else if (clear) begin
      write_buffer_valid_q <= 1'b0;
    end else begin
      write_buffer_valid_q <= write_meets_read;
    end
  end

  always_ff @(posedge clk) begin
    if (write_meets_read) begin
      write_buffer_bank_q <= write_ptr_q[0];
      write_buffer_row_q  <= write_ptr_q[PTR_W-1:1];
      write_buffer_job_q  <= in_job;
    end
    if (ram_read) begin
      read_bank_q <= read_ptr_q[0];
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_drain;
    logic [ROW_W-1:0] bank_row;
    job_t bank_wdata;

    assign bank_read[bank] = ram_read && (read_ptr_q[0] == bank[0]);
    assign bank_drain = write_buffer_valid_q && (write_buffer_bank_q == bank[0]);
    assign bank_write[bank] = bank_drain ||
        (ram_write && !write_meets_read && (write_ptr_q[0] == bank[0]));

    always_comb begin
      if (bank_read[bank]) begin
        bank_row = read_ptr_q[PTR_W-1:1];
      end else if (bank_drain) begin
        bank_row = write_buffer_row_q;
      end else begin
        bank_row = write_ptr_q[PTR_W-1:1];
      end
    end

    assign bank_wdata = bank_drain ? write_buffer_job_q : in_job;

    asd_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(job_t)),
        .MACRO(BANK_MACRO)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_read[bank] || bank_write[bank]),
        .we   (bank_write[bank]),
        .addr (bank_row),
        .wdata(bank_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  assign ram_rdata = bank_rdata[read_bank_q];

endmodule
