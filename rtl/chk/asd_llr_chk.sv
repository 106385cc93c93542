// Bound checker for asd_llr: fixed latency and word shape.
module asd_llr_chk
  import asd_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      pe_llr_result_valid,
    input logic      pe_llr_result_ready,
    // Only the sequence numbers and the word shape are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t   pe_llr_result,
    input logic      llr_egr_word_valid,
    input llr_word_t llr_egr_word
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int LATENCY = 4;
  localparam int BYTES = AXI_DATA_W / 8;

  logic [BYTES-1:0][LLR_W-1:0] data_bytes;
  logic [BYTES-1:0] unused_bytes_nonzero;

  assign data_bytes = llr_egr_word.data;

  always_comb begin
    for (int n = 0; n < BYTES; n++) begin
      unused_bytes_nonzero[n] = !llr_egr_word.keep[n] && (data_bytes[n] != '0);
    end
  end

  // Assertions are disabled in reset, which Verilator reads as a synchronous use of the
  // asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // LATENCY
  a_word_follows_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    pe_llr_result_valid && pe_llr_result_ready |-> ##LATENCY llr_egr_word_valid);

  a_word_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) llr_egr_word_valid |-> $past(
      pe_llr_result_valid && pe_llr_result_ready, LATENCY
  ));

  a_seq_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid |-> llr_egr_word.seq == $past(
      pe_llr_result.seq, LATENCY
  ));

  // WORD SHAPE
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid |-> (llr_egr_word.keep & (llr_egr_word.keep + 1'b1)) == '0);

  a_unused_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid |-> unused_bytes_nonzero == '0);

  a_erasure_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_egr_word_valid && llr_egr_word.erasure |-> llr_egr_word.data == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
