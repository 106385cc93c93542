// Bound checker for asd_chan_store: reset release, write buffer, read spacing and claims.
module asd_chan_store_chk
  import asd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       delayed_rst_n,
    input logic       qr_store_valid,
    input logic       write_buffer_valid_q,
    input logic       write_drain,
    input logic       write_conflict,
    input logic       write_commit,
    input logic       claim_valid,
    input logic       fetch_store_claim_valid,
    input logic       fetch_store_claim_bank,
    input logic [1:0] store_fetch_bank_busy,
    input logic [1:0] bank_busy_now,
    input logic       rot_store_rd_valid,
    input logic       write_buffer_bank
);

  /* verilator lint_off SYNCASYNCNET */

  // RESET RELEASE
  // The group valid bits and the load shapes leave reset a cycle after rst_n. That is exact
  // only while no registered claim or group write reaches them on the release cycle.
  a_quiet_on_delayed_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !delayed_rst_n |-> !claim_valid && !write_commit);

  // WRITE BUFFER
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    qr_store_valid |-> !write_buffer_valid_q || write_drain);

  a_write_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_buffer_valid_q && !write_drain |=> write_drain);

  a_conflict_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_conflict |-> rot_store_rd_valid);

  // READS AND CLAIMS
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rot_store_rd_valid |=> !rot_store_rd_valid);

  a_claim_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_store_claim_valid |-> !store_fetch_bank_busy[fetch_store_claim_bank]);

  a_claim_not_busy_now :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_store_claim_valid |-> !bank_busy_now[fetch_store_claim_bank]);

  a_claim_not_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_store_claim_valid && write_buffer_valid_q |->
        write_buffer_bank != fetch_store_claim_bank);

  /* verilator lint_on SYNCASYNCNET */

endmodule
