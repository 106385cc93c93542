// Unit test of asd_qr against factorization properties and, with +vectors, the reference model.
module tb_qr;
  import asd_pkg::*;

  localparam int LATENCY = 146;  // start cycle to output pulse
  localparam int START_LEAD = 4;  // earliest start after the cycle a group is taken
  localparam int GRID = 8;
  localparam real TOLERANCE = 4.0e-3;  // relative to max(1, largest Gram entry)
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  logic fetch_qr_valid;
  logic qr_fetch_ready;
  qr_in_t fetch_qr_group;
  logic qr_store_valid;
  chan_group_t qr_store_group;

  asd_qr u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_qr_valid(fetch_qr_valid),
      .qr_fetch_ready(qr_fetch_ready),
      .fetch_qr_group(fetch_qr_group),
      .qr_store_valid(qr_store_valid),
      .qr_store_group(qr_store_group)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int  checks;
  int  errors;
  real worst_gram;
  real worst_projection;

  // Failures are counted and the run ends with $fatal, so that one run lists all of them.
  task automatic fail(input string message);
    errors++;
    $display("ERROR: %s", message);
  endtask

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // WATCHDOG
  int cycle_total;

  initial begin
    cycle_total = 0;
    forever begin
      @(posedge clk);
      cycle_total++;
      if (cycle_total > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog expired");
      end
    end
  end

  // INDEPENDENT NOISE TABLE
  function automatic longint integer_sqrt(input longint value);
    longint root;
    root = 0;
    for (int b = 31; b >= 0; b--) begin
      longint trial;
      trial = root + (64'sd1 <<< b);
      if (trial * trial <= value) begin
        root = trial;
      end
    end
    return root;
  endfunction

  function automatic int expected_noise(input int inv_noise);
    int v;
    int e;
    int index;
    longint midpoint;
    longint entry;
    int half;
    int segment;
    v = (inv_noise == 0) ? 1 : inv_noise;
    e = $clog2(v + 1) - 1;
    index = ((e % 2) * 128) + (((v << (15 - e)) >> 8) % 128);
    segment = 257 + 2 * (index % 128);
    midpoint = longint'(segment) << (index / 128);
    entry = (integer_sqrt((64'sd1 <<< 42) / midpoint) + 1) >>> 1;
    half = e / 2;
    return int'((entry * entry + (64'sd1 <<< (15 + 2 * half))) >>> (16 + 2 * half));
  endfunction

  // INDEPENDENT SORT
  function automatic perm_t expected_perm(input iq_t [MAX_PORTS-1:0][MAX_LAYERS-1:0] h,
                                          input int layers, input int ports);
    longint key  [MAX_LAYERS];
    perm_t  perm;
    for (int c = 0; c < MAX_LAYERS; c++) begin
      key[c] = (c >= layers) ? (64'sd1 <<< 23) : 0;
      for (int r = 0; r < ports; r++) begin
        if (c < layers) begin
          longint top_i;
          longint top_q;
          top_i = longint'(h[r][c].i) >>> 6;
          top_q = longint'(h[r][c].q) >>> 6;
          key[c] += top_i * top_i + top_q * top_q;
        end
      end
    end
    perm = '0;
    for (int c = 0; c < MAX_LAYERS; c++) begin
      int rank;
      rank = 0;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        if ((key[j] < key[c]) || ((key[j] == key[c]) && (j < c))) begin
          rank++;
        end
      end
      perm[rank] = 2'(c);
    end
    return perm;
  endfunction

  // GROUP CHECK
  function automatic int upper_index(input int i, input int j);
    return j * (j - 1) / 2 + i;
  endfunction

  task automatic check_group(input qr_in_t group, input chan_group_t out, input int index);
    int layers;
    int ports;
    real sigma2;
    real h_re[MAX_PORTS][MAX_LAYERS];
    real h_im[MAX_PORTS][MAX_LAYERS];
    real r_re[MAX_LAYERS][MAX_LAYERS];
    real r_im[MAX_LAYERS][MAX_LAYERS];
    real q_re[MAX_LAYERS][MAX_PORTS];
    real q_im[MAX_LAYERS][MAX_PORTS];
    real gram_re[MAX_LAYERS][MAX_LAYERS];
    real gram_im[MAX_LAYERS][MAX_LAYERS];
    real proj_re[MAX_LAYERS][MAX_LAYERS];
    real proj_im[MAX_LAYERS][MAX_LAYERS];
    real scale;
    real gram_error;
    real projection_error;
    real direct_error;
    real r_max;
    perm_t perm;
    int noise;
    real noise_exact;
    layers = (group.layers > 4) ? 4 : int'(group.layers);
    ports  = (group.ports > 8) ? 8 : int'(group.ports);

    // Pass-through fields
    check(
        out.bank == group.bank && out.group == group.group && out.error == group.error &&
              out.inv_noise == group.inv_noise,
        $sformatf("group %0d: pass-through fields differ", index));

    // Permutation and noise
    perm = expected_perm(group.h, layers, ports);
    check(out.perm == perm, $sformatf("group %0d: perm %h, expected %h", index, out.perm, perm));
    noise = expected_noise(int'(group.inv_noise));
    check(int'(out.noise) == noise, $sformatf(
          "group %0d: noise %0d, expected %0d", index, out.noise, noise));
    noise_exact = 65536.0 / ((group.inv_noise == 0) ? 1.0 : real'(group.inv_noise));
    check(
        (real'(out.noise) - noise_exact < 1.0 + 0.005 * noise_exact) &&
              (noise_exact - real'(out.noise) < 1.0 + 0.005 * noise_exact),
        $sformatf("group %0d: noise %0d far from 65536/v", index, out.noise));

    // Zero entries beyond the counts
    for (int i = 0; i < MAX_LAYERS; i++) begin
      check($signed(out.r.diag[i]) >= 0, $sformatf("group %0d: negative diagonal %0d", index, i));
      if (i >= layers) begin
        check(out.r.diag[i] == 0, $sformatf("group %0d: diag %0d beyond layers", index, i));
      end
      for (int j = i + 1; j < MAX_LAYERS; j++) begin
        if (j >= layers) begin
          check(out.r.upper[upper_index(i, j)] == '0, $sformatf(
                "group %0d: upper (%0d,%0d) beyond layers", index, i, j));
        end
      end
      for (int c = 0; c < MAX_PORTS; c++) begin
        if (i >= layers || c >= ports) begin
          check(out.qh[i][c] == '0, $sformatf("group %0d: qh (%0d,%0d) beyond counts", index, i, c
                ));
        end
      end
    end

    // Real-valued matrices in sorted order
    sigma2 = group.regularize ? real'(out.noise) / 4096.0 : 0.0;
    for (int r = 0; r < MAX_PORTS; r++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        h_re[r][l] = 0.0;
        h_im[r][l] = 0.0;
        if (r < ports && l < layers) begin
          h_re[r][l] = real'(group.h[r][out.perm[l]].i) / 8192.0;
          h_im[r][l] = real'(group.h[r][out.perm[l]].q) / 8192.0;
        end
      end
    end
    for (int i = 0; i < MAX_LAYERS; i++) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        r_re[i][j] = 0.0;
        r_im[i][j] = 0.0;
        if (i == j) begin
          r_re[i][j] = real'($signed(out.r.diag[i])) / 1024.0;
        end else if (j > i) begin
          r_re[i][j] = real'(out.r.upper[upper_index(i, j)].i) / 1024.0;
          r_im[i][j] = real'(out.r.upper[upper_index(i, j)].q) / 1024.0;
        end
      end
      for (int c = 0; c < MAX_PORTS; c++) begin
        q_re[i][c] = real'(out.qh[i][c].i) / 16384.0;
        q_im[i][c] = real'(out.qh[i][c].q) / 16384.0;
      end
    end

    // Gram matrix of the regularized channel and Q1^H H
    scale = 1.0;
    for (int a = 0; a < layers; a++) begin
      for (int b = 0; b < layers; b++) begin
        gram_re[a][b] = (a == b) ? sigma2 : 0.0;
        gram_im[a][b] = 0.0;
        for (int r = 0; r < MAX_PORTS; r++) begin
          gram_re[a][b] += h_re[r][a] * h_re[r][b] + h_im[r][a] * h_im[r][b];
          gram_im[a][b] += h_re[r][a] * h_im[r][b] - h_im[r][a] * h_re[r][b];
        end
        if (gram_re[a][b] > scale) scale = gram_re[a][b];
        if (-gram_re[a][b] > scale) scale = -gram_re[a][b];
        proj_re[a][b] = 0.0;
        proj_im[a][b] = 0.0;
        for (int c = 0; c < MAX_PORTS; c++) begin
          proj_re[a][b] += q_re[a][c] * h_re[c][b] - q_im[a][c] * h_im[c][b];
          proj_im[a][b] += q_re[a][c] * h_im[c][b] + q_im[a][c] * h_re[c][b];
        end
      end
    end

    // R^H R against the Gram matrix, and R^H (Q1^H H) against H^H H
    gram_error = 0.0;
    projection_error = 0.0;
    direct_error = 0.0;
    r_max = 1.0;
    for (int a = 0; a < layers; a++) begin
      for (int b = 0; b < layers; b++) begin
        real rr_re;
        real rr_im;
        real rp_re;
        real rp_im;
        real difference;
        rr_re = 0.0;
        rr_im = 0.0;
        rp_re = 0.0;
        rp_im = 0.0;
        for (int k = 0; k < layers; k++) begin
          rr_re += r_re[k][a] * r_re[k][b] + r_im[k][a] * r_im[k][b];
          rr_im += r_re[k][a] * r_im[k][b] - r_im[k][a] * r_re[k][b];
          rp_re += r_re[k][a] * proj_re[k][b] + r_im[k][a] * proj_im[k][b];
          rp_im += r_re[k][a] * proj_im[k][b] - r_im[k][a] * proj_re[k][b];
        end
        difference = (rr_re - gram_re[a][b]) ** 2 + (rr_im - gram_im[a][b]) ** 2;
        if (difference > gram_error) gram_error = difference;
        difference = (rp_re - gram_re[a][b] + ((a == b) ? sigma2 : 0.0)) ** 2 +
            (rp_im - gram_im[a][b]) ** 2;
        if (difference > projection_error) projection_error = difference;
        difference = (proj_re[a][b] - r_re[a][b]) ** 2 + (proj_im[a][b] - r_im[a][b]) ** 2;
        if (difference > direct_error) direct_error = difference;
        if (r_re[a][b] > r_max) r_max = r_re[a][b];
      end
    end
    gram_error = $sqrt(gram_error) / scale;
    projection_error = $sqrt(projection_error) / scale;
    direct_error = $sqrt(direct_error) / r_max;
    if (gram_error > worst_gram) worst_gram = gram_error;
    if (projection_error > worst_projection) worst_projection = projection_error;
    check(gram_error <= TOLERANCE, $sformatf(
          "group %0d: R^H R off by %g of the Gram scale", index, gram_error));
    check(projection_error <= TOLERANCE, $sformatf(
          "group %0d: R^H Q^H H off by %g of the Gram scale", index, projection_error));
    if (!group.regularize) begin
      check(direct_error <= TOLERANCE, $sformatf("group %0d: Q^H H off R by %g", index, direct_error
            ));
    end

    // A column that is zero over the active rows leaves its level untouched
    for (int l = 0; l < layers; l++) begin
      logic zero_column;
      zero_column = 1'b1;
      for (int r = 0; r < ports; r++) begin
        if (group.h[r][out.perm[l]] != '0) zero_column = 1'b0;
      end
      if (zero_column) begin
        for (int j = 0; j < layers; j++) begin
          if (j > l) begin
            check(out.r.upper[upper_index(l, j)] == '0, $sformatf(
                  "group %0d: zero column level %0d has upper entries", index, l));
          end
          if (j < l) begin
            check(out.r.upper[upper_index(j, l)] == '0, $sformatf(
                  "group %0d: zero column level %0d has column entries", index, l));
          end
        end
        for (int c = 0; c < MAX_PORTS; c++) begin
          check(out.qh[l][c] == '0, $sformatf(
                "group %0d: zero column level %0d has a Q^H row", index, l));
        end
        if (!group.regularize) begin
          check(out.r.diag[l] == 0, $sformatf(
                "group %0d: zero column level %0d has a diagonal", index, l));
        end else begin
          real sigma;
          sigma = $sqrt(real'(out.noise) / 4096.0);
          check((real'($signed(out.r.diag[l])) / 1024.0 - sigma < 0.003) && (sigma - real'($signed(
                out.r.diag[l])) / 1024.0 < 0.003), $sformatf(
                "group %0d: zero column level %0d diagonal is not sigma", index, l));
        end
      end
    end
  endtask

  // SCOREBOARD
  typedef struct {
    qr_in_t group;
    logic has_expected;
    chan_group_t expected;
    int out_cycle;
    int index;
  } pending_t;

  pending_t pending[$];
  int now;
  int last_start;
  int taken;
  int received;
  logic expect_full_rate;
  chan_group_t vector_expected[$];

  initial begin
    now = 0;
    last_start = -GRID;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        now = 0;
        last_start = -GRID;
        pending.delete();
        continue;
      end
      if (fetch_qr_valid && qr_fetch_ready) begin
        pending_t item;
        int start;
        start = ((now + START_LEAD + GRID - 1) / GRID) * GRID;
        if (start <= last_start) start = last_start + GRID;
        last_start = start;
        item.group = fetch_qr_group;
        item.out_cycle = start + LATENCY;
        item.index = taken;
        item.has_expected = (vector_expected.size() != 0);
        if (item.has_expected) item.expected = vector_expected.pop_front();
        pending.push_back(item);
        taken++;
      end
      if (qr_store_valid) begin
        pending_t item;
        if (pending.size() == 0) begin
          fail($sformatf("output at cycle %0d with no group pending", now));
        end else begin
          item = pending.pop_front();
          received++;
          check(now == item.out_cycle, $sformatf(
                "group %0d: output on cycle %0d, expected %0d", item.index, now, item.out_cycle));
          check_group(item.group, qr_store_group, item.index);
          if (item.has_expected) begin
            check(qr_store_group == item.expected, $sformatf(
                  "group %0d: differs from the model\n  got      %h\n  expected %h",
                  item.index,
                  qr_store_group,
                  item.expected
                  ));
          end
        end
      end
      now++;
    end
  end

  // STIMULUS
  int seed;

  function automatic logic signed [15:0] random_component(input int amplitude);
    int value;
    value = int'($urandom_range(2 * amplitude)) - amplitude;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return 16'(value);
  endfunction

  function automatic qr_in_t random_group(input int layers, input int ports, input int amplitude,
                                          input logic regularize, input logic [15:0] inv_noise);
    qr_in_t group;
    group.bank = 1'($urandom);
    group.group = group_t'($urandom_range(MAX_GROUPS - 1));
    group.layers = 3'(layers);
    group.ports = 4'(ports);
    group.regularize = regularize;
    group.error = 1'($urandom_range(7) == 0);
    group.inv_noise = inv_noise;
    // Entries beyond the counts carry nonzero garbage, which must not reach the result.
    for (int r = 0; r < MAX_PORTS; r++) begin
      for (int c = 0; c < MAX_LAYERS; c++) begin
        int size;
        size = (r < ports && c < layers) ? amplitude : 32767;
        group.h[r][c].i = random_component(size);
        group.h[r][c].q = random_component(size);
      end
    end
    return group;
  endfunction

  function automatic int random_amplitude();
    int amplitudes[5] = '{300, 1500, 4000, 9000, 30000};
    return amplitudes[$urandom_range(4)];
  endfunction

  function automatic logic [15:0] random_inv_noise();
    int exponent;
    exponent = int'($urandom_range(16));
    return 16'($urandom_range((1 << exponent) - 1, (exponent == 0) ? 0 : (1 << (exponent - 1))));
  endfunction

  // Offer one group and hold it until it is taken. With expect_full_rate set, the group must be
  // taken on the first cycle it is offered.
  task automatic offer(input qr_in_t group);
    @(negedge clk);
    fetch_qr_valid = 1'b1;
    fetch_qr_group = group;
    @(posedge clk);
    if (expect_full_rate) begin
      check(qr_fetch_ready, "ready low while groups arrive once per 8 cycles");
    end
    while (!qr_fetch_ready) @(posedge clk);
    @(negedge clk);
    fetch_qr_valid = 1'b0;
    fetch_qr_group = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (pending.size() != 0 && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    check(pending.size() == 0, "groups still pending after the drain time");
  endtask

  task automatic offer_paced(input qr_in_t group);
    offer(group);
    idle(GRID - 2);
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DIRECTED AND RANDOM CASES
  task automatic run_counts();
    for (int layers = 1; layers <= 4; layers++) begin
      for (int ports = 2; ports <= 8; ports++) begin
        offer_paced(random_group(layers, ports, random_amplitude(), 1'($urandom), random_inv_noise()
                    ));
      end
    end
  endtask

  task automatic run_zero_columns();
    for (int n = 0; n < 16; n++) begin
      qr_in_t group;
      int column;
      group  = random_group(4, 4 + (n % 5), 8000, 1'(n % 2), random_inv_noise());
      column = n % 4;
      for (int r = 0; r < MAX_PORTS; r++) group.h[r][column] = '0;
      if (n >= 8) begin
        for (int r = 0; r < MAX_PORTS; r++) group.h[r][(column+1)%4] = '0;
      end
      offer_paced(group);
    end
  endtask

  task automatic run_dependent_columns();
    for (int n = 0; n < 12; n++) begin
      qr_in_t group;
      group = random_group(4, 8, 6000, 1'b0, 16);
      for (int r = 0; r < MAX_PORTS; r++) begin
        group.h[r][(n+1)%4] = group.h[r][n%4];
      end
      if (n >= 6) begin
        for (int r = 0; r < MAX_PORTS; r++) begin
          group.h[r][(n+2)%4].i = -group.h[r][n%4].q;
          group.h[r][(n+2)%4].q = group.h[r][n%4].i;
        end
      end
      offer_paced(group);
    end
  endtask

  task automatic run_noise_extremes();
    logic [15:0] values[4] = '{16'd0, 16'd1, 16'd2, 16'd65535};
    foreach (values[v]) begin
      offer_paced(random_group(4, 8, 30000, 1'b1, values[v]));
      offer_paced(random_group(2, 3, 300, 1'b1, values[v]));
    end
    // Largest magnitudes on every entry, with the largest sigma
    begin
      qr_in_t group;
      group = random_group(4, 8, 100, 1'b1, 0);
      for (int r = 0; r < MAX_PORTS; r++) begin
        for (int c = 0; c < MAX_LAYERS; c++) begin
          group.h[r][c].i = -16'sd32768;
          group.h[r][c].q = ((r + c) % 2 == 0) ? -16'sd32768 : 16'sd32767;
        end
      end
      offer_paced(group);
    end
  endtask

  task automatic run_odd_counts();
    offer_paced(random_group(0, 8, 4000, 1'b1, 100));
    offer_paced(random_group(7, 8, 4000, 1'b1, 100));
    offer_paced(random_group(4, 15, 4000, 1'b0, 100));
    offer_paced(random_group(3, 1, 4000, 1'b1, 100));
  endtask

  task automatic run_random(input int count, input int mode);
    for (int n = 0; n < count; n++) begin
      qr_in_t group;
      group = random_group(
          int'($urandom_range(
              4, 1
          )),
          int'($urandom_range(
              8, 2
          )),
          random_amplitude(),
          1'($urandom_range(
              3
          ) != 0),
          random_inv_noise()
      );
      case (mode)
        0: offer_paced(group);
        1: offer(group);
        default: begin
          offer(group);
          idle(int'($urandom_range(12)));
        end
      endcase
    end
  endtask

  // Back-to-back offers are taken at one group per 8 cycles on average.
  task automatic run_full_rate(input int count);
    int first_cycle;
    int first_taken;
    first_taken = taken;
    first_cycle = now;
    run_random(count, 1);
    check((now - first_cycle) <= count * GRID + 8 * GRID + 16, $sformatf(
          "%0d back-to-back groups took %0d cycles", count, now - first_cycle));
    check(taken - first_taken == count, "back-to-back groups were lost");
  endtask

  task automatic run_reset_in_flight();
    for (int n = 0; n < 6; n++) begin
      offer(random_group(4, 8, 4000, 1'b1, 300));
    end
    idle(37);
    #2 rst_n = 1'b0;
    idle(3);
    check(!qr_fetch_ready, "ready high in reset");
    release_reset();
    // The first cycle after reset already offers a group.
    fetch_qr_valid = 1'b1;
    fetch_qr_group = random_group(3, 6, 4000, 1'b1, 800);
    @(posedge clk);
    check(!qr_fetch_ready, "ready high in the first cycle after reset");
    while (!qr_fetch_ready) @(posedge clk);
    @(negedge clk);
    fetch_qr_valid = 1'b0;
    run_random(20, 0);
  endtask

  // VECTOR FILE
  task automatic run_vectors(input string path);
    int file;
    int count;
    string line;
    logic [$bits(qr_in_t)-1:0] group;
    logic [$bits(chan_group_t)-1:0] expected;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open vector file %s", path);
    end
    count = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      if ($sscanf(line, "%h %h", group, expected) != 2) begin
        $fatal(1, "unreadable line in %s: %s", path, line);
      end
      vector_expected.push_back(expected);
      offer_paced(group);
      count++;
    end
    $fclose(file);
    if (count == 0) begin
      $fatal(1, "vector file %s holds no groups", path);
    end
    $display("%0d groups read from %s", count, path);
  endtask

  // SEQUENCE
  initial begin
    string vector_path;
    int random_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random=%d", random_count)) random_count = 200;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    taken = 0;
    received = 0;
    worst_gram = 0.0;
    worst_projection = 0.0;
    expect_full_rate = 1'b0;
    fetch_qr_valid = 1'b0;
    fetch_qr_group = '0;
    rst_n = 1'b0;
    idle(4);
    check(!qr_fetch_ready, "ready high in reset");
    release_reset();
    idle(2);

    if ($value$plusargs("vectors=%s", vector_path)) begin
      run_vectors(vector_path);
      drain();
    end
    if (!$test$plusargs("vectors_only")) begin
      expect_full_rate = 1'b1;
      run_counts();
      run_zero_columns();
      run_dependent_columns();
      run_noise_extremes();
      run_odd_counts();
      run_random(random_count, 0);
      expect_full_rate = 1'b0;
      drain();
      run_full_rate(60);
      run_random(60, 2);
      drain();
      run_reset_in_flight();
      drain();
    end

    idle(200);
    check(pending.size() == 0 && received > 0, "groups were lost");
    $display("%0d groups, worst R^H R error %g, worst R^H Q^H H error %g", received, worst_gram,
             worst_projection);
    if (errors != 0) begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
