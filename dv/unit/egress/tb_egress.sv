// Unit test of asd_egress: output cycles, reorder-buffer hits and misses, FIFO overflow.
module tb_egress;
  import asd_pkg::*;

  localparam int FIFO_DEPTH = EGRESS_FIFO_DEPTH;
  localparam int KEEP_W = AXI_DATA_W / 8;
  localparam int USER_W = 1 + SYMIDX_W + K_W;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint LEAD = longint'(EGRESS_LEAD);

  typedef enum int {
    SOURCE_LLR,
    SOURCE_LLR_ERASURE,
    SOURCE_ROT,
    SOURCE_DISP,
    SOURCE_NONE
  } source_e;

  typedef struct {
    int seq;
    int tag;
    int k;
    bit last;
    longint out_cycle;
    bit read;
    source_e source;
    longint write_cycle;
    logic [AXI_DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
  } re_t;

  typedef struct {
    int tag;
    longint first;
    longint last;
  } window_t;

  typedef struct {
    int index;
    logic [AXI_DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic [USER_W-1:0] user;
    bit last;
    longint out_cycle;
  } word_t;

  // DUT
  logic clk;
  logic rst_n;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic tim_abort;
  logic tim_egr_slot_valid;
  re_slot_t tim_egr_slot;
  logic llr_egr_word_valid;
  llr_word_t llr_egr_word;
  logic rot_egr_erase_valid;
  erasure_t rot_egr_erase;
  logic disp_egr_erase_valid;
  erasure_t disp_egr_erase;
  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [AXI_DATA_W-1:0] m_axis_llr_tdata;
  logic [KEEP_W-1:0] m_axis_llr_tkeep;
  logic [USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic egr_tim_fatal;
  logic egr_regs_word;
  logic egr_regs_erasure;
  logic egr_regs_drop;
  logic egr_regs_fatal;

  asd_egress u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tim_sym_table       (tim_sym_table),
      .tim_abort           (tim_abort),
      .tim_egr_slot_valid  (tim_egr_slot_valid),
      .tim_egr_slot        (tim_egr_slot),
      .llr_egr_word_valid  (llr_egr_word_valid),
      .llr_egr_word        (llr_egr_word),
      .rot_egr_erase_valid (rot_egr_erase_valid),
      .rot_egr_erase       (rot_egr_erase),
      .disp_egr_erase_valid(disp_egr_erase_valid),
      .disp_egr_erase      (disp_egr_erase),
      .m_axis_llr_tvalid   (m_axis_llr_tvalid),
      .m_axis_llr_tready   (m_axis_llr_tready),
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

  // READ-FIRST RAMS
  // The behavioural RAM returns a random word for an address written on the read cycle, and
  // that word almost never holds the read's seq, so a read would miss without the rewrite rule.
  // The testbench forces the word held before the write for that one read instead, so that a
  // read which the rule turns into a miss would hit on its own record. The force is released on
  // the next edge, and the register keeps the word until the RAM writes it on that edge.
  localparam int RECORD_W = SEQ_W + 1 + KEEP_W + AXI_DATA_W;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_read_first
    logic [RECORD_W-1:0] held;
    int own_reads;  // forced words that hold the read's seq

    initial begin
      bit forced;
      forced = 1'b0;
      own_reads = 0;
      forever begin
        @(posedge clk);
        if (forced) begin
          if (u_dut.bank_rdata[bank] !== held)
            fail($sformatf("bank %0d: forced word not read", bank));
          release u_dut.g_bank[bank].u_ram.g_array.rdata_q;
          forced = 1'b0;
        end
        if (u_dut.g_bank[bank].u_ram.re && u_dut.g_bank[bank].u_ram.we &&
            u_dut.g_bank[bank].u_ram.raddr == u_dut.g_bank[bank].u_ram.waddr) begin
          held = u_dut.g_bank[bank].u_ram.g_array.mem_q[u_dut.g_bank[bank].u_ram.raddr];
          force u_dut.g_bank[bank].u_ram.g_array.rdata_q = held;
          forced = 1'b1;
          if (held[RECORD_W-1-:SEQ_W] === tim_egr_slot.seq) own_reads++;
        end
      end
    end
  end

  logic [SEQ_W-1:0] rot_held;
  int rot_own_reads;

  initial begin
    bit forced;
    forced = 1'b0;
    rot_own_reads = 0;
    forever begin
      @(posedge clk);
      if (forced) begin
        if (u_dut.rot_rdata !== rot_held) fail("rotation RAM: forced word not read");
        release u_dut.u_rot_ram.g_array.rdata_q;
        forced = 1'b0;
      end
      if (u_dut.u_rot_ram.re && u_dut.u_rot_ram.we &&
          u_dut.u_rot_ram.raddr == u_dut.u_rot_ram.waddr) begin
        rot_held = u_dut.u_rot_ram.g_array.mem_q[u_dut.u_rot_ram.raddr];
        force u_dut.u_rot_ram.g_array.rdata_q = rot_held;
        forced = 1'b1;
        if (rot_held === tim_egr_slot.seq) rot_own_reads++;
      end
    end
  end

  logic [SEQ_W-1:0] disp_held;
  int disp_own_reads;

  initial begin
    bit forced;
    forced = 1'b0;
    disp_own_reads = 0;
    forever begin
      @(posedge clk);
      if (forced) begin
        if (u_dut.disp_rdata !== disp_held) fail("dispatcher RAM: forced word not read");
        release u_dut.u_disp_ram.g_array.rdata_q;
        forced = 1'b0;
      end
      if (u_dut.u_disp_ram.re && u_dut.u_disp_ram.we &&
          u_dut.u_disp_ram.raddr == u_dut.u_disp_ram.waddr) begin
        disp_held = u_dut.u_disp_ram.g_array.mem_q[u_dut.u_disp_ram.raddr];
        force u_dut.u_disp_ram.g_array.rdata_q = disp_held;
        forced = 1'b1;
        if (disp_held === tim_egr_slot.seq) disp_own_reads++;
      end
    end
  end

  function automatic int own_record_reads();
    return g_bank_read_first[0].own_reads + g_bank_read_first[1].own_reads + rot_own_reads +
        disp_own_reads;
  endfunction

  // PLAN OF ONE RUN
  re_t plan[$];
  int slot_at[longint];
  int word_at[longint];
  int rot_at[longint];
  int disp_at[longint];
  bit abort_at[longint];
  window_t tag_down[$];  // cycles on which a tag's table entry is not valid
  bit ready_low[longint];
  bit ready_random;
  longint end_cycle;
  sym_cfg_t cfg_of_tag[NUM_SYM_TAGS];
  int symbol_of_tag[NUM_SYM_TAGS];

  int checks;
  int errors;
  int total_drops;
  int total_fatals;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  function automatic logic [KEEP_W-1:0] layout_keep(input sym_tag_t tag);
    int used;
    used = 0;
    for (int layer = 0; layer < int'(cfg_of_tag[tag].layers); layer++) begin
      used += 2 * (int'(cfg_of_tag[tag].mods[layer]) + 1);
    end
    return (used == KEEP_W) ? '1 : ((KEEP_W'(1) << used) - 1'b1);
  endfunction

  task automatic clear_plan();
    plan.delete();
    slot_at.delete();
    word_at.delete();
    rot_at.delete();
    disp_at.delete();
    abort_at.delete();
    tag_down.delete();
    ready_low.delete();
    ready_random = 1'b0;
    end_cycle = 0;
  endtask

  task automatic set_tag(input sym_tag_t tag, input logic [2:0] layers, input int mods_code,
                         input int symbol);
    cfg_of_tag[tag] = '0;
    cfg_of_tag[tag].layers = layers;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      cfg_of_tag[tag].mods[layer] = mod_e'((mods_code >> (2 * layer)) & 3);
    end
    symbol_of_tag[tag] = symbol;
  endtask

  // Adds a symbol's REs with their output slots and returns the first plan index.
  function automatic int add_symbol(input int tag, input longint strobe, input int latency,
                                    input int pacing, input int count, input int seq_base);
    int first;
    first = plan.size();
    for (int k = 0; k < count; k++) begin
      re_t re;
      re.seq = (seq_base + k) % 65536;
      re.tag = tag;
      re.k = k;
      re.last = (k == count - 1);
      re.out_cycle = strobe + longint'(latency) + ((longint'(k) * pacing) >> 16);
      re.read = 1'b1;
      re.source = SOURCE_NONE;
      re.write_cycle = -1;
      for (int word = 0; word < AXI_DATA_W / 32; word++) re.data[32*word+:32] = $urandom;
      re.keep = layout_keep(2'(tag));
      for (int n = 0; n < KEEP_W; n++) if (!re.keep[n]) re.data[8*n+:8] = 8'h00;
      plan.push_back(re);
      slot_at[re.out_cycle-LEAD] = plan.size() - 1;
      if (re.out_cycle + 400 > end_cycle) end_cycle = re.out_cycle + 400;
    end
    return first;
  endfunction

  // Earliest write that cannot overwrite the entry of the RE 512 places earlier before its read
  function automatic longint earliest_write(input int index);
    for (int other = 0; other < plan.size(); other++) begin
      if (plan[other].seq == (plan[index].seq + 65536 - ROB_DEPTH) % 65536 && plan[other].read) begin
        return plan[other].out_cycle - LEAD + 1;
      end
    end
    return 0;
  endfunction

  // Places a write on a free cycle of its source within [low, high], or fails the plan.
  task automatic place_write(input int index, input source_e source, input longint low,
                             input longint high);
    longint start;
    longint cycle;
    if (low < earliest_write(index)) low = earliest_write(index);
    if (high < low) $fatal(1, "no room for the write of plan entry %0d", index);
    start = low + longint'($urandom_range(32'(high - low)));
    for (longint step = 0; step <= high - low; step++) begin
      cycle = low + (start - low + step) % (high - low + 1);
      if (source == SOURCE_ROT && !rot_at.exists(cycle)) begin
        rot_at[cycle] = index;
        break;
      end
      if (source == SOURCE_DISP && !disp_at.exists(cycle)) begin
        disp_at[cycle] = index;
        break;
      end
      if ((source == SOURCE_LLR || source == SOURCE_LLR_ERASURE) && !word_at.exists(cycle)) begin
        word_at[cycle] = index;
        break;
      end
      if (step == high - low) $fatal(1, "no free cycle for the write of plan entry %0d", index);
    end
    plan[index].source = source;
    plan[index].write_cycle = cycle;
  endtask

  // Puts a write on exactly one cycle, outside the rules that place_write keeps.
  task automatic put_write(input int index, input source_e source, input longint cycle);
    if (source == SOURCE_ROT) begin
      if (rot_at.exists(cycle)) $fatal(1, "rotation write taken on cycle %0d", cycle);
      rot_at[cycle] = index;
    end else if (source == SOURCE_DISP) begin
      if (disp_at.exists(cycle)) $fatal(1, "dispatcher write taken on cycle %0d", cycle);
      disp_at[cycle] = index;
    end else begin
      if (word_at.exists(cycle)) $fatal(1, "word write taken on cycle %0d", cycle);
      word_at[cycle] = index;
    end
    plan[index].source = source;
    plan[index].write_cycle = cycle;
  endtask

  // A second record of an RE under its own seq and tag, never read, with data of its own
  function automatic int add_copy(input int index);
    re_t copy;
    copy = plan[index];
    copy.read = 1'b0;
    copy.source = SOURCE_NONE;
    copy.write_cycle = -1;
    for (int word = 0; word < AXI_DATA_W / 32; word++) copy.data[32*word+:32] = $urandom;
    for (int n = 0; n < KEEP_W; n++) if (!copy.keep[n]) copy.data[8*n+:8] = 8'h00;
    plan.push_back(copy);
    return plan.size() - 1;
  endfunction

  // EXPECTED WORDS
  word_t offers[longint];
  int fatal_expected[longint];

  function automatic bit tag_valid_at(input int tag, input longint cycle);
    foreach (tag_down[window]) begin
      if (tag_down[window].tag == tag && cycle >= tag_down[window].first &&
          cycle <= tag_down[window].last) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int entry_of(input int index);
    return plan[index].seq % ROB_DEPTH;
  endfunction

  // LLR words with and without the erasure flag come from one source
  function automatic bit same_source(input source_e first, input source_e second);
    if (first == SOURCE_LLR_ERASURE) first = SOURCE_LLR;
    if (second == SOURCE_LLR_ERASURE) second = SOURCE_LLR;
    return first == second;
  endfunction

  function automatic int source_rank(input source_e source);
    case (source)
      SOURCE_LLR, SOURCE_LLR_ERASURE: return 0;
      SOURCE_DISP: return 1;
      default: return 2;
    endcase
  endfunction

  // Entry state seen by the read of plan entry index on its read cycle: the plan index of the
  // current write, or -1 when the entry is empty or the read misses
  function automatic int current_write(input int index, input longint read_cycle);
    int last;
    last = -1;
    foreach (plan[other]) begin
      if (plan[other].source == SOURCE_NONE || entry_of(other) != entry_of(index)) continue;
      if (plan[other].write_cycle >= read_cycle) continue;
      if (!tag_valid_at(plan[other].tag, plan[other].write_cycle)) continue;
      if (last < 0 || plan[other].write_cycle > plan[last].write_cycle ||
          (plan[other].write_cycle == plan[last].write_cycle &&
           source_rank(
              plan[other].source
          ) < source_rank(
              plan[last].source
          ))) begin
        last = other;
      end
    end
    if (last < 0) return -1;

    // Emptied by a read, an abort or a cycle without its tag
    foreach (plan[other]) begin
      longint other_read;
      if (!plan[other].read || entry_of(other) != entry_of(index)) continue;
      other_read = plan[other].out_cycle - LEAD;
      if (other_read >= plan[last].write_cycle && other_read < read_cycle) return -1;
    end
    foreach (abort_at[cycle]) begin
      if (cycle >= plan[last].write_cycle && cycle < read_cycle) return -1;
    end
    for (longint cycle = plan[last].write_cycle + 1; cycle < read_cycle; cycle++) begin
      if (!tag_valid_at(plan[last].tag, cycle)) return -1;
    end

    // Another RE's record, or its source writing the entry again on the read cycle
    if (plan[last].seq != plan[index].seq || plan[last].tag != plan[index].tag) return -1;
    foreach (plan[other]) begin
      if (plan[other].source == SOURCE_NONE || entry_of(other) != entry_of(index)) continue;
      if (plan[other].write_cycle == read_cycle && same_source(
              plan[other].source, plan[last].source
          ) && tag_valid_at(
              plan[other].tag, read_cycle
          )) begin
        return -1;
      end
    end
    return last;
  endfunction

  task automatic build_expected();
    offers.delete();
    fatal_expected.delete();
    foreach (plan[index]) begin
      re_t re;
      word_t word;
      longint read_cycle;
      int writer;
      bit erasure;
      re = plan[index];
      if (!re.read) continue;
      read_cycle = re.out_cycle - LEAD;
      writer = current_write(index, read_cycle);
      erasure = (writer < 0) || (plan[writer].source != SOURCE_LLR);
      if (writer < 0) fatal_expected[read_cycle+1] = index;
      word.index = index;
      word.data = erasure ? '0 : plan[writer].data;
      word.keep = erasure ? layout_keep(2'(re.tag)) : plan[writer].keep;
      word.user = {erasure, SYMIDX_W'(symbol_of_tag[re.tag]), K_W'(re.k)};
      word.last = re.last;
      word.out_cycle = re.out_cycle;
      offers[re.out_cycle-1] = word;
    end
  endtask

  // RUN
  task automatic drive(input longint cycle);
    tim_egr_slot_valid = 1'b0;
    tim_egr_slot = '0;
    llr_egr_word_valid = 1'b0;
    llr_egr_word = '0;
    rot_egr_erase_valid = 1'b0;
    rot_egr_erase = '0;
    disp_egr_erase_valid = 1'b0;
    disp_egr_erase = '0;
    tim_abort = abort_at.exists(cycle);
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++)
      tim_sym_table[tag].valid = tag_valid_at(tag, cycle);
    if (slot_at.exists(cycle)) begin
      re_t re;
      re = plan[slot_at[cycle]];
      tim_egr_slot_valid = re.read;
      tim_egr_slot = '{tag: TAG_W'(re.tag), k: K_W'(re.k), seq: SEQ_W'(re.seq), last: re.last};
    end
    if (word_at.exists(cycle)) begin
      re_t re;
      re = plan[word_at[cycle]];
      llr_egr_word_valid = 1'b1;
      llr_egr_word.seq = SEQ_W'(re.seq);
      llr_egr_word.tag = TAG_W'(re.tag);
      llr_egr_word.k = K_W'(re.k);
      llr_egr_word.erasure = (re.source == SOURCE_LLR_ERASURE);
      llr_egr_word.last = re.last;
      llr_egr_word.keep = re.keep;
      llr_egr_word.data = (re.source == SOURCE_LLR_ERASURE) ? '0 : re.data;
    end
    if (rot_at.exists(cycle)) begin
      re_t re;
      re = plan[rot_at[cycle]];
      rot_egr_erase_valid = 1'b1;
      rot_egr_erase = '{
          seq: SEQ_W'(re.seq),
          tag: TAG_W'(re.tag),
          k: K_W'(re.k),
          reason: ERASE_SAMPLE
      };
    end
    if (disp_at.exists(cycle)) begin
      re_t re;
      re = plan[disp_at[cycle]];
      disp_egr_erase_valid = 1'b1;
      disp_egr_erase = '{
          seq: SEQ_W'(re.seq),
          tag: TAG_W'(re.tag),
          k: K_W'(re.k),
          reason: ERASE_SEARCH
      };
    end
    if (ready_random) m_axis_llr_tready = ($urandom_range(1) == 1);
    else m_axis_llr_tready = !ready_low.exists(cycle);
  endtask

  task automatic run(input string name);
    word_t queue[$];
    int held;
    longint last_take;
    longint head_due;
    bit head_shown;
    int words_out;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      tim_sym_table[tag] = '0;
      tim_sym_table[tag].valid = 1'b1;
      tim_sym_table[tag].cfg = cfg_of_tag[tag];
      tim_sym_table[tag].symbol = SYMIDX_W'(symbol_of_tag[tag]);
    end
    build_expected();
    held = 0;
    last_take = -1;
    head_shown = 1'b0;
    words_out = 0;

    rst_n = 1'b0;
    drive(-1);
    repeat (2) @(negedge clk);

    // Cycle 0 is the first cycle after reset.
    for (longint cycle = 0; cycle <= end_cycle; cycle++) begin
      bit offered;
      bit dropped;
      @(negedge clk);
      rst_n = 1'b1;
      drive(cycle);
      #1;

      // Offer to the FIFO on O_k - 1
      offered = offers.exists(cycle);
      dropped = offered && (held == FIFO_DEPTH);
      if (egr_regs_drop !== dropped)
        fail($sformatf("%s: drop pulse %0b on cycle %0d", name, egr_regs_drop, cycle));
      if (egr_regs_erasure !== (offered && !dropped && offers[cycle].user[USER_W-1])) begin
        fail($sformatf("%s: erasure pulse %0b on cycle %0d", name, egr_regs_erasure, cycle));
      end
      if (dropped) total_drops++;
      if (egr_regs_fatal !== fatal_expected.exists(cycle) || egr_tim_fatal !== egr_regs_fatal) begin
        fail($sformatf("%s: fatal pulse %0b on cycle %0d", name, egr_regs_fatal, cycle));
      end
      if (fatal_expected.exists(cycle)) total_fatals++;
      checks++;

      // Output word and its first valid cycle
      if (m_axis_llr_tvalid) begin
        if (queue.size() == 0) begin
          fail($sformatf("%s: unexpected word on cycle %0d", name, cycle));
        end else begin
          head_due = (queue[0].out_cycle > last_take + 1) ? queue[0].out_cycle : last_take + 1;
          if (!head_shown && cycle != head_due) begin
            fail($sformatf(
                 "%s: RE %0d valid on cycle %0d, expected %0d",
                 name,
                 plan[queue[0].index].k,
                 cycle,
                 head_due
                 ));
          end
          head_shown = 1'b1;
          if (m_axis_llr_tdata !== queue[0].data || m_axis_llr_tkeep !== queue[0].keep ||
              m_axis_llr_tuser !== queue[0].user || m_axis_llr_tlast !== queue[0].last) begin
            fail($sformatf(
                 "%s: RE %0d word differs: user %h expected %h",
                 name,
                 plan[queue[0].index].k,
                 m_axis_llr_tuser,
                 queue[0].user
                 ));
          end
          checks++;
        end
      end else if (queue.size() != 0) begin
        head_due = (queue[0].out_cycle > last_take + 1) ? queue[0].out_cycle : last_take + 1;
        if (cycle >= head_due) begin
          fail($sformatf("%s: RE %0d not valid on cycle %0d", name, plan[queue[0].index].k, cycle));
        end
      end
      if (egr_regs_word !== (m_axis_llr_tvalid && m_axis_llr_tready)) begin
        fail($sformatf("%s: word pulse wrong on cycle %0d", name, cycle));
      end

      // Model update at the edge
      if (m_axis_llr_tvalid && m_axis_llr_tready && queue.size() != 0) begin
        void'(queue.pop_front());
        held--;
        last_take  = cycle;
        head_shown = 1'b0;
        words_out++;
      end
      if (offered && !dropped) begin
        queue.push_back(offers[cycle]);
        held++;
      end
    end
    if (queue.size() != 0) fail($sformatf("%s: %0d words never left", name, queue.size()));
    if (words_out == 0) fail($sformatf("%s: no words left the block", name));
    $display("%s: %0d words out, %0d drops, %0d fatal so far", name, words_out, total_drops,
             total_fatals);
  endtask

  // SCENARIOS
  // The first write lands on the first cycle after reset.
  task automatic scenario_basic();
    int first;
    clear_plan();
    set_tag(0, 4, 32'hE4, 3);
    first = add_symbol(0, 20, 300, 32'h0003_A000, 400, 100);
    place_write(first, SOURCE_LLR, 0, 0);
    for (int index = first + 1; index < plan.size(); index++) begin
      place_write(index, SOURCE_LLR, plan[index].out_cycle - LEAD - 250,
                  plan[index].out_cycle - LEAD - 1);
    end
    run("basic");
  endtask

  // Back-to-back symbols at P = 2.0 with a large window and sequence numbers that wrap
  task automatic scenario_back_to_back();
    longint strobe;
    longint last_out;
    int base;
    clear_plan();
    set_tag(0, 4, 32'hFF, 0);
    set_tag(1, 2, 32'h05, 1);
    set_tag(2, 1, 32'h00, 2);
    strobe = 10;
    base   = 65536 - 350;
    for (int symbol = 0; symbol < 3; symbol++) begin
      void'(add_symbol(symbol, strobe, 1000, 32'h0002_0000, 300, base));
      last_out = plan[plan.size()-1].out_cycle;
      strobe = last_out + 2 - 1000;
      base = (base + 300) % 65536;
    end
    foreach (plan[index]) begin
      int pick;
      longint read_cycle;
      read_cycle = plan[index].out_cycle - LEAD;
      pick = $urandom_range(99);
      if (pick < 55) place_write(index, SOURCE_LLR, read_cycle - 900, read_cycle - 1);
      else if (pick < 65) place_write(index, SOURCE_LLR_ERASURE, read_cycle - 300, read_cycle - 1);
      else if (pick < 85) place_write(index, SOURCE_ROT, read_cycle - 890, read_cycle - 890);
      else place_write(index, SOURCE_DISP, read_cycle - 300, read_cycle - 120);
    end
    run("back_to_back");
  endtask

  // An erasure write lands on every slot while LLR words arrive in bursts of one bank
  task automatic scenario_every_slot();
    int first;
    longint burst_cycle;
    clear_plan();
    set_tag(1, 3, 32'h1B, 5);
    first = add_symbol(1, 10, 700, 32'h0002_0000, 600, 7);
    burst_cycle = 0;
    for (int index = first; index < plan.size(); index++) begin
      longint read_cycle;
      read_cycle = plan[index].out_cycle - LEAD;
      if (plan[index].k % 2 == 0) begin
        place_write(index, SOURCE_ROT, read_cycle - 600, read_cycle - 600);
      end else begin
        // Sixteen odd REs at a time are written on consecutive cycles into one bank.
        if ((plan[index].k / 2) % 16 == 0) burst_cycle = read_cycle - 80;
        place_write(index, SOURCE_LLR, burst_cycle, burst_cycle);
        burst_cycle++;
      end
    end
    run("every_slot");
  endtask

  // Odd REs arrive as LLR words in runs of 96 on consecutive cycles, as when easy and hard
  // REs alternate, while the slot reads keep taking bank 1 every fourth cycle. Even REs are
  // rotation erasures.
  task automatic scenario_one_bank_run();
    int first;
    longint run_cycle;
    clear_plan();
    set_tag(0, 4, 32'hAA, 3);
    first = add_symbol(0, 10, 900, 32'h0002_0000, 800, 1000);
    run_cycle = 0;
    for (int index = first; index < plan.size(); index++) begin
      longint read_cycle;
      read_cycle = plan[index].out_cycle - LEAD;
      if (plan[index].k % 2 == 0) begin
        place_write(index, SOURCE_ROT, read_cycle - 700, read_cycle - 700);
      end else begin
        if ((plan[index].k / 2) % 96 == 0) run_cycle = read_cycle - 120;
        place_write(index, SOURCE_LLR, run_cycle, run_cycle);
        run_cycle++;
      end
    end
    run("one_bank_run");
  endtask

  // Missing, late, boundary and stale entries
  task automatic scenario_errors();
    int first;
    clear_plan();
    set_tag(2, 4, 32'h55, 9);
    first = add_symbol(2, 10, 400, 32'h0002_0000, 600, 0);
    for (int index = first; index < plan.size(); index++) begin
      longint read_cycle;
      read_cycle = plan[index].out_cycle - LEAD;
      case (plan[index].k)
        20, 542: ;  // never written: missing, and stale behind the unread entry of RE 30
        30: begin
          place_write(index, SOURCE_LLR, read_cycle - 100, read_cycle - 50);
          plan[index].read = 1'b0;
          slot_at.delete(read_cycle);
        end
        40: place_write(index, SOURCE_LLR, read_cycle, read_cycle);
        41: place_write(index, SOURCE_LLR, read_cycle - 1, read_cycle - 1);
        42: place_write(index, SOURCE_DISP, read_cycle - 1, read_cycle - 1);
        43: place_write(index, SOURCE_ROT, read_cycle, read_cycle);
        default: place_write(index, SOURCE_LLR, read_cycle - 300, read_cycle - 2);
      endcase
    end
    run("errors");
  endtask

  // Source order for the record tests: two word sources, then the two erasure sources
  function automatic source_e source_of(input int pick);
    case (pick % 4)
      0: return SOURCE_LLR;
      1: return SOURCE_ROT;
      2: return SOURCE_DISP;
      default: return SOURCE_LLR_ERASURE;
    endcase
  endfunction

  // Symbol 0 is never read and stands for a flushed symbol 65,536 REs back, so its records
  // hold the same sequence numbers as symbol 1. Every pair of sources meets on one entry.
  task automatic scenario_stale_records();
    int old_first;
    int new_first;
    clear_plan();
    set_tag(0, 4, 32'hE4, 2);
    set_tag(1, 2, 32'h05, 7);
    old_first = add_symbol(0, 10, 300, 32'h0002_0000, 64, 3000);
    new_first = add_symbol(1, 400, 300, 32'h0002_0000, 64, 3000);
    for (int index = old_first; index < new_first; index++) begin
      slot_at.delete(plan[index].out_cycle - LEAD);
      plan[index].read = 1'b0;
      place_write(index, source_of(plan[index].k), 0, 150);
    end
    for (int index = new_first; index < plan.size(); index++) begin
      place_write(index, source_of(plan[index].k + 1 + plan[index].k / 16), 200,
                  plan[index].out_cycle - LEAD - 1);
    end
    run("stale_records");
  endtask

  // Unread records 512 REs back, then the RE's own write on its read cycle, on the cycle
  // before, or earlier. Late writes come from the source of the old record on REs 0 and 6 and
  // from another source on REs 3 and 9.
  task automatic scenario_read_cycle_writes();
    int old_first;
    int new_first;
    int late;
    int fatals_before;
    clear_plan();
    set_tag(2, 3, 32'h1B, 4);
    set_tag(3, 1, 32'h03, 8);
    old_first = add_symbol(2, 10, 300, 32'h0002_0000, 48, 5000);
    new_first = add_symbol(3, 400, 300, 32'h0003_0000, 48, 5512);
    late = 0;
    for (int index = old_first; index < new_first; index++) begin
      slot_at.delete(plan[index].out_cycle - LEAD);
      plan[index].read = 1'b0;
      place_write(index, source_of(plan[index].k), 0, 150);
    end
    for (int index = new_first; index < plan.size(); index++) begin
      longint  read_cycle;
      source_e source;
      read_cycle = plan[index].out_cycle - LEAD;
      source = source_of(plan[index].k / 3);
      case (plan[index].k % 3)
        0: begin
          place_write(index, source, read_cycle, read_cycle);
          late++;
        end
        1: place_write(index, source, read_cycle - 1, read_cycle - 1);
        default: place_write(index, source, 200, read_cycle - 2);
      endcase
    end
    fatals_before = total_fatals;
    run("read_cycle_writes");
    if (total_fatals - fatals_before != late) begin
      fail($sformatf(
           "read_cycle_writes: %0d fatal pulses, expected %0d", total_fatals - fatals_before, late
           ));
    end
  endtask

  // RE 88 of symbol 0 and RE 0 of symbol 1 share an entry and are read two cycles apart,
  // because the 511 REs between them are flushed. RE 0 is written on the cycle between.
  task automatic scenario_entry_twice();
    int old_first;
    int new_first;
    longint shared_read;
    clear_plan();
    set_tag(0, 4, 32'hFF, 1);
    set_tag(1, 4, 32'hAA, 2);
    old_first = add_symbol(0, 10, 400, 32'h0002_0000, 600, 7000);
    shared_read = plan[old_first+88].out_cycle - LEAD;
    new_first = add_symbol(1, plan[old_first+88].out_cycle + 2 - 400, 400, 32'h0002_0000, 40, 7600);
    for (int index = old_first; index < new_first; index++) begin
      longint read_cycle;
      read_cycle = plan[index].out_cycle - LEAD;
      if (plan[index].k <= 88) begin
        place_write(index, source_of(plan[index].k), read_cycle - 300, read_cycle - 1);
      end else begin
        if (slot_at[read_cycle] == index) slot_at.delete(read_cycle);
        plan[index].read = 1'b0;
        if (plan[index].k < 128) place_write(index, source_of(plan[index].k), 0, 50);
      end
    end
    place_write(new_first, SOURCE_LLR, shared_read + 1, shared_read + 1);
    for (int index = new_first + 1; index < plan.size(); index++) begin
      place_write(index, source_of(plan[index].k), 100, plan[index].out_cycle - LEAD - 1);
    end
    run("entry_twice");
  endtask

  // Symbol 0 on tag 0 is cut after RE 31, and its cut REs are written but never read. Symbol 1
  // on tag 1 takes the seq of REs 32 to 47, and symbol 2 takes those of REs 48 to 63 on tag 0
  // after tag 0 was released. Odd REs of symbols 1 and 2 are never written, so their reads find
  // only the cut records and must miss. A write of tag 3, whose entry is never valid, lands
  // between the write and the read of RE 0 of symbol 1 and must change nothing.
  task automatic scenario_flushed_records();
    int old_first;
    int cut_first;
    int other_first;
    int reuse_first;
    int rogue;
    longint release_cycle;
    int fatals_before;
    int missing;
    clear_plan();
    set_tag(0, 4, 32'hE4, 2);
    set_tag(1, 2, 32'h05, 7);
    set_tag(3, 1, 32'h00, 4);
    old_first = add_symbol(0, 10, 300, 32'h0002_0000, 64, 6000);
    cut_first = old_first + 32;
    for (int index = old_first; index < cut_first; index++) begin
      place_write(index, source_of(plan[index].k), plan[index].out_cycle - LEAD - 250,
                  plan[index].out_cycle - LEAD - 1);
    end
    for (int index = cut_first; index < old_first + 64; index++) begin
      slot_at.delete(plan[index].out_cycle - LEAD);
      plan[index].read = 1'b0;
      place_write(index, source_of(plan[index].k + plan[index].k / 4), 0, 60);
    end
    other_first =
        add_symbol(1, plan[cut_first-1].out_cycle + 2 - 300, 300, 32'h0002_0000, 16, 6032);
    release_cycle = plan[old_first+63].out_cycle + 1;
    tag_down.push_back('{tag: 0, first: release_cycle, last: release_cycle + 5 + 48});
    reuse_first = add_symbol(0, release_cycle + 5, 300, 32'h0002_0000, 16, 6048);
    missing = 0;
    for (int index = other_first; index < plan.size(); index++) begin
      longint low;
      if (plan[index].k % 2 == 1) begin
        missing++;
        continue;
      end
      if (index == other_first) continue;
      low = (index < reuse_first) ? 100 : release_cycle + 54;
      place_write(index, source_of(plan[index].k / 2), low, plan[index].out_cycle - LEAD - 1);
    end
    rogue = add_copy(other_first);
    plan[rogue].tag = 3;
    plan[rogue].seq = plan[other_first].seq + ROB_DEPTH;
    put_write(other_first, SOURCE_LLR, plan[other_first].out_cycle - LEAD - 40);
    put_write(rogue, SOURCE_LLR, plan[other_first].out_cycle - LEAD - 20);
    tag_down.push_back('{tag: 3, first: 0, last: end_cycle});
    fatals_before = total_fatals;
    run("flushed_records");
    if (total_fatals - fatals_before != missing) begin
      fail($sformatf(
           "flushed_records: %0d fatal pulses, expected %0d", total_fatals - fatals_before, missing
           ));
    end
  endtask

  // The source of an entry's current record writes the entry again on the read cycle: a second
  // record of the same RE (REs 4j), a write of the RE 512 places later (REs 4j + 2), which
  // needs the capacity bound broken, and for comparison another source's second record
  // (REs 4j + 1). Only the first two miss, and the later RE of the second kind misses as well,
  // because the read empties the entry after its write. The read-first RAMs hand each of the
  // first two kinds its own record, so a hit there is caught.
  task automatic scenario_read_cycle_rewrite();
    int first;
    int later_first;
    int clashes;
    int rewrites;
    int fatals_before;
    int own_reads_before;
    clear_plan();
    set_tag(1, 3, 32'h1B, 6);
    set_tag(2, 2, 32'h0F, 9);
    first = add_symbol(1, 10, 400, 32'h0002_0000, 64, 20000);
    later_first = add_symbol(2, plan[first+63].out_cycle + 2 - 400, 400, 32'h0002_0000, 64, 20512);
    clashes = 0;
    rewrites = 0;
    for (int index = first; index < later_first; index++) begin
      longint read_cycle;
      source_e source;
      int copy;
      read_cycle = plan[index].out_cycle - LEAD;
      source = source_of(plan[index].k / 4);
      put_write(index, source, read_cycle - 200);
      case (plan[index].k % 4)
        0: begin
          copy = add_copy(index);
          put_write(copy, (source == SOURCE_LLR) ? SOURCE_LLR_ERASURE : source, read_cycle);
          clashes++;
          rewrites++;
        end
        1: begin
          copy = add_copy(index);
          put_write(copy, same_source(source, SOURCE_LLR) ? SOURCE_ROT : SOURCE_LLR, read_cycle);
        end
        2: begin
          put_write(later_first + plan[index].k, source, read_cycle);
          clashes += 2;
          rewrites++;
        end
        default: ;
      endcase
    end
    for (int index = later_first; index < later_first + 64; index++) begin
      if (plan[index].k % 4 != 2) begin
        place_write(index, source_of(plan[index].k), plan[first+63].out_cycle - LEAD + 1,
                    plan[index].out_cycle - LEAD - 1);
      end
    end
    fatals_before = total_fatals;
    own_reads_before = own_record_reads();
    run("read_cycle_rewrite");
    if (own_record_reads() - own_reads_before != rewrites) begin
      fail($sformatf(
           "read_cycle_rewrite: %0d reads given their own record by a rewritten RAM, expected %0d",
           own_record_reads() - own_reads_before,
           rewrites
           ));
    end
    if (total_fatals - fatals_before != clashes) begin
      fail($sformatf(
           "read_cycle_rewrite: %0d fatal pulses, expected %0d",
           total_fatals - fatals_before,
           clashes
           ));
    end
  endtask

  // An abort on the read cycle of RE 5 leaves its word, and one on the write cycle of RE 20
  // loses that write
  task automatic scenario_abort_edges();
    int first;
    longint first_abort;
    longint second_abort;
    clear_plan();
    set_tag(1, 2, 32'h0F, 3);
    first = add_symbol(1, 10, 300, 32'h0008_0000, 40, 9000);
    first_abort = plan[first+5].out_cycle - LEAD;
    second_abort = plan[first+20].out_cycle - LEAD - 3;
    abort_at[first_abort] = 1'b1;
    abort_at[second_abort] = 1'b1;
    for (int index = first; index < plan.size(); index++) begin
      longint read_cycle;
      read_cycle = plan[index].out_cycle - LEAD;
      if (plan[index].k <= 5) begin
        place_write(index, source_of(plan[index].k), read_cycle - 200, read_cycle - 1);
      end else if (plan[index].k < 20) begin
        place_write(index, source_of(plan[index].k), first_abort + 1, read_cycle - 1);
      end else if (plan[index].k == 20) begin
        place_write(index, SOURCE_LLR, second_abort, second_abort);
      end else begin
        place_write(index, source_of(plan[index].k), second_abort + 1, read_cycle - 1);
      end
    end
    run("abort_edges");
  endtask

  // The sink stalls long enough to fill the FIFO, then takes words at random
  task automatic scenario_backpressure();
    int first;
    longint stall_start;
    clear_plan();
    set_tag(3, 2, 32'h0A, 12);
    first = add_symbol(3, 10, 300, 32'h0002_0000, 500, 40000);
    for (int index = first; index < plan.size(); index++) begin
      place_write(index, SOURCE_LLR, plan[index].out_cycle - LEAD - 200,
                  plan[index].out_cycle - LEAD - 1);
    end
    stall_start = plan[first+20].out_cycle;
    for (longint cycle = stall_start; cycle < stall_start + 300; cycle++) ready_low[cycle] = 1'b1;
    run("backpressure");
    if (total_drops == 0) fail("backpressure: no word was dropped");
  endtask

  task automatic scenario_random_ready();
    int first;
    clear_plan();
    set_tag(0, 4, 32'hA5, 6);
    first = add_symbol(0, 10, 400, 32'h0003_A000, 400, 1234);
    for (int index = first; index < plan.size(); index++) begin
      place_write(index, SOURCE_LLR, plan[index].out_cycle - LEAD - 250,
                  plan[index].out_cycle - LEAD - 1);
    end
    ready_random = 1'b1;
    run("random_ready");
  endtask

  // An abort forgets every entry written up to it
  task automatic scenario_abort();
    int first;
    longint abort_cycle;
    clear_plan();
    set_tag(0, 4, 32'hE4, 1);
    first = add_symbol(0, 10, 400, 32'h0003_A000, 300, 500);
    for (int index = first; index < plan.size(); index++) begin
      place_write(index, SOURCE_LLR, plan[index].out_cycle - LEAD - 200,
                  plan[index].out_cycle - LEAD - 1);
    end
    abort_cycle = plan[first+150].out_cycle;
    abort_at[abort_cycle] = 1'b1;
    run("abort");
  endtask

  // Reset in mid-traffic, then a full run
  task automatic scenario_reset();
    int first;
    clear_plan();
    set_tag(0, 4, 32'hE4, 3);
    first = add_symbol(0, 20, 300, 32'h0003_A000, 200, 0);
    for (int index = first; index < plan.size(); index++) begin
      place_write(index, SOURCE_LLR, plan[index].out_cycle - LEAD - 100,
                  plan[index].out_cycle - LEAD - 1);
    end
    build_expected();
    rst_n = 1'b0;
    drive(-1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (longint cycle = 0; cycle < plan[first+100].out_cycle; cycle++) begin
      @(negedge clk);
      drive(cycle);
    end
    #2 rst_n = 1'b0;
    #1;
    if (m_axis_llr_tvalid) fail("reset: tvalid high in reset");
    @(negedge clk);
    drive(-1);
    rst_n = 1'b1;
    #1;
    if (m_axis_llr_tvalid) fail("reset: tvalid high after reset");
    checks++;
    scenario_basic();
  endtask

  initial begin
    checks = 0;
    errors = 0;
    total_drops = 0;
    total_fatals = 0;
    rst_n = 1'b0;
    tim_sym_table = '0;
    m_axis_llr_tready = 1'b1;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) set_tag(2'(tag), 1, 0, 0);
    drive(-1);

    scenario_basic();
    scenario_back_to_back();
    scenario_every_slot();
    scenario_one_bank_run();
    scenario_errors();
    if (total_fatals != 4) fail($sformatf("errors: %0d fatal pulses, expected 4", total_fatals));
    scenario_backpressure();
    scenario_random_ready();
    scenario_abort();
    scenario_stale_records();
    scenario_read_cycle_writes();
    scenario_entry_twice();
    scenario_abort_edges();
    scenario_flushed_records();
    scenario_read_cycle_rewrite();
    scenario_reset();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checks == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
