// Bound checker for asd_re_ingest: entry ownership, read data and reset behaviour.
module asd_re_ingest_chk
  import asd_pkg::*;
#(
    localparam int ENTRY_W = $clog2(RE_BUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                          s_axis_re_tready,
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    input logic                          rot_ing_rd_valid,
    input sym_tag_t                      rot_ing_rd_tag,
    input re_index_t                     rot_ing_rd_k,
    input logic                          ing_rot_rd_hit,
    input iq_t        [   MAX_PORTS-1:0] ing_rot_rd_sample,
    input logic                          hold_write,
    input logic       [     ENTRY_W-1:0] hold_entry,
    input logic                          write_fire,
    input sym_tag_t                      write_tag,
    input re_index_t                     write_k,
    input iq_t        [   MAX_PORTS-1:0] write_sample,
    input logic       [RE_BUF_DEPTH-1:0] entry_valid_q,
    input sym_tag_t   [RE_BUF_DEPTH-1:0] entry_tag_q,
    input logic       [RE_BUF_DEPTH-1:0] entry_clear
);

  typedef iq_t [MAX_PORTS-1:0] sample_t;

  // WRITTEN SAMPLES
  sample_t written_q[RE_BUF_DEPTH];
  sample_t expected_q[2];
  logic [1:0] expected_valid_q;
  logic stale_tag;
  logic [ENTRY_W-1:0] write_entry;

  assign write_entry = write_k[ENTRY_W-1:0];

  always_ff @(posedge clk) begin
    if (write_fire) begin
      written_q[write_entry] <= write_sample;
    end
  end

  // The expected answer is the sample of the entry at the read, or the one written on that
  // cycle, which cannot be a hit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
    end else begin
      expected_valid_q <= {expected_valid_q[0], rot_ing_rd_valid};
      expected_q[1] <= expected_q[0];
      expected_q[0] <= written_q[rot_ing_rd_k[ENTRY_W-1:0]];
    end
  end

  always_comb begin
    stale_tag = 1'b0;
    for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
      if (entry_valid_q[entry] && !tim_sym_table[entry_tag_q[entry]].valid) begin
        stale_tag = 1'b1;
      end
    end
  end

  // The assertions sample the asynchronous reset, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // RESET
  // A flop whose reset is already low at time zero is reset by the first clock edge in
  // simulation, not by the level, so the check starts one edge into the reset.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n [* 2] |-> !s_axis_re_tready);

  // BACK-PRESSURE
  a_ready_low_only_for_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !s_axis_re_tready |-> hold_write && entry_valid_q[hold_entry]);

  // OWNERSHIP
  a_write_to_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !entry_valid_q[write_entry]);

  a_no_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !entry_clear[write_entry]);

  a_no_stale_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_tag);

  // ROTATION READS
  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rot_ing_rd_valid |=> !rot_ing_rd_valid);

  a_no_write_read_same_re :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && rot_ing_rd_valid |-> !(write_tag == rot_ing_rd_tag && write_k == rot_ing_rd_k));

  a_hit_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rot_rd_hit |-> expected_valid_q[1]);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rot_rd_hit |-> ing_rot_rd_sample == expected_q[1]);

  a_miss_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_valid_q[1] && !ing_rot_rd_hit |-> ing_rot_rd_sample == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
