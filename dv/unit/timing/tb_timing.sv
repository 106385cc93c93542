// Unit test of asd_timing against a cycle model written from the timing section.
module tb_timing;
  import asd_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam longint CHECK_CYCLES = 48;
  localparam longint IGNORED_HOLD = 16384;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic model_on;  // follows rst_n, so the model process never reads the reset net

  always #5 clk = ~clk;

  // DUT
  logic                                 sym_strobe;
  logic       [      SLOT_W-1:0]        sym_slot;
  logic       [    SYMIDX_W-1:0]        sym_index;
  sym_cfg_t                             cfg;
  logic       [       LAT_W-1:0]        input_lead;
  logic                                 enable;
  logic                                 soft_abort;
  logic                                 fatal;
  logic                                 commit;
  logic                                 idle;
  logic       [NUM_SYM_TAGS-1:0]        live;
  logic                                 cfg_error_pulse;
  logic                                 refused_pulse;
  logic                                 desc_miss_pulse;
  logic                                 flush_count_pulse;
  logic                                 abort_pulse;
  logic                                 symbol_pulse;
  logic                                 bind_valid;
  sym_tag_t                             bind_tag;
  logic       [      SLOT_W-1:0]        bind_slot;
  logic       [    SYMIDX_W-1:0]        bind_symbol;
  logic                                 answer_valid;
  logic                                 answer_hit;
  logic                                 answer_bank;
  logic       [             2:0]        answer_layers;
  logic       [             3:0]        answer_ports;
  logic                                 hold_valid;
  logic                                 hold_bank;
  cycle_t                               now;
  sym_entry_t [NUM_SYM_TAGS-1:0]        sym_table;
  logic                                 rot_valid;
  re_slot_t                             rot_slot;
  logic                                 egr_valid;
  re_slot_t                             egr_slot;
  logic       [NUM_SYM_TAGS-1:0][K_W:0] ing_expired;
  logic                                 flush_valid;
  sym_tag_t                             flush_tag;
  re_index_t                            flush_k;
  logic                                 abort_out;
  logic       [ 2**SYMIDX_W-1:0]        refused_symbols;

  asd_timing u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sym_strobe(sym_strobe),
      .sym_slot(sym_slot),
      .sym_index(sym_index),
      .regs_tim_cfg(cfg),
      .regs_tim_input_lead(input_lead),
      .regs_tim_enable(enable),
      .regs_tim_abort(soft_abort),
      .tim_regs_commit(commit),
      .tim_regs_idle(idle),
      .tim_regs_live(live),
      .tim_regs_cfg_error(cfg_error_pulse),
      .tim_regs_refused(refused_pulse),
      .tim_regs_desc_miss(desc_miss_pulse),
      .tim_regs_flush(flush_count_pulse),
      .tim_regs_abort(abort_pulse),
      .tim_regs_symbol(symbol_pulse),
      .egr_tim_fatal(fatal),
      .tim_bind_valid(bind_valid),
      .tim_bind_tag(bind_tag),
      .tim_bind_slot(bind_slot),
      .tim_bind_symbol(bind_symbol),
      .fetch_tim_bind_valid(answer_valid),
      .fetch_tim_bind_hit(answer_hit),
      .fetch_tim_bind_bank(answer_bank),
      .fetch_tim_bind_layers(answer_layers),
      .fetch_tim_bind_ports(answer_ports),
      .tim_hold_valid(hold_valid),
      .tim_hold_bank(hold_bank),
      .tim_now(now),
      .tim_sym_table(sym_table),
      .tim_rot_slot_valid(rot_valid),
      .tim_rot_slot(rot_slot),
      .tim_egr_slot_valid(egr_valid),
      .tim_egr_slot(egr_slot),
      .tim_ing_expired(ing_expired),
      .tim_flush_valid(flush_valid),
      .tim_flush_tag(flush_tag),
      .tim_flush_k(flush_k),
      .tim_abort(abort_out),
      .tim_ing_refused(refused_symbols)
  );

  // CHECK BOOKKEEPING
  int unsigned checks = 0;
  int unsigned errors = 0;
  longint cyc;  // cycles since reset release, the expected tim_now

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // BIND RESPONDER
  // Answers every request after a programmable delay of 1 to 31 cycles, or not at all.
  int bind_delay = 1;  // the channel fetch unit answers on the next cycle
  bit bind_silent = 1'b0;
  bit bind_hit = 1'b1;
  bit bind_bank = 1'b0;
  int bind_layers = 4;
  int bind_ports = 8;
  longint answer_at;

  logic answer_due;

  assign answer_due = !bind_silent
      && (bind_valid ? (bind_delay == 1) : (answer_at >= 0 && cyc + 1 == answer_at));

  always @(posedge clk) begin
    answer_valid <= answer_due;
    if (answer_due) begin
      answer_hit    <= bind_hit;
      answer_bank   <= bind_bank;
      answer_layers <= 3'(bind_layers);
      answer_ports  <= 4'(bind_ports);
      answer_at     <= -1;
    end else if (bind_valid && !bind_silent) begin
      answer_at <= cyc + longint'(bind_delay);
    end
  end

  // MODEL STATE
  typedef struct {
    int     tag;
    longint t;
    longint lead;
    longint latency;
    longint pacing;
    int     count;
    int     limit;
    bit     ignored;
    int     seq_base;
    longint seq_long;    // without the 16-bit wrap
    longint decide;
    longint release_at;
    int     slot;
    int     symbol;
    bit     bank;
    bit     miss;
    int     rot_k;
    int     egr_k;
    int     ing_k;
  } model_symbol_t;

  typedef struct {
    bit       active;
    longint   t;
    int       tag;
    int       slot;
    int       symbol;
    sym_cfg_t cfg;
    longint   lead;
    bit       checks_ok;
    bit       reload;
    bit       killed;
    bit       hit;
    bit       bank;
    int       layers;
    int       ports;
  } model_pending_t;

  model_symbol_t symbols[$];
  int num_symbols = 0;
  model_pending_t pending;
  int last_tag = NUM_SYM_TAGS - 1;
  longint next_seq = 0;  // without the 16-bit wrap
  bit model_hold_valid = 1'b0;
  int model_hold_slot = 0;
  bit model_hold_bank = 1'b0;
  bit model_hold_miss = 1'b0;
  int model_hold_layers = 0;
  int model_hold_ports = 0;
  int model_flushes = 0;
  int model_refusals = 0;
  int model_ignored = 0;
  int model_joint_fails = 0;
  int model_seq_cuts = 0;
  bit [2**SYMIDX_W-1:0] model_refused = '0;

  bit exp_refused[longint];
  bit exp_cfg_error[longint];
  bit exp_symbol[longint];
  bit exp_desc_miss[longint];
  bit exp_abort[longint];
  int exp_flush_tag[longint];
  int exp_flush_k[longint];
  int exp_bind_tag[longint];
  int exp_bind_slot[longint];
  int exp_bind_symbol[longint];

  // Spec formulas, in plain 64-bit arithmetic
  function automatic longint offset(longint pacing, longint k);
    return (k * pacing) >>> 16;
  endfunction

  function automatic longint rot_cycle(int index, longint k);
    return symbols[index].t + symbols[index].lead + offset(symbols[index].pacing, k);
  endfunction

  function automatic longint out_cycle(int index, longint k);
    return symbols[index].t + symbols[index].latency + offset(symbols[index].pacing, k);
  endfunction

  function automatic bit visible(int index, longint at);
    return at > symbols[index].decide && at < symbols[index].release_at;
  endfunction

  // Each check reads only some fields of the record it is given.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic longint floor_need(sym_cfg_t c);
    longint path;
    path = (c.layers > 3'd2) ? longint'(c.layers) - 1 : 1;
    return (c.search_mode == SEARCH_KBEST) ? longint'(c.kbest_k) * path : path;
  endfunction

  function automatic bit config_ok(sym_cfg_t c, longint lead);
    longint window;
    longint need;
    bit ok;
    window = longint'(c.latency) - lead;
    need = floor_need(c);
    ok = (c.layers >= 1 && c.layers <= 4) && (c.ports >= 2 && c.ports <= 8)
        && (4'(c.layers) <= c.ports) && (c.group_size != 2'd3)
        && (c.re_count >= 1 && c.re_count <= 3276) && (c.pacing >= 32'h0002_0000)
        && (lead >= 64) && (window >= 192) && (window <= 58554)
        && ((window + 96) * 65536 <= 510 * longint'(c.pacing))
        && (c.search_mode == SEARCH_DF || (c.kbest_k >= 1 && c.kbest_k <= 8))
        && (longint'(c.floor_nodes) >= need) && (c.cap_nodes <= 256)
        && (c.cap_nodes >= c.floor_nodes) && (c.llr_clip >= 1);
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int find_visible_tag(int tag, longint at);
    for (int index = 0; index < num_symbols; index++) begin
      if (symbols[index].tag == tag && visible(index, at)) return index;
    end
    return -1;
  endfunction

  // MODEL EVENTS AT THE END OF A CYCLE
  function automatic void model_strobe(longint at);
    int tag;
    tag = -1;
    model_refused[sym_index] = 1'b1;
    if (pending.active) begin
      model_refusals++;
      exp_refused[at+1] = 1'b1;
      check(!commit, "no commit on a refused strobe");
      return;
    end
    for (int offset_tag = 1; offset_tag <= NUM_SYM_TAGS; offset_tag++) begin
      int candidate;
      candidate = (last_tag + offset_tag) % NUM_SYM_TAGS;
      if (tag < 0 && find_visible_tag(candidate, at) < 0) tag = candidate;
    end
    if (tag < 0) begin
      model_refusals++;
      exp_refused[at+1] = 1'b1;
      check(!commit, "no commit on a refused strobe");
      return;
    end
    check(commit, "commit on an accepted strobe");
    model_refused[sym_index] = 1'b0;
    last_tag = tag;
    pending.active = 1'b1;
    pending.t = at;
    pending.tag = tag;
    pending.slot = int'(sym_slot);
    pending.symbol = int'(sym_index);
    pending.cfg = cfg;
    pending.lead = longint'(input_lead);
    pending.checks_ok = config_ok(cfg, longint'(input_lead));
    pending.reload = !cfg.per_slot || !model_hold_valid || (model_hold_slot != int'(sym_slot));
    pending.killed = 1'b0;
    pending.hit = bind_hit && !bind_silent;
    pending.bank = bind_bank;
    pending.layers = bind_layers;
    pending.ports = bind_ports;
    if (pending.checks_ok && pending.reload) begin
      exp_bind_tag[at+8] = tag;
      exp_bind_slot[at+8] = int'(sym_slot);
      exp_bind_symbol[at+8] = cfg.per_slot ? 0 : int'(sym_index);
    end
  endfunction

  // Joint check on T + 4, against the older symbols in the table on that cycle
  function automatic void model_joint(longint at);
    for (int index = 0; index < num_symbols; index++) begin
      if (visible(
              index, at
          ) && !symbols[index].ignored && symbols[index].limit > 0 &&
              (symbols[index].latency - symbols[index].lead + 96) * 65536 >
              510 * longint'(pending.cfg.pacing)) begin
        pending.checks_ok = 1'b0;
      end
    end
    if (!pending.checks_ok && config_ok(pending.cfg, pending.lead)) model_joint_fails++;
    if (!pending.checks_ok) begin
      exp_bind_tag.delete(pending.t + 8);
      exp_bind_slot.delete(pending.t + 8);
      exp_bind_symbol.delete(pending.t + 8);
    end
  endfunction

  function automatic void model_abort(longint at);
    exp_abort[at+1] = 1'b1;
    for (int index = 0; index < num_symbols; index++) begin
      if (visible(index, at)) symbols[index].limit = 0;
    end
    if (pending.active && pending.t < at) pending.killed = 1'b1;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void model_decide(longint at);
    bit counts_ok;
    bit accepted;
    bit bank;
    bit miss;
    longint first_seq;
    model_symbol_t entry;
    sym_cfg_t c;
    c = pending.cfg;
    first_seq = next_seq;
    counts_ok = 1'b1;
    bank = 1'b0;
    miss = 1'b1;
    if (pending.checks_ok && pending.reload) begin
      bank = pending.bank;
      miss = !pending.hit;
      counts_ok = !pending.hit
          || (pending.layers == int'(c.layers) && pending.ports == int'(c.ports));
    end else if (pending.checks_ok) begin
      bank = model_hold_bank;
      miss = model_hold_miss;
      counts_ok = model_hold_miss
          || (model_hold_layers == int'(c.layers) && model_hold_ports == int'(c.ports));
    end
    accepted = pending.checks_ok && counts_ok;

    // Overlap cut of older symbols, by direct scan over k
    if (accepted && !pending.killed) begin
      longint new_rot;
      longint new_out;
      new_rot = pending.t + pending.lead;
      new_out = pending.t + longint'(c.latency);
      for (int older = 0; older < num_symbols; older++) begin
        if (visible(
                older, at
            ) && symbols[older].release_at != at + 1 && !symbols[older].ignored &&
                symbols[older].limit > 0) begin
          int first_cut;
          first_cut = symbols[older].limit;
          for (int k = 0; k < symbols[older].limit; k++) begin
            if (rot_cycle(
                    older, longint'(k)
                ) > new_rot - 2 || out_cycle(
                    older, longint'(k)
                ) > new_out - 2) begin
              first_cut = k;
              break;
            end
          end
          if (first_cut < symbols[older].limit) begin
            if (symbols[older].seq_long + longint'(first_cut) < first_seq) begin
              first_seq = symbols[older].seq_long + longint'(first_cut);
            end
            symbols[older].limit = first_cut;
            exp_flush_tag[at+1+longint'(symbols[older].tag)] = symbols[older].tag;
            exp_flush_k[at+1+longint'(symbols[older].tag)] = first_cut;
            model_flushes++;
          end
        end
      end
    end

    entry.tag = pending.tag;
    entry.t = pending.t;
    entry.lead = pending.lead;
    entry.latency = longint'(c.latency);
    entry.pacing = longint'(c.pacing);
    entry.count = int'(c.re_count);
    entry.limit = (accepted && !pending.killed) ? int'(c.re_count) : 0;
    entry.ignored = !accepted;
    entry.seq_long = accepted ? first_seq : next_seq;
    if (accepted && first_seq != next_seq) model_seq_cuts++;
    entry.seq_base = int'(entry.seq_long % 65536);
    entry.decide = at;
    entry.release_at = accepted ? pending.t + longint'(c.latency) +
        offset(longint'(c.pacing), longint'(c.re_count) - 1) + 1 : pending.t + IGNORED_HOLD;
    entry.slot = pending.slot;
    entry.symbol = pending.symbol;
    entry.bank = bank;
    entry.miss = miss;
    entry.rot_k = 0;
    entry.egr_k = 0;
    entry.ing_k = 0;
    symbols.push_back(entry);
    num_symbols++;
    if (accepted) next_seq = first_seq + longint'(c.re_count);
    if (!accepted) model_ignored++;

    if (pending.checks_ok && !c.per_slot) begin
      model_hold_valid = 1'b0;
    end else if (pending.checks_ok && pending.reload) begin
      model_hold_valid  = 1'b1;
      model_hold_slot   = pending.slot;
      model_hold_bank   = pending.bank;
      model_hold_miss   = !pending.hit;
      model_hold_layers = pending.layers;
      model_hold_ports  = pending.ports;
    end

    if (accepted) exp_symbol[at+1] = 1'b1;
    else exp_cfg_error[at+1] = 1'b1;
    if (pending.checks_ok && pending.reload && !pending.hit) exp_desc_miss[at+1] = 1'b1;
    pending.active = 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // OUTPUT CHECKS FOR ONE CYCLE
  function automatic void check_outputs(longint at);
    int rot_expected;
    int egr_expected;
    int rot_index;
    int egr_index;
    int rot_k;
    int egr_k;
    rot_expected = 0;
    egr_expected = 0;
    rot_index = -1;
    egr_index = -1;
    rot_k = 0;
    egr_k = 0;

    check(now == cycle_t'(at), $sformatf("tim_now %0d", now));

    for (int index = 0; index < num_symbols; index++) begin
      if (!visible(index, at)) continue;
      if (symbols[index].rot_k < symbols[index].limit) begin
        longint slot_cycle;
        slot_cycle = rot_cycle(index, longint'(symbols[index].rot_k));
        if (slot_cycle < at) $fatal(1, "model passed a rotation slot");
        if (slot_cycle == at) begin
          rot_expected++;
          rot_index = index;
          rot_k = symbols[index].rot_k;
          symbols[index].rot_k++;
        end
      end
      if (symbols[index].egr_k < symbols[index].limit) begin
        longint slot_cycle;
        slot_cycle = out_cycle(index, longint'(symbols[index].egr_k)) - longint'(EGRESS_LEAD);
        if (slot_cycle < at) $fatal(1, "model passed an egress slot");
        if (slot_cycle == at) begin
          egr_expected++;
          egr_index = index;
          egr_k = symbols[index].egr_k;
          symbols[index].egr_k++;
        end
      end
      while (symbols[index].ing_k < symbols[index].limit && rot_cycle(
          index, longint'(symbols[index].ing_k)
      ) - longint'(X_ING) + 1 <= at) begin
        symbols[index].ing_k++;
      end
    end
    if (rot_expected > 1 || egr_expected > 1) $fatal(1, "model puts two slots on one cycle");

    // Slot pulses
    check(rot_valid == (rot_expected == 1), $sformatf("rotation pulse %0b", rot_valid));
    if (rot_valid && rot_expected == 1) begin
      check(
          int'(rot_slot.tag) == symbols[rot_index].tag && int'(rot_slot.k) == rot_k
            && int'(rot_slot.seq) == (symbols[rot_index].seq_base + rot_k) % 65536
            && rot_slot.last == (rot_k + 1 == symbols[rot_index].limit),
          $sformatf(
          "rotation slot tag %0d k %0d seq %0d, expected tag %0d k %0d",
          rot_slot.tag,
          rot_slot.k,
          rot_slot.seq,
          symbols[rot_index].tag,
          rot_k
          ));
    end
    check(egr_valid == (egr_expected == 1), $sformatf("egress pulse %0b", egr_valid));
    if (egr_valid && egr_expected == 1) begin
      check(
          int'(egr_slot.tag) == symbols[egr_index].tag && int'(egr_slot.k) == egr_k
            && int'(egr_slot.seq) == (symbols[egr_index].seq_base + egr_k) % 65536
            && egr_slot.last == (egr_k + 1 == symbols[egr_index].limit),
          $sformatf(
          "egress slot tag %0d k %0d, expected tag %0d k %0d",
          egr_slot.tag,
          egr_slot.k,
          symbols[egr_index].tag,
          egr_k
          ));
    end

    // Symbol table, ingest counts and idle
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      int index;
      index = find_visible_tag(tag, at);
      check(sym_table[tag].valid == (index >= 0) && live[tag] == sym_table[tag].valid, $sformatf(
            "tag %0d valid %0b", tag, sym_table[tag].valid));
      if (index >= 0 && sym_table[tag].valid) begin
        int expired;
        expired = symbols[index].ing_k < symbols[index].limit ? symbols[index].ing_k
            : symbols[index].limit;
        check(int'(sym_table[tag].live_limit) == symbols[index].limit, $sformatf(
              "tag %0d live limit %0d, expected %0d",
              tag,
              sym_table[tag].live_limit,
              symbols[index].limit
              ));
        check(
            sym_table[tag].ignored == symbols[index].ignored
              && longint'(sym_table[tag].strobe_time) == symbols[index].t
              && int'(sym_table[tag].seq_base) == symbols[index].seq_base
              && int'(sym_table[tag].slot) == symbols[index].slot
              && int'(sym_table[tag].symbol) == symbols[index].symbol
              && sym_table[tag].channel_miss == symbols[index].miss
              && (symbols[index].miss || sym_table[tag].bank == symbols[index].bank),
            $sformatf("tag %0d entry fields", tag));
        check(int'(ing_expired[tag]) == expired, $sformatf(
              "tag %0d ingest expired %0d, expected %0d", tag, ing_expired[tag], expired));
      end else begin
        check(ing_expired[tag] == '0, $sformatf("tag %0d ingest count while free", tag));
      end
    end
    check(idle == (!pending.active && (find_visible_tag(0, at) < 0) && (find_visible_tag(1, at
          ) < 0) && (find_visible_tag(2, at) < 0) && (find_visible_tag(3, at) < 0)), "idle");
    check(hold_valid == model_hold_valid && (!hold_valid || hold_bank == model_hold_bank),
          "held slot load");
    check(refused_symbols == model_refused, $sformatf("refused symbol indices %h", refused_symbols
          ));

    // Event pulses
    check(refused_pulse == exp_refused.exists(at), "refused pulse");
    check(cfg_error_pulse == exp_cfg_error.exists(at), "configuration error pulse");
    check(symbol_pulse == exp_symbol.exists(at), "symbol pulse");
    check(desc_miss_pulse == exp_desc_miss.exists(at), "descriptor miss pulse");
    check(abort_out == exp_abort.exists(at) && abort_pulse == abort_out, "abort pulse");
    check(flush_valid == exp_flush_tag.exists(at) && flush_count_pulse == flush_valid,
          "flush pulse");
    if (flush_valid && exp_flush_tag.exists(at)) begin
      check(int'(flush_tag) == exp_flush_tag[at] && int'(flush_k) == exp_flush_k[at], $sformatf(
            "flush tag %0d k %0d, expected %0d %0d",
            flush_tag,
            flush_k,
            exp_flush_tag[at],
            exp_flush_k[at]
            ));
    end
    check(bind_valid == exp_bind_tag.exists(at), "bind request");
    if (bind_valid && exp_bind_tag.exists(at)) begin
      check(
          int'(bind_tag) == exp_bind_tag[at] && int'(bind_slot) == exp_bind_slot[at]
            && int'(bind_symbol) == exp_bind_symbol[at],
          "bind request fields");
    end
  endfunction

  // MODEL CLOCK
  always @(posedge clk) begin
    if (model_on) begin
      check_outputs(cyc);
      if (pending.active && pending.t + 4 == cyc) model_joint(cyc);
      if (soft_abort || fatal) model_abort(cyc);
      if (sym_strobe && enable) model_strobe(cyc);
      else check(!commit, "no commit without a strobe");
      if (pending.active && pending.t + CHECK_CYCLES == cyc) model_decide(cyc);
      cyc <= cyc + 1;
      if (cyc > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog");
    end
  end

  // STIMULUS HELPERS
  function automatic sym_cfg_t default_cfg();
    sym_cfg_t c;
    c = '0;
    c.layers = 3'd4;
    c.ports = 4'd8;
    c.mods = {MOD_QAM256, MOD_QAM256, MOD_QAM256, MOD_QAM256};
    c.per_slot = 1'b0;
    c.group_size = GROUP_12;
    c.re_count = 13'(MAX_RE);
    c.latency = 16'(L_DEFAULT);
    c.pacing = P_DEFAULT;
    c.search_mode = SEARCH_DF;
    c.kbest_k = 4'd4;
    c.allowance = 9'd84;
    c.floor_nodes = 9'd16;
    c.cap_nodes = 9'd256;
    c.window = 8'd32;
    c.share_shift = 4'd3;
    c.carry_over = 1'b1;
    c.llr_scale = 8'h10;
    c.llr_clip = 7'd127;
    c.search_clip = 8'h80;
    c.bit_order = 2'd0;
    return c;
  endfunction

  // Drive a strobe during cycle `at`. The caller's next input change lands on at + 2, after the
  // configuration snapshot.
  task automatic strobe_at(longint at, logic [SLOT_W-1:0] slot, logic [SYMIDX_W-1:0] index);
    while (cyc + 1 < at) @(posedge clk);
    if (cyc + 1 != at) $fatal(1, "strobe at %0d is in the past", at);
    sym_strobe <= 1'b1;
    sym_slot   <= slot;
    sym_index  <= index;
    @(posedge clk);
    sym_strobe <= 1'b0;
    @(posedge clk);
  endtask

  task automatic strobe_and_abort_at(longint at, logic [SLOT_W-1:0] slot,
                                     logic [SYMIDX_W-1:0] index);
    while (cyc + 1 < at) @(posedge clk);
    sym_strobe <= 1'b1;
    sym_slot   <= slot;
    sym_index  <= index;
    soft_abort <= 1'b1;
    @(posedge clk);
    sym_strobe <= 1'b0;
    soft_abort <= 1'b0;
    @(posedge clk);
  endtask

  // The bind responder reads its settings when it answers, so keep them until then.
  task automatic settle_bind();
    repeat (int'(CHECK_CYCLES)) @(posedge clk);
  endtask

  task automatic abort_at(longint at, bit is_fatal);
    while (cyc + 1 < at) @(posedge clk);
    if (is_fatal) fatal <= 1'b1;
    else soft_abort <= 1'b1;
    @(posedge clk);
    fatal <= 1'b0;
    soft_abort <= 1'b0;
  endtask

  task automatic wait_until(longint at);
    while (cyc + 1 < at) @(posedge clk);
  endtask

  function automatic bit model_idle(longint at);
    if (pending.active) return 1'b0;
    for (int index = 0; index < num_symbols; index++) begin
      if (at < symbols[index].release_at) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_idle();
    while (!model_idle(cyc)) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Number of REs of model symbol `index` that left on the rotation and egress timelines
  function automatic int slots_done(int index);
    return symbols[index].egr_k;
  endfunction

  // Reset of the model together with the DUT
  function automatic void model_reset();
    pending.active = 1'b0;
    last_tag = NUM_SYM_TAGS - 1;
    next_seq = 0;
    model_hold_valid = 1'b0;
    model_refused = '0;
    symbols.delete();
    num_symbols = 0;
    exp_refused.delete();
    exp_cfg_error.delete();
    exp_symbol.delete();
    exp_desc_miss.delete();
    exp_abort.delete();
    exp_flush_tag.delete();
    exp_flush_k.delete();
    exp_bind_tag.delete();
    exp_bind_slot.delete();
    exp_bind_symbol.delete();
  endfunction

  // RANDOM PHASE
  // Configuration and bind settings change only when the previous check is over, because the
  // model reads them at the strobe and the responder when it answers.
  function automatic int unsigned below(int unsigned range);
    return $urandom % range;
  endfunction

  function automatic sym_cfg_t random_cfg(longint lead);
    sym_cfg_t c;
    longint   window_max;
    longint   window;
    c = default_cfg();
    c.pacing = 32'h0002_0000 + ($urandom % 32'h0006_0000);
    if ($urandom % 20 == 0) c.pacing = 32'h0001_F000;
    c.re_count = 13'(1 + $urandom % MAX_RE);
    window_max = (510 * longint'(c.pacing)) / 65536 - 96;
    window = 192 + longint'(below(32'(window_max - 192 + 1)));
    if ($urandom % 20 == 0) window = window_max + 1;
    c.latency = 16'(lead + window);
    c.per_slot = ($urandom % 4 == 0);
    c.search_mode = ($urandom % 2 == 0) ? SEARCH_DF : SEARCH_KBEST;
    c.layers = 3'(1 + $urandom % 4);
    c.ports = 4'(c.layers) + 4'($urandom % (9 - 32'(c.layers)));
    if (c.ports < 4'd2) c.ports = 4'd2;
    c.kbest_k = 4'(1 + $urandom % 8);
    c.floor_nodes = 9'(floor_need(c) + longint'(below(8)));
    if ($urandom % 20 == 0) c.floor_nodes = 9'(floor_need(c) - 1);
    if ($urandom % 20 == 0) c.llr_clip = 7'd0;
    return c;
  endfunction

  task automatic random_phase(int count);
    longint at;
    longint lead;
    longint previous;
    int slot;
    int symbol;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 20261;
    void'($urandom(seed));
    wait_idle();
    enable <= 1'b0;
    @(posedge clk);
    lead = 64 + longint'(below(200));
    input_lead <= LAT_W'(lead);
    enable <= 1'b1;
    @(posedge clk);
    at = cyc + 10;
    previous = -1000;
    slot = 20;
    symbol = 0;
    for (int strobe = 0; strobe < count; strobe++) begin
      longint spacing;
      wait_until(at);
      if (at - previous > 50) begin
        sym_cfg_t next_cfg;
        next_cfg = random_cfg(lead);
        cfg <= next_cfg;
        bind_hit = (below(5) != 0);
        bind_bank = 1'(below(2));
        bind_delay = 1 + int'(below(31));
        bind_layers = int'(next_cfg.layers);
        bind_ports = int'(next_cfg.ports);
        if (below(10) == 0) bind_ports = 2;
      end
      previous = at;
      strobe_at(at, SLOT_W'(slot), SYMIDX_W'(symbol));
      symbol = (symbol + 1) % 14;
      if (symbol == 0) slot++;
      case ($urandom % 8)
        0: spacing = 20 + longint'(below(40));
        1: spacing = 100 + longint'(below(2000));
        default: spacing = 9000 + longint'(below(5000));
      endcase
      if (below(8) == 0) abort_at(at + 3 + longint'(below(32'(spacing - 4))), 1'b0);
      at += spacing;
    end
    wait_idle();
  endtask

  // SCENARIOS
  int random_strobes;
  longint base;
  int first_symbol;
  int flushes_before;
  int refusals_before;
  int ignored_before;
  longint sweep_leads[4] = '{128, 64, 100, 300};
  int floor_layers[3] = '{1, 2, 4};
  longint nr_spacing[14] = '{
      12054,
      11880,
      11881,
      11880,
      11881,
      11880,
      11881,
      11880,
      11881,
      11880,
      11881,
      11880,
      11881,
      11880
  };

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    model_on = 1'b0;
    cyc = 0;
    answer_at = -1;
    sym_strobe = 1'b0;
    sym_slot = '0;
    sym_index = '0;
    cfg = default_cfg();
    input_lead = LAT_W'(F_DEFAULT);
    enable = 1'b0;
    soft_abort = 1'b0;
    fatal = 1'b0;
    answer_valid = 1'b0;
    answer_hit = 1'b0;
    answer_bank = 1'b0;
    answer_layers = '0;
    answer_ports = '0;
    pending.active = 1'b0;

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    model_on = 1'b1;
    @(posedge clk);

    // A strobe while disabled has no effect
    strobe_at(cyc + 5, SLOT_W'(0), SYMIDX_W'(0));
    check(num_symbols == 0 && !pending.active, "strobe while disabled");
    enable <= 1'b1;
    @(posedge clk);

    // Exact slots for several L and P
    begin
      sym_cfg_t sweep[4];
      sweep[0] = default_cfg();
      sweep[1] = default_cfg();
      sweep[1].pacing = 32'h0002_0000;
      sweep[1].latency = 16'd400;
      sweep[1].re_count = 13'd700;
      sweep[2] = default_cfg();
      sweep[2].pacing = 32'h0002_5555;
      sweep[2].latency = 16'd700;
      sweep[2].re_count = 13'd1000;
      sweep[3] = default_cfg();
      sweep[3].pacing = 32'h0007_1999;
      sweep[3].latency = 16'd2000;
      sweep[3].re_count = 13'd300;
      for (int run = 0; run < 4; run++) begin
        enable <= 1'b0;
        @(posedge clk);
        cfg <= sweep[run];
        input_lead <= LAT_W'(sweep_leads[run]);
        enable <= 1'b1;
        @(posedge clk);
        first_symbol = num_symbols;
        strobe_at(cyc + 3, SLOT_W'(1), SYMIDX_W'(run));
        wait_idle();
        check(
            symbols[first_symbol].rot_k == int'(sweep[run].re_count)
              && symbols[first_symbol].egr_k == int'(sweep[run].re_count),
            $sformatf("sweep %0d left every RE", run));
      end
    end

    // NR strobe spacing at the default pacing, no flush expected
    enable <= 1'b0;
    @(posedge clk);
    cfg <= default_cfg();
    input_lead <= LAT_W'(F_DEFAULT);
    enable <= 1'b1;
    @(posedge clk);
    flushes_before = model_flushes;
    first_symbol = num_symbols;
    base = cyc + 10;
    for (int symbol = 0; symbol < 15; symbol++) begin
      strobe_at(base, SLOT_W'(2 + symbol / 14), SYMIDX_W'(symbol % 14));
      base += nr_spacing[symbol%14];
    end
    wait_idle();
    check(model_flushes == flushes_before, "NR spacing gives no overlap flush");
    for (int index = first_symbol; index < num_symbols; index++) begin
      check(slots_done(index) == MAX_RE, $sformatf(
            "NR symbol %0d left every RE", index - first_symbol));
    end

    // Early strobe and a lowered L, both cut the older symbol
    flushes_before = model_flushes;
    first_symbol = num_symbols;
    base = cyc + 10;
    strobe_at(base, SLOT_W'(3), SYMIDX_W'(0));
    strobe_at(base + 11000, SLOT_W'(3), SYMIDX_W'(1));
    cfg.latency <= 16'd600;
    strobe_at(base + 11000 + 11880, SLOT_W'(3), SYMIDX_W'(2));
    cfg <= default_cfg();
    wait_idle();
    check(model_flushes == flushes_before + 2, "two overlap flushes");
    check(symbols[first_symbol].limit == 3035, $sformatf(
          "early strobe cuts at k %0d", symbols[first_symbol].limit));
    check(symbols[first_symbol+1].limit == 3160, $sformatf(
          "lowered L cuts at k %0d", symbols[first_symbol+1].limit));
    check(symbols[first_symbol+2].egr_k == MAX_RE, "symbol after the cuts is whole");
    check(
        symbols[first_symbol+1].seq_long == symbols[first_symbol].seq_long + 3035
            && symbols[first_symbol+2].seq_long == symbols[first_symbol+1].seq_long + 3160,
        "each cutting symbol is numbered from the first RE it cuts");

    // Joint check: a symbol paced at 2.0 is ignored while one with W = 3,000 at P = 8.0 runs
    ignored_before = model_ignored;
    first_symbol = num_symbols;
    base = cyc + 10;
    cfg.pacing   <= 32'h0008_0000;
    cfg.re_count <= 13'd500;
    cfg.latency  <= 16'(F_DEFAULT + 3000);
    strobe_at(base, SLOT_W'(6), SYMIDX_W'(0));
    cfg <= default_cfg();
    cfg.pacing <= 32'h0002_0000;
    cfg.latency <= 16'(F_DEFAULT + 500);
    strobe_at(base + 3000, SLOT_W'(6), SYMIDX_W'(1));
    strobe_at(base + 7300, SLOT_W'(6), SYMIDX_W'(2));
    cfg <= default_cfg();
    wait_idle();
    check(model_ignored == ignored_before + 1 && symbols[first_symbol+1].ignored,
          "joint check ignores the strobe paced below the running symbol");
    check(symbols[first_symbol].egr_k == 500 && symbols[first_symbol+2].egr_k == MAX_RE,
          "symbols around the ignored strobe are whole");

    // Strobe gap at the last RE of the older symbol
    // The gaps step one cycle at a time across the older symbol's last RE. Only the first gap
    // cuts it, and at the others the first overlapped k equals the live limit, so no flush is due.
    begin
      longint last_offset;
      longint past_offset;
      int boundary_flushes;
      last_offset = offset(longint'(P_DEFAULT), longint'(MAX_RE) - 1);
      past_offset = offset(longint'(P_DEFAULT), longint'(MAX_RE));
      flushes_before = model_flushes;
      boundary_flushes = 0;
      for (longint gap = last_offset + 1; gap <= past_offset + 2; gap++) begin
        first_symbol = num_symbols;
        base = cyc + 10;
        strobe_at(base, SLOT_W'(10), SYMIDX_W'(0));
        strobe_at(base + gap, SLOT_W'(10), SYMIDX_W'(1));
        wait_idle();
        if (symbols[first_symbol].limit < MAX_RE) boundary_flushes++;
        check(symbols[first_symbol+1].egr_k == MAX_RE, $sformatf(
              "symbol after a gap of %0d is whole", gap));
      end
      check(boundary_flushes == 1 && model_flushes == flushes_before + 1,
            "one flush across the last-RE gaps");
    end

    // Ignored strobes while a symbol runs: a bad pacing, then a bank count mismatch
    ignored_before = model_ignored;
    first_symbol = num_symbols;
    base = cyc + 10;
    strobe_at(base, SLOT_W'(4), SYMIDX_W'(0));
    cfg.pacing <= 32'h0001_FFFF;
    strobe_at(base + 3000, SLOT_W'(4), SYMIDX_W'(1));
    cfg <= default_cfg();
    bind_layers = 2;
    strobe_at(base + 6000, SLOT_W'(4), SYMIDX_W'(2));
    settle_bind();
    bind_layers = 4;
    bind_hit = 1'b0;
    strobe_at(base + 11880, SLOT_W'(4), SYMIDX_W'(3));
    settle_bind();
    bind_hit = 1'b1;
    wait_idle();
    check(model_ignored == ignored_before + 2, "two ignored strobes");
    check(symbols[first_symbol].egr_k == MAX_RE, "symbol under ignored strobes is whole");
    check(symbols[first_symbol+3].miss && symbols[first_symbol+3].egr_k == MAX_RE,
          "descriptor miss keeps the timeline");

    // Refusals: a strobe during a check, then four symbols that fill the table
    refusals_before = model_refusals;
    base = cyc + 10;
    strobe_at(base, SLOT_W'(5), SYMIDX_W'(0));
    strobe_at(base + 48, SLOT_W'(5), SYMIDX_W'(1));
    strobe_at(base + 49 + 100, SLOT_W'(5), SYMIDX_W'(2));
    strobe_at(base + 49 + 200, SLOT_W'(5), SYMIDX_W'(3));
    strobe_at(base + 49 + 300, SLOT_W'(5), SYMIDX_W'(4));
    strobe_at(base + 49 + 400, SLOT_W'(5), SYMIDX_W'(5));
    wait_idle();
    check(model_refusals == refusals_before + 2, "refused strobes");

    // Software abort in mid-symbol, then a whole symbol
    first_symbol = num_symbols;
    base = cyc + 10;
    strobe_at(base, SLOT_W'(6), SYMIDX_W'(0));

    // RE 1,344 rotates on base + 128 + 4,872, the cycle after the abort.
    abort_at(base + 128 + 4872 - 1, 1'b0);
    strobe_at(base + 5100, SLOT_W'(6), SYMIDX_W'(1));
    wait_idle();
    check(symbols[first_symbol].limit == 0 && symbols[first_symbol].egr_k < MAX_RE,
          "abort stops the symbol");
    check(symbols[first_symbol+1].egr_k == MAX_RE, "symbol after the abort is whole");

    // Fatal abort during a check, and a strobe on the abort cycle
    first_symbol = num_symbols;
    base = cyc + 10;
    strobe_at(base, SLOT_W'(7), SYMIDX_W'(0));
    abort_at(base + 20, 1'b1);
    strobe_at(base + 100, SLOT_W'(7), SYMIDX_W'(1));
    strobe_and_abort_at(base + 100 + 60, SLOT_W'(7), SYMIDX_W'(2));
    wait_idle();
    check(symbols[first_symbol].limit == 0 && !symbols[first_symbol].ignored,
          "abort kills a symbol in its check");
    check(symbols[first_symbol+2].egr_k == MAX_RE, "strobe on the abort cycle is whole");

    // Per-slot binding with an ignored symbol 0
    cfg.per_slot <= 1'b1;
    cfg.llr_clip <= 7'd0;
    @(posedge clk);
    first_symbol = num_symbols;
    base = cyc + 10;
    bind_bank = 1'b1;
    strobe_at(base, SLOT_W'(8), SYMIDX_W'(0));
    cfg.llr_clip <= 7'd127;
    strobe_at(base + 12054, SLOT_W'(8), SYMIDX_W'(1));
    settle_bind();
    bind_bank = 1'b0;
    strobe_at(base + 12054 + 11880, SLOT_W'(8), SYMIDX_W'(2));
    abort_at(base + 12054 + 11880 + 4000, 1'b0);
    strobe_at(base + 12054 + 2 * 11880, SLOT_W'(8), SYMIDX_W'(3));
    strobe_at(base + 12054 + 3 * 11880, SLOT_W'(9), SYMIDX_W'(0));
    wait_idle();
    check(symbols[first_symbol].ignored, "per-slot symbol 0 ignored");
    check(
        symbols[first_symbol+1].bank && symbols[first_symbol+2].bank
          && symbols[first_symbol+3].bank,
        "slot load is bank 1 through the abort");
    check(!symbols[first_symbol+4].bank, "next slot reloads");

    // Bind request without an answer
    // The checker flags the missing answer, so its assertion is off until the next request has
    // restarted its count.
    first_symbol = num_symbols;
    base = cyc + 10;
    cfg <= default_cfg();
    @(posedge clk);
    $assertoff(0, tb_timing.u_dut.u_asd_timing_chk.a_bind_answer_in_time);
    bind_silent = 1'b1;
    strobe_at(base, SLOT_W'(12), SYMIDX_W'(0));
    settle_bind();
    bind_silent = 1'b0;
    strobe_at(base + 12054, SLOT_W'(12), SYMIDX_W'(1));
    settle_bind();
    $asserton(0, tb_timing.u_dut.u_asd_timing_chk.a_bind_answer_in_time);
    wait_idle();
    check(
        !symbols[first_symbol].ignored && symbols[first_symbol].miss
            && symbols[first_symbol].egr_k == MAX_RE,
        "unanswered bind is a descriptor miss that keeps every slot");
    check(!symbols[first_symbol+1].miss && symbols[first_symbol+1].egr_k == MAX_RE,
          "symbol after the unanswered bind binds its own load");

    // Search window at the reorder-buffer reuse bound, then one past it
    first_symbol = num_symbols;
    base = cyc + 10;
    cfg.pacing   <= 32'h0073_0081;
    cfg.re_count <= 13'd20;
    cfg.latency  <= 16'(F_DEFAULT + 58554);
    strobe_at(base, SLOT_W'(13), SYMIDX_W'(0));
    cfg.latency <= 16'(F_DEFAULT + 58555);
    strobe_at(base + 100, SLOT_W'(13), SYMIDX_W'(1));
    cfg <= default_cfg();
    wait_idle();
    check(!symbols[first_symbol].ignored && symbols[first_symbol].egr_k == 20,
          "window of 58,554 accepted");
    check(symbols[first_symbol+1].ignored, "window of 58,555 ignored");

    // Floor at the need of one, two and four layers in both modes, then one node below it
    foreach (floor_layers[layer_index]) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int below_need = 0; below_need < 2; below_need++) begin
          sym_cfg_t floor_cfg;
          longint   need;
          floor_cfg = default_cfg();
          floor_cfg.layers = 3'(floor_layers[layer_index]);
          floor_cfg.search_mode = (mode == 0) ? SEARCH_DF : SEARCH_KBEST;
          floor_cfg.kbest_k = 4'd3;
          floor_cfg.re_count = 13'd40;
          need = (mode == 0) ? 1 : 3;
          if (floor_layers[layer_index] > 2) need *= longint'(floor_layers[layer_index]) - 1;
          floor_cfg.floor_nodes = 9'(need - longint'(below_need));
          cfg <= floor_cfg;
          bind_layers = floor_layers[layer_index];
          @(posedge clk);
          first_symbol = num_symbols;
          strobe_at(cyc + 3, SLOT_W'(14), SYMIDX_W'(4 * layer_index + 2 * mode + below_need));
          settle_bind();
          wait_idle();
          check(symbols[first_symbol].ignored == (below_need == 1), $sformatf(
                "floor %0d with %0d layers in mode %0d",
                floor_cfg.floor_nodes,
                floor_layers[layer_index],
                mode
                ));
        end
      end
    end
    cfg <= default_cfg();

    // Cap at one path and one node below it, then at 256 and one above it
    for (int cap_index = 0; cap_index < 4; cap_index++) begin
      sym_cfg_t cap_cfg;
      cap_cfg = default_cfg();
      cap_cfg.re_count = 13'd40;
      if (cap_index < 2) cap_cfg.floor_nodes = 9'd3;
      cap_cfg.cap_nodes = (cap_index < 2) ? 9'(3 - cap_index) : 9'(256 + cap_index - 2);
      cfg <= cap_cfg;
      bind_layers = 4;
      @(posedge clk);
      first_symbol = num_symbols;
      strobe_at(cyc + 3, SLOT_W'(15), SYMIDX_W'(cap_index));
      settle_bind();
      wait_idle();
      check(symbols[first_symbol].ignored == (cap_index % 2 == 1), $sformatf(
            "cap %0d with floor %0d", cap_cfg.cap_nodes, cap_cfg.floor_nodes));
    end
    cfg <= default_cfg();
    bind_layers = 4;

    // Random strobes, configurations, bind answers and aborts on a fixed seed
    if (!$value$plusargs("random=%d", random_strobes)) random_strobes = 40;
    random_phase(random_strobes);

    $display("model: %0d symbols, %0d flushes, %0d ignored, %0d refused", num_symbols,
             model_flushes, model_ignored, model_refusals);
    $display("model: %0d symbols numbered from a cut RE, %0d failed the joint check alone",
             model_seq_cuts, model_joint_fails);

    // Reset in mid-symbol, then a strobe on the first cycle after reset
    cfg <= default_cfg();
    input_lead <= LAT_W'(F_DEFAULT);
    bind_delay = 1;
    bind_hit = 1'b1;
    bind_bank = 1'b0;
    bind_layers = 4;
    bind_ports = 8;
    @(posedge clk);
    base = cyc + 10;
    strobe_at(base, SLOT_W'(40), SYMIDX_W'(0));
    wait_until(base + 3000);
    @(posedge clk);
    #1 rst_n = 1'b0;
    model_on = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    sym_strobe <= 1'b1;
    sym_slot   <= SLOT_W'(41);
    sym_index  <= SYMIDX_W'(0);
    @(posedge clk);
    #1 rst_n = 1'b1;
    model_on = 1'b1;
    cyc = 0;
    @(posedge clk);
    sym_strobe <= 1'b0;
    @(posedge clk);
    wait_idle();
    check(num_symbols == 1 && symbols[0].t == 0 && symbols[0].egr_k == MAX_RE,
          "strobe on the first cycle after reset is whole");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
