// Next position of a context after its S4 visit, from the level enumerators.
module asd_pe_step
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic        [   LEVEL_W-1:0] level,
    input logic                         first,                   // first child of the level
    input logic        [           2:0] layers,
    input mod_e        [MAX_LAYERS-1:0] level_mods,
    input level_enum_t                  enums     [MAX_LAYERS],  // enumerators of the context
    input label_t                       sym_re,
    input label_t                       sym_im,
    input logic                         up_re,
    input logic                         up_im,
    input logic                         outer_im,

    input logic sibling_inside,  // sigma within the radius, or a K-best candidate
    input logic own_inside,      // omega within the radius
    input logic budget_done,
    input logic kbest,
    input logic reserve_ok,      // a further K-best child leaves the reserve
    input logic more_parents,    // a further K-best survivor waits at this level

    // COMPLETION
    input  logic                         path_visit,    // visit of a completion path
    input  logic                         completed,     // completion already started
    input  logic  [        MAX_BITS-1:0] open_bits,     // open and used, as this visit saw them
    input  logic  [$clog2(MAX_BITS)-1:0] path_bit,
    output path_e                        path,
    output logic  [$clog2(MAX_BITS)-1:0] path_bit_next,

    output move_e                     move,
    output level_enum_t               level_enum  [MAX_LAYERS],  // enumerators after entry
    output level_enum_t               stay_enum,
    output logic        [LEVEL_W-1:0] ascend_level,
    output level_enum_t               ascend_enum
);

  level_enum_t                  first_enum;
  logic        [MAX_LAYERS-1:0] advance_ok;
  level_enum_t                  advance_next[MAX_LAYERS];
  logic        [MAX_LAYERS-1:0] row_ok;
  level_enum_t                  row_next    [MAX_LAYERS];

  // ENUMERATOR OF A LEVEL ENTERED ON THIS VISIT
  always_comb begin
    first_enum.outer_im = outer_im;
    first_enum.row_first = 1'b1;
    first_enum.sym_re = sym_re;
    first_enum.sym_im = sym_im;
    if (outer_im) begin
      first_enum.outer = '{high: sym_im, low: sym_im, prefer_up: up_im};
      first_enum.inner = '{high: sym_re, low: sym_re, prefer_up: up_re};
      first_enum.inner_start = sym_re;
      first_enum.inner_start_up = up_re;
    end else begin
      first_enum.outer = '{high: sym_re, low: sym_re, prefer_up: up_re};
      first_enum.inner = '{high: sym_im, low: sym_im, prefer_up: up_im};
      first_enum.inner_start = sym_im;
      first_enum.inner_start_up = up_im;
    end
  end

  for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_enum
    assign level_enum[l] = (first && level == LEVEL_W'(l)) ? first_enum : enums[l];

    asd_pe_enum u_enum (
        .mod(level_mods[l]),
        .current(level_enum[l]),
        .advance_ok(advance_ok[l]),
        .advance_next(advance_next[l]),
        .row_ok(row_ok[l]),
        .row_next(row_next[l])
    );
  end

  // NEXT POSITION
  always_comb begin
    logic stay_ok;
    logic found;
    stay_ok   = 1'b0;
    stay_enum = level_enum[level];
    if (sibling_inside) begin
      stay_ok   = advance_ok[level];
      stay_enum = advance_next[level];
    end else if (!level_enum[level].row_first) begin
      stay_ok   = row_ok[level];
      stay_enum = row_next[level];
    end

    found = 1'b0;
    ascend_level = level;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (l > int'(level) && l < int'(layers) && advance_ok[l]) begin
        found = 1'b1;
        ascend_level = LEVEL_W'(l);
      end
    end
    ascend_enum = advance_next[ascend_level];

    if (budget_done || level == '0) begin
      move = MOVE_STOP;
    end else if (kbest) begin
      if (stay_ok && reserve_ok) begin
        move = MOVE_STAY;
      end else if (more_parents) begin
        move = MOVE_PARENT;
      end else if (level != LEVEL_W'(1)) begin
        move = MOVE_LEVEL;
      end else begin
        move = MOVE_STOP;
      end
    end else if (own_inside && level != LEVEL_W'(1)) begin
      move = MOVE_DESCEND;
    end else if (stay_ok) begin
      move = MOVE_STAY;
    end else if (found) begin
      move = MOVE_ASCEND;
    end else begin
      move = MOVE_STOP;
    end
  end

  // NEXT OPEN BIT
  // Bits of level 0 never start a path. A path visit looks only past its own bit.
  logic [MAX_BITS-1:0] path_candidates;
  logic path_found;
  logic path_trigger;

  always_comb begin
    path_found = 1'b0;
    path_bit_next = '0;
    for (int b = MAX_BITS - 1; b >= 8; b--) begin
      path_candidates[b] = open_bits[b] && (!path_visit || b > int'(path_bit));
      if (path_candidates[b]) begin
        path_found = 1'b1;
        path_bit_next = $clog2(MAX_BITS)'(b);
      end
    end
    path_candidates[7:0] = '0;
  end

  // Depth-first completion follows the first level-1 visit, K-best
  // completion the last one.
  assign path_trigger = !path_visit && level == LEVEL_W'(1) &&
      (kbest ? (move == MOVE_STOP) : !completed);

  always_comb begin
    if (budget_done) begin
      path = PATH_NONE;
    end else if (path_visit) begin
      if (own_inside && level != LEVEL_W'(1)) begin
        path = PATH_DESCEND;
      end else if (path_found) begin
        path = PATH_BIT;
      end else begin
        path = PATH_END;
      end
    end else if (path_trigger && path_found) begin
      path = PATH_BIT;
    end else begin
      path = PATH_NONE;
    end
  end

endmodule
