// Per-context job store of one search PE, read by the context in S1.
module asd_pe_job_store
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,

    input logic                        write_valid,
    input logic      [CTX_LOCAL_W-1:0] write_ctx,
    input pe_start_t                   write_data,

    input  logic      [CTX_LOCAL_W-1:0] read_ctx,             // issue phase, straight from its flop
    output loop_job_t                   s1_job,
    output job_head_t                   heads   [CTX_PER_PE],

    // LEVEL 0 OF A LEAF SET
    input  logic        [CTX_LOCAL_W-1:0] leaf_ctx,
    output logic signed [       RS_W-1:0] leaf_r00,
    output logic signed [       C0_W-1:0] leaf_c0
);

  // LARGEST BIAS PER LEVEL
  // A(l) = bias[l] * NMAX(l) with NMAX = 2 (m - 1)^2, summed into W(i) once
  // per job so that the loop only adds.
  function automatic logic [BIAS_SUM_W-1:0] level_bias_max(logic [BIAS_W-1:0] bias, mod_e mod);
    case (mod)
      MOD_QPSK:  return BIAS_SUM_W'(bias) * 2;
      MOD_QAM16: return BIAS_SUM_W'(bias) * 18;
      MOD_QAM64: return BIAS_SUM_W'(bias) * 98;
      default:   return BIAS_SUM_W'(bias) * 450;
    endcase
  endfunction

  // LOOP FIELDS
  loop_job_t entry_q[CTX_PER_PE];
  loop_job_t write_loop;

  always_comb begin
    write_loop.y = write_data.job.y;
    write_loop.r = write_data.job.r;
    write_loop.bias = write_data.job.bias;
    write_loop.bias_below[0] = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      write_loop.bias_below[l+1] = write_loop.bias_below[l] +
          level_bias_max(write_data.job.bias[l], write_data.job.level_mods[l]);
    end
    write_loop.visit.layers = write_data.job.layers;
    write_loop.visit.search_mode = write_data.search_mode;
    write_loop.visit.kbest_k = write_data.kbest_k;
    write_loop.visit.budget = write_data.budget;
    write_loop.visit.level_mods = write_data.job.level_mods;
    write_loop.visit.clip = write_data.job.clip;
  end

  // A start always names the context in S1, so the entry written here is
  // read again four cycles later and needs no forwarding.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (write_valid && write_ctx == CTX_LOCAL_W'(c)) begin
        entry_q[c] <= write_loop;
      end
    end
  end

  assign s1_job = entry_q[read_ctx];

  // LEVEL 0
  logic signed [RS_W-1:0] r00_q[CTX_PER_PE];
  logic signed [C0_W-1:0] c0_q [CTX_PER_PE];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (write_valid && write_ctx == CTX_LOCAL_W'(c)) begin
        r00_q[c] <= write_data.job.r.diag[0];
        c0_q[c]  <= write_data.job.c0;
      end
    end
  end

  assign leaf_r00 = r00_q[leaf_ctx];
  assign leaf_c0  = c0_q[leaf_ctx];

  // HEADS
  // The heads hold data only. Every reader qualifies them with the context
  // state, which is reset.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_PE; c++) begin
      if (write_valid && write_ctx == CTX_LOCAL_W'(c)) begin
        heads[c].seq <= write_data.job.seq;
        heads[c].tag <= write_data.job.tag;
        heads[c].k <= write_data.job.k;
        heads[c].layers <= write_data.job.layers;
        heads[c].level_mods <= write_data.job.level_mods;
        heads[c].inv_noise <= write_data.job.inv_noise;
        heads[c].perm <= write_data.job.perm;
      end
    end
  end

endmodule
