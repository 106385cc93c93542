// Unit test of asd_regs: map, reset values, commit rules, queue, interrupts and counters.
module tb_regs;
  import asd_pkg::*;

  localparam int WATCHDOG_CYCLES = 20_000_000;
  localparam int SATURATE_CYCLES = 16_777_220;  // 256 nodes a cycle passes 2^32

  // Offsets and field masks, typed in from the register section
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_INPUT_LEAD = 12'h00C;
  localparam logic [11:0] A_IRQ_RAW = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_CFG = 12'h040;
  localparam logic [11:0] A_ARM = 12'h060;
  localparam logic [11:0] A_ACT = 12'h080;
  localparam logic [11:0] A_DESC = 12'h0C0;
  localparam logic [11:0] A_PUSH = 12'h0D0;
  localparam logic [11:0] A_CNT = 12'h100;
  localparam int NUM_CNT = 17;
  localparam int NUM_IRQ = 13;

  localparam logic [31:0] CFG_MASK[8] = '{
      32'h0031_FFF7,
      32'h0000_1FFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFF1,
      32'h01FF_01FF,
      32'h8FFF_01FF,
      32'h0003_7FFF
  };
  localparam logic [31:0] CFG_RESET[8] = '{
      32'h0020_FF84,
      32'h0000_0CCC,
      32'h0000_0400,
      32'h0003_A000,
      32'h0000_8040,
      32'h0010_0054,
      32'h83FF_0100,
      32'h0000_7F40
  };
  localparam logic [31:0] DESC_MASK[4] = '{
      32'h0000_0FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h03FF_31F7
  };

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cyc;  // cycles since the last reset release
  longint total_cycles;

  always #5 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog");
  end

  // DUT
  logic       [     11:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic       [     31:0] pwdata;
  logic       [      3:0] pstrb;
  logic                   pready;
  logic       [     31:0] prdata;
  logic                   pslverr;
  logic                   irq;
  logic                   commit;
  sym_cfg_t               active_cfg;
  logic       [LAT_W-1:0] input_lead;
  logic                   enable;
  logic                   abort;
  logic                   idle;
  logic       [      3:0] live;
  logic       [     16:0] event_in;  // one bit per pulse input, see EV_*
  logic                   desc_valid;
  chan_desc_t             desc_head;
  logic                   desc_pop;
  logic                   nodes_valid;
  logic       [      8:0] nodes;
  logic                   fatal;

  localparam int EV_CFG_ERROR = 0;
  localparam int EV_REFUSED = 1;
  localparam int EV_DESC_MISS = 2;
  localparam int EV_FLUSH = 3;
  localparam int EV_ABORT = 4;
  localparam int EV_SYMBOL = 5;
  localparam int EV_DESC_DISCARD = 6;
  localparam int EV_AXI_ERROR = 7;
  localparam int EV_LATE = 8;
  localparam int EV_DUPLICATE = 9;
  localparam int EV_SEQUENCE = 10;
  localparam int EV_PAST_LIMIT = 11;
  localparam int EV_LATE_CHANNEL = 12;
  localparam int EV_DEADLINE = 13;
  localparam int EV_ERASURE = 14;
  localparam int EV_DROP = 15;
  localparam int EV_WORD = 16;

  asd_regs u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .tim_regs_commit(commit),
      .regs_tim_cfg(active_cfg),
      .regs_tim_input_lead(input_lead),
      .regs_tim_enable(enable),
      .regs_tim_abort(abort),
      .tim_regs_idle(idle),
      .tim_regs_live(live),
      .tim_regs_cfg_error(event_in[EV_CFG_ERROR]),
      .tim_regs_refused(event_in[EV_REFUSED]),
      .tim_regs_desc_miss(event_in[EV_DESC_MISS]),
      .tim_regs_flush(event_in[EV_FLUSH]),
      .tim_regs_abort(event_in[EV_ABORT]),
      .tim_regs_symbol(event_in[EV_SYMBOL]),
      .regs_fetch_desc_valid(desc_valid),
      .regs_fetch_desc(desc_head),
      .fetch_regs_desc_pop(desc_pop),
      .fetch_regs_desc_discard(event_in[EV_DESC_DISCARD]),
      .fetch_regs_axi_error(event_in[EV_AXI_ERROR]),
      .ing_regs_late(event_in[EV_LATE]),
      .ing_regs_duplicate(event_in[EV_DUPLICATE]),
      .ing_regs_sequence(event_in[EV_SEQUENCE]),
      .ing_regs_past_limit(event_in[EV_PAST_LIMIT]),
      .rot_regs_late_channel(event_in[EV_LATE_CHANNEL]),
      .disp_regs_deadline_miss(event_in[EV_DEADLINE]),
      .llr_regs_nodes_valid(nodes_valid),
      .llr_regs_nodes(nodes),
      .egr_regs_erasure(event_in[EV_ERASURE]),
      .egr_regs_drop(event_in[EV_DROP]),
      .egr_regs_word(event_in[EV_WORD]),
      .egr_regs_fatal(fatal)
  );

  // CHECK BOOKKEEPING
  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // SCHEDULED INPUTS
  // Pulse inputs are driven on a chosen cycle, so they can meet an APB access phase exactly.
  longint commit_at;
  longint pop_at;
  longint event_at;
  logic [16:0] event_mask;
  logic fatal_mask;
  logic [8:0] nodes_amount;
  logic nodes_stream;
  longint nodes_total;

  always @(posedge clk) begin
    commit <= (cyc + 1 == commit_at);
    desc_pop <= (cyc + 1 == pop_at);
    event_in <= (cyc + 1 == event_at) ? event_mask : '0;
    fatal <= (cyc + 1 == event_at) && fatal_mask;
    nodes_valid <= ((cyc + 1 == event_at) && (nodes_amount != '0)) || nodes_stream;
    nodes <= nodes_stream ? 9'd256 : nodes_amount;
    if (nodes_valid) nodes_total <= nodes_total + longint'(nodes);
  end

  // Abort pulses seen at the port, with their cycles
  longint abort_seen[$];

  always @(posedge clk) begin
    if (abort) abort_seen.push_back(cyc);
  end

  // APB MASTER
  longint last_access;  // access-phase cycle of the last transfer
  logic [31:0] last_rdata;
  logic last_slverr;

  // Start a transfer with its setup phase on cycle `setup`, or on the next cycle if `setup` is 0.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, input longint setup);
    if (setup > 0) begin
      while (cyc + 1 < setup) @(posedge clk);
      if (cyc + 1 != setup) $fatal(1, "setup cycle %0d is in the past", setup);
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    check(!pready, "pready low on the setup cycle");
    penable <= 1'b1;
    @(posedge clk);
    check(pready, "pready high on the first access cycle");
    last_access = cyc;
    last_rdata  = prdata;
    last_slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    check(!pready, "pready low after the access");
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data, 4'hF, 0);
    check(!last_slverr, $sformatf("write 0x%03h completes without error", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    apb(1'b0, addr, '0, 4'h0, 0);
    check(!last_slverr && last_rdata == expected, $sformatf(
          "read 0x%03h = 0x%08h, expected 0x%08h", addr, last_rdata, expected));
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] value);
    apb(1'b0, addr, '0, 4'h0, 0);
    check(!last_slverr, $sformatf("read 0x%03h without error", addr));
    value = last_rdata;
  endtask

  // Release reset with a read already in its setup phase, so the setup is on the first cycle.
  task automatic read_at_release(input logic [11:0] addr);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    pstrb <= 4'h0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    check(!pready, "pready low on the setup cycle after reset");
    penable <= 1'b1;
    @(posedge clk);
    check(pready, "pready on the access cycle after reset");
    last_access = cyc;
    last_rdata  = prdata;
    last_slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // Pulse the given events on one cycle and let them land.
  task automatic pulse_events(input logic [16:0] mask, input logic with_fatal,
                              input logic [8:0] amount);
    event_mask = mask;
    fatal_mask = with_fatal;
    nodes_amount = amount;
    event_at = cyc + 2;
    repeat (3) @(posedge clk);
  endtask

  // EXPECTED RECORDS
  function automatic sym_cfg_t cfg_from(input logic [31:0] words[8]);
    sym_cfg_t c;
    c.layers = words[0][2:0];
    c.ports = words[0][7:4];
    c.mods = {
      mod_e'(words[0][15:14]),
      mod_e'(words[0][13:12]),
      mod_e'(words[0][11:10]),
      mod_e'(words[0][9:8])
    };
    c.per_slot = words[0][16];
    c.group_size = group_size_e'(words[0][21:20]);
    c.re_count = words[1][12:0];
    c.latency = words[2][15:0];
    c.pacing = words[3];
    c.search_mode = search_mode_e'(words[4][0]);
    c.kbest_k = words[4][7:4];
    c.search_clip = words[4][15:8];
    c.allowance = words[5][8:0];
    c.floor_nodes = words[5][24:16];
    c.cap_nodes = words[6][8:0];
    c.window = words[6][23:16];
    c.share_shift = words[6][27:24];
    c.carry_over = words[6][31];
    c.llr_scale = words[7][7:0];
    c.llr_clip = words[7][14:8];
    c.bit_order = words[7][17:16];
    return c;
  endfunction

  function automatic chan_desc_t desc_from(input logic [31:0] words[4]);
    chan_desc_t d;
    d.slot = words[0][7:0];
    d.symbol = words[0][11:8];
    d.h_base = words[1];
    d.noise_base = words[2];
    d.layers = words[3][2:0];
    d.ports = words[3][7:4];
    d.regularize = words[3][8];
    d.group_size = group_size_e'(words[3][13:12]);
    d.group_count = words[3][25:16];
    return d;
  endfunction

  logic [31:0] staged[8];
  logic [31:0] active[8];

  task automatic check_config_sets();
    for (int index = 0; index < 8; index++) begin
      read_expect(A_CFG + 12'(4 * index), staged[index]);
      read_expect(A_ACT + 12'(4 * index), active[index]);
    end
    check(active_cfg == cfg_from(active), "active record at the timing port");
  endtask

  task automatic write_desc(input logic [31:0] words[4]);
    for (int index = 0; index < 4; index++) write_reg(A_DESC + 12'(4 * index), words[index]);
  endtask

  // SCENARIOS
  logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C};
  logic [11:0] holes[9] = '{
      12'h01C,
      12'h03C,
      12'h064,
      12'h07C,
      12'h0A0,
      12'h0D4,
      12'h0FC,
      12'h144,
      12'hFFC
  };
  logic [31:0] desc_a[4];
  logic [31:0] desc_b[4];
  logic [31:0] desc_c[4];
  int counter_event[NUM_CNT] = '{
      EV_LATE,
      EV_LATE_CHANNEL,
      EV_DESC_MISS,
      EV_DUPLICATE,
      EV_SEQUENCE,
      EV_PAST_LIMIT,
      EV_DEADLINE,
      EV_ERASURE,
      EV_FLUSH,
      EV_DROP,
      EV_AXI_ERROR,
      EV_SYMBOL,
      EV_WORD,
      -1,
      EV_CFG_ERROR,
      EV_REFUSED,
      EV_DESC_DISCARD
  };
  int irq_event[NUM_IRQ] = '{
      EV_CFG_ERROR,
      EV_REFUSED,
      EV_DESC_MISS,
      EV_DESC_DISCARD,
      -1,
      -1,
      EV_ABORT,
      -1,
      EV_AXI_ERROR,
      EV_DROP,
      EV_FLUSH,
      EV_ERASURE,
      EV_DEADLINE
  };

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    total_cycles = 0;
    checks = 0;
    errors = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    idle = 1'b1;
    live = 4'b0000;
    commit_at = -1;
    pop_at = -1;
    event_at = -1;
    event_mask = '0;
    fatal_mask = 1'b0;
    nodes_amount = '0;
    nodes_stream = 1'b0;
    nodes_total = 0;
    commit = 1'b0;
    desc_pop = 1'b0;
    event_in = '0;
    fatal = 1'b0;
    nodes_valid = 1'b0;
    nodes = '0;
    for (int index = 0; index < 8; index++) begin
      staged[index] = CFG_RESET[index];
      active[index] = CFG_RESET[index];
    end

    repeat (3) @(posedge clk);
    check(!pready, "pready low in reset");

    // Access in the first cycle after reset
    read_at_release(A_ID);
    check(last_access == 1 && last_rdata == 32'h4153_4401 && !last_slverr,
          "ID read on the first cycles after reset");

    // RESET VALUES
    read_expect(A_CTRL, 32'h0);
    read_expect(A_STATUS, 32'h0000_0002);
    read_expect(A_INPUT_LEAD, 32'h0000_0080);
    read_expect(A_IRQ_RAW, 32'h0);
    read_expect(A_IRQ_ENABLE, 32'h0);
    read_expect(A_IRQ_STATUS, 32'h0);
    read_expect(A_ARM, 32'h0);
    for (int index = 0; index < 4; index++) read_expect(A_DESC + 12'(4 * index), 32'h0);
    read_expect(A_PUSH, 32'h0);
    for (int index = 0; index < NUM_CNT; index++) read_expect(A_CNT + 12'(4 * index), 32'h0);
    check_config_sets();
    check(!irq && !enable && !abort && input_lead == 16'd128 && !desc_valid, "reset outputs");

    // UNMAPPED OFFSETS
    begin
      for (int index = 0; index < 9; index++) begin
        apb(1'b0, holes[index], '0, 4'h0, 0);
        check(last_slverr && last_rdata == 32'h0, $sformatf("read of hole 0x%03h", holes[index]));
        apb(1'b1, holes[index], 32'hFFFF_FFFF, 4'hF, 0);
        check(last_slverr, $sformatf("write of hole 0x%03h", holes[index]));
      end
      check_config_sets();
    end

    // Read-only registers ignore writes without an error
    write_reg(A_ID, 32'h0);
    read_expect(A_ID, 32'h4153_4401);
    write_reg(A_STATUS, 32'hFFFF_FFFF);
    read_expect(A_STATUS, 32'h0000_0002);
    write_reg(A_ACT, 32'h0);
    read_expect(A_ACT, CFG_RESET[0]);
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    read_expect(A_IRQ_STATUS, 32'h0);

    // READ AND WRITE OF EVERY WRITABLE FIELD
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int index = 0; index < 8; index++) begin
        write_reg(A_CFG + 12'(4 * index), patterns[pattern]);
        staged[index] = patterns[pattern] & CFG_MASK[index];
        read_expect(A_CFG + 12'(4 * index), staged[index]);
      end
      for (int index = 0; index < 4; index++) begin
        write_reg(A_DESC + 12'(4 * index), patterns[pattern]);
        read_expect(A_DESC + 12'(4 * index), patterns[pattern] & DESC_MASK[index]);
      end
      write_reg(A_INPUT_LEAD, patterns[pattern]);
      read_expect(A_INPUT_LEAD, patterns[pattern] & 32'h0000_FFFF);
      check(input_lead == patterns[pattern][15:0], "input lead port");
      write_reg(A_IRQ_ENABLE, patterns[pattern]);
      read_expect(A_IRQ_ENABLE, patterns[pattern] & 32'h0000_1FFF);
    end
    write_reg(A_IRQ_ENABLE, 32'h0);
    check_config_sets();

    // BYTE STROBES
    write_reg(A_CFG + 12'h00C, 32'h1111_1111);
    apb(1'b1, A_CFG + 12'h00C, 32'hAABB_CCDD, 4'b0101, 0);
    staged[3] = 32'h11BB_11DD;
    read_expect(A_CFG + 12'h00C, staged[3]);
    apb(1'b1, A_CFG + 12'h00C, 32'h0, 4'b0000, 0);
    read_expect(A_CFG + 12'h00C, staged[3]);
    write_reg(A_INPUT_LEAD, 32'h0000_1234);
    apb(1'b1, A_INPUT_LEAD, 32'h0000_5678, 4'b0010, 0);
    read_expect(A_INPUT_LEAD, 32'h0000_5634);

    // ARM AND COMMIT
    for (int index = 0; index < 8; index++) begin
      staged[index] = CFG_RESET[index] ^ (32'h0101_0101 << index & CFG_MASK[index]);
      write_reg(A_CFG + 12'(4 * index), staged[index]);
    end
    read_expect(A_ARM, 32'h0);

    // An unarmed strobe keeps the active set
    commit_at = cyc + 3;
    repeat (4) @(posedge clk);
    check_config_sets();

    // An armed strobe commits and clears ARM
    write_reg(A_ARM, 32'h1);
    read_expect(A_ARM, 32'h1);
    read_expect(A_STATUS, 32'h0000_0006);
    commit_at = cyc + 3;
    repeat (4) @(posedge clk);
    active = staged;
    read_expect(A_ARM, 32'h0);
    check_config_sets();

    // A staged write clears ARM, also with no byte strobe
    write_reg(A_ARM, 32'h1);
    apb(1'b1, A_CFG + 12'h004, 32'h0, 4'b0000, 0);
    read_expect(A_ARM, 32'h0);
    write_reg(A_ARM, 32'h1);
    write_reg(A_ARM, 32'h0);
    read_expect(A_ARM, 32'h0);
    write_reg(A_ARM, 32'h1);
    apb(1'b1, A_ARM, 32'h0, 4'b0000, 0);
    read_expect(A_ARM, 32'h1);

    // Commit and a staged write on the same cycle: old staged words are committed, ARM clear
    write_reg(A_ARM, 32'h1);
    commit_at = cyc + 3;
    apb(1'b1, A_CFG + 12'h008, 32'h0000_0555, 4'hF, cyc + 2);
    check(last_access == commit_at, "staged write meets the commit");
    active = staged;
    staged[2] = 32'h0000_0555;
    read_expect(A_ARM, 32'h0);
    check_config_sets();

    // Commit and an ARM write of 1 on the same cycle: commit happens and ARM stays set
    write_reg(A_ARM, 32'h1);
    write_reg(A_CFG + 12'h008, 32'h0000_0666);
    staged[2] = 32'h0000_0666;
    write_reg(A_ARM, 32'h1);
    commit_at = cyc + 3;
    apb(1'b1, A_ARM, 32'h1, 4'hF, cyc + 2);
    check(last_access == commit_at, "ARM write meets the commit");
    active = staged;
    read_expect(A_ARM, 32'h1);
    check_config_sets();

    // Strobe on the access cycle of the ARM write: ARM was clear, so nothing is committed
    write_reg(A_CFG + 12'h008, 32'h0000_0444);
    staged[2] = 32'h0000_0444;
    commit_at = cyc + 3;
    apb(1'b1, A_ARM, 32'h1, 4'hF, cyc + 2);
    check(last_access == commit_at, "strobe meets the ARM write");
    read_expect(A_ARM, 32'h1);
    check_config_sets();
    commit_at = cyc + 3;
    repeat (4) @(posedge clk);
    active = staged;
    check_config_sets();

    // CONTROL, ABORT AND INPUT LEAD
    write_reg(A_INPUT_LEAD, 32'h0000_0100);
    write_reg(A_CTRL, 32'h1);
    check(enable, "enable port");
    read_expect(A_CTRL, 32'h1);
    write_reg(A_INPUT_LEAD, 32'h0000_0200);
    read_expect(A_INPUT_LEAD, 32'h0000_0100);
    read_expect(A_IRQ_RAW, 32'h0000_0020);
    write_reg(A_IRQ_RAW, 32'h0000_0020);
    read_expect(A_IRQ_RAW, 32'h0);
    abort_seen.delete();
    write_reg(A_CTRL, 32'h3);
    repeat (2) @(posedge clk);
    check(abort_seen.size() == 1 && abort_seen[0] == last_access + 1, "abort pulse on W + 1");
    read_expect(A_CTRL, 32'h1);
    apb(1'b1, A_CTRL, 32'h0, 4'b0000, 0);
    check(enable, "CTRL write without byte 0 strobe keeps enable");
    write_reg(A_CTRL, 32'h0);
    write_reg(A_INPUT_LEAD, 32'h0000_0080);
    read_expect(A_INPUT_LEAD, 32'h0000_0080);

    // STATUS
    idle = 1'b0;
    live = 4'b1010;
    @(posedge clk);
    read_expect(A_STATUS, 32'h0000_0A00);
    idle = 1'b1;
    live = 4'b0000;

    // INTERRUPTS
    for (int bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin
      if (irq_event[bit_index] < 0) continue;
      pulse_events(17'(1) << irq_event[bit_index], 1'b0, '0);
      read_expect(A_IRQ_RAW, 32'(1) << bit_index);
      check(!irq, "raw bit without enable leaves irq low");
      write_reg(A_IRQ_ENABLE, 32'(1) << bit_index);
      check(irq, $sformatf("irq from bit %0d", bit_index));
      read_expect(A_IRQ_STATUS, 32'(1) << bit_index);
      write_reg(A_IRQ_RAW, 32'(1) << bit_index);
      check(!irq, $sformatf("irq cleared from bit %0d", bit_index));
      write_reg(A_IRQ_ENABLE, 32'h0);
    end
    pulse_events('0, 1'b1, '0);
    read_expect(A_IRQ_RAW, 32'h0000_0080);
    write_reg(A_IRQ_RAW, 32'hFFFF_FFFF);
    read_expect(A_IRQ_RAW, 32'h0);

    // W1C on the cycle the bit sets: the bit stays set
    event_mask = 17'(1) << EV_FLUSH;
    fatal_mask = 1'b0;
    nodes_amount = '0;
    event_at = cyc + 3;
    apb(1'b1, A_IRQ_RAW, 32'h0000_0400, 4'hF, cyc + 2);
    check(last_access == event_at, "W1C meets the set");
    read_expect(A_IRQ_RAW, 32'h0000_0400);
    write_reg(A_IRQ_RAW, 32'h0000_0400);

    // W1C with a byte strobe subset clears only strobed bytes
    pulse_events((17'(1) << EV_CFG_ERROR) | (17'(1) << EV_AXI_ERROR), 1'b0, '0);
    read_expect(A_IRQ_RAW, 32'h0000_0101);
    apb(1'b1, A_IRQ_RAW, 32'hFFFF_FFFF, 4'b0010, 0);
    read_expect(A_IRQ_RAW, 32'h0000_0001);
    write_reg(A_IRQ_RAW, 32'h1);
    write_reg(A_IRQ_ENABLE, 32'h1FFF);
    read_expect(A_IRQ_STATUS, 32'h0);
    check(!irq, "no irq with nothing raw");
    write_reg(A_IRQ_ENABLE, 32'h0);

    // COUNTERS
    for (int index = 0; index < NUM_CNT; index++) write_reg(A_CNT + 12'(4 * index), 32'h0);
    for (int index = 0; index < NUM_CNT; index++) begin
      if (counter_event[index] < 0) continue;
      pulse_events(17'(1) << counter_event[index], 1'b0, '0);
      pulse_events(17'(1) << counter_event[index], 1'b0, '0);
      for (int other = 0; other < NUM_CNT; other++) begin
        read_expect(A_CNT + 12'(4 * other), (other == index) ? 32'd2 : 32'd0);
      end
      write_reg(A_CNT + 12'(4 * index), 32'h0);
      read_expect(A_CNT + 12'(4 * index), 32'd0);
    end
    pulse_events('0, 1'b0, 9'd256);
    pulse_events('0, 1'b0, 9'd17);
    read_expect(A_CNT + 12'(4 * 13), 32'd273);
    write_reg(A_IRQ_RAW, 32'hFFFF_FFFF);

    // Read on the increment cycle returns the old value, and the increment is kept
    event_mask = 17'(1) << EV_WORD;
    fatal_mask = 1'b0;
    nodes_amount = '0;
    event_at = cyc + 3;
    apb(1'b0, A_CNT + 12'(4 * 12), '0, 4'h0, cyc + 3);
    check(last_rdata == 32'd0, "read on the increment cycle returns the old value");
    read_expect(A_CNT + 12'(4 * 12), 32'd1);

    // Clear on the increment cycle leaves the increment
    event_at = cyc + 3;
    apb(1'b1, A_CNT + 12'(4 * 12), 32'h0, 4'hF, cyc + 2);
    check(last_access == event_at, "clear meets the increment");
    read_expect(A_CNT + 12'(4 * 12), 32'd1);

    // A write with no byte strobe does not clear
    apb(1'b1, A_CNT + 12'(4 * 12), 32'h0, 4'b0000, 0);
    read_expect(A_CNT + 12'(4 * 12), 32'd1);

    // Saturation: NODES gets 256 a cycle until it passes 2^32, a long run kept behind a plusarg
    if ($test$plusargs("saturate")) begin
      write_reg(A_CNT + 12'(4 * 13), 32'h0);
      nodes_total = 0;
      nodes_stream <= 1'b1;
      repeat (SATURATE_CYCLES - 40) @(posedge clk);
      nodes_stream <= 1'b0;
      repeat (2) @(posedge clk);
      check(nodes_total < 64'h1_0000_0000, "stream stopped short of the top");
      read_expect(A_CNT + 12'(4 * 13), 32'(nodes_total));
      nodes_stream <= 1'b1;
      repeat (40) @(posedge clk);
      nodes_stream <= 1'b0;
      repeat (2) @(posedge clk);
      check(nodes_total >= 64'h1_0000_0000, "stream passed the top");
      read_expect(A_CNT + 12'(4 * 13), 32'hFFFF_FFFF);
      pulse_events('0, 1'b0, 9'd1);
      read_expect(A_CNT + 12'(4 * 13), 32'hFFFF_FFFF);
      write_reg(A_CNT + 12'(4 * 13), 32'h0);
      read_expect(A_CNT + 12'(4 * 13), 32'd0);
    end

    // DESCRIPTOR QUEUE
    desc_a = '{32'h0000_0305, 32'h1000_0000, 32'h2000_0000, 32'h0333_2184};
    desc_b = '{32'h0000_0405, 32'h1001_0000, 32'h2001_0000, 32'h0111_1042};
    desc_c = '{32'h0000_0505, 32'h1002_0000, 32'h2002_0000, 32'h0222_0184};
    write_desc(desc_a);
    write_reg(A_PUSH, 32'h1);
    check(desc_valid && desc_head == desc_from(desc_a), "head after one push");
    read_expect(A_PUSH, 32'h1);
    write_desc(desc_b);
    write_reg(A_PUSH, 32'h1);
    read_expect(A_STATUS, 32'h0000_0022);
    write_desc(desc_c);
    write_reg(A_PUSH, 32'h1);
    read_expect(A_PUSH, 32'h2);
    read_expect(A_IRQ_RAW, 32'h0000_0010);
    check(desc_head == desc_from(desc_a), "refused push leaves the queue");
    write_reg(A_IRQ_RAW, 32'h0000_0010);
    apb(1'b1, A_PUSH, 32'h1, 4'b1110, 0);
    read_expect(A_IRQ_RAW, 32'h0);

    // Push on the cycle the fetch unit pops a full queue: accepted
    pop_at = cyc + 3;
    apb(1'b1, A_PUSH, 32'h1, 4'hF, cyc + 2);
    check(last_access == pop_at, "push meets the pop");
    read_expect(A_PUSH, 32'h2);
    read_expect(A_IRQ_RAW, 32'h0);
    check(desc_head == desc_from(desc_b), "head after the pop");
    pop_at = cyc + 2;
    repeat (3) @(posedge clk);
    check(desc_valid && desc_head == desc_from(desc_c), "pushed entry is the tail");
    pop_at = cyc + 2;
    repeat (3) @(posedge clk);
    check(!desc_valid, "queue empty");
    read_expect(A_PUSH, 32'h0);

    // RESET IN MID-ACCESS
    write_reg(A_IRQ_ENABLE, 32'h0000_0003);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= A_IRQ_ENABLE;
    pwdata <= 32'h0000_1FFF;
    pstrb <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    #1 rst_n = 1'b0;
    @(posedge clk);
    check(!pready, "pready low in reset");
    psel <= 1'b0;
    penable <= 1'b0;
    read_at_release(A_IRQ_ENABLE);
    check(last_access == 1 && last_rdata == 32'h0 && !last_slverr,
          "access in the first cycle after reset reads the reset value");
    for (int index = 0; index < 8; index++) begin
      staged[index] = CFG_RESET[index];
      active[index] = CFG_RESET[index];
    end
    check_config_sets();

    // A master that holds the access phase through the release of reset
    psel <= 1'b1;
    penable <= 1'b1;
    pwrite <= 1'b0;
    paddr <= A_ID;
    @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    check(!pready, "no pready on the first cycle after release");
    @(posedge clk);
    check(pready && prdata == 32'h4153_4401, "held access completes on the second cycle");
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $fatal(1, "TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
