module asd_tb_re_source
  import asd_tb_pkg::*;
(
    input  logic                clk,
    input  tb_cycle_t           cycle,
    output logic                tvalid,
    input  logic                tready,
    output logic        [255:0] tdata,
    output logic        [ 15:0] tuser,
    output int unsigned         beats_taken
);

  typedef struct {
    tb_cycle_t    cycle;
    logic [15:0]  user;
    logic [255:0] data;
  } beat_t;

  typedef struct {
    tb_cycle_t   cycle;
    logic [15:0] user;
  } take_t;

  beat_t beats[$];
  take_t takes[$];  // cycle on which each beat must be taken, when the case gives them
  tb_cycle_t taken_cycle[$];

  // LOADING
  task automatic load(string path);
    int fd = open_or_die(path);
    string line;
    string kind;
    beat_t beat;
    take_t take;
    tb_cycle_t last_cycle;
    last_cycle = 0;
    while (next_record(
        fd, line, kind
    )) begin
      if (kind == "take") begin
        if ($sscanf(line, "%s %d %h", kind, take.cycle, take.user) != 3) bad_record(path, line);
        takes.push_back(take);
        continue;
      end
      if (kind != "re") continue;
      if ($sscanf(line, "%s %d %h %h", kind, beat.cycle, beat.user, beat.data) != 4)
        bad_record(path, line);
      if (beat.cycle < last_cycle) $fatal(1, "%s: re records out of cycle order: %s", path, line);
      last_cycle = beat.cycle;
      beats.push_back(beat);
    end
    $fclose(fd);
    if (takes.size() != 0 && takes.size() != beats.size())
      $fatal(1, "%s: %0d take records for %0d beats", path, takes.size(), beats.size());
  endtask

  function automatic int unsigned beat_count();
    return beats.size();
  endfunction

  // HANDSHAKE
  // With take records, tready is checked on every cycle a beat is offered: low before the
  // beat's take cycle and high on it.
  initial begin
    int unsigned index;
    forever begin
      @(posedge clk);
      if (tvalid && takes.size() != 0) begin
        index = taken_cycle.size();
        if (tuser !== takes[index].user)
          $fatal(
              1,
              "re source: beat %0d has tuser %h, its take record %h",
              index,
              tuser,
              takes[index].user
          );
        if (tready && cycle != takes[index].cycle)
          $fatal(
              1,
              "re source: beat %0d (tuser %h) taken at cycle %0d, expected %0d",
              index,
              tuser,
              cycle,
              takes[index].cycle
          );
        if (!tready && cycle == takes[index].cycle)
          $fatal(
              1,
              "re source: tready low at cycle %0d, beat %0d (tuser %h) due to be taken",
              cycle,
              index,
              tuser
          );
      end
      if (tvalid && tready) taken_cycle.push_back(cycle);
    end
  end

  // DRIVE
  initial begin
    int unsigned beats_shown;
    beats_shown = 0;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    beats_taken = 0;
    forever begin
      @(negedge clk);
      beats_taken = taken_cycle.size();
      if (tvalid && beats_taken == beats_shown) tvalid = 1'b0;
      if (!tvalid && beats_shown < beats.size() && beats[beats_shown].cycle <= cycle) begin
        tdata  = beats[beats_shown].data;
        tuser  = beats[beats_shown].user;
        tvalid = 1'b1;
        beats_shown++;
      end
    end
  end

endmodule
