// Port shell of asd_dispatch_queue, written by syn/shell/gen_shell.py from syn/sub/asd_dispatch_queue.f.
/* verilator lint_off UNUSEDPARAM */
module asd_dispatch_queue
  import asd_pkg::*;
#(
    parameter  int DEPTH   = READY_QUEUE_DEPTH,
    parameter  int MAP_W   = $clog2(READY_QUEUE_DEPTH),  // reduced only for proofs
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic in_valid,
    input job_t in_job,

    input logic    cut_valid,
    input re_seq_t cut_seq,

    output logic out_valid,
    output job_t out_job,
    input  logic out_pop,

    output logic [COUNT_W-1:0] count
);
  /* verilator lint_on UNUSEDPARAM */

  logic [690:0] in_bits;
  logic [671:0] out_bits;

  assign in_bits = {>>{clear, in_valid, in_job, cut_valid, cut_seq, out_pop}};
  assign{>>{out_valid, out_job}} = out_bits;
  assign count = '0;  // not read by the parent

  asd_shell_fold #(
      .IN_W (691),
      .OUT_W(672),
      .RESET(1'b1)
  ) u_fold (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
