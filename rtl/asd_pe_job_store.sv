// Per-context job store of one search PE, turning with the issue phase.
module asd_pe_job_store
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input logic clk,

    input logic                        write_valid,  // start of the context in S1 on this cycle
    input logic      [CTX_LOCAL_W-1:0] write_ctx,
    input pe_start_t                   write_data,

    output loop_job_t s1_job,  // job of the context in S1
    output job_head_t heads[CTX_PER_PE]
);

  // LOOP FIELDS
  // Entry k holds the job of the context that reaches S1 k cycles later, so
  // S1 reads entry 0 without a multiplexer and a start, which always names
  // the context in S1, enters at the back.
  loop_job_t ring_q[CTX_PER_PE];
  loop_job_t write_loop;

  always_comb begin
    write_loop.y = write_data.job.y;
    write_loop.r = write_data.job.r;
    write_loop.bias = write_data.job.bias;
    write_loop.widen = write_data.job.widen;
    write_loop.visit.layers = write_data.job.layers;
    write_loop.visit.search_mode = write_data.search_mode;
    write_loop.visit.kbest_k = write_data.kbest_k;
    write_loop.visit.budget = write_data.budget;
    write_loop.visit.level_mods = write_data.job.level_mods;
    write_loop.visit.clip = write_data.job.clip;
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < CTX_PER_PE - 1; k++) begin
      ring_q[k] <= ring_q[k+1];
    end
    ring_q[CTX_PER_PE-1] <= write_valid ? write_loop : ring_q[0];
  end

  assign s1_job = ring_q[0];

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
