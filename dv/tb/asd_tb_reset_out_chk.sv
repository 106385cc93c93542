module asd_tb_reset_out_chk
  import asd_tb_pkg::*;
#(
    parameter int SAMPLE_AFTER_EDGE = 2500  // ps after a rising edge, ahead of the next one
) (
    input logic         clk,
    input logic         rst_n,
    input tb_cycle_t    cycle,
    input logic         s_apb_pready,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pslverr,
    input logic         irq,
    input logic         s_axis_re_tready,
    input logic         m_axi_ch_arvalid,
    input logic [ 31:0] m_axi_ch_araddr,
    input logic [  7:0] m_axi_ch_arlen,
    input logic [  2:0] m_axi_ch_arsize,
    input logic [  1:0] m_axi_ch_arburst,
    input logic [  2:0] m_axi_ch_arid,
    input logic [  3:0] m_axi_ch_arcache,
    input logic [  2:0] m_axi_ch_arprot,
    input logic         m_axi_ch_rready,
    input logic         m_axis_llr_tvalid
);

  // OUTPUT PORTS
  typedef struct packed {
    logic         s_apb_pready;
    logic [31:0]  s_apb_prdata;
    logic         s_apb_pslverr;
    logic         irq;
    logic         s_axis_re_tready;
    logic         m_axi_ch_arvalid;
    logic [31:0]  m_axi_ch_araddr;
    logic [7:0]   m_axi_ch_arlen;
    logic [2:0]   m_axi_ch_arsize;
    logic [1:0]   m_axi_ch_arburst;
    logic [2:0]   m_axi_ch_arid;
    logic [3:0]   m_axi_ch_arcache;
    logic [2:0]   m_axi_ch_arprot;
    logic         m_axi_ch_rready;
    logic         m_axis_llr_tvalid;
  } out_ports_t;

  // Every port is low in reset except the tied fields of the read address and the LLR payload,
  // which is not reset and is read only with tvalid
  localparam out_ports_t IN_RESET = '{
      m_axi_ch_arsize: 3'd5,
      m_axi_ch_arburst: 2'b01,
      m_axi_ch_arcache: 4'b0011,
      default: '0
  };

  out_ports_t ports;

  assign ports = '{
          s_apb_pready: s_apb_pready,
          s_apb_prdata: s_apb_prdata,
          s_apb_pslverr: s_apb_pslverr,
          irq: irq,
          s_axis_re_tready: s_axis_re_tready,
          m_axi_ch_arvalid: m_axi_ch_arvalid,
          m_axi_ch_araddr: m_axi_ch_araddr,
          m_axi_ch_arlen: m_axi_ch_arlen,
          m_axi_ch_arsize: m_axi_ch_arsize,
          m_axi_ch_arburst: m_axi_ch_arburst,
          m_axi_ch_arid: m_axi_ch_arid,
          m_axi_ch_arcache: m_axi_ch_arcache,
          m_axi_ch_arprot: m_axi_ch_arprot,
          m_axi_ch_rready: m_axi_ch_rready,
          m_axis_llr_tvalid: m_axis_llr_tvalid
      };

  function automatic string differing(out_ports_t seen);
    string text = "";
    if (seen.s_apb_pready !== IN_RESET.s_apb_pready)
      text = {text, $sformatf(" s_apb_pready=%h", seen.s_apb_pready)};
    if (seen.s_apb_prdata !== IN_RESET.s_apb_prdata)
      text = {text, $sformatf(" s_apb_prdata=%h", seen.s_apb_prdata)};
    if (seen.s_apb_pslverr !== IN_RESET.s_apb_pslverr)
      text = {text, $sformatf(" s_apb_pslverr=%h", seen.s_apb_pslverr)};
    if (seen.irq !== IN_RESET.irq) text = {text, $sformatf(" irq=%h", seen.irq)};
    if (seen.s_axis_re_tready !== IN_RESET.s_axis_re_tready)
      text = {text, $sformatf(" s_axis_re_tready=%h", seen.s_axis_re_tready)};
    if (seen.m_axi_ch_arvalid !== IN_RESET.m_axi_ch_arvalid)
      text = {text, $sformatf(" m_axi_ch_arvalid=%h", seen.m_axi_ch_arvalid)};
    if (seen.m_axi_ch_araddr !== IN_RESET.m_axi_ch_araddr)
      text = {text, $sformatf(" m_axi_ch_araddr=%h", seen.m_axi_ch_araddr)};
    if (seen.m_axi_ch_arlen !== IN_RESET.m_axi_ch_arlen)
      text = {text, $sformatf(" m_axi_ch_arlen=%h", seen.m_axi_ch_arlen)};
    if (seen.m_axi_ch_arsize !== IN_RESET.m_axi_ch_arsize)
      text = {text, $sformatf(" m_axi_ch_arsize=%h", seen.m_axi_ch_arsize)};
    if (seen.m_axi_ch_arburst !== IN_RESET.m_axi_ch_arburst)
      text = {text, $sformatf(" m_axi_ch_arburst=%h", seen.m_axi_ch_arburst)};
    if (seen.m_axi_ch_arid !== IN_RESET.m_axi_ch_arid)
      text = {text, $sformatf(" m_axi_ch_arid=%h", seen.m_axi_ch_arid)};
    if (seen.m_axi_ch_arcache !== IN_RESET.m_axi_ch_arcache)
      text = {text, $sformatf(" m_axi_ch_arcache=%h", seen.m_axi_ch_arcache)};
    if (seen.m_axi_ch_arprot !== IN_RESET.m_axi_ch_arprot)
      text = {text, $sformatf(" m_axi_ch_arprot=%h", seen.m_axi_ch_arprot)};
    if (seen.m_axi_ch_rready !== IN_RESET.m_axi_ch_rready)
      text = {text, $sformatf(" m_axi_ch_rready=%h", seen.m_axi_ch_rready)};
    if (seen.m_axis_llr_tvalid !== IN_RESET.m_axis_llr_tvalid)
      text = {text, $sformatf(" m_axis_llr_tvalid=%h", seen.m_axis_llr_tvalid)};
    return text;
  endfunction

  // FALLS OF RST_N
  int unsigned falls;
  int unsigned falls_judged;
  int unsigned samples;
  bit fall_pending;
  bit edge_seen;
  tb_cycle_t fall_cycle;
  out_ports_t before_fall;  // ports just after the last rising edge

  // SYNCHRONIZER HOLD
  // With +reset_sync_hold the synchronized reset and its copy for the port gates are forced high
  // from before each fall of rst_n to the late sample after it. Zero-delay simulation clears the synchronizer together with the
  // pin, and the force keeps the units out of reset there, so only the gate on the rst_n pin can
  // take the ports low at that sample.
  bit hold_requested;
  bit held;
  int unsigned falls_running;  // after the first rising edge
  int unsigned held_samples;

  initial begin
    falls = 0;
    falls_judged = 0;
    samples = 0;
    fall_pending = 1'b0;
    edge_seen = 1'b0;
    hold_requested = $test$plusargs("reset_sync_hold");
    held = 1'b0;
    falls_running = 0;
    held_samples = 0;
  end

  initial begin
    forever begin
      @(negedge rst_n);
      falls++;
      // cycle counts up on the falling edge of clk
      fall_cycle = clk ? cycle + 1 : cycle;
      fall_pending = 1'b1;
      if (edge_seen) begin
        falls_running++;
        $display("- reset outputs: rst_n falls on cycle %0d, ports out of their reset values:%s",
                 fall_cycle, differing(before_fall));
      end
    end
  end

  function automatic void judge(string when);
    string wrong = differing(ports);
    samples++;
    if (fall_pending) falls_judged++;
    if (wrong != "")
      $error("reset outputs: in reset since cycle %0d, on cycle %0d %s:%s", fall_cycle, cycle, when,
             wrong);
    fall_pending = 1'b0;
  endfunction

  // SAMPLES
  // The ports are judged at every rising edge with rst_n or the synchronized reset low, on the
  // values before the edge, and again late in the cycle. The late sample after the edge that
  // precedes a fall is the one that requires the ports low within the cycle of the fall.
  logic in_reset;

  assign in_reset = !rst_n || (tb_asd_top.u_dut.rst_sync_n === 1'b0) ||
      (tb_asd_top.u_dut.gate_sync_n === 1'b0);

  initial begin
    forever begin
      @(posedge clk);
      if (in_reset) judge("at the rising edge that ends it");
      #1 before_fall = ports;
      edge_seen = 1'b1;
      if (!held && tb_asd_top.u_dut.gate_sync_n !== tb_asd_top.u_dut.rst_sync_n)
        $error("reset outputs: gate copy of the synchronized reset is %b and the reset %b on cycle %0d",
               tb_asd_top.u_dut.gate_sync_n, tb_asd_top.u_dut.rst_sync_n, cycle);
      if (hold_requested && rst_n && !held && tb_asd_top.u_dut.rst_sync_n === 1'b1) begin
        force tb_asd_top.u_dut.rst_sync_n = 1'b1;
        force tb_asd_top.u_dut.gate_sync_n = 1'b1;
        held = 1'b1;
      end

      #(SAMPLE_AFTER_EDGE - 1);
      if (!rst_n && held) begin
        if (tb_asd_top.u_dut.rst_sync_n !== 1'b1 || tb_asd_top.u_dut.gate_sync_n !== 1'b1)
          $error("reset outputs: synchronized reset is %b (gate copy %b) on cycle %0d, not held high",
                 tb_asd_top.u_dut.rst_sync_n, tb_asd_top.u_dut.gate_sync_n, cycle);
        else held_samples++;
      end
      if (in_reset)
        judge($sformatf("%0d ps after the rising edge that starts it", SAMPLE_AFTER_EDGE));

      // The synchronizer keeps its forced value after the release and clears on the next edge
      if (!rst_n && held) begin
        release tb_asd_top.u_dut.rst_sync_n;
        release tb_asd_top.u_dut.gate_sync_n;
        held = 1'b0;
      end
    end
  end

  final begin
    if (falls == 0 || falls_judged != falls)
      $error("reset outputs: %0d of %0d falls of rst_n judged", falls_judged, falls);
    else $display("- reset outputs: %0d falls of rst_n, %0d samples in reset", falls, samples);
    if (hold_requested) begin
      if (falls_running == 0 || held_samples != falls_running)
        $error("reset outputs: synchronized reset held high at %0d of %0d falls of rst_n",
               held_samples, falls_running);
      else
        $display("- reset outputs: synchronized reset held high at %0d of %0d falls of rst_n",
                 held_samples, falls_running);
    end
  end

endmodule
