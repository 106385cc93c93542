// One RE buffer bank: a one-port RAM behind a write buffer that yields to reads.
module asd_re_bank #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 256,
    parameter int BUFFER_DEPTH = 4,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Ingest writes
    input  logic              write_valid,
    output logic              write_ready,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,

    // Rotation reads, data on the next cycle
    input  logic              read_valid,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int SLOT_W = (BUFFER_DEPTH > 1) ? $clog2(BUFFER_DEPTH) : 1;
  localparam int COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(BUFFER_DEPTH - 1);

  logic [BUFFER_DEPTH-1:0][ADDR_W-1:0] buffer_addr_q;
  logic [BUFFER_DEPTH-1:0][WIDTH-1:0] buffer_data_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic drain;

  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WIDTH-1:0] ram_rdata;

  logic forward_hit;
  logic [WIDTH-1:0] forward_data;
  logic forward_hit_q;
  logic [WIDTH-1:0] forward_data_q;

  // WRITE BUFFER
  assign write_ready = (count_q != COUNT_W'(BUFFER_DEPTH));
  assign push = write_valid && write_ready;
  assign drain = (count_q != '0) && !read_valid;

  always_ff @(posedge clk) begin
    if (push) begin
      buffer_addr_q[tail_q] <= write_addr;
      buffer_data_q[tail_q] <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == LAST_SLOT) ? '0 : tail_q + 1'b1;
      end
      if (drain) begin
        head_q <= (head_q == LAST_SLOT) ? '0 : head_q + 1'b1;
      end
      if (push != drain) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // RAM PORT
  // A read takes the port on its own cycle, and the buffer head drains on any other.
  assign ram_ce   = read_valid || drain;
  assign ram_we   = !read_valid;
  assign ram_addr = read_valid ? read_addr : buffer_addr_q[head_q];

  asd_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ce(ram_ce),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(buffer_data_q[head_q]),
      .rdata(ram_rdata)
  );

  // FORWARDING
  // Entries are scanned from the oldest, so the newest write to the address wins.
  always_comb begin
    logic [SLOT_W-1:0] slot;
    forward_hit = 1'b0;
    forward_data = '0;
    slot = head_q;
    for (int index = 0; index < BUFFER_DEPTH; index++) begin
      if (COUNT_W'(index) < count_q && buffer_addr_q[slot] == read_addr) begin
        forward_hit  = 1'b1;
        forward_data = buffer_data_q[slot];
      end
      slot = (slot == LAST_SLOT) ? '0 : slot + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_q <= 1'b0;
    end else begin
      forward_hit_q <= read_valid && forward_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && forward_hit) begin
      forward_data_q <= forward_data;
    end
  end

  assign read_data = forward_hit_q ? forward_data_q : ram_rdata;

endmodule
