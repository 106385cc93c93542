// Formats and records local to the search PE.
package asd_pe_pkg;

  import asd_pkg::*;

  // Each sub-module of the PE uses only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // WIDTHS
  localparam int B_W = 25;  // partial sums and residuals, LSB 2^-12
  localparam int PROD_W = RS_W + 5;  // R times an odd point
  localparam int SUM_W = 36;  // sum of two squares plus rounding
  localparam int BIAS_SUM_W = 31;
  localparam int MET_W = 32;  // signed metrics, LSB 2^-16
  localparam int RADIUS_W = MET_W + 2;
  localparam int NODE_W = BUDGET_W;
  localparam int LEVEL_W = 2;
  localparam int CTX_LOCAL_W = 2;

  localparam logic signed [MET_W-1:0] MET_INF = {1'b0, {(MET_W - 1) {1'b1}}};
  localparam logic signed [MET_W-1:0] MET_LOW = {1'b1, {(MET_W - 1) {1'b0}}};

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [3:0] label_t;  // Gray label of an axis point

  typedef struct packed {
    logic signed [B_W-1:0] q;
    logic signed [B_W-1:0] i;
  } b_cplx_t;

  typedef struct packed {
    logic signed [PROD_W:0] q;
    logic signed [PROD_W:0] i;
  } prod_cplx_t;

  // Zig-zag state of one axis sequence
  typedef struct packed {
    label_t high;
    label_t low;
    logic   prefer_up;
  } zigzag_t;

  // Enumerator of one level; sym is the current child and, above the
  // active level, the path symbol
  typedef struct packed {
    logic    outer_im;
    zigzag_t outer;
    zigzag_t inner;
    label_t  inner_start;
    logic    inner_start_up;
    logic    row_first;
    label_t  sym_re;
    label_t  sym_im;
  } level_enum_t;

  // Leaf handed to the side pipeline
  typedef struct packed {
    logic [CTX_LOCAL_W-1:0] ctx;
    logic [PED_W-1:0] ped;
    logic [BIAS_SUM_W-1:0] bias_sum;
    logic signed [MET_W-1:0] radius;
    logic [MAX_LAYERS-1:0][1:0][3:0] labels;
    logic [MAX_BITS-1:0] label_bits;
    logic [MAX_BITS-1:0] used;
    logic [PED_W-1:0] clip;
  } leaf_t;

  // K-best survivor or candidate: a path with the partial sums of its lower levels
  typedef struct packed {
    logic [PED_W-1:0] ped;
    logic [BIAS_SUM_W-1:0] bias_sum;
    logic [MAX_LAYERS-1:0][1:0][3:0] labels;
    b_cplx_t [MAX_LAYERS-2:0] psum;
  } survivor_t;

  function automatic label_t to_gray(logic [3:0] index);
    return index ^ (index >> 1);
  endfunction

  function automatic logic [3:0] to_index(label_t label);
    logic [3:0] index;
    index[3] = label[3];
    index[2] = index[3] ^ label[2];
    index[1] = index[2] ^ label[1];
    index[0] = index[1] ^ label[0];
    return index;
  endfunction

  // Label of the largest point of a modulation
  function automatic label_t top_label(mod_e mod);
    return label_t'(1 << (bits_per_axis(mod) - 1));
  endfunction

  // GRAY NEIGHBOR TABLE
  function automatic label_t gray_up(label_t label);
    case (label)
      4'd0: return 4'd1;
      4'd1: return 4'd3;
      4'd3: return 4'd2;
      4'd2: return 4'd6;
      4'd6: return 4'd7;
      4'd7: return 4'd5;
      4'd5: return 4'd4;
      4'd4: return 4'd12;
      4'd12: return 4'd13;
      4'd13: return 4'd15;
      4'd15: return 4'd14;
      4'd14: return 4'd10;
      4'd10: return 4'd11;
      4'd11: return 4'd9;
      4'd9: return 4'd8;
      default: return 4'd8;
    endcase
  endfunction

  function automatic label_t gray_down(label_t label);
    case (label)
      4'd1: return 4'd0;
      4'd3: return 4'd1;
      4'd2: return 4'd3;
      4'd6: return 4'd2;
      4'd7: return 4'd6;
      4'd5: return 4'd7;
      4'd4: return 4'd5;
      4'd12: return 4'd4;
      4'd13: return 4'd12;
      4'd15: return 4'd13;
      4'd14: return 4'd15;
      4'd10: return 4'd14;
      4'd11: return 4'd10;
      4'd9: return 4'd11;
      4'd8: return 4'd9;
      default: return 4'd0;
    endcase
  endfunction

  // Squared magnitude of an odd point, v^2
  function automatic logic [7:0] point_square(label_t label, mod_e mod);
    logic signed [5:0] point;
    point = 6'(2 * to_index(label)) - 6'((1 << bits_per_axis(mod)) - 1);
    return 8'(point * point);
  endfunction

endpackage
