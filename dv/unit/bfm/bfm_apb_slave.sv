module bfm_apb_slave
  import asd_tb_pkg::*;
#(
    parameter int ADDR_W = 12,
    parameter int REGISTERS = 64,
    parameter logic [31:0] SEED = 32'h5151
) (
    input  logic                     clk,
    input  logic        [ADDR_W-1:0] paddr,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic        [      31:0] pwdata,
    input  logic        [       3:0] pstrb,
    input  logic        [       2:0] pprot,
    output logic                     pready,
    output logic        [      31:0] prdata,
    output logic                     pslverr,
    output int unsigned              accesses
);

  logic [31:0] registers[REGISTERS];

  // Wait states are drawn in the setup phase, zero to two cycles.
  initial begin
    logic [31:0] random_state;
    int unsigned wait_left;
    bit pending;
    random_state = SEED;
    wait_left = 0;
    pending = 1'b0;
    accesses = 0;
    pready = 1'b0;
    prdata = '0;
    pslverr = 1'b0;
    foreach (registers[i]) registers[i] = '0;
    forever begin
      @(posedge clk);
      if (psel && penable && pready) pending = 1'b0;
      if (psel && !penable) begin
        pending = 1'b1;
        random_state = xorshift32(random_state);
        wait_left = random_state % 3;
      end

      @(negedge clk);
      pready  = 1'b0;
      pslverr = 1'b0;
      prdata  = '0;
      if (pending) begin
        if (wait_left != 0) begin
          wait_left--;
        end else begin
          int unsigned index;
          index   = 32'(paddr) / 4;
          pslverr = index >= REGISTERS || pprot != 3'b000;
          if (!pslverr && pwrite) begin
            for (int lane = 0; lane < 4; lane++)
            if (pstrb[lane]) registers[index][8*lane+:8] = pwdata[8*lane+:8];
          end else if (!pslverr) begin
            prdata = registers[index];
          end
          pready = 1'b1;
          accesses++;
        end
      end
    end
  end

endmodule
