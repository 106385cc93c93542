// Unit test of asd_rotate with the reference model's vectors and the channel specification.
module tb_rotate;
  import asd_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ROTATION_LATENCY = 9;
  localparam int NUM_BANKS = 2;
  localparam int GROUP_SLOTS = 1024;
  localparam int CHUNK_RES = 1600;
  localparam logic [31:0] TIME_BASE = 32'hFFFF_F000;  // tim_now wraps during the run

  typedef logic [3:0][BIAS_W-1:0] bias_vec_t;

  typedef struct {
    int layers;
    int ports;
    mod_vec_t mods;
    logic [7:0] search_clip;
    bit regularize;
    chan_group_t group;
    iq_t [MAX_PORTS-1:0] sample;
    yt_t [MAX_LAYERS-1:0] y;
    rs_tri_t r;
    logic [PED_W-1:0] clip;
    bias_vec_t bias;
    logic signed [C0_W-1:0] c0;
    mod_e [MAX_LAYERS-1:0] level_mods;
  } vector_t;

  typedef struct {
    int slot_cycle;
    sym_tag_t tag;
    re_index_t k;
    re_seq_t seq;
    int vector;
    bit hit;
    bit channel_ok;
    bit read;
    bit live;
  } re_plan_t;

  logic clk;
  logic rst_n;

  // DUT PORTS
  cycle_t tim_now;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic tim_rot_slot_valid;
  re_slot_t tim_rot_slot;
  logic rot_ing_rd_valid;
  sym_tag_t rot_ing_rd_tag;
  re_index_t rot_ing_rd_k;
  logic ing_rot_rd_hit;
  iq_t [MAX_PORTS-1:0] ing_rot_rd_sample;
  logic rot_store_rd_valid;
  logic rot_store_rd_bank;
  group_t rot_store_rd_group;
  chan_group_t store_rot_rd_data;
  logic store_rot_rd_group_valid;
  logic store_rot_rd_regularize;
  logic [2:0] store_rot_rd_layers;
  logic [3:0] store_rot_rd_ports;
  logic rot_store_done_valid;
  sym_tag_t rot_store_done_tag;
  re_index_t rot_store_done_k;
  logic rot_disp_job_valid;
  job_t rot_disp_job;
  logic rot_egr_erase_valid;
  erasure_t rot_egr_erase;
  logic rot_regs_late_channel;

  asd_rotate u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tim_now                 (tim_now),
      .tim_sym_table           (tim_sym_table),
      .tim_rot_slot_valid      (tim_rot_slot_valid),
      .tim_rot_slot            (tim_rot_slot),
      .rot_ing_rd_valid        (rot_ing_rd_valid),
      .rot_ing_rd_tag          (rot_ing_rd_tag),
      .rot_ing_rd_k            (rot_ing_rd_k),
      .ing_rot_rd_hit          (ing_rot_rd_hit),
      .ing_rot_rd_sample       (ing_rot_rd_sample),
      .rot_store_rd_valid      (rot_store_rd_valid),
      .rot_store_rd_bank       (rot_store_rd_bank),
      .rot_store_rd_group      (rot_store_rd_group),
      .store_rot_rd_data       (store_rot_rd_data),
      .store_rot_rd_group_valid(store_rot_rd_group_valid),
      .store_rot_rd_regularize (store_rot_rd_regularize),
      .store_rot_rd_layers     (store_rot_rd_layers),
      .store_rot_rd_ports      (store_rot_rd_ports),
      .rot_store_done_valid    (rot_store_done_valid),
      .rot_store_done_tag      (rot_store_done_tag),
      .rot_store_done_k        (rot_store_done_k),
      .rot_disp_job_valid      (rot_disp_job_valid),
      .rot_disp_job            (rot_disp_job),
      .rot_egr_erase_valid     (rot_egr_erase_valid),
      .rot_egr_erase           (rot_egr_erase),
      .rot_regs_late_channel   (rot_regs_late_channel)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // VECTORS
  vector_t vectors[$];

  task automatic read_vectors();
    string path;
    string line;
    string keyword;
    int file;
    int fields;
    vector_t entry;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(
          line,
          "%s %d %d %h %h %d %h %h %h %h %h %h %h %h",
          keyword,
          entry.layers,
          entry.ports,
          entry.mods,
          entry.search_clip,
          entry.regularize,
          entry.group,
          entry.sample,
          entry.y,
          entry.r,
          entry.clip,
          entry.bias,
          entry.c0,
          entry.level_mods
      );
      if (fields != 14 || keyword != "rot") $fatal(1, "unparsed vector line: %s", line);
      vectors.push_back(entry);
    end
    $fclose(file);
    if (vectors.size() < 100) $fatal(1, "only %0d vectors in %s", vectors.size(), path);
  endtask

  // TESTBENCH STATE
  int cycle;
  int checks;
  int store_reads;
  int expected_reads;
  re_plan_t plan[$];  // REs not yet at their slot, in slot order
  re_plan_t flight[$];  // REs between slot and output
  int symbol_latency[NUM_SYM_TAGS];
  int symbol_lead[NUM_SYM_TAGS];

  // Store model
  chan_group_t store_group[NUM_BANKS][GROUP_SLOTS];
  bit store_valid[NUM_BANKS][GROUP_SLOTS];
  bit store_regularize[NUM_BANKS][GROUP_SLOTS];
  bit [2:0] store_layers[NUM_BANKS][GROUP_SLOTS];
  bit [3:0] store_ports[NUM_BANKS][GROUP_SLOTS];
  bit store_answer_pending;
  bit store_answer_valid;
  bit store_answer_bank;
  group_t store_answer_group;

  // Ingest model, two cycles of latency
  bit ingest_pending[2];
  sym_tag_t ingest_tag[2];
  re_index_t ingest_k[2];

  // Specification model of the group register set
  bit model_loaded;
  sym_tag_t model_tag;
  bit model_bank;
  group_t model_group;

  task automatic check(input bit condition, input string what);
    if (!condition) $fatal(1, "cycle %0d: %s", cycle, what);
    checks++;
  endtask

  function automatic group_t group_of(input re_index_t k, input group_size_e size);
    case (size)
      GROUP_6:  return group_t'(int'(k) / 6);
      GROUP_12: return group_t'(int'(k) / 12);
      default:  return group_t'(int'(k) / 4);
    endcase
  endfunction

  function automatic int find_answer(input sym_tag_t tag, input re_index_t k);
    foreach (flight[index]) begin
      if (flight[index].tag == tag && flight[index].k == k) return index;
    end
    return -1;
  endfunction

  task automatic model_reset();
    model_loaded = 1'b0;
    store_answer_pending = 1'b0;
    ingest_pending = '{default: 1'b0};
    flight.delete();
  endtask

  // ONE CYCLE
  // Inputs are set on the falling edge and outputs are read one time step later.
  task automatic step();
    re_plan_t re;
    int age;

    // Slot and the tag's configuration
    tim_rot_slot_valid = 1'b0;
    if (plan.size() != 0 && plan[0].slot_cycle == cycle) begin
      vector_t vector;
      re = plan.pop_front();
      vector = vectors[re.vector];
      tim_rot_slot_valid = 1'b1;
      tim_rot_slot.tag = re.tag;
      tim_rot_slot.k = re.k;
      tim_rot_slot.seq = re.seq;
      tim_rot_slot.last = 1'b0;
      tim_sym_table[re.tag].cfg.layers = 3'(vector.layers);
      tim_sym_table[re.tag].cfg.ports = 4'(vector.ports);
      tim_sym_table[re.tag].cfg.mods = vector.mods;
      tim_sym_table[re.tag].cfg.search_clip = vector.search_clip;
      flight.push_back(re);
    end
    tim_now = TIME_BASE + 32'(cycle);

    // Store answer for a read on the previous cycle
    store_rot_rd_group_valid = store_answer_pending && store_answer_valid;
    if (store_answer_pending) begin
      store_rot_rd_data = store_group[store_answer_bank][store_answer_group];
      store_rot_rd_data.bank = 1'b0;
      store_rot_rd_data.group = '0;
      store_rot_rd_data.error = 1'b0;
      store_rot_rd_regularize = store_regularize[store_answer_bank][store_answer_group];
      store_rot_rd_layers = store_layers[store_answer_bank][store_answer_group];
      store_rot_rd_ports = store_ports[store_answer_bank][store_answer_group];
    end else begin
      store_rot_rd_data = 'x;
    end

    // RE buffer answer for a read two cycles ago
    ing_rot_rd_hit = 1'b0;
    ing_rot_rd_sample = 'x;
    if (ingest_pending[1]) begin
      int index;
      index = find_answer(ingest_tag[1], ingest_k[1]);
      if (index >= 0) begin
        ing_rot_rd_hit = flight[index].hit;
        ing_rot_rd_sample = vectors[flight[index].vector].sample;
      end
    end

    #1;

    // Requests of this cycle
    foreach (flight[index]) begin
      age = cycle - flight[index].slot_cycle;
      if (age == 1) begin
        check(
            rot_ing_rd_valid && rot_ing_rd_tag == flight[index].tag &&
              rot_ing_rd_k == flight[index].k,
            "RE buffer request on R_k + 1");
      end
      if (age == 2) begin
        bit miss;
        bit bank;
        group_t group;
        bit read;
        miss = tim_sym_table[flight[index].tag].channel_miss;
        bank = tim_sym_table[flight[index].tag].bank;
        group = group_of(flight[index].k, tim_sym_table[flight[index].tag].cfg.group_size);
        read = !miss && (!model_loaded || model_tag != flight[index].tag || model_bank != bank ||
            model_group != group || flight[index].k == '0);
        check(rot_store_rd_valid == read, "group read decision on R_k + 2");
        check(
            rot_store_done_valid && rot_store_done_tag == flight[index].tag &&
              rot_store_done_k == flight[index].k,
            "progress event on R_k + 2");
        flight[index].read = read;
        if (read) begin
          bit present;
          check(rot_store_rd_bank == bank && rot_store_rd_group == group, "read address");
          present = store_valid[bank][group];
          model_loaded = present;
          model_tag = flight[index].tag;
          model_bank = bank;
          model_group = group;
          flight[index].channel_ok = present;
          expected_reads++;
        end else begin
          flight[index].channel_ok = !miss;
        end
      end
      if (age == ROTATION_LATENCY - 1) begin
        flight[index].live = tim_sym_table[flight[index].tag].valid &&
            (int'(flight[index].k) < int'(tim_sym_table[flight[index].tag].live_limit));
      end
    end
    if (rot_store_rd_valid) store_reads++;

    // Outcome of the RE whose slot was nine cycles ago
    if (flight.size() != 0 && cycle - flight[0].slot_cycle == ROTATION_LATENCY) begin
      re = flight.pop_front();
      if (!re.live) begin
        check(!rot_disp_job_valid && !rot_egr_erase_valid, "dropped RE has no outcome");
      end else if (re.hit && re.channel_ok) begin
        vector_t vector;
        job_t expected;
        vector = vectors[re.vector];
        expected.seq = re.seq;
        expected.tag = re.tag;
        expected.k = re.k;
        expected.deadline = TIME_BASE + 32'(re.slot_cycle) + 32'(symbol_latency[re.tag]) -
            32'(symbol_lead[re.tag]) - 32'(E_TAIL);
        expected.layers = 3'(vector.layers);
        expected.level_mods = vector.level_mods;
        expected.y = vector.y;
        expected.r = vector.r;
        expected.clip = vector.clip;
        expected.bias = vector.bias;
        expected.c0 = vector.c0;
        expected.inv_noise = vector.group.inv_noise;
        expected.perm = vector.group.perm;
        check(rot_disp_job_valid && !rot_egr_erase_valid, "job on R_k + 9");
        check(
            rot_disp_job.seq == expected.seq && rot_disp_job.tag == expected.tag &&
              rot_disp_job.k == expected.k,
            "job identity");
        check(rot_disp_job.deadline == expected.deadline, "deadline");
        check(rot_disp_job.layers == expected.layers, "layers");
        check(rot_disp_job.level_mods == expected.level_mods, "level modulations");
        check(rot_disp_job.y == expected.y, $sformatf(
              "rotated sample of vector %0d: %h, expected %h", re.vector, rot_disp_job.y, expected.y
              ));
        check(rot_disp_job.r == expected.r, $sformatf("scaled R of vector %0d", re.vector));
        check(rot_disp_job.clip == expected.clip, "clip");
        check(rot_disp_job.bias == expected.bias, $sformatf("bias of vector %0d", re.vector));
        check(rot_disp_job.c0 == expected.c0, $sformatf(
              "c0 of vector %0d: %h, expected %h", re.vector, rot_disp_job.c0, expected.c0));
        check(rot_disp_job.inv_noise == expected.inv_noise && rot_disp_job.perm == expected.perm,
              "noise and permutation");
        check(!rot_regs_late_channel, "no late-channel pulse with a job");
      end else begin
        check(rot_egr_erase_valid && !rot_disp_job_valid, "erasure on R_k + 9");
        check(rot_egr_erase.seq == re.seq && rot_egr_erase.tag == re.tag && rot_egr_erase.k == re.k,
              "erasure identity");
        check(rot_egr_erase.reason == (re.hit ? ERASE_CHANNEL : ERASE_SAMPLE), "erasure reason");
        check(rot_regs_late_channel == re.hit, "late-channel pulse");
      end
    end else begin
      check(!rot_disp_job_valid && !rot_egr_erase_valid, "no outcome without a slot");
    end

    // Model state for the next cycle
    ingest_pending[1] = ingest_pending[0];
    ingest_tag[1] = ingest_tag[0];
    ingest_k[1] = ingest_k[0];
    ingest_pending[0] = rot_ing_rd_valid;
    ingest_tag[0] = rot_ing_rd_tag;
    ingest_k[0] = rot_ing_rd_k;
    store_answer_pending = rot_store_rd_valid;
    if (rot_store_rd_valid) begin
      store_answer_bank  = rot_store_rd_bank;
      store_answer_group = rot_store_rd_group;
      store_answer_valid = store_valid[rot_store_rd_bank][rot_store_rd_group];
    end

    @(negedge clk);
    cycle++;
  endtask

  task automatic drain();
    while (plan.size() != 0 || flight.size() != 0) step();
    repeat (3) step();
  endtask

  // SCENARIO HELPERS
  task automatic set_symbol(input int tag, input bit bank, input group_size_e size, input bit miss,
                            input int latency, input int lead);
    tim_sym_table[tag] = '0;
    tim_sym_table[tag].valid = 1'b1;
    tim_sym_table[tag].bank = bank;
    tim_sym_table[tag].channel_miss = miss;
    tim_sym_table[tag].cfg.group_size = size;
    tim_sym_table[tag].cfg.latency = LAT_W'(latency);
    tim_sym_table[tag].input_lead = LAT_W'(lead);
    tim_sym_table[tag].live_limit = (K_W + 1)'(MAX_RE);
    symbol_latency[tag] = latency;
    symbol_lead[tag] = lead;
  endtask

  task automatic put_group(input bit bank, input group_t group, input int vector,
                           input bit present);
    store_group[bank][group] = vectors[vector].group;
    store_valid[bank][group] = present;
    store_regularize[bank][group] = vectors[vector].regularize;
    store_layers[bank][group] = 3'(vectors[vector].layers);
    store_ports[bank][group] = 4'(vectors[vector].ports);
  endtask

  function automatic re_plan_t make_re(input int slot_cycle, input int tag, input int k,
                                       input int vector, input bit hit);
    re_plan_t re;
    re.slot_cycle = slot_cycle;
    re.tag = sym_tag_t'(tag % NUM_SYM_TAGS);
    re.k = re_index_t'(k % (1 << K_W));
    re.seq = re_seq_t'($urandom);
    re.vector = vector;
    re.hit = hit;
    re.channel_ok = 1'b0;
    re.read = 1'b0;
    re.live = 1'b0;
    return re;
  endfunction

  // Every vector gets its own group, so each RE loads a new register set.
  task automatic case_model_vectors();
    int next_cycle;
    int done_vectors;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      set_symbol(tag, 1'(tag % 2), GROUP_4, 1'b0, 1024 + 64 * tag, 96 + 8 * tag);
    end
    done_vectors = 0;
    while (done_vectors < vectors.size()) begin
      int chunk;
      chunk = vectors.size() - done_vectors;
      if (chunk > CHUNK_RES) chunk = CHUNK_RES;
      next_cycle = cycle + 2;
      for (int index = 0; index < chunk; index++) begin
        int vector;
        int tag;
        int group;
        vector = done_vectors + index;
        tag = index % NUM_SYM_TAGS;
        group = (index / 2) % MAX_GROUPS;
        put_group(1'(tag % 2), group_t'(group), vector, 1'b1);
        plan.push_back(make_re(next_cycle, tag, 4 * group, vector, 1'b1));
        next_cycle += 2 + (($urandom_range(3) == 0) ? $urandom_range(3) : 0);
      end
      drain();
      done_vectors += chunk;
    end
  endtask

  // REs of one symbol at a fixed spacing, the group register set changing at group ends.
  task automatic case_group_change(input group_size_e size, input int spacing,
                                   input int first_vector, input int groups, input int miss_rate,
                                   input bit channel_miss);
    int members;
    int next_cycle;
    int reads_before;
    members = (size == GROUP_4) ? 4 : (size == GROUP_6) ? 6 : 12;
    set_symbol(1, 1'b1, size, channel_miss, 900, 128);
    for (int group = 0; group < groups; group++) begin
      put_group(1'b1, group_t'(group), first_vector + group, 1'b1);
    end
    reads_before = store_reads;
    next_cycle   = cycle + 2;
    for (int k = 0; k < members * groups; k++) begin
      plan.push_back(
          make_re(next_cycle, 1, k, first_vector + k / members, $urandom_range(99) >= miss_rate));
      next_cycle += spacing;
    end
    drain();
    check(store_reads - reads_before == (channel_miss ? 0 : groups), $sformatf(
          "%0d group reads for %0d groups", store_reads - reads_before, groups));
  endtask

  // A group that is missing at its first REs and lands before its later ones.
  task automatic case_late_group();
    int next_cycle;
    int land_cycle;
    set_symbol(2, 1'b0, GROUP_6, 1'b0, 1000, 100);
    for (int group = 0; group < 4; group++) begin
      put_group(1'b0, group_t'(group), 40 + group, group != 1 && group != 3);
    end
    next_cycle = cycle + 2;
    land_cycle = next_cycle + 3 * 6 * 3;  // inside group 1
    for (int k = 0; k < 24; k++) begin
      plan.push_back(make_re(next_cycle, 2, k, 40 + k / 6, 1'b1));
      next_cycle += 3;
    end
    while (plan.size() != 0 || flight.size() != 0) begin
      if (cycle == land_cycle) store_valid[0][1] = 1'b1;
      step();
    end
    repeat (3) step();
  endtask

  // A live limit that drops to 0 while REs are in flight.
  task automatic case_abort();
    int next_cycle;
    int abort_cycle;
    set_symbol(3, 1'b1, GROUP_4, 1'b0, 1024, 128);
    for (int group = 0; group < 8; group++) begin
      put_group(1'b1, group_t'(group), 60 + group, 1'b1);
    end
    next_cycle  = cycle + 2;
    abort_cycle = next_cycle + 40;
    for (int k = 0; k < 32; k++) begin
      plan.push_back(make_re(next_cycle, 3, k, 60 + k / 4, 1'b1));
      next_cycle += 2;
      if (k == 20) next_cycle += 30;
    end
    while (plan.size() != 0 || flight.size() != 0) begin
      if (cycle == abort_cycle) tim_sym_table[3].live_limit = '0;
      if (cycle == abort_cycle + 30) tim_sym_table[3].live_limit = (K_W + 1)'(MAX_RE);
      step();
    end
    repeat (3) step();
  endtask

  // A new symbol on the same tag, bank and group 0 must not reuse the old register set.
  task automatic case_same_key();
    int next_cycle;
    set_symbol(1, 1'b1, GROUP_4, 1'b0, 1024, 128);
    for (int round = 0; round < 3; round++) begin
      put_group(1'b1, group_t'(0), 220 + round, 1'b1);
      next_cycle = cycle + 2;
      for (int k = 0; k < 4; k++) begin
        plan.push_back(make_re(next_cycle, 1, k, 220 + round, 1'b1));
        next_cycle += 2;
      end
      drain();
    end
  endtask

  // SEQUENCE
  initial begin
    checks = 0;
    cycle = 0;
    store_reads = 0;
    expected_reads = 0;
    tim_sym_table = '0;
    tim_rot_slot_valid = 1'b0;
    tim_rot_slot = '0;
    tim_now = TIME_BASE;
    ing_rot_rd_hit = 1'b0;
    ing_rot_rd_sample = '0;
    store_rot_rd_data = '0;
    store_rot_rd_group_valid = 1'b0;
    store_rot_rd_regularize = 1'b0;
    store_rot_rd_layers = '0;
    store_rot_rd_ports = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int group = 0; group < GROUP_SLOTS; group++) store_valid[bank][group] = 1'b0;
    end
    read_vectors();
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case_model_vectors();
    case_group_change(GROUP_4, 2, 100, 12, 0, 1'b0);
    case_group_change(GROUP_6, 2, 120, 9, 0, 1'b0);
    case_group_change(GROUP_12, 3, 140, 6, 0, 1'b0);
    case_group_change(GROUP_4, 3, 160, 10, 15, 1'b0);
    case_group_change(GROUP_6, 2, 180, 5, 10, 1'b1);
    case_late_group();
    case_same_key();
    case_abort();

    // Reset with REs in flight, then a slot on the first cycle after reset.
    case_group_change(GROUP_4, 2, 200, 2, 0, 1'b0);
    set_symbol(0, 1'b0, GROUP_4, 1'b0, 1024, 128);
    put_group(1'b0, group_t'(0), 210, 1'b1);
    for (int k = 0; k < 4; k++) plan.push_back(make_re(cycle + 2 + 2 * k, 0, k, 210, 1'b1));
    repeat (5) step();
    rst_n = 1'b0;
    plan.delete();
    model_reset();
    tim_rot_slot_valid = 1'b0;
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    plan.push_back(make_re(cycle, 0, 0, 210, 1'b1));
    plan.push_back(make_re(cycle + 2, 0, 1, 210, 1'b1));
    drain();

    check(expected_reads == store_reads, "every group read accounted for");
    $display("rotation: %0d vectors, %0d group reads", vectors.size(), store_reads);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
