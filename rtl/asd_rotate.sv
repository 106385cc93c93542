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

  localparam int PRE_W = IQ_W + 1;  // pre-added operand

  localparam logic [15:0] RECIP_GROUP_6 = 16'd10923;

  typedef struct packed {
    re_slot_t slot;
    cycle_t deadline;
    logic [2:0] layers;
    logic sample_ok;
    logic channel_ok;
  } ctl_t;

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

  // RE BUFFER REQUEST
  assign rot_ing_rd_valid = valid_s1;
  assign rot_ing_rd_tag = slot_s1.tag;
  assign rot_ing_rd_k = slot_s1.k;

  // GROUP INDEX AND DEADLINE
  // k / 12 is taken as (k / 6) / 2, so one constant product serves both larger sizes.
  logic [K_W-1:0] sixth_s1;
  group_t group_s1;
  cycle_t deadline_s1;

  assign sixth_s1 = K_W'((32'(slot_s1.k) * 32'(RECIP_GROUP_6)) >> 16);

  always_comb begin
    unique case (group_size_s1)
      GROUP_6:  group_s1 = GROUP_W'(sixth_s1);
      GROUP_12: group_s1 = GROUP_W'(sixth_s1 >> 1);
      default:  group_s1 = GROUP_W'(slot_s1.k >> 2);
    endcase
  end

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

  // GROUP REGISTER SET
  // The set is written at the end of R_k + 3, the last cycle on which the RE two cycles
  // ahead still multiplies with the previous group.
  logic set_load;
  qh_row_t [MAX_LAYERS-1:0] set_qh_q;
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
    end
  end

  // SAMPLE PRE-ADD
  logic valid_s4;
  ctl_t ctl_s4;
  logic [2:0] layers_s4;
  mod_vec_t mods_s4;
  logic [7:0] search_clip_s4;
  logic [MAX_PORTS-1:0][IQ_W-1:0] sample_b_s3;
  logic [MAX_PORTS-1:0][PRE_W-1:0] sample_minus_s3;
  logic [MAX_PORTS-1:0][PRE_W-1:0] sample_plus_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    ctl_s4.slot <= slot_s3;
    ctl_s4.deadline <= deadline_s3;
    ctl_s4.layers <= layers_s3;
    ctl_s4.sample_ok <= ing_rot_rd_hit;
    ctl_s4.channel_ok <= !miss_s3 && (!read_s3 || store_rot_rd_group_valid);
  end

  // The symbol fields of the group values are held for two cycles.
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      layers_s4 <= layers_s3;
      mods_s4 <= mods_s3;
      search_clip_s4 <= search_clip_s3;
    end
  end

  always_comb begin
    for (int port = 0; port < MAX_PORTS; port++) begin
      if (port < int'(ports_s3)) begin
        sample_b_s3[port] = ing_rot_rd_sample[port].q;
        sample_minus_s3[port] = PRE_W'(ing_rot_rd_sample[port].i) -
            PRE_W'(ing_rot_rd_sample[port].q);
        sample_plus_s3[port] = PRE_W'(ing_rot_rd_sample[port].i) +
            PRE_W'(ing_rot_rd_sample[port].q);
      end else begin
        sample_b_s3[port] = '0;
        sample_minus_s3[port] = '0;
        sample_plus_s3[port] = '0;
      end
    end
  end

  // PRODUCTS
  logic valid_s5;
  yt_t [MAX_LAYERS-1:0] mac_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  asd_rotate_mac u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .mac_first   (valid_s4),
      .mac_second  (valid_s5),
      .sample_load (valid_s3),
      .sample_b    (sample_b_s3),
      .sample_minus(sample_minus_s3),
      .sample_plus (sample_plus_s3),
      .set_qh      (set_qh_q),
      .mac_y       (mac_y)
  );

  // GROUP VALUES
  // Formed once per loaded set from R_k + 4 and held, so only the RE's own values travel on.
  logic form_start;
  rs_tri_t group_r;
  logic [MAX_LAYERS-1:0][BIAS_W-1:0] group_bias;
  logic signed [C0_W-1:0] group_c0;
  logic [PED_W-1:0] group_clip;
  mod_e [MAX_LAYERS-1:0] group_level_mods;
  logic [INV_NOISE_W-1:0] group_inv_noise;
  perm_t group_perm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_start <= 1'b0;
    end else begin
      form_start <= set_load;
    end
  end

  asd_rotate_group u_group (
      .clk             (clk),
      .rst_n           (rst_n),
      .form_start      (form_start),
      .set_r           (set_r_q),
      .set_noise       (set_noise_q),
      .set_inv_noise   (set_inv_noise_q),
      .set_perm        (set_perm_q),
      .set_regularize  (set_regularize_q),
      .form_layers     (layers_s4),
      .form_mods       (mods_s4),
      .form_search_clip(search_clip_s4),
      .group_r         (group_r),
      .group_bias      (group_bias),
      .group_c0        (group_c0),
      .group_clip      (group_clip),
      .group_level_mods(group_level_mods),
      .group_inv_noise (group_inv_noise),
      .group_perm      (group_perm)
  );

  // CONTROL DELAY
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  ctl_t ctl_s5;
  ctl_t ctl_s6;
  ctl_t ctl_s7;
  ctl_t ctl_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    ctl_s5 <= ctl_s4;
    ctl_s6 <= ctl_s5;
    ctl_s7 <= ctl_s6;
    ctl_s8 <= ctl_s7;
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

  // The dispatcher takes the job only with its valid, so the register has no enable.
  always_ff @(posedge clk) begin
    rot_disp_job.seq <= ctl_s8.slot.seq;
    rot_disp_job.tag <= ctl_s8.slot.tag;
    rot_disp_job.k <= ctl_s8.slot.k;
    rot_disp_job.deadline <= ctl_s8.deadline;
    rot_disp_job.layers <= ctl_s8.layers;
    rot_disp_job.level_mods <= group_level_mods;
    for (int level = 0; level < MAX_LAYERS; level++) begin
      rot_disp_job.y[level] <= (level < int'(ctl_s8.layers)) ? mac_y[level] : '0;
    end
    rot_disp_job.r <= group_r;
    rot_disp_job.clip <= group_clip;
    rot_disp_job.bias <= group_bias;
    rot_disp_job.c0 <= group_c0;
    rot_disp_job.inv_noise <= group_inv_noise;
    rot_disp_job.perm <= group_perm;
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
