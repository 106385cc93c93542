// Sorted K-best survivor and candidate lists of the four contexts, as node slots.
module asd_pe_kbest
  import asd_pkg::*;
  import asd_pe_pkg::*;
#(
    localparam int INDEX_W = $clog2(KBEST_MAX),
    localparam int COUNT_W = $clog2(KBEST_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   init_valid,
    input logic [CTX_LOCAL_W-1:0] init_ctx,

    // CANDIDATE BOUND FOR S3
    input  logic [CTX_LOCAL_W-1:0] s3_ctx,
    input  logic [            3:0] s3_k,
    output logic                   s3_cand_full,
    output logic [      PED_W-1:0] s3_cand_last_ped,

    // LISTS OF THE S4 CONTEXT
    input  logic [CTX_LOCAL_W-1:0] s4_ctx,
    input  logic [    INDEX_W-1:0] s4_parent,
    input  logic [            3:0] s4_k,
    output logic [    COUNT_W-1:0] s4_survivor_count,
    output logic                   s4_select,           // node list that holds the survivors
    output logic [    INDEX_W-1:0] s4_parent_slot,
    output logic [    INDEX_W-1:0] s4_next_parent_slot,

    // INSERT AND LEVEL SWAP FROM S4
    input  logic               insert_valid,
    input  logic [  PED_W-1:0] insert_ped,
    output logic [INDEX_W-1:0] insert_slot,   // node slot that takes the new candidate
    output logic [INDEX_W-1:0] head_slot,     // first candidate after this visit
    input  logic               swap_valid,
    input  logic [LEVEL_W-1:0] swap_level,

    // BASE NODES OF COMPLETION
    // The first survivor of every level stays in its slot to the end of the
    // search, because candidates of level 1 are never stored.
    input  logic [LEVEL_W-1:0] base_level,
    output logic               base_list,
    output logic [INDEX_W-1:0] base_slot,
    input  logic [LEVEL_W-1:0] top_level,
    output logic               path_list,   // free slot for the nodes of a completion path
    output logic [INDEX_W-1:0] path_slot
);

  logic [CTX_PER_PE-1:0] select_q;
  logic [COUNT_W-1:0] survivor_count_q[CTX_PER_PE];
  logic [COUNT_W-1:0] cand_count_q[CTX_PER_PE];
  logic [INDEX_W-1:0] survivor_slot_q[CTX_PER_PE][KBEST_MAX];
  logic [INDEX_W-1:0] cand_slot_q[CTX_PER_PE][KBEST_MAX];
  logic [PED_W-1:0] cand_ped_q[CTX_PER_PE][KBEST_MAX];

  // S3 BOUND
  assign s3_cand_full = (cand_count_q[s3_ctx] == COUNT_W'(s3_k));
  assign s3_cand_last_ped = cand_ped_q[s3_ctx][INDEX_W'(s3_k-4'd1)];

  // S4 READS
  assign s4_survivor_count = survivor_count_q[s4_ctx];
  assign s4_select = select_q[s4_ctx];
  assign s4_parent_slot = survivor_slot_q[s4_ctx][s4_parent];
  assign s4_next_parent_slot = survivor_slot_q[s4_ctx][s4_parent+1'b1];

  // SORTED INSERT
  // The new candidate goes after every candidate with an equal or lower PED,
  // and the ones behind it move down one place. A full list drops its last
  // candidate, whose node slot the new one takes.
  logic [COUNT_W-1:0] cand_count;
  logic [INDEX_W-1:0] cand_slot_next[KBEST_MAX];
  logic [PED_W-1:0] cand_ped_next[KBEST_MAX];
  logic [COUNT_W-1:0] cand_count_next;
  logic cand_full;

  assign cand_count = cand_count_q[s4_ctx];
  assign cand_full = (cand_count == COUNT_W'(s4_k));
  assign insert_slot = cand_full ? cand_slot_q[s4_ctx][INDEX_W'(s4_k-4'd1)] : INDEX_W'(cand_count);
  assign cand_count_next = cand_full ? cand_count : cand_count + 1'b1;

  always_comb begin
    logic [KBEST_MAX-1:0] after;
    for (int e = 0; e < KBEST_MAX; e++) begin
      after[e] = (COUNT_W'(e) < cand_count) && (cand_ped_q[s4_ctx][e] > insert_ped);
    end
    for (int e = 0; e < KBEST_MAX; e++) begin
      if (e > 0 && after[e-1]) begin
        cand_slot_next[e] = cand_slot_q[s4_ctx][e-1];
        cand_ped_next[e]  = cand_ped_q[s4_ctx][e-1];
      end else if (after[e] || COUNT_W'(e) == cand_count) begin
        cand_slot_next[e] = insert_slot;
        cand_ped_next[e]  = insert_ped;
      end else begin
        cand_slot_next[e] = cand_slot_q[s4_ctx][e];
        cand_ped_next[e]  = cand_ped_q[s4_ctx][e];
      end
    end
  end

  assign head_slot = insert_valid ? cand_slot_next[0] : cand_slot_q[s4_ctx][0];

  // LIST UPDATE
  // The slot and PED lists hold data only, qualified by the counts.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (s4_ctx == CTX_LOCAL_W'(c)) begin
        if (swap_valid) begin
          survivor_slot_q[c] <= insert_valid ? cand_slot_next : cand_slot_q[c];
        end else if (insert_valid) begin
          cand_slot_q[c] <= cand_slot_next;
          cand_ped_q[c]  <= cand_ped_next;
        end
      end
    end
  end

  // BASE NODES
  logic [MAX_LAYERS-1:0] base_list_q[CTX_PER_PE];
  logic [INDEX_W-1:0] base_slot_q[CTX_PER_PE][MAX_LAYERS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (s4_ctx == CTX_LOCAL_W'(c) && swap_valid) begin
        base_list_q[c][swap_level] <= !select_q[c];
        base_slot_q[c][swap_level] <= head_slot;
      end
    end
  end

  assign base_list = base_list_q[s4_ctx][base_level];
  assign base_slot = base_slot_q[s4_ctx][base_level];
  assign path_list = base_list_q[s4_ctx][top_level];
  assign path_slot = base_slot_q[s4_ctx][top_level] ^ INDEX_W'(1);

  // COUNTS AND LIST SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      for (int c = 0; c < CTX_PER_PE; c++) begin
        survivor_count_q[c] <= '0;
        cand_count_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CTX_PER_PE; c++) begin
        if (init_valid && init_ctx == CTX_LOCAL_W'(c)) begin
          survivor_count_q[c] <= COUNT_W'(1);
          cand_count_q[c] <= '0;
        end else if (s4_ctx == CTX_LOCAL_W'(c) && swap_valid) begin
          select_q[c] <= !select_q[c];
          survivor_count_q[c] <= insert_valid ? cand_count_next : cand_count;
          cand_count_q[c] <= '0;
        end else if (s4_ctx == CTX_LOCAL_W'(c) && insert_valid) begin
          cand_count_q[c] <= cand_count_next;
        end
      end
    end
  end

endmodule
