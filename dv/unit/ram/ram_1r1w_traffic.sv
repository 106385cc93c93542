// Random reads and writes on one asd_ram_1r1w, checked against an array with written flags.
module ram_1r1w_traffic #(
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

  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_pending;
  logic [WIDTH-1:0] read_expected;
  int base;

  asd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  initial begin
    checks = 0;
    done = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    read_pending = 1'b0;
    base = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // CHECK READ
      if (read_pending) begin
        if (rdata !== read_expected)
          $fatal(1, "ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, read_expected);
        checks++;
      end

      // NEXT ACCESS
      // A read of the address being written is left unchecked because its data is undefined.
      if (cycle % 64 == 0) base = $urandom_range(DEPTH - 1);
      re = ($urandom_range(99) < 60);
      we = ($urandom_range(99) < 60);
      raddr = ADDR_W'((base + $urandom_range(WINDOW - 1)) % DEPTH);
      waddr = ADDR_W'((base + $urandom_range(WINDOW - 1)) % DEPTH);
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
      read_pending = re && written[raddr] && !(we && waddr == raddr);
      read_expected = model[raddr];
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
