// Unit test of asd_re_ingest: directed scenarios against a cycle model of the ingest spec.
module tb_re_ingest;
  import asd_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint STROBE_TO_VISIBLE = 49;
  localparam longint INGEST_LEAD = longint'(X_ING);
  localparam int BUFFER_ENTRIES = RE_BUF_DEPTH;
  localparam longint P_2 = 64'h0002_0000;
  localparam longint P_8 = 64'h0008_0000;
  localparam longint P_4 = 64'h0004_0000;

  typedef logic [MAX_PORTS*$bits(iq_t)-1:0] sample_t;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic s_axis_re_tvalid;
  logic s_axis_re_tready;
  iq_t [MAX_PORTS-1:0] s_axis_re_tdata;
  logic [SYMIDX_W+K_W-1:0] s_axis_re_tuser;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic [NUM_SYM_TAGS-1:0][K_W:0] tim_ing_expired;
  logic tim_flush_valid;
  sym_tag_t tim_flush_tag;
  re_index_t tim_flush_k;
  logic tim_abort;
  logic [2**SYMIDX_W-1:0] tim_ing_refused;
  logic rot_ing_rd_valid;
  sym_tag_t rot_ing_rd_tag;
  re_index_t rot_ing_rd_k;
  logic ing_rot_rd_hit;
  iq_t [MAX_PORTS-1:0] ing_rot_rd_sample;
  logic ing_regs_late;
  logic ing_regs_duplicate;
  logic ing_regs_sequence;
  logic ing_regs_past_limit;

  asd_re_ingest u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(s_axis_re_tready),
      .s_axis_re_tdata(s_axis_re_tdata),
      .s_axis_re_tuser(s_axis_re_tuser),
      .tim_sym_table(tim_sym_table),
      .tim_ing_expired(tim_ing_expired),
      .tim_flush_valid(tim_flush_valid),
      .tim_flush_tag(tim_flush_tag),
      .tim_flush_k(tim_flush_k),
      .tim_abort(tim_abort),
      .tim_ing_refused(tim_ing_refused),
      .rot_ing_rd_valid(rot_ing_rd_valid),
      .rot_ing_rd_tag(rot_ing_rd_tag),
      .rot_ing_rd_k(rot_ing_rd_k),
      .ing_rot_rd_hit(ing_rot_rd_hit),
      .ing_rot_rd_sample(ing_rot_rd_sample),
      .ing_regs_late(ing_regs_late),
      .ing_regs_duplicate(ing_regs_duplicate),
      .ing_regs_sequence(ing_regs_sequence),
      .ing_regs_past_limit(ing_regs_past_limit)
  );

  // SYMBOLS PLAYED BY THE TESTBENCH
  // The testbench stands in for the timing and rotation units: it owns the table, the ingest
  // deadlines, the flush and abort pulses and one read per rotation slot.
  typedef struct {
    bit     used;
    int     id;
    bit     ignored;
    int     symbol;
    longint strobe;
    longint visible;
    longint end_cycle;
    longint lead;
    longint pacing;
    int     re_count;
    int     limit;
    int     limit_previous;
    int     next_read_k;
  } tb_symbol_t;

  typedef enum int {
    CMD_LIMIT,
    CMD_FLUSH,
    CMD_ABORT,
    CMD_RESET
  } command_kind_e;

  typedef struct {
    longint        cycle;
    command_kind_e kind;
    int            tag;
    int            value;
  } command_t;

  typedef struct {
    longint          earliest;
    int              symbol;
    int              k;
    sample_t sample;
  } beat_t;

  typedef struct {
    longint          due;
    int              id;
    int              k;
    bit              hit;
    sample_t sample;
  } answer_t;

  tb_symbol_t symbols[];
  command_t commands[$];
  beat_t beats[$];
  answer_t answers[$];
  bit hit_map[int][int];
  bit read_map[int][int];
  longint accept_cycle[int][int];
  longint cycle;
  int checks;
  int next_id;
  int reset_cycles_left;

  // DUT pulse totals since the last scenario start
  int seen_late;
  int seen_duplicate;
  int seen_sequence;
  int seen_past_limit;

  // MODEL STATE
  typedef enum int {
    KIND_WRITE,
    KIND_PAST_LIMIT,
    KIND_ORDER,
    KIND_LATE
  } kind_e;

  typedef struct {
    bit              valid;
    kind_e           kind;
    bit              missed;
    bit              released;
    int              tag;
    int              k;
    sample_t sample;
  } model_hold_t;

  typedef struct {
    bit              valid;
    int              tag;
    int              id;
    int              k;
    sample_t sample;
  } model_entry_t;

  bit model_live;
  bit model_seen[NUM_SYM_TAGS];
  int model_last[NUM_SYM_TAGS];
  longint model_since[NUM_SYM_TAGS];
  bit model_valid_before[NUM_SYM_TAGS];
  model_hold_t model_hold;
  model_entry_t model_entry[];
  bit model_abort_pending;

  // Model state on the cycle rst_n last fell, taken before the model forgets it
  longint fall_cycle = -1;
  bit fall_ready;
  bit fall_hold_waiting;
  longint fall_answer_due;
  model_entry_t fall_entry[];

  // Refused strobe, held on one symbol index for a window of cycles
  logic [SYMIDX_W-1:0] refused_symbol = '0;
  longint refused_from = -1;
  longint refused_until = -1;

  // TIMELINE HELPERS
  function automatic longint slot_of(int tag, int k);
    return symbols[tag].strobe + symbols[tag].lead + ((longint'(k) * symbols[tag].pacing) >>> 16);
  endfunction

  function automatic bit table_valid(int tag, longint at);
    return symbols[tag].used && at >= symbols[tag].visible && at < symbols[tag].end_cycle;
  endfunction

  function automatic int expired_of(int tag, longint at);
    longint distance;
    longint count;
    if (!table_valid(tag, at)) return 0;
    distance = at - symbols[tag].strobe - symbols[tag].lead + INGEST_LEAD - 1;
    if (distance < 0) return 0;
    count = ((distance + 1) * 65536 + symbols[tag].pacing - 1) / symbols[tag].pacing;
    return (count < longint'(symbols[tag].limit)) ? int'(count) : symbols[tag].limit;
  endfunction

  // An entry holds its RE while the symbol that wrote it still owns the tag and the RE is
  // below the tag's live limit. The flush pulse adds nothing to the lowered limit.
  function automatic bit model_holds(int index);
    model_entry_t held;
    held = model_entry[index];
    return held.valid && tim_sym_table[held.tag].valid && symbols[held.tag].id == held.id &&
        held.k < int'(tim_sym_table[held.tag].live_limit);
  endfunction

  function automatic sample_t random_sample();
    sample_t value;
    for (int word = 0; word < $bits(sample_t) / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  // SCENARIO HELPERS
  // A symbol is placed on a tag with its strobe time, and is visible 49 cycles later.
  function automatic int add_symbol(int tag, int symbol, longint strobe, longint lead,
                                    longint pacing, int re_count, bit ignored);
    symbols[tag].used = 1'b1;
    symbols[tag].id = next_id;
    symbols[tag].ignored = ignored;
    symbols[tag].symbol = symbol;
    symbols[tag].strobe = strobe;
    symbols[tag].visible = strobe + STROBE_TO_VISIBLE;
    symbols[tag].end_cycle = strobe + lead + ((longint'(re_count) * pacing) >>> 16) + 64;
    symbols[tag].lead = lead;
    symbols[tag].pacing = pacing;
    symbols[tag].re_count = re_count;
    symbols[tag].limit = ignored ? 0 : re_count;
    symbols[tag].limit_previous = symbols[tag].limit;
    symbols[tag].next_read_k = 0;
    next_id++;
    return symbols[tag].id;
  endfunction

  function automatic void add_beat(longint earliest, int symbol, int k);
    beat_t beat;
    beat.earliest = earliest;
    beat.symbol = symbol;
    beat.k = k;
    beat.sample = random_sample();
    beats.push_back(beat);
  endfunction

  function automatic void add_command(longint at, command_kind_e kind, int tag, int value);
    command_t command;
    command.cycle = at;
    command.kind  = kind;
    command.tag   = tag;
    command.value = value;
    commands.push_back(command);
  endfunction

  task automatic run_until(longint last_cycle);
    while (cycle < last_cycle) @(posedge clk);
  endtask

  task automatic start_scenario(string name);
    $display("[%0d] scenario: %s", cycle, name);
    seen_late = 0;
    seen_duplicate = 0;
    seen_sequence = 0;
    seen_past_limit = 0;
  endtask

  task automatic expect_count(string name, int seen, int expected);
    if (seen != expected) $fatal(1, "%s: %0d pulses, expected %0d", name, seen, expected);
    checks++;
  endtask

  task automatic expect_hits(int id, int first, int last, int skip_first, int skip_last);
    for (int k = first; k <= last; k++) begin
      bit expected;
      expected = !(k >= skip_first && k <= skip_last);
      if (!read_map[id].exists(k)) $fatal(1, "symbol %0d RE %0d was never read", id, k);
      if (hit_map[id][k] != expected)
        $fatal(1, "symbol %0d RE %0d: hit %0b, expected %0b", id, k, hit_map[id][k], expected);
      checks++;
    end
  endtask

  task automatic release_all();
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) symbols[tag].used = 1'b0;
  endtask

  // MODEL
  function automatic void model_reset();
    model_live = 1'b0;
    model_hold.valid = 1'b0;
    model_hold.kind = KIND_WRITE;
    model_hold.missed = 1'b0;
    model_hold.released = 1'b0;
    model_hold.tag = 0;
    model_hold.k = 0;
    model_hold.sample = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      model_seen[tag] = 1'b0;
      model_last[tag] = 0;
      model_since[tag] = 0;
      model_valid_before[tag] = 1'b0;
    end
    for (int entry = 0; entry < BUFFER_ENTRIES; entry++) model_entry[entry].valid = 1'b0;
    model_abort_pending = 1'b0;
    answers.delete();
  endfunction

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // CYCLE DRIVER
  // Inputs of cycle n are applied after the falling edge before rising edge n, the outputs of
  // cycle n are compared with the model, and the model then takes edge n.
  initial begin
    bit read_valid;
    int read_tag;
    int read_k;
    bit flush_valid;
    sym_tag_t flush_tag;
    re_index_t flush_k;
    bit abort;
    int entry;
    bit candidate;
    bit blocked;
    bit leave;
    bit same;
    bit limit_now;
    bit read_now;
    bit missed;
    bit write;
    bit expect_ready;
    bit expect_late;
    bit expect_duplicate;
    bit expect_sequence;
    bit expect_past_limit;
    bit accept;

    symbols = new[NUM_SYM_TAGS];
    model_entry = new[BUFFER_ENTRIES];
    cycle = 0;
    checks = 0;
    next_id = 1;
    reset_cycles_left = 0;
    rst_n = 1'b0;
    s_axis_re_tvalid = 1'b0;
    s_axis_re_tdata = '0;
    s_axis_re_tuser = '0;
    tim_sym_table = '0;
    tim_ing_expired = '0;
    tim_flush_valid = 1'b0;
    tim_flush_tag = '0;
    tim_flush_k = '0;
    tim_abort = 1'b0;
    tim_ing_refused = '0;
    rot_ing_rd_valid = 1'b0;
    rot_ing_rd_tag = '0;
    rot_ing_rd_k = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) symbols[tag].used = 1'b0;
    model_reset();
    reset_cycles_left = 3;

    forever begin
      @(negedge clk);

      // COMMANDS
      flush_valid = 1'b0;
      abort = 1'b0;
      foreach (commands[index]) begin
        if (commands[index].cycle == cycle) begin
          case (commands[index].kind)
            CMD_LIMIT: symbols[commands[index].tag].limit = commands[index].value;
            CMD_FLUSH: begin
              flush_valid = 1'b1;
              flush_tag = sym_tag_t'(commands[index].tag);
              flush_k = re_index_t'(commands[index].value);
            end
            CMD_ABORT: begin
              abort = 1'b1;
              for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
                if (symbols[tag].strobe < cycle) symbols[tag].limit = 0;
              end
            end
            CMD_RESET: reset_cycles_left = commands[index].value;
            default:   ;
          endcase
        end
      end

      // RESET FALL
      // tready is compared once more just before rst_n falls, with the state of the last edge
      // and the table of the last cycle, so that a scenario can show it fall within the cycle.
      if (rst_n && reset_cycles_left > 0) begin
        entry = model_hold.k % BUFFER_ENTRIES;
        candidate = model_hold.valid && model_hold.kind == KIND_WRITE;
        blocked = candidate && model_holds(entry);
        fall_ready = model_live && !blocked;
        if (s_axis_re_tready !== fall_ready)
          $fatal(
              1,
              "[%0d] tready %b before rst_n falls, expected %b",
              cycle,
              s_axis_re_tready,
              fall_ready
          );
        checks++;
        fall_cycle = cycle;
        fall_hold_waiting = candidate;
        fall_answer_due = (answers.size() > 0) ? answers[0].due : -1;
        fall_entry = model_entry;
      end

      // RESET
      // The timing unit is reset with the block, so its table empties too.
      if (reset_cycles_left > 0) begin
        rst_n = 1'b0;
        reset_cycles_left--;
        for (int tag = 0; tag < NUM_SYM_TAGS; tag++) symbols[tag].used = 1'b0;
        model_reset();
      end else begin
        rst_n = 1'b1;
      end

      // TABLE, DEADLINES AND ROTATION READS
      tim_ing_refused = '0;
      if (cycle >= refused_from && cycle < refused_until) tim_ing_refused[refused_symbol] = 1'b1;
      read_valid = 1'b0;
      read_tag = 0;
      read_k = 0;
      for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
        tim_sym_table[tag] = '0;
        tim_sym_table[tag].valid = table_valid(tag, cycle);
        tim_sym_table[tag].ignored = symbols[tag].ignored;
        tim_sym_table[tag].symbol = SYMIDX_W'(symbols[tag].symbol);
        tim_sym_table[tag].live_limit = (K_W + 1)'(symbols[tag].limit);
        tim_ing_expired[tag] = (K_W + 1)'(expired_of(tag, cycle));
        if (symbols[tag].used && symbols[tag].next_read_k < symbols[tag].re_count && slot_of(
                tag, symbols[tag].next_read_k
            ) + 1 == cycle) begin
          if (symbols[tag].next_read_k < symbols[tag].limit_previous) begin
            if (read_valid) $fatal(1, "two rotation reads on cycle %0d", cycle);
            read_valid = 1'b1;
            read_tag = tag;
            read_k = symbols[tag].next_read_k;
          end
          symbols[tag].next_read_k++;
        end
        symbols[tag].limit_previous = symbols[tag].limit;
      end
      rot_ing_rd_valid = read_valid;
      rot_ing_rd_tag = sym_tag_t'(read_tag);
      rot_ing_rd_k = re_index_t'(read_k);
      tim_flush_valid = flush_valid;
      tim_flush_tag = flush_tag;
      tim_flush_k = flush_k;
      tim_abort = abort;

      // SOURCE
      if (beats.size() > 0 && beats[0].earliest <= cycle) begin
        s_axis_re_tvalid = 1'b1;
        s_axis_re_tuser  = {SYMIDX_W'(beats[0].symbol), K_W'(beats[0].k)};
        s_axis_re_tdata  = beats[0].sample;
      end else begin
        s_axis_re_tvalid = 1'b0;
        s_axis_re_tuser  = '0;
        s_axis_re_tdata  = '0;
      end

      #2;

      // MODEL OUTPUTS
      entry = model_hold.k % BUFFER_ENTRIES;
      candidate = model_hold.valid && model_hold.kind == KIND_WRITE;
      blocked = candidate && model_holds(entry);
      leave = model_hold.valid && !blocked;
      same = model_holds(entry) && model_entry[entry].tag == model_hold.tag &&
          model_entry[entry].k == model_hold.k;
      limit_now = model_hold.released || !tim_sym_table[model_hold.tag].valid ||
          model_hold.k >= int'(tim_sym_table[model_hold.tag].live_limit);
      read_now = read_valid && read_tag == model_hold.tag && read_k == model_hold.k;
      missed = model_hold.missed || read_now;
      write = leave && candidate && !limit_now && !missed;
      expect_ready = rst_n && model_live && !blocked;
      expect_past_limit = rst_n && leave &&
          (model_hold.kind == KIND_PAST_LIMIT || (candidate && limit_now));
      expect_late = rst_n && leave &&
          (model_hold.kind == KIND_LATE || (candidate && !limit_now && missed));
      expect_duplicate = rst_n && leave && model_hold.kind == KIND_ORDER && same;
      expect_sequence = rst_n && leave && model_hold.kind == KIND_ORDER && !same;

      // COMPARE
      if (s_axis_re_tready !== expect_ready)
        $fatal(1, "[%0d] tready %b, expected %b", cycle, s_axis_re_tready, expect_ready);
      if ({ing_regs_late, ing_regs_duplicate, ing_regs_sequence, ing_regs_past_limit} !==
          {expect_late, expect_duplicate, expect_sequence, expect_past_limit})
        $fatal(
            1,
            "[%0d] pulses late/dup/seq/limit %b%b%b%b, expected %b%b%b%b",
            cycle,
            ing_regs_late,
            ing_regs_duplicate,
            ing_regs_sequence,
            ing_regs_past_limit,
            expect_late,
            expect_duplicate,
            expect_sequence,
            expect_past_limit
        );
      checks += 2;
      seen_late += int'(ing_regs_late);
      seen_duplicate += int'(ing_regs_duplicate);
      seen_sequence += int'(ing_regs_sequence);
      seen_past_limit += int'(ing_regs_past_limit);

      if (answers.size() > 0 && answers[0].due == cycle) begin
        if (ing_rot_rd_hit !== answers[0].hit || ing_rot_rd_sample !== answers[0].sample)
          $fatal(
              1,
              "[%0d] read of symbol %0d RE %0d: hit %b, expected %b, sample %s",
              cycle,
              answers[0].id,
              answers[0].k,
              ing_rot_rd_hit,
              answers[0].hit,
              (ing_rot_rd_sample === answers[0].sample) ? "matches" : "differs"
          );
        hit_map[answers[0].id][answers[0].k]  = ing_rot_rd_hit;
        read_map[answers[0].id][answers[0].k] = 1'b1;
        void'(answers.pop_front());
        checks++;
      end else if (ing_rot_rd_hit !== 1'b0) begin
        $fatal(1, "[%0d] read hit without a request or in reset", cycle);
      end

      // MODEL EDGE
      if (rst_n) begin
        accept = s_axis_re_tvalid && expect_ready;

        // Rotation read answer, from the entry state on the read cycle
        if (read_valid) begin
          answer_t answer;
          model_entry_t held;
          held = model_entry[read_k%BUFFER_ENTRIES];
          answer.due = cycle + 2;
          answer.id = symbols[read_tag].id;
          answer.k = read_k;
          answer.hit = model_holds(read_k % BUFFER_ENTRIES) && held.tag == read_tag &&
              held.k == read_k;
          answer.sample = answer.hit ? held.sample : '0;
          answers.push_back(answer);
        end

        // Symbol age, from the cycle each entry became valid
        for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
          if (tim_sym_table[tag].valid && !model_valid_before[tag]) model_since[tag] = cycle;
          model_valid_before[tag] = tim_sym_table[tag].valid;
        end

        // Entry updates
        // A hit frees its entry from the cycle after the read and an abort from two cycles
        // after its pulse. A write on the cycle of either clear stays.
        if (model_abort_pending) begin
          for (int index = 0; index < BUFFER_ENTRIES; index++) model_entry[index].valid = 1'b0;
        end
        if (read_valid) begin
          model_entry_t held;
          held = model_entry[read_k%BUFFER_ENTRIES];
          if (model_holds(
                  read_k % BUFFER_ENTRIES
              ) && held.tag == read_tag && held.k == read_k) begin
            model_entry[read_k%BUFFER_ENTRIES].valid = 1'b0;
          end
        end
        if (write) begin
          model_entry[entry].valid = 1'b1;
          model_entry[entry].tag = model_hold.tag;
          model_entry[entry].id = symbols[model_hold.tag].id;
          model_entry[entry].k = model_hold.k;
          model_entry[entry].sample = model_hold.sample;
        end
        model_abort_pending = abort;

        // Holding register and the rules of an accepted beat
        if (accept) begin
          int symbol;
          int k;
          int tag;
          bit mapped;
          symbol = beats[0].symbol;
          k = beats[0].k;
          mapped = 1'b0;
          tag = 0;
          for (int index = 0; index < NUM_SYM_TAGS; index++) begin
            if (tim_sym_table[index].valid && int'(tim_sym_table[index].symbol) == symbol &&
                !tim_ing_refused[symbol] && (!mapped || model_since[index] > model_since[tag])) begin
              mapped = 1'b1;
              tag = index;
            end
          end
          model_hold.valid = 1'b1;
          model_hold.missed = 1'b0;
          model_hold.released = 1'b0;
          model_hold.tag = tag;
          model_hold.k = k;
          model_hold.sample = beats[0].sample;
          if (!mapped || k >= int'(tim_sym_table[tag].live_limit)) begin
            model_hold.kind = KIND_PAST_LIMIT;
          end else if (model_seen[tag] && k <= model_last[tag]) begin
            model_hold.kind = KIND_ORDER;
          end else if (k < int'(tim_ing_expired[tag])) begin
            model_hold.kind = KIND_LATE;
          end else begin
            model_hold.kind = KIND_WRITE;
          end
          if (mapped && (!model_seen[tag] || k > model_last[tag])) begin
            model_seen[tag] = 1'b1;
            model_last[tag] = k;
          end
          accept_cycle[symbol][k] = cycle;
          void'(beats.pop_front());
        end else if (leave) begin
          model_hold.valid = 1'b0;
        end else if (model_hold.valid) begin
          if (read_now) model_hold.missed = 1'b1;
          if (!tim_sym_table[model_hold.tag].valid) model_hold.released = 1'b1;
        end

        for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
          if (!tim_sym_table[tag].valid) model_seen[tag] = 1'b0;
        end
        model_live = 1'b1;
      end

      cycle++;
    end
  end

  // RECORD RAM CASES
  // Each hazard of the record RAMs must occur at least once over the scenarios.
  int bank_rotation_shared[2];
  int bank_scrub_shared[2];
  int abort_pending;
  int era_wrap_shared;
  bit in_era_wrap;
  logic [2:0] records_pending;
  logic [1:0] bank_write_blocked;

  assign records_pending = {
    u_dut.u_hold_copy.pending_valid_q,
    u_dut.g_bank[1].u_records.pending_valid_q,
    u_dut.g_bank[0].u_records.pending_valid_q
  };
  assign bank_write_blocked = {
    u_dut.g_bank[1].u_records.write_valid && u_dut.g_bank[1].u_records.write_blocked,
    u_dut.g_bank[0].u_records.write_valid && u_dut.g_bank[0].u_records.write_blocked
  };

  initial begin
    bank_rotation_shared = '{0, 0};
    bank_scrub_shared = '{0, 0};
    abort_pending = 0;
    era_wrap_shared = 0;
    in_era_wrap = 1'b0;
  end

  // The inputs are idle through reset, so no case is counted there
  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_write_blocked[bank]) begin
        if (u_dut.bank_rotation_read[bank])
          bank_rotation_shared[bank] <= bank_rotation_shared[bank] + 1;
        else bank_scrub_shared[bank] <= bank_scrub_shared[bank] + 1;
      end
    end
    if (in_era_wrap && |(bank_write_blocked & ~u_dut.bank_rotation_read))
      era_wrap_shared <= era_wrap_shared + 1;
    if (tim_abort && records_pending != '0) abort_pending <= abort_pending + 1;
  end

  int cases_missed;

  task automatic expect_case(string name, int seen);
    $display("record RAM case %s: %0d", name, seen);
    if (seen == 0) cases_missed++;
    checks++;
  endtask

  task automatic expect_record_cases();
    cases_missed = 0;
    expect_case("bank 0 write beside another record of its row",
                u_dut.g_bank[0].u_records.u_records_cases.shared_row);
    expect_case("bank 1 write beside another record of its row",
                u_dut.g_bank[1].u_records.u_records_cases.shared_row);
    expect_case("hold copy write beside another record of its row",
                u_dut.u_hold_copy.u_records_cases.shared_row);
    expect_case("bank write and read of one entry",
                u_dut.g_bank[0].u_records.u_records_cases.same_entry +
                u_dut.g_bank[1].u_records.u_records_cases.same_entry);
    expect_case("hold copy write and read of one entry",
                u_dut.u_hold_copy.u_records_cases.same_entry);
    expect_case("hold copy merge", u_dut.u_hold_copy.u_records_cases.merged);
    expect_case("bank forwarded read",
                u_dut.g_bank[0].u_records.u_records_cases.forwarded +
                u_dut.g_bank[1].u_records.u_records_cases.forwarded);
    expect_case("hold copy forwarded read", u_dut.u_hold_copy.u_records_cases.forwarded);
    expect_case("hold copy row kept 8 cycles or more",
                (u_dut.u_hold_copy.u_records_cases.longest_kept >= 8) ?
                u_dut.u_hold_copy.u_records_cases.longest_kept : 0);
    expect_case("bank 0 rotation read beside a write of its row", bank_rotation_shared[0]);
    expect_case("bank 1 rotation read beside a write of its row", bank_rotation_shared[1]);
    expect_case("bank 0 scrub read beside a write of its row", bank_scrub_shared[0]);
    expect_case("bank 1 scrub read beside a write of its row", bank_scrub_shared[1]);
    expect_case("era wrap scrub beside a write of its row", era_wrap_shared);
    expect_case("reset with a pending row",
                u_dut.g_bank[0].u_records.u_records_cases.reset_pending +
                u_dut.g_bank[1].u_records.u_records_cases.reset_pending +
                u_dut.u_hold_copy.u_records_cases.reset_pending);
    expect_case("abort with a pending row", abort_pending);
    if (cases_missed != 0) $fatal(1, "%0d record RAM cases never occurred", cases_missed);

    // A bank row is read on two cycles in a row only where a rotation read and a scrub read
    // of that row meet, and no scenario puts two writes into the row on those cycles. The
    // bank merge is shown, not required, and unit-re-records drives it.
    $display(
        "record RAM case bank merge: %0d",
        u_dut.g_bank[0].u_records.u_records_cases.merged + u_dut.g_bank[1].u_records.u_records_cases.merged);
  endtask

  // SCENARIOS
  initial begin
    longint base;
    int id_first;
    int id_second;
    longint deadline;

    @(posedge clk);
    run_until(10);

    // IN ORDER AT FULL RATE
    // Beats run up to 1,024 REs ahead of the rotation, so tready also falls for entries that
    // are still held.
    start_scenario("in order at one beat per cycle");
    base = cycle + 2;
    id_first = add_symbol(0, 0, base, 128, P_2, MAX_RE, 1'b0);
    for (int k = 0; k < MAX_RE; k++) add_beat(base + STROBE_TO_VISIBLE, 0, k);
    run_until(slot_of(0, MAX_RE - 1) + 8);
    expect_hits(id_first, 0, MAX_RE - 1, -1, -1);
    expect_count("late", seen_late, 0);
    expect_count("duplicate", seen_duplicate, 0);
    expect_count("sequence", seen_sequence, 0);
    expect_count("past limit", seen_past_limit, 0);
    release_all();

    // INGEST DEADLINE
    // RE 10 arrives exactly on its deadline and is kept, RE 20 one cycle after and is dropped.
    start_scenario("ingest deadline");
    base = cycle + 2;
    id_first = add_symbol(1, 1, base, 200, P_4, 64, 1'b0);
    for (int k = 0; k < 10; k++) add_beat(base + STROBE_TO_VISIBLE, 1, k);
    add_beat(slot_of(1, 10) - INGEST_LEAD, 1, 10);
    for (int k = 11; k < 20; k++) add_beat(base + STROBE_TO_VISIBLE, 1, k);
    add_beat(slot_of(1, 20) - INGEST_LEAD + 1, 1, 20);
    for (int k = 21; k < 64; k++) add_beat(base + STROBE_TO_VISIBLE, 1, k);
    run_until(slot_of(1, 63) + 8);
    expect_hits(id_first, 0, 63, 20, 20);
    expect_count("late", seen_late, 1);
    expect_count("past limit", seen_past_limit, 0);
    release_all();

    // DUPLICATES AND SEQUENCE ERRORS
    start_scenario("duplicate and sequence");
    base = cycle + 2;
    id_first = add_symbol(2, 2, base, 300, P_4, 64, 1'b0);
    for (int k = 0; k <= 11; k++) add_beat(base + STROBE_TO_VISIBLE, 2, k);
    add_beat(base + STROBE_TO_VISIBLE, 2, 11);  // duplicate, entry holds it
    add_beat(base + STROBE_TO_VISIBLE, 2, 10);  // duplicate, entry holds it
    for (int k = 12; k <= 20; k++) add_beat(base + STROBE_TO_VISIBLE, 2, k);
    add_beat(base + STROBE_TO_VISIBLE, 2, 18);  // duplicate
    add_beat(base + STROBE_TO_VISIBLE, 2, 22);  // skips RE 21
    add_beat(base + STROBE_TO_VISIBLE, 2, 21);  // sequence, never held
    for (int k = 23; k < 64; k++) add_beat(base + STROBE_TO_VISIBLE, 2, k);
    add_beat(slot_of(2, 3) + 10, 2, 3);  // sequence, already read and freed
    run_until(slot_of(2, 63) + 8);
    expect_hits(id_first, 0, 63, 21, 21);
    expect_count("duplicate", seen_duplicate, 3);
    expect_count("sequence", seen_sequence, 2);
    expect_count("late", seen_late, 0);
    release_all();

    // OMITTED RE
    // RE 5 never arrives. The lead is long enough for RE 1,029 to be written into the empty
    // entry before the read of RE 5, which misses and must leave it. RE 2,053 follows once
    // RE 1,029 is read.
    start_scenario("omitted RE");
    base = cycle + 2;
    id_first = add_symbol(3, 3, base, 1200, P_4, 2100, 1'b0);
    for (int k = 0; k < 2100; k++) if (k != 5) add_beat(base + STROBE_TO_VISIBLE, 3, k);
    run_until(slot_of(3, 2099) + 8);
    expect_hits(id_first, 0, 2099, 5, 5);
    expect_count("sequence", seen_sequence, 0);
    expect_count("late", seen_late, 0);
    release_all();

    // IGNORED STROBE
    // Every beat of the ignored symbol is dropped at once, and the next symbol gets in whole.
    start_scenario("ignored strobe then a full symbol");
    base = cycle + 2;
    id_first = add_symbol(0, 4, base, 128, P_2, MAX_RE, 1'b1);
    for (int k = 0; k < 1100; k++) add_beat(base + STROBE_TO_VISIBLE, 4, k);
    id_second = add_symbol(1, 5, base + 1200, 128, P_2, 1500, 1'b0);
    for (int k = 0; k < 1500; k++) add_beat(base + 1200 + STROBE_TO_VISIBLE, 5, k);
    run_until(base + 1200 + STROBE_TO_VISIBLE);
    expect_count("past limit", seen_past_limit, 1100);
    run_until(slot_of(1, 1499) + 8);
    expect_hits(id_second, 0, 1499, -1, -1);
    expect_count("past limit", seen_past_limit, 1100);
    expect_count("late", seen_late, 0);
    release_all();

    // REFUSED STROBE
    // A strobe with the index of a running symbol is refused. Every beat of that index is
    // dropped until the index is strobed again, and the later beats of the symbol get in.
    start_scenario("refused strobe with the index of a running symbol");
    base = cycle + 2;
    id_first = add_symbol(0, 14, base, 600, P_2, 400, 1'b0);
    for (int k = 0; k < 400; k++) add_beat(slot_of(0, k) - 64, 14, k);
    refused_symbol = SYMIDX_W'(14);
    refused_from   = slot_of(0, 100) - 64;
    refused_until  = slot_of(0, 200) - 64;
    run_until(slot_of(0, 399) + 8);
    expect_hits(id_first, 0, 399, 100, 199);
    expect_count("past limit", seen_past_limit, 100);
    expect_count("sequence", seen_sequence, 0);
    expect_count("late", seen_late, 0);
    release_all();

    // OVERLAP FLUSH
    // The first symbol is cut at RE 1,200 while REs up to about 2,000 are buffered, and the
    // next symbol needs their entries. The source stops at RE 2,199 so that the dropped tail
    // ends before the next symbol starts.
    start_scenario("flush in mid-symbol then a full symbol");
    base = cycle + 2;
    id_first = add_symbol(2, 6, base, 600, P_2, 3000, 1'b0);
    for (int k = 0; k < 2200; k++) add_beat(base + STROBE_TO_VISIBLE, 6, k);
    deadline = slot_of(2, 1000);
    add_command(deadline, CMD_LIMIT, 2, 1200);
    add_command(deadline + 3, CMD_FLUSH, 2, 1200);
    id_second = add_symbol(3, 7, slot_of(2, 1199) + 2 - 128, 128, P_2, 1500, 1'b0);
    for (int k = 0; k < 1500; k++) add_beat(symbols[3].visible, 7, k);
    run_until(slot_of(3, 1499) + 8);
    expect_hits(id_first, 0, 1199, -1, -1);
    expect_hits(id_second, 0, 1499, -1, -1);
    if (read_map[id_first].exists(1200)) $fatal(1, "RE 1200 of the cut symbol was read");
    if (seen_past_limit == 0) $fatal(1, "no beat was dropped past the cut");
    expect_count("late", seen_late, 0);
    release_all();

    // TWO ENTRIES WITH ONE SYMBOL INDEX
    // As above, but both symbols carry index 10. The cut symbol stays valid while the newer one
    // runs, and every beat after the newer strobe must map to the newer entry.
    start_scenario("cut symbol and a newer symbol with the same index");
    base = cycle + 2;
    id_first = add_symbol(2, 10, base, 600, P_2, 3000, 1'b0);
    for (int k = 0; k < 2200; k++) add_beat(base + STROBE_TO_VISIBLE, 10, k);
    deadline = slot_of(2, 1000);
    add_command(deadline, CMD_LIMIT, 2, 1200);
    add_command(deadline + 3, CMD_FLUSH, 2, 1200);
    id_second = add_symbol(3, 10, slot_of(2, 1199) + 2 - 128, 128, P_2, 1500, 1'b0);
    for (int k = 0; k < 1500; k++) add_beat(symbols[3].visible, 10, k);
    run_until(slot_of(3, 1499) + 8);
    expect_hits(id_first, 0, 1199, -1, -1);
    expect_hits(id_second, 0, 1499, -1, -1);
    expect_count("late", seen_late, 0);
    expect_count("sequence", seen_sequence, 0);
    release_all();

    // ABORT
    start_scenario("abort in mid-symbol then a full symbol");
    base = cycle + 2;
    id_first = add_symbol(0, 8, base, 600, P_2, 3000, 1'b0);
    for (int k = 0; k < 2000; k++) add_beat(base + STROBE_TO_VISIBLE, 8, k);
    deadline = slot_of(0, 700);
    add_command(deadline, CMD_ABORT, 0, 0);
    id_second = add_symbol(1, 9, deadline + 400, 128, P_2, 1500, 1'b0);
    for (int k = 0; k < 1500; k++) add_beat(symbols[1].visible, 9, k);
    run_until(slot_of(1, 1499) + 8);
    expect_hits(id_second, 0, 1499, -1, -1);
    if (read_map[id_first].exists(701)) $fatal(1, "RE 701 of the aborted symbol was read");
    expect_count("late", seen_late, 0);
    release_all();

    // RESET UNDER TRAFFIC
    // A beat is offered on the first cycle after reset. It waits one cycle and is dropped,
    // because the table is empty.
    start_scenario("reset in mid-traffic");
    base = cycle + 2;
    id_first = add_symbol(1, 10, base, 600, P_2, 3000, 1'b0);
    for (int k = 0; k < 3000; k++) add_beat(base + STROBE_TO_VISIBLE, 10, k);
    deadline = base + 900;
    add_command(deadline, CMD_RESET, 0, 4);
    run_until(deadline + 4);
    beats.delete();
    add_beat(deadline + 4, 11, 0);
    id_second = add_symbol(2, 11, deadline + 10, 128, P_2, 1500, 1'b0);
    for (int k = 0; k < 1500; k++) add_beat(symbols[2].visible, 11, k);
    start_scenario("after reset");
    run_until(slot_of(2, 1499) + 8);
    expect_hits(id_second, 0, 1499, -1, -1);
    expect_count("past limit", seen_past_limit, 1);
    release_all();

    // ONE-EDGE RESET IN MID-TRAFFIC
    // rst_n falls between two edges and is low across one edge only, while the source keeps
    // offering beats. In round 0 it falls with tready high and a beat just taken, in round 1
    // with a beat waiting for a held entry, and a rotation answer is due on the cycle of the
    // fall or the next one. Each round starts from a reset, so the next use of tag 1 after the
    // short reset has the same era as the use before it. That use omits REs 300 to 500, whose
    // entries held the same REs when rst_n fell, and their reads must miss.
    for (int round = 0; round < 2; round++) begin
      longint fall;
      start_scenario($sformatf("one-edge reset in mid-traffic, round %0d", round));
      add_command(cycle, CMD_RESET, 0, 3);
      run_until(cycle + 6);
      base = cycle + 2;
      id_first = add_symbol(1, 9, base, (round == 0) ? 600 : 1200, P_2, 3000, 1'b0);
      for (int k = 0; k < 3000; k++) add_beat(base + STROBE_TO_VISIBLE, 9, k);

      // Wait for a beat in the holding register in the wanted state and an answer still due
      forever begin
        bit blocked_now;
        @(posedge clk);
        blocked_now = model_hold.valid && model_hold.kind == KIND_WRITE &&
            model_holds(model_hold.k % BUFFER_ENTRIES);
        if (model_hold.valid && model_hold.kind == KIND_WRITE && answers.size() > 0 &&
            blocked_now == (round == 1))
          break;
        if (cycle > base + 3000) $fatal(1, "one-edge reset: wanted state never reached");
      end
      fall = cycle;
      add_command(fall, CMD_RESET, 0, 1);
      run_until(fall + 3);
      if (fall_cycle != fall) $fatal(1, "one-edge reset: no fall recorded on cycle %0d", fall);
      if (!fall_hold_waiting) $fatal(1, "one-edge reset: no beat in the holding register");
      if (fall_ready != (round == 0))
        $fatal(1, "one-edge reset: tready %b at the fall", fall_ready);
      if (fall_answer_due != ((round == 0) ? fall + 1 : fall))
        $fatal(1, "one-edge reset: answer due on %0d, fall on %0d", fall_answer_due, fall);
      for (int index = 300; index <= 500; index++) begin
        if (!fall_entry[index].valid || fall_entry[index].id != id_first ||
            fall_entry[index].k != index)
          $fatal(1, "one-edge reset: entry %0d did not hold RE %0d at the fall", index, index);
      end
      checks += 4;
      $display("[%0d] rst_n fell on %0d with tready %b, answer due on %0d", cycle, fall,
               fall_ready, fall_answer_due);

      // The source goes on to the next symbol on tag 1 after the reset
      beats.delete();
      id_second = add_symbol(1, 9, cycle, 600, P_2, 1500, 1'b0);
      for (int k = 0; k < 1500; k++) begin
        if (k < 300 || k > 500) add_beat(symbols[1].visible, 9, k);
      end
      run_until(slot_of(1, 1499) + 8);
      expect_hits(id_second, 0, 1499, 300, 500);
      expect_count("late", seen_late, 0);
      expect_count("duplicate", seen_duplicate, 0);
      expect_count("sequence", seen_sequence, 0);
      release_all();
    end

    // SKIPPED SUBCARRIERS
    // Only even REs arrive, one per cycle, so bank 0 takes a write on every cycle and a read
    // on every fourth. The first 600 beats find free entries and must be taken on consecutive
    // cycles. Later beats catch up with the rotation and wait for their entries.
    start_scenario("even REs only");
    base = cycle + 2;
    id_first = add_symbol(3, 12, base, 128, P_2, 3000, 1'b0);
    for (int k = 0; k < 3000; k += 2) add_beat(base + STROBE_TO_VISIBLE, 12, k);
    run_until(slot_of(3, 2999) + 8);
    for (int k = 0; k < 3000; k++) begin
      if (hit_map[id_first][k] != (k % 2 == 0))
        $fatal(1, "even REs only: RE %0d hit %0b", k, hit_map[id_first][k]);
      checks++;
    end
    for (int k = 2; k < 1200; k += 2) begin
      if (accept_cycle[12][k] != accept_cycle[12][k-2] + 1)
        $fatal(
            1,
            "even REs only: RE %0d taken on cycle %0d, RE %0d on %0d",
            k - 2,
            accept_cycle[12][k-2],
            k,
            accept_cycle[12][k]
        );
      checks++;
    end
    if (accept_cycle[12][2998] == accept_cycle[12][0] + 1499)
      $fatal(1, "even REs only: no beat waited for a held entry");
    checks++;
    expect_count("sequence", seen_sequence, 0);
    expect_count("late", seen_late, 0);
    release_all();

    // RANDOM ERROR MIX
    // Skips, repeats, steps back and stalls up to the deadline, from a fixed seed. Every
    // cycle is checked against the model, and each error kind must have occurred.
    start_scenario("random error mix");
    base = cycle + 2;
    id_first = add_symbol(0, 13, base, 300, P_2 + 64'h8000, 2500, 1'b0);
    begin
      int k;
      int choice;
      longint earliest;
      k = 0;
      earliest = base + STROBE_TO_VISIBLE;
      while (k < 2500) begin
        choice = $urandom_range(99);
        if (choice < 8) begin
          k += 1 + $urandom_range(3);
        end else if (choice < 12 && k > 0) begin
          add_beat(earliest, 13, k - 1);
        end else if (choice < 15 && k > 20) begin
          add_beat(earliest, 13, k - 1 - $urandom_range(20));
        end else if (choice < 18) begin
          earliest = slot_of(0, k) - INGEST_LEAD - 2 + longint'($urandom_range(4));
          add_beat(earliest, 13, k);
          k++;
        end else begin
          add_beat(earliest, 13, k);
          k++;
        end
      end
    end
    run_until(slot_of(0, 2499) + 8);
    if (seen_late == 0 || seen_duplicate == 0 || seen_sequence == 0)
      $fatal(
          1,
          "random mix: late %0d, duplicate %0d, sequence %0d",
          seen_late,
          seen_duplicate,
          seen_sequence
      );
    checks++;
    release_all();

    // QUICK REUSE OF A CUT TAG
    // The first symbol buffers REs 0 to 1,023 and is cut from RE 0 before any read. Its tag
    // is released at once and taken by a symbol that omits REs 0 to 99. The old records stay
    // valid until the scrub passes, so the reads of REs 0 to 99 must miss on the era, and the
    // newer REs must find their entries free.
    start_scenario("cut symbol, tag reused at once");
    base = cycle + 2;
    id_first = add_symbol(0, 1, base, 2000, P_2, 1100, 1'b0);
    symbols[0].end_cycle = base + 1110;
    for (int k = 0; k < 1100; k++) add_beat(base + STROBE_TO_VISIBLE, 1, k);
    add_command(base + 1100, CMD_LIMIT, 0, 0);
    add_command(base + 1101, CMD_FLUSH, 0, 0);
    run_until(base + 1110);
    id_second = add_symbol(0, 2, base + 1110, 64, P_2, 1100, 1'b0);
    for (int k = 100; k < 1100; k++) add_beat(symbols[0].visible, 2, k);
    run_until(slot_of(0, 1099) + 8);
    if (read_map[id_first].size() != 0) $fatal(1, "a read of the cut symbol was made");
    expect_hits(id_second, 0, 1099, 0, 99);
    expect_count("late", seen_late, 0);
    expect_count("sequence", seen_sequence, 0);
    release_all();

    // ERA WRAP
    // The first symbol is cut at RE 600 with REs 600 to 1,023 buffered. Seven symbols of one
    // RE then take the same tag at the shortest spacing, so the eighth use after the cut has
    // the cut symbol's era again. By then the scrub has cleared the old records, and the
    // eighth symbol must get every RE in on time.
    start_scenario("era wrap after a cut");
    in_era_wrap = 1'b1;
    base = cycle + 2;
    id_first = add_symbol(0, 3, base, 2000, P_2, 1100, 1'b0);
    symbols[0].end_cycle = base + 3300;
    for (int k = 0; k < 1100; k++) add_beat(base + STROBE_TO_VISIBLE, 3, k);
    add_command(base + 1100, CMD_LIMIT, 0, 600);
    add_command(base + 1101, CMD_FLUSH, 0, 600);
    run_until(base + 3300);
    expect_hits(id_first, 0, 599, -1, -1);
    if (read_map[id_first].exists(600)) $fatal(1, "RE 600 of the cut symbol was read");
    for (int round = 0; round < 7; round++) begin
      longint strobe;
      int id;
      strobe = base + 3300 + longint'(round) * 257;
      run_until(strobe);
      id = add_symbol(0, 4 + round, strobe, 64, P_2, 1, 1'b0);
      add_beat(symbols[0].visible, 4 + round, 0);
      run_until(strobe + 256);
      expect_hits(id, 0, 0, -1, -1);
    end
    run_until(base + 3300 + 7 * 257);
    id_second = add_symbol(0, 11, base + 3300 + 7 * 257, 128, P_2, 1100, 1'b0);
    for (int k = 0; k < 1100; k++) add_beat(symbols[0].visible, 11, k);
    run_until(slot_of(0, 1099) + 8);
    expect_hits(id_second, 0, 1099, -1, -1);
    expect_count("late", seen_late, 0);
    expect_count("sequence", seen_sequence, 0);
    release_all();
    in_era_wrap = 1'b0;

    // SCRUB MEETS A WRITE
    // A symbol fills every entry and is cut from RE 0 before any read, and a symbol on
    // another tag then writes every entry again at one beat per cycle while the scrub clears
    // the old records at two entries per cycle. Where the two meet, an entry is written on
    // the cycle the scrub clears it, and the write must stay. The start of the second symbol
    // moves by 128 cycles from round to round, so the meeting point moves too.
    for (int round = 0; round < 4; round++) begin
      start_scenario($sformatf("scrub meets a write, round %0d", round));
      base = cycle + 2;
      id_first = add_symbol(0, 12, base, 2000, P_2, 1024, 1'b0);
      symbols[0].end_cycle = base + 1110;
      for (int k = 0; k < 1024; k++) add_beat(base + STROBE_TO_VISIBLE, 12, k);
      add_command(base + 1100, CMD_LIMIT, 0, 0);
      add_command(base + 1101, CMD_FLUSH, 0, 0);
      id_second = add_symbol(1, 13, base + 1051 + 128 * round, 2000, P_2, 1024, 1'b0);
      for (int k = 0; k < 1024; k++) add_beat(symbols[1].visible, 13, k);
      run_until(slot_of(1, 1023) + 8);
      if (read_map[id_first].size() != 0) $fatal(1, "a read of the cut symbol was made");
      expect_hits(id_second, 0, 1023, -1, -1);
      expect_count("late", seen_late, 0);
      release_all();
    end

    // BEATS 128 ENTRIES APART
    // The first symbol fills every entry. The second sends only REs 128 apart, each followed
    // by a repeat of the one before, so each beat waits in the holding register for its
    // entry while the next offered beat reads the same hold copy row, and the repeat reads
    // the record that is still waiting to go to the RAM. The second round aborts both
    // symbols while such a record waits.
    for (int round = 0; round < 2; round++) begin
      start_scenario($sformatf("beats 128 entries apart with repeats, round %0d", round));
      base = cycle + 2;
      id_first = add_symbol(0, 14, base, 2000, P_2, 1024, 1'b0);
      for (int k = 0; k < 1024; k++) add_beat(base + STROBE_TO_VISIBLE, 14, k);
      id_second = add_symbol(1, 15, base + 1100, 3000, P_2, 1024, 1'b0);
      for (int step = 0; step < 8; step++) begin
        add_beat(symbols[1].visible, 15, 128 * step);
        if (step > 0) add_beat(symbols[1].visible, 15, 128 * (step - 1));
      end
      if (round == 1) add_command(base + 2100, CMD_ABORT, 0, 0);
      run_until(slot_of(1, 1023) + 8);
      if (round == 0) begin
        expect_hits(id_first, 0, 1023, -1, -1);
        for (int step = 0; step < 8; step++) begin
          if (!hit_map[id_second][128*step])
            $fatal(1, "beats 128 apart: RE %0d of the second symbol missed", 128 * step);
          checks++;
        end
      end
      expect_count("late", seen_late, 0);
      release_all();
    end

    // READ TWO CYCLES AFTER THE OCCUPANT'S
    // Two symbols read the same entries at P = 8, the second two cycles after the first. Each
    // beat of the second waits for its entry, is written on the cycle after the first
    // symbol's hit and read on the next. Where that write meets the scrub in its bank row it
    // waits beside the RAM, and the read that follows must take the record from there.
    start_scenario("second symbol reads two cycles after the first at P = 8");
    base = cycle + 2;
    id_first = add_symbol(0, 1, base, 1200, P_8, 1024, 1'b0);
    id_second = add_symbol(1, 2, base + 2, 1200, P_8, 1024, 1'b0);
    for (int k = 0; k < 1024; k++) add_beat(base + STROBE_TO_VISIBLE, 1, k);
    for (int k = 0; k < 1024; k++) add_beat(symbols[1].visible, 2, k);
    run_until(slot_of(1, 1023) + 8);
    expect_hits(id_first, 0, 1023, -1, -1);
    expect_hits(id_second, 0, 1023, -1, -1);
    expect_count("late", seen_late, 0);
    release_all();

    run_until(cycle + 20);
    expect_record_cases();
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
