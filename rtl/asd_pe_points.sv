// Residuals of a child's point and of each axis's second point, and the point norm.
module asd_pe_points
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input  b_cplx_t                b,            // interference-cancelled sample
    input  logic signed [RS_W-1:0] r_diag,
    input  mod_e                   mod,
    input  label_t                 sym_re,
    input  label_t                 sym_im,
    input  logic                   up_re,
    input  logic                   up_im,
    output logic signed [ B_W-1:0] residual_re,
    output logic signed [ B_W-1:0] residual_im,
    output logic signed [ B_W-1:0] second_re,    // used only on a level's first child
    output logic signed [ B_W-1:0] second_im,
    output logic        [     8:0] norm
);

  label_t top;
  label_t second_sym_re;
  label_t second_sym_im;
  logic signed [PROD_W-1:0] point_re;
  logic signed [PROD_W-1:0] point_im;
  logic signed [PROD_W-1:0] second_point_re;
  logic signed [PROD_W-1:0] second_point_im;

  // SECOND POINTS
  assign top = top_label(mod);
  assign second_sym_re = ((up_re && sym_re != top) || sym_re == '0) ? gray_up(
      sym_re
  ) : gray_down(
      sym_re
  );
  assign second_sym_im = ((up_im && sym_im != top) || sym_im == '0) ? gray_up(
      sym_im
  ) : gray_down(
      sym_im
  );

  // PRODUCTS WITH R_II
  asd_pe_gray_mult u_point_re (
      .r(r_diag),
      .mod(mod),
      .label(sym_re),
      .product(point_re)
  );

  asd_pe_gray_mult u_point_im (
      .r(r_diag),
      .mod(mod),
      .label(sym_im),
      .product(point_im)
  );

  asd_pe_gray_mult u_second_re (
      .r(r_diag),
      .mod(mod),
      .label(second_sym_re),
      .product(second_point_re)
  );

  asd_pe_gray_mult u_second_im (
      .r(r_diag),
      .mod(mod),
      .label(second_sym_im),
      .product(second_point_im)
  );

  // RESIDUALS AND NORM
  assign residual_re = b.i - B_W'(point_re);
  assign residual_im = b.q - B_W'(point_im);
  assign second_re = b.i - B_W'(second_point_re);
  assign second_im = b.q - B_W'(second_point_im);
  assign norm = 9'(point_square(sym_re, mod)) + 9'(point_square(sym_im, mod));

endmodule
