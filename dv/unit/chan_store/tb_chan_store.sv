// Unit test of asd_chan_store against a cycle model written from the channel specification.
module tb_chan_store;
  import asd_pkg::*;

  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 80000;
  localparam int NUM_BANKS = 2;

  logic clk;
  logic rst_n;

  // DUT PORTS
  logic qr_store_valid;
  chan_group_t qr_store_group;
  logic fetch_store_claim_valid;
  logic fetch_store_claim_bank;
  logic [2:0] fetch_store_claim_layers;
  logic [3:0] fetch_store_claim_ports;
  logic fetch_store_claim_regularize;
  logic [1:0] store_fetch_bank_busy;
  logic store_fetch_written_valid;
  logic store_fetch_written_bank;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic tim_hold_valid;
  logic tim_hold_bank;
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

  asd_chan_store u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .qr_store_valid              (qr_store_valid),
      .qr_store_group              (qr_store_group),
      .fetch_store_claim_valid     (fetch_store_claim_valid),
      .fetch_store_claim_bank      (fetch_store_claim_bank),
      .fetch_store_claim_layers    (fetch_store_claim_layers),
      .fetch_store_claim_ports     (fetch_store_claim_ports),
      .fetch_store_claim_regularize(fetch_store_claim_regularize),
      .store_fetch_bank_busy       (store_fetch_bank_busy),
      .store_fetch_written_valid   (store_fetch_written_valid),
      .store_fetch_written_bank    (store_fetch_written_bank),
      .tim_sym_table               (tim_sym_table),
      .tim_hold_valid              (tim_hold_valid),
      .tim_hold_bank               (tim_hold_bank),
      .rot_store_rd_valid          (rot_store_rd_valid),
      .rot_store_rd_bank           (rot_store_rd_bank),
      .rot_store_rd_group          (rot_store_rd_group),
      .store_rot_rd_data           (store_rot_rd_data),
      .store_rot_rd_group_valid    (store_rot_rd_group_valid),
      .store_rot_rd_regularize     (store_rot_rd_regularize),
      .store_rot_rd_layers         (store_rot_rd_layers),
      .store_rot_rd_ports          (store_rot_rd_ports),
      .rot_store_done_valid        (rot_store_done_valid),
      .rot_store_done_tag          (rot_store_done_tag),
      .rot_store_done_k            (rot_store_done_k)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle_count;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // MODEL
  chan_group_t model_mem[NUM_BANKS][MAX_GROUPS];
  bit model_valid[NUM_BANKS][MAX_GROUPS];
  bit model_regularize[NUM_BANKS];
  bit [2:0] model_layers[NUM_BANKS];
  bit [3:0] model_ports[NUM_BANKS];
  bit model_buffer_valid;
  chan_group_t model_buffer;
  int model_next_k[NUM_SYM_TAGS];
  bit expect_response;
  bit expect_response_bank;
  bit expect_response_valid;
  chan_group_t expect_response_data;
  bit expect_written;
  bit expect_written_bank;
  bit [1:0] model_busy_q;
  bit model_claim_valid;
  bit model_claim_bank;
  bit model_claim_regularize;
  bit [2:0] model_claim_layers;
  bit [3:0] model_claim_ports;
  int checks;
  int last_write_cycle;
  int last_read_cycle;

  function automatic bit [1:0] model_busy();
    bit [1:0] busy = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (tim_sym_table[tag].valid && !tim_sym_table[tag].ignored &&
          !tim_sym_table[tag].channel_miss && model_next_k[tag] < int'(tim_sym_table[tag].live_limit))
        busy[tim_sym_table[tag].bank] = 1'b1;
    end
    if (tim_hold_valid) busy[tim_hold_bank] = 1'b1;
    if (model_buffer_valid) busy[model_buffer.bank] = 1'b1;
    return busy;
  endfunction

  task automatic model_reset();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int group = 0; group < MAX_GROUPS; group++) model_valid[bank][group] = 1'b0;
      model_regularize[bank] = 1'b0;
      model_layers[bank] = '0;
      model_ports[bank] = '0;
    end
    model_buffer_valid = 1'b0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) model_next_k[tag] = 0;
    expect_response = 1'b0;
    expect_written = 1'b0;
    model_busy_q = '0;
    model_claim_valid = 1'b0;
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) $fatal(1, "cycle %0d: %s", cycle_count, what);
    checks++;
  endtask

  // Outputs of the cycle against the model, then the model steps over the cycle's inputs.
  task automatic step();
    bit drain;
    #1;
    check(store_fetch_bank_busy == model_busy_q, $sformatf(
          "bank busy %b, expected %b", store_fetch_bank_busy, model_busy_q));
    check(store_fetch_written_valid == expect_written, "written pulse");
    if (expect_written) check(store_fetch_written_bank == expect_written_bank, "written bank");
    if (expect_response) begin
      check(store_rot_rd_group_valid == expect_response_valid, "read valid bit");
      check(store_rot_rd_regularize == model_regularize[expect_response_bank], "regularize");
      check(store_rot_rd_layers == model_layers[expect_response_bank], "layer count");
      check(store_rot_rd_ports == model_ports[expect_response_bank], "port count");
      if (expect_response_valid) begin
        check(store_rot_rd_data == expect_response_data, "group data");
      end
    end

    // The busy flags of this cycle show on the next one.
    model_busy_q = model_busy();

    // Reads see the state before this cycle's write.
    expect_response = rot_store_rd_valid;
    if (rot_store_rd_valid) begin
      expect_response_bank = rot_store_rd_bank;
      expect_response_valid = (int'(rot_store_rd_group) < MAX_GROUPS) &&
          model_valid[rot_store_rd_bank][rot_store_rd_group];
      if (expect_response_valid) begin
        expect_response_data = model_mem[rot_store_rd_bank][rot_store_rd_group];
        expect_response_data.bank = 1'b0;
        expect_response_data.group = '0;
        expect_response_data.error = 1'b0;
      end
      last_read_cycle = cycle_count;
    end

    drain = model_buffer_valid &&
        (model_buffer.error || !(rot_store_rd_valid && rot_store_rd_bank == model_buffer.bank));
    expect_written = drain;
    if (drain) begin
      expect_written_bank = model_buffer.bank;
      if (!model_buffer.error) begin
        model_mem[model_buffer.bank][model_buffer.group]   = model_buffer;
        model_valid[model_buffer.bank][model_buffer.group] = 1'b1;
      end
      model_buffer_valid = 1'b0;
    end
    if (qr_store_valid) begin
      model_buffer = qr_store_group;
      model_buffer_valid = 1'b1;
      last_write_cycle = cycle_count;
    end

    // A claim takes effect one cycle after it arrives.
    if (model_claim_valid) begin
      for (int group = 0; group < MAX_GROUPS; group++) begin
        model_valid[model_claim_bank][group] = 1'b0;
      end
      model_regularize[model_claim_bank] = model_claim_regularize;
      model_layers[model_claim_bank] = model_claim_layers;
      model_ports[model_claim_bank] = model_claim_ports;
    end
    model_claim_valid = fetch_store_claim_valid;
    model_claim_bank = fetch_store_claim_bank;
    model_claim_regularize = fetch_store_claim_regularize;
    model_claim_layers = fetch_store_claim_layers;
    model_claim_ports = fetch_store_claim_ports;

    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (!tim_sym_table[tag].valid) begin
        model_next_k[tag] = 0;
      end else if (rot_store_done_valid && rot_store_done_tag == sym_tag_t'(tag)) begin
        model_next_k[tag] = int'(rot_store_done_k) + 1;
      end
    end

    @(negedge clk);
    qr_store_valid = 1'b0;
    fetch_store_claim_valid = 1'b0;
    rot_store_rd_valid = 1'b0;
    rot_store_done_valid = 1'b0;
  endtask

  // STIMULUS HELPERS
  function automatic chan_group_t random_group(input bit bank, input group_t group,
                                               input bit error);
    chan_group_t value;
    for (int word = 0; word < ($bits(chan_group_t) + 31) / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    value.bank  = bank;
    value.group = group;
    value.error = error;
    return value;
  endfunction

  task automatic write_group(input bit bank, input group_t group, input bit error);
    while (cycle_count - last_write_cycle < 8) step();
    qr_store_valid = 1'b1;
    qr_store_group = random_group(bank, group, error);
    step();
  endtask

  task automatic read_group(input bit bank, input group_t group);
    while (cycle_count - last_read_cycle < 2) step();
    rot_store_rd_valid = 1'b1;
    rot_store_rd_bank  = bank;
    rot_store_rd_group = group;
    step();
  endtask

  task automatic claim_bank(input bit bank, input bit [2:0] layers, input bit [3:0] ports,
                            input bit regularize);
    fetch_store_claim_valid = 1'b1;
    fetch_store_claim_bank = bank;
    fetch_store_claim_layers = layers;
    fetch_store_claim_ports = ports;
    fetch_store_claim_regularize = regularize;
    step();
  endtask

  task automatic set_entry(input int tag, input bit valid, input bit bank,
                           input logic [K_W:0] live_limit);
    tim_sym_table[tag] = '0;
    tim_sym_table[tag].valid = valid;
    tim_sym_table[tag].bank = bank;
    tim_sym_table[tag].live_limit = live_limit;
  endtask

  task automatic done_event(input sym_tag_t tag, input re_index_t k);
    rot_store_done_valid = 1'b1;
    rot_store_done_tag = tag;
    rot_store_done_k = k;
    step();
  endtask

  // DIRECTED CASES
  task automatic case_write_read();
    claim_bank(1'b0, 3'd3, 4'd6, 1'b1);
    claim_bank(1'b1, 3'd4, 4'd8, 1'b0);
    for (int index = 0; index < 24; index++) begin
      write_group(1'(index % 2), group_t'((index * 37) % MAX_GROUPS), index % 7 == 3);
    end
    repeat (4) step();
    for (int index = 0; index < 24; index++) begin
      read_group(1'(index % 2), group_t'((index * 37) % MAX_GROUPS));
    end
    read_group(1'b0, group_t'(MAX_GROUPS));
    read_group(1'b1, group_t'(1023));
    repeat (2) step();
  endtask

  // Every group of a bank, so that every word of every level and every tile boundary is
  // written and read back.
  task automatic case_every_group();
    claim_bank(1'b1, 3'd4, 4'd8, 1'b0);
    for (int group = 0; group < MAX_GROUPS; group++) begin
      write_group(1'b1, group_t'(group), 1'b0);
    end
    repeat (4) step();
    for (int group = 0; group < MAX_GROUPS; group++) begin
      read_group(1'b1, group_t'(group));
    end
    repeat (2) step();
  endtask

  // The read on the write's first cycle wins, the write lands one cycle later.
  task automatic case_read_wins();
    claim_bank(1'b1, 3'd2, 4'd4, 1'b1);
    while (cycle_count - last_write_cycle < 8 || cycle_count - last_read_cycle < 2) step();
    qr_store_valid = 1'b1;
    qr_store_group = random_group(1'b1, group_t'(5), 1'b0);
    step();
    rot_store_rd_valid = 1'b1;
    rot_store_rd_bank  = 1'b1;
    rot_store_rd_group = group_t'(5);
    step();
    check(store_rot_rd_group_valid == 1'b0, "read-wins read sees the old valid bit");
    check(!store_fetch_written_valid, "no write on the read cycle");
    step();
    check(store_fetch_written_valid && store_fetch_written_bank, "write one cycle later");
    read_group(1'b1, group_t'(5));
    check(store_rot_rd_group_valid, "group valid after the delayed write");

    // Reads of the other bank never delay a write.
    while (cycle_count - last_write_cycle < 8 || cycle_count - last_read_cycle < 2) step();
    qr_store_valid = 1'b1;
    qr_store_group = random_group(1'b1, group_t'(6), 1'b0);
    step();
    rot_store_rd_valid = 1'b1;
    rot_store_rd_bank  = 1'b0;
    rot_store_rd_group = group_t'(6);
    step();
    check(store_fetch_written_valid, "write beside a read of the other bank");
    step();
  endtask

  // TILING CASES
  // The tiles are counted here from the word address alone, as 256-word cuts of one RAM with
  // level L of group g at word 819 L + g.
  localparam int QH_TILE_WORDS = 256;
  localparam int QH_TILES = (MAX_LAYERS * MAX_GROUPS + QH_TILE_WORDS - 1) / QH_TILE_WORDS;

  function automatic int qh_tile_of(input int level, input int group);
    return (level * MAX_GROUPS + group) / QH_TILE_WORDS;
  endfunction

  // Groups whose word of some level is the last or first word of a tile, with 0 and 818,
  // whose words sit side by side in the three tiles that two levels share.
  function automatic void tile_edge_groups(ref int groups[$]);
    groups.delete();
    groups.push_back(0);
    groups.push_back(MAX_GROUPS - 1);
    for (int level = 0; level < MAX_LAYERS; level++) begin
      for (
          int edge_word = QH_TILE_WORDS;
          edge_word < QH_TILES * QH_TILE_WORDS;
          edge_word += QH_TILE_WORDS
      ) begin
        for (int word = edge_word - 1; word <= edge_word; word++) begin
          int group;
          group = word - level * MAX_GROUPS;
          if (group > 0 && group < MAX_GROUPS - 1) groups.push_back(group);
        end
      end
    end
  endfunction

  // The tiles each level of the read group selects, on the read cycle.
  task automatic check_tile_decode(input bit bank, input group_t group);
    logic [MAX_LAYERS-1:0][QH_TILES-1:0] decoded;
    logic [QH_TILES-1:0] taken;
    decoded = bank ? u_dut.g_bank[1].qh_level_tile : u_dut.g_bank[0].qh_level_tile;
    taken   = '0;
    for (int level = 0; level < MAX_LAYERS; level++) begin
      logic [QH_TILES-1:0] expected;
      expected = '0;
      expected[qh_tile_of(level, int'(group))] = 1'b1;
      check(decoded[level] == expected, $sformatf(
            "bank %0d group %0d level %0d in tiles %b, expected %b",
            bank,
            group,
            level,
            decoded[level],
            expected
            ));
      check((taken & decoded[level]) == '0, $sformatf(
            "bank %0d group %0d level %0d shares a tile", bank, group, level));
      taken |= decoded[level];
    end
  endtask

  // Every group of both banks selects one tile per level, four different ones.
  task automatic case_tile_map();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int group = 0; group < MAX_GROUPS; group++) begin
        while (cycle_count - last_read_cycle < 2) step();
        rot_store_rd_valid = 1'b1;
        rot_store_rd_bank  = 1'(bank);
        rot_store_rd_group = group_t'(group);
        #1;
        check_tile_decode(1'(bank), group_t'(group));
        step();
      end
    end
    repeat (2) step();
  endtask

  // The tile-edge groups of both banks, written in rising and then in falling order and read
  // back after each pass, so a word that lands on a neighbour shows in either direction.
  task automatic case_tile_edges();
    int groups[$];
    tile_edge_groups(groups);
    claim_bank(1'b0, 3'd4, 4'd8, 1'b0);
    claim_bank(1'b1, 3'd4, 4'd8, 1'b1);
    step();
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) groups.reverse();
      foreach (groups[index]) begin
        write_group(1'b0, group_t'(groups[index]), 1'b0);
        write_group(1'b1, group_t'(groups[index]), 1'b0);
      end
      repeat (4) step();
      foreach (groups[index]) begin
        read_group(1'(index % 2), group_t'(groups[index]));
        read_group(1'((index + 1) % 2), group_t'(groups[index]));
      end
    end
    repeat (2) step();
  endtask

  // A write drained on a read of its own bank, where the two groups have words side by side
  // in the shared tiles (818 and 0) or on both sides of a tile edge (204 and 205).
  task automatic write_under_read(input bit bank, input group_t written, input group_t read);
    while (cycle_count - last_write_cycle < 8 || cycle_count - last_read_cycle < 2) step();
    qr_store_valid = 1'b1;
    qr_store_group = random_group(bank, written, 1'b0);
    step();
    rot_store_rd_valid = 1'b1;
    rot_store_rd_bank  = bank;
    rot_store_rd_group = read;
    step();
    check(!store_fetch_written_valid, "no write on the cycle of a read of its bank");
    step();
    check(store_fetch_written_valid && store_fetch_written_bank == bank,
          "write one cycle after the read of its bank");
    read_group(bank, written);
    read_group(bank, read);
  endtask

  task automatic case_same_bank();
    claim_bank(1'b0, 3'd4, 4'd8, 1'b0);
    claim_bank(1'b1, 3'd4, 4'd8, 1'b0);
    step();
    write_group(1'b0, group_t'(0), 1'b0);
    write_group(1'b0, group_t'(MAX_GROUPS - 1), 1'b0);
    write_group(1'b1, group_t'(204), 1'b0);
    write_group(1'b1, group_t'(205), 1'b0);
    write_under_read(1'b0, group_t'(MAX_GROUPS - 1), group_t'(0));
    write_under_read(1'b0, group_t'(0), group_t'(MAX_GROUPS - 1));
    write_under_read(1'b1, group_t'(205), group_t'(204));
    write_under_read(1'b1, group_t'(204), group_t'(205));
    repeat (2) step();
  endtask

  // Reads alternate between the banks on every second cycle, the same group holds other data
  // in each, and writes drain beside them: to the bank not read on that cycle, and to the bank
  // whose read returns on that cycle, in tiles other than the read's. A claim of one bank while the other is read, as at a
  // bank change, leaves the read bank alone.
  task automatic case_bank_swap();
    claim_bank(1'b0, 3'd4, 4'd8, 1'b0);
    claim_bank(1'b1, 3'd3, 4'd6, 1'b1);
    step();
    write_group(1'b0, group_t'(300), 1'b0);
    write_group(1'b1, group_t'(300), 1'b0);
    write_group(1'b1, group_t'(301), 1'b0);
    repeat (8) step();
    for (int index = 0; index < 6; index++) begin
      read_group(1'(index % 2), group_t'(300));
    end

    // Drain beside a read of the other bank
    while (cycle_count - last_write_cycle < 8 || cycle_count - last_read_cycle < 2) step();
    qr_store_valid = 1'b1;
    qr_store_group = random_group(1'b0, group_t'(301), 1'b0);
    step();
    rot_store_rd_valid = 1'b1;
    rot_store_rd_bank  = 1'b1;
    rot_store_rd_group = group_t'(300);
    step();
    check(store_fetch_written_valid && !store_fetch_written_bank,
          "write beside a read of the other bank");

    // Drain on the response cycle of a read of the same bank
    while (cycle_count - last_write_cycle < 8 || cycle_count - last_read_cycle < 2) step();
    rot_store_rd_valid = 1'b1;
    rot_store_rd_bank = 1'b1;
    rot_store_rd_group = group_t'(301);
    qr_store_valid = 1'b1;
    qr_store_group = random_group(1'b1, group_t'(600), 1'b0);
    step();
    step();
    check(store_fetch_written_valid && store_fetch_written_bank,
          "write on the response cycle of a read of its bank");
    read_group(1'b1, group_t'(600));
    read_group(1'b1, group_t'(300));
    read_group(1'b0, group_t'(301));
    read_group(1'b1, group_t'(301));

    // Claim and reload bank 0 while bank 1 is read
    claim_bank(1'b0, 3'd2, 4'd4, 1'b1);
    for (int index = 0; index < 8; index++) begin
      write_group(1'b0, group_t'(300 + index), 1'b0);
      read_group(1'b1, group_t'(300 + index % 2));
    end
    repeat (4) step();
    for (int index = 0; index < 8; index++) read_group(1'b0, group_t'(300 + index));
    read_group(1'b1, group_t'(300));
    read_group(1'b1, group_t'(301));
    repeat (2) step();
  endtask

  task automatic case_release();
    claim_bank(1'b0, 3'd4, 4'd8, 1'b1);
    set_entry(0, 1'b1, 1'b0, 13'd10);
    step();
    step();
    check(store_fetch_bank_busy == 2'b01, "bound bank busy");
    for (int k = 0; k < 9; k++) done_event(2'd0, re_index_t'(k));
    step();
    check(store_fetch_bank_busy == 2'b01, "busy before the last read");
    done_event(2'd0, re_index_t'(9));
    step();
    check(store_fetch_bank_busy == 2'b00, "free after the last read");

    // A second symbol on the same bank keeps it.
    set_entry(0, 1'b0, 1'b0, 13'd0);
    step();
    set_entry(1, 1'b1, 1'b0, 13'd6);
    set_entry(2, 1'b1, 1'b0, 13'd4);
    step();
    for (int k = 0; k < 4; k++) done_event(2'd2, re_index_t'(k));
    step();
    check(store_fetch_bank_busy == 2'b01, "kept by the later symbol");
    for (int k = 0; k < 6; k++) done_event(2'd1, re_index_t'(k));
    step();
    check(store_fetch_bank_busy == 2'b00, "free after both symbols");

    // A flush lowers the limit below the next k and frees at once.
    set_entry(1, 1'b0, 1'b0, 13'd0);
    set_entry(2, 1'b0, 1'b0, 13'd0);
    step();
    set_entry(3, 1'b1, 1'b1, 13'd100);
    step();
    for (int k = 0; k < 5; k++) done_event(2'd3, re_index_t'(k));
    step();
    check(store_fetch_bank_busy == 2'b10, "busy mid symbol");
    tim_sym_table[3].live_limit = (K_W + 1)'(5);
    step();
    step();
    check(store_fetch_bank_busy == 2'b00, "free after a flush to read REs");
    tim_sym_table[3].live_limit = (K_W + 1)'(0);
    step();

    // Ignored, channel-miss and aborted symbols do not hold a bank, the slot hold does.
    set_entry(0, 1'b1, 1'b1, 13'd20);
    tim_sym_table[0].ignored = 1'b1;
    set_entry(1, 1'b1, 1'b0, 13'd20);
    tim_sym_table[1].channel_miss = 1'b1;
    step();
    step();
    check(store_fetch_bank_busy == 2'b00, "ignored and missing symbols hold nothing");
    tim_hold_valid = 1'b1;
    tim_hold_bank  = 1'b1;
    step();
    step();
    check(store_fetch_bank_busy == 2'b10, "slot hold");
    tim_hold_valid = 1'b0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) set_entry(tag, 1'b0, 1'b0, 13'd0);
    step();
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      bit [1:0] busy;
      bit write_now;
      write_now = (cycle_count - last_write_cycle >= 8) && ($urandom_range(99) < 30);
      if (write_now) begin
        qr_store_valid = 1'b1;
        qr_store_group = random_group(1'($urandom_range(1)), group_t
                                      '($urandom_range(MAX_GROUPS - 1)), $urandom_range(9) == 0);
      end
      if ((cycle_count - last_read_cycle >= 2) && ($urandom_range(99) < 45)) begin
        rot_store_rd_valid = 1'b1;
        rot_store_rd_bank = 1'($urandom_range(1));
        rot_store_rd_group = ($urandom_range(19) == 0) ? group_t'($urandom_range(1023)) :
            group_t'($urandom_range(MAX_GROUPS - 1));
      end
      if ($urandom_range(49) == 0) begin
        int tag;
        tag = $urandom_range(NUM_SYM_TAGS - 1);
        set_entry(tag, $urandom_range(3) != 0, 1'($urandom_range(1)), 13'($urandom_range(24)));
        tim_sym_table[tag].ignored = ($urandom_range(7) == 0);
        tim_sym_table[tag].channel_miss = ($urandom_range(7) == 0);
      end
      if ($urandom_range(99) < 30) begin
        rot_store_done_valid = 1'b1;
        rot_store_done_tag = sym_tag_t'($urandom_range(NUM_SYM_TAGS - 1));
        rot_store_done_k = re_index_t'($urandom_range(24));
      end
      if ($urandom_range(299) == 0) begin
        tim_hold_valid = !tim_hold_valid;
        tim_hold_bank  = 1'($urandom_range(1));
      end
      // A claim needs the bank free in the registered flags, as the fetch unit sees them, and
      // on this cycle, as the fetch unit's held loads guarantee.
      busy = model_busy() | store_fetch_bank_busy;
      if ($urandom_range(199) == 0) begin
        bit bank;
        bank = 1'($urandom_range(1));
        if (!busy[bank] && !(write_now && qr_store_group.bank == bank)) begin
          fetch_store_claim_valid = 1'b1;
          fetch_store_claim_bank = bank;
          fetch_store_claim_layers = 3'($urandom_range(4, 1));
          fetch_store_claim_ports = 4'($urandom_range(8, 2));
          fetch_store_claim_regularize = 1'($urandom_range(1));
        end
      end
      step();
    end
  endtask

  // SEQUENCE
  initial begin
    checks = 0;
    last_write_cycle = -100;
    last_read_cycle = -100;
    qr_store_valid = 1'b0;
    qr_store_group = '0;
    fetch_store_claim_valid = 1'b0;
    fetch_store_claim_bank = 1'b0;
    fetch_store_claim_layers = '0;
    fetch_store_claim_ports = '0;
    fetch_store_claim_regularize = 1'b0;
    tim_sym_table = '0;
    tim_hold_valid = 1'b0;
    tim_hold_bank = 1'b0;
    rot_store_rd_valid = 1'b0;
    rot_store_rd_bank = 1'b0;
    rot_store_rd_group = '0;
    rot_store_done_valid = 1'b0;
    rot_store_done_tag = '0;
    rot_store_done_k = '0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case_write_read();
    case_every_group();
    case_read_wins();
    case_tile_map();
    case_tile_edges();
    case_same_bank();
    case_bank_swap();
    case_release();
    random_traffic();

    // Reset in mid-traffic clears the valid bits, and the first cycle after it takes a write.
    rst_n = 1'b0;
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    last_write_cycle = -100;
    qr_store_valid = 1'b1;
    qr_store_group = random_group(1'b0, group_t'(3), 1'b0);
    step();
    read_group(1'b0, group_t'(4));
    read_group(1'b0, group_t'(3));
    check(store_rot_rd_group_valid, "write in the first cycle after reset");
    random_traffic();

    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
