// Beat buffer and group assembly between the channel read port and the QR.
module asd_chan_fetch_asm
  import asd_pkg::*;
#(
    parameter  int BUFFER_BEATS = 128,
    localparam int COUNT_W      = $clog2(BUFFER_BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Load being fetched
    input  logic         load_start,
    input  logic         load_bank,
    input  logic   [2:0] load_layers,
    input  logic   [3:0] load_ports,
    input  logic         load_regularize,
    input  group_t       load_group_count,
    input  logic         load_flush,
    output logic         load_last_group,   // the load's last group moved to the output

    // Beats from the read channel
    input logic                  beat_valid,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic                  beat_noise,
    input logic                  beat_error,

    // Buffer occupancy for the issue credit
    output logic               beat_pop,
    output logic [COUNT_W-1:0] buffer_count,

    // QR stream
    output logic   fetch_qr_valid,
    input  logic   qr_fetch_ready,
    output qr_in_t fetch_qr_group
);

  localparam int PTR_W = $clog2(BUFFER_BEATS);
  localparam int BEATS_PER_GROUP = 4;
  localparam int NOISE_BEATS = 16;
  localparam int GROUPS_PER_NOISE_BEAT = AXI_DATA_W / INV_NOISE_W;
  localparam int ROWS_PER_BEAT = MAX_PORTS / BEATS_PER_GROUP;

  typedef logic [AXI_DATA_W-1:0] beat_t;

  // LOAD SHAPE
  logic         shape_bank_q;
  logic   [2:0] shape_layers_q;
  logic   [3:0] shape_ports_q;
  logic         shape_regularize_q;
  group_t       shape_group_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_bank_q <= 1'b0;
      shape_layers_q <= '0;
      shape_ports_q <= '0;
      shape_regularize_q <= 1'b0;
      shape_group_count_q <= '0;
    end else if (load_start) begin
      shape_bank_q <= load_bank;
      shape_layers_q <= load_layers;
      shape_ports_q <= load_ports;
      shape_regularize_q <= load_regularize;
      shape_group_count_q <= load_group_count;
    end
  end

  // BEAT BUFFER
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [BUFFER_BEATS-1:0] meta_noise_q;
  logic [BUFFER_BEATS-1:0] meta_error_q;
  beat_t read_data;
  logic read_issue;

  asd_ram_1r1w #(
      .DEPTH(BUFFER_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_beat_ram (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_ptr_q),
      .rdata(read_data),
      .we   (beat_valid),
      .waddr(write_ptr_q),
      .wdata(beat_data)
  );

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      meta_noise_q[write_ptr_q] <= beat_noise;
      meta_error_q[write_ptr_q] <= beat_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (load_flush) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (beat_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (beat_valid != read_issue) begin
        count_q <= beat_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign buffer_count = count_q;
  assign beat_pop = read_issue;

  // READ SCHEDULING
  // A beat is read only when the cycle after can take it, so the RAM output never needs a
  // holding register. A fourth beat can follow at full rate when the output register will
  // be empty to take the finished group.
  logic read_pending_q;
  logic read_noise_q;
  logic read_error_q;
  logic [1:0] assembly_count_q;
  logic assembly_full_q;
  logic fourth_beat_pending;
  logic output_busy_next;
  logic move_to_output;

  assign fourth_beat_pending = read_pending_q && !read_noise_q && (assembly_count_q == 2'd3);
  assign output_busy_next = move_to_output || (fetch_qr_valid && !qr_fetch_ready);
  assign read_issue = (count_q != '0) && !load_flush && !assembly_full_q &&
      !(fourth_beat_pending && output_busy_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_noise_q   <= 1'b0;
      read_error_q   <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_noise_q <= meta_noise_q[read_ptr_q];
        read_error_q <= meta_error_q[read_ptr_q];
      end
    end
  end

  logic consume_noise;
  logic consume_h;

  assign consume_noise = read_pending_q && !load_flush && read_noise_q;
  assign consume_h = read_pending_q && !load_flush && !read_noise_q;

  // NOISE STORE
  beat_t [NOISE_BEATS-1:0] noise_beat_q;
  logic [NOISE_BEATS-1:0] noise_error_q;
  logic [$clog2(NOISE_BEATS)-1:0] noise_fill_q;
  logic last_was_noise_q;
  group_t noise_first_group_q;
  group_t assembly_group_q;
  logic noise_burst_start;

  assign noise_burst_start = consume_noise && !last_was_noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_fill_q <= '0;
      last_was_noise_q <= 1'b0;
      noise_first_group_q <= '0;
    end else if (load_flush || load_start) begin
      noise_fill_q <= '0;
      last_was_noise_q <= 1'b0;
    end else if (read_pending_q) begin
      last_was_noise_q <= read_noise_q;
      if (read_noise_q) begin
        noise_fill_q <= noise_burst_start ? 4'd1 : noise_fill_q + 1'b1;
      end
      if (noise_burst_start) begin
        noise_first_group_q <= assembly_group_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consume_noise) begin
      noise_beat_q[noise_burst_start?4'd0 : noise_fill_q]  <= read_data;
      noise_error_q[noise_burst_start?4'd0 : noise_fill_q] <= read_error_q;
    end
  end

  // Noise value of the group being assembled
  logic [$clog2(NOISE_BEATS)-1:0] noise_beat_index;
  logic [$clog2(GROUPS_PER_NOISE_BEAT)-1:0] noise_lane;
  logic [INV_NOISE_W-1:0] group_inv_noise;
  logic group_noise_error;

  assign noise_beat_index = 4'((assembly_group_q - noise_first_group_q) >> 4);
  assign noise_lane = assembly_group_q[3:0];
  assign group_inv_noise = noise_beat_q[noise_beat_index][noise_lane*INV_NOISE_W+:INV_NOISE_W];
  assign group_noise_error = noise_error_q[noise_beat_index];

  // GROUP ASSEMBLY
  beat_t [BEATS_PER_GROUP-1:0] assembly_beat_q;
  logic assembly_error_q;
  logic [INV_NOISE_W-1:0] assembly_inv_noise_q;
  logic group_complete;
  logic output_free;
  qr_in_t assembled_group;

  assign group_complete = consume_h && (assembly_count_q == 2'd3);
  assign output_free = !fetch_qr_valid || qr_fetch_ready;
  assign move_to_output = (group_complete || assembly_full_q) && output_free && !load_flush;
  assign load_last_group = move_to_output && (assembly_group_q == shape_group_count_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_count_q <= '0;
      assembly_full_q  <= 1'b0;
      assembly_error_q <= 1'b0;
      assembly_group_q <= '0;
    end else if (load_flush || load_start) begin
      assembly_count_q <= '0;
      assembly_full_q  <= 1'b0;
      assembly_error_q <= 1'b0;
      assembly_group_q <= '0;
    end else begin
      if (consume_h) begin
        assembly_count_q <= assembly_count_q + 1'b1;
        assembly_error_q <= (assembly_count_q == 2'd3) ? 1'b0 : (assembly_error_q || read_error_q);
      end
      if (group_complete && !move_to_output) begin
        assembly_full_q <= 1'b1;
      end else if (move_to_output) begin
        assembly_full_q <= 1'b0;
      end
      if (move_to_output) begin
        assembly_group_q <= assembly_group_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consume_h) begin
      assembly_beat_q[assembly_count_q] <= read_data;
    end
    if (group_complete) begin
      assembly_inv_noise_q <= group_inv_noise;
    end
  end

  // A stalled group keeps its error in the full flag's cycle through this register.
  logic held_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_error_q <= 1'b0;
    end else if (group_complete) begin
      held_error_q <= assembly_error_q || read_error_q || group_noise_error;
    end
  end

  always_comb begin
    beat_t [BEATS_PER_GROUP-1:0] beats;
    beats = assembly_beat_q;
    if (group_complete) begin
      beats[BEATS_PER_GROUP-1] = read_data;
    end

    assembled_group = '0;
    assembled_group.bank = shape_bank_q;
    assembled_group.group = assembly_group_q;
    assembled_group.layers = shape_layers_q;
    assembled_group.ports = shape_ports_q;
    assembled_group.regularize = shape_regularize_q;
    assembled_group.error = group_complete ?
        (assembly_error_q || read_error_q || group_noise_error) : held_error_q;
    assembled_group.inv_noise = group_complete ? group_inv_noise : assembly_inv_noise_q;
    for (int row = 0; row < MAX_PORTS; row++) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (row < int'(shape_ports_q) && col < int'(shape_layers_q)) begin
          assembled_group.h[row][col] =
              beats[row/ROWS_PER_BEAT][32*((row%ROWS_PER_BEAT)*MAX_LAYERS+col)+:32];
        end
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_qr_valid <= 1'b0;
    end else if (move_to_output) begin
      fetch_qr_valid <= 1'b1;
    end else if (qr_fetch_ready) begin
      fetch_qr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move_to_output) begin
      fetch_qr_group <= assembled_group;
    end
  end

endmodule
