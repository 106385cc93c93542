module asd_tb_top_chk
  import asd_tb_pkg::*;
#(
    parameter bit COUNT_ONLY = 1'b0,  // record failures for the checker's own test instead of stopping
    parameter string EXPECTED_PLUSARG = "expected",
    parameter bit JUDGE_FIRST_EDGE = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] s_apb_paddr,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic         s_axis_re_tvalid,
    input logic         s_axis_re_tready,
    input logic [255:0] s_axis_re_tdata,
    input logic [ 15:0] s_axis_re_tuser,
    input logic         m_axi_ch_arvalid,
    input logic         m_axi_ch_arready,
    input logic [ 31:0] m_axi_ch_araddr,
    input logic [  7:0] m_axi_ch_arlen,
    input logic [  2:0] m_axi_ch_arsize,
    input logic [  1:0] m_axi_ch_arburst,
    input logic [  2:0] m_axi_ch_arid,
    input logic [  3:0] m_axi_ch_arcache,
    input logic [  2:0] m_axi_ch_arprot,
    input logic         m_axi_ch_rvalid,
    input logic         m_axi_ch_rready,
    input logic [255:0] m_axi_ch_rdata,
    input logic [  1:0] m_axi_ch_rresp,
    input logic         m_axi_ch_rlast,
    input logic [  2:0] m_axi_ch_rid,
    input logic         m_axis_llr_tvalid,
    input logic         m_axis_llr_tready,
    input logic [255:0] m_axis_llr_tdata,
    input logic [ 31:0] m_axis_llr_tkeep,
    input logic [ 16:0] m_axis_llr_tuser,
    input logic         m_axis_llr_tlast
);

  localparam int AXI_BEAT_BYTES = 32;
  localparam int AXI_BOUNDARY = 4096;
  localparam int AXI_MAX_BEATS = 16;
  localparam int AXI_MAX_OUTSTANDING = 8;
  localparam int MEM_LATENCY_MAX = 256;

  // FAILURES
  tb_cycle_t check_cycle_q;
  string failure_names[$];
  tb_cycle_t failure_cycles[$];

  function automatic void failed(string name);
    if (!JUDGE_FIRST_EDGE && check_cycle_q == 0) return;
    if (COUNT_ONLY) begin
      failure_names.push_back(name);
      failure_cycles.push_back(check_cycle_q);
    end else begin
      $error("top checker: %s failed at cycle %0d", name, check_cycle_q);
    end
  endfunction

  // RESET STATE
  // The block leaves reset on the second rising edge after rst_n rises, so a port may accept
  // a transfer only when rst_n has been high at this edge and the two before it.
  logic [1:0] high_edges_q;
  logic ports_live;
  logic ports_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges_q <= '0;
    else if (high_edges_q != 2'd3) high_edges_q <= high_edges_q + 2'd1;
  end

  // A rst_n that is low from time zero has no falling edge, so the count keeps its random
  // start until the first clock edge. Both terms include rst_n to judge that edge as well.
  assign ports_live = rst_n && high_edges_q >= 2'd2;
  assign ports_settled = rst_n && high_edges_q == 2'd3;

  a_quiet_in_reset :
  assert property (@(posedge clk) !ports_live |->
      !s_axis_re_tready && !s_apb_pready && !m_axi_ch_arvalid && !m_axis_llr_tvalid)
  else failed("a_quiet_in_reset");

  // RE STREAM IN
  a_re_valid_held :
  assert property (@(posedge clk) s_axis_re_tvalid && !s_axis_re_tready |=> s_axis_re_tvalid)
  else failed("a_re_valid_held");

  a_re_payload_stable :
  assert property (@(posedge clk) s_axis_re_tvalid && !s_axis_re_tready |=> $stable(
      s_axis_re_tdata
  ) && $stable(
      s_axis_re_tuser
  ))
  else failed("a_re_payload_stable");

  // APB
  // A master may drop an access that a reset has cut short, so these two hold out of reset only.
  a_apb_access_follows_setup :
  assert property (@(posedge clk) disable iff (!ports_live)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else failed("a_apb_access_follows_setup");

  a_apb_enable_needs_select :
  assert property (@(posedge clk) s_apb_penable |-> s_apb_psel)
  else failed("a_apb_enable_needs_select");

  a_apb_held_until_ready :
  assert property (@(posedge clk) disable iff (!ports_live)
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else failed("a_apb_held_until_ready");

  a_apb_setup_stable :
  assert property (@(posedge clk) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else failed("a_apb_setup_stable");

  a_apb_ready_in_access_only :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else failed("a_apb_ready_in_access_only");

  a_apb_no_wait_state :
  assert property (@(posedge clk) ports_live && s_apb_psel && !s_apb_penable |=>
      !ports_live || s_apb_pready)
  else failed("a_apb_no_wait_state");

  a_apb_slverr_with_ready :
  assert property (@(posedge clk) s_apb_pslverr && s_apb_psel && s_apb_penable |-> s_apb_pready)
  else failed("a_apb_slverr_with_ready");

  // CHANNEL READ ADDRESS
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!ports_live)
      m_axi_ch_arvalid && !m_axi_ch_arready |=> m_axi_ch_arvalid)
  else failed("a_ar_valid_held");

  a_ar_payload_stable :
  assert property (@(posedge clk) disable iff (!ports_live)
      m_axi_ch_arvalid && !m_axi_ch_arready |=>
      $stable(
      m_axi_ch_araddr
  ) && $stable(
      m_axi_ch_arlen
  ) && $stable(
      m_axi_ch_arid
  ))
  else failed("a_ar_payload_stable");

  a_ar_fixed_fields :
  assert property (@(posedge clk) m_axi_ch_arvalid |->
      m_axi_ch_arsize == 3'd5 && m_axi_ch_arburst == 2'b01 && m_axi_ch_arcache == 4'b0011 &&
      m_axi_ch_arprot == 3'b000)
  else failed("a_ar_fixed_fields");

  a_ar_id_zero :
  assert property (@(posedge clk) m_axi_ch_arvalid |-> m_axi_ch_arid == '0)
  else failed("a_ar_id_zero");

  a_ar_burst_length :
  assert property (@(posedge clk) m_axi_ch_arvalid |-> 32'(m_axi_ch_arlen) < AXI_MAX_BEATS)
  else failed("a_ar_burst_length");

  a_ar_aligned :
  assert property (@(posedge clk) m_axi_ch_arvalid |-> m_axi_ch_araddr % AXI_BEAT_BYTES == 0)
  else failed("a_ar_aligned");

  a_ar_no_4k_crossing :
  assert property (@(posedge clk) m_axi_ch_arvalid |->
      32'(m_axi_ch_araddr[11:0]) + (32'(m_axi_ch_arlen) + 1) * AXI_BEAT_BYTES <= AXI_BOUNDARY)
  else failed("a_ar_no_4k_crossing");

  // Bursts are counted on the bus from the start of the run, because a reset of the block
  // leaves its earlier bursts outstanding in the memory.
  int unsigned bus_outstanding;
  int unsigned quiet_cycles;
  logic read_allowed_q;

  initial begin
    bus_outstanding = 0;
    forever begin
      @(posedge clk);
      bus_outstanding <= bus_outstanding + 32'(m_axi_ch_arvalid && m_axi_ch_arready) -
          32'(m_axi_ch_rvalid && m_axi_ch_rready && m_axi_ch_rlast);
    end
  end

  // Quiet cycles count from the first cycle out of reset, as in the fetch unit. A read can be
  // issued from the cycle after the 256th quiet cycle and arvalid rises one cycle after the
  // issue, so the count is registered once more before it allows a read address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_cycles <= 0;
    else if (!ports_live) quiet_cycles <= 0;
    else if (m_axi_ch_rvalid && quiet_cycles < MEM_LATENCY_MAX) quiet_cycles <= 0;
    else if (quiet_cycles < MEM_LATENCY_MAX) quiet_cycles <= quiet_cycles + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_allowed_q <= 1'b0;
    else read_allowed_q <= quiet_cycles >= MEM_LATENCY_MAX;
  end

  a_ar_at_most_eight :
  assert property (@(posedge clk) m_axi_ch_arvalid |-> bus_outstanding < AXI_MAX_OUTSTANDING)
  else failed("a_ar_at_most_eight");

  a_ar_after_quiet_time :
  assert property (@(posedge clk) m_axi_ch_arvalid |-> read_allowed_q)
  else failed("a_ar_after_quiet_time");

  // rready rises on the cycle after the first edge out of reset, so it stays low one cycle
  // longer than the other ports are quiet.
  a_r_ready_low_in_reset :
  assert property (@(posedge clk) !ports_settled |-> !m_axi_ch_rready)
  else failed("a_r_ready_low_in_reset");

  a_r_ready_after_reset :
  assert property (@(posedge clk) ports_settled |-> m_axi_ch_rready)
  else failed("a_r_ready_after_reset");

  // CHANNEL READ DATA
  a_r_valid_held :
  assert property (@(posedge clk) m_axi_ch_rvalid && !m_axi_ch_rready |=> m_axi_ch_rvalid)
  else failed("a_r_valid_held");

  a_r_payload_stable :
  assert property (@(posedge clk) m_axi_ch_rvalid && !m_axi_ch_rready |=> $stable(
      m_axi_ch_rdata
  ) && $stable(
      m_axi_ch_rresp
  ) && $stable(
      m_axi_ch_rlast
  ) && $stable(
      m_axi_ch_rid
  ))
  else failed("a_r_payload_stable");

  // LLR STREAM OUT
  logic [255:0] keep_mask;

  always_comb begin
    for (int lane = 0; lane < 32; lane++) keep_mask[8*lane+:8] = {8{m_axis_llr_tkeep[lane]}};
  end

  a_llr_valid_held :
  assert property (@(posedge clk) disable iff (!ports_live)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid)
  else failed("a_llr_valid_held");

  a_llr_payload_stable :
  assert property (@(posedge clk) disable iff (!ports_live)
      m_axis_llr_tvalid && !m_axis_llr_tready |=>
      $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ))
  else failed("a_llr_payload_stable");

  a_llr_keep_contiguous :
  assert property (@(posedge clk) m_axis_llr_tvalid |->
      (m_axis_llr_tkeep & (m_axis_llr_tkeep + 32'd1)) == '0)
  else failed("a_llr_keep_contiguous");

  a_llr_unused_bytes_zero :
  assert property (@(posedge clk) m_axis_llr_tvalid |-> (m_axis_llr_tdata & ~keep_mask) == '0)
  else failed("a_llr_unused_bytes_zero");

  // TEST PLAN COVER POINTS
  c_re_stalled :
  cover property (@(posedge clk) ports_live && s_axis_re_tvalid && !s_axis_re_tready);

  c_apb_error :
  cover property (@(posedge clk) s_apb_pready && s_apb_pslverr);

  c_ar_eight_outstanding :
  cover property (@(posedge clk) bus_outstanding == AXI_MAX_OUTSTANDING);

  c_r_error_response :
  cover property (@(posedge clk) m_axi_ch_rvalid && m_axi_ch_rready && m_axi_ch_rresp != 2'b00);

  c_reset_with_bursts_outstanding :
  cover property (@(posedge clk) !rst_n && bus_outstanding != 0);

  c_llr_stalled :
  cover property (@(posedge clk) m_axis_llr_tvalid && !m_axis_llr_tready);

  c_llr_erasure :
  cover property (@(posedge clk) m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tuser[16]);

  c_llr_partial_keep :
  cover property (@(posedge clk) m_axis_llr_tvalid && m_axis_llr_tkeep != '1);

  // OUTPUT INVARIANT
  // Every RE of the expected stream leaves once, in the stream's order, and first becomes valid
  // on its expected cycle, or on the cycle after the previous word was taken when that is later.
  // A word the stream marks as lost is valid until a reset takes it away, and is never taken.
  tb_cycle_t expected_cycle[$];
  logic [15:0] expected_re[$];
  bit expected_lost[$];
  tb_cycle_t last_taken_q;

  int unsigned word_index_q;
  logic word_started_q;
  logic word_pending_q;
  tb_cycle_t word_due_q;
  logic [15:0] word_re_q;

  function automatic tb_cycle_t due_after(int unsigned index, tb_cycle_t taken_cycle);
    tb_cycle_t due = expected_cycle[index];
    if (taken_cycle + 1 > due) due = taken_cycle + 1;
    return due;
  endfunction

  // This tracker runs from the start of simulation without a reset because the expected
  // stream spans every reset of the block.
  initial begin
    string path;
    int fd;
    string line;
    string kind;
    tb_cycle_t at;
    logic [15:0] user;
    if (!$value$plusargs({EXPECTED_PLUSARG, "=%s"}, path))
      $fatal(1, "top checker: +%s=<file> missing", EXPECTED_PLUSARG);
    fd = open_or_die(path);
    while (next_record(
        fd, line, kind
    )) begin
      if (!(kind inside {"llr", "lost"}) || $sscanf(line, "%s %d %h", kind, at, user) != 3)
        bad_record(path, line);
      expected_cycle.push_back(at);
      expected_re.push_back(user);
      expected_lost.push_back(kind == "lost");
    end
    $fclose(fd);

    check_cycle_q = 0;
    last_taken_q = 0;
    word_index_q = 0;
    word_started_q = 1'b0;
    word_pending_q = expected_cycle.size() != 0;
    word_due_q = expected_cycle.size() != 0 ? expected_cycle[0] : 0;
    word_re_q = expected_cycle.size() != 0 ? expected_re[0] : '0;

    if (!JUDGE_FIRST_EDGE) begin
      @(posedge clk);
      check_cycle_q <= 1;
    end
    forever begin
      @(posedge clk);
      check_cycle_q <= check_cycle_q + 1;
      if (m_axis_llr_tvalid && m_axis_llr_tready && !word_pending_q) begin
        word_started_q <= 1'b0;
      end else if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        word_index_q   <= word_index_q + 1;
        word_started_q <= 1'b0;
        word_pending_q <= word_index_q + 1 < expected_cycle.size();
        last_taken_q   <= check_cycle_q;
        if (word_index_q + 1 < expected_cycle.size()) begin
          word_due_q <= due_after(word_index_q + 1, check_cycle_q);
          word_re_q  <= expected_re[word_index_q+1];
        end
      end else if (!m_axis_llr_tvalid && word_started_q && expected_lost[word_index_q]) begin
        word_index_q   <= word_index_q + 1;
        word_started_q <= 1'b0;
        word_pending_q <= word_index_q + 1 < expected_cycle.size();
        if (word_index_q + 1 < expected_cycle.size()) begin
          word_due_q <= due_after(word_index_q + 1, last_taken_q);
          word_re_q  <= expected_re[word_index_q+1];
        end
      end else if (m_axis_llr_tvalid) begin
        word_started_q <= 1'b1;
      end
    end
  end

  a_lost_word_not_taken :
  assert property (@(posedge clk) m_axis_llr_tvalid && m_axis_llr_tready && word_pending_q |->
      !expected_lost[word_index_q])
  else failed("a_lost_word_not_taken");

  a_no_extra_word :
  assert property (@(posedge clk) m_axis_llr_tvalid |-> word_pending_q)
  else failed("a_no_extra_word");

  a_word_in_order :
  assert property (@(posedge clk) m_axis_llr_tvalid |-> m_axis_llr_tuser[15:0] == word_re_q)
  else failed("a_word_in_order");

  a_word_not_early :
  assert property (@(posedge clk) m_axis_llr_tvalid && !word_started_q |->
      check_cycle_q >= word_due_q)
  else failed("a_word_not_early");

  a_word_not_late :
  assert property (@(posedge clk) word_pending_q && !word_started_q &&
      check_cycle_q >= word_due_q |-> m_axis_llr_tvalid)
  else failed("a_word_not_late");

  // Called once at the end of the run.
  function automatic int unsigned words_missing();
    return expected_cycle.size() - word_index_q;
  endfunction

endmodule
