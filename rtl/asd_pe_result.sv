// Result register of a search PE, loaded from its finished contexts in round robin.
module asd_pe_result
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FINISHED CONTEXTS
    input  logic [ CTX_PER_PE-1:0] finished,  // holds a result that is not dropped on this cycle
    output logic                   load,
    output logic [CTX_LOCAL_W-1:0] load_ctx,

    // STATE OF THE CONTEXT BEING LOADED
    input job_head_t                                   head,
    input logic      [    NODE_W-1:0]                  nodes,
    input logic      [MAX_LAYERS-1:0][       1:0][3:0] x_ml,
    input logic      [  MAX_BITS-1:0][DIFF_W-1:0]      diff,
    input logic                                        erasure,

    // RESULT REGISTER
    input  logic    drop,  // the held result matches a flush or an abort
    output logic    result_valid,
    input  logic    result_ready,
    output result_t result
);

  logic [CTX_LOCAL_W-1:0] last_q;
  logic valid_q;
  result_t result_q;
  logic free;
  result_t formed;

  // ROUND ROBIN
  // The first finished context after the one loaded last, else the lowest. It is written here
  // rather than through the array's round-robin function, because the flush-to-result path
  // through it mapped 0.06 ns slower that way.
  always_comb begin
    logic [CTX_PER_PE-1:0] after;
    logic [CTX_PER_PE-1:0] candidates;
    for (int c = 0; c < CTX_PER_PE; c++) begin
      after[c] = finished[c] && (c > int'(last_q));
    end
    candidates = (after != '0) ? after : finished;
    load_ctx   = '0;
    for (int c = CTX_PER_PE - 1; c >= 0; c--) begin
      if (candidates[c]) begin
        load_ctx = CTX_LOCAL_W'(c);
      end
    end
  end

  assign free = !valid_q || result_ready || drop;
  assign load = free && (finished != '0);

  // FORMATION
  always_comb begin
    int unsigned bits;
    bits = 0;
    formed = '0;
    formed.seq = head.seq;
    formed.tag = head.tag;
    formed.k = head.k;
    formed.erasure = erasure;
    formed.layers = head.layers;
    formed.level_mods = head.level_mods;
    formed.nodes = nodes;
    formed.inv_noise = head.inv_noise;
    formed.perm = head.perm;
    if (!erasure) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (l < int'(head.layers)) begin
          bits = bits_per_axis(head.level_mods[l]);
          formed.x_ml[l][0] = to_index(x_ml[l][0]);
          formed.x_ml[l][1] = to_index(x_ml[l][1]);
          for (int a = 0; a < 2; a++) begin
            for (int j = 0; j < 4; j++) begin
              if (j < int'(bits)) begin
                formed.diff[8*l+4*a+j] = diff[8*l+4*a+j];
              end
            end
          end
        end
      end
    end
  end

  // REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      last_q  <= CTX_LOCAL_W'(CTX_PER_PE - 1);
    end else if (load) begin
      valid_q <= 1'b1;
      last_q  <= load_ctx;
    end else if (free) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      result_q <= formed;
    end
  end

  assign result_valid = valid_q;
  assign result = result_q;

endmodule
