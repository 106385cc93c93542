// Tree-search PE with four interleaved contexts on a four-stage loop.
module asd_pe
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CTX_LOCAL_W-1:0] tim_phase,  // cycle mod 4

    // START
    input  logic                        start_valid,
    input  logic      [CTX_LOCAL_W-1:0] start_ctx,
    input  pe_start_t                   start,
    output logic      [ CTX_PER_PE-1:0] ctx_free,

    // FLUSH AND ABORT
    input logic               tim_abort,
    input logic               tim_flush_valid,
    input sym_tag_t           tim_flush_tag,
    input logic     [K_W-1:0] tim_flush_k,

    // RESULT SLOTS
    output logic    [CTX_PER_PE-1:0] slot_valid,
    output result_t                  slot_result[CTX_PER_PE],
    input  logic    [CTX_PER_PE-1:0] slot_take
);

  typedef enum logic [1:0] {
    CTX_IDLE   = 2'd0,
    CTX_SEARCH = 2'd1,
    CTX_WAIT   = 2'd2,
    CTX_FINISH = 2'd3
  } ctx_state_e;

  localparam int NUM_LOWER = MAX_LAYERS - 1;
  localparam int INC_W = PED_W + 1;
  localparam logic signed [RADIUS_W-1:0] RADIUS_OPEN = RADIUS_W'(PED_MAX);
  localparam int KBEST_INDEX_W = $clog2(KBEST_MAX);
  localparam int KBEST_COUNT_W = $clog2(KBEST_MAX + 1);

  // CONTEXT STATE
  ctx_state_e ctx_state_q[CTX_PER_PE];
  logic [LEVEL_W-1:0] level_q[CTX_PER_PE];
  logic first_q[CTX_PER_PE];
  logic [NODE_W-1:0] nodes_q[CTX_PER_PE];
  level_enum_t enum_q[CTX_PER_PE][MAX_LAYERS];
  b_cplx_t psum_q[CTX_PER_PE][NUM_LOWER][NUM_LOWER];  // [level][lower level]
  logic [PED_W-1:0] ped_q[CTX_PER_PE][MAX_LAYERS];
  logic [BIAS_SUM_W-1:0] bias_sum_q[CTX_PER_PE][MAX_LAYERS];
  logic [CTX_PER_PE-1:0] slot_valid_q;
  result_t slot_q[CTX_PER_PE];
  logic [KBEST_INDEX_W-1:0] parent_q[CTX_PER_PE];  // K-best survivor being expanded

  pe_start_t jobs[CTX_PER_PE];

  // ISSUE PHASE
  // The phase is rebuilt from a local flop one cycle ahead so that the wide
  // context multiplexers start from a register. The cycle count advances by
  // one every cycle, and no context is active in the first cycle after reset.
  logic [CTX_LOCAL_W-1:0] phase;
  logic [CTX_LOCAL_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= tim_phase + 1'b1;
    end
  end

  assign phase = phase_q;

  // KILL
  logic [CTX_PER_PE-1:0] kill_ctx;
  logic [CTX_PER_PE-1:0] kill_slot;
  logic start_accept;

  function automatic logic flush_match(sym_tag_t tag, logic [K_W-1:0] k);
    return tim_abort || (tim_flush_valid && tag == tim_flush_tag && k >= tim_flush_k);
  endfunction

  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      kill_ctx[c]  = (ctx_state_q[c] != CTX_IDLE) && flush_match(jobs[c].job.tag, jobs[c].job.k);
      kill_slot[c] = slot_valid_q[c] && flush_match(slot_q[c].tag, slot_q[c].k);
    end
  end

  assign start_accept = start_valid && !flush_match(start.job.tag, start.job.k);

  asd_pe_job_store u_job_store (
      .clk(clk),
      .write_valid(start_accept),
      .write_ctx(start_ctx),
      .write_data(start),
      .entries(jobs)
  );

  // Sample of level l's children along the current path
  function automatic b_cplx_t level_source(logic [CTX_LOCAL_W-1:0] c, logic [LEVEL_W-1:0] level,
                                           b_cplx_t [MAX_LAYERS-2:0] survivor_psum, int j);
    b_cplx_t source;
    if (level == LEVEL_W'(jobs[c].job.layers - 3'd1)) begin
      source.i = B_W'(jobs[c].job.y[j].i);
      source.q = B_W'(jobs[c].job.y[j].q);
    end else if (jobs[c].search_mode == SEARCH_KBEST) begin
      source = survivor_psum[(j>2)?2 : j];
    end else begin
      source = psum_q[c][(level>2'd2)?2 : int'(level)][(j>2)?2 : j];
    end
    return source;
  endfunction

  function automatic logic at_top(logic [CTX_LOCAL_W-1:0] c, logic [LEVEL_W-1:0] level);
    return level == LEVEL_W'(jobs[c].job.layers - 3'd1);
  endfunction

  // K-BEST LISTS
  b_cplx_t [MAX_LAYERS-2:0] s1_survivor_psum;
  b_cplx_t [MAX_LAYERS-2:0] s2_survivor_psum;
  b_cplx_t [MAX_LAYERS-2:0] s3_survivor_psum;
  logic [BIAS_SUM_W-1:0] s3_survivor_bias_sum;
  logic [MAX_LAYERS-1:0][1:0][3:0] s3_survivor_labels;
  logic [PED_W-1:0] s4_survivor_ped;
  logic [MAX_LAYERS-1:0][1:0][3:0] s4_survivor_labels;
  logic s3_cand_full;
  logic [PED_W-1:0] s3_cand_last_ped;
  logic [KBEST_COUNT_W-1:0] s4_survivor_count;
  logic kbest_insert;
  survivor_t kbest_entry;
  logic kbest_swap;
  logic [CTX_LOCAL_W-1:0] s2_ctx_q;
  logic [CTX_LOCAL_W-1:0] s3_ctx_q;
  logic [CTX_LOCAL_W-1:0] s4_ctx_q;

  asd_pe_kbest u_kbest (
      .clk(clk),
      .rst_n(rst_n),
      .init_valid(start_accept),
      .init_ctx(start_ctx),
      .s1_ctx(phase),
      .s1_parent(parent_q[phase]),
      .s1_psum(s1_survivor_psum),
      .s2_ctx(s2_ctx_q),
      .s2_parent(parent_q[s2_ctx_q]),
      .s2_psum(s2_survivor_psum),
      .s3_ctx(s3_ctx_q),
      .s3_parent(parent_q[s3_ctx_q]),
      .s3_psum(s3_survivor_psum),
      .s3_bias_sum(s3_survivor_bias_sum),
      .s3_labels(s3_survivor_labels),
      .s4_ctx(s4_ctx_q),
      .s4_parent(parent_q[s4_ctx_q]),
      .s4_ped(s4_survivor_ped),
      .s4_labels(s4_survivor_labels),
      .s3_cand_full(s3_cand_full),
      .s3_cand_last_ped(s3_cand_last_ped),
      .s3_k(jobs[s3_ctx_q].kbest_k),
      .s4_survivor_count(s4_survivor_count),
      .insert_valid(kbest_insert),
      .insert_entry(kbest_entry),
      .insert_k(jobs[s4_ctx_q].kbest_k),
      .swap_valid(kbest_swap)
  );

  // S1 SLICE OR NEXT CHILD
  logic s1_valid;
  logic [CTX_LOCAL_W-1:0] s1_ctx;
  logic [LEVEL_W-1:0] s1_level;
  b_cplx_t s1_b;
  label_t s1_slice_re;
  label_t s1_slice_im;
  logic s1_up_re;
  logic s1_up_im;
  mod_e s1_mod;

  assign s1_ctx = phase;
  assign s1_valid = (ctx_state_q[s1_ctx] == CTX_SEARCH) && !kill_ctx[s1_ctx];
  assign s1_level = level_q[s1_ctx];
  assign s1_b = level_source(s1_ctx, s1_level, s1_survivor_psum, int'(s1_level));
  assign s1_mod = jobs[s1_ctx].job.level_mods[s1_level];

  asd_pe_slicer #(
      .B_W(B_W)
  ) u_slice_re (
      .value(s1_b.i),
      .r_diag(jobs[s1_ctx].job.r.diag[s1_level]),
      .mod(s1_mod),
      .label(s1_slice_re),
      .step_up(s1_up_re)
  );

  asd_pe_slicer #(
      .B_W(B_W)
  ) u_slice_im (
      .value(s1_b.q),
      .r_diag(jobs[s1_ctx].job.r.diag[s1_level]),
      .mod(s1_mod),
      .label(s1_slice_im),
      .step_up(s1_up_im)
  );

  logic s2_valid_q;
  logic [LEVEL_W-1:0] s2_level_q;
  logic s2_first_q;
  label_t s2_sym_re_q;
  label_t s2_sym_im_q;
  logic s2_up_re_q;
  logic s2_up_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_ctx_q <= s1_ctx;
      s2_level_q <= s1_level;
      s2_first_q <= first_q[s1_ctx];
      s2_sym_re_q <= first_q[s1_ctx] ? s1_slice_re : enum_q[s1_ctx][s1_level].sym_re;
      s2_sym_im_q <= first_q[s1_ctx] ? s1_slice_im : enum_q[s1_ctx][s1_level].sym_im;
      s2_up_re_q <= s1_up_re;
      s2_up_im_q <= s1_up_im;
    end
  end

  // S2 RESIDUALS AND PRODUCTS
  b_cplx_t s2_b;
  mod_e s2_mod;
  label_t s2_top;
  label_t s2_second_re;
  label_t s2_second_im;
  logic signed [PROD_W-1:0] s2_point_re;
  logic signed [PROD_W-1:0] s2_point_im;
  logic signed [PROD_W-1:0] s2_second_point_re;
  logic signed [PROD_W-1:0] s2_second_point_im;
  prod_cplx_t s2_product[NUM_LOWER];
  logic [8:0] s2_norm;

  assign s2_b = level_source(s2_ctx_q, s2_level_q, s2_survivor_psum, int'(s2_level_q));
  assign s2_mod = jobs[s2_ctx_q].job.level_mods[s2_level_q];
  assign s2_top = top_label(s2_mod);

  // Second point of each axis, used only on a level's first child
  assign s2_second_re = ((s2_up_re_q && s2_sym_re_q != s2_top) || s2_sym_re_q == '0) ? gray_up(
      s2_sym_re_q
  ) : gray_down(
      s2_sym_re_q
  );
  assign s2_second_im = ((s2_up_im_q && s2_sym_im_q != s2_top) || s2_sym_im_q == '0) ? gray_up(
      s2_sym_im_q
  ) : gray_down(
      s2_sym_im_q
  );

  asd_pe_gray_mult u_point_re (
      .r(jobs[s2_ctx_q].job.r.diag[s2_level_q]),
      .mod(s2_mod),
      .label(s2_sym_re_q),
      .product(s2_point_re)
  );

  asd_pe_gray_mult u_point_im (
      .r(jobs[s2_ctx_q].job.r.diag[s2_level_q]),
      .mod(s2_mod),
      .label(s2_sym_im_q),
      .product(s2_point_im)
  );

  asd_pe_gray_mult u_second_re (
      .r(jobs[s2_ctx_q].job.r.diag[s2_level_q]),
      .mod(s2_mod),
      .label(s2_second_re),
      .product(s2_second_point_re)
  );

  asd_pe_gray_mult u_second_im (
      .r(jobs[s2_ctx_q].job.r.diag[s2_level_q]),
      .mod(s2_mod),
      .label(s2_second_im),
      .product(s2_second_point_im)
  );

  asd_pe_psum u_psum (
      .upper(jobs[s2_ctx_q].job.r.upper),
      .level(s2_level_q),
      .mod(s2_mod),
      .sym_re(s2_sym_re_q),
      .sym_im(s2_sym_im_q),
      .product(s2_product)
  );

  assign s2_norm = 9'(point_square(s2_sym_re_q, s2_mod)) + 9'(point_square(s2_sym_im_q, s2_mod));

  logic s3_valid_q;
  logic [LEVEL_W-1:0] s3_level_q;
  logic s3_first_q;
  label_t s3_sym_re_q;
  label_t s3_sym_im_q;
  logic s3_up_re_q;
  logic s3_up_im_q;
  logic signed [B_W-1:0] s3_residual_re_q;
  logic signed [B_W-1:0] s3_residual_im_q;
  logic signed [B_W-1:0] s3_second_re_q;
  logic signed [B_W-1:0] s3_second_im_q;
  prod_cplx_t s3_product_q[NUM_LOWER];
  logic [8:0] s3_norm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !kill_ctx[s2_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_ctx_q <= s2_ctx_q;
      s3_level_q <= s2_level_q;
      s3_first_q <= s2_first_q;
      s3_sym_re_q <= s2_sym_re_q;
      s3_sym_im_q <= s2_sym_im_q;
      s3_up_re_q <= s2_up_re_q;
      s3_up_im_q <= s2_up_im_q;
      s3_residual_re_q <= s2_b.i - B_W'(s2_point_re);
      s3_residual_im_q <= s2_b.q - B_W'(s2_point_im);
      s3_second_re_q <= s2_b.i - B_W'(s2_second_point_re);
      s3_second_im_q <= s2_b.q - B_W'(s2_second_point_im);
      s3_product_q <= s2_product;
      s3_norm_q <= s2_norm;
    end
  end

  // S3 SQUARES, RADIUS AND PARTIAL SUMS
  logic [SUM_W-9:0] s3_square_scaled;
  logic s3_saturated;
  logic s3_outer_im;
  logic [B_W-1:0] s3_second_mag_re;
  logic [B_W-1:0] s3_second_mag_im;
  logic [MAX_LAYERS-1:0][1:0][3:0] s3_x_ml;
  logic [MAX_LAYERS-1:0][MET_W-1:0] s3_layer_max;
  logic [MAX_LAYERS-1:0] s3_path_differs;
  logic signed [MET_W-1:0] s3_radius;
  logic signed [RADIUS_W-1:0] s3_radius_widened;
  logic signed [RADIUS_W-1:0] s3_tree_radius_widened;
  logic s3_kbest;
  b_cplx_t s3_psum_next[NUM_LOWER];
  logic [BIAS_SUM_W-1:0] s3_bias_parent;
  logic [BIAS_SUM_W-1:0] s3_bias_sum;

  asd_pe_square u_square (
      .residual_re(s3_residual_re_q),
      .residual_im(s3_residual_im_q),
      .square_scaled(s3_square_scaled),
      .saturated(s3_saturated)
  );

  // Outer axis is the one whose second point is farther
  assign s3_second_mag_re = s3_second_re_q[B_W-1] ? -s3_second_re_q : s3_second_re_q;
  assign s3_second_mag_im = s3_second_im_q[B_W-1] ? -s3_second_im_q : s3_second_im_q;
  assign s3_outer_im = !(s3_second_mag_re > s3_second_mag_im);

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      label_t path_re;
      label_t path_im;
      if (s3_kbest) begin
        path_re = s3_survivor_labels[l][0];
        path_im = s3_survivor_labels[l][1];
      end else begin
        path_re = enum_q[s3_ctx_q][l].sym_re;
        path_im = enum_q[s3_ctx_q][l].sym_im;
      end
      s3_path_differs[l] = (l > int'(s3_level_q)) && (l < int'(jobs[s3_ctx_q].job.layers)) &&
          ((path_re != s3_x_ml[l][0]) || (path_im != s3_x_ml[l][1]));
    end
  end

  asd_pe_radius u_radius (
      .layer_max(s3_layer_max),
      .level(s3_level_q),
      .path_differs(s3_path_differs),
      .widen(jobs[s3_ctx_q].job.widen),
      .radius(s3_radius),
      .radius_widened(s3_tree_radius_widened)
  );

  // Above the leaves a K-best child must beat the K-th candidate
  assign s3_kbest = (jobs[s3_ctx_q].search_mode == SEARCH_KBEST);
  assign s3_radius_widened = (!s3_kbest || s3_level_q == '0) ? s3_tree_radius_widened :
      s3_cand_full ? RADIUS_W'(s3_cand_last_ped) - RADIUS_W'(1) : RADIUS_OPEN;

  always_comb begin
    for (int j = 0; j < NUM_LOWER; j++) begin
      b_cplx_t source;
      source = level_source(s3_ctx_q, s3_level_q, s3_survivor_psum, j);
      s3_psum_next[j].i = source.i - B_W'(s3_product_q[j].i);
      s3_psum_next[j].q = source.q - B_W'(s3_product_q[j].q);
    end
  end

  assign s3_bias_parent = at_top(
      s3_ctx_q, s3_level_q
  ) ? '0 : s3_kbest ? s3_survivor_bias_sum : bias_sum_q[s3_ctx_q][s3_level_q+2'd1];
  assign s3_bias_sum = s3_bias_parent +
      BIAS_SUM_W'(jobs[s3_ctx_q].job.bias[s3_level_q] * BIAS_SUM_W'(s3_norm_q));

  logic s4_valid_q;
  logic [LEVEL_W-1:0] s4_level_q;
  logic s4_first_q;
  label_t s4_sym_re_q;
  label_t s4_sym_im_q;
  logic s4_up_re_q;
  logic s4_up_im_q;
  logic s4_outer_im_q;
  logic [SUM_W-9:0] s4_square_scaled_q;
  logic s4_saturated_q;
  logic signed [MET_W-1:0] s4_radius_q;
  logic signed [RADIUS_W-1:0] s4_radius_widened_q;
  b_cplx_t s4_psum_next_q[NUM_LOWER];
  logic [BIAS_SUM_W-1:0] s4_bias_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q && !kill_ctx[s3_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_ctx_q <= s3_ctx_q;
      s4_level_q <= s3_level_q;
      s4_first_q <= s3_first_q;
      s4_sym_re_q <= s3_sym_re_q;
      s4_sym_im_q <= s3_sym_im_q;
      s4_up_re_q <= s3_up_re_q;
      s4_up_im_q <= s3_up_im_q;
      s4_outer_im_q <= s3_outer_im;
      s4_square_scaled_q <= s3_square_scaled;
      s4_saturated_q <= s3_saturated;
      s4_radius_q <= s3_radius;
      s4_radius_widened_q <= s3_radius_widened;
      s4_psum_next_q <= s3_psum_next;
      s4_bias_sum_q <= s3_bias_sum;
    end
  end

  // S4 PED, COMPARE AND NEXT POSITION
  logic s4_live;
  logic s4_top;
  logic s4_kbest;
  logic [PED_W-1:0] s4_increment;
  logic [PED_W-1:0] s4_ped_parent;
  logic [INC_W-1:0] s4_ped_sum;
  logic [PED_W-1:0] s4_ped;
  logic s4_inside;
  logic [NODE_W-1:0] s4_nodes_next;
  logic s4_budget_done;
  level_enum_t s4_first_enum;
  level_enum_t s4_enum[MAX_LAYERS];
  logic [MAX_LAYERS-1:0] s4_advance_ok;
  level_enum_t s4_advance_next[MAX_LAYERS];
  logic [MAX_LAYERS-1:0] s4_row_ok;
  level_enum_t s4_row_next[MAX_LAYERS];

  assign s4_live = s4_valid_q && !kill_ctx[s4_ctx_q];
  assign s4_top = at_top(s4_ctx_q, s4_level_q);

  assign s4_increment = (s4_saturated_q || (s4_square_scaled_q[SUM_W-9:PED_W] != '0)) ?
      PED_MAX : s4_square_scaled_q[PED_W-1:0];
  assign s4_kbest = (jobs[s4_ctx_q].search_mode == SEARCH_KBEST);
  assign s4_ped_parent = s4_top ? '0 : s4_kbest ? s4_survivor_ped : ped_q[s4_ctx_q][s4_level_q+2'd1];
  assign s4_ped_sum = INC_W'(s4_ped_parent) + INC_W'(s4_increment);
  assign s4_ped = s4_ped_sum[PED_W] ? PED_MAX : s4_ped_sum[PED_W-1:0];
  assign s4_inside = $signed(RADIUS_W'({1'b0, s4_ped})) <= s4_radius_widened_q;
  assign s4_nodes_next = nodes_q[s4_ctx_q] + 1'b1;
  assign s4_budget_done = (s4_nodes_next == jobs[s4_ctx_q].budget);

  // Enumerator of a level entered on this visit
  always_comb begin
    s4_first_enum.outer_im = s4_outer_im_q;
    s4_first_enum.row_first = 1'b1;
    s4_first_enum.sym_re = s4_sym_re_q;
    s4_first_enum.sym_im = s4_sym_im_q;
    if (s4_outer_im_q) begin
      s4_first_enum.outer = '{high: s4_sym_im_q, low: s4_sym_im_q, prefer_up: s4_up_im_q};
      s4_first_enum.inner = '{high: s4_sym_re_q, low: s4_sym_re_q, prefer_up: s4_up_re_q};
      s4_first_enum.inner_start = s4_sym_re_q;
      s4_first_enum.inner_start_up = s4_up_re_q;
    end else begin
      s4_first_enum.outer = '{high: s4_sym_re_q, low: s4_sym_re_q, prefer_up: s4_up_re_q};
      s4_first_enum.inner = '{high: s4_sym_im_q, low: s4_sym_im_q, prefer_up: s4_up_im_q};
      s4_first_enum.inner_start = s4_sym_im_q;
      s4_first_enum.inner_start_up = s4_up_im_q;
    end
  end

  for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_enum
    assign s4_enum[l] = (s4_first_q && s4_level_q == LEVEL_W'(l)) ?
        s4_first_enum : enum_q[s4_ctx_q][l];

    asd_pe_enum u_enum (
        .mod(jobs[s4_ctx_q].job.level_mods[l]),
        .current(s4_enum[l]),
        .advance_ok(s4_advance_ok[l]),
        .advance_next(s4_advance_next[l]),
        .row_ok(s4_row_ok[l]),
        .row_next(s4_row_next[l])
    );
  end

  // Next position
  typedef enum logic [2:0] {
    MOVE_DESCEND = 3'd0,
    MOVE_STAY    = 3'd1,
    MOVE_ASCEND  = 3'd2,
    MOVE_PARENT  = 3'd3,
    MOVE_LEVEL   = 3'd4,
    MOVE_STOP    = 3'd5
  } move_e;

  move_e s4_move;
  logic s4_reserve_ok;
  level_enum_t s4_stay_enum;
  logic [LEVEL_W-1:0] s4_ascend_level;

  // A further child of this survivor must leave one node for the first child
  // of every later survivor here and K nodes for every lower level.
  always_comb begin
    int remaining;
    int reserve;
    remaining = int'(jobs[s4_ctx_q].budget) - int'(s4_nodes_next) - 1;
    reserve = int'(s4_survivor_count) - int'(parent_q[s4_ctx_q]) - 1 +
        int'(jobs[s4_ctx_q].kbest_k) * int'(s4_level_q);
    s4_reserve_ok = (remaining >= reserve);
  end

  always_comb begin
    logic stay_ok;
    logic found;
    stay_ok = 1'b0;
    s4_stay_enum = s4_enum[s4_level_q];
    if (s4_inside) begin
      stay_ok = s4_advance_ok[s4_level_q];
      s4_stay_enum = s4_advance_next[s4_level_q];
    end else if (!s4_enum[s4_level_q].row_first) begin
      stay_ok = s4_row_ok[s4_level_q];
      s4_stay_enum = s4_row_next[s4_level_q];
    end

    found = 1'b0;
    s4_ascend_level = s4_level_q;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (l > int'(s4_level_q) && l < int'(jobs[s4_ctx_q].job.layers) && s4_advance_ok[l]) begin
        found = 1'b1;
        s4_ascend_level = LEVEL_W'(l);
      end
    end

    if (s4_budget_done) begin
      s4_move = MOVE_STOP;
    end else if (s4_kbest) begin
      if (stay_ok && s4_reserve_ok) begin
        s4_move = MOVE_STAY;
      end else if (KBEST_COUNT_W'(parent_q[s4_ctx_q]) + 1'b1 < s4_survivor_count) begin
        s4_move = MOVE_PARENT;
      end else if (s4_level_q != '0) begin
        s4_move = MOVE_LEVEL;
      end else begin
        s4_move = MOVE_STOP;
      end
    end else if (s4_inside && s4_level_q != '0) begin
      s4_move = MOVE_DESCEND;
    end else if (stay_ok) begin
      s4_move = MOVE_STAY;
    end else if (found) begin
      s4_move = MOVE_ASCEND;
    end else begin
      s4_move = MOVE_STOP;
    end
  end

  // LEAF TO THE SIDE PIPELINE
  logic  s4_leaf_valid;
  leaf_t s4_leaf;

  assign s4_leaf_valid = s4_live && s4_inside && (s4_level_q == '0);

  always_comb begin
    int unsigned bits;
    s4_leaf.ctx = s4_ctx_q;
    s4_leaf.ped = s4_ped;
    s4_leaf.bias_sum = s4_bias_sum_q;
    s4_leaf.radius = s4_radius_q;
    s4_leaf.clip = jobs[s4_ctx_q].job.clip;
    s4_leaf.labels = '0;
    s4_leaf.label_bits = '0;
    s4_leaf.used = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      bits = 0;
      if (l < int'(jobs[s4_ctx_q].job.layers)) begin
        bits = bits_per_axis(jobs[s4_ctx_q].job.level_mods[l]);
        if (l == 0) begin
          s4_leaf.labels[l][0] = s4_sym_re_q;
          s4_leaf.labels[l][1] = s4_sym_im_q;
        end else if (s4_kbest) begin
          s4_leaf.labels[l] = s4_survivor_labels[l];
        end else begin
          s4_leaf.labels[l][0] = enum_q[s4_ctx_q][l].sym_re;
          s4_leaf.labels[l][1] = enum_q[s4_ctx_q][l].sym_im;
        end
        for (int a = 0; a < 2; a++) begin
          for (int j = 0; j < 4; j++) begin
            if (j < int'(bits)) begin
              s4_leaf.used[8*l+4*a+j] = 1'b1;
              s4_leaf.label_bits[8*l+4*a+j] = s4_leaf.labels[l][a][int'(bits)-1-j];
            end
          end
        end
      end
    end
  end

  // K-BEST CANDIDATE
  assign kbest_insert = s4_live && s4_kbest && s4_inside && (s4_level_q != '0);
  assign kbest_swap   = s4_live && s4_kbest && (s4_move == MOVE_LEVEL);

  always_comb begin
    kbest_entry.ped = s4_ped;
    kbest_entry.bias_sum = s4_bias_sum_q;
    kbest_entry.labels = s4_top ? '0 : s4_survivor_labels;
    kbest_entry.labels[s4_level_q][0] = s4_sym_re_q;
    kbest_entry.labels[s4_level_q][1] = s4_sym_im_q;
    for (int j = 0; j < NUM_LOWER; j++) begin
      kbest_entry.psum[j] = s4_psum_next_q[j];
    end
  end

  // RESULT FORMATION
  logic [CTX_LOCAL_W-1:0] result_ctx;
  logic [MAX_LAYERS-1:0][1:0][3:0] result_x_ml;
  logic [MAX_BITS-1:0][DIFF_W-1:0] result_diff;
  logic result_erasure;
  logic result_write;
  logic result_finish;
  result_t result;

  assign result_ctx = phase;
  assign result_finish = (ctx_state_q[result_ctx] == CTX_FINISH);
  assign result_write = result_finish && !kill_ctx[result_ctx];

  asd_pe_leaf u_leaf (
      .clk(clk),
      .rst_n(rst_n),
      .init_valid(start_accept),
      .init_ctx(start_ctx),
      .kill_ctx(kill_ctx),
      .leaf_valid(s4_leaf_valid),
      .leaf(s4_leaf),
      .radius_ctx(s3_ctx_q),
      .radius_x_ml(s3_x_ml),
      .radius_layer_max(s3_layer_max),
      .result_ctx(result_ctx),
      .result_x_ml(result_x_ml),
      .result_diff(result_diff),
      .result_erasure(result_erasure)
  );

  always_comb begin
    int unsigned bits;
    bits = 0;
    result = '0;
    result.seq = jobs[result_ctx].job.seq;
    result.tag = jobs[result_ctx].job.tag;
    result.k = jobs[result_ctx].job.k;
    result.erasure = result_erasure;
    result.layers = jobs[result_ctx].job.layers;
    result.level_mods = jobs[result_ctx].job.level_mods;
    result.nodes = nodes_q[result_ctx];
    result.inv_noise = jobs[result_ctx].job.inv_noise;
    result.perm = jobs[result_ctx].job.perm;
    if (!result_erasure) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (l < int'(jobs[result_ctx].job.layers)) begin
          bits = bits_per_axis(jobs[result_ctx].job.level_mods[l]);
          result.x_ml[l][0] = to_index(result_x_ml[l][0]);
          result.x_ml[l][1] = to_index(result_x_ml[l][1]);
          for (int a = 0; a < 2; a++) begin
            for (int j = 0; j < 4; j++) begin
              if (j < int'(bits)) begin
                result.diff[8*l+4*a+j] = result_diff[8*l+4*a+j];
              end
            end
          end
        end
      end
    end
  end

  // CONTEXT STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        ctx_state_q[c] <= CTX_IDLE;
        level_q[c] <= '0;
        first_q[c] <= 1'b0;
        nodes_q[c] <= '0;
        parent_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (kill_ctx[c]) begin
          ctx_state_q[c] <= CTX_IDLE;
        end else if (start_accept && start_ctx == CTX_LOCAL_W'(c)) begin
          ctx_state_q[c] <= CTX_SEARCH;
          level_q[c] <= LEVEL_W'(start.job.layers - 3'd1);
          first_q[c] <= 1'b1;
          nodes_q[c] <= '0;
          parent_q[c] <= '0;
        end else if (s4_live && s4_ctx_q == CTX_LOCAL_W'(c)) begin
          nodes_q[c] <= s4_nodes_next;
          case (s4_move)
            MOVE_DESCEND: begin
              level_q[c] <= s4_level_q - 2'd1;
              first_q[c] <= 1'b1;
            end
            MOVE_STAY: begin
              first_q[c] <= 1'b0;
            end
            MOVE_ASCEND: begin
              level_q[c] <= s4_ascend_level;
              first_q[c] <= 1'b0;
            end
            MOVE_PARENT: begin
              parent_q[c] <= parent_q[c] + 1'b1;
              first_q[c]  <= 1'b1;
            end
            MOVE_LEVEL: begin
              level_q[c]  <= s4_level_q - 2'd1;
              parent_q[c] <= '0;
              first_q[c]  <= 1'b1;
            end
            default: begin
              ctx_state_q[c] <= CTX_WAIT;
            end
          endcase
        end else if (phase == CTX_LOCAL_W'(c) && ctx_state_q[c] == CTX_WAIT) begin
          ctx_state_q[c] <= CTX_FINISH;
        end else if (phase == CTX_LOCAL_W'(c) && ctx_state_q[c] == CTX_FINISH) begin
          ctx_state_q[c] <= CTX_IDLE;
        end
      end
    end
  end

  // Path data, written only by a live S4 visit
  always_ff @(posedge clk) begin
    if (s4_live) begin
      case (s4_move)
        MOVE_DESCEND: begin
          enum_q[s4_ctx_q][s4_level_q] <= s4_enum[s4_level_q];
          ped_q[s4_ctx_q][s4_level_q] <= s4_ped;
          bias_sum_q[s4_ctx_q][s4_level_q] <= s4_bias_sum_q;
          psum_q[s4_ctx_q][s4_level_q-2'd1] <= s4_psum_next_q;
        end
        MOVE_STAY: begin
          enum_q[s4_ctx_q][s4_level_q] <= s4_stay_enum;
        end
        MOVE_ASCEND: begin
          enum_q[s4_ctx_q][s4_ascend_level] <= s4_advance_next[s4_ascend_level];
        end
        default: begin
        end
      endcase
    end
  end

  // RESULT SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (kill_slot[c] || slot_take[c]) begin
          slot_valid_q[c] <= 1'b0;
        end else if (result_write && result_ctx == CTX_LOCAL_W'(c)) begin
          slot_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    // The slot data does not wait for the flush decision, which only gates
    // the valid bit.
    if (result_finish) begin
      slot_q[result_ctx] <= result;
    end
  end

  // STATUS
  logic [CTX_PER_PE-1:0] ctx_busy;

  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      ctx_busy[c] = (ctx_state_q[c] != CTX_IDLE);
      ctx_free[c] = !ctx_busy[c] && !slot_valid_q[c];
    end
  end

  // A slot being dropped is hidden from the collector on the same cycle
  assign slot_valid  = slot_valid_q & ~kill_slot;
  assign slot_result = slot_q;

endmodule
