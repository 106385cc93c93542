// Leaf set of a level-1 visit, resolved against the lambda_ML of its context.
module asd_pe_leafset
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CTX_PER_PE-1:0] kill_ctx,

    // VISIT FROM S4
    input logic        leafset_valid,
    input leafset_in_t leafset,

    // LAMBDA_ML READ IN L3
    output logic        [CTX_LOCAL_W-1:0] state_ctx,
    input  logic signed [      MET_W-1:0] state_lambda_ml,

    // RESOLVED SET TO THE MERGE
    output logic           resolved_valid,
    output leafset_merge_t resolved
);

  localparam int U_W = RS_W + B_W;  // R_00 times b, LSB 2^-24
  localparam int MAX_H = 14;
  localparam int NUM_ODD = 7;  // odd multiples c, 3c .. 13c
  localparam int NUM_H = 2 * MAX_H + 1;  // tests u >= c*h for h = -14 .. 14
  localparam int MULTIPLE_W = C0_W + 4;
  localparam int NUM_HALF = 8;  // |v| = 1, 3 .. 15
  localparam int SQUARE_C_W = C0_W + 8;  // c v^2
  localparam int U_TRIPLE_W = U_W + 2;
  localparam int TEST_W = U_W + 1;
  localparam int SQUARE_W = 2 * B_W - 1;
  localparam int OFFSET_W = BIAS_SUM_W + 2;  // PED less bias sum
  localparam int COST_W = U_W + 7;  // c v^2 - 2 u v
  localparam int TOTAL_W = 54;  // sums of costs, LSB 2^-24
  localparam int REL_W = TOTAL_W - 8;  // the same at the metric LSB
  localparam int NUM_POINTS = 5;  // best point, then the flip point of each label bit
  localparam logic signed [RADIUS_W-1:0] PED_LIMIT = RADIUS_W'({1'b0, PED_MAX});

  // Fields carried past L1
  typedef struct packed {
    logic [CTX_LOCAL_W-1:0] ctx;
    logic signed [MET_W-1:0] radius;
    logic [MAX_LAYERS-1:0][1:0][3:0] labels;
    mod_e [MAX_LAYERS-1:0] level_mods;
    logic [MAX_BITS-1:0] used;
    logic [PED_W-1:0] clip;
  } carried_t;

  // LABEL BIT AND CHOICES
  function automatic logic [4:0] axis_points(mod_e mod);
    return 5'd2 << mod;
  endfunction

  function automatic logic label_bit(logic [3:0] n, mod_e mod, logic [1:0] j);
    logic [3:0] gray;
    gray = n ^ (n >> 1);
    return gray[2'(mod)-j];
  endfunction

  // Position h + MAX_H of the test vector holds u >= c*h
  function automatic logic [3:0] best_point(logic [NUM_H-1:0] above, logic positive, mod_e mod);
    logic [4:0] points;
    logic [4:0] count;
    points = axis_points(mod);
    count  = '0;
    for (int t = -MAX_H; t <= MAX_H; t += 2) begin
      if (5'(t < 0 ? -t : t) + 5'd2 <= points) begin
        count = count + 5'(above[t+MAX_H]);
      end
    end
    if (!positive) begin
      return above[MAX_H] ? 4'(points - 5'd1) : 4'd0;
    end
    return count[3:0];
  endfunction

  // Candidates below and above the best point (c > 0) or the ends of the flipped set
  // (c <= 0), then the test at their midpoint h = low + high - (m - 1)
  function automatic logic [3:0] flip_point(logic [NUM_H-1:0] above, logic positive, mod_e mod,
                                            logic [3:0] best, logic [1:0] j);
    logic [4:0] points;
    logic [3:0] low;
    logic [3:0] high;
    logic has_low;
    logic has_high;
    logic best_bit;
    logic [4:0] middle;
    points = axis_points(mod);
    low = '0;
    high = '0;
    has_low = 1'b0;
    has_high = 1'b0;
    best_bit = label_bit(best, mod, j);
    for (int n = 0; n < 16; n++) begin
      if (5'(n) < points && label_bit(4'(n), mod, j) != best_bit) begin
        if (positive) begin
          if (4'(n) < best) begin
            low = 4'(n);
            has_low = 1'b1;
          end
          if (4'(n) > best && !has_high) begin
            high = 4'(n);
            has_high = 1'b1;
          end
        end else begin
          if (!has_low) begin
            low = 4'(n);
            has_low = 1'b1;
          end
          high = 4'(n);
          has_high = 1'b1;
        end
      end
    end
    middle = 5'(low) + 5'(high) + 5'(MAX_H + 1) - points;
    if (!has_low) return high;
    if (!has_high || high == low) return low;
    return above[middle] ? high : low;
  endfunction

  // Carry-save step, sum in [0] and carry in [1]
  function automatic logic [1:0][TOTAL_W-1:0] compress(
      logic [TOTAL_W-1:0] first, logic [TOTAL_W-1:0] second, logic [TOTAL_W-1:0] third);
    logic [1:0][TOTAL_W-1:0] pair;
    pair[0] = first ^ second ^ third;
    pair[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return pair;
  endfunction

  function automatic logic signed [RADIUS_W-1:0] minimum3(logic signed [REL_W-1:0] first,
                                                          logic signed [REL_W-1:0] second,
                                                          logic signed [REL_W-1:0] third);
    logic first_second;
    logic first_third;
    logic second_third;
    first_second = first <= second;
    first_third  = first <= third;
    second_third = second <= third;
    if (first_second && first_third) return RADIUS_W'(first);
    if (second_third) return RADIUS_W'(second);
    return RADIUS_W'(third);
  endfunction

  // L1 INPUT REGISTER
  logic l1_valid_q;
  leafset_in_t l1_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= leafset_valid && !kill_ctx[leafset.ctx];
    end
  end

  // Data registers load on every cycle and are qualified by the valid bits.
  always_ff @(posedge clk) begin
    l1_set_q <= leafset;
  end

  // L1 PRODUCTS
  logic signed [U_W-1:0] l1_u[2];
  logic [SQUARE_W-1:0] l1_square[2];
  logic signed [MULTIPLE_W-1:0] l1_odd[NUM_ODD];  // c*(2k+1)
  logic signed [OFFSET_W-1:0] l1_offset;

  assign l1_u[0] = U_W'(l1_set_q.r00 * l1_set_q.b0.i);
  assign l1_u[1] = U_W'(l1_set_q.r00 * l1_set_q.b0.q);
  assign l1_square[0] = SQUARE_W'(l1_set_q.b0.i * l1_set_q.b0.i);
  assign l1_square[1] = SQUARE_W'(l1_set_q.b0.q * l1_set_q.b0.q);
  assign l1_offset = $signed(OFFSET_W'(l1_set_q.ped)) - $signed(OFFSET_W'(l1_set_q.bias_sum));

  // Odd multiples by shift and add, the even ones are shifts of them in L2
  logic signed [MULTIPLE_W-1:0] l1_c;

  assign l1_c = MULTIPLE_W'(l1_set_q.c0);
  assign l1_odd[0] = l1_c;
  assign l1_odd[1] = (l1_c <<< 1) + l1_c;
  assign l1_odd[2] = (l1_c <<< 2) + l1_c;
  assign l1_odd[3] = (l1_c <<< 3) - l1_c;
  assign l1_odd[4] = (l1_c <<< 3) + l1_c;
  assign l1_odd[5] = (l1_c <<< 3) + (l1_c <<< 1) + l1_c;
  assign l1_odd[6] = (l1_c <<< 3) + (l1_c <<< 2) + l1_c;

  logic l2_valid_q;
  carried_t l2_set_q;
  logic signed [U_W-1:0] l2_u_q[2];
  logic [SQUARE_W-1:0] l2_square_q[2];
  logic signed [MULTIPLE_W-1:0] l2_odd_q[NUM_ODD];
  logic signed [OFFSET_W-1:0] l2_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_q <= 1'b0;
    end else begin
      l2_valid_q <= l1_valid_q && !kill_ctx[l1_set_q.ctx];
    end
  end

  always_ff @(posedge clk) begin
    l2_set_q.ctx <= l1_set_q.ctx;
    l2_set_q.radius <= l1_set_q.radius;
    l2_set_q.labels <= l1_set_q.labels;
    l2_set_q.level_mods <= l1_set_q.level_mods;
    l2_set_q.used <= l1_set_q.used;
    l2_set_q.clip <= l1_set_q.clip;
    l2_u_q <= l1_u;
    l2_square_q <= l1_square;
    l2_odd_q <= l1_odd;
    l2_offset_q <= l1_offset;
  end

  // L2 BOUNDARY TESTS
  // The sign of u settles every h whose c*h has the other sign (or is zero), so one side of
  // h needs a compare. Both signs share one compare against c*k for k = 1 .. 14: with u or
  // ~u in x as the signs of u and c say, u >= c*h is x >= c*k flipped by those signs.
  logic [1:0][NUM_H-1:0] l2_above;
  logic signed [MULTIPLE_W-1:0] l2_multiple[MAX_H];  // c*(k+1)
  logic l2_positive;
  logic l2_c_negative;
  mod_e l2_mod;

  assign l2_positive = l2_odd_q[0] > 0;
  assign l2_c_negative = l2_odd_q[0][MULTIPLE_W-1];
  assign l2_mod = l2_set_q.level_mods[0];

  always_comb begin
    for (int k = 0; k < MAX_H; k++) begin
      case (k + 1)
        2: l2_multiple[k] = l2_odd_q[0] <<< 1;
        4: l2_multiple[k] = l2_odd_q[0] <<< 2;
        6: l2_multiple[k] = l2_odd_q[1] <<< 1;
        8: l2_multiple[k] = l2_odd_q[0] <<< 3;
        10: l2_multiple[k] = l2_odd_q[2] <<< 1;
        12: l2_multiple[k] = l2_odd_q[1] <<< 2;
        14: l2_multiple[k] = l2_odd_q[3] <<< 1;
        default: l2_multiple[k] = l2_odd_q[k/2];
      endcase
    end
  end

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      logic u_negative;
      logic flip;
      logic signed [U_W-1:0] x;
      u_negative = l2_u_q[a][U_W-1];
      flip = u_negative ^ l2_c_negative;
      x = l2_u_q[a] ^ {U_W{flip}};
      l2_above[a][MAX_H] = !u_negative;
      for (int k = 1; k <= MAX_H; k++) begin
        logic test;
        test = (TEST_W'(x) >= TEST_W'(l2_multiple[k-1])) ^ flip;
        l2_above[a][MAX_H+k] = flip ? !u_negative : test;
        l2_above[a][MAX_H-k] = flip ? test : !u_negative;
      end
    end
  end

  // L2 BEST AND FLIP POINTS
  logic [1:0][NUM_POINTS-1:0][3:0] l2_point;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      l2_point[a][0] = best_point(l2_above[a], l2_positive, l2_mod);
      for (int j = 0; j < 4; j++) begin
        if (j <= int'(l2_mod)) begin
          l2_point[a][j+1] = flip_point(l2_above[a], l2_positive, l2_mod, l2_point[a][0], 2'(j));
        end else begin
          l2_point[a][j+1] = l2_point[a][0];
        end
      end
    end
  end

  // L2 COMMON TERM
  // b_re^2 + b_im^2 + 256 (PED - bias sum) + 128, the part of every sum that no point changes
  logic signed [TOTAL_W-1:0] l2_common;

  assign l2_common = TOTAL_W'(l2_square_q[0]) + TOTAL_W'(l2_square_q[1]) +
      (TOTAL_W'(l2_offset_q) <<< 8) + TOTAL_W'(128);

  // L2 COST TABLE
  // c v^2 for |v| = 2i + 1 is shared by every point of both axes. The linear term takes
  // u |v| as (u or 3u) + 4 (0, u, 2u or 3u), so each axis needs only 3u.
  logic signed [SQUARE_C_W-1:0] l2_square_c[NUM_HALF];
  logic signed [U_TRIPLE_W-1:0] l2_u_triple[2];

  assign l2_square_c[0] = SQUARE_C_W'(l2_odd_q[0]);
  assign l2_square_c[1] = SQUARE_C_W'(l2_odd_q[4]);
  assign l2_square_c[2] = (SQUARE_C_W'(l2_odd_q[1]) <<< 3) + SQUARE_C_W'(l2_odd_q[0]);
  assign l2_square_c[3] = (SQUARE_C_W'(l2_odd_q[1]) <<< 4) + SQUARE_C_W'(l2_odd_q[0]);
  assign l2_square_c[4] = (SQUARE_C_W'(l2_odd_q[2]) <<< 4) + SQUARE_C_W'(l2_odd_q[0]);
  assign l2_square_c[5] = (SQUARE_C_W'(l2_odd_q[0]) <<< 7) - SQUARE_C_W'(l2_odd_q[3]);
  assign l2_square_c[6] = (SQUARE_C_W'(l2_odd_q[2]) <<< 5) + SQUARE_C_W'(l2_odd_q[4]);
  assign l2_square_c[7] = (SQUARE_C_W'(l2_odd_q[3]) <<< 5) + SQUARE_C_W'(l2_odd_q[0]);

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      l2_u_triple[a] = (U_TRIPLE_W'(l2_u_q[a]) <<< 1) + U_TRIPLE_W'(l2_u_q[a]);
    end
  end

  logic l3_valid_q;
  carried_t l3_set_q;
  logic signed [SQUARE_C_W-1:0] l3_square_c_q[NUM_HALF];
  logic signed [U_W-1:0] l3_u_q[2];
  logic signed [U_TRIPLE_W-1:0] l3_u_triple_q[2];
  logic [1:0][NUM_POINTS-1:0][3:0] l3_point_q;
  logic signed [TOTAL_W-1:0] l3_common_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_valid_q <= 1'b0;
    end else begin
      l3_valid_q <= l2_valid_q && !kill_ctx[l2_set_q.ctx];
    end
  end

  always_ff @(posedge clk) begin
    l3_set_q <= l2_set_q;
    l3_square_c_q <= l2_square_c;
    l3_u_q <= l2_u_q;
    l3_u_triple_q <= l2_u_triple;
    l3_point_q <= l2_point;
    l3_common_q <= l2_common;
  end

  // L3 POINT COSTS
  // G(n) = c v^2 - 2 u v, the cost F(n) less b^2, with |v| = 2i + 1. For v > 0 both linear
  // terms are inverted and their two carries added apart, so each sum below stays one adder
  // tree.
  logic signed [COST_W-1:0] l3_square[2][NUM_POINTS];
  logic signed [COST_W-1:0] l3_low[2][NUM_POINTS];  // 2u or 6u
  logic signed [COST_W-1:0] l3_high[2][NUM_POINTS];  // 8u times 0 .. 3
  logic signed [COST_W-1:0] l3_carry[2][NUM_POINTS];
  logic signed [COST_W-1:0] l3_best_cost;  // imaginary axis
  logic [TOTAL_W-1:0] l3_flip_cost[2][4][2];  // carry-save
  logic [3:0] l3_half_points;

  assign l3_half_points = 4'(axis_points(l3_set_q.level_mods[0]) >> 1);

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < NUM_POINTS; p++) begin
        logic [3:0] index;
        logic negative;
        logic [2:0] half;
        logic signed [COST_W-1:0] low;
        logic signed [COST_W-1:0] high;
        logic signed [COST_W-1:0] invert;
        index = l3_point_q[a][p];
        negative = index < l3_half_points;
        half = 3'(negative ? l3_half_points - 4'd1 - index : index - l3_half_points);
        low = half[0] ? COST_W'(l3_u_triple_q[a]) : COST_W'(l3_u_q[a]);
        case (half[2:1])
          2'd0: high = '0;
          2'd1: high = COST_W'(l3_u_q[a]);
          2'd2: high = COST_W'(l3_u_q[a]) <<< 1;
          default: high = COST_W'(l3_u_triple_q[a]);
        endcase
        invert = negative ? '0 : '1;
        l3_square[a][p] = COST_W'(l3_square_c_q[half]);
        l3_low[a][p] = (low <<< 1) ^ invert;
        l3_high[a][p] = (high <<< 3) ^ invert;
        l3_carry[a][p] = negative ? '0 : COST_W'(2);
      end
    end
  end

  // The flip costs go to L4 in carry-save form and are resolved by the sum with the partial
  // term. Both halves are widened to the sum width first, so they wrap as the sum does.
  assign l3_best_cost = l3_square[1][0] + l3_low[1][0] + l3_high[1][0] + l3_carry[1][0];

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int j = 0; j < 4; j++) begin
        logic [1:0][TOTAL_W-1:0] first;
        first = compress(TOTAL_W'(l3_square[a][j+1]), TOTAL_W'(l3_low[a][j+1]),
                         TOTAL_W'(l3_high[a][j+1]));
        {l3_flip_cost[a][j][1], l3_flip_cost[a][j][0]} =
            compress(first[0], first[1], TOTAL_W'(l3_carry[a][j+1]));
      end
    end
  end

  // L3 TERMS AGAINST LAMBDA_ML
  // The sums carry lambda_ML at the LSB 2^-24, so each value relative to it has the same
  // floor as the metric. Each axis gets b^2 + 256 (PED - bias sum) + 128 less lambda_ML
  // with the cost of its own best point added.
  logic signed [MET_W-1:0] l3_lambda_ml;
  logic signed [TOTAL_W-1:0] l3_ml_scaled;
  logic signed [TOTAL_W-1:0] l3_partial[2];
  logic signed [RADIUS_W-1:0] l3_radius_less_ml;
  logic signed [RADIUS_W-1:0] l3_max_less_ml;
  logic [MAX_LAYERS-1:0][1:0][3:0] l3_labels;

  assign state_ctx = l3_set_q.ctx;
  assign l3_lambda_ml = state_lambda_ml;
  assign l3_ml_scaled = TOTAL_W'(l3_lambda_ml) <<< 8;
  assign l3_radius_less_ml = RADIUS_W'(l3_set_q.radius) - RADIUS_W'(l3_lambda_ml);
  assign l3_max_less_ml = PED_LIMIT - RADIUS_W'(l3_lambda_ml);

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      l3_partial[a] = l3_common_q - l3_ml_scaled + TOTAL_W'(l3_square[a][0]) +
          TOTAL_W'(l3_low[a][0]) + TOTAL_W'(l3_high[a][0]) + TOTAL_W'(l3_carry[a][0]);
    end
  end

  always_comb begin
    l3_labels = l3_set_q.labels;
    l3_labels[0][0] = to_gray(l3_point_q[0][0]);
    l3_labels[0][1] = to_gray(l3_point_q[1][0]);
  end

  logic l4_valid_q;
  logic [CTX_LOCAL_W-1:0] l4_ctx_q;
  mod_e [MAX_LAYERS-1:0] l4_level_mods_q;
  logic [MAX_BITS-1:0] l4_used_q;
  logic [PED_W-1:0] l4_clip_q;
  logic [MAX_LAYERS-1:0][1:0][3:0] l4_labels_q;
  logic signed [TOTAL_W-1:0] l4_partial_q[2];
  logic signed [COST_W-1:0] l4_best_cost_q;  // imaginary axis
  logic [TOTAL_W-1:0] l4_flip_cost_q[2][4][2];
  logic signed [RADIUS_W-1:0] l4_radius_less_ml_q;
  logic signed [MET_W-1:0] l4_lambda_ml_q;
  logic signed [RADIUS_W-1:0] l4_max_less_ml_q;
  logic l4_radius_covers_q;  // radius at or above PED_MAX

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l4_valid_q <= 1'b0;
    end else begin
      l4_valid_q <= l3_valid_q && !kill_ctx[l3_set_q.ctx];
    end
  end

  always_ff @(posedge clk) begin
    l4_ctx_q <= l3_set_q.ctx;
    l4_level_mods_q <= l3_set_q.level_mods;
    l4_used_q <= l3_set_q.used;
    l4_clip_q <= l3_set_q.clip;
    l4_labels_q <= l3_labels;
    l4_partial_q <= l3_partial;
    l4_best_cost_q <= l3_best_cost;
    l4_flip_cost_q <= l3_flip_cost;
    l4_radius_less_ml_q <= l3_radius_less_ml;
    l4_lambda_ml_q <= l3_lambda_ml;
    l4_max_less_ml_q <= l3_max_less_ml;
    l4_radius_covers_q <= RADIUS_W'(l3_set_q.radius) >= PED_LIMIT;
  end

  // L4 METRIC SUMS
  // Best leaf from both best points, flip k = 4a + j from the flip point of axis a and the
  // best point of the other axis. Each sum is floored to the metric LSB.
  logic signed [TOTAL_W-1:0] l4_best_absolute;
  logic signed [TOTAL_W-1:0] l4_best_relative;
  logic signed [TOTAL_W-1:0] l4_best_relative_clip;
  logic signed [TOTAL_W-1:0] l4_flip_relative[8];

  assign l4_best_relative = l4_partial_q[0] + TOTAL_W'(l4_best_cost_q);
  assign l4_best_absolute = l4_partial_q[0] + TOTAL_W'(l4_best_cost_q) +
      (TOTAL_W'(l4_lambda_ml_q) <<< 8);
  assign l4_best_relative_clip = l4_partial_q[0] + TOTAL_W'(l4_best_cost_q) +
      (TOTAL_W'({1'b0, l4_clip_q}) <<< 8);

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int j = 0; j < 4; j++) begin
        l4_flip_relative[4*a+j] = l4_partial_q[1-a] + $signed(l4_flip_cost_q[a][j][0]) +
            $signed(l4_flip_cost_q[a][j][1]);
      end
    end
  end

  // L4 MERGE TERMS
  // With x the best sum and M the old lambda_ML, lambda* = min(PED_MAX, x) and every
  // relative value is a minimum of the floored sums, which keeps PED_MAX in each of them.
  logic signed [REL_W-1:0] l4_best;
  logic signed [REL_W-1:0] l4_best_less_ml;
  logic signed [REL_W-1:0] l4_best_less_ml_clip;
  logic signed [REL_W-1:0] l4_max_less_ml;
  logic signed [RADIUS_W-1:0] l4_max_less_ml_clip;
  logic l4_best_lower;  // best offset below the PED_MAX offset
  logic signed [REL_W-1:0] l4_clip;
  logic signed [MET_W-1:0] l4_lambda;
  logic signed [REL_W-1:0] l4_radius;
  logic l4_accept;
  leafset_merge_t l4_resolved;

  assign l4_best = REL_W'(l4_best_absolute >>> 8);
  assign l4_best_less_ml = REL_W'(l4_best_relative >>> 8);
  assign l4_best_less_ml_clip = REL_W'(l4_best_relative_clip >>> 8);
  assign l4_max_less_ml = REL_W'(l4_max_less_ml_q);
  assign l4_max_less_ml_clip = l4_max_less_ml_q + RADIUS_W'({1'b0, l4_clip_q});
  assign l4_best_lower = l4_best_less_ml < l4_max_less_ml;
  assign l4_clip = REL_W'({1'b0, l4_clip_q});
  assign l4_lambda = (l4_best > $signed(
      REL_W'({1'b0, PED_MAX})
  )) ? MET_W'({1'b0, PED_MAX}) : MET_W'(l4_best);
  assign l4_radius = REL_W'(l4_radius_less_ml_q);
  assign l4_accept = (l4_best_less_ml <= l4_radius) || l4_radius_covers_q;

  always_comb begin
    l4_resolved.ctx = l4_ctx_q;
    l4_resolved.labels = l4_labels_q;
    l4_resolved.level_mods = l4_level_mods_q;
    l4_resolved.used = l4_used_q;
    l4_resolved.clip = l4_clip_q;
    l4_resolved.new_ml = (l4_max_less_ml < 0) || (l4_best_less_ml < 0);
    l4_resolved.lambda_ml = l4_resolved.new_ml ? l4_lambda : l4_lambda_ml_q;
    // The floor of (255 - x) / 256 is minus the floor of x / 256, so lambda_ML less the best
    // metric is the negated offset. Both clip terms add the same clip, so the offsets
    // without it order them.
    l4_resolved.shift = l4_best_lower ? -RADIUS_W'(l4_best_less_ml) : -RADIUS_W'(l4_max_less_ml);
    l4_resolved.replace_threshold = l4_best_lower ? RADIUS_W'(l4_best_less_ml_clip) :
        l4_max_less_ml_clip;
    l4_resolved.keep_cap = PED_W'(minimum3(l4_max_less_ml, l4_best_less_ml, l4_clip));
    for (int k = 0; k < 8; k++) begin
      logic signed [REL_W-1:0] flip_less_ml;
      flip_less_ml = REL_W'(l4_flip_relative[k] >>> 8);
      l4_resolved.replace_threshold_flip[k] =
          minimum3(l4_max_less_ml, flip_less_ml, l4_best_less_ml_clip);
      l4_resolved.keep_cap_flip[k] = PED_W'(minimum3(l4_max_less_ml, flip_less_ml, l4_clip));
      l4_resolved.flip_over[k] = (flip_less_ml > l4_radius) && !l4_radius_covers_q;
    end
  end

  // L4 OUTPUT REGISTER
  // A set whose best leaf is above the radius is dropped here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_valid <= 1'b0;
    end else begin
      resolved_valid <= l4_valid_q && l4_accept && !kill_ctx[l4_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    resolved <= l4_resolved;
  end

endmodule
