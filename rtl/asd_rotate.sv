// Rotation of each RE by Q^H and formation of its search job.
module asd_rotate
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timing
    input cycle_t                        tim_now,
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    input logic                          tim_rot_slot_valid,
    input re_slot_t                      tim_rot_slot,

    // RE buffer
    output logic                      rot_ing_rd_valid,
    output sym_tag_t                  rot_ing_rd_tag,
    output re_index_t                 rot_ing_rd_k,
    input  logic                      ing_rot_rd_hit,
    input  iq_t       [MAX_PORTS-1:0] ing_rot_rd_sample,

    // Channel store
    output logic              rot_store_rd_valid,
    output logic              rot_store_rd_bank,
    output group_t            rot_store_rd_group,
    // Bank, group and error of the store answer are zero and not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_group_t       store_rot_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              store_rot_rd_group_valid,
    input  logic              store_rot_rd_regularize,
    // The load's counts are compared with the symbol's only by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [2:0] store_rot_rd_layers,
    input  logic        [3:0] store_rot_rd_ports,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              rot_store_done_valid,
    output sym_tag_t          rot_store_done_tag,
    output re_index_t         rot_store_done_k,

    // Dispatcher, egress and registers
    output logic     rot_disp_job_valid,
    output job_t     rot_disp_job,
    output logic     rot_egr_erase_valid,
    output erasure_t rot_egr_erase,
    output logic     rot_regs_late_channel
);

  localparam int HALF_LEVELS = MAX_LAYERS / 2;
  localparam int PRE_W = IQ_W + 1;  // pre-added operand
  localparam int PROD_W = IQ_W + PRE_W;
  localparam int SUM_W = 38;  // 16 products and the rounding constant
  localparam int ROUND_SHIFT = 15;  // LSB 2^-27 to 2^-12
  localparam int R_PROD_W = R_W + 17;  // R times an unsigned 16-bit factor
  localparam int R_SHIFT = 14;  // Q5.10 times UQ0.16 to Q5.12
  localparam int BIAS_PROD_W = NOISE_W + 16;
  localparam int BIAS_SHIFT = 12;
  localparam int WIDEN_TERM_W = BIAS_W + 9;
  localparam int WIDEN_SUM_W = WIDEN_TERM_W + 2;
  localparam int CLIP_PROD_W = NOISE_W + 8;

  localparam logic [15:0] RECIP_GROUP_4 = 16'd16384;
  localparam logic [15:0] RECIP_GROUP_6 = 16'd10923;
  localparam logic [15:0] RECIP_GROUP_12 = 16'd5462;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    pre_t minus;  // y.i - y.q
    pre_t plus;  // y.i + y.q
  } sample_pre_t;

  typedef struct packed {
    re_slot_t slot;
    cycle_t deadline;
    logic [2:0] layers;
    logic sample_ok;
    logic channel_ok;
  } ctl_t;

  // Group values carried with the RE
  typedef struct packed {
    mod_e [MAX_LAYERS-1:0] level_mods;
    logic [INV_NOISE_W-1:0] inv_noise;
    perm_t perm;
  } group_info_t;

  // SLOT CAPTURE
  logic valid_s1;
  re_slot_t slot_s1;
  cycle_t now_s1;
  logic [2:0] layers_s1;
  logic [3:0] ports_s1;
  mod_vec_t mods_s1;
  group_size_e group_size_s1;
  logic [LAT_W-1:0] latency_s1;
  logic [7:0] search_clip_s1;
  logic [LAT_W-1:0] lead_s1;
  logic bank_s1;
  logic miss_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= tim_rot_slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tim_rot_slot_valid) begin
      slot_s1 <= tim_rot_slot;
      now_s1 <= tim_now;
      layers_s1 <= tim_sym_table[tim_rot_slot.tag].cfg.layers;
      ports_s1 <= tim_sym_table[tim_rot_slot.tag].cfg.ports;
      mods_s1 <= tim_sym_table[tim_rot_slot.tag].cfg.mods;
      group_size_s1 <= tim_sym_table[tim_rot_slot.tag].cfg.group_size;
      latency_s1 <= tim_sym_table[tim_rot_slot.tag].cfg.latency;
      search_clip_s1 <= tim_sym_table[tim_rot_slot.tag].cfg.search_clip;
      lead_s1 <= tim_sym_table[tim_rot_slot.tag].input_lead;
      bank_s1 <= tim_sym_table[tim_rot_slot.tag].bank;
      miss_s1 <= tim_sym_table[tim_rot_slot.tag].channel_miss;
    end
  end

  // RE BUFFER REQUEST
  assign rot_ing_rd_valid = valid_s1;
  assign rot_ing_rd_tag = slot_s1.tag;
  assign rot_ing_rd_k = slot_s1.k;

  // GROUP INDEX AND DEADLINE
  logic [15:0] group_recip;
  group_t group_s1;
  cycle_t deadline_s1;

  always_comb begin
    unique case (group_size_s1)
      GROUP_6:  group_recip = RECIP_GROUP_6;
      GROUP_12: group_recip = RECIP_GROUP_12;
      default:  group_recip = RECIP_GROUP_4;
    endcase
  end

  assign group_s1 = GROUP_W'((32'(slot_s1.k) * 32'(group_recip)) >> 16);
  assign deadline_s1 = now_s1 + cycle_t'(latency_s1) - cycle_t'(lead_s1) - cycle_t'(E_TAIL);

  logic valid_s2;
  re_slot_t slot_s2;
  group_t group_s2;
  cycle_t deadline_s2;
  logic bank_s2;
  logic miss_s2;
  logic [2:0] layers_s2;
  logic [3:0] ports_s2;
  mod_vec_t mods_s2;
  logic [7:0] search_clip_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      slot_s2 <= slot_s1;
      group_s2 <= group_s1;
      deadline_s2 <= deadline_s1;
      bank_s2 <= bank_s1;
      miss_s2 <= miss_s1;
      layers_s2 <= layers_s1;
      ports_s2 <= ports_s1;
      mods_s2 <= mods_s1;
      search_clip_s2 <= search_clip_s1;
    end
  end

  // GROUP READ
  logic set_loaded_q;
  sym_tag_t set_tag_q;
  logic set_bank_q;
  group_t set_group_q;
  logic key_match;
  logic read_s2;

  assign key_match = set_loaded_q && (set_tag_q == slot_s2.tag) && (set_bank_q == bank_s2) &&
      (set_group_q == group_s2) && (slot_s2.k != '0);
  assign read_s2 = valid_s2 && !miss_s2 && !key_match;

  assign rot_store_rd_valid = read_s2;
  assign rot_store_rd_bank = bank_s2;
  assign rot_store_rd_group = group_s2;

  assign rot_store_done_valid = valid_s2;
  assign rot_store_done_tag = slot_s2.tag;
  assign rot_store_done_k = slot_s2.k;

  logic valid_s3;
  logic read_s3;
  re_slot_t slot_s3;
  group_t group_s3;
  cycle_t deadline_s3;
  logic bank_s3;
  logic miss_s3;
  logic [2:0] layers_s3;
  logic [3:0] ports_s3;
  mod_vec_t mods_s3;
  logic [7:0] search_clip_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      read_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      read_s3  <= read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3 <= slot_s2;
      group_s3 <= group_s2;
      deadline_s3 <= deadline_s2;
      bank_s3 <= bank_s2;
      miss_s3 <= miss_s2;
      layers_s3 <= layers_s2;
      ports_s3 <= ports_s2;
      mods_s3 <= mods_s2;
      search_clip_s3 <= search_clip_s2;
    end
  end

  // GROUP REGISTER SET
  // The set is written at the end of R_k + 3, the last cycle on which the RE two cycles
  // ahead still multiplies with the previous group.
  logic set_load;
  qh_row_t [MAX_LAYERS-1:0] set_qh_q;
  logic [MAX_LAYERS-1:0][MAX_PORTS-1:0][PRE_W-1:0] set_qh_diff_q;  // c - d
  r_tri_t set_r_q;
  logic [INV_NOISE_W-1:0] set_inv_noise_q;
  logic [NOISE_W-1:0] set_noise_q;
  perm_t set_perm_q;
  logic set_regularize_q;

  assign set_load = read_s3 && store_rot_rd_group_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_loaded_q <= 1'b0;
      set_tag_q <= '0;
      set_bank_q <= 1'b0;
      set_group_q <= '0;
    end else if (read_s3) begin
      set_loaded_q <= store_rot_rd_group_valid;
      set_tag_q <= slot_s3.tag;
      set_bank_q <= bank_s3;
      set_group_q <= group_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (set_load) begin
      set_qh_q <= store_rot_rd_data.qh;
      set_r_q <= store_rot_rd_data.r;
      set_inv_noise_q <= store_rot_rd_data.inv_noise;
      set_noise_q <= store_rot_rd_data.noise;
      set_perm_q <= store_rot_rd_data.perm;
      set_regularize_q <= store_rot_rd_regularize;
      for (int level = 0; level < MAX_LAYERS; level++) begin
        for (int port = 0; port < MAX_PORTS; port++) begin
          set_qh_diff_q[level][port] <= PRE_W'(store_rot_rd_data.qh[level][port].i) -
              PRE_W'(store_rot_rd_data.qh[level][port].q);
        end
      end
    end
  end

  // SAMPLE PRE-ADD
  logic valid_s4;
  ctl_t ctl_s4;
  logic [2:0] layers_s4;
  mod_vec_t mods_s4;
  logic [7:0] search_clip_s4;
  sample_pre_t [MAX_PORTS-1:0] sample_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      ctl_s4.slot <= slot_s3;
      ctl_s4.deadline <= deadline_s3;
      ctl_s4.layers <= layers_s3;
      ctl_s4.sample_ok <= ing_rot_rd_hit;
      ctl_s4.channel_ok <= !miss_s3 && (!read_s3 || store_rot_rd_group_valid);
      layers_s4 <= layers_s3;
      mods_s4 <= mods_s3;
      search_clip_s4 <= search_clip_s3;
      for (int port = 0; port < MAX_PORTS; port++) begin
        if (port < int'(ports_s3)) begin
          sample_s4[port].q <= ing_rot_rd_sample[port].q;
          sample_s4[port].minus <= PRE_W'(ing_rot_rd_sample[port].i) -
              PRE_W'(ing_rot_rd_sample[port].q);
          sample_s4[port].plus <= PRE_W'(ing_rot_rd_sample[port].i) +
              PRE_W'(ing_rot_rd_sample[port].q);
        end else begin
          sample_s4[port] <= '0;
        end
      end
    end
  end

  // PRODUCTS
  // Levels 0 and 1 are multiplied on R_k + 4 and levels 2 and 3 on R_k + 5, on the same 48
  // multipliers.
  logic valid_s5;
  logic mul_active;
  logic mul_high;
  logic prod_valid_s5;
  logic prod_high_s5;
  prod_t [HALF_LEVELS-1:0][MAX_PORTS-1:0] prod_c_minus_s5;  // c(a - b)
  prod_t [HALF_LEVELS-1:0][MAX_PORTS-1:0] prod_d_plus_s5;  // d(a + b)
  prod_t [HALF_LEVELS-1:0][MAX_PORTS-1:0] prod_b_diff_s5;  // b(c - d)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  assign mul_high   = valid_s5;
  assign mul_active = valid_s4 || valid_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_s5 <= 1'b0;
      prod_high_s5  <= 1'b0;
    end else begin
      prod_valid_s5 <= mul_active;
      prod_high_s5  <= mul_high;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_active) begin
      for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
        for (int port = 0; port < MAX_PORTS; port++) begin
          qh_cplx_t coeff;
          pre_t coeff_diff;
          coeff = set_qh_q[mul_high?half_level+HALF_LEVELS : half_level][port];
          coeff_diff = set_qh_diff_q[mul_high?half_level+HALF_LEVELS : half_level][port];
          prod_c_minus_s5[half_level][port] <= coeff.i * sample_s4[port].minus;
          prod_d_plus_s5[half_level][port]  <= coeff.q * sample_s4[port].plus;
          prod_b_diff_s5[half_level][port]  <= sample_s4[port].q * coeff_diff;
        end
      end
    end
  end

  // PARTIAL SUMS
  localparam int NUM_PARTS = 2;
  localparam int PORTS_PER_PART = MAX_PORTS / NUM_PARTS;

  logic prod_valid_s6;
  logic prod_high_s6;
  sum_t [HALF_LEVELS-1:0][1:0][NUM_PARTS-1:0] part_s6;  // [level][i/q][part]

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_s6 <= 1'b0;
      prod_high_s6  <= 1'b0;
    end else begin
      prod_valid_s6 <= prod_valid_s5;
      prod_high_s6  <= prod_high_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_s5) begin
      for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          sum_t real_sum;
          sum_t imag_sum;
          real_sum = '0;
          imag_sum = '0;
          for (int offset = 0; offset < PORTS_PER_PART; offset++) begin
            real_sum += SUM_W'(prod_c_minus_s5[half_level][part*PORTS_PER_PART+offset]) +
                SUM_W'(prod_b_diff_s5[half_level][part*PORTS_PER_PART+offset]);
            imag_sum += SUM_W'(prod_d_plus_s5[half_level][part*PORTS_PER_PART+offset]) +
                SUM_W'(prod_b_diff_s5[half_level][part*PORTS_PER_PART+offset]);
          end
          part_s6[half_level][0][part] <= real_sum;
          part_s6[half_level][1][part] <= imag_sum;
        end
      end
    end
  end

  // TOTAL WITH ROUNDING CONSTANT
  logic prod_valid_s7;
  logic prod_high_s7;
  sum_t [HALF_LEVELS-1:0][1:0] total_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_s7 <= 1'b0;
      prod_high_s7  <= 1'b0;
    end else begin
      prod_valid_s7 <= prod_valid_s6;
      prod_high_s7  <= prod_high_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_s6) begin
      for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
        for (int part_index = 0; part_index < 2; part_index++) begin
          total_s7[half_level][part_index] <= part_s6[half_level][part_index][0] +
              part_s6[half_level][part_index][1] + (SUM_W'(1) <<< (ROUND_SHIFT - 1));
        end
      end
    end
  end

  // SHIFT AND SATURATE
  yt_t [HALF_LEVELS-1:0] half_result;
  yt_t [HALF_LEVELS-1:0] low_result_s8;

  function automatic logic signed [YT_W-1:0] saturate_yt(input sum_t value);
    sum_t shifted;
    shifted = value >>> ROUND_SHIFT;
    if (shifted > SUM_W'((1 <<< (YT_W - 1)) - 1)) begin
      return YT_W'((1 <<< (YT_W - 1)) - 1);
    end else if (shifted < -SUM_W'(1 <<< (YT_W - 1))) begin
      return YT_W'(-(1 <<< (YT_W - 1)));
    end
    return YT_W'(shifted);
  endfunction

  always_comb begin
    for (int half_level = 0; half_level < HALF_LEVELS; half_level++) begin
      half_result[half_level].i = saturate_yt(total_s7[half_level][0]);
      half_result[half_level].q = saturate_yt(total_s7[half_level][1]);
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_s7 && !prod_high_s7) begin
      low_result_s8 <= half_result;
    end
  end

  // CHANNEL-SIDE PATH
  // Per-RE copies of the scaled R, clip, bias and widen follow the RE down the pipeline, so
  // a group change never reaches an RE that is still in flight.
  mod_e [MAX_LAYERS-1:0] level_mods;
  logic [MAX_LAYERS-1:0][15:0] level_factor;
  logic [MAX_LAYERS-1:0][15:0] level_factor_square;
  logic [MAX_LAYERS-1:0][8:0] level_max_energy;

  for (genvar level = 0; level < MAX_LAYERS; level++) begin : g_level_const
    assign level_mods[level] = (level < int'(layers_s4)) ? mods_s4[set_perm_q[level]] : MOD_QPSK;

    asd_const_table u_const_table (
        .mod          (level_mods[level]),
        .factor       (level_factor[level]),
        .factor_square(level_factor_square[level]),
        .max_energy   (level_max_energy[level])
    );
  end

  // Column of each upper entry in the package order (0,1) (0,2) (1,2) (0,3) (1,3) (2,3)
  function automatic int upper_column(input int index);
    return (index < 1) ? 1 : (index < 3) ? 2 : 3;
  endfunction

  function automatic logic signed [R_PROD_W-1:0] scale_product(input logic signed [R_W-1:0] value,
                                                               input logic [15:0] factor);
    return R_PROD_W'(value) * $signed({1'b0, factor});
  endfunction

  logic [MAX_LAYERS-1:0][R_PROD_W-1:0] diag_prod_s5;
  logic [NUM_UPPER-1:0][1:0][R_PROD_W-1:0] upper_prod_s5;  // [entry][i/q]
  logic [MAX_LAYERS-1:0][BIAS_PROD_W-1:0] bias_prod_s5;
  logic [CLIP_PROD_W-1:0] clip_s5;
  logic [MAX_LAYERS-1:0][8:0] max_energy_s5;
  group_info_t info_s5;
  logic regularize_s5;
  logic [2:0] layers_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int level = 0; level < MAX_LAYERS; level++) begin
        diag_prod_s5[level] <= scale_product(set_r_q.diag[level], level_factor[level]);
        bias_prod_s5[level] <= set_noise_q * level_factor_square[level];
      end
      for (int index = 0; index < NUM_UPPER; index++) begin
        upper_prod_s5[index][0] <= scale_product(
            set_r_q.upper[index].i, level_factor[upper_column(index)]
        );
        upper_prod_s5[index][1] <= scale_product(
            set_r_q.upper[index].q, level_factor[upper_column(index)]
        );
      end
      clip_s5 <= set_noise_q * search_clip_s4;
      max_energy_s5 <= level_max_energy;
      info_s5.level_mods <= level_mods;
      info_s5.inv_noise <= set_inv_noise_q;
      info_s5.perm <= set_perm_q;
      regularize_s5 <= set_regularize_q;
      layers_s5 <= layers_s4;
    end
  end

  // SCALED R AND BIAS ROUNDING
  function automatic logic signed [RS_W-1:0] round_scaled(input logic signed [R_PROD_W-1:0] value);
    logic signed [R_PROD_W-1:0] shifted;
    shifted = (value + (R_PROD_W'(1) <<< (R_SHIFT - 1))) >>> R_SHIFT;
    if (shifted > R_PROD_W'((1 <<< (RS_W - 1)) - 1)) begin
      return RS_W'((1 <<< (RS_W - 1)) - 1);
    end else if (shifted < -R_PROD_W'(1 <<< (RS_W - 1))) begin
      return RS_W'(-(1 <<< (RS_W - 1)));
    end
    return RS_W'(shifted);
  endfunction

  rs_tri_t r_s6;
  logic [MAX_LAYERS-1:0][BIAS_W-1:0] bias_s6;
  logic [CLIP_PROD_W-1:0] clip_s6;
  logic [MAX_LAYERS-1:0][8:0] max_energy_s6;
  group_info_t info_s6;

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int level = 0; level < MAX_LAYERS; level++) begin
        r_s6.diag[level] <= (level < int'(layers_s5)) ? round_scaled(diag_prod_s5[level]) : '0;
        bias_s6[level] <= (regularize_s5 && (level < int'(layers_s5))) ?
            BIAS_W'((bias_prod_s5[level] + BIAS_PROD_W'(1 << (BIAS_SHIFT - 1))) >> BIAS_SHIFT) :
            '0;
      end
      for (int index = 0; index < NUM_UPPER; index++) begin
        if (upper_column(index) < int'(layers_s5)) begin
          r_s6.upper[index].i <= round_scaled(upper_prod_s5[index][0]);
          r_s6.upper[index].q <= round_scaled(upper_prod_s5[index][1]);
        end else begin
          r_s6.upper[index] <= '0;
        end
      end
      clip_s6 <= clip_s5;
      max_energy_s6 <= max_energy_s5;
      info_s6 <= info_s5;
    end
  end

  // WIDEN TERMS
  logic valid_s6;
  rs_tri_t r_s7;
  logic [MAX_LAYERS-1:0][BIAS_W-1:0] bias_s7;
  logic [MAX_LAYERS-1:0][WIDEN_TERM_W-1:0] widen_term_s7;
  logic [CLIP_PROD_W-1:0] clip_s7;
  group_info_t info_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      for (int level = 0; level < MAX_LAYERS; level++) begin
        widen_term_s7[level] <= bias_s6[level] * max_energy_s6[level];
      end
      r_s7 <= r_s6;
      bias_s7 <= bias_s6;
      clip_s7 <= clip_s6;
      info_s7 <= info_s6;
    end
  end

  // WIDEN SUM
  logic valid_s7;
  rs_tri_t r_s8;
  logic [MAX_LAYERS-1:0][BIAS_W-1:0] bias_s8;
  logic [PED_W-1:0] widen_s8;
  logic [CLIP_PROD_W-1:0] clip_s8;
  group_info_t info_s8;
  logic [WIDEN_SUM_W-1:0] widen_sum;

  always_comb begin
    widen_sum = '0;
    for (int level = 0; level < MAX_LAYERS; level++) begin
      widen_sum += WIDEN_SUM_W'(widen_term_s7[level]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      widen_s8 <= (widen_sum > WIDEN_SUM_W'(PED_MAX)) ? PED_MAX : PED_W'(widen_sum);
      r_s8 <= r_s7;
      bias_s8 <= bias_s7;
      clip_s8 <= clip_s7;
      info_s8 <= info_s7;
    end
  end

  // CONTROL DELAY
  ctl_t ctl_s5;
  ctl_t ctl_s6;
  ctl_t ctl_s7;
  ctl_t ctl_s8;
  logic valid_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      ctl_s5 <= ctl_s4;
    end
    if (valid_s5) begin
      ctl_s6 <= ctl_s5;
    end
    if (valid_s6) begin
      ctl_s7 <= ctl_s6;
    end
    if (valid_s7) begin
      ctl_s8 <= ctl_s7;
    end
  end

  // JOB AND ERASURE
  logic out_entry_valid;
  logic [K_W:0] out_live_limit;
  logic live_s8;
  logic job_s8;
  logic erase_s8;

  assign out_entry_valid = tim_sym_table[ctl_s8.slot.tag].valid;
  assign out_live_limit = tim_sym_table[ctl_s8.slot.tag].live_limit;
  assign live_s8 = valid_s8 && out_entry_valid && ({1'b0, ctl_s8.slot.k} < out_live_limit);
  assign job_s8 = live_s8 && ctl_s8.sample_ok && ctl_s8.channel_ok;
  assign erase_s8 = live_s8 && !(ctl_s8.sample_ok && ctl_s8.channel_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_disp_job_valid <= 1'b0;
      rot_egr_erase_valid <= 1'b0;
      rot_regs_late_channel <= 1'b0;
    end else begin
      rot_disp_job_valid <= job_s8;
      rot_egr_erase_valid <= erase_s8;
      rot_regs_late_channel <= erase_s8 && ctl_s8.sample_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (job_s8) begin
      rot_disp_job.seq <= ctl_s8.slot.seq;
      rot_disp_job.tag <= ctl_s8.slot.tag;
      rot_disp_job.k <= ctl_s8.slot.k;
      rot_disp_job.deadline <= ctl_s8.deadline;
      rot_disp_job.layers <= ctl_s8.layers;
      rot_disp_job.level_mods <= info_s8.level_mods;
      for (int level = 0; level < MAX_LAYERS; level++) begin
        yt_t level_result;
        level_result = (level < HALF_LEVELS) ? low_result_s8[level] :
            half_result[level-HALF_LEVELS];
        rot_disp_job.y[level] <= (level < int'(ctl_s8.layers)) ? level_result : '0;
      end
      rot_disp_job.r <= r_s8;
      rot_disp_job.clip <= PED_W'(clip_s8);
      rot_disp_job.bias <= bias_s8;
      rot_disp_job.widen <= widen_s8;
      rot_disp_job.inv_noise <= info_s8.inv_noise;
      rot_disp_job.perm <= info_s8.perm;
    end
  end

  always_ff @(posedge clk) begin
    if (erase_s8) begin
      rot_egr_erase.seq <= ctl_s8.slot.seq;
      rot_egr_erase.tag <= ctl_s8.slot.tag;
      rot_egr_erase.k <= ctl_s8.slot.k;
      rot_egr_erase.reason <= ctl_s8.sample_ok ? ERASE_CHANNEL : ERASE_SAMPLE;
    end
  end

endmodule
