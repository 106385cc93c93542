// Per-group job values of the rotation unit, formed once when a group register set is loaded.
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

  localparam int HALF_ENTRIES = 8;  // scaled entries formed per cycle
  localparam int FACTOR_DIGITS = 9;  // radix-4 digits of an unsigned 16-bit factor
  localparam int R_PROD_W = R_W + 17;  // R times an unsigned 16-bit factor
  localparam int R_SHIFT = 14;  // Q5.10 times UQ0.16 to Q5.12
  localparam int R_KEEP_W = R_PROD_W - R_SHIFT;  // rounded product before saturation
  localparam int BIAS_PROD_W = NOISE_W + 16;
  localparam int BIAS_SHIFT = 12;
  localparam int C0_BIAS_SHIFT = 8;  // bias LSB 2^-16 to the square's 2^-24
  localparam int CLIP_PROD_W = NOISE_W + 8;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [FACTOR_DIGITS-1:0] factor_digits_t;

  // Entries 0 to 3 are the diagonal, 4 to 9 the real and 10 to 15 the imaginary upper parts.
  function automatic int entry_column(input int entry);
    int upper;
    if (entry < MAX_LAYERS) begin
      return entry;
    end
    upper = (entry - MAX_LAYERS) % NUM_UPPER;
    return (upper < 1) ? 1 : (upper < 3) ? 2 : 3;
  endfunction

  function automatic logic signed [R_W-1:0] entry_value(input r_tri_t r, input int entry);
    if (entry < MAX_LAYERS) begin
      return r.diag[entry];
    end
    if (entry < MAX_LAYERS + NUM_UPPER) begin
      return r.upper[entry-MAX_LAYERS].i;
    end
    return r.upper[entry-MAX_LAYERS-NUM_UPPER].q;
  endfunction

  function automatic factor_digits_t recode_factor(input logic [15:0] factor);
    factor_digits_t digits;
    logic [18:0] bits;
    bits = {2'b00, factor, 1'b0};
    for (int digit = 0; digit < FACTOR_DIGITS; digit++) begin
      digits[digit].neg = bits[2*digit+2];
      digits[digit].one = bits[2*digit+1] ^ bits[2*digit];
      digits[digit].two = (bits[2*digit+2] & ~bits[2*digit+1] & ~bits[2*digit]) |
          (~bits[2*digit+2] & bits[2*digit+1] & bits[2*digit]);
    end
    return digits;
  endfunction

  // The rounding constant joins the partial products, and the sign of every partial product is
  // inverted with its weight subtracted in the same constant.
  function automatic logic [R_PROD_W-1:0] scale_offset();
    logic [R_PROD_W-1:0] offset;
    offset = R_PROD_W'(1) << (R_SHIFT - 1);
    for (int digit = 0; digit < FACTOR_DIGITS; digit++) begin
      offset -= R_PROD_W'(1) << (R_W + 2 * digit);
    end
    return offset;
  endfunction

  localparam logic [R_PROD_W-1:0] SCALE_OFFSET = scale_offset();

  function automatic logic [R_KEEP_W-1:0] scale_rounded(input factor_digits_t digits,
                                                        input logic [R_W-1:0] value);
    logic [R_PROD_W-1:0] sum;
    sum = SCALE_OFFSET;
    for (int digit = 0; digit < FACTOR_DIGITS; digit++) begin
      logic [R_W:0] multiple;
      multiple = ({(R_W + 1) {digits[digit].one}} & {value[R_W-1], value}) |
          ({(R_W + 1) {digits[digit].two}} & {value, 1'b0});
      multiple ^= {(R_W + 1) {digits[digit].neg}};
      sum += R_PROD_W'({~multiple[R_W], multiple[R_W-1:0]}) << (2 * digit);
      sum += R_PROD_W'(digits[digit].neg) << (2 * digit);
    end
    return sum[R_PROD_W-1:R_SHIFT];
  endfunction

  function automatic logic signed [RS_W-1:0] saturate_scaled(
      input logic signed [R_KEEP_W-1:0] value);
    if (value > R_KEEP_W'((1 <<< (RS_W - 1)) - 1)) begin
      return RS_W'((1 <<< (RS_W - 1)) - 1);
    end else if (value < -R_KEEP_W'(1 <<< (RS_W - 1))) begin
      return RS_W'(-(1 <<< (RS_W - 1)));
    end
    return RS_W'(value);
  endfunction

  // FORMING SEQUENCE
  logic form_second;
  logic form_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_second <= 1'b0;
      form_round  <= 1'b0;
    end else begin
      form_second <= form_start;
      form_round  <= form_second;
    end
  end

  // LEVEL CONSTANTS
  mod_e [MAX_LAYERS-1:0] level_mods;
  logic [MAX_LAYERS-1:0][15:0] level_factor;
  logic [MAX_LAYERS-1:0][15:0] level_factor_square;

  for (genvar level = 0; level < MAX_LAYERS; level++) begin : g_level_const
    assign level_mods[level] = (level < int'(form_layers)) ? form_mods[set_perm[level]] : MOD_QPSK;

    asd_const_table u_const_table (
        .mod          (level_mods[level]),
        .factor       (level_factor[level]),
        .factor_square(level_factor_square[level])
    );
  end

  // PRODUCTS
  // Half of the scaled entries and bias levels on each of the two cycles the set is stable. The
  // products pass through two registers without enable, so on the rounding cycle the first half
  // is in the second register and the second half in the first.
  logic [HALF_ENTRIES-1:0][R_KEEP_W-1:0] scale_q;
  logic [HALF_ENTRIES-1:0][R_KEEP_W-1:0] scale_d;
  logic [MAX_LAYERS/2-1:0][BIAS_W-1:0] bias_round_q;
  logic [MAX_LAYERS/2-1:0][BIAS_W-1:0] bias_round_d;
  logic [CLIP_PROD_W-1:0] clip_q;
  mod_e [MAX_LAYERS-1:0] level_mods_q;
  logic [INV_NOISE_W-1:0] inv_noise_q;
  perm_t perm_q;
  logic [2:0] layers_q;
  logic regularize_q;
  logic half;
  factor_digits_t [MAX_LAYERS-1:0] level_digits;

  assign half = form_second;

  always_comb begin
    for (int level = 0; level < MAX_LAYERS; level++) begin
      level_digits[level] = recode_factor(level_factor[level]);
    end
  end

  always_ff @(posedge clk) begin
    for (int offset = 0; offset < HALF_ENTRIES; offset++) begin
      logic [R_W-1:0] value;
      factor_digits_t digits;
      value = half ? entry_value(set_r, HALF_ENTRIES + offset) : entry_value(set_r, offset);
      digits = half ? level_digits[entry_column(HALF_ENTRIES+offset)] :
          level_digits[entry_column(offset)];
      scale_q[offset] <= scale_rounded(digits, value);
    end
    for (int offset = 0; offset < MAX_LAYERS / 2; offset++) begin
      logic [15:0] factor_square;
      logic [BIAS_PROD_W-1:0] bias_prod;
      factor_square = half ? level_factor_square[MAX_LAYERS/2+offset] : level_factor_square[offset];
      bias_prod = set_noise * factor_square + BIAS_PROD_W'(1 << (BIAS_SHIFT - 1));
      bias_round_q[offset] <= BIAS_W'(bias_prod >> BIAS_SHIFT);
    end
    scale_d <= scale_q;
    bias_round_d <= bias_round_q;
  end

  always_ff @(posedge clk) begin
    if (form_start) begin
      clip_q <= set_noise * form_search_clip;
      level_mods_q <= level_mods;
      inv_noise_q <= set_inv_noise;
      perm_q <= set_perm;
      layers_q <= form_layers;
      regularize_q <= set_regularize;
    end
  end

  // ROUNDING INTO THE HELD SET
  // The held values change only on the third cycle, after the last RE of the previous group
  // has read them.
  rs_tri_t r_q;
  logic [MAX_LAYERS-1:0][BIAS_W-1:0] bias_q;
  logic signed [C0_W-1:0] c0_q;
  logic [PED_W-1:0] group_clip_q;
  mod_e [MAX_LAYERS-1:0] group_level_mods_q;
  logic [INV_NOISE_W-1:0] group_inv_noise_q;
  perm_t group_perm_q;

  always_ff @(posedge clk) begin
    if (form_round) begin
      for (int entry = 0; entry < 2 * HALF_ENTRIES; entry++) begin
        logic signed [RS_W-1:0] scaled;
        logic [R_KEEP_W-1:0] rounded;
        rounded = (entry < HALF_ENTRIES) ? scale_d[entry%HALF_ENTRIES] :
            scale_q[entry%HALF_ENTRIES];
        scaled = (entry_column(entry) < int'(layers_q)) ? saturate_scaled(rounded) : '0;
        if (entry < MAX_LAYERS) begin
          r_q.diag[entry] <= scaled;
        end else if (entry < MAX_LAYERS + NUM_UPPER) begin
          r_q.upper[entry-MAX_LAYERS].i <= scaled;
        end else begin
          r_q.upper[entry-MAX_LAYERS-NUM_UPPER].q <= scaled;
        end
      end
      for (int level = 0; level < MAX_LAYERS; level++) begin
        bias_q[level] <= (regularize_q && (level < int'(layers_q))) ?
            ((level < MAX_LAYERS / 2) ? bias_round_d[level] : bias_round_q[level-MAX_LAYERS/2]) :
            '0;
      end
      group_clip_q <= PED_W'(clip_q);
      group_level_mods_q <= level_mods_q;
      group_inv_noise_q <= inv_noise_q;
      group_perm_q <= perm_q;
    end
  end

  // LEAF-SET COEFFICIENT
  // The level-0 diagonal is saturated and squared a cycle ahead of the held set, from the first
  // product register, so c0 and the job's r.diag[0] come from the same value.
  logic signed [RS_W-1:0] diag_first;
  logic signed [C0_W-1:0] diag_square;
  logic signed [C0_W-1:0] diag_square_q;
  logic [BIAS_W-1:0] bias_first;

  assign diag_first  = (int'(layers_q) > 0) ? saturate_scaled(scale_q[0]) : '0;
  assign diag_square = diag_first * diag_first;
  assign bias_first  = (regularize_q && (int'(layers_q) > 0)) ? bias_round_d[0] : '0;

  always_ff @(posedge clk) begin
    if (form_second) begin
      diag_square_q <= diag_square;
    end
    if (form_round) begin
      c0_q <= diag_square_q - (C0_W'(bias_first) << C0_BIAS_SHIFT);
    end
  end

  assign group_r          = r_q;
  assign group_bias       = bias_q;
  assign group_c0         = c0_q;
  assign group_clip       = group_clip_q;
  assign group_level_mods = group_level_mods_q;
  assign group_inv_noise  = group_inv_noise_q;
  assign group_perm       = group_perm_q;

endmodule
