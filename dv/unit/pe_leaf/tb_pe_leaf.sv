// Unit test of asd_pe_leaf against cycle vectors from the brute-force leaf-set model.
module tb_pe_leaf;
  import asd_pkg::*;
  import asd_pe_pkg::*;

  localparam int MAX_LINES = 200000;

  typedef logic [MAX_LAYERS-1:0][1:0][3:0] labels_t;
  typedef logic [MAX_LAYERS-1:0][MET_W-1:0] maxima_t;
  typedef logic [MAX_BITS-1:0][DIFF_W-1:0] diffs_t;

  typedef struct {
    logic init_valid;
    logic [CTX_LOCAL_W-1:0] init_ctx;
    logic [CTX_PER_PE-1:0] kill;
    logic set_valid;
    leafset_in_t set;
    logic [CTX_LOCAL_W-1:0] radius_ctx;
    logic radius_check;
    labels_t x_ml[2];  // settled state, then the state of a set inside its window
    maxima_t layer_max[2];
    logic [MAX_BITS-1:0] open[2];
    logic [MAX_LAYERS-1:0] radius_levels;
    logic [CTX_LOCAL_W-1:0] result_ctx;
    logic result_check;
    labels_t result_x_ml;
    diffs_t result_diff;
    logic result_erasure;
    logic [MAX_BITS-1:0] result_bits;
    logic [MAX_LAYERS-1:0] result_levels;
  } line_t;

  logic clk;
  logic rst_n;
  logic init_valid;
  logic [CTX_LOCAL_W-1:0] init_ctx;
  logic [CTX_PER_PE-1:0] kill_ctx;
  logic leafset_valid;
  leafset_in_t leafset;
  logic [CTX_LOCAL_W-1:0] radius_ctx;
  labels_t radius_x_ml;
  maxima_t radius_layer_max;
  logic [MAX_BITS-1:0] radius_open;
  logic [CTX_LOCAL_W-1:0] result_ctx;
  labels_t result_x_ml;
  diffs_t result_diff;
  logic result_erasure;

  line_t lines[$];
  int checks;
  int errors;

  asd_pe_leaf u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_valid      (init_valid),
      .init_ctx        (init_ctx),
      .kill_ctx        (kill_ctx),
      .leafset_valid   (leafset_valid),
      .leafset         (leafset),
      .radius_ctx      (radius_ctx),
      .radius_x_ml     (radius_x_ml),
      .radius_layer_max(radius_layer_max),
      .radius_open     (radius_open),
      .result_ctx      (result_ctx),
      .result_x_ml     (result_x_ml),
      .result_diff     (result_diff),
      .result_erasure  (result_erasure)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // VECTORS
  task automatic load_lines(input string path);
    int fd;
    string text;
    line_t entry;
    int fields;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    while (!$feof(
        fd
    )) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() == 0 || text[0] == "\n") continue;
      fields = $sscanf(
          text,
          "%d %d %h %d %h %d %d %h %h %h %h %h %h %h %d %d %h %h %d %h %h",
          entry.init_valid,
          entry.init_ctx,
          entry.kill,
          entry.set_valid,
          entry.set,
          entry.radius_ctx,
          entry.radius_check,
          entry.x_ml[0],
          entry.layer_max[0],
          entry.open[0],
          entry.x_ml[1],
          entry.layer_max[1],
          entry.open[1],
          entry.radius_levels,
          entry.result_ctx,
          entry.result_check,
          entry.result_x_ml,
          entry.result_diff,
          entry.result_erasure,
          entry.result_bits,
          entry.result_levels
      );
      if (fields != 21) $fatal(1, "unparsed vector line %0d: %s", lines.size() + 1, text);
      lines.push_back(entry);
      if (lines.size() > MAX_LINES) $fatal(1, "too many vector lines");
    end
    $fclose(fd);
    if (lines.size() == 0) $fatal(1, "vector file %s is empty", path);
  endtask

  // RADIUS SIDE
  // The outputs must equal one of the two states of the line as a whole.
  function automatic logic radius_matches(line_t entry, bit which);
    logic same;
    same = (radius_open == entry.open[which]);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (entry.radius_levels[l]) begin
        same = same && (radius_x_ml[l] == entry.x_ml[which][l]);
        same = same && (radius_layer_max[l] == entry.layer_max[which][l]);
      end
    end
    return same;
  endfunction

  task automatic check_radius(input line_t entry, input int cycle);
    if (!entry.radius_check) return;
    checks++;
    if (!radius_matches(entry, 1'b0) && !radius_matches(entry, 1'b1)) begin
      $error("cycle %0d context %0d: radius side %h %h %h, expected %h %h %h or %h %h %h", cycle,
             entry.radius_ctx, radius_x_ml, radius_layer_max, radius_open, entry.x_ml[0],
             entry.layer_max[0], entry.open[0], entry.x_ml[1], entry.layer_max[1], entry.open[1]);
      errors++;
    end
  endtask

  // RESULT SIDE
  task automatic check_result(input line_t entry, input int cycle);
    if (!entry.result_check) return;
    checks++;
    if (result_erasure !== entry.result_erasure) begin
      $error("cycle %0d context %0d: erasure %b, expected %b", cycle, entry.result_ctx,
             result_erasure, entry.result_erasure);
      errors++;
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (entry.result_levels[l] && result_x_ml[l] !== entry.result_x_ml[l]) begin
        $error("cycle %0d context %0d: x_ml of level %0d %h, expected %h", cycle, entry.result_ctx,
               l, result_x_ml[l], entry.result_x_ml[l]);
        errors++;
      end
    end
    for (int b = 0; b < MAX_BITS; b++) begin
      if (entry.result_bits[b] && result_diff[b] !== entry.result_diff[b]) begin
        $error("cycle %0d context %0d: diff of bit %0d %h, expected %h", cycle, entry.result_ctx,
               b, result_diff[b], entry.result_diff[b]);
        errors++;
      end
    end
  endtask

  // WATCHDOG
  initial begin
    #(10 * (MAX_LINES + 100));
    $fatal(1, "watchdog expired");
  end

  // STIMULUS AND CHECKS
  initial begin
    string path;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    init_valid = 1'b0;
    init_ctx = '0;
    kill_ctx = '0;
    leafset_valid = 1'b0;
    leafset = '0;
    radius_ctx = '0;
    result_ctx = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=<file>");
    load_lines(path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < lines.size(); cycle++) begin
      line_t entry;
      entry = lines[cycle];
      @(negedge clk);
      init_valid = entry.init_valid;
      init_ctx = entry.init_ctx;
      kill_ctx = entry.kill;
      leafset_valid = entry.set_valid;
      leafset = entry.set_valid ? entry.set : leafset_in_t'($urandom);
      radius_ctx = entry.radius_ctx;
      result_ctx = entry.result_ctx;
      #1;
      check_radius(entry, cycle);
      check_result(entry, cycle);
    end
    @(negedge clk);
    leafset_valid = 1'b0;
    init_valid = 1'b0;
    kill_ctx = '0;

    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
