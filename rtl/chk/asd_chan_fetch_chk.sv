// Bound checker for asd_chan_fetch: AXI read rules, burst limits, credits and the QR handshake.
module asd_chan_fetch_chk
  import asd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axi_ch_arvalid,
    input logic                  m_axi_ch_arready,
    input logic   [  ADDR_W-1:0] m_axi_ch_araddr,
    input logic   [         7:0] m_axi_ch_arlen,
    input logic                  m_axi_ch_rlast,
    input logic   [AXI_ID_W-1:0] m_axi_ch_rid,
    input logic                  fetch_qr_valid,
    input logic                  qr_fetch_ready,
    input qr_in_t                fetch_qr_group,
    input logic                  quiet_done,
    input logic   [         3:0] outstanding_q,
    input logic                  beat_arrive,
    input logic                  beat_last,
    input logic   [         7:0] reserved_q,
    input logic   [         7:0] buffer_count,
    input logic                  claim,
    input logic                  claim_bank,
    input logic   [         1:0] claimable
);

  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  /* verilator lint_off SYNCASYNCNET */

  // ADDRESS CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ch_arvalid && !m_axi_ch_arready |=>
        m_axi_ch_arvalid && $stable(
      m_axi_ch_araddr
  ) && $stable(
      m_axi_ch_arlen
  ));

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ch_arvalid |-> m_axi_ch_arlen <= 8'd15);

  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ch_arvalid |-> m_axi_ch_araddr[4:0] == '0);

  a_no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ch_arvalid |->
        32'(m_axi_ch_araddr[11:0]) + (32'(m_axi_ch_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  a_quiet_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_ch_arvalid |-> quiet_done);

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 4'd8);

  // READ CHANNEL
  a_last_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) beat_arrive |-> m_axi_ch_rlast == beat_last);

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n) beat_arrive |-> m_axi_ch_rid == '0);

  // BEAT BUFFER CREDIT
  a_reserved_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= 8'd128);

  a_credit_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_q == '0 && buffer_count == '0 |-> reserved_q == '0);

  a_buffer_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= reserved_q);

  // QR HANDSHAKE
  a_qr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_qr_valid && !qr_fetch_ready |=> fetch_qr_valid && $stable(
      fetch_qr_group
  ));

  // BANK CLAIMS
  a_claim_claimable :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> claimable[claim_bank]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
