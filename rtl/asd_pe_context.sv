// Search state of the four contexts of a PE.
module asd_pe_context
  import asd_pkg::*;
  import asd_pe_pkg::*;
#(
    localparam int KBEST_INDEX_W = $clog2(KBEST_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic [CTX_LOCAL_W-1:0] phase,

    // START AND KILL
    input logic                   start_valid,
    input logic [CTX_LOCAL_W-1:0] start_ctx,
    input logic [            2:0] start_layers,
    input logic [ CTX_PER_PE-1:0] kill,

    // S4 VISIT
    input logic                          s4_live,
    input logic        [CTX_LOCAL_W-1:0] s4_ctx,
    input logic        [    LEVEL_W-1:0] s4_level,
    input move_e                         s4_move,
    input logic        [     NODE_W-1:0] s4_nodes_next,
    input level_enum_t                   s4_enum        [MAX_LAYERS],
    input level_enum_t                   s4_stay_enum,
    input logic        [    LEVEL_W-1:0] s4_ascend_level,
    input level_enum_t                   s4_ascend_enum,

    // RESULT LOAD
    input logic                   result_load,
    input logic [CTX_LOCAL_W-1:0] result_ctx,

    // STATE
    output logic [CTX_PER_PE-1:0] busy,
    output logic [CTX_PER_PE-1:0] done,  // holds its result until the result register loads it
    output logic s1_searching,  // context in S1, the one of this phase
    output logic [LEVEL_W-1:0] s1_level,
    output logic s1_first,
    output label_t s1_child_re,  // enumerator's next child
    output label_t s1_child_im,
    output logic [NODE_W-1:0] s4_nodes,
    output logic [KBEST_INDEX_W-1:0] s4_parent,  // K-best survivor being expanded
    output level_enum_t s4_enums[MAX_LAYERS],
    output logic [NODE_W-1:0] result_nodes
);

  typedef enum logic [2:0] {
    CTX_IDLE   = 3'd0,
    CTX_SEARCH = 3'd1,
    CTX_WAIT   = 3'd2,
    CTX_FINISH = 3'd3,
    CTX_DONE   = 3'd4
  } ctx_state_e;

  ctx_state_e ctx_state_q[CTX_PER_PE];
  logic [LEVEL_W-1:0] level_q[CTX_PER_PE];
  logic first_q[CTX_PER_PE];
  logic [NODE_W-1:0] nodes_q[CTX_PER_PE];
  level_enum_t enum_q[CTX_PER_PE][MAX_LAYERS];
  logic [KBEST_INDEX_W-1:0] parent_q[CTX_PER_PE];

  // STATE UPDATE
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
        if (kill[c]) begin
          ctx_state_q[c] <= CTX_IDLE;
        end else if (start_valid && start_ctx == CTX_LOCAL_W'(c)) begin
          ctx_state_q[c] <= CTX_SEARCH;
          level_q[c] <= LEVEL_W'(start_layers - 3'd1);
          first_q[c] <= 1'b1;
          nodes_q[c] <= '0;
          parent_q[c] <= '0;
        end else if (s4_live && s4_ctx == CTX_LOCAL_W'(c)) begin
          nodes_q[c] <= s4_nodes_next;
          case (s4_move)
            MOVE_DESCEND: begin
              level_q[c] <= s4_level - 2'd1;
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
              level_q[c]  <= s4_level - 2'd1;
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
          ctx_state_q[c] <= CTX_DONE;
        end else if (result_load && result_ctx == CTX_LOCAL_W'(c)) begin
          ctx_state_q[c] <= CTX_IDLE;
        end
      end
    end
  end

  // LEVEL ENUMERATORS
  always_ff @(posedge clk) begin
    if (s4_live) begin
      case (s4_move)
        MOVE_DESCEND: begin
          enum_q[s4_ctx][s4_level] <= s4_enum[s4_level];
        end
        MOVE_STAY: begin
          enum_q[s4_ctx][s4_level] <= s4_stay_enum;
        end
        MOVE_ASCEND: begin
          enum_q[s4_ctx][s4_ascend_level] <= s4_ascend_enum;
        end
        default: begin
        end
      endcase
    end
  end

  // OUTPUTS
  always_comb begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      busy[c] = (ctx_state_q[c] != CTX_IDLE);
      done[c] = (ctx_state_q[c] == CTX_DONE);
    end
  end

  assign s1_searching = (ctx_state_q[phase] == CTX_SEARCH);
  assign s1_level = level_q[phase];
  assign s1_first = first_q[phase];
  assign s1_child_re = enum_q[phase][s1_level].sym_re;
  assign s1_child_im = enum_q[phase][s1_level].sym_im;
  assign s4_nodes = nodes_q[s4_ctx];
  assign s4_parent = parent_q[s4_ctx];
  assign s4_enums = enum_q[s4_ctx];
  assign result_nodes = nodes_q[result_ctx];

endmodule
