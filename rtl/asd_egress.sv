// Timed egress: reorder buffer read on each output slot, delay to O_k and elastic FIFO.
module asd_egress
  import asd_pkg::*;
#(
    parameter int ROB_ENTRIES = ROB_DEPTH,  // reduced only for proofs
    parameter int FIFO_DEPTH = EGRESS_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Only the symbol index and the layout of the configuration are read.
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
  localparam int LAP_W = SEQ_W - ROB_INDEX_W;
  localparam int NUM_BANKS = 2;
  localparam int DELAY_STAGES = EGRESS_LEAD - 2;  // read and select take the first two

  typedef struct packed {
    logic [KEEP_W-1:0] keep;
    logic [AXI_DATA_W-1:0] data;
  } payload_t;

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

  // WRITE REQUESTS
  logic word_write;
  logic word_data_write;
  logic [ROB_INDEX_W-1:0] word_index;
  logic [ROB_INDEX_W-1:0] rot_index;
  logic [ROB_INDEX_W-1:0] disp_index;

  assign word_write = llr_egr_word_valid;
  assign word_data_write = llr_egr_word_valid && !llr_egr_word.erasure;
  assign word_index = llr_egr_word.seq[ROB_INDEX_W-1:0];
  assign rot_index = rot_egr_erase.seq[ROB_INDEX_W-1:0];
  assign disp_index = disp_egr_erase.seq[ROB_INDEX_W-1:0];

  // ENTRY STATE
  logic [ROB_ENTRIES-1:0] entry_valid_q;
  logic [ROB_ENTRIES-1:0] entry_erasure_q;
  logic [ROB_ENTRIES-1:0][LAP_W-1:0] entry_lap_q;
  logic [ROB_INDEX_W-1:0] read_index;

  assign read_index = tim_egr_slot.seq[ROB_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (tim_abort) begin
      entry_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
        if ((word_write && word_index == ROB_INDEX_W'(entry)) ||
            (rot_egr_erase_valid && rot_index == ROB_INDEX_W'(entry)) ||
            (disp_egr_erase_valid && disp_index == ROB_INDEX_W'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
        end
      end
      if (tim_egr_slot_valid) begin
        entry_valid_q[read_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ROB_ENTRIES; entry++) begin
      if (word_write && word_index == ROB_INDEX_W'(entry)) begin
        entry_erasure_q[entry] <= llr_egr_word.erasure;
        entry_lap_q[entry] <= llr_egr_word.seq[SEQ_W-1:ROB_INDEX_W];
      end else if (disp_egr_erase_valid && disp_index == ROB_INDEX_W'(entry)) begin
        entry_erasure_q[entry] <= 1'b1;
        entry_lap_q[entry] <= disp_egr_erase.seq[SEQ_W-1:ROB_INDEX_W];
      end else if (rot_egr_erase_valid && rot_index == ROB_INDEX_W'(entry)) begin
        entry_erasure_q[entry] <= 1'b1;
        entry_lap_q[entry] <= rot_egr_erase.seq[SEQ_W-1:ROB_INDEX_W];
      end
    end
  end

  // BANKS
  logic read_bank;
  logic [BANK_ADDR_W-1:0] read_addr;
  payload_t [NUM_BANKS-1:0] bank_rdata;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_write;
  payload_t write_payload;

  assign write_payload = '{keep: llr_egr_word.keep, data: llr_egr_word.data};
  assign read_bank = tim_egr_slot.seq[0];
  assign read_addr = tim_egr_slot.seq[ROB_INDEX_W-1:1];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = tim_egr_slot_valid && (read_bank == 1'(bank));
    assign bank_write[bank] = word_data_write && (llr_egr_word.seq[0] == 1'(bank));

    asd_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(payload_t))
    ) u_ram (
        .clk  (clk),
        .re   (bank_read[bank]),
        .raddr(read_addr),
        .rdata(bank_rdata[bank]),
        .we   (bank_write[bank]),
        .waddr(llr_egr_word.seq[ROB_INDEX_W-1:1]),
        .wdata(write_payload)
    );
  end

  // READ
  logic r1_valid;
  re_index_t r1_k;
  logic r1_last;
  logic r1_bank;
  logic r1_hit;
  logic r1_erasure;
  logic [KEEP_W-1:0] r1_erase_keep;
  logic [SYMIDX_W-1:0] r1_symbol;
  logic read_hit;

  assign read_hit = entry_valid_q[read_index] &&
      (entry_lap_q[read_index] == tim_egr_slot.seq[SEQ_W-1:ROB_INDEX_W]);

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
      r1_hit <= read_hit;
      r1_erasure <= entry_erasure_q[read_index];
      r1_erase_keep <= layout_keep(
          tim_sym_table[tim_egr_slot.tag].cfg.layers, tim_sym_table[tim_egr_slot.tag].cfg.mods
      );
      r1_symbol <= tim_sym_table[tim_egr_slot.tag].symbol;
    end
  end

  // SELECT
  out_word_t r1_word;
  payload_t  r1_payload;

  assign r1_payload = bank_rdata[r1_bank];

  always_comb begin
    r1_word.symbol = r1_symbol;
    r1_word.k = r1_k;
    r1_word.last = r1_last;
    if (r1_hit && !r1_erasure) begin
      r1_word.erasure = 1'b0;
      r1_word.keep = r1_payload.keep;
      r1_word.data = r1_payload.data;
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
