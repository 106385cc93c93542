module asd_tb_strobe
  import asd_tb_pkg::*;
(
    input  logic              clk,
    input  tb_cycle_t         cycle,
    output logic              sym_strobe,
    output logic        [7:0] sym_slot,
    output logic        [3:0] sym_index,
    output int unsigned       strobes_sent
);

  typedef struct {
    tb_cycle_t  cycle;
    logic [7:0] slot;
    logic [3:0] symbol;
  } strobe_t;

  strobe_t strobes[$];

  // Adds count strobes at NR spacing, the first on the given cycle.
  task automatic add_train(tb_cycle_t first, int unsigned slot, int unsigned symbol,
                           int unsigned count);
    tb_cycle_t slot_start = first - nr_symbol_offset(symbol);
    if (symbol >= SYMBOLS_PER_SLOT) $fatal(1, "strobe train starts at symbol %0d", symbol);
    for (int unsigned n = 0; n < count; n++) begin
      add_strobe(slot_start + nr_symbol_offset(symbol), slot, symbol);
      symbol++;
      if (symbol == SYMBOLS_PER_SLOT) begin
        symbol = 0;
        slot   = (slot + 1) % 256;
        slot_start += tb_cycle_t'(SLOT_CYCLES);
      end
    end
  endtask

  task automatic add_strobe(tb_cycle_t at, int unsigned slot, int unsigned symbol);
    strobe_t entry;
    int position = strobes.size();
    if (slot > 255 || symbol > 15)
      $fatal(1, "strobe slot %0d symbol %0d out of range", slot, symbol);
    entry.cycle  = at;
    entry.slot   = 8'(slot);
    entry.symbol = 4'(symbol);
    while (position > 0 && strobes[position-1].cycle > at) position--;
    if (position > 0 && strobes[position-1].cycle == at) $fatal(1, "two strobes on cycle %0d", at);
    strobes.insert(position, entry);
  endtask

  // LOADING
  task automatic load(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    tb_cycle_t at;
    int unsigned slot;
    int unsigned symbol;
    int unsigned count;
    while (next_record(
        fd, line, kind
    )) begin
      if (kind == "strobe") begin
        if ($sscanf(line, "%s %d %d %d", kind, at, slot, symbol) != 4) bad_record(path, line);
        if (slot > 255 || symbol > 15) bad_record(path, line);
        add_strobe(at, slot, symbol);
      end else if (kind == "nr") begin
        if ($sscanf(line, "%s %d %d %d %d", kind, at, slot, symbol, count) != 5)
          bad_record(path, line);
        if (slot > 255) bad_record(path, line);
        add_train(at, slot, symbol, count);
      end
    end
    $fclose(fd);
  endtask

  function automatic int unsigned strobe_count();
    return strobes.size();
  endfunction

  // DRIVE
  initial begin
    int unsigned next;
    next = 0;
    sym_strobe = 1'b0;
    sym_slot = '0;
    sym_index = '0;
    strobes_sent = 0;
    forever begin
      @(negedge clk);
      sym_strobe = 1'b0;
      if (next < strobes.size() && strobes[next].cycle < cycle)
        $fatal(1, "strobe for cycle %0d added after its cycle", strobes[next].cycle);
      if (next < strobes.size() && strobes[next].cycle == cycle) begin
        sym_strobe = 1'b1;
        sym_slot   = strobes[next].slot;
        sym_index  = strobes[next].symbol;
        next++;
        strobes_sent = next;
      end
    end
  end

endmodule
