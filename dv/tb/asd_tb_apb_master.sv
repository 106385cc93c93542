module asd_tb_apb_master
  import asd_tb_pkg::*;
#(
    parameter bit STOP_ON_ERROR = 1'b1,
    parameter int ADDR_W = 12
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  tb_cycle_t                cycle,
    output logic        [ADDR_W-1:0] paddr,
    output logic                     psel,
    output logic                     penable,
    output logic                     pwrite,
    output logic        [      31:0] pwdata,
    output logic        [       3:0] pstrb,
    output logic        [       2:0] pprot,
    input  logic                     pready,
    input  logic        [      31:0] prdata,
    input  logic                     pslverr,
    output int unsigned              checks,
    output int unsigned              errors
);

  typedef struct {
    tb_cycle_t   cycle;
    logic        write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic        slverr;
    bit          check;
  } transfer_t;

  typedef struct {
    tb_cycle_t   cycle;
    logic [31:0] addr;
  } completion_t;

  transfer_t queue[$];
  completion_t completions[$];  // cycles on which an access must complete
  int unsigned completions_judged;
  int unsigned issued;
  int unsigned completed;
  int unsigned abandoned;
  int unsigned abandon_expected = 0;  // accesses the stimulus intends to be abandoned
  tb_cycle_t abandon_from = '1;  // from this cycle on, an access meeting a reset is dropped
  logic [31:0] last_rdata;
  int unsigned error_count;
  int unsigned check_count;

  assign checks = check_count;
  assign errors = error_count;

  // LOADING
  // Stimulus records are queued in file order, ahead of any task call made later.
  task automatic load(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    transfer_t transfer;
    completion_t completion;
    while (next_record(
        fd, line, kind
    )) begin
      transfer.mask  = '1;
      transfer.check = 1'b1;
      if (kind == "wr") begin
        transfer.write = 1'b1;
        if ($sscanf(
                line,
                "%s %d %h %h %d",
                kind,
                transfer.cycle,
                transfer.addr,
                transfer.data,
                transfer.slverr
            ) != 5)
          bad_record(path, line);
        transfer.mask = '0;
      end else if (kind == "abandon") begin
        if ($sscanf(line, "%s %d %d", kind, abandon_from, abandon_expected) != 3)
          bad_record(path, line);
        continue;
      end else if (kind == "pready") begin
        if ($sscanf(line, "%s %d %h", kind, completion.cycle, completion.addr) != 3)
          bad_record(path, line);
        completions.push_back(completion);
        continue;
      end else if (kind == "rd") begin
        transfer.write = 1'b0;
        if ($sscanf(
                line,
                "%s %d %h %h %h %d",
                kind,
                transfer.cycle,
                transfer.addr,
                transfer.data,
                transfer.mask,
                transfer.slverr
            ) != 6)
          bad_record(path, line);
      end else begin
        continue;
      end
      queue.push_back(transfer);
    end
    $fclose(fd);
  endtask

  function automatic int unsigned pending_count();
    return queue.size() - completed;
  endfunction

  function automatic int unsigned abandoned_count();
    return abandoned;
  endfunction

  function automatic int unsigned abandoned_intended();
    return abandon_expected;
  endfunction

  // Expectations are judged in the order they are given, so they must come in cycle order.
  function automatic void expect_completion(tb_cycle_t at, logic [31:0] addr);
    completions.push_back('{at, addr});
  endfunction

  function automatic void finish();
    for (int unsigned index = completions_judged; index < completions.size(); index++)
    report($sformatf(
           "access to %h due on cycle %0d never judged, the run ended first",
           completions[index].addr,
           completions[index].cycle
           ));
  endfunction

  // TASKS
  task automatic run(transfer_t transfer);
    int unsigned ticket;
    queue.push_back(transfer);
    ticket = queue.size();
    wait (completed >= ticket);
  endtask

  task automatic write(logic [31:0] addr, logic [31:0] data);
    transfer_t transfer = '{0, 1'b1, addr, data, 32'h0, 1'b0, 1'b1};
    run(transfer);
  endtask

  task automatic write_expect_error(logic [31:0] addr, logic [31:0] data);
    transfer_t transfer = '{0, 1'b1, addr, data, 32'h0, 1'b1, 1'b1};
    run(transfer);
  endtask

  task automatic read(logic [31:0] addr, output logic [31:0] data);
    transfer_t transfer = '{0, 1'b0, addr, 32'h0, 32'h0, 1'b0, 1'b0};
    run(transfer);
    data = last_rdata;
  endtask

  task automatic read_check(logic [31:0] addr, logic [31:0] expect_data, logic [31:0] mask);
    transfer_t transfer = '{0, 1'b0, addr, expect_data, mask, 1'b0, 1'b1};
    run(transfer);
  endtask

  function automatic void report(string text);
    error_count++;
    if (STOP_ON_ERROR) $fatal(1, "apb master: %s", text);
    else $display("apb master: %s", text);
  endfunction

  // COMPLETION
  // By default an access is held through a reset until pready. From the cycle of an abandon
  // record on, an access in its access phase with rst_n low is dropped instead, as software
  // would do, and counts as completed without a check. The stimulus starts it again.
  initial begin
    completed = 0;
    abandoned = 0;
    error_count = 0;
    check_count = 0;
    completions_judged = 0;
    last_rdata = '0;
    forever begin
      @(posedge clk);

      // Completion cycles
      while (completions_judged < completions.size() &&
             completions[completions_judged].cycle <= cycle) begin
        completion_t due;
        due = completions[completions_judged];
        check_count++;
        if (due.cycle != cycle || !(psel && penable && pready) || paddr !== ADDR_W'(due.addr))
          report($sformatf(
                 "access to %h must complete on cycle %0d: psel %b penable %b pready %b paddr %h",
                 due.addr,
                 due.cycle,
                 psel,
                 penable,
                 pready,
                 paddr
                 ));
        completions_judged++;
      end

      if (psel && penable && !rst_n && cycle >= abandon_from) begin
        abandoned++;
        completed <= completed + 1;
      end else if (psel && penable && pready) begin
        transfer_t transfer;
        string operation;
        transfer   = queue[completed];
        operation  = transfer.write ? "write" : "read";
        last_rdata = prdata;
        if (transfer.check) begin
          check_count++;
          if (pslverr !== transfer.slverr)
            report($sformatf(
                   "%s %h at cycle %0d: pslverr %0d, expected %0d",
                   operation,
                   transfer.addr,
                   cycle,
                   pslverr,
                   transfer.slverr
                   ));
          if (!transfer.write && (prdata & transfer.mask) !== (transfer.data & transfer.mask))
            report($sformatf(
                   "read %h at cycle %0d: got %h, expected %h under mask %h",
                   transfer.addr,
                   cycle,
                   prdata,
                   transfer.data,
                   transfer.mask
                   ));
        end
        completed <= completed + 1;
      end
    end
  end

  // DRIVE
  initial begin
    bit in_access;
    in_access = 1'b0;
    issued = 0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    forever begin
      @(negedge clk);
      if (in_access && completed == issued) begin
        in_access = 1'b0;
        psel = 1'b0;
        penable = 1'b0;
      end
      if (psel && !penable) begin
        penable   = 1'b1;
        in_access = 1'b1;
      end else if (!psel && issued < queue.size() && queue[issued].cycle <= cycle) begin
        paddr = ADDR_W'(queue[issued].addr);
        pwrite = queue[issued].write;
        pwdata = queue[issued].write ? queue[issued].data : '0;
        pstrb = queue[issued].write ? 4'hf : 4'h0;
        psel = 1'b1;
        penable = 1'b0;
        issued++;
      end
    end
  end

endmodule
