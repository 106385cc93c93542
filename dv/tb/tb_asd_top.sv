module tb_asd_top
  import asd_tb_pkg::*;
#(
    parameter int NUM_PE = 24
);

  localparam int HALF_PERIOD = 1500;  // ps at the default time unit
  localparam int FALL_DELAY = 500;
  localparam tb_cycle_t MEM_RESET_CYCLES = 4;

  // CLOCK AND CYCLE COUNT
  logic clk;
  tb_cycle_t cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #(HALF_PERIOD) clk = 1'b1;
      #(HALF_PERIOD) cycle = cycle + 1;
      clk = 1'b0;
    end
  end

  // PORTS
  logic rst_n;
  logic mem_rst_n;

  // Observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic irq;
  logic [3:0] m_axi_ch_arcache;
  logic [2:0] m_axi_ch_arprot;
  int unsigned words_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [11:0] s_apb_paddr;
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic s_apb_pslverr;

  logic sym_strobe;
  logic [7:0] sym_slot;
  logic [3:0] sym_index;

  logic s_axis_re_tvalid;
  logic s_axis_re_tready;
  logic [255:0] s_axis_re_tdata;
  logic [15:0] s_axis_re_tuser;

  logic m_axi_ch_arvalid;
  logic m_axi_ch_arready;
  logic [31:0] m_axi_ch_araddr;
  logic [7:0] m_axi_ch_arlen;
  logic [2:0] m_axi_ch_arsize;
  logic [1:0] m_axi_ch_arburst;
  logic [2:0] m_axi_ch_arid;
  logic m_axi_ch_rvalid;
  logic m_axi_ch_rready;
  logic [255:0] m_axi_ch_rdata;
  logic [1:0] m_axi_ch_rresp;
  logic m_axi_ch_rlast;
  logic [2:0] m_axi_ch_rid;

  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [255:0] m_axis_llr_tdata;
  logic [31:0] m_axis_llr_tkeep;
  logic [16:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;

  // DESIGN
  asd_top #(
      .NUM_PE(NUM_PE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .sym_strobe(sym_strobe),
      .sym_slot(sym_slot),
      .sym_index(sym_index),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(s_axis_re_tready),
      .s_axis_re_tdata(s_axis_re_tdata),
      .s_axis_re_tuser(s_axis_re_tuser),
      .m_axi_ch_arvalid(m_axi_ch_arvalid),
      .m_axi_ch_arready(m_axi_ch_arready),
      .m_axi_ch_araddr(m_axi_ch_araddr),
      .m_axi_ch_arlen(m_axi_ch_arlen),
      .m_axi_ch_arsize(m_axi_ch_arsize),
      .m_axi_ch_arburst(m_axi_ch_arburst),
      .m_axi_ch_arid(m_axi_ch_arid),
      .m_axi_ch_arcache(m_axi_ch_arcache),
      .m_axi_ch_arprot(m_axi_ch_arprot),
      .m_axi_ch_rvalid(m_axi_ch_rvalid),
      .m_axi_ch_rready(m_axi_ch_rready),
      .m_axi_ch_rdata(m_axi_ch_rdata),
      .m_axi_ch_rresp(m_axi_ch_rresp),
      .m_axi_ch_rlast(m_axi_ch_rlast),
      .m_axi_ch_rid(m_axi_ch_rid),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata(m_axis_llr_tdata),
      .m_axis_llr_tkeep(m_axis_llr_tkeep),
      .m_axis_llr_tuser(m_axis_llr_tuser),
      .m_axis_llr_tlast(m_axis_llr_tlast)
  );

  // BUS-FUNCTIONAL MODELS
  int unsigned apb_checks;
  int unsigned apb_errors;
  int unsigned beats_taken;
  int unsigned strobes_sent;
  int unsigned llr_checks;
  int unsigned llr_errors;

  asd_tb_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .paddr(s_apb_paddr),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .pready(s_apb_pready),
      .prdata(s_apb_prdata),
      .pslverr(s_apb_pslverr),
      .checks(apb_checks),
      .errors(apb_errors)
  );

  asd_tb_strobe u_strobe (
      .clk(clk),
      .cycle(cycle),
      .sym_strobe(sym_strobe),
      .sym_slot(sym_slot),
      .sym_index(sym_index),
      .strobes_sent(strobes_sent)
  );

  asd_tb_re_source u_source (
      .clk(clk),
      .cycle(cycle),
      .tvalid(s_axis_re_tvalid),
      .tready(s_axis_re_tready),
      .tdata(s_axis_re_tdata),
      .tuser(s_axis_re_tuser),
      .beats_taken(beats_taken)
  );

  asd_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .cycle(cycle),
      .arvalid(m_axi_ch_arvalid),
      .arready(m_axi_ch_arready),
      .araddr(m_axi_ch_araddr),
      .arlen(m_axi_ch_arlen),
      .arsize(m_axi_ch_arsize),
      .arburst(m_axi_ch_arburst),
      .arid(m_axi_ch_arid),
      .rvalid(m_axi_ch_rvalid),
      .rready(m_axi_ch_rready),
      .rdata(m_axi_ch_rdata),
      .rresp(m_axi_ch_rresp),
      .rlast(m_axi_ch_rlast),
      .rid(m_axi_ch_rid)
  );

  // The first edge is left to the design's reset, as in the bound port checker
  asd_tb_llr_sink #(
      .JUDGE_FIRST_EDGE(1'b0)
  ) u_sink (
      .clk(clk),
      .cycle(cycle),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata(m_axis_llr_tdata),
      .tkeep(m_axis_llr_tkeep),
      .tuser(m_axis_llr_tuser),
      .tlast(m_axis_llr_tlast),
      .ready_drive(m_axis_llr_tready),
      .checks(llr_checks),
      .errors(llr_errors),
      .words_taken(words_taken)
  );

  asd_tb_reset_out_chk u_reset_out_chk (.*);

  // READ RATE
  // +fetch_rate=<beat> prints the cycles of the first address handshake, of that read beat and
  // of the last one, for the runner to form the read data rate at the ports.
  int unsigned rate_from_beat;
  bit rate_requested;
  bit handshake_seen;
  int unsigned read_beats;
  int unsigned address_stalls;
  tb_cycle_t first_handshake;
  tb_cycle_t from_beat_cycle;
  tb_cycle_t last_beat_cycle;

  initial begin
    rate_requested = $value$plusargs("fetch_rate=%d", rate_from_beat);
    handshake_seen = 1'b0;
    read_beats = 0;
    address_stalls = 0;
    first_handshake = 0;
    from_beat_cycle = 0;
    last_beat_cycle = 0;
    forever begin
      @(posedge clk);
      if (rst_n && m_axi_ch_arvalid && m_axi_ch_arready && !handshake_seen) begin
        first_handshake = cycle;
        handshake_seen  = 1'b1;
      end
      if (rst_n && m_axi_ch_arvalid && !m_axi_ch_arready) address_stalls++;
      if (m_axi_ch_rvalid && m_axi_ch_rready) begin
        read_beats++;
        if (read_beats == rate_from_beat) from_beat_cycle = cycle;
        last_beat_cycle = cycle;
      end
    end
  end

  // STIMULUS FILE
  typedef struct {
    tb_cycle_t cycle;
    logic      level;
  } reset_event_t;

  reset_event_t reset_events[$];
  tb_cycle_t end_cycle;
  bit loaded;

  task automatic scan_stimulus(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    reset_event_t entry;
    bit have_end;
    have_end = 1'b0;
    while (next_record(
        fd, line, kind
    )) begin
      case (kind)
        "rst": begin
          if ($sscanf(line, "%s %d %d", kind, entry.cycle, entry.level) != 3)
            bad_record(path, line);
          reset_events.push_back(entry);
        end
        "end": begin
          if ($sscanf(line, "%s %d", kind, end_cycle) != 2) bad_record(path, line);
          have_end = 1'b1;
        end
        "wr", "rd", "abandon", "pready", "pop", "strobe", "nr", "re", "take", "ready": ;
        default: bad_record(path, line);
      endcase
    end
    $fclose(fd);
    if (!have_end) $fatal(1, "%s has no end record", path);
  endtask

  // RESETS
  initial begin
    int unsigned next;
    next = 0;

    // Drive a falling edge before the first clock so that every asynchronous reset acts
    // from a random initial state.
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    wait (loaded);
    forever begin
      // A fall is driven 0.5 ns after the rising edge before its cycle, inside the input delay
      // that a reset of the block alone must meet. A release is driven on the falling edge.
      @(posedge clk);
      #(FALL_DELAY);
      while (next < reset_events.size() && !reset_events[next].level &&
             reset_events[next].cycle <= cycle + 1) begin
        rst_n = 1'b0;
        next++;
      end

      @(negedge clk);
      if (cycle >= MEM_RESET_CYCLES) mem_rst_n = 1'b1;
      while (next < reset_events.size() && reset_events[next].cycle <= cycle) begin
        rst_n = reset_events[next].level;
        next++;
      end
    end
  end

  // COUNTER PRESET
  // +tim_wrap=<cycle> presets the cycle counter of the timing unit once, before any strobe, so
  // that tim_now is 0 on that cycle. The preset keeps tim_now[1:0], which the model counts from
  // reset, so the wrap can come up to three cycles late.
  tb_cycle_t wrap_cycle;
  bit wrap_requested;
  int unsigned wrap_checks;

  initial begin
`ifndef ASD_TIMING_NETLIST
    localparam logic [31:0] PRESET_AT = 32'd8;  // tim_now value on the preset cycle
    logic [31:0] natural;
    logic [31:0] delay;
    logic [31:0] preset;
`endif

    wrap_checks = 0;
    wrap_requested = $value$plusargs("tim_wrap=%d", wrap_cycle);
    wait (loaded);
    if (wrap_requested) begin
`ifdef ASD_TIMING_NETLIST
      $fatal(1, "+tim_wrap needs the RTL of asd_timing");
`else
      @(negedge clk iff (rst_n && u_dut.u_timing.now_q == PRESET_AT));
      if (!u_dut.u_timing.tim_regs_idle) $fatal(1, "tim_now preset while a symbol is live");
      natural = u_dut.u_timing.now_q;
      delay   = (32'(cycle) - natural - 32'(wrap_cycle)) & 32'd3;
      wrap_cycle += tb_cycle_t'(delay);
      if (wrap_cycle <= cycle + 1 || wrap_cycle >= end_cycle)
        $fatal(
            1,
            "tim_now cannot wrap on cycle %0d, the preset is on cycle %0d and the run ends on %0d",
            wrap_cycle,
            cycle,
            end_cycle
        );
      preset = 32'(cycle) - 32'(wrap_cycle);
      u_dut.u_timing.now_q = preset;
      u_dut.u_timing.now_next_q = preset + 1;
      $display("tim_now preset to 0x%08h on cycle %0d, wraps on cycle %0d", preset, cycle,
               wrap_cycle);

      @(negedge clk iff cycle == wrap_cycle - 1);
      if (u_dut.u_timing.now_q != '1)
        $fatal(
            1, "tim_now is 0x%08h on cycle %0d, expected 0xffffffff", u_dut.u_timing.now_q, cycle
        );
      wrap_checks++;
      @(negedge clk);
      if (u_dut.u_timing.now_q != '0)
        $fatal(1, "tim_now is 0x%08h on cycle %0d, expected 0", u_dut.u_timing.now_q, cycle);
      wrap_checks++;
`endif
    end
  end

  // RUN
  initial begin
    string case_dir;
    int unsigned checks;
    int unsigned missing;

    loaded = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "+case=<directory> missing");

    scan_stimulus({case_dir, "/stimulus.txt"});
    u_source.load({case_dir, "/stimulus.txt"});
    u_strobe.load({case_dir, "/stimulus.txt"});
    u_apb.load({case_dir, "/stimulus.txt"});
    u_sink.load_ready({case_dir, "/stimulus.txt"});
    u_sink.load_expected({case_dir, "/expected.txt"});
    u_mem.load({case_dir, "/memory.txt"});
    loaded = 1'b1;
    $display("case %s: %0d expected words, run ends at cycle %0d", case_dir,
             u_sink.expected_count(), end_cycle);

    // The run length comes from the stimulus, so this wait is the cycle watchdog.
    while (cycle < end_cycle) @(posedge clk);

    u_sink.finish();
    missing = u_dut.u_tb_top_chk.words_missing();
    if (missing != 0) $fatal(1, "top checker: %0d expected words never left the block", missing);
    if (u_apb.pending_count() != 0)
      $fatal(1, "%0d register accesses not completed", u_apb.pending_count());
    u_apb.finish();
    if (u_apb.abandoned_count() != u_apb.abandoned_intended())
      $fatal(
          1,
          "%0d register accesses abandoned at a reset, the stimulus intends %0d",
          u_apb.abandoned_count(),
          u_apb.abandoned_intended()
      );
    if (beats_taken != u_source.beat_count())
      $fatal(
          1,
          "%0d of %0d RE beats never taken",
          u_source.beat_count() - beats_taken,
          u_source.beat_count()
      );
    if (strobes_sent != u_strobe.strobe_count())
      $fatal(1, "%0d strobes after the end of the run", u_strobe.strobe_count() - strobes_sent);

    if (wrap_requested && wrap_checks != 2)
      $fatal(1, "tim_now did not reach its wrap on cycle %0d", wrap_cycle);
    if (u_mem.read_errors != 0 || u_mem.reads_left() != 0)
      $fatal(
          1,
          "%0d of %0d read addresses differ from the model's, %0d expected reads never issued",
          u_mem.read_errors,
          u_mem.read_checks,
          u_mem.reads_left()
      );

    if (u_mem.reset_errors != 0)
      $fatal(
          1,
          "%0d of %0d checks of the read address channel across the reset failed",
          u_mem.reset_errors,
          u_mem.reset_checks
      );
    if (u_mem.cut_given && (u_mem.reset_checks != 1 || u_mem.bursts_left() != 0))
      $fatal(
          1,
          "the fall of rst_n on cycle %0d was met %0d times, %0d bursts never returned",
          u_mem.cut_cycle,
          u_mem.reset_checks,
          u_mem.bursts_left()
      );
    if (u_mem.cut_given)
      $display(
          "- reset: %0d bursts outstanding when rst_n fell, address %h withdrawn",
          u_mem.stale_bursts,
          u_mem.withdrawn.addr
      );

    if (rate_requested)
      $display(
          "- fetch rate: beats %0d handshake %0d from %0d beat %0d last %0d late %0d by %0d stalls %0d",
          read_beats,
          first_handshake,
          rate_from_beat,
          from_beat_cycle,
          last_beat_cycle,
          u_mem.late_starts,
          u_mem.late_cycles_max,
          address_stalls
      );

    checks = llr_checks + apb_checks + wrap_checks + u_mem.read_checks + u_mem.reset_checks;
    if (llr_errors != 0 || apb_errors != 0 || checks == 0)
      $fatal(1, "%0d LLR and %0d register errors, %0d checks", llr_errors, apb_errors, checks);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
