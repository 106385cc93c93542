// Unit test of asd_chan_fetch against a memory model and a scoreboard written from the specification.
module tb_chan_fetch;
  import asd_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NUM_BANKS = 2;
  localparam int WRITE_DELAY = 30;
  localparam int PAGE_BYTES = 4096;
  localparam int RATE_WINDOW = 20 * 256;  // steady state after the first round of bursts

  typedef logic [SLOT_W+SYMIDX_W-1:0] key_t;

  typedef struct {
    logic [ADDR_W-1:0] address;
    int beats;
    bit noise;
  } burst_plan_t;

  typedef struct {
    chan_desc_t desc;
    int next_group;
    bit discarded;
    bit open;
  } load_t;

  typedef struct {
    bit dropped;
    bit error;
    int beats;
    int seen;
  } burst_seen_t;

  logic clk;
  logic rst_n;
  logic mem_rst_n;

  // DUT PORTS
  logic regs_fetch_desc_valid;
  chan_desc_t regs_fetch_desc;
  logic fetch_regs_desc_pop;
  logic fetch_regs_desc_discard;
  logic fetch_regs_axi_error;
  logic tim_bind_valid;
  sym_tag_t tim_bind_tag;
  logic [SLOT_W-1:0] tim_bind_slot;
  logic [SYMIDX_W-1:0] tim_bind_symbol;
  logic fetch_tim_bind_valid;
  logic fetch_tim_bind_hit;
  logic fetch_tim_bind_bank;
  logic [2:0] fetch_tim_bind_layers;
  logic [3:0] fetch_tim_bind_ports;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic tim_hold_valid;
  logic tim_hold_bank;
  logic fetch_store_claim_valid;
  logic fetch_store_claim_bank;
  logic [2:0] fetch_store_claim_layers;
  logic [3:0] fetch_store_claim_ports;
  logic fetch_store_claim_regularize;
  logic [1:0] store_fetch_bank_busy;
  logic store_fetch_written_valid;
  logic store_fetch_written_bank;
  logic fetch_qr_valid;
  logic qr_fetch_ready;
  qr_in_t fetch_qr_group;
  logic m_axi_ch_arvalid;
  logic m_axi_ch_arready;
  logic [ADDR_W-1:0] m_axi_ch_araddr;
  logic [7:0] m_axi_ch_arlen;
  logic [2:0] m_axi_ch_arsize;
  logic [1:0] m_axi_ch_arburst;
  logic [AXI_ID_W-1:0] m_axi_ch_arid;
  logic [3:0] m_axi_ch_arcache;
  logic [2:0] m_axi_ch_arprot;
  logic m_axi_ch_rvalid;
  logic m_axi_ch_rready;
  logic [AXI_DATA_W-1:0] m_axi_ch_rdata;
  logic [1:0] m_axi_ch_rresp;
  logic m_axi_ch_rlast;

  asd_chan_fetch u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_fetch_desc_valid       (regs_fetch_desc_valid),
      .regs_fetch_desc             (regs_fetch_desc),
      .fetch_regs_desc_pop         (fetch_regs_desc_pop),
      .fetch_regs_desc_discard     (fetch_regs_desc_discard),
      .fetch_regs_axi_error        (fetch_regs_axi_error),
      .tim_bind_valid              (tim_bind_valid),
      .tim_bind_tag                (tim_bind_tag),
      .tim_bind_slot               (tim_bind_slot),
      .tim_bind_symbol             (tim_bind_symbol),
      .fetch_tim_bind_valid        (fetch_tim_bind_valid),
      .fetch_tim_bind_hit          (fetch_tim_bind_hit),
      .fetch_tim_bind_bank         (fetch_tim_bind_bank),
      .fetch_tim_bind_layers       (fetch_tim_bind_layers),
      .fetch_tim_bind_ports        (fetch_tim_bind_ports),
      .tim_sym_table               (tim_sym_table),
      .tim_hold_valid              (tim_hold_valid),
      .tim_hold_bank               (tim_hold_bank),
      .fetch_store_claim_valid     (fetch_store_claim_valid),
      .fetch_store_claim_bank      (fetch_store_claim_bank),
      .fetch_store_claim_layers    (fetch_store_claim_layers),
      .fetch_store_claim_ports     (fetch_store_claim_ports),
      .fetch_store_claim_regularize(fetch_store_claim_regularize),
      .store_fetch_bank_busy       (store_fetch_bank_busy),
      .store_fetch_written_valid   (store_fetch_written_valid),
      .store_fetch_written_bank    (store_fetch_written_bank),
      .fetch_qr_valid              (fetch_qr_valid),
      .qr_fetch_ready              (qr_fetch_ready),
      .fetch_qr_group              (fetch_qr_group),
      .m_axi_ch_arvalid            (m_axi_ch_arvalid),
      .m_axi_ch_arready            (m_axi_ch_arready),
      .m_axi_ch_araddr             (m_axi_ch_araddr),
      .m_axi_ch_arlen              (m_axi_ch_arlen),
      .m_axi_ch_arsize             (m_axi_ch_arsize),
      .m_axi_ch_arburst            (m_axi_ch_arburst),
      .m_axi_ch_arid               (m_axi_ch_arid),
      .m_axi_ch_arcache            (m_axi_ch_arcache),
      .m_axi_ch_arprot             (m_axi_ch_arprot),
      .m_axi_ch_rvalid             (m_axi_ch_rvalid),
      .m_axi_ch_rready             (m_axi_ch_rready),
      .m_axi_ch_rdata              (m_axi_ch_rdata),
      .m_axi_ch_rresp              (m_axi_ch_rresp),
      .m_axi_ch_rlast              (m_axi_ch_rlast),
      .m_axi_ch_rid                ('0)
  );

  chan_fetch_mem u_mem (
      .clk             (clk),
      .mem_rst_n       (mem_rst_n),
      .m_axi_ch_arvalid(m_axi_ch_arvalid),
      .m_axi_ch_arready(m_axi_ch_arready),
      .m_axi_ch_araddr (m_axi_ch_araddr),
      .m_axi_ch_arlen  (m_axi_ch_arlen),
      .m_axi_ch_rvalid (m_axi_ch_rvalid),
      .m_axi_ch_rready (m_axi_ch_rready),
      .m_axi_ch_rdata  (m_axi_ch_rdata),
      .m_axi_ch_rresp  (m_axi_ch_rresp),
      .m_axi_ch_rlast  (m_axi_ch_rlast)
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

  // TESTBENCH STATE
  int cycle;
  int checks;
  chan_desc_t queue[$];

  // Specification model of the held loads
  bit held[NUM_BANKS];
  bit bound[NUM_BANKS];
  sym_tag_t bound_tag[NUM_BANKS];
  key_t held_key[NUM_BANKS];
  bit last_key_valid;
  key_t last_key;
  load_t loads[NUM_BANKS];
  int active_bank;  // -1 when no load is being fetched
  burst_plan_t ar_expected[$];
  bit ar_old_pending;

  // Observations
  bit bind_answer_due;
  bit bind_expect_hit;
  bit bind_expect_bank;
  bit [2:0] bind_expect_layers;
  bit [3:0] bind_expect_ports;
  int expected_discards;
  int seen_discards;
  int expected_axi_errors;
  int seen_axi_errors;
  burst_seen_t bursts[$];
  int inflight[NUM_BANKS];
  int write_due[$];
  bit write_bank[$];
  int qr_ready_percent;
  bit [1:0] busy_force;
  int first_ar_cycle;
  int last_beat_cycle;
  int groups_delivered;
  int rate_first_beat;
  int rate_beats;
  bit count_reads;
  int beat_reads[logic [ADDR_W-1:0]];  // reads of each beat address of the load under test
  int page_end_bursts[2];  // H and noise bursts of that load that end on a 4 KB boundary

  task automatic check(input bit condition, input string what);
    if (!condition) $fatal(1, "cycle %0d: %s", cycle, what);
    checks++;
  endtask

  function automatic key_t key_of(input logic [SLOT_W-1:0] slot, input logic [SYMIDX_W-1:0] symbol);
    return {slot, symbol};
  endfunction

  function automatic bit key_newer(input key_t candidate, input key_t reference);
    int difference;
    difference = (int'(candidate) - int'(reference)) & 32'hfff;
    return difference >= 1 && difference <= 2047;
  endfunction

  function automatic logic [ADDR_W-1:0] h_address(input logic [ADDR_W-1:0] base, input int group);
    return (base & ~ADDR_W'(127)) + ADDR_W'(128 * group);
  endfunction

  function automatic logic [ADDR_W-1:0] noise_address(input logic [ADDR_W-1:0] base,
                                                      input int group);
    return (base & ~ADDR_W'(31)) + ADDR_W'(32 * (group / 16));
  endfunction

  // Burst sequence of a load, by the issue rule of the specification.
  task automatic plan_bursts(input logic [ADDR_W-1:0] h_base, input logic [ADDR_W-1:0] noise_base,
                             input group_t group_count, output burst_plan_t plan[$]);
    int groups;
    int h;
    int n;
    groups = int'(group_count);
    h = 0;
    n = 0;
    plan.delete();
    while (h < groups) begin
      burst_plan_t burst;
      if (n <= h && n < groups) begin
        int beats;
        burst.address = (noise_base & ~ADDR_W'(31)) + ADDR_W'(2 * n);
        beats = 16;
        if (128 - int'(burst.address[11:5]) < beats) beats = 128 - int'(burst.address[11:5]);
        if ((groups - n + 15) / 16 < beats) beats = (groups - n + 15) / 16;
        burst.beats = beats;
        burst.noise = 1'b1;
        n = n + 16 * beats;
        if (n > groups) n = groups;
      end else begin
        int count;
        burst.address = h_address(h_base, h);
        count = 4;
        if (groups - h < count) count = groups - h;
        if (32 - int'(burst.address[11:7]) < count) count = 32 - int'(burst.address[11:7]);
        if (n - h < count) count = n - h;
        burst.beats = 4 * count;
        burst.noise = 1'b0;
        h = h + count;
      end
      plan.push_back(burst);
    end
  endtask

  function automatic qr_in_t expected_group(input logic [ADDR_W-1:0] h_base,
                                            input logic [ADDR_W-1:0] noise_base,
                                            input logic [2:0] layers, input logic [3:0] ports,
                                            input bit regularize, input bit bank, input int group);
    qr_in_t item;
    logic [AXI_DATA_W-1:0] noise_beat;
    item = '0;
    item.bank = bank;
    item.group = group_t'(group);
    item.layers = layers;
    item.ports = ports;
    item.regularize = regularize;
    noise_beat = u_mem.beat_data(noise_address(noise_base, group));
    item.inv_noise = noise_beat[16*(group%16)+:16];
    item.error = u_mem.in_error(noise_address(noise_base, group));
    for (int beat = 0; beat < 4; beat++) begin
      logic [ADDR_W-1:0] address;
      logic [AXI_DATA_W-1:0] data;
      address = h_address(h_base, group) + ADDR_W'(32 * beat);
      data = u_mem.beat_data(address);
      if (u_mem.in_error(address)) item.error = 1'b1;
      for (int pair = 0; pair < 2; pair++) begin
        for (int col = 0; col < MAX_LAYERS; col++) begin
          int row;
          row = 2 * beat + pair;
          if (row < int'(ports) && col < int'(layers)) begin
            item.h[row][col] = data[32*(pair*4+col)+:32];
          end
        end
      end
    end
    return item;
  endfunction

  function automatic chan_desc_t make_desc(
      input int slot, input int symbol, input logic [ADDR_W-1:0] h_base,
      input logic [ADDR_W-1:0] noise_base, input int groups, input int layers, input int ports);
    chan_desc_t desc;
    desc = '0;
    desc.slot = SLOT_W'(slot % 256);
    desc.symbol = SYMIDX_W'(symbol % 16);
    desc.h_base = h_base;
    desc.noise_base = noise_base;
    desc.group_size = GROUP_4;
    desc.group_count = group_t'(groups % 1024);
    desc.layers = 3'(layers % 8);
    desc.ports = 4'(ports % 16);
    desc.regularize = 1'(slot % 2);
    return desc;
  endfunction

  // The previous load ends when its last group reaches the output register.
  function automatic bit last_group_waiting();
    return fetch_qr_valid && int'(fetch_qr_group.bank) == active_bank &&
        int'(fetch_qr_group.group) + 1 == int'(loads[active_bank].desc.group_count) &&
        loads[active_bank].next_group + 1 == int'(loads[active_bank].desc.group_count);
  endfunction

  task automatic discard_active();
    loads[active_bank].discarded = 1'b1;
    ar_expected.delete();
    ar_old_pending = m_axi_ch_arvalid;
    foreach (bursts[index]) bursts[index].dropped = 1'b1;
    active_bank = -1;
  endtask

  task automatic model_reset();
    queue.delete();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      held[bank] = 1'b0;
      bound[bank] = 1'b0;
      loads[bank].open = 1'b0;
      inflight[bank] = 0;
    end
    last_key_valid = 1'b0;
    active_bank = -1;
    ar_expected.delete();
    ar_old_pending = 1'b0;
    foreach (bursts[index]) bursts[index].dropped = 1'b1;
    bind_answer_due = 1'b0;
    write_due.delete();
    write_bank.delete();
  endtask

  // ONE CYCLE
  bit bind_request;
  sym_tag_t bind_tag;
  key_t bind_key;

  task automatic step();
    bit stale;
    regs_fetch_desc_valid = (queue.size() != 0);
    regs_fetch_desc = (queue.size() != 0) ? queue[0] : '0;
    tim_bind_valid = bind_request;
    tim_bind_tag = bind_tag;
    {tim_bind_slot, tim_bind_symbol} = bind_key;
    qr_fetch_ready = ($urandom_range(99) < qr_ready_percent);
    store_fetch_bank_busy = busy_force;
    store_fetch_written_valid = (write_due.size() != 0 && write_due[0] == cycle);
    store_fetch_written_bank = store_fetch_written_valid ? write_bank[0] : 1'b0;
    #1;

    // Bind answer for the request of the previous cycle
    check(fetch_tim_bind_valid == bind_answer_due, "bind answer on the cycle after the request");
    if (bind_answer_due) begin
      check(fetch_tim_bind_hit == bind_expect_hit, "bind hit");
      if (bind_expect_hit) begin
        check(
            fetch_tim_bind_bank == bind_expect_bank && fetch_tim_bind_layers ==
              bind_expect_layers && fetch_tim_bind_ports == bind_expect_ports,
            "bind bank and counts");
      end
    end
    bind_answer_due = bind_request;

    // Bind request of this cycle
    if (bind_request) begin
      bind_expect_hit = 1'b0;
      for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
        if (held[bank] && held_key[bank] == bind_key) begin
          bind_expect_hit = 1'b1;
          bind_expect_bank = 1'(bank);
          bind_expect_layers = loads[bank].desc.layers;
          bind_expect_ports = loads[bank].desc.ports;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (held[bank] && !key_newer(held_key[bank], bind_key) && held_key[bank] != bind_key) begin
          held[bank] = 1'b0;
          if (!bound[bank]) begin
            expected_discards++;
            if (active_bank == bank) discard_active();
          end
        end
      end
      if (bind_expect_hit) begin
        bound[bind_expect_bank] = 1'b1;
        bound_tag[bind_expect_bank] = bind_tag;
      end
      last_key_valid = 1'b1;
      last_key = bind_key;
      check(!fetch_regs_desc_pop && !fetch_store_claim_valid, "no pop or claim on a request");
    end

    // Symbol table discards
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (held[bank] && bound[bank] && tim_sym_table[bound_tag[bank]].valid &&
          (tim_sym_table[bound_tag[bank]].ignored ||
           tim_sym_table[bound_tag[bank]].live_limit == '0) &&
          !(tim_hold_valid && tim_hold_bank == 1'(bank))) begin
        held[bank] = 1'b0;
        if (active_bank == bank) discard_active();
      end
    end

    // Head of the descriptor queue
    stale = (queue.size() != 0) && last_key_valid &&
        !key_newer(key_of(queue[0].slot, queue[0].symbol), last_key);
    if (queue.size() != 0 && stale && !bind_request) begin
      check(fetch_regs_desc_pop && !fetch_store_claim_valid, "stale head popped");
      expected_discards++;
    end
    if (fetch_store_claim_valid) begin
      int bank;
      bank = int'(fetch_store_claim_bank);
      check(fetch_regs_desc_pop && !stale, "claim pops a current head");
      check(
          !held[bank] && !busy_force[bank] && inflight[bank] == 0 &&
            !(fetch_qr_valid && fetch_qr_group.bank == 1'(bank)),
          "claim of a free bank");
      check(active_bank < 0 || last_group_waiting(), "one load fetched at a time");
      check(
          bank == 0 || held[0] || busy_force[0] || inflight[0] != 0 ||
            (fetch_qr_valid && fetch_qr_group.bank == 1'b0),
          "lowest free bank claimed");
      check(
          fetch_store_claim_layers == queue[0].layers && fetch_store_claim_ports ==
            queue[0].ports && fetch_store_claim_regularize == queue[0].regularize,
          "claim fields");
      held[bank] = 1'b1;
      bound[bank] = 1'b0;
      held_key[bank] = key_of(queue[0].slot, queue[0].symbol);
      loads[bank].desc = queue[0];
      loads[bank].next_group = 0;
      loads[bank].discarded = 1'b0;
      loads[bank].open = 1'b1;
      if (queue[0].group_count != '0) begin
        check(ar_expected.size() == 0, "previous load fully issued");
        active_bank = bank;
        plan_bursts(queue[0].h_base, queue[0].noise_base, queue[0].group_count, ar_expected);
      end
    end
    if (fetch_regs_desc_pop) begin
      check(queue.size() != 0, "pop of an empty queue");
      void'(queue.pop_front());
    end

    // QR stream
    if (fetch_qr_valid && qr_fetch_ready) begin
      int bank;
      qr_in_t expected;
      bank = int'(fetch_qr_group.bank);
      check(loads[bank].open && loads[bank].next_group < int'(loads[bank].desc.group_count),
            "group of an open load");
      expected = expected_group(
          loads[bank].desc.h_base,
          loads[bank].desc.noise_base,
          loads[bank].desc.layers,
          loads[bank].desc.ports,
          loads[bank].desc.regularize,
          1'(bank),
          loads[bank].next_group
      );
      check(fetch_qr_group == expected, $sformatf(
            "group %0d of bank %0d: got %h expected %h",
            loads[bank].next_group,
            bank,
            fetch_qr_group,
            expected
            ));
      loads[bank].next_group++;
      groups_delivered++;
      if (loads[bank].discarded) loads[bank].open = 1'b0;
      if (active_bank == bank && loads[bank].next_group == int'(loads[bank].desc.group_count))
        active_bank = -1;
      inflight[bank]++;
      write_due.push_back(cycle + WRITE_DELAY);
      write_bank.push_back(1'(bank));
    end
    if (store_fetch_written_valid) begin
      inflight[store_fetch_written_bank]--;
      void'(write_due.pop_front());
      void'(write_bank.pop_front());
    end

    // Address channel
    if (m_axi_ch_arvalid && m_axi_ch_arready) begin
      burst_seen_t seen;
      check(
          m_axi_ch_arsize == 3'd5 && m_axi_ch_arburst == 2'b01 && m_axi_ch_arid == '0 &&
            m_axi_ch_arcache == 4'b0011 && m_axi_ch_arprot == 3'b000,
          "fixed AR fields");
      check(m_axi_ch_arlen <= 8'd15, $sformatf(
            "burst %h of %0d beats", m_axi_ch_araddr, int'(m_axi_ch_arlen) + 1));
      check(int'(m_axi_ch_araddr[11:0]) + 32 * (int'(m_axi_ch_arlen) + 1) <= PAGE_BYTES, $sformatf(
            "burst %h/%0d crosses a 4 KB boundary", m_axi_ch_araddr, int'(m_axi_ch_arlen) + 1));
      seen.dropped = 1'b0;
      if (ar_old_pending) begin
        ar_old_pending = 1'b0;
        seen.dropped   = 1'b1;
      end else begin
        check(ar_expected.size() != 0, "read issued with nothing planned");
        check(
            m_axi_ch_araddr == ar_expected[0].address && int'(m_axi_ch_arlen) + 1 ==
              ar_expected[0].beats,
            $sformatf(
            "burst %h/%0d, planned %s burst %h/%0d",
            m_axi_ch_araddr,
            int'(m_axi_ch_arlen) + 1,
            ar_expected[0].noise ? "noise" : "H",
            ar_expected[0].address,
            ar_expected[0].beats
            ));
        if (count_reads) begin
          if ((int'(m_axi_ch_araddr[11:0]) + 32 * (int'(m_axi_ch_arlen) + 1)) % PAGE_BYTES == 0)
            page_end_bursts[ar_expected[0].noise]++;
          for (int beat = 0; beat <= int'(m_axi_ch_arlen); beat++) begin
            logic [ADDR_W-1:0] address;
            address = m_axi_ch_araddr + ADDR_W'(32 * beat);
            beat_reads[address] = beat_reads.exists(address) ? beat_reads[address] + 1 : 1;
          end
        end
        void'(ar_expected.pop_front());
      end
      seen.error = 1'b0;
      seen.beats = int'(m_axi_ch_arlen) + 1;
      seen.seen  = 0;
      bursts.push_back(seen);
      if (first_ar_cycle < 0) first_ar_cycle = cycle;
    end

    // Read channel
    if (m_axi_ch_rvalid && m_axi_ch_rready) begin
      last_beat_cycle = cycle;
      if (rate_first_beat < 0) rate_first_beat = cycle;
      if (cycle >= rate_first_beat + MEM_LATENCY_MAX &&
          cycle < rate_first_beat + MEM_LATENCY_MAX + RATE_WINDOW)
        rate_beats++;
      check(bursts.size() != 0, "beat without a burst");
      if (m_axi_ch_rresp != 2'b00) bursts[0].error = 1'b1;
      bursts[0].seen++;
      check(m_axi_ch_rlast == (bursts[0].seen == bursts[0].beats), "rlast position");
      if (bursts[0].seen == bursts[0].beats) begin
        if (!bursts[0].dropped && bursts[0].error) expected_axi_errors++;
        void'(bursts.pop_front());
      end
    end

    if (fetch_regs_desc_discard) seen_discards++;
    if (fetch_regs_axi_error) seen_axi_errors++;
    bind_request = 1'b0;

    @(negedge clk);
    cycle++;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic push_and_wait(input chan_desc_t desc);
    int start;
    start = cycle;
    queue.push_back(desc);
    while (queue.size() != 0) begin
      step();
      if (cycle - start > 20000) $fatal(1, "cycle %0d: descriptor never claimed", cycle);
    end
  endtask

  task automatic request(input int tag, input int slot, input int symbol);
    bind_request = 1'b1;
    bind_tag = sym_tag_t'(tag % NUM_SYM_TAGS);
    bind_key = {SLOT_W'(slot % 256), SYMIDX_W'(symbol % 16)};
    step();
  endtask

  task automatic wait_idle(input int limit);
    int start;
    start = cycle;
    while (active_bank >= 0 || queue.size() != 0 || bursts.size() != 0 || fetch_qr_valid ||
           ar_expected.size() != 0) begin
      step();
      if (cycle - start > limit) $fatal(1, "cycle %0d: loads did not finish", cycle);
    end
    run(4);
  endtask

  task automatic finish_load(input int bank);
    check(loads[bank].discarded || loads[bank].next_group == int'(loads[bank].desc.group_count),
          $sformatf("load of bank %0d complete", bank));
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  // CASES
  // A descriptor waits in the queue through the quiet time after reset.
  task automatic case_first_load();
    int release_cycle;
    release_cycle  = cycle;
    first_ar_cycle = -1;
    queue.push_back(make_desc(1, 0, 32'h0001_0000, 32'h0008_0000, 37, 3, 5));
    wait_idle(20000);
    check(first_ar_cycle >= release_cycle + MEM_LATENCY_MAX, "quiet time after reset");
    finish_load(0);
  endtask

  task automatic case_random_loads(input int count);
    for (int index = 0; index < count; index++) begin
      logic [ADDR_W-1:0] h_base;
      logic [ADDR_W-1:0] noise_base;
      int layers;
      h_base = (ADDR_W'($urandom_range(255)) << 12) + ADDR_W'(128 * $urandom_range(31));
      noise_base = (ADDR_W'($urandom_range(767, 512)) << 12) + ADDR_W'(32 * $urandom_range(127));
      layers = $urandom_range(4, 1);
      push_and_wait(make_desc(
                    10 + index,
                    index % 14,
                    h_base,
                    noise_base,
                    $urandom_range(
                        120, 1
                    ),
                    layers,
                    $urandom_range(
                        8, layers)
                    ));
      request(index % NUM_SYM_TAGS, 10 + index, index % 14);
      wait_idle(60000);
    end
  endtask

  task automatic case_page_boundaries();
    for (int offset = 1; offset <= 6; offset++) begin
      logic [ADDR_W-1:0] h_base;
      logic [ADDR_W-1:0] noise_base;
      h_base = 32'h0004_0000 + ADDR_W'(PAGE_BYTES * offset - 128 * offset);
      noise_base = 32'h0009_0000 + ADDR_W'(PAGE_BYTES * offset - 32 * (offset + 1));
      push_and_wait(make_desc(40 + offset, 0, h_base, noise_base, 30 + 17 * offset, 4, 8));
      request(offset, 40 + offset, 0);
      wait_idle(60000);
    end
  endtask

  task automatic case_errors();
    u_mem.clear_errors();
    u_mem.add_error(32'h0002_0000 + 128 * 7 + 64, 32'h0002_0000 + 128 * 7 + 64);
    u_mem.add_error(32'h000a_0020, 32'h000a_0020);
    u_mem.add_error(32'h0002_0000 + 128 * 40, 32'h0002_0000 + 128 * 44 - 1);
    push_and_wait(make_desc(60, 0, 32'h0002_0000, 32'h000a_0000, 64, 4, 8));
    request(0, 60, 0);
    wait_idle(60000);
    u_mem.clear_errors();
    check(expected_axi_errors >= 3, "error bursts seen");
  endtask

  // Descriptor matching, release of bound loads and discards.
  task automatic case_binding();
    // Prefetch, bind, and release of the older bound load.
    push_and_wait(make_desc(80, 1, 32'h0003_0000, 32'h000b_0000, 20, 2, 4));
    wait_idle(60000);
    request(1, 80, 1);
    push_and_wait(make_desc(80, 2, 32'h0003_8000, 32'h000b_8000, 20, 4, 6));
    wait_idle(60000);
    request(2, 80, 2);
    run(3);

    // A miss, and a stale head that is popped and counted.
    request(3, 80, 3);
    queue.push_back(make_desc(80, 3, 32'h0003_0000, 32'h000b_0000, 20, 2, 4));
    run(10);
    check(queue.size() == 0, "stale head gone");

    // An unbound load older than a request is discarded while it is still fetching, and a
    // head that matches the request in the queue is a miss.
    u_mem.latency_min = 200;
    u_mem.latency_max = 256;
    push_and_wait(make_desc(81, 0, 32'h0005_0000, 32'h000c_0000, 600, 4, 8));
    queue.push_back(make_desc(81, 1, 32'h0006_0000, 32'h000d_0000, 30, 4, 8));
    run(400);
    check(active_bank >= 0, "long load still fetching");
    request(0, 81, 1);
    wait_idle(100000);

    // An ignored symbol drops its bound load in mid-fetch.
    push_and_wait(make_desc(82, 0, 32'h0007_0000, 32'h000e_0000, 500, 3, 3));
    run(300);
    request(2, 82, 0);
    run(200);
    check(active_bank >= 0, "bound load still fetching");
    tim_sym_table[2].valid   = 1'b1;
    tim_sym_table[2].ignored = 1'b1;
    run(2);
    tim_sym_table[2] = '0;
    wait_idle(100000);

    // A load that the slot holds survives an abort of its symbol and is fetched to the end.
    push_and_wait(make_desc(83, 0, 32'h0007_0000, 32'h000e_0000, 300, 3, 3));
    run(100);
    request(3, 83, 0);
    tim_hold_valid = 1'b1;
    tim_hold_bank  = bind_expect_bank;
    run(2);
    tim_sym_table[3].valid = 1'b1;
    tim_sym_table[3].live_limit = '0;
    run(4);
    tim_sym_table[3] = '0;
    wait_idle(100000);
    tim_hold_valid = 1'b0;

    // A busy bank is not claimed until the store frees it.
    busy_force = 2'b11;
    queue.push_back(make_desc(84, 0, 32'h0003_0000, 32'h000b_0000, 16, 2, 4));
    run(300);
    check(queue.size() == 1, "no claim while both banks are busy");
    busy_force = 2'b00;
    request(0, 83, 1);
    wait_idle(100000);
    u_mem.latency_min = 1;
    u_mem.latency_max = 256;
  endtask

  function automatic int count_dropped();
    int count;
    count = 0;
    foreach (bursts[index]) count += int'(bursts[index].dropped);
    return count;
  endfunction

  // A second discard while the bursts of the first are still draining.
  task automatic case_double_discard();
    u_mem.latency_min = 200;
    u_mem.latency_max = 256;
    u_mem.gap_percent = 0;
    push_and_wait(make_desc(85, 0, 32'h0014_0000, 32'h0015_0000, 600, 4, 8));
    run(300);
    queue.push_back(make_desc(85, 5, 32'h0016_0000, 32'h0017_0000, 600, 4, 8));
    request(1, 85, 1);
    while (queue.size() != 0) step();
    run(40);
    check(count_dropped() != 0 && bursts.size() > count_dropped(),
          "bursts of both loads in flight");
    request(2, 85, 6);
    wait_idle(100000);
    u_mem.latency_min = 1;
    u_mem.latency_max = 256;
    u_mem.gap_percent = 10;
  endtask

  // Reset with bursts outstanding and a descriptor in the first cycle after reset.
  task automatic case_reset_under_traffic();
    int release_cycle;
    u_mem.latency_min = 150;
    u_mem.latency_max = 256;
    push_and_wait(make_desc(90, 0, 32'h0010_0000, 32'h0011_0000, 400, 4, 8));
    request(0, 90, 0);
    run(600);
    check(u_mem.pending_count() != 0, "bursts outstanding at reset");
    reset_dut(3);
    release_cycle  = cycle;
    first_ar_cycle = -1;
    queue.push_back(make_desc(91, 0, 32'h0012_0000, 32'h0013_0000, 64, 4, 8));
    while (first_ar_cycle < 0) begin
      step();
      if (cycle - release_cycle > 5000) $fatal(1, "no read after reset");
    end
    check(first_ar_cycle >= release_cycle + MEM_LATENCY_MAX, "quiet time");
    check(first_ar_cycle >= last_beat_cycle + MEM_LATENCY_MAX, "quiet after the last stale beat");
    wait_idle(60000);
    finish_load(0);
    u_mem.latency_min = 1;
    u_mem.latency_max = 256;
  endtask

  // Loads of 1,008 groups or more, whose first noise burst has 63 or 64 beats to read. Each
  // count is fetched with its noise base on a 4 KB boundary, one beat below one and 40 beats
  // below one, and its H base three groups below a boundary.
  task automatic case_large_loads();
    int counts[3] = '{1008, 1009, 1023};
    int noise_room[3] = '{128, 1, 40};  // noise beats below the next 4 KB boundary
    int load;
    load = 0;
    foreach (counts[count_index]) begin
      foreach (noise_room[room_index]) begin
        logic [ADDR_W-1:0] h_base;
        logic [ADDR_W-1:0] noise_base;
        int groups;
        int bank;
        int delivered;
        int noise_beats;
        groups = counts[count_index];
        noise_beats = (groups + 15) / 16;
        h_base = 32'h0040_0000 + ADDR_W'(32'h0002_0000 * load) + ADDR_W'(PAGE_BYTES - 3 * 128);
        noise_base = 32'h0080_0000 + ADDR_W'(32'h0000_2000 * load) +
            ADDR_W'(PAGE_BYTES - 32 * noise_room[room_index]);
        beat_reads.delete();
        page_end_bursts = '{0, 0};
        count_reads = 1'b1;
        delivered = groups_delivered;
        push_and_wait(make_desc(100 + load, 0, h_base, noise_base, groups, 4, 8));
        bank = active_bank;
        check(bank >= 0, $sformatf("load of %0d groups fetching", groups));
        request(load, 100 + load, 0);
        wait_idle(100000);
        count_reads = 1'b0;
        finish_load(bank);
        check(groups_delivered - delivered == groups, $sformatf(
              "%0d groups sent to the QR for a load of %0d", groups_delivered - delivered, groups));

        // Every H beat and noise beat of the load is read by exactly one burst
        for (int group = 0; group < groups; group++) begin
          for (int beat = 0; beat < 4; beat++) begin
            logic [ADDR_W-1:0] address;
            address = h_address(h_base, group) + ADDR_W'(32 * beat);
            check(beat_reads.exists(address) && beat_reads[address] == 1, $sformatf(
                  "H beat %0d of group %0d read once", beat, group));
          end
        end
        for (int beat = 0; beat < noise_beats; beat++) begin
          logic [ADDR_W-1:0] address;
          address = noise_address(noise_base, 16 * beat);
          check(beat_reads.exists(address) && beat_reads[address] == 1, $sformatf(
                "noise beat %0d of %0d read once", beat, noise_beats));
        end
        check(beat_reads.num() == 4 * groups + noise_beats, $sformatf(
              "%0d beat addresses read for %0d groups", beat_reads.num(), groups));
        check(
            page_end_bursts[0] != 0 && (noise_room[room_index] > noise_beats ||
                                          page_end_bursts[1] != 0),
            "H and noise bursts that meet a 4 KB boundary");
        load++;
      end
    end
  endtask

  // Sustained rate over a window of whole burst rounds, after the first round.
  task automatic measure_rate(input int latency, input int slot, output real rate);
    u_mem.latency_min = latency;
    u_mem.latency_max = latency;
    u_mem.ready_percent = 100;
    u_mem.gap_percent = 0;
    qr_ready_percent = 100;
    run(20);
    push_and_wait(make_desc(slot, 0, 32'h0020_0000, 32'h0030_0000, MAX_GROUPS, 4, 8));
    request(slot % 4, slot, 0);
    rate_first_beat = -1;
    rate_beats = 0;
    wait_idle(100000);
    rate = real'(rate_beats) / real'(RATE_WINDOW);
  endtask

  // SEQUENCE
  initial begin
    real rate_256_round_trip;
    real rate_256_first_beat;
    checks = 0;
    cycle = 0;
    expected_discards = 0;
    seen_discards = 0;
    expected_axi_errors = 0;
    seen_axi_errors = 0;
    groups_delivered = 0;
    qr_ready_percent = 60;
    busy_force = 2'b00;
    bind_request = 1'b0;
    bind_tag = '0;
    bind_key = '0;
    tim_sym_table = '0;
    tim_hold_valid = 1'b0;
    tim_hold_bank = 1'b0;
    first_ar_cycle = -1;
    last_beat_cycle = -1;
    rate_first_beat = 0;
    rate_beats = 0;
    count_reads = 1'b0;
    u_mem.ready_percent = 70;
    u_mem.gap_percent = 10;
    model_reset();
    mem_rst_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    mem_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    case_first_load();
    case_random_loads(12);
    case_page_boundaries();
    case_errors();
    case_binding();
    case_double_discard();
    case_reset_under_traffic();
    case_large_loads();
    measure_rate(MEM_LATENCY_MAX - 16, 140, rate_256_round_trip);
    measure_rate(MEM_LATENCY_MAX, 141, rate_256_first_beat);

    run(10);
    check(seen_discards == expected_discards, $sformatf(
          "%0d discards counted, expected %0d", seen_discards, expected_discards));
    check(seen_axi_errors == expected_axi_errors, $sformatf(
          "%0d error bursts counted, expected %0d", seen_axi_errors, expected_axi_errors));
    $display("chan_fetch: %0d groups, %0d discards, %0d error bursts", groups_delivered,
             seen_discards, seen_axi_errors);
    $display("chan_fetch: %.4f beat per cycle with bursts outstanding 256 cycles",
             rate_256_round_trip);
    $display("chan_fetch: %.4f beat per cycle with 256 cycles to the first beat",
             rate_256_first_beat);
    check(rate_256_round_trip >= 0.5, "0.5 beat per cycle");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
