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

    // RESULT
    output logic    result_valid,  // the PE's result register holds a result
    input  logic    result_ready,  // the array takes it on this cycle when both are high
    output result_t result
);

  localparam int NUM_LOWER = MAX_LAYERS - 1;
  localparam int INC_W = PED_W + 1;
  localparam logic signed [BOUND_W-1:0] BOUND_OPEN = BOUND_W'(PED_MAX);
  localparam logic signed [BOUND_W-1:0] BOUND_PED_MAX = BOUND_W'(PED_MAX);
  localparam int BIT_W = $clog2(MAX_BITS);
  localparam int KBEST_INDEX_W = $clog2(KBEST_MAX);
  localparam int KBEST_COUNT_W = $clog2(KBEST_MAX + 1);
  localparam int NODE_ADDR_W = CTX_LOCAL_W + 1 + KBEST_INDEX_W;  // context, list, slot

  // CONTEXT STATE
  logic [CTX_PER_PE-1:0] ctx_busy;
  logic [CTX_PER_PE-1:0] ctx_done;
  logic s1_searching;
  logic s1_first;
  logic s1_path;
  logic s1_flip;
  logic [2:0] s1_path_axis_bit;
  label_t s1_child_re;
  label_t s1_child_im;
  logic [NODE_W-1:0] s4_nodes;
  logic [KBEST_INDEX_W-1:0] s4_parent;
  level_enum_t s4_enums[MAX_LAYERS];
  logic [NODE_W-1:0] result_nodes;

  // ISSUE PHASE
  // The phase is rebuilt from a local flop one cycle ahead so that the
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

  // JOB STORE
  logic start_accept;
  loop_job_t s1_job;
  job_head_t heads[CTX_PER_PE];

  logic [CTX_LOCAL_W-1:0] s4_ctx_q;
  logic [LEVEL_W-1:0] s4_level_q;
  logic signed [RS_W-1:0] s4_r00;
  logic signed [C0_W-1:0] s4_c0;

  asd_pe_job_store u_job_store (
      .clk(clk),
      .write_valid(start_accept),
      .write_ctx(start_ctx),
      .write_data(start),
      .read_ctx(phase),
      .s1_job(s1_job),
      .heads(heads),
      .leaf_ctx(s4_ctx_q),
      .leaf_r00(s4_r00),
      .leaf_c0(s4_c0)
  );

  // KILL
  logic [CTX_PER_PE-1:0] kill_ctx;
  logic result_drop;

  function automatic logic flush_match(sym_tag_t tag, logic [K_W-1:0] k);
    return tim_abort || (tim_flush_valid && tag == tim_flush_tag && k >= tim_flush_k);
  endfunction

  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      kill_ctx[c] = ctx_busy[c] && flush_match(heads[c].tag, heads[c].k);
    end
  end

  assign result_drop  = result_valid && flush_match(result.tag, result.k);

  assign start_accept = start_valid && !flush_match(start.job.tag, start.job.k);

  // NODE STORE
  logic node_write;
  logic [NODE_ADDR_W-1:0] node_write_addr;
  node_t node_write_data;
  logic node_read;
  logic [NODE_ADDR_W-1:0] node_read_addr;
  node_t node_read_data;

  asd_pe_nodes u_nodes (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(node_write),
      .write_addr(node_write_addr),
      .write_node(node_write_data),
      .read_valid(node_read),
      .read_addr(node_read_addr),
      .read_node(node_read_data)
  );

  // K-BEST LISTS
  logic [CTX_LOCAL_W-1:0] s3_ctx_q;
  visit_job_t s3_job_q;
  visit_job_t s4_job_q;
  logic s3_cand_full;
  logic [PED_W-1:0] s3_cand_last_ped;
  logic [KBEST_COUNT_W-1:0] s4_survivor_count;
  logic s4_select;
  logic [KBEST_INDEX_W-1:0] s4_parent_slot;
  logic [KBEST_INDEX_W-1:0] s4_next_parent_slot;
  logic kbest_insert;
  logic [PED_W-1:0] s4_ped;
  logic [KBEST_INDEX_W-1:0] kbest_insert_slot;
  logic [KBEST_INDEX_W-1:0] kbest_head_slot;
  logic kbest_swap;
  logic [LEVEL_W-1:0] kbest_base_level;
  logic kbest_base_list;
  logic [KBEST_INDEX_W-1:0] kbest_base_slot;
  logic kbest_path_list;
  logic [KBEST_INDEX_W-1:0] kbest_path_slot;

  asd_pe_kbest u_kbest (
      .clk(clk),
      .rst_n(rst_n),
      .init_valid(start_accept),
      .init_ctx(start_ctx),
      .s3_ctx(s3_ctx_q),
      .s3_k(s3_job_q.kbest_k),
      .s3_cand_full(s3_cand_full),
      .s3_cand_last_ped(s3_cand_last_ped),
      .s4_ctx(s4_ctx_q),
      .s4_parent(s4_parent),
      .s4_k(s4_job_q.kbest_k),
      .s4_survivor_count(s4_survivor_count),
      .s4_select(s4_select),
      .s4_parent_slot(s4_parent_slot),
      .s4_next_parent_slot(s4_next_parent_slot),
      .insert_valid(kbest_insert),
      .insert_ped(s4_ped),
      .insert_slot(kbest_insert_slot),
      .head_slot(kbest_head_slot),
      .swap_valid(kbest_swap),
      .swap_level(s4_level_q),
      .base_level(kbest_base_level),
      .base_list(kbest_base_list),
      .base_slot(kbest_base_slot),
      .top_level(LEVEL_W'(s4_job_q.layers - 3'd1)),
      .path_list(kbest_path_list),
      .path_slot(kbest_path_slot)
  );

  // S1 SLICE OR NEXT CHILD
  logic s1_valid;
  logic [CTX_LOCAL_W-1:0] s1_ctx;
  logic [LEVEL_W-1:0] s1_level;
  logic s1_top;
  node_t s1_parent;
  b_cplx_t s1_b;
  label_t s1_slice_re;
  label_t s1_slice_im;
  logic s1_up_re;
  logic s1_up_im;
  mod_e s1_mod;
  logic signed [RS_W-1:0] s1_diag;

  assign s1_ctx   = phase;
  assign s1_valid = s1_searching && !kill_ctx[s1_ctx];
  assign s1_top   = (s1_level == LEVEL_W'(s1_job.visit.layers - 3'd1));
  assign s1_mod   = s1_job.visit.level_mods[s1_level];
  assign s1_diag  = s1_job.r.diag[s1_level];

  // The root has PED zero, no path and the sample as partial sums. Below it
  // the parent is the node read at the context's previous S4.
  always_comb begin
    if (s1_top) begin
      s1_parent = '0;
      for (int j = 0; j < NUM_LOWER; j++) begin
        s1_parent.psum[j].i = B_W'(s1_job.y[j].i);
        s1_parent.psum[j].q = B_W'(s1_job.y[j].q);
      end
      s1_b.i = B_W'(s1_job.y[s1_level].i);
      s1_b.q = B_W'(s1_job.y[s1_level].q);
    end else begin
      s1_parent = node_read_data;
      s1_b = node_read_data.psum[(s1_level>2'd2)?2 : int'(s1_level)];
    end
  end

  asd_pe_slicer #(
      .B_W(B_W)
  ) u_slice_re (
      .value(s1_b.i),
      .r_diag(s1_diag),
      .mod(s1_mod),
      .label(s1_slice_re),
      .step_up(s1_up_re)
  );

  asd_pe_slicer #(
      .B_W(B_W)
  ) u_slice_im (
      .value(s1_b.q),
      .r_diag(s1_diag),
      .mod(s1_mod),
      .label(s1_slice_im),
      .step_up(s1_up_im)
  );

  // Symbol of the visit. A completion path starts with the flip child of its
  // bit, the other axis at the sliced point.
  logic   s1_flip_im;
  label_t s1_sym_re;
  label_t s1_sym_im;

  assign s1_flip_im = s1_path_axis_bit[2];

  always_comb begin
    if (s1_flip) begin
      s1_sym_re = s1_flip_im ? s1_slice_re :
          flip_label(s1_slice_re, s1_up_re, s1_mod, s1_path_axis_bit[1:0]);
      s1_sym_im = !s1_flip_im ? s1_slice_im :
          flip_label(s1_slice_im, s1_up_im, s1_mod, s1_path_axis_bit[1:0]);
    end else if (s1_first) begin
      s1_sym_re = s1_slice_re;
      s1_sym_im = s1_slice_im;
    end else begin
      s1_sym_re = s1_child_re;
      s1_sym_im = s1_child_im;
    end
  end

  // Bias parts of the two bounds, B_p + W(i + 1) and B_p + W(i)
  logic [BIAS_SUM_W+1:0] s1_sibling_base;
  logic [BIAS_SUM_W+1:0] s1_own_base;

  assign s1_sibling_base = (BIAS_SUM_W + 2)'(s1_parent.bias_sum) +
      (BIAS_SUM_W + 2)'(s1_job.bias_below[3'(s1_level)+3'd1]);
  assign s1_own_base = (BIAS_SUM_W + 2)'(s1_parent.bias_sum) +
      (BIAS_SUM_W + 2)'(s1_job.bias_below[3'(s1_level)]);

  logic s2_valid_q;
  logic [CTX_LOCAL_W-1:0] s2_ctx_q;
  logic [LEVEL_W-1:0] s2_level_q;
  logic s2_first_q;
  logic s2_path_q;
  label_t s2_sym_re_q;
  label_t s2_sym_im_q;
  logic s2_up_re_q;
  logic s2_up_im_q;
  b_cplx_t s2_b_q;
  mod_e s2_mod_q;
  logic signed [RS_W-1:0] s2_diag_q;
  rs_cplx_t s2_coefficient_q[NUM_LOWER];
  node_t s2_parent_q;
  logic [BIAS_W-1:0] s2_bias_q;
  logic [BIAS_SUM_W+1:0] s2_sibling_base_q;
  logic [BIAS_SUM_W+1:0] s2_own_base_q;
  visit_job_t s2_job_q;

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
      s2_first_q <= s1_first;
      s2_path_q <= s1_path;
      s2_sym_re_q <= s1_sym_re;
      s2_sym_im_q <= s1_sym_im;
      s2_up_re_q <= s1_up_re;
      s2_up_im_q <= s1_up_im;
    end
  end

  // Wide stage data is captured on every cycle and read only behind the valid bits
  always_ff @(posedge clk) begin
    s2_b_q <= s1_b;
    s2_mod_q <= s1_mod;
    s2_diag_q <= s1_diag;
    for (int j = 0; j < NUM_LOWER; j++) begin
      s2_coefficient_q[j] <= lower_coefficient(s1_job.r.upper, s1_level, j);
    end
    s2_parent_q <= s1_parent;
    s2_bias_q <= s1_job.bias[s1_level];
    s2_sibling_base_q <= s1_sibling_base;
    s2_own_base_q <= s1_own_base;
    s2_job_q <= s1_job.visit;
  end

  // S2 RESIDUALS AND PRODUCTS
  logic signed [B_W-1:0] s2_residual_re;
  logic signed [B_W-1:0] s2_residual_im;
  logic signed [B_W-1:0] s2_second_re;
  logic signed [B_W-1:0] s2_second_im;
  logic [8:0] s2_norm;
  prod_cplx_t s2_product[NUM_LOWER];

  asd_pe_points u_points (
      .b(s2_b_q),
      .r_diag(s2_diag_q),
      .mod(s2_mod_q),
      .sym_re(s2_sym_re_q),
      .sym_im(s2_sym_im_q),
      .up_re(s2_up_re_q),
      .up_im(s2_up_im_q),
      .residual_re(s2_residual_re),
      .residual_im(s2_residual_im),
      .second_re(s2_second_re),
      .second_im(s2_second_im),
      .norm(s2_norm)
  );

  // Bias of the child, beta_i * N(s), into the child's sum and its own bound
  logic [BIAS_SUM_W-1:0] s2_bias_step;
  logic [BIAS_SUM_W-1:0] s2_bias_sum;
  logic [BIAS_SUM_W+1:0] s2_own_base;

  assign s2_bias_step = BIAS_SUM_W'(s2_bias_q * BIAS_SUM_W'(s2_norm));
  assign s2_bias_sum  = s2_parent_q.bias_sum + s2_bias_step;
  assign s2_own_base  = s2_own_base_q + (BIAS_SUM_W + 2)'(s2_bias_step);

  asd_pe_psum u_psum (
      .coefficient(s2_coefficient_q),
      .mod(s2_mod_q),
      .sym_re(s2_sym_re_q),
      .sym_im(s2_sym_im_q),
      .product(s2_product)
  );


  logic s3_valid_q;
  logic [LEVEL_W-1:0] s3_level_q;
  logic s3_first_q;
  logic s3_path_q;
  label_t s3_sym_re_q;
  label_t s3_sym_im_q;
  logic s3_up_re_q;
  logic s3_up_im_q;
  logic signed [B_W-1:0] s3_residual_re_q;
  logic signed [B_W-1:0] s3_residual_im_q;
  logic signed [B_W-1:0] s3_second_re_q;
  logic signed [B_W-1:0] s3_second_im_q;
  prod_cplx_t s3_product_q[NUM_LOWER];
  logic [PED_W-1:0] s3_parent_ped_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] s3_parent_labels_q;
  b_cplx_t [MAX_LAYERS-2:0] s3_parent_psum_q;
  logic [BIAS_SUM_W-1:0] s3_bias_sum_q;
  logic [BIAS_SUM_W+1:0] s3_sibling_base_q;
  logic [BIAS_SUM_W+1:0] s3_own_base_q;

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
      s3_path_q <= s2_path_q;
      s3_sym_re_q <= s2_sym_re_q;
      s3_sym_im_q <= s2_sym_im_q;
      s3_up_re_q <= s2_up_re_q;
      s3_up_im_q <= s2_up_im_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_residual_re_q <= s2_residual_re;
    s3_residual_im_q <= s2_residual_im;
    s3_second_re_q <= s2_second_re;
    s3_second_im_q <= s2_second_im;
    s3_product_q <= s2_product;
    s3_parent_ped_q <= s2_parent_q.ped;
    s3_parent_labels_q <= s2_parent_q.labels;
    s3_parent_psum_q <= s2_parent_q.psum;
    s3_bias_sum_q <= s2_bias_sum;
    s3_sibling_base_q <= s2_sibling_base_q;
    s3_own_base_q <= s2_own_base;
    s3_job_q <= s2_job_q;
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
  logic [MAX_BITS-1:0] s3_open;
  logic signed [MET_W-1:0] s3_radius;
  logic s3_kbest_bound;
  logic signed [BOUND_W-1:0] s3_bound;
  logic signed [BOUND_W-1:0] s3_sibling_offset;
  logic signed [BOUND_W-1:0] s3_own_offset;
  logic signed [BOUND_W-1:0] s3_sibling_full;
  logic signed [BOUND_W-1:0] s3_own_full;
  b_cplx_t s3_psum_next[NUM_LOWER];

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
      s3_path_differs[l] = (l > int'(s3_level_q)) && (l < int'(s3_job_q.layers)) &&
          (s3_parent_labels_q[l] != s3_x_ml[l]);
    end
  end

  asd_pe_radius u_radius (
      .layer_max(s3_layer_max),
      .level(s3_level_q),
      .path_differs(s3_path_differs),
      .radius(s3_radius)
  );

  // PRUNING BOUNDS
  // A test P - K <= radius, with K the bias terms of sigma or omega, is
  // split so that no adder follows the radius tree. S3 passes the radius,
  // K - p and K - PED_MAX, and S4 tests radius + (K - p) - inc >= 0, or
  // radius + (K - PED_MAX) >= 0 where the PED saturates. Above level 1 a
  // K-best candidate must beat the K-th one instead, with K = 0.
  assign s3_kbest_bound = (s3_job_q.search_mode == SEARCH_KBEST) && !s3_path_q &&
      (s3_level_q > LEVEL_W'(1));

  always_comb begin
    if (s3_kbest_bound) begin
      s3_bound = s3_cand_full ? BOUND_W'(s3_cand_last_ped) - BOUND_W'(1) : BOUND_OPEN;
      s3_sibling_offset = -BOUND_W'(s3_parent_ped_q);
      s3_own_offset = -BOUND_W'(s3_parent_ped_q);
      s3_sibling_full = -BOUND_PED_MAX;
      s3_own_full = -BOUND_PED_MAX;
    end else begin
      s3_bound = BOUND_W'(s3_radius);
      s3_sibling_offset = BOUND_W'(s3_sibling_base_q) - BOUND_W'(s3_parent_ped_q);
      s3_own_offset = BOUND_W'(s3_own_base_q) - BOUND_W'(s3_parent_ped_q);
      s3_sibling_full = BOUND_W'(s3_sibling_base_q) - BOUND_PED_MAX;
      s3_own_full = BOUND_W'(s3_own_base_q) - BOUND_PED_MAX;
    end
  end

  // The root visit of a single layer hands the sample itself to the leaf set
  always_comb begin
    for (int j = 0; j < NUM_LOWER; j++) begin
      if (s3_level_q == '0) begin
        s3_psum_next[j] = s3_parent_psum_q[j];
      end else begin
        s3_psum_next[j].i = s3_parent_psum_q[j].i - B_W'(s3_product_q[j].i);
        s3_psum_next[j].q = s3_parent_psum_q[j].q - B_W'(s3_product_q[j].q);
      end
    end
  end

  logic s4_valid_q;
  logic s4_first_q;
  logic s4_path_q;
  label_t s4_sym_re_q;
  label_t s4_sym_im_q;
  logic s4_up_re_q;
  logic s4_up_im_q;
  logic s4_outer_im_q;
  logic [SUM_W-9:0] s4_square_scaled_q;
  logic s4_saturated_q;
  logic signed [MET_W-1:0] s4_radius_q;
  logic signed [BOUND_W-1:0] s4_bound_q;
  logic signed [BOUND_W-1:0] s4_sibling_offset_q;
  logic signed [BOUND_W-1:0] s4_own_offset_q;
  logic signed [BOUND_W-1:0] s4_sibling_full_q;
  logic signed [BOUND_W-1:0] s4_own_full_q;
  logic [MAX_BITS-1:0] s4_open_q;
  b_cplx_t s4_psum_next_q[NUM_LOWER];
  logic [BIAS_SUM_W-1:0] s4_bias_sum_q;
  logic [PED_W-1:0] s4_parent_ped_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] s4_parent_labels_q;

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
      s4_path_q <= s3_path_q;
      s4_sym_re_q <= s3_sym_re_q;
      s4_sym_im_q <= s3_sym_im_q;
      s4_up_re_q <= s3_up_re_q;
      s4_up_im_q <= s3_up_im_q;
    end
  end

  always_ff @(posedge clk) begin
    s4_outer_im_q <= s3_outer_im;
    s4_square_scaled_q <= s3_square_scaled;
    s4_saturated_q <= s3_saturated;
    s4_radius_q <= s3_radius;
    s4_bound_q <= s3_bound;
    s4_sibling_offset_q <= s3_sibling_offset;
    s4_own_offset_q <= s3_own_offset;
    s4_sibling_full_q <= s3_sibling_full;
    s4_own_full_q <= s3_own_full;
    s4_open_q <= s3_open;
    s4_psum_next_q <= s3_psum_next;
    s4_bias_sum_q <= s3_bias_sum_q;
    s4_parent_ped_q <= s3_parent_ped_q;
    s4_parent_labels_q <= s3_parent_labels_q;
    s4_job_q <= s3_job_q;
  end

  // S4 PED, COMPARE AND NEXT POSITION
  logic s4_live;
  logic s4_kbest;
  logic [PED_W-1:0] s4_increment;
  logic [INC_W-1:0] s4_ped_sum;
  logic s4_sibling_inside;
  logic s4_own_inside;
  logic [NODE_W-1:0] s4_nodes_next;
  logic s4_budget_done;
  logic s4_reserve_ok;
  logic s4_more_parents;
  move_e s4_move;
  level_enum_t s4_enum[MAX_LAYERS];
  level_enum_t s4_stay_enum;
  logic [LEVEL_W-1:0] s4_ascend_level;
  level_enum_t s4_ascend_enum;

  assign s4_live = s4_valid_q && !kill_ctx[s4_ctx_q];
  assign s4_kbest = (s4_job_q.search_mode == SEARCH_KBEST);

  assign s4_increment = (s4_saturated_q || (s4_square_scaled_q[SUM_W-9:PED_W] != '0)) ?
      PED_MAX : s4_square_scaled_q[PED_W-1:0];
  assign s4_ped_sum = INC_W'(s4_parent_ped_q) + INC_W'(s4_increment);
  assign s4_ped = s4_ped_sum[PED_W] ? PED_MAX : s4_ped_sum[PED_W-1:0];

  // Each bound test is one carry chain behind a carry-save step, in
  // parallel with the PED add. The two's complement of the increment takes
  // its +1 as the free low bit of the carries.
  function automatic logic bound_holds(logic signed [BOUND_W-1:0] bound,
                                       logic signed [BOUND_W-1:0] offset,
                                       logic [PED_W-1:0] increment);
    logic [BOUND_W-1:0] negated;
    logic [BOUND_W-1:0] sum;
    logic [BOUND_W-1:0] carry;
    logic [BOUND_W-1:0] total;
    negated = ~BOUND_W'(increment);
    sum = bound ^ offset ^ negated;
    carry = {
      (bound[BOUND_W-2:0] & offset[BOUND_W-2:0]) |
             (bound[BOUND_W-2:0] & negated[BOUND_W-2:0]) |
             (offset[BOUND_W-2:0] & negated[BOUND_W-2:0]),
      1'b1
    };
    total = sum + carry;
    return !total[BOUND_W-1];
  endfunction

  logic s4_sibling_fits;
  logic s4_own_fits;
  logic s4_sibling_full_fits;
  logic s4_own_full_fits;
  logic signed [BOUND_W-1:0] s4_sibling_full_margin;
  logic signed [BOUND_W-1:0] s4_own_full_margin;

  assign s4_sibling_fits = bound_holds(s4_bound_q, s4_sibling_offset_q, s4_increment);
  assign s4_own_fits = bound_holds(s4_bound_q, s4_own_offset_q, s4_increment);
  assign s4_sibling_full_margin = s4_bound_q + s4_sibling_full_q;
  assign s4_own_full_margin = s4_bound_q + s4_own_full_q;
  assign s4_sibling_full_fits = !s4_sibling_full_margin[BOUND_W-1];
  assign s4_own_full_fits = !s4_own_full_margin[BOUND_W-1];
  assign s4_sibling_inside = s4_ped_sum[PED_W] ? s4_sibling_full_fits : s4_sibling_fits;
  assign s4_own_inside = s4_ped_sum[PED_W] ? s4_own_full_fits : s4_own_fits;
  assign s4_nodes_next = s4_nodes + 1'b1;
  assign s4_budget_done = (s4_nodes_next == s4_job_q.budget);

  // A further child of this survivor must leave one node for the first child
  // of every later survivor here and K nodes for every level from here down
  // to level 1.
  always_comb begin
    int remaining;
    int reserve;
    remaining = int'(s4_job_q.budget) - int'(s4_nodes_next) - 1;
    reserve = int'(s4_survivor_count) - int'(s4_parent) - 1 +
        int'(s4_job_q.kbest_k) * (int'(s4_level_q) - 1);
    s4_reserve_ok = (remaining >= reserve);
  end

  assign s4_more_parents = (KBEST_COUNT_W'(s4_parent) + 1'b1 < s4_survivor_count);

  logic s4_completed;
  logic [BIT_W-1:0] s4_path_bit;
  logic [MAX_BITS-1:0] s4_used;
  logic [MAX_BITS-1:0] s4_open_used;
  path_e s4_path;
  logic [BIT_W-1:0] s4_path_bit_next;
  logic [LEVEL_W-1:0] s4_walk_level;

  assign s4_used = used_bits(s4_job_q.layers, s4_job_q.level_mods);
  assign s4_open_used = s4_open_q & s4_used;

  asd_pe_step u_step (
      .level(s4_level_q),
      .first(s4_first_q),
      .layers(s4_job_q.layers),
      .level_mods(s4_job_q.level_mods),
      .enums(s4_enums),
      .sym_re(s4_sym_re_q),
      .sym_im(s4_sym_im_q),
      .up_re(s4_up_re_q),
      .up_im(s4_up_im_q),
      .outer_im(s4_outer_im_q),
      .sibling_inside(s4_sibling_inside),
      .own_inside(s4_own_inside),
      .budget_done(s4_budget_done),
      .kbest(s4_kbest),
      .reserve_ok(s4_reserve_ok),
      .more_parents(s4_more_parents),
      .path_visit(s4_path_q),
      .completed(s4_completed),
      .open_bits(s4_open_used),
      .path_bit(s4_path_bit),
      .path(s4_path),
      .path_bit_next(s4_path_bit_next),
      .move(s4_move),
      .level_enum(s4_enum),
      .stay_enum(s4_stay_enum),
      .ascend_level(s4_ascend_level),
      .ascend_enum(s4_ascend_enum)
  );

  // NODE OF THIS CHILD
  logic [MAX_LAYERS-1:0][1:0][3:0] s4_labels;

  always_comb begin
    s4_labels = s4_parent_labels_q;
    s4_labels[s4_level_q][0] = s4_sym_re_q;
    s4_labels[s4_level_q][1] = s4_sym_im_q;
  end

  assign node_write_data = '{
          ped: s4_ped,
          bias_sum: s4_bias_sum_q,
          labels: s4_labels,
          psum: {s4_psum_next_q[2], s4_psum_next_q[1], s4_psum_next_q[0]}
      };

  // NODE STORE ACCESS
  // A depth-first path keeps the node of level l in slot l - 1 of list 0.
  // K-best candidates go to the list that does not hold the survivors. A
  // completion path writes its nodes to one slot that holds no base node
  // (list 1 in depth-first mode) and reads each back as the next parent.
  logic [LEVEL_W-1:0] s4_path_level_next;
  logic [NODE_ADDR_W-1:0] s4_path_addr;
  logic [NODE_ADDR_W-1:0] s4_base_addr;
  logic s4_walk_visit;

  assign s4_walk_visit = s4_live && !s4_path_q;
  assign s4_path_level_next = LEVEL_W'(s4_path_bit_next >> 3);
  assign kbest_base_level = s4_path_level_next + 2'd1;
  assign s4_path_addr = s4_kbest ? {s4_ctx_q, kbest_path_list, kbest_path_slot} :
      {s4_ctx_q, 1'b1, KBEST_INDEX_W'(0)};
  assign s4_base_addr = s4_kbest ? {s4_ctx_q, kbest_base_list, kbest_base_slot} :
      {s4_ctx_q, 1'b0, KBEST_INDEX_W'(s4_path_level_next)};

  assign kbest_insert = s4_walk_visit && s4_kbest && s4_sibling_inside &&
      (s4_level_q > LEVEL_W'(1));
  assign kbest_swap = s4_walk_visit && s4_kbest && (s4_move == MOVE_LEVEL);
  assign node_write = kbest_insert || (s4_walk_visit && !s4_kbest && s4_move == MOVE_DESCEND) ||
      (s4_live && s4_path == PATH_DESCEND);

  always_comb begin
    if (s4_path_q) begin
      node_write_addr = s4_path_addr;
    end else if (s4_kbest) begin
      node_write_addr = {s4_ctx_q, !s4_select, kbest_insert_slot};
    end else begin
      node_write_addr = {s4_ctx_q, 1'b0, KBEST_INDEX_W'(s4_level_q - 2'd1)};
    end
  end

  // Parent of the context's next visit, read now for its S1. A path at the
  // top level has the root as parent and ignores the read.
  always_comb begin
    node_read = s4_live;
    case (s4_path)
      PATH_BIT: node_read_addr = s4_base_addr;
      PATH_DESCEND: node_read_addr = s4_path_addr;
      PATH_END: node_read_addr = {s4_ctx_q, 1'b0, KBEST_INDEX_W'(s4_walk_level)};
      default: begin
        case (s4_move)
          MOVE_DESCEND: node_read_addr = {s4_ctx_q, 1'b0, KBEST_INDEX_W'(s4_level_q - 2'd1)};
          MOVE_ASCEND:  node_read_addr = {s4_ctx_q, 1'b0, KBEST_INDEX_W'(s4_ascend_level)};
          MOVE_PARENT:  node_read_addr = {s4_ctx_q, s4_select, s4_next_parent_slot};
          MOVE_LEVEL:   node_read_addr = {s4_ctx_q, !s4_select, kbest_head_slot};
          default: begin
            if (s4_kbest) begin
              node_read_addr = {s4_ctx_q, s4_select, s4_parent_slot};
            end else begin
              node_read_addr = {s4_ctx_q, 1'b0, KBEST_INDEX_W'(s4_level_q)};
            end
          end
        endcase
      end
    endcase
  end

  // LEAF SET TO THE SIDE PIPELINE
  // Every level-1 visit within its own bound hands its leaf set over, and so
  // does the root visit of a single layer, with PED and bias sum zero.
  logic s4_root_visit;
  logic leafset_valid;
  leafset_in_t leafset;

  assign s4_root_visit = (s4_level_q == '0);
  assign leafset_valid = s4_live && (s4_root_visit || (s4_level_q == LEVEL_W'(1) && s4_own_inside));

  always_comb begin
    leafset.ctx = s4_ctx_q;
    leafset.b0 = s4_psum_next_q[0];
    leafset.r00 = s4_r00;
    leafset.c0 = s4_c0;
    leafset.ped = s4_root_visit ? '0 : s4_ped;
    leafset.bias_sum = s4_root_visit ? '0 : s4_bias_sum_q;
    leafset.radius = s4_radius_q;
    leafset.labels = s4_labels;
    leafset.level_mods = s4_job_q.level_mods;
    leafset.used = s4_used;
    leafset.clip = s4_job_q.clip;
  end

  // RESULT
  logic [CTX_PER_PE-1:0] ctx_finished;
  logic result_load;
  logic [CTX_LOCAL_W-1:0] result_ctx;
  logic [MAX_LAYERS-1:0][1:0][3:0] result_x_ml;
  logic [MAX_BITS-1:0][DIFF_W-1:0] result_diff;
  logic result_erasure;

  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      ctx_finished[c] = ctx_done[c] && !kill_ctx[c];
    end
  end

  asd_pe_leaf u_leaf (
      .clk(clk),
      .rst_n(rst_n),
      .init_valid(start_accept),
      .init_ctx(start_ctx),
      .kill_ctx(kill_ctx),
      .leafset_valid(leafset_valid),
      .leafset(leafset),
      .radius_ctx(s3_ctx_q),
      .radius_x_ml(s3_x_ml),
      .radius_layer_max(s3_layer_max),
      .radius_open(s3_open),
      .result_ctx(result_ctx),
      .result_x_ml(result_x_ml),
      .result_diff(result_diff),
      .result_erasure(result_erasure)
  );

  asd_pe_result u_result (
      .clk(clk),
      .rst_n(rst_n),
      .finished(ctx_finished),
      .load(result_load),
      .load_ctx(result_ctx),
      .head(heads[result_ctx]),
      .nodes(result_nodes),
      .x_ml(result_x_ml),
      .diff(result_diff),
      .erasure(result_erasure),
      .drop(result_drop),
      .result_valid(result_valid),
      .result_ready(result_ready),
      .result(result)
  );

  // CONTEXT STATE UPDATE
  asd_pe_context u_context (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .start_valid(start_accept),
      .start_ctx(start_ctx),
      .start_layers(start.job.layers),
      .kill(kill_ctx),
      .s4_live(s4_live),
      .s4_ctx(s4_ctx_q),
      .s4_level(s4_level_q),
      .s4_path_visit(s4_path_q),
      .s4_move(s4_move),
      .s4_path(s4_path),
      .s4_path_bit_next(s4_path_bit_next),
      .s4_nodes_next(s4_nodes_next),
      .s4_enum(s4_enum),
      .s4_stay_enum(s4_stay_enum),
      .s4_ascend_level(s4_ascend_level),
      .s4_ascend_enum(s4_ascend_enum),
      .result_load(result_load),
      .result_ctx(result_ctx),
      .busy(ctx_busy),
      .done(ctx_done),
      .s1_searching(s1_searching),
      .s1_level(s1_level),
      .s1_first(s1_first),
      .s1_path(s1_path),
      .s1_flip(s1_flip),
      .s1_path_axis_bit(s1_path_axis_bit),
      .s1_child_re(s1_child_re),
      .s1_child_im(s1_child_im),
      .s4_nodes(s4_nodes),
      .s4_parent(s4_parent),
      .s4_enums(s4_enums),
      .s4_walk_level(s4_walk_level),
      .s4_path_bit(s4_path_bit),
      .s4_completed(s4_completed),
      .result_nodes(result_nodes)
  );

  assign ctx_free = ~ctx_busy;

endmodule
