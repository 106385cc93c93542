// Bound checker for asd_timing: slot spacing, live limits, tag reuse and the bind handshake.
module asd_timing_chk
  import asd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 delayed_rst_n,
    input logic                                 strobe_accept,
    input logic                                 busy_q,
    input sym_tag_t                             tag_chosen,
    input logic                                 decide,
    input sym_tag_t                             pend_tag_q,
    input logic       [NUM_SYM_TAGS-1:0]        rot_fire,
    input logic       [NUM_SYM_TAGS-1:0]        egr_fire,
    input logic       [NUM_SYM_TAGS-1:0]        cut_busy,
    input sym_entry_t [NUM_SYM_TAGS-1:0]        tim_sym_table,
    input logic                                 tim_rot_slot_valid,
    input re_slot_t                             tim_rot_slot,
    input logic                                 tim_egr_slot_valid,
    input re_slot_t                             tim_egr_slot,
    input logic       [NUM_SYM_TAGS-1:0][K_W:0] tim_ing_expired,
    input logic                                 tim_flush_valid,
    input sym_tag_t                             tim_flush_tag,
    input re_index_t                            tim_flush_k,
    input logic                                 tim_bind_valid,
    input logic                                 fetch_tim_bind_valid
);

  localparam int BIND_ANSWER_MAX = 32;

  // SHADOW STATE
  logic [NUM_SYM_TAGS-1:0] valid_q;
  logic [NUM_SYM_TAGS-1:0][K_W:0] limit_q;
  logic bind_open_q;
  int unsigned bind_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      limit_q <= '0;
      bind_open_q <= 1'b0;
      bind_age_q <= 0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        valid_q[tag] <= tim_sym_table[tag].valid;
        limit_q[tag] <= tim_sym_table[tag].live_limit;
      end
      if (tim_bind_valid) begin
        bind_open_q <= 1'b1;
        bind_age_q  <= 0;
      end else if (fetch_tim_bind_valid) begin
        bind_open_q <= 1'b0;
      end else if (bind_open_q) begin
        bind_age_q <= bind_age_q + 1;
      end
    end
  end

  // A limit may only fall while its entry stays valid, except when the entry is rewritten.
  logic [NUM_SYM_TAGS-1:0] limit_rose;
  logic [NUM_SYM_TAGS-1:0] rewritten_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewritten_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        rewritten_q[tag] <= decide && (pend_tag_q == sym_tag_t'(tag));
      end
    end
  end

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      limit_rose[tag] = valid_q[tag] && tim_sym_table[tag].valid && !rewritten_q[tag]
          && (tim_sym_table[tag].live_limit > limit_q[tag]);
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // RESET RELEASE
  // The check state, the table, the generators and the flush state leave reset a cycle after
  // rst_n. That is exact only while nothing would change them on the release cycle.
  a_quiet_on_delayed_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !delayed_rst_n |-> !busy_q && !decide && rot_fire == '0 && egr_fire == '0);

  // SLOT SPACING
  a_rot_one_generator :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rot_fire));

  a_egr_one_generator :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(egr_fire));

  a_rot_two_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tim_rot_slot_valid |=> !tim_rot_slot_valid);

  a_egr_two_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tim_egr_slot_valid |=> !tim_egr_slot_valid);

  // NO SLOT FOR A FLUSHED RE
  a_rot_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_rot_slot_valid |-> tim_sym_table[tim_rot_slot.tag].valid
        && !tim_sym_table[tim_rot_slot.tag].ignored
        && (K_W + 1)'(tim_rot_slot.k) < tim_sym_table[tim_rot_slot.tag].live_limit);

  a_egr_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> tim_sym_table[tim_egr_slot.tag].valid
        && !tim_sym_table[tim_egr_slot.tag].ignored
        && (K_W + 1)'(tim_egr_slot.k) < tim_sym_table[tim_egr_slot.tag].live_limit);

  a_rot_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_rot_slot_valid |-> tim_rot_slot.seq
        == tim_sym_table[tim_rot_slot.tag].seq_base + re_seq_t'(tim_rot_slot.k));

  a_egr_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> tim_egr_slot.seq
        == tim_sym_table[tim_egr_slot.tag].seq_base + re_seq_t'(tim_egr_slot.k));

  a_rot_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_rot_slot_valid |-> tim_rot_slot.last
        == ((K_W + 1)'(tim_rot_slot.k) + 1'b1 == tim_sym_table[tim_rot_slot.tag].live_limit));

  a_egr_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> tim_egr_slot.last
        == ((K_W + 1)'(tim_egr_slot.k) + 1'b1 == tim_sym_table[tim_egr_slot.tag].live_limit));

  a_limit_never_rises :
  assert property (@(posedge clk) disable iff (!rst_n) limit_rose == '0);

  a_flush_lowers :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_flush_valid |-> tim_sym_table[tim_flush_tag].live_limit <= (K_W + 1)'(tim_flush_k));

  a_ingest_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ing_expired[0] <= tim_sym_table[0].live_limit
        && tim_ing_expired[1] <= tim_sym_table[1].live_limit
        && tim_ing_expired[2] <= tim_sym_table[2].live_limit
        && tim_ing_expired[3] <= tim_sym_table[3].live_limit);

  // TAG OWNERSHIP
  a_tag_free_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    strobe_accept |-> !tim_sym_table[tag_chosen].valid);

  a_tag_free_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !tim_sym_table[pend_tag_q].valid);

  a_cut_done_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> cut_busy == '0);

  // BIND HANDSHAKE
  a_bind_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_tim_bind_valid |-> bind_open_q);

  a_bind_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    bind_open_q |-> bind_age_q < BIND_ANSWER_MAX);

  /* verilator lint_on SYNCASYNCNET */

endmodule
