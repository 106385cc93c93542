// Random reads and writes on one asd_ram_1p, checked against an array with written flags.
module ram_1p_traffic #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 8,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   checks,
    output logic done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WINDOW = (DEPTH < 16) ? DEPTH : 16;

  logic ce;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_pending;
  logic [WIDTH-1:0] read_expected;
  int base;
  int choice;

  asd_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial begin
    checks = 0;
    done = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    base = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // CHECK READ
      if (read_pending) begin
        if (rdata !== read_expected)
          $fatal(1, "ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, read_expected);
        checks++;
      end

      // NEXT ACCESS
      if (cycle % 64 == 0) base = $urandom_range(DEPTH - 1);
      choice = $urandom_range(99);
      ce = (choice < 90);
      we = (choice < 45);
      addr = ADDR_W'((base + $urandom_range(WINDOW - 1)) % DEPTH);
      wdata = WIDTH'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      read_pending = ce && !we && written[addr];
      read_expected = model[addr];
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    @(negedge clk);
    ce   = 1'b0;
    done = 1'b1;
  end

endmodule
