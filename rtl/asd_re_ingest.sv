// RE stream ingest with sequence, limit and deadline checks, and the RE buffer.
module asd_re_ingest
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RE stream
    input  logic                    s_axis_re_tvalid,
    output logic                    s_axis_re_tready,
    input  iq_t  [   MAX_PORTS-1:0] s_axis_re_tdata,
    input  logic [SYMIDX_W+K_W-1:0] s_axis_re_tuser,

    // Timing unit
    input sym_entry_t [NUM_SYM_TAGS-1:0]        tim_sym_table,
    input logic       [NUM_SYM_TAGS-1:0][K_W:0] tim_ing_expired,
    input logic                                 tim_flush_valid,
    input sym_tag_t                             tim_flush_tag,
    input re_index_t                            tim_flush_k,
    input logic                                 tim_abort,

    // Rotation reads
    input  logic                      rot_ing_rd_valid,
    input  sym_tag_t                  rot_ing_rd_tag,
    input  re_index_t                 rot_ing_rd_k,
    output logic                      ing_rot_rd_hit,
    output iq_t       [MAX_PORTS-1:0] ing_rot_rd_sample,

    // Counter pulses
    output logic ing_regs_late,
    output logic ing_regs_duplicate,
    output logic ing_regs_sequence,
    output logic ing_regs_past_limit
);

  localparam int ENTRY_W = $clog2(RE_BUF_DEPTH);
  localparam int K_HIGH_W = K_W - ENTRY_W;
  localparam int BANK_DEPTH = RE_BUF_DEPTH / 2;
  localparam int SAMPLE_W = MAX_PORTS * $bits(iq_t);
  localparam int SPLIT_W = ENTRY_W / 2;  // entry index split for the flush compare
  localparam int SPLIT_SIZE = 1 << SPLIT_W;
  localparam int UPPER_W = ENTRY_W - SPLIT_W;
  localparam int UPPER_SIZE = 1 << UPPER_W;

  typedef logic [SAMPLE_W-1:0] sample_t;

  typedef enum logic [1:0] {
    BEAT_WRITE      = 2'd0,
    BEAT_PAST_LIMIT = 2'd1,
    BEAT_ORDER      = 2'd2,
    BEAT_LATE       = 2'd3
  } beat_class_e;

  typedef struct packed {
    logic        valid;
    beat_class_e kind;
    logic        missed;  // its rotation read has passed
    sym_tag_t    tag;
    re_index_t   k;
  } hold_t;

  typedef struct packed {
    logic      valid;
    sym_tag_t  tag;
    re_index_t k;
  } flush_t;

  // RESET RELEASE
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // SYMBOL MAPPING
  // newer_q[a][b] is set when entry a became valid after entry b. A strobe always becomes
  // valid after every live entry, so the order is kept from the valid edges alone.
  logic [SYMIDX_W-1:0] beat_symbol;
  re_index_t beat_k;
  logic [NUM_SYM_TAGS-1:0] table_valid;
  logic [NUM_SYM_TAGS-1:0] table_valid_q;
  logic [NUM_SYM_TAGS-1:0] fresh;
  logic [NUM_SYM_TAGS-1:0][NUM_SYM_TAGS-1:0] newer_q;
  logic [NUM_SYM_TAGS-1:0] match;
  logic [NUM_SYM_TAGS-1:0] select;
  logic mapped;
  sym_tag_t beat_tag;

  assign beat_symbol = s_axis_re_tuser[SYMIDX_W+K_W-1:K_W];
  assign beat_k = s_axis_re_tuser[K_W-1:0];

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      table_valid[tag] = tim_sym_table[tag].valid;
      fresh[tag] = tim_sym_table[tag].valid && !table_valid_q[tag];
      match[tag] = tim_sym_table[tag].valid && (tim_sym_table[tag].symbol == beat_symbol);
    end
  end

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      select[tag] = match[tag];
      for (int other = 0; other < NUM_SYM_TAGS; other++) begin
        if (other != tag && match[other] &&
            (fresh[other] || (!fresh[tag] && newer_q[other][tag]))) begin
          select[tag] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    beat_tag = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (select[tag]) begin
        beat_tag = sym_tag_t'(tag);
      end
    end
  end

  assign mapped = |match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= '0;
      newer_q <= '0;
    end else begin
      table_valid_q <= table_valid;
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        if (fresh[tag]) begin
          for (int other = 0; other < NUM_SYM_TAGS; other++) begin
            newer_q[tag][other] <= (other != tag);
            newer_q[other][tag] <= 1'b0;
          end
        end
      end
    end
  end

  // BEAT RULES
  logic [NUM_SYM_TAGS-1:0][K_W-1:0] last_k_q;
  logic [NUM_SYM_TAGS-1:0] seen_q;
  logic [NUM_SYM_TAGS-1:0] past_limit_by_tag;
  logic [NUM_SYM_TAGS-1:0] order_by_tag;
  logic [NUM_SYM_TAGS-1:0] late_by_tag;
  logic accept;
  beat_class_e beat_kind;

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      past_limit_by_tag[tag] = {1'b0, beat_k} >= tim_sym_table[tag].live_limit;
      order_by_tag[tag] = seen_q[tag] && (beat_k <= last_k_q[tag]);
      late_by_tag[tag] = {1'b0, beat_k} < tim_ing_expired[tag];
    end
  end

  always_comb begin
    if (!mapped || |(select & past_limit_by_tag)) begin
      beat_kind = BEAT_PAST_LIMIT;
    end else if (|(select & order_by_tag)) begin
      beat_kind = BEAT_ORDER;
    end else if (|(select & late_by_tag)) begin
      beat_kind = BEAT_LATE;
    end else begin
      beat_kind = BEAT_WRITE;
    end
  end

  assign accept = s_axis_re_tvalid && s_axis_re_tready;

  // SEQUENCE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        if (!table_valid[tag]) begin
          seen_q[tag] <= 1'b0;
        end else if (accept && select[tag]) begin
          seen_q[tag] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_k_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        if (accept && select[tag] && (!seen_q[tag] || beat_k > last_k_q[tag])) begin
          last_k_q[tag] <= beat_k;
        end
      end
    end
  end

  // ENTRY STATE
  logic [RE_BUF_DEPTH-1:0] entry_valid_q;
  sym_tag_t [RE_BUF_DEPTH-1:0] entry_tag_q;
  logic [RE_BUF_DEPTH-1:0][K_HIGH_W-1:0] entry_k_high_q;
  logic [RE_BUF_DEPTH-1:0] entry_clear;
  logic [RE_BUF_DEPTH-1:0] entry_set;

  // HOLDING REGISTER
  hold_t hold_q;
  sample_t hold_sample_q;
  logic [ENTRY_W-1:0] hold_entry;
  logic hold_bank;
  logic hold_candidate;
  logic hold_blocked;
  logic hold_leave;
  logic hold_same;
  logic hold_past_limit;
  logic hold_read_now;
  logic hold_missed;
  logic write_fire;

  assign hold_entry = hold_q.k[ENTRY_W-1:0];
  assign hold_bank = hold_q.k[0];
  assign hold_same = entry_valid_q[hold_entry] && (entry_tag_q[hold_entry] == hold_q.tag) &&
      (entry_k_high_q[hold_entry] == hold_q.k[K_W-1:ENTRY_W]);

  assign hold_candidate = hold_q.valid && (hold_q.kind == BEAT_WRITE);
  assign hold_blocked = hold_candidate && entry_valid_q[hold_entry];
  assign hold_leave = hold_q.valid && !hold_blocked;

  assign hold_past_limit = !tim_sym_table[hold_q.tag].valid ||
      ({1'b0, hold_q.k} >= tim_sym_table[hold_q.tag].live_limit);
  assign hold_read_now = rot_ing_rd_valid && (rot_ing_rd_tag == hold_q.tag) &&
      (rot_ing_rd_k == hold_q.k);
  assign hold_missed = hold_q.missed || hold_read_now;
  assign write_fire = hold_leave && hold_candidate && !hold_past_limit && !hold_missed;

  assign s_axis_re_tready = live_q && !hold_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (accept) begin
      hold_q.valid <= 1'b1;
      hold_q.kind <= beat_kind;
      hold_q.missed <= 1'b0;
      hold_q.tag <= beat_tag;
      hold_q.k <= beat_k;
    end else if (hold_leave) begin
      hold_q.valid <= 1'b0;
    end else if (hold_blocked && hold_read_now) begin
      hold_q.missed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hold_sample_q <= s_axis_re_tdata;
    end
  end

  // COUNTER PULSES
  assign ing_regs_past_limit = hold_leave &&
      ((hold_q.kind == BEAT_PAST_LIMIT) || (hold_candidate && hold_past_limit));
  assign ing_regs_late = hold_leave &&
      ((hold_q.kind == BEAT_LATE) || (hold_candidate && !hold_past_limit && hold_missed));
  assign ing_regs_duplicate = hold_leave && (hold_q.kind == BEAT_ORDER) && hold_same;
  assign ing_regs_sequence = hold_leave && (hold_q.kind == BEAT_ORDER) && !hold_same;

  // FLUSH AND ABORT
  // Both are registered before the clear because they fan out to every entry. The live
  // limits fall before either pulse, so no beat for a cleared RE is written meanwhile.
  flush_t flush_q;
  logic abort_q;
  logic [UPPER_SIZE-1:0] flush_upper_above;
  logic [UPPER_SIZE-1:0] flush_upper_equal;
  logic [SPLIT_SIZE-1:0] flush_lower_at_or_above;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
      abort_q <= 1'b0;
    end else begin
      flush_q.valid <= tim_flush_valid;
      abort_q <= tim_abort;
      if (tim_flush_valid) begin
        flush_q.tag <= tim_flush_tag;
        flush_q.k   <= tim_flush_k;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < UPPER_SIZE; index++) begin
      flush_upper_above[index] = UPPER_W'(index) > flush_q.k[ENTRY_W-1:SPLIT_W];
      flush_upper_equal[index] = UPPER_W'(index) == flush_q.k[ENTRY_W-1:SPLIT_W];
    end
    for (int index = 0; index < SPLIT_SIZE; index++) begin
      flush_lower_at_or_above[index] = SPLIT_W'(index) >= flush_q.k[SPLIT_W-1:0];
    end
  end

  // ROTATION READ LOOKUP
  logic [ENTRY_W-1:0] read_entry;
  logic read_hit;

  assign read_entry = rot_ing_rd_k[ENTRY_W-1:0];
  assign read_hit = rot_ing_rd_valid && entry_valid_q[read_entry] &&
      (entry_tag_q[read_entry] == rot_ing_rd_tag) &&
      (entry_k_high_q[read_entry] == rot_ing_rd_k[K_W-1:ENTRY_W]);

  // ENTRY UPDATE
  logic [RE_BUF_DEPTH-1:0] flush_match;

  always_comb begin
    for (int entry = 0; entry < RE_BUF_DEPTH; entry++) begin
      logic low_at_or_above;
      logic k_at_or_above;
      low_at_or_above = flush_upper_above[entry>>SPLIT_W] ||
          (flush_upper_equal[entry>>SPLIT_W] && flush_lower_at_or_above[entry%SPLIT_SIZE]);
      k_at_or_above = (entry_k_high_q[entry] > flush_q.k[K_W-1:ENTRY_W]) ||
          ((entry_k_high_q[entry] == flush_q.k[K_W-1:ENTRY_W]) && low_at_or_above);
      flush_match[entry] = (entry_tag_q[entry] == flush_q.tag) && k_at_or_above;
    end
  end

  always_comb begin
    entry_clear = {RE_BUF_DEPTH{abort_q}} | ({RE_BUF_DEPTH{flush_q.valid}} & flush_match);
    entry_clear[read_entry] = entry_clear[read_entry] || read_hit;
    entry_set = '0;
    entry_set[hold_entry] = write_fire;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (write_fire || read_hit || flush_q.valid || abort_q) begin
      entry_valid_q <= (entry_valid_q | entry_set) & ~entry_clear;
    end
  end

  // The (tag, k) of an entry is read only while its valid bit is set, so it is not reset.
  always_ff @(posedge clk) begin
    if (write_fire) begin
      entry_tag_q[hold_entry] <= hold_q.tag;
      entry_k_high_q[hold_entry] <= hold_q.k[K_W-1:ENTRY_W];
    end
  end

  // SAMPLE BANKS
  logic read_bank_q;
  logic read_hit_q;
  logic [1:0][SAMPLE_W-1:0] bank_read_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    asd_re_bank #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(SAMPLE_W)
    ) u_bank (
        .clk(clk),
        .write_valid(write_fire && (hold_bank == bank[0])),
        .write_addr(hold_q.k[ENTRY_W-1:1]),
        .write_data(hold_sample_q),
        .read_valid(rot_ing_rd_valid && (rot_ing_rd_k[0] == bank[0])),
        .read_addr(rot_ing_rd_k[ENTRY_W-1:1]),
        .read_data(bank_read_data[bank])
    );
  end

  // READ ANSWER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hit_q <= 1'b0;
      ing_rot_rd_hit <= 1'b0;
    end else begin
      read_hit_q <= read_hit;
      ing_rot_rd_hit <= read_hit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_ing_rd_valid) begin
      read_bank_q <= rot_ing_rd_k[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rot_rd_sample <= '0;
    end else begin
      ing_rot_rd_sample <= read_hit_q ? bank_read_data[read_bank_q] : '0;
    end
  end

endmodule
