module asd_tb_desc_pop_chk
  import asd_tb_pkg::*;
(
    input logic clk,
    input logic fetch_regs_desc_pop
);

  typedef struct {
    tb_cycle_t cycle;
    logic      level;
  } pop_level_t;

  pop_level_t  levels [$];
  int unsigned judged;

  initial begin
    string case_dir;
    string path;
    string line;
    string kind;
    int fd;
    pop_level_t entry;
    tb_cycle_t cycle;

    // LOADING
    judged = 0;
    if ($value$plusargs("case=%s", case_dir)) begin
      path = {case_dir, "/stimulus.txt"};
      fd   = open_or_die(path);
      while (next_record(
          fd, line, kind
      )) begin
        if (kind != "pop") continue;
        if ($sscanf(line, "%s %d %d", kind, entry.cycle, entry.level) != 3) bad_record(path, line);
        levels.push_back(entry);
      end
      $fclose(fd);
    end

    // JUDGING
    // The count starts at 0 on the first rising edge, as the testbench's cycle does.
    cycle = 0;
    forever begin
      @(posedge clk);
      while (judged < levels.size() && levels[judged].cycle <= cycle) begin
        if (levels[judged].cycle != cycle || fetch_regs_desc_pop !== levels[judged].level)
          $fatal(
              1,
              "descriptor queue: pop %b on cycle %0d, expected %b on cycle %0d",
              fetch_regs_desc_pop,
              cycle,
              levels[judged].level,
              levels[judged].cycle
          );
        judged++;
      end
      cycle++;
    end
  end

  final begin
    if (judged != levels.size())
      $error("descriptor queue: %0d pop records never judged", levels.size() - judged);
  end

endmodule
