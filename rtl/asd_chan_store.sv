// Two-bank channel store with per-group valid bits and bank release tracking.
module asd_chan_store
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // QR
    input logic        qr_store_valid,
    input chan_group_t qr_store_group,

    // Channel fetch
    input  logic       fetch_store_claim_valid,
    input  logic       fetch_store_claim_bank,
    input  logic [2:0] fetch_store_claim_layers,
    input  logic [3:0] fetch_store_claim_ports,
    input  logic       fetch_store_claim_regularize,
    output logic [1:0] store_fetch_bank_busy,
    output logic       store_fetch_written_valid,
    output logic       store_fetch_written_bank,

    // Timing
    input sym_entry_t [NUM_SYM_TAGS-1:0] tim_sym_table,
    input logic                          tim_hold_valid,
    input logic                          tim_hold_bank,

    // Rotation
    input  logic              rot_store_rd_valid,
    input  logic              rot_store_rd_bank,
    input  group_t            rot_store_rd_group,
    output chan_group_t       store_rot_rd_data,
    output logic              store_rot_rd_group_valid,
    output logic              store_rot_rd_regularize,
    output logic        [2:0] store_rot_rd_layers,
    output logic        [3:0] store_rot_rd_ports,
    input  logic              rot_store_done_valid,
    input  sym_tag_t          rot_store_done_tag,
    input  re_index_t         rot_store_done_k
);

  localparam int NUM_BANKS = 2;
  localparam int WORD_W = AXI_DATA_W;
  localparam int NOISE_WORD_W = INV_NOISE_W + NOISE_W + $bits(perm_t);
  localparam int GROUP_ADDR_W = $clog2(MAX_GROUPS);
  // The 256x256 macro is taken for the wide RAMs although the 128x64 tiling is a little
  // smaller, because 28 tiles per RAM left the read address with a fanout of 147 macros.
  localparam int WIDE_MACRO = 0;
  localparam int QH_TILE_DEPTH = 256;  // words of the 256x256 macro
  localparam int QH_TILE_ADDR_W = $clog2(QH_TILE_DEPTH);
  localparam int QH_WORDS = MAX_LAYERS * MAX_GROUPS;
  localparam int QH_TILES = (QH_WORDS + QH_TILE_DEPTH - 1) / QH_TILE_DEPTH;
  localparam int QH_WORD_ADDR_W = $clog2(QH_TILES * QH_TILE_DEPTH);

  // Tiles that hold some group of a level
  function automatic int qh_first_tile(int level);
    return level * MAX_GROUPS / QH_TILE_DEPTH;
  endfunction

  function automatic int qh_last_tile(int level);
    return ((level + 1) * MAX_GROUPS - 1) / QH_TILE_DEPTH;
  endfunction

  function automatic int qh_last_level(int tile);
    for (int level = MAX_LAYERS - 1; level >= 0; level--) begin
      if (tile >= qh_first_tile(level)) begin
        return level;
      end
    end
    return 0;
  endfunction

  typedef logic [NUM_SYM_TAGS-1:0][K_W:0] tag_count_t;

  // RESET RELEASE
  // The group valid bits and the load shape of each bank take their reset from
  // delayed_rst_n_q, which releases one cycle after rst_n, to keep the reset port off their
  // recovery checks. Only the claim register and the write buffer change them, and both are
  // still clear on the first cycle after the release, so the later release is not seen.
  logic delayed_rst_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed_rst_n_q <= 1'b0;
    end else begin
      delayed_rst_n_q <= 1'b1;
    end
  end

  // WRITE BUFFER
  logic        write_buffer_valid_q;
  chan_group_t write_buffer_q;
  logic        write_conflict;
  logic        write_drain;
  logic        write_commit;

  assign write_conflict = rot_store_rd_valid && (rot_store_rd_bank == write_buffer_q.bank);
  assign write_drain = write_buffer_valid_q && (write_buffer_q.error || !write_conflict);
  assign write_commit = write_drain && !write_buffer_q.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer_valid_q <= 1'b0;
    end else if (qr_store_valid || write_drain) begin
      write_buffer_valid_q <= qr_store_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qr_store_valid) begin
      write_buffer_q <= qr_store_group;
    end
  end

  // The RAM write enable of each bank comes from this flop and the read request alone, because
  // it fans out to every macro tile of the bank.
  logic [NUM_BANKS-1:0] write_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ready_q <= '0;
    end else if (qr_store_valid || write_drain) begin
      write_ready_q <= '0;
      if (qr_store_valid && !qr_store_group.error && (int'(qr_store_group.group) < MAX_GROUPS)) begin
        write_ready_q[qr_store_group.bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_fetch_written_valid <= 1'b0;
      store_fetch_written_bank  <= 1'b0;
    end else begin
      store_fetch_written_valid <= write_drain;
      if (write_drain) begin
        store_fetch_written_bank <= write_buffer_q.bank;
      end
    end
  end

  // CLAIM REGISTER
  // A claim is applied on the cycle after it arrives, so the fetch unit's claim decision
  // does not fan out to the valid bits of a whole bank in the same cycle.
  typedef struct packed {
    logic       valid;
    logic       bank;
    logic [2:0] layers;
    logic [3:0] ports;
    logic       regularize;
  } claim_t;

  claim_t claim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= '0;
    end else begin
      claim_q.valid <= fetch_store_claim_valid;
      if (fetch_store_claim_valid) begin
        claim_q.bank <= fetch_store_claim_bank;
        claim_q.layers <= fetch_store_claim_layers;
        claim_q.ports <= fetch_store_claim_ports;
        claim_q.regularize <= fetch_store_claim_regularize;
      end
    end
  end

  // GROUP VALID BITS
  logic [NUM_BANKS-1:0][MAX_GROUPS-1:0] group_valid_q;
  logic read_in_range;
  logic write_in_range;

  assign read_in_range  = (int'(rot_store_rd_group) < MAX_GROUPS);
  assign write_in_range = (int'(write_buffer_q.group) < MAX_GROUPS);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_valid
    always_ff @(posedge clk or negedge delayed_rst_n_q) begin
      if (!delayed_rst_n_q) begin
        group_valid_q[bank] <= '0;
      end else if (claim_q.valid && (claim_q.bank == bank)) begin
        group_valid_q[bank] <= '0;
      end else if (write_commit && write_in_range && (write_buffer_q.bank == bank)) begin
        group_valid_q[bank][write_buffer_q.group] <= 1'b1;
      end
    end
  end

  // LOAD SHAPE PER BANK
  logic [NUM_BANKS-1:0]      bank_regularize_q;
  logic [NUM_BANKS-1:0][2:0] bank_layers_q;
  logic [NUM_BANKS-1:0][3:0] bank_ports_q;

  always_ff @(posedge clk or negedge delayed_rst_n_q) begin
    if (!delayed_rst_n_q) begin
      bank_regularize_q <= '0;
      bank_layers_q <= '0;
      bank_ports_q <= '0;
    end else if (claim_q.valid) begin
      bank_regularize_q[claim_q.bank] <= claim_q.regularize;
      bank_layers_q[claim_q.bank] <= claim_q.layers;
      bank_ports_q[claim_q.bank] <= claim_q.ports;
    end
  end

  // BANK RAMS
  logic [NUM_BANKS-1:0][MAX_LAYERS-1:0][WORD_W-1:0] qh_rdata;
  logic [NUM_BANKS-1:0][WORD_W-1:0] r_rdata;
  logic [NUM_BANKS-1:0][NOISE_WORD_W-1:0] noise_rdata;
  logic [NOISE_WORD_W-1:0] noise_wdata;

  assign noise_wdata = {write_buffer_q.inv_noise, write_buffer_q.noise, write_buffer_q.perm};

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;
    logic ram_enable;
    logic [GROUP_ADDR_W-1:0] ram_addr;

    assign bank_read = rot_store_rd_valid && (rot_store_rd_bank == bank);
    assign bank_write = write_ready_q[bank] && !bank_read;
    assign ram_enable = bank_read || write_ready_q[bank];
    assign ram_addr = bank_read ? GROUP_ADDR_W'(rot_store_rd_group) : GROUP_ADDR_W'(write_buffer_q.group);

    // Q^H TILES
    // Level L of group g is word L * MAX_GROUPS + g of one RAM cut into tiles of QH_TILE_DEPTH
    // words. The levels of a group are more than a tile apart, so each lands in a tile of its
    // own and a group is read or written in one cycle.
    logic [MAX_LAYERS-1:0][QH_WORD_ADDR_W-1:0] qh_word;
    logic [MAX_LAYERS-1:0][QH_TILES-1:0] qh_level_tile;
    logic [MAX_LAYERS-1:0][QH_TILES-1:0] qh_level_tile_q;
    logic [QH_TILES-1:0][WORD_W-1:0] qh_tile_rdata;

    for (genvar level = 0; level < MAX_LAYERS; level++) begin : g_qh_word
      assign qh_word[level] = QH_WORD_ADDR_W'(level * MAX_GROUPS) + QH_WORD_ADDR_W'(ram_addr);
      for (genvar tile = 0; tile < QH_TILES; tile++) begin : g_tile_hit
        if (tile >= qh_first_tile(level) && tile <= qh_last_tile(level)) begin : g_reach
          assign qh_level_tile[level][tile] = (qh_word[level][QH_WORD_ADDR_W-1:QH_TILE_ADDR_W] ==
              (QH_WORD_ADDR_W - QH_TILE_ADDR_W)'(tile));
        end else begin : g_out_of_reach
          assign qh_level_tile[level][tile] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (bank_read) begin
        qh_level_tile_q <= qh_level_tile;
      end
    end

    for (genvar tile = 0; tile < QH_TILES; tile++) begin : g_qh_tile
      logic tile_enable;
      logic [QH_TILE_ADDR_W-1:0] tile_addr;
      logic [WORD_W-1:0] tile_wdata;

      // The last level that reaches the tile needs no select, so most tiles take their data
      // straight from the write buffer.
      always_comb begin
        tile_enable = 1'b0;
        tile_addr   = qh_word[qh_last_level(tile)][QH_TILE_ADDR_W-1:0];
        tile_wdata  = write_buffer_q.qh[qh_last_level(tile)];
        for (int level = 0; level < MAX_LAYERS; level++) begin
          if (qh_level_tile[level][tile]) begin
            tile_enable = ram_enable;
            if (level != qh_last_level(tile)) begin
              tile_addr  = qh_word[level][QH_TILE_ADDR_W-1:0];
              tile_wdata = write_buffer_q.qh[level];
            end
          end
        end
      end

      asd_ram_1p #(
          .DEPTH(QH_TILE_DEPTH),
          .WIDTH(WORD_W),
          .MACRO(WIDE_MACRO)
      ) u_qh_ram (
          .clk  (clk),
          .ce   (tile_enable),
          .we   (bank_write),
          .addr (tile_addr),
          .wdata(tile_wdata),
          .rdata(qh_tile_rdata[tile])
      );
    end

    always_comb begin
      for (int level = 0; level < MAX_LAYERS; level++) begin
        qh_rdata[bank][level] = '0;
        for (int tile = 0; tile < QH_TILES; tile++) begin
          if (qh_level_tile_q[level][tile]) begin
            qh_rdata[bank][level] = qh_tile_rdata[tile];
          end
        end
      end
    end

    asd_ram_1p #(
        .DEPTH(MAX_GROUPS),
        .WIDTH(WORD_W),
        .MACRO(WIDE_MACRO)
    ) u_r_ram (
        .clk  (clk),
        .ce   (ram_enable),
        .we   (bank_write),
        .addr (ram_addr),
        .wdata(write_buffer_q.r),
        .rdata(r_rdata[bank])
    );

    asd_ram_1p #(
        .DEPTH(MAX_GROUPS),
        .WIDTH(NOISE_WORD_W)
    ) u_noise_ram (
        .clk  (clk),
        .ce   (ram_enable),
        .we   (bank_write),
        .addr (ram_addr),
        .wdata(noise_wdata),
        .rdata(noise_rdata[bank])
    );
  end

  // READ RESPONSE
  logic read_bank_q;
  logic read_group_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
      read_group_valid_q <= 1'b0;
    end else if (rot_store_rd_valid) begin
      read_bank_q <= rot_store_rd_bank;
      read_group_valid_q <= read_in_range && group_valid_q[rot_store_rd_bank][rot_store_rd_group];
    end
  end

  always_comb begin
    store_rot_rd_data = '0;
    store_rot_rd_data.qh = qh_rdata[read_bank_q];
    store_rot_rd_data.r = r_rdata[read_bank_q];
    {store_rot_rd_data.inv_noise, store_rot_rd_data.noise, store_rot_rd_data.perm} =
        noise_rdata[read_bank_q];
  end

  assign store_rot_rd_group_valid = read_group_valid_q;
  assign store_rot_rd_regularize = bank_regularize_q[read_bank_q];
  assign store_rot_rd_layers = bank_layers_q[read_bank_q];
  assign store_rot_rd_ports = bank_ports_q[read_bank_q];

  // ROTATION PROGRESS PER TAG
  tag_count_t next_k_q;

  for (genvar tag = 0; tag < NUM_SYM_TAGS; tag++) begin : g_progress
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_k_q[tag] <= '0;
      end else if (!tim_sym_table[tag].valid) begin
        next_k_q[tag] <= '0;
      end else if (rot_store_done_valid && (rot_store_done_tag == tag)) begin
        next_k_q[tag] <= {1'b0, rot_store_done_k} + 1'b1;
      end
    end
  end

  // BANK BUSY
  // The busy flags are registered because the fetch unit's claim depends on them in the
  // same cycle. A bank only becomes busy while the fetch unit still holds its load or counts
  // one of its groups in flight, so the extra cycle never lets a claim through.
  logic [NUM_BANKS-1:0] bank_busy_now;

  always_comb begin
    bank_busy_now = '0;
    for (int tag = 0; tag < NUM_SYM_TAGS; tag++) begin
      if (tim_sym_table[tag].valid && !tim_sym_table[tag].ignored &&
          !tim_sym_table[tag].channel_miss && (next_k_q[tag] < tim_sym_table[tag].live_limit)) begin
        bank_busy_now[tim_sym_table[tag].bank] = 1'b1;
      end
    end
    if (tim_hold_valid) begin
      bank_busy_now[tim_hold_bank] = 1'b1;
    end
    if (write_buffer_valid_q) begin
      bank_busy_now[write_buffer_q.bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_fetch_bank_busy <= '0;
    end else begin
      store_fetch_bank_busy <= bank_busy_now;
    end
  end

endmodule
