module asd_tb_deadline_miss_chk
  import asd_tb_pkg::*;
(
    input logic clk,
    input logic disp_regs_deadline_miss
);

  tb_cycle_t   misses [$];
  int unsigned judged;
  int unsigned wrong;
  bit          active;

  initial begin
    string path;
    string line;
    string kind;
    int fd;
    tb_cycle_t miss_cycle;
    tb_cycle_t cycle;

    // LOADING
    // Without the plusarg the pulses go unjudged, as in the tests that do not ask for them.
    judged = 0;
    wrong  = 0;
    active = $value$plusargs("deadline_misses=%s", path);
    if (active) begin
      fd = open_or_die(path);
      while (next_record(
          fd, line, kind
      )) begin
        if (kind != "miss") continue;
        if ($sscanf(line, "%s %d", kind, miss_cycle) != 2) bad_record(path, line);
        misses.push_back(miss_cycle);
      end
      $fclose(fd);
      $display("- deadline misses: %0d expected pulses", misses.size());
    end

    // JUDGING
    // The count starts at 0 on the first rising edge, as the testbench's cycle does.
    cycle = 0;
    forever begin
      @(posedge clk);
      if (active) begin
        while (judged < misses.size() && misses[judged] < cycle) begin
          $error("deadline miss: no pulse on cycle %0d", misses[judged]);
          wrong++;
          judged++;
        end
        if (judged < misses.size() && misses[judged] == cycle) begin
          if (disp_regs_deadline_miss !== 1'b1) begin
            $error("deadline miss: no pulse on cycle %0d", cycle);
            wrong++;
          end
          judged++;
        end else if (disp_regs_deadline_miss !== 1'b0) begin
          $error("deadline miss: pulse on cycle %0d, which the model does not expect", cycle);
          wrong++;
        end
      end
      cycle++;
    end
  end

  final begin
    if (active && judged != misses.size())
      $error("deadline miss: %0d expected pulses never judged", misses.size() - judged);
    if (active) $display("- deadline misses: %0d of %0d judged, %0d wrong", judged, misses.size(), wrong);
  end

endmodule
