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
  logic prefetch_push;
  job_t prefetch_push_job;
  logic ram_write;
  logic ram_read;

  assign prefetch_empty = (prefetch_count_q == '0);
  assign all_empty = prefetch_empty && (ram_count_q == '0) && !read_pending_q;

  // An empty queue shows the arriving job as its head, so a job can leave the cycle after it
  // arrives.
  assign out_valid = !prefetch_empty || (all_empty && in_valid);
  assign out_job = prefetch_empty ? in_job : prefetch_job_q[prefetch_head_q];

  assign pass_through = all_empty && in_valid && out_pop;
  assign prefetch_pop = !prefetch_empty && out_pop;

  // Arrivals go to the prefetch buffer only while nothing older waits in the RAM.
  always_comb begin
    prefetch_push = 1'b0;
    prefetch_push_job = in_job;
    ram_write = 1'b0;
    if (read_pending_q) begin
      prefetch_push = 1'b1;
      prefetch_push_job = ram_rdata;
      ram_write = in_valid;
    end else if (in_valid && !pass_through) begin
      if (ram_count_q == '0 && prefetch_count_q != PREFETCH_COUNT_W'(PREFETCH_DEPTH)) begin
        prefetch_push = 1'b1;
      end else begin
        ram_write = 1'b1;
      end
    end
  end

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
      if (prefetch_push) begin
        prefetch_tail_q <= prefetch_tail_q + 1'b1;
      end
      if (prefetch_push != prefetch_pop) begin
        prefetch_count_q <= prefetch_push ? prefetch_count_q + 1'b1 : prefetch_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_push) begin
      prefetch_job_q[prefetch_tail_q] <= prefetch_push_job;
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
