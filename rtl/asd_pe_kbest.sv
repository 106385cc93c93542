// K-best survivor and candidate lists of the four contexts of a PE.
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

    // SURVIVOR READS BY STAGE
    input  logic    [CTX_LOCAL_W-1:0]           s1_ctx,
    input  logic    [    INDEX_W-1:0]           s1_parent,
    output b_cplx_t [ MAX_LAYERS-2:0]           s1_psum,
    input  logic    [CTX_LOCAL_W-1:0]           s2_ctx,
    input  logic    [    INDEX_W-1:0]           s2_parent,
    output b_cplx_t [ MAX_LAYERS-2:0]           s2_psum,
    input  logic    [CTX_LOCAL_W-1:0]           s3_ctx,
    input  logic    [    INDEX_W-1:0]           s3_parent,
    output b_cplx_t [ MAX_LAYERS-2:0]           s3_psum,
    output logic    [ BIAS_SUM_W-1:0]           s3_bias_sum,
    output logic    [ MAX_LAYERS-1:0][1:0][3:0] s3_labels,
    input  logic    [CTX_LOCAL_W-1:0]           s4_ctx,
    input  logic    [    INDEX_W-1:0]           s4_parent,
    output logic    [      PED_W-1:0]           s4_ped,
    output logic    [ MAX_LAYERS-1:0][1:0][3:0] s4_labels,

    // CANDIDATE BOUND FOR S3
    output logic               s3_cand_full,
    output logic [  PED_W-1:0] s3_cand_last_ped,
    input  logic [        3:0] s3_k,
    // COUNTS FOR S4
    output logic [COUNT_W-1:0] s4_survivor_count,

    // INSERT AND LEVEL SWAP FROM S4
    input logic            insert_valid,
    input survivor_t       insert_entry,
    input logic      [3:0] insert_k,
    input logic            swap_valid
);

  // Packed, so that the lists stay flops rather than an inferred memory
  survivor_t [CTX_PER_PE-1:0][1:0][KBEST_MAX-1:0] list_q;
  logic [CTX_PER_PE-1:0] select_q;  // which list holds the survivors
  logic [COUNT_W-1:0] survivor_count_q[CTX_PER_PE];
  logic [COUNT_W-1:0] cand_count_q[CTX_PER_PE];

  // READS
  assign s1_psum = list_q[s1_ctx][select_q[s1_ctx]][s1_parent].psum;
  assign s2_psum = list_q[s2_ctx][select_q[s2_ctx]][s2_parent].psum;
  assign s3_psum = list_q[s3_ctx][select_q[s3_ctx]][s3_parent].psum;
  assign s3_bias_sum = list_q[s3_ctx][select_q[s3_ctx]][s3_parent].bias_sum;
  assign s3_labels = list_q[s3_ctx][select_q[s3_ctx]][s3_parent].labels;
  assign s4_ped = list_q[s4_ctx][select_q[s4_ctx]][s4_parent].ped;
  assign s4_labels = list_q[s4_ctx][select_q[s4_ctx]][s4_parent].labels;
  assign s4_survivor_count = survivor_count_q[s4_ctx];

  logic [INDEX_W-1:0] s3_last_index;
  assign s3_last_index = INDEX_W'(s3_k - 4'd1);
  assign s3_cand_full = (cand_count_q[s3_ctx] == COUNT_W'(s3_k));
  assign s3_cand_last_ped = list_q[s3_ctx][!select_q[s3_ctx]][s3_last_index].ped;

  // SORTED INSERT
  // The new entry goes after every entry with an equal or lower PED, and the
  // entries behind it move down one place, dropping the K-th.
  survivor_t cand_current[KBEST_MAX];
  survivor_t cand_next[KBEST_MAX];
  logic [COUNT_W-1:0] cand_count_next;

  always_comb begin
    logic [KBEST_MAX-1:0] after;
    for (int e = 0; e < KBEST_MAX; e++) begin
      cand_current[e] = list_q[s4_ctx][!select_q[s4_ctx]][e];
      after[e] = (COUNT_W'(e) < cand_count_q[s4_ctx]) && (cand_current[e].ped > insert_entry.ped);
    end
    for (int e = 0; e < KBEST_MAX; e++) begin
      if (e > 0 && after[e-1]) begin
        cand_next[e] = cand_current[e-1];
      end else if (after[e] || COUNT_W'(e) == cand_count_q[s4_ctx]) begin
        cand_next[e] = insert_entry;
      end else begin
        cand_next[e] = cand_current[e];
      end
    end
    if (cand_count_q[s4_ctx] == COUNT_W'(insert_k)) begin
      cand_count_next = cand_count_q[s4_ctx];
    end else begin
      cand_count_next = cand_count_q[s4_ctx] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      for (int e = 0; e < KBEST_MAX; e++) begin
        list_q[s4_ctx][!select_q[s4_ctx]][e] <= cand_next[e];
      end
    end
  end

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
        end else if (s4_ctx == CTX_LOCAL_W'(c) && (insert_valid || swap_valid)) begin
          if (swap_valid) begin
            select_q[c] <= !select_q[c];
            survivor_count_q[c] <= insert_valid ? cand_count_next : cand_count_q[c];
            cand_count_q[c] <= '0;
          end else begin
            cand_count_q[c] <= cand_count_next;
          end
        end
      end
    end
  end

endmodule
