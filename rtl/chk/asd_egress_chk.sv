// Bound checker for asd_egress: bank ports, slot spacing and the output stream.
module asd_egress_chk
  import asd_pkg::*;
#(
    parameter int ROB_ENTRIES = ROB_DEPTH,
    parameter int FIFO_DEPTH  = EGRESS_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,
    // Only the valid bits of the table are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tim_abort,
    input logic tim_egr_slot_valid,
    // Only the sequence numbers of the slot and the writes are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input re_slot_t tim_egr_slot,
    input logic llr_egr_word_valid,
    input llr_word_t llr_egr_word,
    input logic rot_egr_erase_valid,
    input erasure_t rot_egr_erase,
    input logic disp_egr_erase_valid,
    input erasure_t disp_egr_erase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] bank_read,
    input logic [1:0] bank_write,
    input logic push_valid,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic [AXI_DATA_W-1:0] m_axis_llr_tdata,
    input logic [AXI_DATA_W/8-1:0] m_axis_llr_tkeep,
    input logic [1+SYMIDX_W+K_W-1:0] m_axis_llr_tuser,
    input logic m_axis_llr_tlast,
    input logic egr_tim_fatal,
    input logic egr_regs_drop
);

  localparam int ROB_INDEX_W = $clog2(ROB_ENTRIES);

  logic [ROB_INDEX_W-1:0] word_index;
  logic [ROB_INDEX_W-1:0] rot_index;
  logic [ROB_INDEX_W-1:0] disp_index;

  // Writes of a tag that is not valid are dropped
  logic [NUM_SYM_TAGS-1:0] tag_valid;
  logic word_take;
  logic rot_take;
  logic disp_take;

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) tag_valid[tag] = tim_sym_table[tag].valid;
  end

  assign word_take  = llr_egr_word_valid && tag_valid[llr_egr_word.tag];
  assign rot_take   = rot_egr_erase_valid && tag_valid[rot_egr_erase.tag];
  assign disp_take  = disp_egr_erase_valid && tag_valid[disp_egr_erase.tag];

  assign word_index = llr_egr_word.seq[ROB_INDEX_W-1:0];
  assign rot_index  = rot_egr_erase.seq[ROB_INDEX_W-1:0];
  assign disp_index = disp_egr_erase.seq[ROB_INDEX_W-1:0];

  // LAST WRITE OF EACH ENTRY SINCE ITS LAST READ
  typedef enum logic [1:0] {
    WRITER_WORD,
    WRITER_ROT,
    WRITER_DISP
  } writer_e;

  logic [ROB_ENTRIES-1:0] written_q;
  logic [ROB_ENTRIES-1:0] data_written_q;
  writer_e writer_q[ROB_ENTRIES];
  re_seq_t written_seq_q[ROB_ENTRIES];
  sym_tag_t written_tag_q[ROB_ENTRIES];
  logic [ROB_ENTRIES-1:0] ever_written_q;
  logic [ROB_ENTRIES-1:0] tag_lapsed_q;  // writer's tag not valid on some cycle since the write
  logic [AXI_DATA_W-1:0] written_data_q[ROB_ENTRIES];
  logic [ROB_INDEX_W-1:0] read_index;
  logic slot_clash;
  logic slot_hit;
  logic slot_data;
  logic slot_own;

  assign read_index = tim_egr_slot.seq[ROB_INDEX_W-1:0];

  // The last writer overwriting its own record on the read cycle makes the read a miss
  always_comb begin
    case (writer_q[read_index])
      WRITER_WORD: slot_clash = word_take && word_index == read_index;
      WRITER_ROT: slot_clash = rot_take && rot_index == read_index;
      default: slot_clash = disp_take && disp_index == read_index;
    endcase
  end

  assign slot_hit = written_q[read_index] && written_seq_q[read_index] == tim_egr_slot.seq &&
      written_tag_q[read_index] == tim_egr_slot.tag && !slot_clash;
  assign slot_own = ever_written_q[read_index] && !tag_lapsed_q[read_index] &&
      written_tag_q[read_index] == tim_egr_slot.tag;
  assign slot_data = slot_hit && data_written_q[read_index];

  // An LLR word takes precedence over an erasure of the same entry on one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      ever_written_q <= '0;
    end else begin
      for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
        if (!tag_valid[written_tag_q[entry]]) begin
          written_q[entry] <= 1'b0;
          tag_lapsed_q[entry] <= 1'b1;
        end
      end
      if (rot_take) begin
        written_q[rot_index] <= 1'b1;
        ever_written_q[rot_index] <= 1'b1;
        tag_lapsed_q[rot_index] <= 1'b0;
        data_written_q[rot_index] <= 1'b0;
        writer_q[rot_index] <= WRITER_ROT;
        written_seq_q[rot_index] <= rot_egr_erase.seq;
        written_tag_q[rot_index] <= rot_egr_erase.tag;
      end
      if (disp_take) begin
        written_q[disp_index] <= 1'b1;
        ever_written_q[disp_index] <= 1'b1;
        tag_lapsed_q[disp_index] <= 1'b0;
        data_written_q[disp_index] <= 1'b0;
        writer_q[disp_index] <= WRITER_DISP;
        written_seq_q[disp_index] <= disp_egr_erase.seq;
        written_tag_q[disp_index] <= disp_egr_erase.tag;
      end
      if (word_take) begin
        written_q[word_index] <= 1'b1;
        ever_written_q[word_index] <= 1'b1;
        tag_lapsed_q[word_index] <= 1'b0;
        data_written_q[word_index] <= !llr_egr_word.erasure;
        writer_q[word_index] <= WRITER_WORD;
        written_seq_q[word_index] <= llr_egr_word.seq;
        written_tag_q[word_index] <= llr_egr_word.tag;
        written_data_q[word_index] <= llr_egr_word.data;
      end
      if (tim_egr_slot_valid) begin
        written_q[read_index] <= 1'b0;
      end
      if (tim_abort) begin
        written_q <= '0;
      end
    end
  end

  // READS ON THEIR WAY TO THE FIFO
  localparam int OFFER_STAGE = EGRESS_LEAD - 2;

  logic [OFFER_STAGE:0] read_pipe_q;
  logic hit_q;
  logic own_q;
  logic [OFFER_STAGE:0] data_pipe_q;
  re_index_t read_k_pipe_q[OFFER_STAGE+1];
  logic [AXI_DATA_W-1:0] read_data_pipe_q[OFFER_STAGE+1];
  logic offer;
  logic offer_erasure;
  re_index_t offer_k;
  logic [AXI_DATA_W-1:0] offer_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[OFFER_STAGE-1:0], tim_egr_slot_valid};
    end
  end

  always_ff @(posedge clk) begin
    hit_q <= slot_hit;
    own_q <= slot_own;
    data_pipe_q <= {data_pipe_q[OFFER_STAGE-1:0], slot_data};
    read_k_pipe_q[0] <= tim_egr_slot.k;
    read_data_pipe_q[0] <= written_data_q[read_index];
    for (int stage = 1; stage <= OFFER_STAGE; stage++) begin
      read_k_pipe_q[stage] <= read_k_pipe_q[stage-1];
      read_data_pipe_q[stage] <= read_data_pipe_q[stage-1];
    end
  end

  assign offer = read_pipe_q[OFFER_STAGE];
  assign offer_erasure = !data_pipe_q[OFFER_STAGE];
  assign offer_k = read_k_pipe_q[OFFER_STAGE];
  assign offer_data = offer_erasure ? '0 : read_data_pipe_q[OFFER_STAGE];

  // FIFO CONTENTS
  re_index_t fifo_k[$];
  logic fifo_erasure[$];
  logic [AXI_DATA_W-1:0] fifo_data[$];
  logic fifo_full;
  logic front_valid;
  re_index_t front_k;
  logic front_erasure;
  logic [AXI_DATA_W-1:0] front_data;
  logic take;
  logic expect_word_q;
  re_index_t expect_k_q;

  always_comb begin
    fifo_full = fifo_k.size() >= FIFO_DEPTH;
    front_valid = fifo_k.size() != 0;
    front_k = front_valid ? fifo_k[0] : '0;
    front_erasure = front_valid ? fifo_erasure[0] : 1'b0;
    front_data = front_valid ? fifo_data[0] : '0;
  end
  assign take = m_axis_llr_tvalid && m_axis_llr_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_k.delete();
      fifo_erasure.delete();
      fifo_data.delete();
      expect_word_q <= 1'b0;
    end else begin
      if (take && front_valid) begin
        fifo_k.pop_front();
        fifo_erasure.pop_front();
        fifo_data.pop_front();
      end
      if (offer && !fifo_full) begin
        fifo_k.push_back(offer_k);
        fifo_erasure.push_back(offer_erasure);
        fifo_data.push_back(offer_data);
      end
      expect_word_q <= offer && !front_valid;
      expect_k_q <= offer_k;
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // SLOTS AND READS
  a_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tim_egr_slot_valid |=> !tim_egr_slot_valid);

  a_read_takes_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> bank_read[tim_egr_slot.seq[0]]);

  a_read_reaches_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_egr_slot_valid |-> ##(EGRESS_LEAD - 1) push_valid);

  a_fatal_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) egr_tim_fatal |-> $past(tim_egr_slot_valid));

  // WRITES
  a_word_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take |-> bank_write[llr_egr_word.seq[0]]);

  a_dropped_word_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) !word_take |-> bank_write == '0);

  a_word_rot_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid && rot_egr_erase_valid |-> word_index != rot_index);

  a_word_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid && disp_egr_erase_valid |-> word_index != disp_index);

  a_rot_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_egr_erase_valid && disp_egr_erase_valid |-> rot_index != disp_index);

  // OUTPUT STREAM
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid &&
        $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));

  a_erasure_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && m_axis_llr_tuser[SYMIDX_W+K_W] |-> m_axis_llr_tdata == '0);

  // NOTHING LOST OR DUPLICATED
  a_miss_iff_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) egr_tim_fatal == (read_pipe_q[0] && !hit_q));

  a_no_hit_on_stale :
  assert property (@(posedge clk) disable iff (!rst_n) read_pipe_q[0] && !egr_tim_fatal |-> own_q);

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) egr_regs_drop == (offer && fifo_full));

  a_word_was_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> front_valid);

  a_word_in_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> m_axis_llr_tuser[K_W-1:0] == front_k &&
        m_axis_llr_tuser[SYMIDX_W+K_W] == front_erasure);

  a_word_data_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> m_axis_llr_tdata == front_data);

  a_word_on_its_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    expect_word_q |-> m_axis_llr_tvalid && m_axis_llr_tuser[K_W-1:0] == expect_k_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
