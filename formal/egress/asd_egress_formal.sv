// Proof harness of asd_egress: eight reorder-buffer entries, a four-word FIFO and free stimulus.
module asd_egress_formal
  import asd_pkg::*;
(
    input logic clk,

    input logic       read_in,
    input logic       last_in,
    input logic [1:0] source_in,        // 0 none, 1 LLR word, 2 rotation, 3 dispatcher
    input logic [1:0] read_tag_in,
    input logic [1:0] word_tag_in,      // tag of the LLR word or the dispatcher erasure
    input logic [1:0] rot_tag_in,
    input logic [3:0] tag_valid_in,
    input logic [2:0] write_ahead_in,
    input logic       word_erasure_in,
    input logic [7:0] byte_in,
    input logic       rot_in,
    input logic [2:0] rot_ahead_in,
    input logic       ready_in,
    input logic       abort_in
);

  localparam int ENTRIES = 8;
  localparam int FIFO_DEPTH = 4;
  localparam int KEEP_W = AXI_DATA_W / 8;

  // RESET
  logic [1:0] reset_count_q = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = (reset_count_q == 2'd3);

  // SYMBOL TABLE
  // Any tag can be valid or not on any cycle, so a tag can also come back after one cycle.
  sym_entry_t [NUM_SYM_TAGS-1:0] table_entries;

  always_comb begin
    table_entries = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      table_entries[tag].valid = tag_valid_in[tag];
      table_entries[tag].symbol = 4'd5;
      table_entries[tag].cfg.layers = 3'd1;
      table_entries[tag].cfg.mods = '0;
    end
  end

  // READS, ONE SEQUENCE NUMBER AFTER ANOTHER, AT LEAST TWO CYCLES APART
  re_seq_t read_seq_q = '0;
  logic read_before_q = 1'b0;
  logic slot_valid;
  re_slot_t slot;

  assign slot_valid = rst_n && read_in && !read_before_q;

  always_comb begin
    slot = '0;
    slot.tag = read_tag_in;
    slot.seq = read_seq_q;
    slot.k = re_index_t'(read_seq_q);
    slot.last = last_in;
  end

  // WRITES INSIDE THE WINDOW OF ENTRIES NOT YET READ, ANY NUMBER PER RE
  re_seq_t word_seq;
  re_seq_t rot_seq;
  logic word_valid;
  logic erase_valid;
  logic rot_valid;
  logic word_taken;
  logic erase_taken;
  logic rot_taken;
  logic [ENTRIES-1:0] written_q = '0;  // indexed by seq mod 8, since the last read of the entry

  assign word_seq = read_seq_q + re_seq_t'(write_ahead_in);
  assign rot_seq = read_seq_q + re_seq_t'(rot_ahead_in);
  assign word_valid = rst_n && (source_in == 2'd1);
  assign erase_valid = rst_n && (source_in == 2'd3);
  assign rot_valid = rst_n && rot_in;
  assign word_taken = word_valid && tag_valid_in[word_tag_in];
  assign erase_taken = erase_valid && tag_valid_in[word_tag_in];
  assign rot_taken = rot_valid && tag_valid_in[rot_tag_in];

  llr_word_t word;
  erasure_t  erase_record;
  erasure_t  rot_record;

  always_comb begin
    word = '0;
    word.seq = word_seq;
    word.tag = word_tag_in;
    word.k = re_index_t'(word_seq);
    word.erasure = word_erasure_in;
    word.keep = '1;
    word.data = word_erasure_in ? '0 : {KEEP_W{byte_in}};
    erase_record = '0;
    erase_record.seq = word_seq;
    erase_record.tag = word_tag_in;
    erase_record.k = re_index_t'(word_seq);
    rot_record = '0;
    rot_record.seq = rot_seq;
    rot_record.tag = rot_tag_in;
    rot_record.k = re_index_t'(rot_seq);
  end

  // DESIGN
  logic m_axis_llr_tvalid;
  logic [AXI_DATA_W-1:0] m_axis_llr_tdata;
  logic [KEEP_W-1:0] m_axis_llr_tkeep;
  logic [1+SYMIDX_W+K_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic egr_tim_fatal;
  logic egr_regs_word;
  logic egr_regs_erasure;
  logic egr_regs_drop;
  logic egr_regs_fatal;

  asd_egress #(
      .ROB_ENTRIES(ENTRIES),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tim_sym_table       (table_entries),
      .tim_abort           (abort_in && rst_n),
      .tim_egr_slot_valid  (slot_valid),
      .tim_egr_slot        (slot),
      .llr_egr_word_valid  (word_valid),
      .llr_egr_word        (word),
      .rot_egr_erase_valid (rot_valid),
      .rot_egr_erase       (rot_record),
      .disp_egr_erase_valid(erase_valid),
      .disp_egr_erase      (erase_record),
      .m_axis_llr_tvalid   (m_axis_llr_tvalid),
      .m_axis_llr_tready   (ready_in),
      .m_axis_llr_tdata    (m_axis_llr_tdata),
      .m_axis_llr_tkeep    (m_axis_llr_tkeep),
      .m_axis_llr_tuser    (m_axis_llr_tuser),
      .m_axis_llr_tlast    (m_axis_llr_tlast),
      .egr_tim_fatal       (egr_tim_fatal),
      .egr_regs_word       (egr_regs_word),
      .egr_regs_erasure    (egr_regs_erasure),
      .egr_regs_drop       (egr_regs_drop),
      .egr_regs_fatal      (egr_regs_fatal)
  );

  // EXPECTED ENTRY CONTENTS
  logic [ENTRIES-1:0] data_entry_q = '0;  // written as an LLR word without the erasure flag
  logic [ENTRIES-1:0][1:0] writer_q;  // source of the last write, coded as source_in
  logic [ENTRIES-1:0][7:0] byte_q;
  logic [ENTRIES-1:0] rewritten_q = '0;  // written again by another source before the read
  logic [ENTRIES-1:0][1:0] tag_q;  // tag of the last write
  logic [ENTRIES-1:0] ever_written_q = '0;
  logic [ENTRIES-1:0] lapsed_q;  // the writer's tag was not valid on some cycle since the write
  logic clash;
  logic hit;
  logic own;
  logic other_tag;
  logic [2:0] read_index;
  logic [2:0] word_index;
  logic [2:0] rot_index;

  assign read_index = read_seq_q[2:0];
  assign word_index = word_seq[2:0];
  assign rot_index  = rot_seq[2:0];

  // The last writer rewriting the entry on the read cycle makes the read a miss
  always_comb begin
    case (writer_q[read_index])
      2'd1: clash = word_taken && word_index == read_index;
      2'd2: clash = rot_taken && rot_index == read_index;
      default: clash = erase_taken && word_index == read_index;
    endcase
  end

  assign hit = written_q[read_index] && tag_q[read_index] == read_tag_in && !clash;
  assign own = ever_written_q[read_index] && !lapsed_q[read_index] &&
      tag_q[read_index] == read_tag_in;
  assign other_tag = ever_written_q[read_index] && tag_q[read_index] != read_tag_in;

  always_ff @(posedge clk) begin
    read_before_q <= slot_valid;
    if (slot_valid) read_seq_q <= read_seq_q + 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!tag_valid_in[tag_q[entry]]) begin
        written_q[entry] <= 1'b0;
        lapsed_q[entry]  <= 1'b1;
      end
    end
    if (word_taken || erase_taken) begin
      written_q[word_index] <= 1'b1;
      ever_written_q[word_index] <= 1'b1;
      lapsed_q[word_index] <= 1'b0;
      tag_q[word_index] <= word_tag_in;
      data_entry_q[word_index] <= word_valid && !word_erasure_in;
      writer_q[word_index] <= source_in;
      byte_q[word_index] <= byte_in;
      rewritten_q[word_index] <= written_q[word_index] && writer_q[word_index] != source_in;
    end
    if (rot_taken) begin
      written_q[rot_index] <= 1'b1;
      ever_written_q[rot_index] <= 1'b1;
      lapsed_q[rot_index] <= 1'b0;
      tag_q[rot_index] <= rot_tag_in;
      data_entry_q[rot_index] <= 1'b0;
      writer_q[rot_index] <= 2'd2;
      rewritten_q[rot_index] <= written_q[rot_index] && writer_q[rot_index] != 2'd2;
    end
    if (slot_valid) written_q[read_index] <= 1'b0;
    if (abort_in && rst_n) written_q <= '0;
  end

  // READ OUTCOME AND ITS WORD ON O_k
  localparam int LEAD = EGRESS_LEAD;
  logic [LEAD-1:0] read_pipe_q = '0;
  logic [LEAD-1:0][K_W-1:0] k_pipe_q;
  logic [LEAD-1:0] hit_pipe_q;
  logic own_q;
  logic [LEAD-1:0] data_pipe_q;
  logic [LEAD-1:0][7:0] byte_pipe_q;

  always_ff @(posedge clk) begin
    read_pipe_q <= {read_pipe_q[LEAD-2:0], slot_valid};
    k_pipe_q <= {k_pipe_q[LEAD-2:0], slot.k};
    hit_pipe_q <= {hit_pipe_q[LEAD-2:0], hit};
    own_q <= own;
    data_pipe_q <= {data_pipe_q[LEAD-2:0], hit && data_entry_q[read_index]};
    byte_pipe_q <= {byte_pipe_q[LEAD-2:0], byte_q[read_index]};
  end

  // FIFO MODEL
  logic offer;
  logic [2:0] held_q = '0;
  logic [FIFO_DEPTH-1:0][K_W-1:0] model_k_q;
  logic [FIFO_DEPTH-1:0] model_data_q;
  logic [FIFO_DEPTH-1:0][7:0] model_byte_q;
  logic take;
  logic accept;
  logic expect_now_q = 1'b0;
  logic [K_W-1:0] expect_k_q;

  assign offer  = read_pipe_q[LEAD-2];
  assign take   = m_axis_llr_tvalid && ready_in;
  assign accept = offer && (held_q != 3'(FIFO_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      expect_now_q <= 1'b0;
    end else begin
      held_q <= held_q + 3'(accept) - 3'(take);
      expect_now_q <= offer && (held_q == '0);
      expect_k_q <= k_pipe_q[LEAD-2];
      for (int slot_index = 0; slot_index < FIFO_DEPTH; slot_index++) begin
        if (take) begin
          if (slot_index + 1 < FIFO_DEPTH) begin
            model_k_q[slot_index] <= model_k_q[slot_index+1];
            model_data_q[slot_index] <= model_data_q[slot_index+1];
            model_byte_q[slot_index] <= model_byte_q[slot_index+1];
          end
        end
        if (accept && 32'(slot_index) == 32'(held_q) - 32'(take)) begin
          model_k_q[slot_index] <= k_pipe_q[LEAD-2];
          model_data_q[slot_index] <= data_pipe_q[LEAD-2];
          model_byte_q[slot_index] <= byte_pipe_q[LEAD-2];
        end
      end
    end
  end

  // ASSUMPTIONS
  always_comb begin
    if (rst_n) begin
      assume (!(rot_valid && (word_valid || erase_valid)) || rot_index != word_index);
      assume (!slot_valid || tag_valid_in[read_tag_in]);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n && reset_count_q == 2'd3) begin
      // A miss is reported exactly when the entry was not written since its last read, or its
      // last writer writes it again on the read cycle
      p_miss_iff_not_written : assert (egr_tim_fatal == (read_pipe_q[0] && !hit_pipe_q[0]));
      // A read hits only on a record of its own tag written since that tag was last not valid
      p_no_hit_on_stale : assert (!(read_pipe_q[0] && !egr_tim_fatal) || own_q);
      // Drops only at a full FIFO, so no accepted word is lost
      p_drop_only_when_full : assert (egr_regs_drop == (offer && held_q == 3'(FIFO_DEPTH)));
      // No word without an accepted read, and words leave once, in order
      p_word_was_read : assert (!m_axis_llr_tvalid || held_q != '0);
      p_word_in_read_order :
      assert (!m_axis_llr_tvalid || m_axis_llr_tuser[K_W-1:0] == model_k_q[0]);
      p_erasure_flag_kept :
      assert (!m_axis_llr_tvalid || m_axis_llr_tuser[SYMIDX_W+K_W] == !model_data_q[0]);
      p_word_data_kept :
      assert (!m_axis_llr_tvalid || !model_data_q[0] ||
              m_axis_llr_tdata == {KEEP_W{model_byte_q[0]}});
      // With an empty FIFO the word is valid on exactly O_k
      p_word_on_its_slot :
      assert (!expect_now_q || (m_axis_llr_tvalid && m_axis_llr_tuser[K_W-1:0] == expect_k_q));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (take && model_data_q[0]);
      cover (egr_regs_drop);
      cover (egr_tim_fatal);
      cover (slot_valid && clash);
      cover (slot_valid && hit && rewritten_q[read_index]);
      cover (slot_valid && other_tag && written_q[read_index]);
      cover (slot_valid && ever_written_q[read_index] && lapsed_q[read_index] &&
             tag_q[read_index] == read_tag_in);
    end
  end

endmodule
