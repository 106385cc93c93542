// Elastic output FIFO of the egress: a two-port RAM behind a fall-through head register.
module asd_egress_fifo #(
    parameter  int WIDTH   = 306,
    parameter  int DEPTH   = 64,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             push_drop,   // offered while full

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // HEAD AND POINTERS
  logic head_reg_valid_q;
  logic head_from_ram_q;
  logic head_select_q;  // copy of head_from_ram_q without reset
  logic [WIDTH-1:0] head_reg_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;

  logic [WIDTH-1:0] ram_rdata;
  logic pop;
  logic push;
  logic head_keep;
  logic ram_read;
  logic bypass;
  logic ram_write;

  assign out_valid = head_reg_valid_q || head_from_ram_q;
  assign out_data  = head_select_q ? ram_rdata : head_reg_q;
  assign count     = ram_count_q + COUNT_W'(out_valid);

  assign pop       = out_valid && out_ready;
  assign push_drop = push_valid && (count == FULL_COUNT);
  assign push      = push_valid && !push_drop;

  // The head is refilled from the RAM whenever it leaves, so an empty head means an empty
  // RAM and a push can fall through to the head without passing anything queued.
  assign head_keep = out_valid && !pop;
  assign ram_read  = !head_keep && (ram_count_q != '0);
  assign bypass    = !head_keep && (ram_count_q == '0) && push;
  assign ram_write = push && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_reg_valid_q <= 1'b0;
      head_from_ram_q  <= 1'b0;
    end else begin
      head_reg_valid_q <= head_keep || bypass;
      head_from_ram_q  <= ram_read;
    end
  end

  // The data select has a flop of its own without reset, so the fall of rst_n reaches the
  // data ports through no clear pin. The data is read only with out_valid.
  always_ff @(posedge clk) begin
    head_select_q <= ram_read;
  end

  always_ff @(posedge clk) begin
    if (head_keep && head_from_ram_q) begin
      head_reg_q <= ram_rdata;
    end else if (bypass) begin
      head_reg_q <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (ram_read) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (ram_write) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
    end else if (ram_write != ram_read) begin
      ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
    end
  end

  // STORAGE
  asd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(read_ptr_q),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(write_ptr_q),
      .wdata(push_data)
  );

endmodule
