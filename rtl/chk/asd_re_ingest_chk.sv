// Bound checker for asd_re_ingest: entry occupancy from its own model, read data and reset.
module asd_re_ingest_chk
  import asd_pkg::*;
#(
    localparam int ENTRY_W = $clog2(RE_BUF_DEPTH),
    localparam int SCRUB_BOUND = 1025,
    localparam int USE_SPACING = 257
) (
    input logic clk,
    input logic rst_n,
    input logic delayed_rst_n,

    input logic                          s_axis_re_tready,
    input logic                          accept,
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    input logic                          tim_abort,
    input logic                          rot_ing_rd_valid,
    input sym_tag_t                      rot_ing_rd_tag,
    input re_index_t                     rot_ing_rd_k,
    input logic                          read_hit,
    input logic                          ing_rot_rd_hit,
    input iq_t        [   MAX_PORTS-1:0] ing_rot_rd_sample,
    input logic                          hold_write,
    input logic       [     ENTRY_W-1:0] hold_entry,
    input logic                          write_fire,
    input sym_tag_t                      write_tag,
    input re_index_t                     write_k,
    input iq_t        [   MAX_PORTS-1:0] write_sample,
    input logic       [RE_BUF_DEPTH-1:0] entry_valid_q
);

  typedef iq_t [MAX_PORTS-1:0] sample_t;

  // USES OF EACH TAG
  // A use count that does not wrap tells a record of an earlier use of the tag from a current
  // one, whatever the unit's own era does.
  longint cycle_q;
  longint use_q[NUM_SYM_TAGS];
  longint use_now[NUM_SYM_TAGS];  // counts a use from its first valid cycle
  longint use_start_q[NUM_SYM_TAGS];
  logic [NUM_SYM_TAGS-1:0] table_valid_q;
  logic [NUM_SYM_TAGS-1:0] use_begins;
  logic uses_too_close;

  always_comb begin
    uses_too_close = 1'b0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      use_begins[tag] = tim_sym_table[tag].valid && !table_valid_q[tag];
      use_now[tag] = use_q[tag] + (use_begins[tag] ? 1 : 0);
      if (use_begins[tag] && use_q[tag] > 0 && cycle_q - use_start_q[tag] < longint'(USE_SPACING)) begin
        uses_too_close = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      table_valid_q <= '0;
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        use_q[tag] <= 0;
        use_start_q[tag] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        table_valid_q[tag] <= tim_sym_table[tag].valid;
        use_q[tag] <= use_now[tag];
        if (use_begins[tag]) begin
          use_start_q[tag] <= cycle_q;
        end
      end
    end
  end

  // OCCUPANT MODEL
  logic model_valid_q[RE_BUF_DEPTH];
  sym_tag_t model_tag_q[RE_BUF_DEPTH];
  re_index_t model_k_q[RE_BUF_DEPTH];
  longint model_use_q[RE_BUF_DEPTH];
  sample_t model_sample_q[RE_BUF_DEPTH];
  logic [RE_BUF_DEPTH-1:0] holds;
  logic abort_pending_q;
  logic [ENTRY_W-1:0] write_entry;
  logic [ENTRY_W-1:0] read_entry;
  logic read_holds;

  assign write_entry = write_k[ENTRY_W-1:0];
  assign read_entry  = rot_ing_rd_k[ENTRY_W-1:0];

  always_comb begin
    for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
      holds[entry] = model_valid_q[entry] && tim_sym_table[model_tag_q[entry]].valid &&
          model_use_q[entry] == use_now[model_tag_q[entry]] &&
          {1'b0, model_k_q[entry]} < tim_sym_table[model_tag_q[entry]].live_limit;
    end
  end

  assign read_holds = rot_ing_rd_valid && holds[read_entry] &&
      model_tag_q[read_entry] == rot_ing_rd_tag && model_k_q[read_entry] == rot_ing_rd_k;

  // A hit frees its entry from the cycle after the read and an abort from two cycles after
  // its pulse. A write on the cycle of the clear stays.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= 1'b0;
      for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
        model_valid_q[entry] <= 1'b0;
      end
    end else begin
      abort_pending_q <= tim_abort;
      for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
        if (abort_pending_q) begin
          model_valid_q[entry] <= 1'b0;
        end
      end
      if (read_holds) begin
        model_valid_q[read_entry] <= 1'b0;
      end
      if (write_fire) begin
        model_valid_q[write_entry] <= 1'b1;
        model_tag_q[write_entry] <= write_tag;
        model_k_q[write_entry] <= write_k;
        model_use_q[write_entry] <= use_now[write_tag];
        model_sample_q[write_entry] <= write_sample;
      end
    end
  end

  // EXPECTED ANSWERS
  logic [1:0] expected_valid_q;
  logic [1:0] expected_hit_q;
  sample_t expected_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
      expected_hit_q   <= '0;
    end else begin
      expected_valid_q <= {expected_valid_q[0], rot_ing_rd_valid};
      expected_hit_q <= {expected_hit_q[0], read_holds};
      expected_q[1] <= expected_q[0];
      expected_q[0] <= read_holds ? model_sample_q[read_entry] : '0;
    end
  end

  // STALE VALID BITS
  int stale_age_q[RE_BUF_DEPTH];
  logic scrub_overdue;
  logic lost_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
        stale_age_q[entry] <= 0;
      end
    end else begin
      for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
        stale_age_q[entry] <= (entry_valid_q[entry] && !holds[entry]) ? stale_age_q[entry] + 1 : 0;
      end
    end
  end

  always_comb begin
    scrub_overdue = 1'b0;
    lost_entry = 1'b0;
    for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
      if (stale_age_q[entry] > SCRUB_BOUND) begin
        scrub_overdue = 1'b1;
      end
      if (holds[entry] && !entry_valid_q[entry]) begin
        lost_entry = 1'b1;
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

  // The valid bits, the sequence state, the occupant flag and the read answer leave reset a
  // cycle after rst_n. That is exact only while nothing would change them on the release cycle.
  a_quiet_on_delayed_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !delayed_rst_n |-> !accept && !write_fire && !read_hit);

  // BACK-PRESSURE
  a_ready_exactly_for_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> !s_axis_re_tready == (hold_write && holds[hold_entry]));

  // OCCUPANCY
  a_write_to_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !holds[write_entry]);

  a_held_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !lost_entry);

  a_stale_cleared_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_overdue);

  a_uses_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !uses_too_close);

  // ROTATION READS
  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rot_ing_rd_valid |=> !rot_ing_rd_valid);

  a_no_write_read_same_re :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && rot_ing_rd_valid |-> !(write_tag == rot_ing_rd_tag && write_k == rot_ing_rd_k));

  a_hit_as_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_rot_rd_hit == (expected_valid_q[1] && expected_hit_q[1]));

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_valid_q[1] |-> ing_rot_rd_sample == expected_q[1]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
