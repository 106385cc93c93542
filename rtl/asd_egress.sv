// Timed egress: reorder buffer read on each output slot, delay to O_k and elastic FIFO.
module asd_egress
  import asd_pkg::*;
#(
    parameter int ROB_ENTRIES = ROB_DEPTH,  // reduced only for proofs
    parameter int FIFO_DEPTH = EGRESS_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Only the valid bits, the symbol index and the layout of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          tim_abort,
    input logic                          tim_egr_slot_valid,
    input re_slot_t                      tim_egr_slot,

    // An LLR word's own last flag is not used, because the slot carries it.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      llr_egr_word_valid,
    input llr_word_t llr_egr_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // Erasure reasons are counted at their sources.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     rot_egr_erase_valid,
    input erasure_t rot_egr_erase,
    input logic     disp_egr_erase_valid,
    input erasure_t disp_egr_erase,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      m_axis_llr_tvalid,
    input  logic                      m_axis_llr_tready,
    output logic [    AXI_DATA_W-1:0] m_axis_llr_tdata,
    output logic [  AXI_DATA_W/8-1:0] m_axis_llr_tkeep,
    output logic [1+SYMIDX_W+K_W-1:0] m_axis_llr_tuser,
    output logic                      m_axis_llr_tlast,

    output logic egr_tim_fatal,
    output logic egr_regs_word,
    output logic egr_regs_erasure,
    output logic egr_regs_drop,
    output logic egr_regs_fatal
);

  localparam int KEEP_W = AXI_DATA_W / 8;
  localparam int ROB_INDEX_W = $clog2(ROB_ENTRIES);
  localparam int BANK_DEPTH = ROB_ENTRIES / 2;
  localparam int BANK_ADDR_W = ROB_INDEX_W - 1;
  localparam int NUM_BANKS = 2;
  localparam int DELAY_STAGES = EGRESS_LEAD - 2;  // read and select take the first two
  localparam int LOW_W = (ROB_INDEX_W + 1) / 2;
  localparam int HIGH_W = ROB_INDEX_W - LOW_W;
  localparam int LOW_LINES = 2 ** LOW_W;
  localparam int HIGH_LINES = 2 ** HIGH_W;

  // Source of an entry's last write
  typedef enum logic [1:0] {
    SOURCE_EMPTY = 2'd0,
    SOURCE_WORD  = 2'd1,
    SOURCE_ROT   = 2'd2,
    SOURCE_DISP  = 2'd3
  } source_e;

  typedef struct packed {
    re_seq_t seq;
    logic erasure;
    logic [KEEP_W-1:0] keep;
    logic [AXI_DATA_W-1:0] data;
  } word_record_t;

  typedef struct packed {
    logic erasure;
    logic [SYMIDX_W-1:0] symbol;
    re_index_t k;
    logic last;
    logic [KEEP_W-1:0] keep;
    logic [AXI_DATA_W-1:0] data;
  } out_word_t;

  // Bytes used by a symbol's layout, one per label bit
  function automatic logic [KEEP_W-1:0] layout_keep(input logic [2:0] layers, input mod_vec_t mods);
    logic [5:0] used;
    logic [KEEP_W-1:0] keep;
    used = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (3'(layer) < layers) begin
        used = used + 6'(2 * bits_per_axis(mods[layer]));
      end
    end
    for (int n = 0; n < KEEP_W; n++) begin
      keep[n] = (6'(n) < used);
    end
    return keep;
  endfunction

  // One-hot entry select from two predecoded halves of the index
  function automatic logic [ROB_ENTRIES-1:0] entry_select(input logic [ROB_INDEX_W-1:0] index);
    logic [  LOW_LINES-1:0] low_line;
    logic [ HIGH_LINES-1:0] high_line;
    logic [ROB_ENTRIES-1:0] select;
    for (int line = 0; line < LOW_LINES; line++) begin
      low_line[line] = (index[LOW_W-1:0] == LOW_W'(line));
    end
    for (int line = 0; line < HIGH_LINES; line++) begin
      high_line[line] = (index[ROB_INDEX_W-1:LOW_W] == HIGH_W'(line));
    end
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      select[entry] = low_line[entry%LOW_LINES] && high_line[entry/LOW_LINES];
    end
    return select;
  endfunction

  // WRITE REQUESTS
  // A write of a tag whose table entry is not valid is dropped before the RAMs and the state.
  logic [NUM_SYM_TAGS-1:0] tag_valid;
  logic word_take;
  logic rot_take;
  logic disp_take;
  logic [ROB_INDEX_W-1:0] word_index;
  logic [ROB_INDEX_W-1:0] rot_index;
  logic [ROB_INDEX_W-1:0] disp_index;
  logic [ROB_INDEX_W-1:0] read_index;
  logic [ROB_ENTRIES-1:0] word_select;
  logic [ROB_ENTRIES-1:0] rot_select;
  logic [ROB_ENTRIES-1:0] disp_select;
  logic [ROB_ENTRIES-1:0] read_select;

  for (genvar tag = 0; tag < NUM_SYM_TAGS; tag++) begin : g_tag_valid
    assign tag_valid[tag] = tim_sym_table[tag].valid;
  end

  assign word_take = llr_egr_word_valid && tag_valid[llr_egr_word.tag];
  assign rot_take = rot_egr_erase_valid && tag_valid[rot_egr_erase.tag];
  assign disp_take = disp_egr_erase_valid && tag_valid[disp_egr_erase.tag];

  assign word_index = llr_egr_word.seq[ROB_INDEX_W-1:0];
  assign rot_index = rot_egr_erase.seq[ROB_INDEX_W-1:0];
  assign disp_index = disp_egr_erase.seq[ROB_INDEX_W-1:0];
  assign read_index = tim_egr_slot.seq[ROB_INDEX_W-1:0];

  assign word_select = word_take ? entry_select(word_index) : '0;
  assign rot_select = rot_take ? entry_select(rot_index) : '0;
  assign disp_select = disp_take ? entry_select(disp_index) : '0;
  assign read_select = tim_egr_slot_valid ? entry_select(read_index) : '0;

  // ENTRY STATE
  // A read or an abort empties the entry and wins over a write on the same cycle. An entry whose
  // writer's tag is not valid is emptied too, so a record of a flushed RE is gone by the time
  // its tag comes back with a new symbol.
  source_e  [ROB_ENTRIES-1:0] entry_source_q;
  sym_tag_t [ROB_ENTRIES-1:0] entry_tag_q;  // tag of the last write

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_source_q <= {ROB_ENTRIES{SOURCE_EMPTY}};
    end else if (tim_abort) begin
      entry_source_q <= {ROB_ENTRIES{SOURCE_EMPTY}};
    end else begin
      for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
        if (read_select[entry]) begin
          entry_source_q[entry] <= SOURCE_EMPTY;
        end else if (word_select[entry]) begin
          entry_source_q[entry] <= SOURCE_WORD;
        end else if (disp_select[entry]) begin
          entry_source_q[entry] <= SOURCE_DISP;
        end else if (rot_select[entry]) begin
          entry_source_q[entry] <= SOURCE_ROT;
        end else if (!tag_valid[entry_tag_q[entry]]) begin
          entry_source_q[entry] <= SOURCE_EMPTY;
        end
      end
    end
  end

  // The tag is reset because the retire test reads it while the entry is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_tag_q <= '0;
    end else begin
      for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
        if (word_select[entry]) begin
          entry_tag_q[entry] <= llr_egr_word.tag;
        end else if (disp_select[entry]) begin
          entry_tag_q[entry] <= disp_egr_erase.tag;
        end else if (rot_select[entry]) begin
          entry_tag_q[entry] <= rot_egr_erase.tag;
        end
      end
    end
  end

  // WORD RECORDS
  logic read_bank;
  logic [BANK_ADDR_W-1:0] read_addr;
  word_record_t [NUM_BANKS-1:0] bank_rdata;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_write;
  word_record_t write_record;

  assign write_record = '{
          seq: llr_egr_word.seq,
          erasure: llr_egr_word.erasure,
          keep: llr_egr_word.keep,
          data: llr_egr_word.data
      };
  assign read_bank = tim_egr_slot.seq[0];
  assign read_addr = tim_egr_slot.seq[ROB_INDEX_W-1:1];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = tim_egr_slot_valid && (read_bank == 1'(bank));
    assign bank_write[bank] = word_take && (llr_egr_word.seq[0] == 1'(bank));

    asd_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(word_record_t))
    ) u_ram (
        .clk  (clk),
        .re   (bank_read[bank]),
        .raddr(read_addr),
        .rdata(bank_rdata[bank]),
        .we   (bank_write[bank]),
        .waddr(llr_egr_word.seq[ROB_INDEX_W-1:1]),
        .wdata(write_record)
    );
  end

  // ERASURE RECORDS
  re_seq_t rot_rdata;
  re_seq_t disp_rdata;

  asd_ram_1r1w #(
      .DEPTH(ROB_ENTRIES),
      .WIDTH(SEQ_W)
  ) u_rot_ram (
      .clk  (clk),
      .re   (tim_egr_slot_valid),
      .raddr(read_index),
      .rdata(rot_rdata),
      .we   (rot_take),
      .waddr(rot_index),
      .wdata(rot_egr_erase.seq)
  );

  asd_ram_1r1w #(
      .DEPTH(ROB_ENTRIES),
      .WIDTH(SEQ_W)
  ) u_disp_ram (
      .clk  (clk),
      .re   (tim_egr_slot_valid),
      .raddr(read_index),
      .rdata(disp_rdata),
      .we   (disp_take),
      .waddr(disp_index),
      .wdata(disp_egr_erase.seq)
  );

  // READ
  // A RAM returns nothing defined for an address written on the read cycle, so a read whose
  // current record is being overwritten on that cycle misses.
  source_e read_source;
  logic read_clash;
  logic r1_valid;
  re_index_t r1_k;
  logic r1_last;
  logic r1_bank;
  source_e r1_source;
  logic r1_clash;
  re_seq_t r1_seq;
  logic [KEEP_W-1:0] r1_erase_keep;
  logic [SYMIDX_W-1:0] r1_symbol;

  // An entry written last by another tag counts as empty for this read.
  assign read_source = (entry_tag_q[read_index] == tim_egr_slot.tag) ?
      entry_source_q[read_index] : SOURCE_EMPTY;

  always_comb begin
    case (read_source)
      SOURCE_WORD: read_clash = word_take && (word_index == read_index);
      SOURCE_ROT: read_clash = rot_take && (rot_index == read_index);
      SOURCE_DISP: read_clash = disp_take && (disp_index == read_index);
      default: read_clash = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= tim_egr_slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tim_egr_slot_valid) begin
      r1_k <= tim_egr_slot.k;
      r1_last <= tim_egr_slot.last;
      r1_bank <= read_bank;
      r1_source <= read_source;
      r1_clash <= read_clash;
      r1_seq <= tim_egr_slot.seq;
      r1_erase_keep <= layout_keep(
          tim_sym_table[tim_egr_slot.tag].cfg.layers, tim_sym_table[tim_egr_slot.tag].cfg.mods
      );
      r1_symbol <= tim_sym_table[tim_egr_slot.tag].symbol;
    end
  end

  // HIT
  word_record_t r1_record;
  re_seq_t r1_record_seq;
  logic r1_hit;
  logic r1_data_hit;

  assign r1_record = bank_rdata[r1_bank];

  always_comb begin
    case (r1_source)
      SOURCE_WORD: r1_record_seq = r1_record.seq;
      SOURCE_ROT: r1_record_seq = rot_rdata;
      SOURCE_DISP: r1_record_seq = disp_rdata;
      default: r1_record_seq = '0;
    endcase
  end

  assign r1_hit = (r1_source != SOURCE_EMPTY) && !r1_clash && (r1_record_seq == r1_seq);
  assign r1_data_hit = r1_hit && (r1_source == SOURCE_WORD) && !r1_record.erasure;

  // SELECT
  out_word_t r1_word;

  always_comb begin
    r1_word.symbol = r1_symbol;
    r1_word.k = r1_k;
    r1_word.last = r1_last;
    if (r1_data_hit) begin
      r1_word.erasure = 1'b0;
      r1_word.keep = r1_record.keep;
      r1_word.data = r1_record.data;
    end else begin
      r1_word.erasure = 1'b1;
      r1_word.keep = r1_erase_keep;
      r1_word.data = '0;
    end
  end

  assign egr_tim_fatal  = r1_valid && !r1_hit;
  assign egr_regs_fatal = egr_tim_fatal;

  // DELAY TO THE OUTPUT SLOT
  logic [DELAY_STAGES-1:0] delay_valid_q;
  out_word_t [DELAY_STAGES-1:0] delay_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DELAY_STAGES-2:0], r1_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      delay_word_q[0] <= r1_word;
    end
    for (int stage = 1; stage < DELAY_STAGES; stage++) begin
      if (delay_valid_q[stage-1]) begin
        delay_word_q[stage] <= delay_word_q[stage-1];
      end
    end
  end

  // OUTPUT FIFO
  logic push_valid;
  out_word_t push_word;
  out_word_t out_word;
  logic push_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FIFO_DEPTH + 1)-1:0] fifo_count;  // observed by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_valid = delay_valid_q[DELAY_STAGES-1];
  assign push_word  = delay_word_q[DELAY_STAGES-1];

  asd_egress_fifo #(
      .WIDTH($bits(out_word_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_word),
      .push_drop (push_drop),
      .out_valid (m_axis_llr_tvalid),
      .out_ready (m_axis_llr_tready),
      .out_data  (out_word),
      .count     (fifo_count)
  );

  assign m_axis_llr_tdata = out_word.data;
  assign m_axis_llr_tkeep = out_word.keep;
  assign m_axis_llr_tuser = {out_word.erasure, out_word.symbol, out_word.k};
  assign m_axis_llr_tlast = out_word.last;

  // COUNTER PULSES
  assign egr_regs_word = m_axis_llr_tvalid && m_axis_llr_tready;
  assign egr_regs_erasure = push_valid && !push_drop && push_word.erasure;
  assign egr_regs_drop = push_drop;

endmodule
