// Speculative partial-sum products R_ji * s_i for the levels below a child.
module asd_pe_psum
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input  rs_cplx_t   [NUM_UPPER-1:0] upper,
    input  logic       [  LEVEL_W-1:0] level,
    input  mod_e                       mod,
    input  label_t                     sym_re,
    input  label_t                     sym_im,
    output prod_cplx_t                 product[MAX_LAYERS-1]
);

  localparam int NUM_LOWER = MAX_LAYERS - 1;

  logic signed [PROD_W-1:0] re_by_re[NUM_LOWER];
  logic signed [PROD_W-1:0] im_by_im[NUM_LOWER];
  logic signed [PROD_W-1:0] re_by_im[NUM_LOWER];
  logic signed [PROD_W-1:0] im_by_re[NUM_LOWER];

  // Entry (j, i) of the upper triangle sits at i*(i-1)/2 + j. Products for
  // j >= i are formed from a neighbouring entry and never used.
  function automatic int upper_index(int j, int i);
    int index;
    index = i * (i - 1) / 2 + j;
    return (index > NUM_UPPER - 1) ? NUM_UPPER - 1 : index;
  endfunction

  for (genvar j = 0; j < NUM_LOWER; j++) begin : g_lower
    rs_cplx_t coefficient;

    always_comb begin
      coefficient = upper[0];
      for (int i = 1; i < MAX_LAYERS; i++) begin
        if (int'(level) == i) begin
          coefficient = upper[upper_index(j, i)];
        end
      end
    end

    asd_pe_gray_mult u_re_by_re (
        .r(coefficient.i),
        .mod(mod),
        .label(sym_re),
        .product(re_by_re[j])
    );

    asd_pe_gray_mult u_im_by_im (
        .r(coefficient.q),
        .mod(mod),
        .label(sym_im),
        .product(im_by_im[j])
    );

    asd_pe_gray_mult u_re_by_im (
        .r(coefficient.i),
        .mod(mod),
        .label(sym_im),
        .product(re_by_im[j])
    );

    asd_pe_gray_mult u_im_by_re (
        .r(coefficient.q),
        .mod(mod),
        .label(sym_re),
        .product(im_by_re[j])
    );

    assign product[j].i = (PROD_W + 1)'(re_by_re[j]) - (PROD_W + 1)'(im_by_im[j]);
    assign product[j].q = (PROD_W + 1)'(re_by_im[j]) + (PROD_W + 1)'(im_by_re[j]);
  end

endmodule
