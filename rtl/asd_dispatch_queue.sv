// Ready queue of the dispatcher: a two-port RAM behind a four-entry prefetch buffer.
module asd_dispatch_queue
  import asd_pkg::*;
#(
    parameter  int DEPTH   = READY_QUEUE_DEPTH,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic in_valid,
    input job_t in_job,

    output logic out_valid,
    output job_t out_job,
    input  logic out_pop,

    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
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
    end else if (clear) begin
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
    end else begin
      if (prefetch_pop) begin
        prefetch_head_q <= prefetch_head_q + 1'b1;
      end
      prefetch_tail_q <= prefetch_tail_q + PREFETCH_PTR_W'(pending_push) +
          PREFETCH_PTR_W'(arrival_push);
      prefetch_count_q <= room_count + PREFETCH_COUNT_W'(arrival_push);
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
    end else if (clear) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      read_pending_q <= ram_read;
    end
  end

  assign count = ram_count_q + COUNT_W'(prefetch_count_q) + COUNT_W'(read_pending_q);

  // STORAGE
  asd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(job_t))
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(read_ptr_q),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(write_ptr_q),
      .wdata(in_job)
  );

endmodule
