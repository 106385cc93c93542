// Shared constants, formats and inter-unit records of the sphere detector.
package asd_pkg;

  // Each build and each unit test uses only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // BUILD LIMITS
  localparam int MAX_LAYERS = 4;
  localparam int MAX_PORTS = 8;
  localparam int MAX_GROUPS = 819;
  localparam int MAX_RE = 3276;
  localparam int CTX_PER_PE = 4;
  localparam int NUM_PE_MAX = 24;
  localparam int NUM_CTX_MAX = NUM_PE_MAX * CTX_PER_PE;
  localparam int KBEST_MAX = 8;
  localparam int MAX_BITS = 32;  // counter-hypothesis metrics per RE
  localparam int NUM_SYM_TAGS = 4;

  // STORAGE DEPTHS
  localparam int RE_BUF_DEPTH = 1024;
  localparam int ROB_DEPTH = 512;
  localparam int READY_QUEUE_DEPTH = 512;
  localparam int EGRESS_FIFO_DEPTH = 64;
  localparam int DESC_QUEUE_DEPTH = 2;
  localparam int QH_WORDS_PER_GROUP = 4;

  // TIMELINE CONSTANTS
  localparam int X_ING = 8;  // ingest deadline lead before the rotation slot
  localparam int E_TAIL = 144;  // search end to output slot
  localparam int MEM_LATENCY_MAX = 256;  // quiet time before the first read after reset
  localparam int EGRESS_LEAD = 8;  // reorder-buffer read ahead of the output slot
  localparam int SEARCH_FIXED_LAT = 12;  // dispatch to finished search, plus four cycles a node
  localparam int L_DEFAULT = 1024;
  localparam int F_DEFAULT = 128;
  localparam logic [31:0] P_DEFAULT = 32'h0003_A000;  // 3.625
  localparam logic [31:0] P_MIN = 32'h0002_0000;  // 2.0

  // FIELD WIDTHS
  localparam int TAG_W = 2;
  localparam int K_W = 12;
  localparam int SEQ_W = 16;
  localparam int SLOT_W = 8;
  localparam int SYMIDX_W = 4;
  localparam int GROUP_W = 10;
  localparam int TIME_W = 32;  // free-running cycle stamp, compared modulo 2^32
  localparam int LAT_W = 16;
  localparam int PACE_W = 32;  // 16.16
  localparam int ADDR_W = 32;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_ID_W = 3;
  localparam int APB_ADDR_W = 12;
  localparam int BUDGET_W = 9;  // node count 0..256

  // NUMBER FORMATS
  // Sample y and channel H: signed Q2.13 per component
  localparam int IQ_W = 16;
  // 1/sigma^2: unsigned UQ12.4
  localparam int INV_NOISE_W = 16;
  // sigma^2: unsigned UQ4.12
  localparam int NOISE_W = 16;
  // Stored R and Q^H: signed Q5.10 and Q1.14
  localparam int R_W = 16;
  localparam int QH_W = 16;
  // Rotated sample and column-scaled R: signed Q5.12
  localparam int YT_W = 18;
  localparam int RS_W = 18;
  // Metrics: unsigned, LSB 2^-16, saturating
  localparam int PED_W = 26;
  localparam logic [PED_W-1:0] PED_MAX = '1;
  // Bias term sigma^2 * c^2 per level, LSB 2^-16
  localparam int BIAS_W = 20;
  localparam int C0_W = 36;  // leaf-set quadratic coefficient of level 0
  // Counter-hypothesis differences, unsigned, LSB 2^-16, saturating
  localparam int DIFF_W = 24;
  localparam int LLR_W = 8;

  // MODULATION
  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_QAM16  = 2'd1,
    MOD_QAM64  = 2'd2,
    MOD_QAM256 = 2'd3
  } mod_e;

  // Gray label bits per axis for a modulation
  function automatic int unsigned bits_per_axis(mod_e mod);
    return int'(mod) + 1;
  endfunction

  typedef enum logic [0:0] {
    SEARCH_DF = 1'b0,
    SEARCH_KBEST = 1'b1
  } search_mode_e;

  typedef enum logic [1:0] {
    GROUP_4  = 2'd0,
    GROUP_6  = 2'd1,
    GROUP_12 = 2'd2
  } group_size_e;

  // BASIC TYPES
  typedef logic [TAG_W-1:0] sym_tag_t;
  typedef logic [K_W-1:0] re_index_t;
  typedef logic [SEQ_W-1:0] re_seq_t;
  typedef logic [TIME_W-1:0] cycle_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [MAX_LAYERS-1:0][1:0] perm_t;  // perm[l] = original layer at sorted level l
  typedef mod_e [MAX_LAYERS-1:0] mod_vec_t;  // indexed by original layer

  // Radix-4 Booth digit
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_digit_t;

  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } iq_t;

  typedef struct packed {
    logic signed [YT_W-1:0] q;
    logic signed [YT_W-1:0] i;
  } yt_t;

  typedef struct packed {
    logic signed [RS_W-1:0] q;
    logic signed [RS_W-1:0] i;
  } rs_cplx_t;

  typedef struct packed {
    logic signed [R_W-1:0] q;
    logic signed [R_W-1:0] i;
  } r_cplx_t;

  typedef struct packed {
    logic signed [QH_W-1:0] q;
    logic signed [QH_W-1:0] i;
  } qh_cplx_t;

  // R TRIANGLE
  // Upper entries in the order (0,1) (0,2) (1,2) (0,3) (1,3) (2,3)
  localparam int NUM_UPPER = 6;

  typedef struct packed {
    r_cplx_t [NUM_UPPER-1:0] upper;
    logic signed [MAX_LAYERS-1:0][R_W-1:0] diag;
  } r_tri_t;  // one 256-bit channel-store word

  typedef struct packed {
    rs_cplx_t [NUM_UPPER-1:0] upper;
    logic signed [MAX_LAYERS-1:0][RS_W-1:0] diag;
  } rs_tri_t;

  typedef qh_cplx_t [MAX_PORTS-1:0] qh_row_t;  // one 256-bit channel-store word

  // SYMBOL CONFIGURATION SNAPSHOT
  typedef struct packed {
    logic [2:0] layers;  // 1..4
    logic [3:0] ports;  // 2..8
    mod_vec_t mods;
    logic per_slot;  // channel granularity
    group_size_e group_size;
    logic [K_W:0] re_count;  // 1..3276
    logic [LAT_W-1:0] latency;  // L
    logic [PACE_W-1:0] pacing;  // P, 16.16
    search_mode_e search_mode;
    logic [3:0] kbest_k;  // 1..8
    logic [BUDGET_W-1:0] allowance;  // A
    logic [BUDGET_W-1:0] floor_nodes;  // FLOOR
    logic [BUDGET_W-1:0] cap_nodes;  // CAP, at most 256
    logic [7:0] window;  // N
    logic [3:0] share_shift;  // s
    logic carry_over;
    logic [7:0] llr_scale;  // UQ4.4
    logic [6:0] llr_clip;  // 1..127
    logic [7:0] search_clip;  // UQ4.4, times sigma^2
    logic [1:0] bit_order;
  } sym_cfg_t;

  // CHANNEL DESCRIPTOR
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SYMIDX_W-1:0] symbol;
    logic [ADDR_W-1:0] h_base;
    logic [ADDR_W-1:0] noise_base;
    group_size_e group_size;
    logic [GROUP_W-1:0] group_count;  // 0..1023
    logic [2:0] layers;
    logic [3:0] ports;
    logic regularize;
  } chan_desc_t;

  // RE BUFFER ENTRY
  typedef struct packed {
    sym_tag_t tag;
    re_index_t k;
    iq_t [MAX_PORTS-1:0] sample;
  } re_rec_t;

  // QR INPUT AND OUTPUT
  typedef struct packed {
    logic bank;
    group_t group;
    logic [2:0] layers;
    logic [3:0] ports;
    logic regularize;
    logic error;  // AXI error on this group
    logic [INV_NOISE_W-1:0] inv_noise;
    iq_t [MAX_PORTS-1:0][MAX_LAYERS-1:0] h;  // h[row][col]
  } qr_in_t;

  typedef struct packed {
    logic bank;
    group_t group;
    logic error;
    r_tri_t r;
    qh_row_t [MAX_LAYERS-1:0] qh;  // qh[sorted level] = row of Q1^H
    logic [INV_NOISE_W-1:0] inv_noise;
    logic [NOISE_W-1:0] noise;
    perm_t perm;
  } chan_group_t;

  // SEARCH JOB
  typedef struct packed {
    re_seq_t seq;
    sym_tag_t tag;
    re_index_t k;
    cycle_t deadline;  // D_k
    logic [2:0] layers;
    mod_e [MAX_LAYERS-1:0] level_mods;  // indexed by sorted level
    yt_t [MAX_LAYERS-1:0] y;  // rotated sample per sorted level
    rs_tri_t r;  // columns scaled by constellation factors
    logic [PED_W-1:0] clip;  // sigma^2 times search clip
    logic [MAX_LAYERS-1:0][BIAS_W-1:0] bias;  // sigma^2 times c^2 per level
    logic signed [C0_W-1:0] c0;  // R_00^2 - 256 * bias[0], LSB 2^-24
    logic [INV_NOISE_W-1:0] inv_noise;
    perm_t perm;
  } job_t;

  typedef struct packed {
    job_t job;
    logic [BUDGET_W-1:0] budget;
    search_mode_e search_mode;
    logic [3:0] kbest_k;
  } pe_start_t;

  // SEARCH RESULT
  // diff index = level*8 + axis*4 + label bit, axis 0 real, label bit 0 the MSB
  typedef struct packed {
    re_seq_t seq;
    sym_tag_t tag;
    re_index_t k;
    logic erasure;
    logic [2:0] layers;
    mod_e [MAX_LAYERS-1:0] level_mods;
    logic [MAX_LAYERS-1:0][1:0][3:0] x_ml;  // axis point index per sorted level
    logic [MAX_BITS-1:0][DIFF_W-1:0] diff;
    logic [BUDGET_W-1:0] nodes;
    logic [INV_NOISE_W-1:0] inv_noise;
    perm_t perm;
  } result_t;

  // OUTPUT WORD
  typedef struct packed {
    re_seq_t seq;
    sym_tag_t tag;
    re_index_t k;
    logic erasure;
    logic last;
    logic [AXI_DATA_W/8-1:0] keep;
    logic [AXI_DATA_W-1:0] data;
  } llr_word_t;

  typedef enum logic [1:0] {
    ERASE_SAMPLE  = 2'd0,
    ERASE_CHANNEL = 2'd1,
    ERASE_SEARCH  = 2'd2
  } erase_reason_e;

  typedef struct packed {
    re_seq_t seq;
    sym_tag_t tag;
    re_index_t k;
    erase_reason_e reason;
  } erasure_t;

  // SYMBOL TABLE ENTRY
  typedef struct packed {
    logic valid;
    logic ignored;  // strobe rejected, entry kept only to drain its samples
    cycle_t strobe_time;  // T
    logic [SLOT_W-1:0] slot;
    logic [SYMIDX_W-1:0] symbol;
    sym_cfg_t cfg;
    logic [LAT_W-1:0] input_lead;  // F at the strobe
    logic bank;
    logic channel_miss;  // no matching descriptor at the reload strobe
    re_seq_t seq_base;
    logic [K_W:0] live_limit;
  } sym_entry_t;

  // PER-RE SLOT
  typedef struct packed {
    sym_tag_t tag;
    re_index_t k;
    re_seq_t seq;
    logic last;
  } re_slot_t;

  // QR GAIN CONSTANTS
  localparam int QR_GAIN_DIGITS = 19;

  // Gain constant in canonical signed digits ({minus, plus}), seven or eight partial products
  // where the binary constant has up to ten.
  function automatic logic [2*QR_GAIN_DIGITS-1:0] qr_gain_digits(input logic [17:0] factor);
    logic [  QR_GAIN_DIGITS:0] rest;
    logic [QR_GAIN_DIGITS-1:0] plus;
    logic [QR_GAIN_DIGITS-1:0] minus;
    rest  = (QR_GAIN_DIGITS + 1)'(factor);
    plus  = '0;
    minus = '0;
    for (int k = 0; k < QR_GAIN_DIGITS; k++) begin
      if (rest[1:0] == 2'b01) begin
        plus[k] = 1'b1;
        rest = rest - 1'b1;
      end else if (rest[1:0] == 2'b11) begin
        minus[k] = 1'b1;
        rest = rest + 1'b1;
      end
      rest = rest >> 1;
    end
    return {minus, plus};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
