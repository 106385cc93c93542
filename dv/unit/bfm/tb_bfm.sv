module tb_bfm;

  import asd_tb_pkg::*;

  localparam int HALF_PERIOD = 1500;
  localparam int FAULT_SINKS = 4;
  localparam int MEM_BURSTS = 300;

  // The sinks with planted faults must report exactly these counts. A word that never comes is
  // reported once when it is due and once at the end of the run.
  localparam int EXPECTED_FAULTS[FAULT_SINKS] = '{1, 1, 2, 1};
  localparam string FAULT_FILE[FAULT_SINKS] = '{
      "expected_bad_value.txt",
      "expected_bad_cycle.txt",
      "expected_missing.txt",
      "expected_extra.txt"
  };
  localparam int APB_PLANTED_FAULTS = 3;
  localparam tb_cycle_t APB_IDLE_CYCLE = 10;  // no access completes on this cycle
  localparam string DEFAULT_CASE = "dv/tests/cases/bfm";

  // Independent strobe cycles of the train "nr 100 3 12 4" and the single strobe at 40,000
  localparam int STROBES = 5;
  localparam tb_cycle_t STROBE_CYCLE[STROBES] = '{100, 11980, 23861, 35915, 40000};
  localparam int STROBE_SLOT[STROBES] = '{3, 3, 4, 4, 7};
  localparam int STROBE_SYMBOL[STROBES] = '{12, 13, 0, 1, 5};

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

  // SOURCE, LOOPBACK AND SINKS
  logic re_tvalid;
  logic re_tready;
  logic [255:0] re_tdata;
  logic [15:0] re_tuser;
  int unsigned beats_taken;

  logic llr_tvalid;
  logic llr_tready;
  logic [255:0] llr_tdata;
  logic [31:0] llr_tkeep;
  logic [16:0] llr_tuser;
  logic llr_tlast;
  int unsigned llr_checks;
  int unsigned llr_errors;
  int unsigned llr_words;

  bit run_done;
  bit fault_finished[FAULT_SINKS];
  // The sinks with planted faults watch the stream and never drive tready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fault_ready[FAULT_SINKS];
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned fault_checks[FAULT_SINKS];
  int unsigned fault_errors[FAULT_SINKS];
  int unsigned fault_words[FAULT_SINKS];

  asd_tb_re_source u_source (
      .clk(clk),
      .cycle(cycle),
      .tvalid(re_tvalid),
      .tready(re_tready),
      .tdata(re_tdata),
      .tuser(re_tuser),
      .beats_taken(beats_taken)
  );

  bfm_loopback u_loopback (
      .clk(clk),
      .cycle(cycle),
      .in_tvalid(re_tvalid),
      .in_tready(re_tready),
      .in_tdata(re_tdata),
      .in_tuser(re_tuser),
      .out_tvalid(llr_tvalid),
      .out_tready(llr_tready),
      .out_tdata(llr_tdata),
      .out_tkeep(llr_tkeep),
      .out_tuser(llr_tuser),
      .out_tlast(llr_tlast)
  );

  asd_tb_llr_sink #(
      .STALL_PERCENT(30),
      .STALL_SEED(32'h2468)
  ) u_sink (
      .clk(clk),
      .cycle(cycle),
      .tvalid(llr_tvalid),
      .tready(llr_tready),
      .tdata(llr_tdata),
      .tkeep(llr_tkeep),
      .tuser(llr_tuser),
      .tlast(llr_tlast),
      .ready_drive(llr_tready),
      .checks(llr_checks),
      .errors(llr_errors),
      .words_taken(llr_words)
  );

  // This sink expects no word and sees tvalid on the first edge alone, where it must report
  // one extra word.
  logic first_edge_tvalid;
  int unsigned first_edge_errors;
  /* verilator lint_off UNUSEDSIGNAL */
  logic first_edge_ready;
  int unsigned first_edge_checks;
  int unsigned first_edge_words;
  /* verilator lint_on UNUSEDSIGNAL */

  asd_tb_llr_sink #(
      .STOP_ON_ERROR(1'b0)
  ) u_first_edge_sink (
      .clk(clk),
      .cycle(cycle),
      .tvalid(first_edge_tvalid),
      .tready(1'b0),
      .tdata(llr_tdata),
      .tkeep(llr_tkeep),
      .tuser(llr_tuser),
      .tlast(llr_tlast),
      .ready_drive(first_edge_ready),
      .checks(first_edge_checks),
      .errors(first_edge_errors),
      .words_taken(first_edge_words)
  );

  initial begin
    string case_dir;
    first_edge_tvalid = 1'b1;
    case_dir = DEFAULT_CASE;
    void'($value$plusargs("case=%s", case_dir));
    u_first_edge_sink.load_expected({case_dir, "/expected_none.txt"});
    @(negedge clk);
    first_edge_tvalid = 1'b0;
  end

  for (genvar sink = 0; sink < FAULT_SINKS; sink++) begin : g_fault_sink
    asd_tb_llr_sink #(
        .STOP_ON_ERROR(1'b0)
    ) u_fault_sink (
        .clk(clk),
        .cycle(cycle),
        .tvalid(llr_tvalid),
        .tready(llr_tready),
        .tdata(llr_tdata),
        .tkeep(llr_tkeep),
        .tuser(llr_tuser),
        .tlast(llr_tlast),
        .ready_drive(fault_ready[sink]),
        .checks(fault_checks[sink]),
        .errors(fault_errors[sink]),
        .words_taken(fault_words[sink])
    );

    initial begin
      string case_dir;
      fault_finished[sink] = 1'b0;
      case_dir = DEFAULT_CASE;
      void'($value$plusargs("case=%s", case_dir));
      u_fault_sink.load_expected({case_dir, "/", FAULT_FILE[sink]});
      wait (run_done);
      u_fault_sink.finish();
      fault_finished[sink] = 1'b1;
    end
  end

  // APB
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  int unsigned apb_checks;
  int unsigned apb_errors;
  int unsigned apb_accesses;

  asd_tb_apb_master #(
      .STOP_ON_ERROR(1'b0)
  ) u_apb (
      .clk(clk),
      .rst_n(1'b1),
      .cycle(cycle),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .checks(apb_checks),
      .errors(apb_errors)
  );

  bfm_apb_slave u_apb_slave (
      .clk(clk),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .accesses(apb_accesses)
  );

  // AXI MEMORY
  logic mem_rst_n;
  logic arvalid;
  logic arready;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arid;
  logic rvalid;
  logic rready;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [2:0] rid;
  int unsigned axi_checks;
  int unsigned axi_errors;
  int unsigned axi_bursts;
  int unsigned axi_peak;
  int unsigned axi_fill_reads;

  asd_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .cycle(cycle),
      .arvalid(arvalid),
      .arready(arready),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arid(arid),
      .rvalid(rvalid),
      .rready(rready),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rid(rid)
  );

  bfm_axi_master #(
      .BURSTS(MEM_BURSTS)
  ) u_axi_master (
      .clk(clk),
      .cycle(cycle),
      .arvalid(arvalid),
      .arready(arready),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arid(arid),
      .rvalid(rvalid),
      .rready(rready),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rid(rid),
      .checks(axi_checks),
      .errors(axi_errors),
      .bursts_done(axi_bursts),
      .peak_outstanding(axi_peak),
      .fill_reads(axi_fill_reads)
  );

  // STROBES
  logic sym_strobe;
  logic [7:0] sym_slot;
  logic [3:0] sym_index;
  int unsigned strobes_sent;
  int unsigned strobes_seen;
  int unsigned strobe_errors;

  asd_tb_strobe u_strobe (
      .clk(clk),
      .cycle(cycle),
      .sym_strobe(sym_strobe),
      .sym_slot(sym_slot),
      .sym_index(sym_index),
      .strobes_sent(strobes_sent)
  );

  initial begin
    strobes_seen  = 0;
    strobe_errors = 0;
    forever begin
      @(posedge clk);
      if (sym_strobe) begin
        if (strobes_seen >= STROBES || cycle != STROBE_CYCLE[strobes_seen] ||
            32'(sym_slot) != STROBE_SLOT[strobes_seen] ||
            32'(sym_index) != STROBE_SYMBOL[strobes_seen]) begin
          strobe_errors++;
          $display("strobe at cycle %0d slot %0d symbol %0d unexpected", cycle, sym_slot,
                   sym_index);
        end
        strobes_seen++;
      end
    end
  end

  // NR spacing facts: one slot is 166,500 cycles, symbol 0 lasts 12,054, six of the other
  // thirteen last 11,881 and seven last 11,880.
  function automatic int unsigned nr_spacing_errors();
    int unsigned errors = 0;
    int unsigned long_count = 0;
    int unsigned short_count = 0;
    if (nr_symbol_offset(1) != 12054) errors++;
    for (int unsigned symbol = 1; symbol < SYMBOLS_PER_SLOT; symbol++) begin
      tb_cycle_t next = symbol + 1 < SYMBOLS_PER_SLOT ? nr_symbol_offset(
          symbol + 1
      ) : tb_cycle_t'(SLOT_CYCLES);
      tb_cycle_t length = next - nr_symbol_offset(symbol);
      if (length == 11881) long_count++;
      else if (length == 11880) short_count++;
      else errors++;
    end
    if (long_count != 6 || short_count != 7) errors++;
    return errors;
  endfunction

  // RUN
  initial begin
    string case_dir;
    string stimulus;
    tb_cycle_t end_cycle;
    logic [31:0] read_value;
    int unsigned checks;
    int fd;
    string line;
    string kind;

    run_done = 1'b0;
    case_dir = DEFAULT_CASE;
    void'($value$plusargs("case=%s", case_dir));
    stimulus  = {case_dir, "/stimulus.txt"};
    mem_rst_n = 1'b0;

    u_source.load(stimulus);
    u_apb.load(stimulus);
    u_apb.expect_completion(APB_IDLE_CYCLE, 32'h004);
    u_strobe.load(stimulus);
    u_sink.load_expected({case_dir, "/expected.txt"});
    u_mem.load({case_dir, "/memory.txt"});

    end_cycle = 0;
    fd = open_or_die(stimulus);
    while (next_record(
        fd, line, kind
    ))
    if (kind == "end" && $sscanf(line, "%s %d", kind, end_cycle) != 2) bad_record(stimulus, line);
    $fclose(fd);
    if (end_cycle == 0) $fatal(1, "%s has no end record", stimulus);

    repeat (4) @(negedge clk);
    mem_rst_n = 1'b1;

    // register tasks after the file's accesses
    wait (cycle >= 4000);
    u_apb.write(32'h010, 32'hcafe_f00d);
    u_apb.read(32'h010, read_value);
    if (read_value != 32'hcafe_f00d) $fatal(1, "apb read task returned %h", read_value);
    u_apb.read_check(32'h010, 32'h0000_f00d, 32'h0000_ffff);
    u_apb.write_expect_error(32'h200, 32'h1);

    while (cycle < end_cycle) @(posedge clk);

    // CHECKS
    u_sink.finish();
    run_done = 1'b1;
    foreach (fault_finished[sink]) wait (fault_finished[sink]);
    @(negedge clk);
    foreach (fault_errors[sink]) begin
      if (fault_errors[sink] != EXPECTED_FAULTS[sink])
        $fatal(
            1,
            "sink with %s reported %0d errors, expected %0d",
            FAULT_FILE[sink],
            fault_errors[sink],
            EXPECTED_FAULTS[sink]
        );
      if (fault_words[sink] != llr_words)
        $fatal(
            1,
            "sink with %s counted %0d words, expected %0d",
            FAULT_FILE[sink],
            fault_words[sink],
            llr_words
        );
    end
    u_first_edge_sink.finish();
    if (first_edge_errors != 1)
      $fatal(
          1,
          "sink reported %0d errors for a word on the first edge alone, expected 1",
          first_edge_errors
      );
    if (llr_errors != 0 || llr_words != u_sink.expected_count())
      $fatal(
          1, "sink: %0d errors, %0d of %0d words", llr_errors, llr_words, u_sink.expected_count()
      );
    if (beats_taken != u_source.beat_count())
      $fatal(1, "source: %0d of %0d beats taken", beats_taken, u_source.beat_count());
    u_apb.finish();
    if (apb_errors != APB_PLANTED_FAULTS)
      $fatal(1, "apb master reported %0d errors, expected %0d", apb_errors, APB_PLANTED_FAULTS);
    if (u_apb.pending_count() != 0 || apb_accesses == 0)
      $fatal(1, "apb: %0d accesses pending, %0d done", u_apb.pending_count(), apb_accesses);
    if (axi_errors != 0 || axi_bursts != MEM_BURSTS)
      $fatal(1, "axi memory: %0d errors, %0d of %0d bursts", axi_errors, axi_bursts, MEM_BURSTS);
    if (axi_peak != 8 || u_mem.max_pending != 8)
      $fatal(1, "axi memory: peak of %0d bursts outstanding, expected 8", axi_peak);
    if (u_mem.reordered == 0 || u_mem.error_beats == 0 || axi_fill_reads == 0)
      $fatal(
          1,
          "axi memory: %0d reordered bursts, %0d error beats, %0d unlisted reads",
          u_mem.reordered,
          u_mem.error_beats,
          axi_fill_reads
      );
    if (strobe_errors != 0 || strobes_seen != STROBES || strobes_sent != STROBES)
      $fatal(1, "strobes: %0d errors, %0d seen", strobe_errors, strobes_seen);
    if (nr_spacing_errors() != 0) $fatal(1, "NR spacing function disagrees with the slot facts");

    checks = llr_checks + apb_checks + axi_checks + strobes_seen + SYMBOLS_PER_SLOT;
    foreach (fault_checks[sink]) checks += fault_checks[sink];
    checks += 1;
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
