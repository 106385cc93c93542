module tb_topchk;

  import asd_tb_pkg::*;

  localparam int HALF_PERIOD = 1500;
  localparam tb_cycle_t CLEAN_END = 2000;
  localparam tb_cycle_t RUN_END = 3510;
  localparam int WINDOW = 10;
  localparam tb_cycle_t FIRST_READ = 264;  // rst_n rises on cycle 5
  localparam tb_cycle_t FIRST_READ_AFTER_RESET = 3264;  // rst_n rises again on cycle 3005

  // Each planted violation starts on its cycle and must make its assertion fire within
  // WINDOW cycles. Some violations cannot be made without breaking a second rule, and those
  // side effects are listed with them.
  typedef struct {
    tb_cycle_t start;
    string     target;
    string     allowed;
  } violation_t;

  localparam int VIOLATIONS = 32;
  violation_t violations[VIOLATIONS];

  initial begin
    violations = '{
        '{2000, "a_re_valid_held", ""},
        '{2010, "a_re_payload_stable", ""},
        '{2020, "a_apb_access_follows_setup", "a_apb_no_wait_state"},
        '{2030, "a_apb_enable_needs_select", ""},
        '{2040, "a_apb_held_until_ready", "a_apb_no_wait_state"},
        '{2050, "a_apb_setup_stable", ""},
        '{2060, "a_apb_ready_in_access_only", ""},
        '{2070, "a_apb_no_wait_state", ""},
        '{2080, "a_apb_slverr_with_ready", "a_apb_no_wait_state"},
        '{2100, "a_ar_valid_held", ""},
        '{2110, "a_ar_payload_stable", ""},
        '{2120, "a_ar_fixed_fields", ""},
        '{2130, "a_ar_id_zero", ""},
        '{2140, "a_ar_burst_length", ""},
        '{2150, "a_ar_aligned", ""},
        '{2160, "a_ar_no_4k_crossing", ""},
        '{2170, "a_ar_at_most_eight", ""},
        '{2200, "a_r_valid_held", "a_r_ready_after_reset"},
        '{2210, "a_r_payload_stable", "a_r_ready_after_reset"},
        '{2220, "a_r_ready_after_reset", ""},
        '{2300, "a_word_in_order", ""},
        '{2310, "a_word_not_late", ""},
        '{2319, "a_word_not_early", ""},
        '{2330, "a_llr_valid_held", ""},
        '{2340, "a_llr_payload_stable", ""},
        '{2350, "a_llr_keep_contiguous", ""},
        '{2360, "a_llr_unused_bytes_zero", ""},
        '{2370, "a_no_extra_word", "a_word_in_order"},
        '{3000, "a_quiet_in_reset", ""},
        '{3003, "a_r_ready_low_in_reset", ""},
        '{3007, "a_r_ready_low_in_reset", ""},
        '{3263, "a_ar_after_quiet_time", ""}
    };
  end

  // CLOCK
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
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic pslverr;
  logic re_tvalid;
  logic re_tready;
  logic [255:0] re_tdata;
  logic [15:0] re_tuser;
  logic arvalid;
  logic arready;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arid;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [2:0] rid;
  logic llr_tvalid;
  logic llr_tready;
  logic [255:0] llr_tdata;
  logic [31:0] llr_tkeep;
  logic [16:0] llr_tuser;
  logic llr_tlast;

  asd_tb_top_chk #(
      .COUNT_ONLY(1'b1)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .s_axis_re_tvalid(re_tvalid),
      .s_axis_re_tready(re_tready),
      .s_axis_re_tdata(re_tdata),
      .s_axis_re_tuser(re_tuser),
      .m_axi_ch_arvalid(arvalid),
      .m_axi_ch_arready(arready),
      .m_axi_ch_araddr(araddr),
      .m_axi_ch_arlen(arlen),
      .m_axi_ch_arsize(arsize),
      .m_axi_ch_arburst(arburst),
      .m_axi_ch_arid(arid),
      .m_axi_ch_arcache(arcache),
      .m_axi_ch_arprot(arprot),
      .m_axi_ch_rvalid(rvalid),
      .m_axi_ch_rready(rready),
      .m_axi_ch_rdata(rdata),
      .m_axi_ch_rresp(rresp),
      .m_axi_ch_rlast(rlast),
      .m_axi_ch_rid(rid),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata(llr_tdata),
      .m_axis_llr_tkeep(llr_tkeep),
      .m_axis_llr_tuser(llr_tuser),
      .m_axis_llr_tlast(llr_tlast)
  );

  // This second checker expects two more words than are sent. The first is taken by the extra
  // word at cycle 2370, and the second must be reported missing.
  asd_tb_top_chk #(
      .COUNT_ONLY(1'b1),
      .EXPECTED_PLUSARG("expected_missing")
  ) u_missing_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .s_axis_re_tvalid(re_tvalid),
      .s_axis_re_tready(re_tready),
      .s_axis_re_tdata(re_tdata),
      .s_axis_re_tuser(re_tuser),
      .m_axi_ch_arvalid(arvalid),
      .m_axi_ch_arready(arready),
      .m_axi_ch_araddr(araddr),
      .m_axi_ch_arlen(arlen),
      .m_axi_ch_arsize(arsize),
      .m_axi_ch_arburst(arburst),
      .m_axi_ch_arid(arid),
      .m_axi_ch_arcache(arcache),
      .m_axi_ch_arprot(arprot),
      .m_axi_ch_rvalid(rvalid),
      .m_axi_ch_rready(rready),
      .m_axi_ch_rdata(rdata),
      .m_axi_ch_rresp(rresp),
      .m_axi_ch_rlast(rlast),
      .m_axi_ch_rid(rid),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata(llr_tdata),
      .m_axis_llr_tkeep(llr_tkeep),
      .m_axis_llr_tuser(llr_tuser),
      .m_axis_llr_tlast(llr_tlast)
  );

  // This third checker marks word 1 as lost at a reset, so taking it at cycle 1004 must fire.
  asd_tb_top_chk #(
      .COUNT_ONLY(1'b1),
      .EXPECTED_PLUSARG("expected_lost")
  ) u_lost_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .s_axis_re_tvalid(re_tvalid),
      .s_axis_re_tready(re_tready),
      .s_axis_re_tdata(re_tdata),
      .s_axis_re_tuser(re_tuser),
      .m_axi_ch_arvalid(arvalid),
      .m_axi_ch_arready(arready),
      .m_axi_ch_araddr(araddr),
      .m_axi_ch_arlen(arlen),
      .m_axi_ch_arsize(arsize),
      .m_axi_ch_arburst(arburst),
      .m_axi_ch_arid(arid),
      .m_axi_ch_arcache(arcache),
      .m_axi_ch_arprot(arprot),
      .m_axi_ch_rvalid(rvalid),
      .m_axi_ch_rready(rready),
      .m_axi_ch_rdata(rdata),
      .m_axi_ch_rresp(rresp),
      .m_axi_ch_rlast(rlast),
      .m_axi_ch_rid(rid),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata(llr_tdata),
      .m_axis_llr_tkeep(llr_tkeep),
      .m_axis_llr_tuser(llr_tuser),
      .m_axis_llr_tlast(llr_tlast)
  );

  // DRIVING
  // Values set by at(c) are seen at edge c and held until changed.
  task automatic at(tb_cycle_t target);
    while (cycle < target) @(negedge clk);
    if (cycle != target) $fatal(1, "script step for cycle %0d reached at %0d", target, cycle);
  endtask

  task automatic apb_setup(logic [11:0] addr, logic write);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = 32'h0000_0005;
    pstrb = write ? 4'hf : 4'h0;
  endtask

  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    pready = 1'b0;
    pslverr = 1'b0;
  endtask

  task automatic ar_legal(logic [31:0] addr, logic ready);
    arvalid = 1'b1;
    arready = ready;
    araddr = addr;
    arlen = 8'd15;
    arsize = 3'd5;
    arburst = 2'b01;
    arid = '0;
    arcache = 4'b0011;
    arprot = '0;
  endtask

  task automatic llr_word(logic [11:0] k, logic ready);
    llr_tvalid = 1'b1;
    llr_tready = ready;
    llr_tuser  = {5'b0, k};
    llr_tkeep  = '1;
    llr_tdata  = {8{k, 20'h5a5a5}};
    llr_tlast  = 1'b0;
  endtask

  task automatic clean_phase();
    at(5);
    rst_n = 1'b1;
    at(8);
    rready = 1'b1;
    at(10);
    re_tready = 1'b1;

    // RE beat held through two stalled cycles
    at(100);
    re_tvalid = 1'b1;
    re_tdata  = {8{32'hcafe_0001}};
    re_tuser  = 16'h0001;
    re_tready = 1'b0;
    at(102);
    re_tready = 1'b1;
    at(103);
    re_tvalid = 1'b0;

    // APB single, back-to-back and error accesses
    at(200);
    apb_setup(12'h040, 1'b1);
    at(201);
    penable = 1'b1;
    pready  = 1'b1;
    at(202);
    apb_idle();
    at(210);
    apb_setup(12'h044, 1'b1);
    at(211);
    penable = 1'b1;
    pready  = 1'b1;
    at(212);
    apb_setup(12'h048, 1'b0);
    pready = 1'b0;
    at(213);
    penable = 1'b1;
    pready  = 1'b1;
    at(214);
    apb_idle();
    at(220);
    apb_setup(12'hffc, 1'b0);
    at(221);
    penable = 1'b1;
    pready  = 1'b1;
    pslverr = 1'b1;
    at(222);
    apb_idle();

    // eight bursts from the first cycle after the quiet time, the first one stalled
    at(FIRST_READ);
    ar_legal(32'h1000, 1'b0);
    for (int burst = 0; burst < 8; burst++) begin
      at(FIRST_READ + 1 + tb_cycle_t'(burst));
      ar_legal(32'h1000 + 32'h200 * burst, 1'b1);
    end
    at(FIRST_READ + 9);
    arvalid = 1'b0;
    arready = 1'b0;
    for (int beat = 0; beat < 128; beat++) begin
      at(500 + tb_cycle_t'(beat));
      rvalid = 1'b1;
      rdata  = 256'(beat);
      rlast  = beat % 16 == 15;
    end
    at(628);
    rvalid = 1'b0;
    rlast  = 1'b0;

    // LLR words on their cycles, one stalled
    at(1000);
    llr_word(0, 1'b1);
    at(1001);
    llr_tvalid = 1'b0;
    at(1004);
    llr_word(1, 1'b1);
    at(1005);
    llr_tvalid = 1'b0;
    at(1008);
    llr_word(2, 1'b0);
    at(1010);
    llr_tready = 1'b1;
    at(1011);
    llr_word(3, 1'b1);
    at(1012);
    llr_tvalid = 1'b0;
  endtask

  task automatic violation_phase();
    // RE stream
    at(2000);
    re_tvalid = 1'b1;
    re_tready = 1'b0;
    at(2001);
    re_tvalid = 1'b0;
    at(2010);
    re_tvalid = 1'b1;
    re_tdata  = '0;
    at(2011);
    re_tdata  = '1;
    re_tready = 1'b1;
    at(2012);
    re_tvalid = 1'b0;

    // APB
    at(2020);
    apb_setup(12'h040, 1'b1);
    at(2021);
    apb_idle();
    at(2030);
    penable = 1'b1;
    at(2031);
    apb_idle();
    at(2040);
    apb_setup(12'h040, 1'b1);
    at(2041);
    penable = 1'b1;
    at(2042);
    apb_idle();
    at(2050);
    apb_setup(12'h040, 1'b1);
    at(2051);
    paddr   = 12'h044;
    penable = 1'b1;
    pready  = 1'b1;
    at(2052);
    apb_idle();
    at(2060);
    pready = 1'b1;
    at(2061);
    apb_idle();
    at(2070);
    apb_setup(12'h040, 1'b1);
    at(2071);
    penable = 1'b1;
    at(2072);
    pready = 1'b1;
    at(2073);
    apb_idle();
    at(2080);
    apb_setup(12'h040, 1'b1);
    at(2081);
    penable = 1'b1;
    pslverr = 1'b1;
    at(2082);
    pready = 1'b1;
    at(2083);
    apb_idle();

    // channel read address
    at(2100);
    ar_legal(32'h1000, 1'b0);
    at(2101);
    arvalid = 1'b0;
    at(2110);
    ar_legal(32'h1000, 1'b0);
    at(2111);
    ar_legal(32'h1200, 1'b1);
    at(2112);
    arvalid = 1'b0;
    at(2120);
    ar_legal(32'h1000, 1'b1);
    arsize = 3'd4;
    at(2121);
    arvalid = 1'b0;
    at(2130);
    ar_legal(32'h1000, 1'b1);
    arid = 3'd1;
    at(2131);
    arvalid = 1'b0;
    at(2140);
    ar_legal(32'h1000, 1'b1);
    arlen = 8'd16;
    at(2141);
    arvalid = 1'b0;
    at(2150);
    ar_legal(32'h1010, 1'b1);
    at(2151);
    arvalid = 1'b0;
    at(2160);
    ar_legal(32'h1fe0, 1'b1);
    arlen = 8'd1;
    at(2161);
    arvalid = 1'b0;
    at(2170);
    ar_legal(32'h1000, 1'b1);
    at(2171);
    ar_legal(32'h1200, 1'b1);
    at(2172);
    ar_legal(32'h1400, 1'b1);
    at(2173);
    arvalid = 1'b0;
    for (int burst = 0; burst < 9; burst++) begin
      at(2180 + tb_cycle_t'(burst));
      rvalid = 1'b1;
      rlast  = 1'b1;
    end
    at(2189);
    rvalid = 1'b0;
    rlast  = 1'b0;

    // channel read data
    at(2200);
    rvalid = 1'b1;
    rready = 1'b0;
    at(2201);
    rvalid = 1'b0;
    rready = 1'b1;
    at(2210);
    rvalid = 1'b1;
    rready = 1'b0;
    rdata  = '0;
    at(2211);
    rdata  = '1;
    rready = 1'b1;
    at(2212);
    rvalid = 1'b0;
    at(2220);
    rready = 1'b0;
    at(2221);
    rready = 1'b1;

    // LLR stream
    at(2300);
    llr_word(9, 1'b1);
    at(2301);
    llr_tvalid = 1'b0;
    at(2312);
    llr_word(5, 1'b1);
    at(2313);
    llr_tvalid = 1'b0;
    at(2319);
    llr_word(6, 1'b1);
    at(2320);
    llr_tvalid = 1'b0;
    at(2330);
    llr_word(7, 1'b0);
    at(2331);
    llr_tvalid = 1'b0;
    at(2332);
    llr_word(7, 1'b1);
    at(2333);
    llr_tvalid = 1'b0;
    at(2340);
    llr_word(8, 1'b0);
    at(2341);
    llr_tdata  = '0;
    llr_tready = 1'b1;
    at(2342);
    llr_tvalid = 1'b0;
    at(2350);
    llr_word(9, 1'b1);
    llr_tkeep = 32'h5;
    llr_tdata = 256'h00ff_00ff;
    at(2351);
    llr_tvalid = 1'b0;
    at(2360);
    llr_word(10, 1'b1);
    llr_tkeep = 32'h1;
    llr_tdata = 256'h1234;
    at(2361);
    llr_tvalid = 1'b0;
    at(2370);
    llr_word(10, 1'b1);
    at(2371);
    llr_tvalid = 1'b0;

    // reset, then rready one cycle early
    at(3000);
    rst_n = 1'b0;
    re_tready = 1'b0;
    rready = 1'b0;
    at(3002);
    re_tready = 1'b1;
    at(3003);
    re_tready = 1'b0;
    rready = 1'b1;
    at(3004);
    rready = 1'b0;
    at(3005);
    rst_n = 1'b1;
    at(3007);
    rready = 1'b1;

    // reads one cycle early and on the first allowed cycle
    at(FIRST_READ_AFTER_RESET - 1);
    ar_legal(32'h1000, 1'b1);
    at(FIRST_READ_AFTER_RESET);
    ar_legal(32'h1200, 1'b1);
    at(FIRST_READ_AFTER_RESET + 1);
    arvalid = 1'b0;
  endtask

  // CHECKING
  // Windows may overlap, and the latest violation started owns the cycle.
  function automatic int window_of(tb_cycle_t at_cycle);
    int owner = -1;
    for (int index = 0; index < VIOLATIONS; index++)
    if (at_cycle >= violations[index].start &&
          at_cycle < violations[index].start + tb_cycle_t'(WINDOW))
      owner = index;
    return owner;
  endfunction

  initial begin
    int unsigned checks;
    int unsigned fired[VIOLATIONS];
    int unsigned first_edge_fired;
    int unsigned stray;
    int unsigned late_reports;
    int lost_report;

    // rst_n is low from time zero, so the checker's flops get no falling edge before the
    // first clock edge, where re_tready is planted high.
    rst_n = 1'b0;
    apb_idle();
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    paddr = '0;
    re_tvalid = 1'b0;
    re_tready = 1'b0;
    re_tdata = '0;
    re_tuser = '0;
    arvalid = 1'b0;
    arready = 1'b0;
    araddr = '0;
    arlen = '0;
    arsize = 3'd5;
    arburst = 2'b01;
    arid = '0;
    arcache = 4'b0011;
    arprot = '0;
    rvalid = 1'b0;
    rready = 1'b0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    rid = '0;
    llr_tvalid = 1'b0;
    llr_tready = 1'b1;
    llr_tdata = '0;
    llr_tkeep = '0;
    llr_tuser = '0;
    llr_tlast = 1'b0;
    re_tready = 1'b1;
    at(1);
    re_tready = 1'b0;

    clean_phase();
    violation_phase();
    at(RUN_END);

    checks = 0;
    stray = 0;
    first_edge_fired = 0;
    foreach (fired[index]) fired[index] = 0;
    foreach (u_chk.failure_names[failure]) begin
      automatic string name = u_chk.failure_names[failure];
      automatic tb_cycle_t when = u_chk.failure_cycles[failure];
      automatic int index = window_of(when);
      // The read on the first allowed cycle after the reset lies inside the window of the
      // early read, so any failure on that cycle is counted as stray.
      if (when == 0 && name == "a_quiet_in_reset") begin
        first_edge_fired++;
      end else if (when < CLEAN_END || when == FIRST_READ_AFTER_RESET || index < 0 ||
                   (name != violations[index].target && name != violations[index].allowed))
      begin
        $display("stray failure %s at cycle %0d", name, when);
        stray++;
      end else if (name == violations[index].target) begin
        fired[index]++;
      end
    end
    foreach (violations[index]) begin
      checks++;
      if (fired[index] == 0)
        $fatal(
            1,
            "%s did not fire for the violation at cycle %0d",
            violations[index].target,
            violations[index].start
        );
    end
    checks++;
    if (first_edge_fired == 0)
      $fatal(1, "a_quiet_in_reset did not fire for re_tready high on the first edge only");
    if (stray != 0) $fatal(1, "%0d failures outside the planted violations", stray);
    checks++;
    if (u_chk.words_missing() != 0)
      $fatal(1, "checker counts %0d missing words, expected none", u_chk.words_missing());
    checks++;
    if (u_missing_chk.words_missing() != 1)
      $fatal(
          1, "second checker counts %0d missing words, expected 1", u_missing_chk.words_missing()
      );
    checks++;
    late_reports = 0;
    foreach (u_missing_chk.failure_names[failure])
    if (u_missing_chk.failure_names[failure] == "a_word_not_late" &&
          u_missing_chk.failure_cycles[failure] >= 3505)
      late_reports++;
    if (late_reports == 0) $fatal(1, "second checker did not report the missing word as late");
    checks++;
    lost_report = -1;
    foreach (u_lost_chk.failure_names[failure])
    if (lost_report < 0 && u_lost_chk.failure_cycles[failure] != 0) lost_report = failure;
    if (lost_report < 0 || u_lost_chk.failure_names[lost_report] != "a_lost_word_not_taken" ||
        u_lost_chk.failure_cycles[lost_report] != 1004)
      $fatal(1, "third checker did not report the lost word taken at cycle 1004 first");
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
