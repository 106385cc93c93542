package asd_tb_pkg;

  // Each testbench uses only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  typedef logic [63:0] tb_cycle_t;

  // NR SYMBOL TIMING AT 333 MHZ
  localparam int unsigned SLOT_CYCLES = 166500;
  localparam int unsigned SYMBOLS_PER_SLOT = 14;
  localparam int unsigned LONG_SYMBOL_CYCLES = 12054;
  localparam longint unsigned SHORT_SYMBOL_NUM = 380175;  // 11,880.46875 cycles in 32nds
  localparam longint unsigned SHORT_SYMBOL_DEN = 32;

  // Strobe offset of a symbol from the first strobe of its slot
  function automatic tb_cycle_t nr_symbol_offset(int unsigned symbol);
    if (symbol == 0) return 0;
    return tb_cycle_t'(LONG_SYMBOL_CYCLES) +
        tb_cycle_t'(longint'(symbol) - 1) * SHORT_SYMBOL_NUM / SHORT_SYMBOL_DEN;
  endfunction

  // RANDOM
  function automatic logic [31:0] xorshift32(logic [31:0] state);
    logic [31:0] next = (state == '0) ? 32'h1234_5678 : state;
    next ^= next << 13;
    next ^= next >> 17;
    next ^= next << 5;
    return next;
  endfunction

  // FILE READING
  // Returns 1 with the next record's line and kind, or 0 at the end of the file.
  function automatic bit next_record(input int fd, output string line, output string kind);
    string text;
    forever begin
      if ($fgets(text, fd) == 0) return 0;
      if ($sscanf(text, "%s", kind) != 1) continue;
      if (kind.substr(0, 0) == "#") continue;
      line = text;
      return 1;
    end
  endfunction

  function automatic int open_or_die(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    return fd;
  endfunction

  function automatic void bad_record(string path, string line);
    $fatal(1, "%s: cannot parse record: %s", path, line);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
