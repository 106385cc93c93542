// Unit test of asd_llr against the reference model's LLR vectors.
module tb_llr;
  import asd_pkg::*;

  localparam int LATENCY = 4;
  localparam int MAX_VECTORS = 100000;

  typedef struct {
    result_t result;
    logic [7:0] scale;
    int clip;
    int order;
    int count;
    llr_word_t expected;
  } vector_t;

  typedef struct {
    llr_word_t expected;
    longint due;
    int line;
  } pending_t;

  logic clk;
  logic rst_n;
  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table;
  logic pe_llr_result_valid;
  result_t pe_llr_result;
  logic pe_llr_result_ready;
  logic llr_regs_nodes_valid;
  logic [BUDGET_W-1:0] llr_regs_nodes;
  logic llr_egr_word_valid;
  llr_word_t llr_egr_word;

  vector_t vectors[$];
  pending_t pending[$];
  longint cycle;
  int checks;
  int errors;

  asd_llr u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tim_sym_table       (tim_sym_table),
      .pe_llr_result_valid (pe_llr_result_valid),
      .pe_llr_result       (pe_llr_result),
      .pe_llr_result_ready (pe_llr_result_ready),
      .llr_regs_nodes_valid(llr_regs_nodes_valid),
      .llr_regs_nodes      (llr_regs_nodes),
      .llr_egr_word_valid  (llr_egr_word_valid),
      .llr_egr_word        (llr_egr_word)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // VECTORS
  task automatic load_vectors(input string path);
    int fd;
    string line;
    vector_t vector;
    int fields;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(
          line,
          "%h %h %d %d %d %h",
          vector.result,
          vector.scale,
          vector.clip,
          vector.order,
          vector.count,
          vector.expected
      );
      if (fields != 6) $fatal(1, "unparsed vector line: %s", line);
      vectors.push_back(vector);
      if (vectors.size() > MAX_VECTORS) $fatal(1, "too many vectors");
    end
    $fclose(fd);
    if (vectors.size() == 0) $fatal(1, "vector file %s is empty", path);
  endtask

  // WATCHDOG
  initial begin
    #(10 * 4 * MAX_VECTORS);
    $fatal(1, "watchdog expired");
  end

  // OUTPUT CHECK
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (llr_egr_word_valid) begin
        if (pending.size() == 0) begin
          $error("word seq %0d with nothing expected on cycle %0d", llr_egr_word.seq, cycle);
          errors++;
        end else begin
          pending_t head;
          head = pending.pop_front();
          checks++;
          if (head.due != cycle) begin
            $error("vector line %0d: word on cycle %0d, expected %0d", head.line, cycle, head.due);
            errors++;
          end
          if (llr_egr_word !== head.expected) begin
            $error("vector line %0d: word %h, expected %h", head.line, llr_egr_word, head.expected);
            errors++;
          end
        end
      end else if (pending.size() != 0 && pending[0].due == cycle) begin
        $error("vector line %0d: no word on cycle %0d", pending[0].line, cycle);
        errors++;
        void'(pending.pop_front());
      end
    end
  end

  // STIMULUS
  task automatic present(input int index, input bit gap);
    vector_t vector;
    vector = vectors[index];
    @(negedge clk);
    if (gap) begin
      pe_llr_result_valid = 1'b0;
      pe_llr_result = '0;
      @(negedge clk);
    end
    pe_llr_result_valid = 1'b1;
    pe_llr_result = vector.result;
    tim_sym_table[vector.result.tag].cfg.llr_scale = vector.scale;
    tim_sym_table[vector.result.tag].cfg.llr_clip = 7'(vector.clip);
    tim_sym_table[vector.result.tag].cfg.bit_order = 2'(vector.order);
    tim_sym_table[vector.result.tag].cfg.re_count = (K_W + 1)'(vector.count);
    pending.push_back('{expected: vector.expected, due: cycle + longint'(LATENCY),
                      line: index + 1});
  endtask

  initial begin
    string path;
    int nodes_checks;
    cycle = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    pe_llr_result_valid = 1'b0;
    pe_llr_result = '0;
    tim_sym_table = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=<file>");
    load_vectors(path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!pe_llr_result_ready) $fatal(1, "ready low after reset");

    // Full rate over the first half, then random gaps
    for (int index = 0; index < vectors.size(); index++) begin
      present(index, (index >= vectors.size() / 2) && ($urandom_range(3) == 0));
    end
    @(negedge clk);
    pe_llr_result_valid = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);
    if (pending.size() != 0) begin
      $error("%0d words never appeared", pending.size());
      errors++;
    end

    // Reset in mid-traffic drops the results in flight and nothing leaves afterwards
    for (int index = 0; index < 3; index++) present(index, 1'b0);
    #2 rst_n = 1'b0;
    pending.delete();
    pe_llr_result_valid = 1'b0;
    @(negedge clk);
    if (llr_egr_word_valid || pe_llr_result_ready) begin
      $error("word valid or ready high in reset");
      errors++;
    end
    rst_n = 1'b1;
    #1;
    if (pe_llr_result_ready) begin
      $error("ready high on the first cycle after reset");
      errors++;
    end
    repeat (LATENCY + 2) begin
      @(negedge clk);
      if (llr_egr_word_valid) begin
        $error("word valid after a reset with no result");
        errors++;
      end
      checks++;
    end

    // Node count pass-through
    nodes_checks = 0;
    @(negedge clk);
    pe_llr_result_valid = 1'b1;
    pe_llr_result = vectors[0].result;
    pending.push_back('{expected: vectors[0].expected, due: cycle + longint'(LATENCY), line: 1});
    #1;
    if (!llr_regs_nodes_valid || llr_regs_nodes != vectors[0].result.nodes) begin
      $error("node count not passed to the registers");
      errors++;
    end
    nodes_checks++;
    @(negedge clk);
    pe_llr_result_valid = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (checks + nodes_checks == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED (%0d checks)", checks + nodes_checks);
    $finish;
  end

endmodule
