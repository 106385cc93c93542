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
    // The lowered live limit already frees the cut entries, so the flush pulse is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                 tim_flush_valid,
    input sym_tag_t                             tim_flush_tag,
    input re_index_t                            tim_flush_k,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 tim_abort,
    input logic       [ 2**SYMIDX_W-1:0]        tim_ing_refused,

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
  localparam int BANK_ADDR_W = ENTRY_W - 1;
  localparam int SAMPLE_W = MAX_PORTS * $bits(iq_t);
  localparam int ERA_W = 3;  // eight uses of a tag outlast a scrub pass

  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic [ERA_W-1:0] era_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // What an entry was last written with
  typedef struct packed {
    era_t                era;
    sym_tag_t            tag;
    logic [K_HIGH_W-1:0] k_high;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  typedef enum logic [1:0] {
    BEAT_WRITE      = 2'd0,
    BEAT_PAST_LIMIT = 2'd1,
    BEAT_ORDER      = 2'd2,
    BEAT_LATE       = 2'd3
  } beat_class_e;

  typedef struct packed {
    logic        valid;
    beat_class_e kind;
    logic        missed;    // its rotation read has passed
    logic        released;  // its table entry has been released since the accept
    sym_tag_t    tag;
    re_index_t   k;
  } hold_t;

  // RESET
  // tready is decided from flops that take their reset on the clock edge, from sync_rst_n_q,
  // and live_q alone is cleared at once, so the fall of rst_n reaches the port through a single
  // clear pin. The sequence state, the records and the read answer are cleared at once by
  // delayed_rst_n_q. Both release one cycle after rst_n, which keeps the reset port off the
  // recovery checks of the buffer. None of their flops can change on that cycle, because tready
  // is still low and no rotation read or table entry can come so soon after the reset.
  logic live_q;
  logic delayed_rst_n_q;
  logic sync_rst_n_q;

  // The three flops are kept, because synthesis would merge them and put tready behind the
  // reset tree.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      delayed_rst_n_q <= 1'b0;
      sync_rst_n_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      delayed_rst_n_q <= 1'b1;
      sync_rst_n_q <= 1'b1;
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
      match[tag] = tim_sym_table[tag].valid && (tim_sym_table[tag].symbol == beat_symbol)
          && !tim_ing_refused[beat_symbol];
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

  always_ff @(posedge clk) begin
    if (!sync_rst_n_q) begin
      table_valid_q <= '0;
    end else begin
      table_valid_q <= table_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newer_q <= '0;
    end else begin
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
  always_ff @(posedge clk or negedge delayed_rst_n_q) begin
    if (!delayed_rst_n_q) begin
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

  always_ff @(posedge clk or negedge delayed_rst_n_q) begin
    if (!delayed_rst_n_q) begin
      last_k_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        if (accept && select[tag] && (!seen_q[tag] || beat_k > last_k_q[tag])) begin
          last_k_q[tag] <= beat_k;
        end
      end
    end
  end

  // ERAS
  // The era of a tag moves on the cycle its entry becomes valid, so a record of the previous
  // use is already stale on that cycle.
  era_t [NUM_SYM_TAGS-1:0] era_q;
  era_t [NUM_SYM_TAGS-1:0] era;

  always_comb begin
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      era[tag] = era_q[tag] + era_t'(fresh[tag]);
    end
  end

  always_ff @(posedge clk) begin
    if (!sync_rst_n_q) begin
      era_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        era_q[tag] <= era[tag];
      end
    end
  end

  // An entry still holds its RE while its record names the running use of its tag and a k
  // below the tag's live limit. The scrub keeps an era from coming round before the stale
  // records of that era are gone.
  function automatic logic record_current(record_t record, entry_t entry,
                                          sym_entry_t [NUM_SYM_TAGS-1:0] table_now,
                                          era_t [NUM_SYM_TAGS-1:0] eras);
    return table_now[record.tag].valid && (eras[record.tag] == record.era) &&
        ({1'b0, record.k_high, entry} < table_now[record.tag].live_limit);
  endfunction

  // ENTRY VALID BITS
  logic [RE_BUF_DEPTH-1:0] entry_valid_q;
  logic [RE_BUF_DEPTH-1:0] entry_clear;
  logic [RE_BUF_DEPTH-1:0] entry_set;

  // HOLDING REGISTER
  hold_t hold_q;
  sample_t hold_sample_q;
  entry_t hold_entry;
  logic hold_bank;
  logic hold_candidate;
  logic hold_current;
  logic hold_freed_by_hit;
  logic read_hit;
  entry_t read_entry_q;
  logic hold_blocked;
  logic hold_leave;
  logic hold_same;
  logic hold_past_limit;
  logic hold_read_now;
  logic hold_missed;
  logic write_fire;
  record_t write_record;

  assign hold_entry = hold_q.k[ENTRY_W-1:0];
  assign hold_bank  = hold_q.k[0];

  // OCCUPANT OF THE HOLD ENTRY
  // The hold copy is read for every offered beat. A beat written into the same entry on the
  // accept cycle is not in the read, so its record is taken from the holding register.
  entry_t beat_entry;
  logic [RECORD_W-1:0] hold_copy_data;
  logic occupant_fresh_q;
  logic occupant_bypass_q;
  record_t occupant_written_q;
  record_t occupant;
  record_t occupant_q;

  assign beat_entry = beat_k[ENTRY_W-1:0];

  asd_re_records #(
      .DEPTH(RE_BUF_DEPTH),
      .WIDTH(RECORD_W)
  ) u_hold_copy (
      .clk(clk),
      .rst_n(delayed_rst_n_q),
      .write_valid(write_fire),
      .write_addr(hold_entry),
      .write_data(write_record),
      .read_valid(s_axis_re_tvalid),
      .read_addr(beat_entry),
      .read_data(hold_copy_data)
  );

  always_ff @(posedge clk) begin
    if (!sync_rst_n_q) begin
      occupant_fresh_q <= 1'b0;
    end else begin
      occupant_fresh_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      occupant_bypass_q  <= write_fire && (hold_entry == beat_entry);
      occupant_written_q <= write_record;
    end
  end

  always_comb begin
    if (!occupant_fresh_q) begin
      occupant = occupant_q;
    end else if (occupant_bypass_q) begin
      occupant = occupant_written_q;
    end else begin
      occupant = record_t'(hold_copy_data);
    end
  end

  always_ff @(posedge clk) begin
    occupant_q <= occupant;
  end

  // HOLD DECISION
  // A hit frees its entry from the cycle after the read, while the valid bit falls a cycle
  // later, so the hit itself lets the waiting beat in on that cycle.
  assign hold_freed_by_hit = read_hit && (read_entry_q == hold_entry);
  assign hold_current = entry_valid_q[hold_entry] && !hold_freed_by_hit && record_current(
      occupant, hold_entry, tim_sym_table, era
  );
  assign hold_same = hold_current && (occupant.tag == hold_q.tag) &&
      (occupant.k_high == hold_q.k[K_W-1:ENTRY_W]);

  assign hold_candidate = hold_q.valid && (hold_q.kind == BEAT_WRITE);
  assign hold_blocked = hold_candidate && hold_current;
  // The holding register is cleared on the next edge only, so a beat left in it when rst_n
  // falls is neither written nor counted.
  assign hold_leave = live_q && hold_q.valid && !hold_blocked;

  assign hold_past_limit = hold_q.released || !tim_sym_table[hold_q.tag].valid ||
      ({1'b0, hold_q.k} >= tim_sym_table[hold_q.tag].live_limit);
  assign hold_read_now = rot_ing_rd_valid && (rot_ing_rd_tag == hold_q.tag) &&
      (rot_ing_rd_k == hold_q.k);
  assign hold_missed = hold_q.missed || hold_read_now;
  assign write_fire = hold_leave && hold_candidate && !hold_past_limit && !hold_missed;

  assign write_record.era = era[hold_q.tag];
  assign write_record.tag = hold_q.tag;
  assign write_record.k_high = hold_q.k[K_W-1:ENTRY_W];

  assign s_axis_re_tready = live_q && !hold_blocked;

  always_ff @(posedge clk) begin
    if (!sync_rst_n_q) begin
      hold_q <= '0;
    end else if (accept) begin
      hold_q.valid <= 1'b1;
      hold_q.kind <= beat_kind;
      hold_q.missed <= 1'b0;
      hold_q.released <= 1'b0;
      hold_q.tag <= beat_tag;
      hold_q.k <= beat_k;
    end else if (hold_leave) begin
      hold_q.valid <= 1'b0;
    end else begin
      if (hold_read_now) begin
        hold_q.missed <= 1'b1;
      end
      if (!tim_sym_table[hold_q.tag].valid) begin
        hold_q.released <= 1'b1;
      end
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

  // ROTATION READ
  // The request is judged on its own cycle against the table and the valid bit, and the
  // record that comes out of the bank one cycle later completes the hit.
  entry_t read_entry;
  logic read_live;
  logic read_valid_q;
  logic read_live_q;
  logic read_bank_q;
  record_t read_expected_q;

  assign read_entry = rot_ing_rd_k[ENTRY_W-1:0];
  assign read_live = entry_valid_q[read_entry] && !(write_fire && (hold_entry == read_entry)) &&
      tim_sym_table[rot_ing_rd_tag].valid &&
      ({1'b0, rot_ing_rd_k} < tim_sym_table[rot_ing_rd_tag].live_limit);

  always_ff @(posedge clk) begin
    if (!sync_rst_n_q) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rot_ing_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_ing_rd_valid) begin
      read_live_q <= read_live;
      read_bank_q <= rot_ing_rd_k[0];
      read_entry_q <= read_entry;
      read_expected_q.era <= era[rot_ing_rd_tag];
      read_expected_q.tag <= rot_ing_rd_tag;
      read_expected_q.k_high <= rot_ing_rd_k[K_W-1:ENTRY_W];
    end
  end

  // SAMPLE BANKS
  logic [1:0][SAMPLE_W-1:0] bank_read_data;
  logic [1:0][RECORD_W-1:0] bank_read_record;
  logic [1:0][BANK_ADDR_W-1:0] bank_read_addr;
  logic [1:0] bank_rotation_read;
  logic [1:0] scrub_read;
  logic [1:0][BANK_ADDR_W-1:0] scrub_pointer_q;
  logic [1:0] scrub_valid_q;
  logic [1:0][BANK_ADDR_W-1:0] scrub_address_q;
  logic [1:0] scrub_stale;
  record_t read_record;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_rotation_read[bank] = rot_ing_rd_valid && (rot_ing_rd_k[0] == bank[0]);
    assign scrub_read[bank] = !bank_rotation_read[bank];
    assign bank_read_addr[bank] = bank_rotation_read[bank] ? rot_ing_rd_k[ENTRY_W-1:1] :
        scrub_pointer_q[bank];

    asd_re_bank #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(SAMPLE_W)
    ) u_bank (
        .clk(clk),
        .write_valid(write_fire && (hold_bank == bank[0])),
        .write_addr(hold_q.k[ENTRY_W-1:1]),
        .write_data(hold_sample_q),
        .read_valid(1'b1),
        .read_addr(bank_read_addr[bank]),
        .read_data(bank_read_data[bank])
    );

    // Records of the bank, four to a row
    asd_re_records #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RECORD_W)
    ) u_records (
        .clk(clk),
        .rst_n(delayed_rst_n_q),
        .write_valid(write_fire && (hold_bank == bank[0])),
        .write_addr(hold_q.k[ENTRY_W-1:1]),
        .write_data(write_record),
        .read_valid(1'b1),
        .read_addr(bank_read_addr[bank]),
        .read_data(bank_read_record[bank])
    );

    // SCRUB
    // Every cycle without a rotation read reads the next word of the bank. A record written on
    // the cycle of its scrub read is not in the read, so that word is skipped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_pointer_q[bank] <= '0;
        scrub_valid_q[bank]   <= 1'b0;
      end else begin
        scrub_pointer_q[bank] <= scrub_pointer_q[bank] + BANK_ADDR_W'(scrub_read[bank]);
        scrub_valid_q[bank] <= scrub_read[bank] &&
            !(write_fire && (hold_bank == bank[0]) &&
              (hold_q.k[ENTRY_W-1:1] == scrub_pointer_q[bank]));
      end
    end

    always_ff @(posedge clk) begin
      scrub_address_q[bank] <= scrub_pointer_q[bank];
    end

    assign scrub_stale[bank] = scrub_valid_q[bank] &&
        entry_valid_q[{scrub_address_q[bank], bank[0]}] &&
        !record_current(
        record_t'(bank_read_record[bank]), {scrub_address_q[bank], bank[0]}, tim_sym_table, era
    );
  end

  assign read_record = record_t'(bank_read_record[read_bank_q]);
  assign read_hit = read_valid_q && read_live_q && (read_record == read_expected_q);

  // ENTRY UPDATE
  // A write wins over every clear of its entry on the same cycle, because each clear was
  // decided on the entry's previous RE.
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= tim_abort;
    end
  end

  always_comb begin
    entry_clear = {RE_BUF_DEPTH{abort_q}};
    entry_clear[read_entry_q] = entry_clear[read_entry_q] || read_hit;
    for (int bank = 0; bank < 2; bank++) begin
      entry_clear[{
        scrub_address_q[bank], bank[0]
      }] = entry_clear[{scrub_address_q[bank], bank[0]}] || scrub_stale[bank];
    end
    entry_set = '0;
    entry_set[hold_entry] = write_fire;
  end

  always_ff @(posedge clk) begin
    if (!sync_rst_n_q) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= entry_set | (entry_valid_q & ~entry_clear);
    end
  end

  // READ ANSWER
  always_ff @(posedge clk or negedge delayed_rst_n_q) begin
    if (!delayed_rst_n_q) begin
      ing_rot_rd_hit <= 1'b0;
      ing_rot_rd_sample <= '0;
    end else begin
      ing_rot_rd_hit <= read_hit;
      ing_rot_rd_sample <= read_hit ? bank_read_data[read_bank_q] : '0;
    end
  end

endmodule
