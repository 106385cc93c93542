// Stage S1 of the PE loop, which picks the symbol of a visit.
module asd_pe_s1
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // VISIT OF THIS PHASE
    input logic                        s1_valid,
    input logic      [CTX_LOCAL_W-1:0] s1_ctx,
    input logic      [    LEVEL_W-1:0] s1_level,
    input logic                        s1_first,
    input logic                        s1_path,
    input logic                        s1_flip,
    input logic      [            2:0] s1_path_axis_bit,
    input label_t                      s1_child_re,
    input label_t                      s1_child_im,
    input loop_job_t                   s1_job,
    input node_t                       node_read_data,

    // S2 REGISTERS
    output logic s2_valid_q,
    output logic [CTX_LOCAL_W-1:0] s2_ctx_q,
    output logic [LEVEL_W-1:0] s2_level_q,
    output logic s2_first_q,
    output logic s2_path_q,
    output label_t s2_sym_re_q,
    output label_t s2_sym_im_q,
    output logic s2_up_re_q,
    output logic s2_up_im_q,
    output b_cplx_t s2_b_q,
    output mod_e s2_mod_q,
    output logic signed [RS_W-1:0] s2_diag_q,
    output rs_cplx_t s2_coefficient_q[NUM_LOWER],
    output node_t s2_parent_q,
    output logic [BIAS_W-1:0] s2_bias_q,
    output logic [BIAS_SUM_W+1:0] s2_sibling_base_q,
    output logic [BIAS_SUM_W+1:0] s2_own_base_q,
    output visit_job_t s2_job_q
);

  // S1 SLICE OR NEXT CHILD
  logic s1_top;
  node_t s1_parent;
  b_cplx_t s1_b;
  label_t s1_slice_re;
  label_t s1_slice_im;
  label_t s1_flip_child_re;
  label_t s1_flip_child_im;
  logic s1_up_re;
  logic s1_up_im;
  mod_e s1_mod;
  logic signed [RS_W-1:0] s1_diag;

  assign s1_top  = (s1_level == LEVEL_W'(s1_job.visit.layers - 3'd1));
  assign s1_mod  = s1_job.visit.level_mods[s1_level];
  assign s1_diag = s1_job.r.diag[s1_level];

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
      .flip_bit(s1_path_axis_bit[1:0]),
      .label(s1_slice_re),
      .step_up(s1_up_re),
      .flip(s1_flip_child_re)
  );

  asd_pe_slicer #(
      .B_W(B_W)
  ) u_slice_im (
      .value(s1_b.q),
      .r_diag(s1_diag),
      .mod(s1_mod),
      .flip_bit(s1_path_axis_bit[1:0]),
      .label(s1_slice_im),
      .step_up(s1_up_im),
      .flip(s1_flip_child_im)
  );

  // Symbol of the visit. A completion path starts with the flip child of its
  // bit, the other axis at the sliced point.
  logic   s1_flip_im;
  label_t s1_sym_re;
  label_t s1_sym_im;

  assign s1_flip_im = s1_path_axis_bit[2];

  always_comb begin
    if (s1_flip) begin
      s1_sym_re = s1_flip_im ? s1_slice_re : s1_flip_child_re;
      s1_sym_im = s1_flip_im ? s1_flip_child_im : s1_slice_im;
    end else if (s1_first) begin
      s1_sym_re = s1_slice_re;
      s1_sym_im = s1_slice_im;
    end else begin
      s1_sym_re = s1_child_re;
      s1_sym_im = s1_child_im;
    end
  end

  // Bias parts of the two bounds, B_p + W(i + 1) and B_p + W(i). The node's
  // sum is formed with every W(i) and picked by level, so that the level
  // drives no adder. The root's B_p is zero.
  logic [MAX_LAYERS:0][BIAS_SUM_W+1:0] s1_node_base;
  logic [BIAS_SUM_W+1:0] s1_sibling_base;
  logic [BIAS_SUM_W+1:0] s1_own_base;

  always_comb begin
    for (int i = 0; i <= MAX_LAYERS; i++) begin
      s1_node_base[i] = (BIAS_SUM_W + 2)'(node_read_data.bias_sum) +
          (BIAS_SUM_W + 2)'(s1_job.bias_below[i]);
    end
  end

  assign s1_sibling_base = s1_top ? (BIAS_SUM_W + 2)'(s1_job.bias_below[3'(s1_level)+3'd1]) :
      s1_node_base[3'(s1_level)+3'd1];
  assign s1_own_base = s1_top ? (BIAS_SUM_W + 2)'(s1_job.bias_below[3'(s1_level)]) :
      s1_node_base[3'(s1_level)];

  // S2 REGISTERS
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

endmodule
