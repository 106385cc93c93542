// Port shell of asd_rotate_group, written by syn/shell/gen_shell.py from syn/sub/asd_rotate_group.f.
/* verilator lint_off UNUSEDPARAM */
module asd_rotate_group
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Group register set and the loading RE's symbol, stable for two cycles from form_start
    input logic                       form_start,
    input r_tri_t                     set_r,
    input logic     [    NOISE_W-1:0] set_noise,
    input logic     [INV_NOISE_W-1:0] set_inv_noise,
    input perm_t                      set_perm,
    input logic                       set_regularize,
    input logic     [            2:0] form_layers,
    input mod_vec_t                   form_mods,
    input logic     [            7:0] form_search_clip,

    // Held values, valid from the third cycle after form_start until the next group's
    output rs_tri_t                                   group_r,
    output logic        [ MAX_LAYERS-1:0][BIAS_W-1:0] group_bias,
    output logic signed [       C0_W-1:0]             group_c0,
    output logic        [      PED_W-1:0]             group_clip,
    output mod_e        [ MAX_LAYERS-1:0]             group_level_mods,
    output logic        [INV_NOISE_W-1:0]             group_inv_noise,
    output perm_t                                     group_perm
);
  /* verilator lint_on UNUSEDPARAM */

  logic [316:0] in_bits;
  logic [461:0] out_bits;

  assign in_bits = {>>{form_start, set_r, set_noise, set_inv_noise, set_perm, set_regularize, form_layers, form_mods, form_search_clip}};
  assign {>>{group_r, group_bias, group_c0, group_clip, group_level_mods, group_inv_noise, group_perm}} = out_bits;

  asd_shell_fold #(
      .IN_W (317),
      .OUT_W(462),
      .RESET(1'b1)
  ) u_fold (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
