// Bound checker for asd_dispatch_queue: capacity, prefetch room, order and the cut.
module asd_dispatch_queue_chk
  import asd_pkg::*;
#(
    parameter  int DEPTH   = READY_QUEUE_DEPTH,
    parameter  int MAP_W   = $clog2(READY_QUEUE_DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    // Jobs are followed by their sequence numbers only.
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t in_job,
    input logic out_valid,
    input job_t out_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic out_pop,
    input logic [COUNT_W-1:0] count,
    input logic cut_valid,
    input re_seq_t cut_seq,
    input logic pass_through,
    input logic cut_live,
    input logic [2**MAP_W-1:0] map_q,
    input logic [COUNT_W-1:0] ram_count_q,
    input logic read_pending_q,
    input logic [2:0] prefetch_count_q,
    input logic ram_read,
    input logic read_ptr_bank,
    input logic write_buffer_valid_q,
    input logic write_buffer_bank_q,
    input logic [1:0] bank_read,
    input logic [1:0] bank_write
);

  localparam int SHADOW_DEPTH = DEPTH + 8;

  re_seq_t shadow_q[SHADOW_DEPTH];
  int unsigned shadow_head_q;
  int unsigned shadow_tail_q;
  int unsigned shadow_fill_q;

  localparam int CUT_STAGES = 3;  // a cut on cycle c is applied on c + 3

  re_seq_t last_seq_q;
  logic cut_left_in_range_q;  // a job in range is still queued after a cut
  logic [CUT_STAGES-1:0] stage_valid_q;
  re_seq_t stage_point_q[CUT_STAGES];
  re_seq_t stage_newest_q[CUT_STAGES];
  logic [CUT_STAGES-1:0] stage_held_q;  // the range held a queued job when the cut came

  function automatic bit in_range(re_seq_t seq, re_seq_t point, re_seq_t newest);
    re_seq_t span;
    span = newest - point;
    return !span[SEQ_W-1] && (re_seq_t'(seq - point) <= span);
  endfunction

  // A cut covers the jobs presented before its cycle
  re_seq_t cut_span;
  logic cut_new;
  logic cut_holds_job;

  always_comb begin
    cut_span = last_seq_q - cut_seq;
    cut_new = cut_valid && !clear && !cut_span[SEQ_W-1];
    cut_holds_job = 1'b0;
    if (cut_new) begin
      for (int unsigned index = 0; index < shadow_fill_q; index++) begin
        if (in_range(shadow_q[(shadow_head_q + index) % SHADOW_DEPTH], cut_seq, last_seq_q))
          cut_holds_job = 1'b1;
      end
    end
  end

  // SHADOW QUEUE OF SEQUENCE NUMBERS
  // An arrival or a clear cancels every cut in flight. A cut that is not cancelled takes every
  // job in range off the tail on its third cycle after the cycle's arrival and departure.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= 0;
      shadow_tail_q <= 0;
      shadow_fill_q <= 0;
      last_seq_q <= '0;
      cut_left_in_range_q <= 1'b0;
      stage_valid_q <= '0;
      stage_held_q <= '0;
    end else begin
      automatic int unsigned head = shadow_head_q;
      automatic int unsigned tail = shadow_tail_q;
      automatic int unsigned fill = shadow_fill_q;
      automatic bit cancel = clear || in_valid;
      if (in_valid) last_seq_q <= in_job.seq;
      cut_left_in_range_q <= 1'b0;
      if (clear) begin
        head = 0;
        tail = 0;
        fill = 0;
      end else begin
        if (in_valid) begin
          shadow_q[tail] <= in_job.seq;
          tail = (tail + 1) % SHADOW_DEPTH;
          fill++;
        end
        if (out_valid && out_pop) begin
          head = (head + 1) % SHADOW_DEPTH;
          fill--;
        end
        if (stage_valid_q[CUT_STAGES-1] && !cancel) begin
          automatic re_seq_t point = stage_point_q[CUT_STAGES-1];
          automatic re_seq_t newest = stage_newest_q[CUT_STAGES-1];
          while (fill != 0) begin
            automatic int unsigned last = (tail + SHADOW_DEPTH - 1) % SHADOW_DEPTH;
            if (!in_range(shadow_q[last], point, newest)) break;
            tail = last;
            fill--;
          end
          for (int unsigned index = 0; index < fill; index++) begin
            if (in_range(shadow_q[(head + index) % SHADOW_DEPTH], point, newest))
              cut_left_in_range_q <= 1'b1;
          end
        end
      end
      shadow_head_q <= head;
      shadow_tail_q <= tail;
      shadow_fill_q <= fill;

      stage_valid_q <= cancel ? '0 : {stage_valid_q[CUT_STAGES-2:0], cut_new};
      stage_held_q <= cancel ? '0 : {stage_held_q[CUT_STAGES-2:0], cut_holds_job};
      stage_point_q[0] <= cut_seq;
      stage_newest_q[0] <= last_seq_q;
      for (int stage = 1; stage < CUT_STAGES; stage++) begin
        stage_point_q[stage]  <= stage_point_q[stage-1];
        stage_newest_q[stage] <= stage_newest_q[stage-1];
      end
    end
  end

  // Jobs in the queue never share a map index
  logic [COUNT_W-1:0] map_fill;
  logic map_exact_q;  // the queue has held no more jobs than map entries since it was empty

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_exact_q <= 1'b1;
    end else if (clear || count == '0) begin
      map_exact_q <= 1'b1;
    end else if (shadow_fill_q + 32'(in_valid) - 32'(out_valid && out_pop) > 2 ** MAP_W) begin
      map_exact_q <= 1'b0;
    end
  end

  always_comb begin
    map_fill = '0;
    for (int index = 0; index < 2 ** MAP_W; index++) map_fill += COUNT_W'(map_q[index]);
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  a_ram_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count_q) <= DEPTH);

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count_q <= 3'd4);

  a_ram_behind_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_count_q != '0 |-> prefetch_count_q != '0 || read_pending_q);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == shadow_fill_q);

  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && shadow_fill_q != 0 |-> out_job.seq == shadow_q[shadow_head_q]);

  // A bank enable is never a read and a write at once, so a write never takes the row or the
  // cycle of a read. The write buffer drains while the following read is on the other bank.
  a_drain_misses_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_buffer_valid_q && ram_read |-> read_ptr_bank != write_buffer_bank_q);

  a_bank_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == '0);

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid);

  // CUT
  a_cut_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    cut_live == (stage_valid_q[CUT_STAGES-1] && !clear && !in_valid));

  a_cut_takes_newest :
  assert property (@(posedge clk) disable iff (!rst_n) !cut_left_in_range_q);

  // Beyond the map size, which the queue bound keeps the queue below, indices repeat.
  a_map_index_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !pass_through && !clear && 32'(count) < 2 ** MAP_W |->
        !map_q[in_job.seq[MAP_W-1:0]] ||
        (out_pop && out_job.seq[MAP_W-1:0] == in_job.seq[MAP_W-1:0]));

  // The map drops the jobs of a cut when they are counted, two cycles before they leave.
  a_map_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_exact_q && stage_valid_q[CUT_STAGES-1:1] == '0 |-> map_fill == count);

  a_no_arrival_under_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> !cut_holds_job && stage_held_q == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
