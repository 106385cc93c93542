// APB4 register file of the detector.
module asd_regs
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,    // bits 1:0 are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [          31:0] s_apb_pwdata,
    input  logic [           3:0] s_apb_pstrb,
    output logic                  s_apb_pready,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pslverr,
    output logic                  irq,

    // Timing unit
    input  logic                        tim_regs_commit,
    output sym_cfg_t                    regs_tim_cfg,
    output logic     [       LAT_W-1:0] regs_tim_input_lead,
    output logic                        regs_tim_enable,
    output logic                        regs_tim_abort,
    input  logic                        tim_regs_idle,
    input  logic     [NUM_SYM_TAGS-1:0] tim_regs_live,
    input  logic                        tim_regs_cfg_error,
    input  logic                        tim_regs_refused,
    input  logic                        tim_regs_desc_miss,
    input  logic                        tim_regs_flush,
    input  logic                        tim_regs_abort,
    input  logic                        tim_regs_symbol,

    // Channel fetch
    output logic       regs_fetch_desc_valid,
    output chan_desc_t regs_fetch_desc,
    input  logic       fetch_regs_desc_pop,
    input  logic       fetch_regs_desc_discard,
    input  logic       fetch_regs_axi_error,

    // Event pulses from the data path
    input logic                ing_regs_late,
    input logic                ing_regs_duplicate,
    input logic                ing_regs_sequence,
    input logic                ing_regs_past_limit,
    input logic                rot_regs_late_channel,
    input logic                disp_regs_deadline_miss,
    input logic                llr_regs_nodes_valid,
    input logic [BUDGET_W-1:0] llr_regs_nodes,
    input logic                egr_regs_erasure,
    input logic                egr_regs_drop,
    input logic                egr_regs_word,
    input logic                egr_regs_fatal
);

  // REGISTER MAP
  localparam int WORD_ADDR_W = APB_ADDR_W - 2;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam word_addr_t ADDR_ID = 10'h000;
  localparam word_addr_t ADDR_CTRL = 10'h001;
  localparam word_addr_t ADDR_STATUS = 10'h002;
  localparam word_addr_t ADDR_INPUT_LEAD = 10'h003;
  localparam word_addr_t ADDR_IRQ_RAW = 10'h004;
  localparam word_addr_t ADDR_IRQ_ENABLE = 10'h005;
  localparam word_addr_t ADDR_IRQ_STATUS = 10'h006;
  localparam word_addr_t ADDR_CFG = 10'h010;  // byte 0x040
  localparam word_addr_t ADDR_ARM = 10'h018;  // byte 0x060
  localparam word_addr_t ADDR_ACT = 10'h020;  // byte 0x080
  localparam word_addr_t ADDR_DESC = 10'h030;  // byte 0x0C0
  localparam word_addr_t ADDR_PUSH = 10'h034;  // byte 0x0D0
  localparam word_addr_t ADDR_CNT = 10'h040;  // byte 0x100

  localparam logic [31:0] ID_VALUE = 32'h4153_4401;

  // Staged configuration words
  localparam int NUM_CFG_WORDS = 8;
  localparam int CFG_LAYOUT = 0;
  localparam int CFG_RE_COUNT = 1;
  localparam int CFG_LATENCY = 2;
  localparam int CFG_PACING = 3;
  localparam int CFG_SEARCH = 4;
  localparam int CFG_BUDGET = 5;
  localparam int CFG_POOL = 6;
  localparam int CFG_LLR = 7;

  localparam logic [NUM_CFG_WORDS-1:0][31:0] CFG_MASK = {
    32'h0003_7FFF,  // LLR
    32'h8FFF_01FF,  // POOL
    32'h01FF_01FF,  // BUDGET
    32'h0000_FFF1,  // SEARCH
    32'hFFFF_FFFF,  // PACING
    32'h0000_FFFF,  // LATENCY
    32'h0000_1FFF,  // RE_COUNT
    32'h0031_FFF7  // LAYOUT
  };

  localparam logic [NUM_CFG_WORDS-1:0][31:0] CFG_RESET = {
    32'h0000_7F40,
    32'h83FF_0100,
    32'h0010_0054,
    32'h0000_8040,
    P_DEFAULT,
    32'(L_DEFAULT),
    32'(MAX_RE),
    32'h0020_FF84
  };

  // Descriptor words
  localparam int NUM_DESC_WORDS = 4;
  localparam int DESC_ID = 0;
  localparam int DESC_H_BASE = 1;
  localparam int DESC_NOISE_BASE = 2;
  localparam int DESC_SHAPE = 3;

  localparam logic [NUM_DESC_WORDS-1:0][31:0] DESC_MASK = {
    32'h03FF_31F7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0FFF
  };

  // Interrupt bits
  localparam int NUM_IRQ = 13;
  localparam int IRQ_CFG_ERROR = 0;
  localparam int IRQ_STROBE_REFUSED = 1;
  localparam int IRQ_DESC_MISS = 2;
  localparam int IRQ_DESC_DISCARD = 3;
  localparam int IRQ_DESC_FULL = 4;
  localparam int IRQ_LEAD_WRITE = 5;
  localparam int IRQ_ABORT = 6;
  localparam int IRQ_FATAL = 7;
  localparam int IRQ_AXI_ERROR = 8;
  localparam int IRQ_OVERFLOW = 9;
  localparam int IRQ_FLUSH = 10;
  localparam int IRQ_ERASURE = 11;
  localparam int IRQ_DEADLINE_MISS = 12;

  // Counters
  localparam int NUM_COUNTERS = 17;
  localparam int CNT_LATE_SAMPLE = 0;
  localparam int CNT_LATE_CHANNEL = 1;
  localparam int CNT_DESC_MISS = 2;
  localparam int CNT_DUPLICATE = 3;
  localparam int CNT_SEQUENCE = 4;
  localparam int CNT_PAST_LIMIT = 5;
  localparam int CNT_DEADLINE_MISS = 6;
  localparam int CNT_ERASURES = 7;
  localparam int CNT_FLUSHES = 8;
  localparam int CNT_EGRESS_DROPS = 9;
  localparam int CNT_AXI_ERRORS = 10;
  localparam int CNT_SYMBOLS = 11;
  localparam int CNT_RES_OUT = 12;
  localparam int CNT_NODES = 13;
  localparam int CNT_CFG_ERRORS = 14;
  localparam int CNT_REFUSED = 15;
  localparam int CNT_DESC_DISCARDS = 16;

  localparam int DESC_COUNT_W = 2;

  // Configuration word to record
  function automatic sym_cfg_t cfg_from_words(input logic [NUM_CFG_WORDS-1:0][31:0] words);
    sym_cfg_t cfg;
    cfg.layers = words[CFG_LAYOUT][2:0];
    cfg.ports = words[CFG_LAYOUT][7:4];
    cfg.mods = mod_vec_t'(words[CFG_LAYOUT][15:8]);
    cfg.per_slot = words[CFG_LAYOUT][16];
    cfg.group_size = group_size_e'(words[CFG_LAYOUT][21:20]);
    cfg.re_count = words[CFG_RE_COUNT][K_W:0];
    cfg.latency = words[CFG_LATENCY][LAT_W-1:0];
    cfg.pacing = words[CFG_PACING];
    cfg.search_mode = search_mode_e'(words[CFG_SEARCH][0]);
    cfg.kbest_k = words[CFG_SEARCH][7:4];
    cfg.search_clip = words[CFG_SEARCH][15:8];
    cfg.allowance = words[CFG_BUDGET][8:0];
    cfg.floor_nodes = words[CFG_BUDGET][24:16];
    cfg.cap_nodes = words[CFG_POOL][8:0];
    cfg.window = words[CFG_POOL][23:16];
    cfg.share_shift = words[CFG_POOL][27:24];
    cfg.carry_over = words[CFG_POOL][31];
    cfg.llr_scale = words[CFG_LLR][7:0];
    cfg.llr_clip = words[CFG_LLR][14:8];
    cfg.bit_order = words[CFG_LLR][17:16];
    return cfg;
  endfunction

  function automatic chan_desc_t desc_from_words(input logic [NUM_DESC_WORDS-1:0][31:0] words);
    chan_desc_t desc;
    desc.slot = words[DESC_ID][7:0];
    desc.symbol = words[DESC_ID][11:8];
    desc.h_base = words[DESC_H_BASE];
    desc.noise_base = words[DESC_NOISE_BASE];
    desc.layers = words[DESC_SHAPE][2:0];
    desc.ports = words[DESC_SHAPE][7:4];
    desc.regularize = words[DESC_SHAPE][8];
    desc.group_size = group_size_e'(words[DESC_SHAPE][13:12]);
    desc.group_count = words[DESC_SHAPE][25:16];
    return desc;
  endfunction

  // STATE
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic enable_q;
  logic abort_q;
  logic [LAT_W-1:0] input_lead_q;
  logic arm_q;
  logic [NUM_CFG_WORDS-1:0][31:0] staged_q;
  logic [NUM_CFG_WORDS-1:0][31:0] active_q;
  logic [NUM_DESC_WORDS-1:0][31:0] desc_words_q;
  chan_desc_t [DESC_QUEUE_DEPTH-1:0] desc_queue_q;  // entry 0 is the head
  logic [DESC_COUNT_W-1:0] desc_count_q;
  logic [NUM_IRQ-1:0] irq_raw_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_COUNTERS-1:0][31:0] counter_q;

  // APB DECODE
  word_addr_t apb_word;
  logic apb_setup;
  logic apb_done;
  logic apb_write;
  logic [31:0] strobe_mask;
  logic read_mapped;
  logic [31:0] read_data;

  assign apb_word  = s_apb_paddr[APB_ADDR_W-1:2];
  assign apb_setup = s_apb_psel && !pready_q;
  assign apb_done  = s_apb_psel && s_apb_penable && pready_q;
  assign apb_write = apb_done && s_apb_pwrite && !pslverr_q;

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{s_apb_pstrb[byte_index]}};
    end
  end

  // Write strobes per register
  logic write_ctrl;
  logic write_lead;
  logic write_irq_raw;
  logic write_irq_enable;
  logic write_arm;
  logic write_push;
  logic [NUM_CFG_WORDS-1:0] write_cfg;
  logic [NUM_DESC_WORDS-1:0] write_desc;
  logic [NUM_COUNTERS-1:0] clear_counter;

  always_comb begin
    write_ctrl = apb_write && (apb_word == ADDR_CTRL);
    write_lead = apb_write && (apb_word == ADDR_INPUT_LEAD);
    write_irq_raw = apb_write && (apb_word == ADDR_IRQ_RAW);
    write_irq_enable = apb_write && (apb_word == ADDR_IRQ_ENABLE);
    write_arm = apb_write && (apb_word == ADDR_ARM);
    write_push = apb_write && (apb_word == ADDR_PUSH) && s_apb_pstrb[0] && s_apb_pwdata[0];
    for (int index = 0; index < NUM_CFG_WORDS; index++) begin
      write_cfg[index] = apb_write && (apb_word == ADDR_CFG + word_addr_t'(index));
    end
    for (int index = 0; index < NUM_DESC_WORDS; index++) begin
      write_desc[index] = apb_write && (apb_word == ADDR_DESC + word_addr_t'(index));
    end
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      clear_counter[index] = apb_write && (apb_word == ADDR_CNT + word_addr_t'(index))
          && (s_apb_pstrb != '0);
    end
  end

  // READ MUX
  logic [31:0] status_word;

  assign status_word = {
    20'd0, tim_regs_live, 2'd0, desc_count_q, 1'b0, arm_q, tim_regs_idle, enable_q
  };

  always_comb begin
    read_mapped = 1'b1;
    read_data   = '0;
    if (apb_word >= ADDR_CFG && apb_word < ADDR_CFG + word_addr_t'(NUM_CFG_WORDS)) begin
      read_data = staged_q[apb_word-ADDR_CFG];
    end else if (apb_word >= ADDR_ACT && apb_word < ADDR_ACT + word_addr_t'(NUM_CFG_WORDS)) begin
      read_data = active_q[apb_word-ADDR_ACT];
    end else if (apb_word >= ADDR_DESC && apb_word < ADDR_DESC + word_addr_t'(NUM_DESC_WORDS)) begin
      read_data = desc_words_q[apb_word-ADDR_DESC];
    end else if (apb_word >= ADDR_CNT && apb_word < ADDR_CNT + word_addr_t'(NUM_COUNTERS)) begin
      read_data = counter_q[apb_word-ADDR_CNT];
    end else begin
      unique case (apb_word)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_CTRL: read_data = {31'd0, enable_q};
        ADDR_STATUS: read_data = status_word;
        ADDR_INPUT_LEAD: read_data = 32'(input_lead_q);
        ADDR_IRQ_RAW: read_data = 32'(irq_raw_q);
        ADDR_IRQ_ENABLE: read_data = 32'(irq_enable_q);
        ADDR_IRQ_STATUS: read_data = 32'(irq_raw_q & irq_enable_q);
        ADDR_ARM: read_data = {31'd0, arm_q};
        ADDR_PUSH: read_data = 32'(desc_count_q);
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // APB RESPONSE
  // Read data and the error flag are taken on the setup cycle, so pready, prdata and pslverr
  // all come straight from flops on the access cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= apb_setup;
      if (apb_setup) begin
        pslverr_q <= !read_mapped;
        prdata_q  <= (s_apb_pwrite || !read_mapped) ? '0 : read_data;
      end
    end
  end

  assign s_apb_pready  = pready_q;
  assign s_apb_prdata  = pready_q ? prdata_q : '0;
  assign s_apb_pslverr = pready_q && pslverr_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      abort_q <= write_ctrl && s_apb_pstrb[0] && s_apb_pwdata[1];
      if (write_ctrl && s_apb_pstrb[0]) begin
        enable_q <= s_apb_pwdata[0];
      end
    end
  end

  logic lead_refused;

  assign lead_refused = write_lead && enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_lead_q <= LAT_W'(F_DEFAULT);
    end else if (write_lead && !enable_q) begin
      for (int bit_index = 0; bit_index < LAT_W; bit_index++) begin
        if (strobe_mask[bit_index]) input_lead_q[bit_index] <= s_apb_pwdata[bit_index];
      end
    end
  end

  // STAGED AND ACTIVE CONFIGURATION
  logic commit;
  logic staged_write;

  assign commit = tim_regs_commit && arm_q;
  assign staged_write = |write_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= CFG_RESET;
      active_q <= CFG_RESET;
      arm_q <= 1'b0;
    end else begin
      for (int index = 0; index < NUM_CFG_WORDS; index++) begin
        if (write_cfg[index]) begin
          staged_q[index] <= ((staged_q[index] & ~strobe_mask) | (s_apb_pwdata & strobe_mask))
              & CFG_MASK[index];
        end
      end

      // The commit takes the staged words as they stood before a write on the same edge.
      if (commit) begin
        active_q <= staged_q;
      end

      if (write_arm && s_apb_pstrb[0]) begin
        arm_q <= s_apb_pwdata[0];
      end else if (commit || staged_write) begin
        arm_q <= 1'b0;
      end
    end
  end

  assign regs_tim_cfg = cfg_from_words(active_q);
  assign regs_tim_input_lead = input_lead_q;
  assign regs_tim_enable = enable_q;
  assign regs_tim_abort = abort_q;

  // DESCRIPTOR QUEUE
  logic desc_pop;
  logic desc_push;
  logic desc_full_refused;
  chan_desc_t desc_new;

  assign desc_pop = fetch_regs_desc_pop && (desc_count_q != '0);
  assign desc_push = write_push && ((desc_count_q < DESC_COUNT_W'(DESC_QUEUE_DEPTH)) || desc_pop);
  assign desc_full_refused = write_push && !desc_push;
  assign desc_new = desc_from_words(desc_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_words_q <= '0;
    end else begin
      for (int index = 0; index < NUM_DESC_WORDS; index++) begin
        if (write_desc[index]) begin
          desc_words_q[index] <= ((desc_words_q[index] & ~strobe_mask) | (s_apb_pwdata & strobe_mask))
              & DESC_MASK[index];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_queue_q <= '0;
      desc_count_q <= '0;
    end else begin
      unique case ({
        desc_push, desc_pop
      })
        2'b10: begin
          desc_queue_q[desc_count_q[0]] <= desc_new;
          desc_count_q <= desc_count_q + 1'b1;
        end
        2'b01: begin
          desc_queue_q[0] <= desc_queue_q[1];
          desc_count_q <= desc_count_q - 1'b1;
        end
        2'b11: begin
          if (desc_count_q == 2'd1) begin
            desc_queue_q[0] <= desc_new;
          end else begin
            desc_queue_q[0] <= desc_queue_q[1];
            desc_queue_q[1] <= desc_new;
          end
        end
        default: ;
      endcase
    end
  end

  assign regs_fetch_desc_valid = (desc_count_q != '0);
  assign regs_fetch_desc = desc_queue_q[0];

  // INTERRUPTS
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CFG_ERROR] = tim_regs_cfg_error;
    irq_set[IRQ_STROBE_REFUSED] = tim_regs_refused;
    irq_set[IRQ_DESC_MISS] = tim_regs_desc_miss;
    irq_set[IRQ_DESC_DISCARD] = fetch_regs_desc_discard;
    irq_set[IRQ_DESC_FULL] = desc_full_refused;
    irq_set[IRQ_LEAD_WRITE] = lead_refused;
    irq_set[IRQ_ABORT] = tim_regs_abort;
    irq_set[IRQ_FATAL] = egr_regs_fatal;
    irq_set[IRQ_AXI_ERROR] = fetch_regs_axi_error;
    irq_set[IRQ_OVERFLOW] = egr_regs_drop;
    irq_set[IRQ_FLUSH] = tim_regs_flush;
    irq_set[IRQ_ERASURE] = egr_regs_erasure;
    irq_set[IRQ_DEADLINE_MISS] = disp_regs_deadline_miss;
    irq_clear = write_irq_raw ? (s_apb_pwdata[NUM_IRQ-1:0] & strobe_mask[NUM_IRQ-1:0]) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_set;
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[NUM_IRQ-1:0])
            | (s_apb_pwdata[NUM_IRQ-1:0] & strobe_mask[NUM_IRQ-1:0]);
      end
    end
  end

  assign irq = |(irq_raw_q & irq_enable_q);

  // COUNTERS
  logic [NUM_COUNTERS-1:0][BUDGET_W-1:0] counter_add;

  always_comb begin
    counter_add = '0;
    counter_add[CNT_LATE_SAMPLE] = BUDGET_W'(ing_regs_late);
    counter_add[CNT_LATE_CHANNEL] = BUDGET_W'(rot_regs_late_channel);
    counter_add[CNT_DESC_MISS] = BUDGET_W'(tim_regs_desc_miss);
    counter_add[CNT_DUPLICATE] = BUDGET_W'(ing_regs_duplicate);
    counter_add[CNT_SEQUENCE] = BUDGET_W'(ing_regs_sequence);
    counter_add[CNT_PAST_LIMIT] = BUDGET_W'(ing_regs_past_limit);
    counter_add[CNT_DEADLINE_MISS] = BUDGET_W'(disp_regs_deadline_miss);
    counter_add[CNT_ERASURES] = BUDGET_W'(egr_regs_erasure);
    counter_add[CNT_FLUSHES] = BUDGET_W'(tim_regs_flush);
    counter_add[CNT_EGRESS_DROPS] = BUDGET_W'(egr_regs_drop);
    counter_add[CNT_AXI_ERRORS] = BUDGET_W'(fetch_regs_axi_error);
    counter_add[CNT_SYMBOLS] = BUDGET_W'(tim_regs_symbol);
    counter_add[CNT_RES_OUT] = BUDGET_W'(egr_regs_word);
    counter_add[CNT_NODES] = llr_regs_nodes_valid ? llr_regs_nodes : '0;
    counter_add[CNT_CFG_ERRORS] = BUDGET_W'(tim_regs_cfg_error);
    counter_add[CNT_REFUSED] = BUDGET_W'(tim_regs_refused);
    counter_add[CNT_DESC_DISCARDS] = BUDGET_W'(fetch_regs_desc_discard);
  end

  // A clear on an increment cycle keeps the increment, so no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        logic [32:0] sum;
        sum = {1'b0, counter_q[index]} + 33'(counter_add[index]);
        if (clear_counter[index]) begin
          counter_q[index] <= 32'(counter_add[index]);
        end else if (counter_add[index] != '0) begin
          counter_q[index] <= sum[32] ? '1 : sum[31:0];
        end
      end
    end
  end

endmodule
