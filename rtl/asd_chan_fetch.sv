// AXI4 read master that loads channel groups into the banks and feeds the QR.
module asd_chan_fetch
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor queue
    input  logic       regs_fetch_desc_valid,
    // The group size reaches the rotation unit through the symbol configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_desc_t regs_fetch_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       fetch_regs_desc_pop,
    output logic       fetch_regs_desc_discard,
    output logic       fetch_regs_axi_error,

    // Bind handshake and symbol table
    input  logic                          tim_bind_valid,
    input  sym_tag_t                      tim_bind_tag,
    input  logic       [      SLOT_W-1:0] tim_bind_slot,
    input  logic       [    SYMIDX_W-1:0] tim_bind_symbol,
    output logic                          fetch_tim_bind_valid,
    output logic                          fetch_tim_bind_hit,
    output logic                          fetch_tim_bind_bank,
    output logic       [             2:0] fetch_tim_bind_layers,
    output logic       [             3:0] fetch_tim_bind_ports,
    input  sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    input  logic                          tim_hold_valid,
    input  logic                          tim_hold_bank,

    // Channel store
    output logic       fetch_store_claim_valid,
    output logic       fetch_store_claim_bank,
    output logic [2:0] fetch_store_claim_layers,
    output logic [3:0] fetch_store_claim_ports,
    output logic       fetch_store_claim_regularize,
    input  logic [1:0] store_fetch_bank_busy,
    input  logic       store_fetch_written_valid,
    input  logic       store_fetch_written_bank,

    // QR
    output logic   fetch_qr_valid,
    input  logic   qr_fetch_ready,
    output qr_in_t fetch_qr_group,

    // AXI4 read channels
    output logic                  m_axi_ch_arvalid,
    input  logic                  m_axi_ch_arready,
    output logic [    ADDR_W-1:0] m_axi_ch_araddr,
    output logic [           7:0] m_axi_ch_arlen,
    output logic [           2:0] m_axi_ch_arsize,
    output logic [           1:0] m_axi_ch_arburst,
    output logic [  AXI_ID_W-1:0] m_axi_ch_arid,
    output logic [           3:0] m_axi_ch_arcache,
    output logic [           2:0] m_axi_ch_arprot,
    input  logic                  m_axi_ch_rvalid,
    output logic                  m_axi_ch_rready,
    input  logic [AXI_DATA_W-1:0] m_axi_ch_rdata,
    input  logic [           1:0] m_axi_ch_rresp,
    // Bursts end on their own beat count. The bound checker compares rlast and rid with it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  m_axi_ch_rlast,
    input  logic [  AXI_ID_W-1:0] m_axi_ch_rid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NUM_BANKS = 2;
  localparam int MAX_OUTSTANDING = 8;
  localparam int BUFFER_BEATS = 128;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int BURST_BEATS = 16;
  localparam int BEATS_W = $clog2(BURST_BEATS + 1);
  localparam int GROUPS_PER_BURST = 4;
  localparam int GROUPS_PER_NOISE_BEAT = 16;
  localparam int PAGE_H_GROUPS = 32;  // 4 KB of 128-byte groups
  localparam int PAGE_BEATS = 128;  // 4 KB of 32-byte beats
  localparam int QUIET_W = $clog2(MEM_LATENCY_MAX + 1);
  localparam int INFLIGHT_W = 6;
  localparam int KEY_W = SLOT_W + SYMIDX_W;
  localparam int OUT_PTR_W = $clog2(MAX_OUTSTANDING);
  localparam int OUT_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic drop;
    logic noise;
    logic [BEATS_W-1:0] beats;
  } burst_t;

  function automatic logic key_newer(input key_t candidate, input key_t reference);
    key_t difference;
    difference = candidate - reference;
    return (difference != '0) && !difference[KEY_W-1];
  endfunction

  function automatic logic key_older(input key_t candidate, input key_t reference);
    key_t difference;
    difference = candidate - reference;
    return difference[KEY_W-1];
  endfunction

  // RESET QUIET TIME
  logic [QUIET_W-1:0] quiet_count_q;
  logic quiet_done;

  assign quiet_done = (quiet_count_q == QUIET_W'(MEM_LATENCY_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count_q <= '0;
    end else if (!quiet_done) begin
      quiet_count_q <= m_axi_ch_rvalid ? '0 : quiet_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_ch_rready <= 1'b0;
    end else begin
      m_axi_ch_rready <= 1'b1;
    end
  end

  // LOAD TABLE
  logic [NUM_BANKS-1:0] held_q;
  logic [NUM_BANKS-1:0] bound_q;
  sym_tag_t [NUM_BANKS-1:0] bound_tag_q;
  key_t [NUM_BANKS-1:0] load_key_q;
  logic [NUM_BANKS-1:0][2:0] load_layers_q;
  logic [NUM_BANKS-1:0][3:0] load_ports_q;
  logic last_key_valid_q;
  key_t last_key_q;

  key_t request_key;
  key_t head_key;
  logic [NUM_BANKS-1:0] request_match;
  logic [NUM_BANKS-1:0] request_older;
  logic [NUM_BANKS-1:0] entry_discard;
  logic [NUM_BANKS-1:0] release_bank;
  logic [NUM_BANKS-1:0] discard_bank;
  logic [NUM_BANKS-1:0] counted_discard;
  logic match_bank;

  assign request_key = {tim_bind_slot, tim_bind_symbol};
  assign head_key = {regs_fetch_desc.slot, regs_fetch_desc.symbol};

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      request_match[bank] = tim_bind_valid && held_q[bank] && (load_key_q[bank] == request_key);
      request_older[bank] = tim_bind_valid && held_q[bank] &&
          key_older(load_key_q[bank], request_key);
      entry_discard[bank] = held_q[bank] && bound_q[bank] &&
          tim_sym_table[bound_tag_q[bank]].valid &&
          (tim_sym_table[bound_tag_q[bank]].ignored ||
           (tim_sym_table[bound_tag_q[bank]].live_limit == '0)) &&
          !(tim_hold_valid && (tim_hold_bank == 1'(bank)));
      counted_discard[bank] = request_older[bank] && !bound_q[bank];
      discard_bank[bank] = counted_discard[bank] || (entry_discard[bank] && !request_older[bank]);
      release_bank[bank] = request_older[bank] || entry_discard[bank];
    end
  end

  assign match_bank = !request_match[0];

  // BIND ANSWER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_tim_bind_valid <= 1'b0;
      fetch_tim_bind_hit <= 1'b0;
      fetch_tim_bind_bank <= 1'b0;
      fetch_tim_bind_layers <= '0;
      fetch_tim_bind_ports <= '0;
    end else begin
      fetch_tim_bind_valid <= tim_bind_valid;
      if (tim_bind_valid) begin
        fetch_tim_bind_hit <= |request_match;
        fetch_tim_bind_bank <= match_bank;
        fetch_tim_bind_layers <= load_layers_q[match_bank];
        fetch_tim_bind_ports <= load_ports_q[match_bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_key_valid_q <= 1'b0;
      last_key_q <= '0;
    end else if (tim_bind_valid) begin
      last_key_valid_q <= 1'b1;
      last_key_q <= request_key;
    end
  end

  // HEAD HANDLING AND CLAIMS
  logic active_q;
  logic active_bank_q;
  logic [NUM_BANKS-1:0][INFLIGHT_W-1:0] qr_inflight_q;
  logic [NUM_BANKS-1:0] claimable;
  logic head_stale;
  logic claim;
  logic claim_bank;
  logic active_discard;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      claimable[bank] = !held_q[bank] && !(active_q && (active_bank_q == 1'(bank))) &&
          !store_fetch_bank_busy[bank] && (qr_inflight_q[bank] == '0) &&
          !(fetch_qr_valid && (fetch_qr_group.bank == 1'(bank)));
    end
  end

  assign head_stale = last_key_valid_q && !key_newer(head_key, last_key_q);
  assign claim = regs_fetch_desc_valid && !tim_bind_valid && !head_stale && quiet_done &&
      !active_q && (|claimable) && !(|release_bank);
  assign claim_bank = !claimable[0];
  assign fetch_regs_desc_pop = regs_fetch_desc_valid && !tim_bind_valid && (head_stale || claim);
  assign active_discard = active_q && discard_bank[active_bank_q];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_load
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[bank] <= 1'b0;
        bound_q[bank] <= 1'b0;
        bound_tag_q[bank] <= '0;
        load_key_q[bank] <= '0;
        load_layers_q[bank] <= '0;
        load_ports_q[bank] <= '0;
      end else if (claim && (claim_bank == bank)) begin
        held_q[bank] <= 1'b1;
        bound_q[bank] <= 1'b0;
        load_key_q[bank] <= head_key;
        load_layers_q[bank] <= regs_fetch_desc.layers;
        load_ports_q[bank] <= regs_fetch_desc.ports;
      end else if (release_bank[bank]) begin
        held_q[bank] <= 1'b0;
      end else if (request_match[bank] && (match_bank == bank)) begin
        bound_q[bank] <= 1'b1;
        bound_tag_q[bank] <= tim_bind_tag;
      end
    end
  end

  assign fetch_store_claim_valid = claim;
  assign fetch_store_claim_bank = claim_bank;
  assign fetch_store_claim_layers = regs_fetch_desc.layers;
  assign fetch_store_claim_ports = regs_fetch_desc.ports;
  assign fetch_store_claim_regularize = regs_fetch_desc.regularize;

  // DISCARD PULSES
  logic [1:0] discard_pending_q;
  logic [1:0] discard_new;

  assign discard_new = 2'(counted_discard[0]) + 2'(counted_discard[1]) + 2'(claim ? 1'b0 :
                                                                             (fetch_regs_desc_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_pending_q <= '0;
      fetch_regs_desc_discard <= 1'b0;
    end else begin
      fetch_regs_desc_discard <= (discard_pending_q != '0);
      discard_pending_q <= discard_pending_q + discard_new - 2'(discard_pending_q != '0);
    end
  end

  // LOADER
  logic [ADDR_W-1:7] h_base_q;  // 128-byte aligned
  logic [ADDR_W-1:5] noise_base_q;  // 32-byte aligned
  group_t group_count_q;
  group_t h_next_q;
  group_t noise_next_q;
  logic load_last_group;
  logic load_start;

  assign load_start = claim && (regs_fetch_desc.group_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      active_bank_q <= 1'b0;
    end else if (load_start) begin
      active_q <= 1'b1;
      active_bank_q <= claim_bank;
    end else if (active_discard || load_last_group) begin
      active_q <= 1'b0;
    end
  end

  // OUTSTANDING BURST STATE
  burst_t [MAX_OUTSTANDING-1:0] burst_q;
  logic [OUT_PTR_W-1:0] burst_head_q;
  logic [OUT_PTR_W-1:0] burst_tail_q;
  logic [BEATS_W-1:0] beat_index_q;
  logic burst_error_q;
  logic beat_arrive;
  logic beat_last;
  logic beat_keep;
  logic beat_error;
  burst_t head_burst;

  // ISSUE DECISION
  logic [OUT_COUNT_W-1:0] outstanding_q;
  logic [BUFFER_COUNT_W-1:0] reserved_q;
  logic issue_noise;
  logic issue_h;
  logic issue;
  logic [ADDR_W-1:0] h_address;
  logic [ADDR_W-1:0] noise_address;
  group_t h_groups;
  group_t noise_groups;
  logic [BEATS_W-1:0] noise_beats;
  logic [BEATS_W-1:0] issue_beats;
  logic ar_free;

  assign h_address = {h_base_q, 7'd0} + (ADDR_W'(h_next_q) << 7);
  assign noise_address = {noise_base_q, 5'd0} + ADDR_W'({noise_next_q, 1'b0});

  always_comb begin
    group_t groups_left;
    group_t page_groups;
    group_t noise_ahead;
    logic [GROUP_W:0] beats_needed;  // a bit wider, so a count near 1,023 does not wrap
    group_t page_beats;

    groups_left = group_count_q - h_next_q;
    page_groups = group_t'(PAGE_H_GROUPS) - group_t'(h_address[11:7]);
    noise_ahead = noise_next_q - h_next_q;
    h_groups = group_t'(GROUPS_PER_BURST);
    if (groups_left < h_groups) h_groups = groups_left;
    if (page_groups < h_groups) h_groups = page_groups;
    if (noise_ahead < h_groups) h_groups = noise_ahead;

    beats_needed = ((GROUP_W + 1)'(group_count_q - noise_next_q)
        + (GROUP_W + 1)'(GROUPS_PER_NOISE_BEAT - 1)) >> 4;
    page_beats = group_t'(PAGE_BEATS) - group_t'(noise_address[11:5]);
    noise_beats = BEATS_W'(BURST_BEATS);
    if (beats_needed < (GROUP_W + 1)'(noise_beats)) noise_beats = BEATS_W'(beats_needed);
    if (page_beats < group_t'(noise_beats)) noise_beats = BEATS_W'(page_beats);
    noise_groups = group_t'(noise_beats) << 4;
    if (group_count_q - noise_next_q < noise_groups) noise_groups = group_count_q - noise_next_q;
  end

  // A burst slot freed by a last beat is reused on the same cycle, so eight bursts that are
  // each outstanding for 256 cycles keep the read channel at 0.5 beat per cycle.
  assign ar_free = !m_axi_ch_arvalid || m_axi_ch_arready;
  assign issue_noise = (noise_next_q <= h_next_q) && (noise_next_q < group_count_q);
  assign issue_h = !issue_noise && (h_next_q < group_count_q);
  assign issue_beats = issue_noise ? noise_beats : BEATS_W'({h_groups, 2'b00});
  assign issue = active_q && !active_discard && quiet_done && ar_free &&
      (issue_noise || issue_h) && (outstanding_q - OUT_COUNT_W'(beat_last) < OUT_COUNT_W'(MAX_OUTSTANDING)) &&
      (32'(reserved_q) + 32'(issue_beats) <= BUFFER_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_base_q <= '0;
      noise_base_q <= '0;
      group_count_q <= '0;
      h_next_q <= '0;
      noise_next_q <= '0;
    end else if (load_start) begin
      h_base_q <= regs_fetch_desc.h_base[ADDR_W-1:7];
      noise_base_q <= regs_fetch_desc.noise_base[ADDR_W-1:5];
      group_count_q <= regs_fetch_desc.group_count;
      h_next_q <= '0;
      noise_next_q <= '0;
    end else if (issue) begin
      if (issue_noise) begin
        noise_next_q <= noise_next_q + noise_groups;
      end else begin
        h_next_q <= h_next_q + h_groups;
      end
    end
  end

  // ADDRESS CHANNEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_ch_arvalid <= 1'b0;
      m_axi_ch_araddr  <= '0;
      m_axi_ch_arlen   <= '0;
    end else if (ar_free) begin
      m_axi_ch_arvalid <= issue;
      if (issue) begin
        m_axi_ch_araddr <= issue_noise ? noise_address : h_address;
        m_axi_ch_arlen  <= 8'(issue_beats - 1'b1);
      end
    end
  end

  assign m_axi_ch_arsize  = 3'd5;
  assign m_axi_ch_arburst = 2'b01;
  assign m_axi_ch_arid    = '0;
  assign m_axi_ch_arcache = 4'b0011;
  assign m_axi_ch_arprot  = 3'b000;

  // OUTSTANDING BURSTS

  assign head_burst  = burst_q[burst_head_q];
  assign beat_arrive = m_axi_ch_rvalid && m_axi_ch_rready && (outstanding_q != '0);
  assign beat_last   = beat_arrive && (beat_index_q == head_burst.beats - 1'b1);
  assign beat_error  = (m_axi_ch_rresp != RESP_OKAY);
  assign beat_keep   = beat_arrive && !head_burst.drop && !active_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head_q  <= '0;
      burst_tail_q  <= '0;
      outstanding_q <= '0;
      beat_index_q  <= '0;
      burst_error_q <= 1'b0;
    end else begin
      if (issue) begin
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (beat_last) begin
        burst_head_q <= burst_head_q + 1'b1;
      end
      if (issue != beat_last) begin
        outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
      if (beat_arrive) begin
        beat_index_q  <= beat_last ? '0 : beat_index_q + 1'b1;
        burst_error_q <= beat_last ? 1'b0 : (burst_error_q || beat_error);
      end
    end
  end

  // A discard marks every burst in flight, because only the active load has any.
  for (genvar entry = 0; entry < MAX_OUTSTANDING; entry++) begin : g_burst
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_q[entry] <= '0;
      end else if (issue && (burst_tail_q == entry)) begin
        burst_q[entry].drop  <= 1'b0;
        burst_q[entry].noise <= issue_noise;
        burst_q[entry].beats <= issue_beats;
      end else if (active_discard) begin
        burst_q[entry].drop <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_regs_axi_error <= 1'b0;
    end else begin
      fetch_regs_axi_error <= beat_last && !head_burst.drop && !active_discard &&
          (burst_error_q || beat_error);
    end
  end

  // BEAT BUFFER AND ASSEMBLY
  logic beat_pop;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic beat_dropped;

  assign beat_dropped = beat_arrive && !beat_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (active_discard) begin
      // The flushed buffer and the beat dropped on this cycle return their credit, and beats
      // still to come stay reserved until they arrive.
      reserved_q <= reserved_q - buffer_count - BUFFER_COUNT_W'(beat_arrive);
    end else begin
      reserved_q <= reserved_q + (issue ? BUFFER_COUNT_W'(issue_beats) : '0) -
          BUFFER_COUNT_W'(beat_pop) - BUFFER_COUNT_W'(beat_dropped);
    end
  end

  asd_chan_fetch_asm #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_asm (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_start      (load_start),
      .load_bank       (claim_bank),
      .load_layers     (regs_fetch_desc.layers),
      .load_ports      (regs_fetch_desc.ports),
      .load_regularize (regs_fetch_desc.regularize),
      .load_group_count(regs_fetch_desc.group_count),
      .load_flush      (active_discard),
      .load_last_group (load_last_group),
      .beat_valid      (beat_keep),
      .beat_data       (m_axi_ch_rdata),
      .beat_noise      (head_burst.noise),
      .beat_error      (beat_error),
      .beat_pop        (beat_pop),
      .buffer_count    (buffer_count),
      .fetch_qr_valid  (fetch_qr_valid),
      .qr_fetch_ready  (qr_fetch_ready),
      .fetch_qr_group  (fetch_qr_group)
  );

  // GROUPS BETWEEN FETCH AND STORE
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_inflight
    logic sent;
    logic written;

    assign sent = fetch_qr_valid && qr_fetch_ready && (fetch_qr_group.bank == bank);
    assign written = store_fetch_written_valid && (store_fetch_written_bank == bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qr_inflight_q[bank] <= '0;
      end else if (sent != written) begin
        qr_inflight_q[bank] <= sent ? qr_inflight_q[bank] + 1'b1 : qr_inflight_q[bank] - 1'b1;
      end
    end
  end

endmodule
