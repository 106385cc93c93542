module asd_tb_axi_mem
  import asd_tb_pkg::*;
#(
    parameter int MAX_OUTSTANDING = 8,
    parameter int ID_W = 3,
    parameter logic [31:0] SEED = 32'h0bad_5eed,
    parameter int unsigned GAP_PERCENT = 10
) (
    input  logic                 clk,
    input  logic                 rst_n,    // own reset, never the block's
    input  tb_cycle_t            cycle,
    input  logic                 arvalid,
    output logic                 arready,
    input  logic      [    31:0] araddr,
    input  logic      [     7:0] arlen,
    input  logic      [     2:0] arsize,
    input  logic      [     1:0] arburst,
    input  logic      [ID_W-1:0] arid,
    output logic                 rvalid,
    input  logic                 rready,
    output logic      [   255:0] rdata,
    output logic      [     1:0] rresp,
    output logic                 rlast,
    output logic      [ID_W-1:0] rid
);

  localparam int BEAT_BYTES = 32;

  typedef struct {
    logic [31:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [ID_W-1:0] id;
    logic            fixed;
    tb_cycle_t       accepted;
    tb_cycle_t       eligible;
  } burst_t;

  typedef struct {
    logic [31:0] first;
    logic [31:0] last;
    logic [1:0]  resp;
  } error_range_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
  } read_t;

  logic [255:0] image[logic [31:0]];
  error_range_t error_ranges[$];
  int unsigned latency_min;
  int unsigned latency_max;
  int gap_record = -1;  // gap percentage from the memory image, -1 when it gives none
  logic [31:0] random_state;

  // Bursts accepted and not yet fully returned, in acceptance order
  burst_t pending[$];

  // Statistics read by the self-test
  int unsigned max_pending;
  int unsigned reordered;
  int unsigned error_beats;

  // Address handshakes against the ar records of the image, in order
  read_t reads_expected[$];
  bit reads_given;
  int unsigned read_checks;
  int unsigned read_errors;

  // Bursts whose first beat went out after their latency, because the data channel was busy
  int unsigned late_starts;
  int unsigned late_cycles_max;

  // Reset of the block alone, from the hold and cut records
  tb_cycle_t hold_first;
  tb_cycle_t hold_last;
  bit hold_given;
  tb_cycle_t cut_cycle;  // first cycle with the block's rst_n low
  bit cut_given;
  read_t reads_after_cut[$];
  read_t withdrawn;
  bit withdrawn_seen;
  int unsigned stale_bursts;
  int unsigned reset_checks;
  int unsigned reset_errors;

  // LOADING
  task automatic load(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    logic [31:0] addr;
    logic [255:0] data;
    error_range_t range;
    read_t read;
    int unsigned len;
    reads_given = 1'b0;
    read_checks = 0;
    read_errors = 0;
    hold_given  = 1'b0;
    cut_given   = 1'b0;
    latency_min = 1;
    latency_max = 256;
    gap_record  = -1;
    while (next_record(
        fd, line, kind
    )) begin
      if (kind == "m") begin
        if ($sscanf(line, "%s %h %h", kind, addr, data) != 3) bad_record(path, line);
        if (addr % BEAT_BYTES != 0) $fatal(1, "%s: unaligned beat: %s", path, line);
        image[addr] = data;
      end else if (kind == "err") begin
        if ($sscanf(line, "%s %h %h %d", kind, range.first, range.last, range.resp) != 4)
          bad_record(path, line);
        error_ranges.push_back(range);
      end else if (kind == "lat") begin
        if ($sscanf(line, "%s %d %d", kind, latency_min, latency_max) != 3) bad_record(path, line);
        if (latency_min < 1 || latency_max < latency_min) bad_record(path, line);
      end else if (kind == "gap") begin
        if ($sscanf(line, "%s %d", kind, gap_record) != 2) bad_record(path, line);
        if (gap_record < 0 || gap_record > 100) bad_record(path, line);
      end else if (kind == "ar") begin
        if ($sscanf(line, "%s %h %d", kind, read.addr, len) != 3 || len > 255)
          bad_record(path, line);
        read.len = 8'(len);
        if (cut_given) reads_after_cut.push_back(read);
        else reads_expected.push_back(read);
        reads_given = 1'b1;
      end else if (kind == "hold") begin
        if ($sscanf(line, "%s %d %d", kind, hold_first, hold_last) != 3 || hold_last < hold_first)
          bad_record(path, line);
        hold_given = 1'b1;
      end else if (kind == "cut") begin
        if ($sscanf(line, "%s %d", kind, cut_cycle) != 2 || cut_given) bad_record(path, line);
        cut_given = 1'b1;
      end else begin
        bad_record(path, line);
      end
    end
    $fclose(fd);
  endtask

  function automatic logic [255:0] fill_pattern(logic [31:0] addr);
    logic [255:0] data;
    for (int lane = 0; lane < 8; lane++) data[32*lane+:32] = addr ^ (32'h9e37_79b9 * (lane + 1));
    return data;
  endfunction

  function automatic logic [255:0] read_beat(logic [31:0] addr);
    if (image.exists(addr)) return image[addr];
    return fill_pattern(addr);
  endfunction

  function automatic logic [1:0] beat_resp(logic [31:0] addr);
    foreach (error_ranges[i]) begin
      if (addr >= error_ranges[i].first && addr <= error_ranges[i].last)
        return error_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic void check_read(logic [31:0] addr, logic [7:0] len);
    read_t expected;
    read_checks++;
    if (reads_expected.size() == 0) begin
      read_errors++;
      if (read_errors <= 10)
        $display(
            "memory: read %0d at %h with arlen %0d on cycle %0d, past the last expected read",
            read_checks,
            addr,
            len,
            cycle
        );
      return;
    end
    expected = reads_expected.pop_front();
    if (expected.addr != addr || expected.len != len) begin
      read_errors++;
      if (read_errors <= 10)
        $display(
            "memory: read %0d at %h with arlen %0d on cycle %0d, expected %h with arlen %0d",
            read_checks,
            addr,
            len,
            cycle,
            expected.addr,
            expected.len
        );
    end
  endfunction

  function automatic int unsigned reads_left();
    return reads_expected.size();
  endfunction

  function automatic int unsigned bursts_left();
    return pending.size();
  endfunction

  function automatic bit held_low(tb_cycle_t at);
    return hold_given && at >= hold_first && at <= hold_last;
  endfunction

  function automatic void reset_error(string text);
    reset_errors++;
    if (reset_errors <= 10) $display("memory: %s", text);
  endfunction

  // RESET OF THE BLOCK ALONE
  // The bursts expected after the fall of rst_n replace those still expected before it. With
  // arready held low on the cycle before the fall, an address must wait there and be withdrawn
  // by the reset without a handshake, and bursts must be outstanding to be drained.
  function automatic void cut_reads(logic waited, logic [31:0] waited_addr, logic [7:0] waited_len);
    reset_checks++;
    if (held_low(cut_cycle - 1)) begin
      stale_bursts = pending.size();
      if (!waited) reset_error($sformatf("no read address waits when rst_n falls on %0d", cycle));
      else if (reads_given && (reads_expected.size() == 0 ||
                               reads_expected[0].addr != waited_addr ||
                               reads_expected[0].len != waited_len))
        reset_error($sformatf(
                    "the address waiting when rst_n falls is %h with arlen %0d, not the next expected read",
                    waited_addr,
                    waited_len
                    ));
      if (arvalid) reset_error($sformatf("arvalid high on cycle %0d with rst_n low", cycle));
      if (stale_bursts == 0) reset_error("no burst outstanding when rst_n falls");
      withdrawn.addr = waited_addr;
      withdrawn.len  = waited_len;
      withdrawn_seen = waited;
    end
    reads_expected = reads_after_cut;
  endfunction

  function automatic logic [31:0] beat_addr(burst_t burst, int unsigned beat);
    logic [31:0] addr = burst.fixed ? burst.addr : burst.addr + (beat << burst.size);
    return addr & ~32'(BEAT_BYTES - 1);
  endfunction

  // ADDRESS CHANNEL
  // +mem_seed=<n> overrides the latency seed.
  initial begin
    logic waited;
    logic [31:0] waited_addr;
    logic [7:0] waited_len;
    random_state = SEED;
    void'($value$plusargs("mem_seed=%d", random_state));
    max_pending = 0;
    waited = 1'b0;
    waited_addr = '0;
    waited_len = '0;
    withdrawn_seen = 1'b0;
    stale_bursts = 0;
    reset_checks = 0;
    reset_errors = 0;
    forever begin
      @(posedge clk);
      if (cut_given && cycle == cut_cycle) cut_reads(waited, waited_addr, waited_len);
      if (withdrawn_seen && arvalid && arready && araddr == withdrawn.addr)
        reset_error($sformatf("the withdrawn address %h is taken on cycle %0d", araddr, cycle));
      waited = rst_n && arvalid && !arready;
      waited_addr = araddr;
      waited_len = arlen;
      if (rst_n && arvalid && arready) begin
        burst_t burst;
        int unsigned latency;
        random_state = xorshift32(random_state);
        burst.addr = araddr;
        burst.len = arlen;
        burst.size = arsize;
        burst.id = arid;
        burst.fixed = arburst == 2'b00;
        burst.accepted = cycle;
        latency = latency_min + random_state % (latency_max - latency_min + 1);
        burst.eligible = cycle + tb_cycle_t'(latency);
        pending.push_back(burst);
        if (reads_given) check_read(araddr, arlen);
        if (pending.size() > max_pending) max_pending = pending.size();
      end
    end
  end

  // DATA CHANNEL
  // The burst being returned is moved to the front of the pending queue when it is chosen, so
  // index 0 is always the active burst while a response is under way.
  bit r_taken;

  initial begin
    forever begin
      @(posedge clk);
      r_taken <= rvalid && rready;
    end
  end

  // The share of cycles on which a ready beat is held back comes from +mem_gap=<percent>, else
  // from a gap record of the memory image, else from the parameter.
  initial begin
    bit active;
    bit gap_plusarg;
    int unsigned beat;
    int unsigned gap_percent;
    logic [31:0] gap_state;
    gap_percent = GAP_PERCENT;
    gap_plusarg = $value$plusargs("mem_gap=%d", gap_percent);
    gap_state   = ~SEED;
    void'($value$plusargs("mem_seed=%d", gap_state));
    gap_state = ~gap_state;
    active = 1'b0;
    beat = 0;
    reordered = 0;
    error_beats = 0;
    late_starts = 0;
    late_cycles_max = 0;
    arready = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    rid = '0;
    forever begin
      @(negedge clk or negedge rst_n);
      if (!rst_n) begin
        pending.delete();
        active = 1'b0;
        beat = 0;
        arready = 1'b0;
        rvalid = 1'b0;
        rlast = 1'b0;
        @(posedge rst_n);
        continue;
      end

      // retire the beat taken at the last edge
      if (rvalid && r_taken) begin
        if (rlast) begin
          void'(pending.pop_front());
          active = 1'b0;
          beat   = 0;
        end else begin
          beat++;
        end
        rvalid = 1'b0;
      end

      // choose the oldest eligible burst whose ID has no older burst pending
      if (!active) begin
        for (int i = 0; i < pending.size(); i++) begin
          bit blocked;
          blocked = 1'b0;
          for (int j = 0; j < i; j++) if (pending[j].id == pending[i].id) blocked = 1'b1;
          if (!blocked && pending[i].eligible <= cycle) begin
            burst_t chosen;
            chosen = pending[i];
            if (i != 0) reordered++;
            pending.delete(i);
            pending.push_front(chosen);
            active = 1'b1;
            beat   = 0;
            break;
          end
        end
      end

      if (!gap_plusarg && gap_record >= 0) gap_percent = gap_record;
      gap_state = xorshift32(gap_state);
      if (active && !rvalid && gap_state % 100 >= gap_percent) begin
        logic [31:0] addr;
        addr  = beat_addr(pending[0], beat);
        rdata = read_beat(addr);
        rresp = beat_resp(addr);
        if (rresp != 2'b00) error_beats++;
        rid = pending[0].id;
        rlast = (beat == int'(pending[0].len));
        rvalid = 1'b1;
        if (beat == 0 && cycle > pending[0].eligible) begin
          late_starts++;
          if (int'(cycle - pending[0].eligible) > late_cycles_max)
            late_cycles_max = int'(cycle - pending[0].eligible);
        end
      end

      arready = pending.size() < MAX_OUTSTANDING && !held_low(cycle);
    end
  end

endmodule
