module bfm_axi_master
  import asd_tb_pkg::*;
#(
    parameter int BURSTS = 300,
    parameter int MAX_IN_FLIGHT = 12,
    parameter int LATENCY_MIN = 20,
    parameter logic [31:0] IMAGE_FIRST = 32'h1000,
    parameter logic [31:0] IMAGE_LAST = 32'h2fe0,
    parameter logic [31:0] ERROR_FIRST = 32'h2000,
    parameter logic [31:0] ERROR_LAST = 32'h20ff,
    parameter logic [31:0] READ_LAST = 32'h30e0,
    parameter logic [31:0] SEED = 32'h7777
) (
    input  logic                clk,
    input  tb_cycle_t           cycle,
    output logic                arvalid,
    input  logic                arready,
    output logic        [ 31:0] araddr,
    output logic        [  7:0] arlen,
    output logic        [  2:0] arsize,
    output logic        [  1:0] arburst,
    output logic        [  2:0] arid,
    input  logic                rvalid,
    output logic                rready,
    input  logic        [255:0] rdata,
    input  logic        [  1:0] rresp,
    input  logic                rlast,
    input  logic        [  2:0] rid,
    output int unsigned         checks,
    output int unsigned         errors,
    output int unsigned         bursts_done,
    output int unsigned         peak_outstanding,
    output int unsigned         fill_reads
);

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
    tb_cycle_t   accepted;
    int unsigned beat;
  } burst_t;

  burst_t in_flight[8][$];
  int unsigned issued;
  int unsigned outstanding;

  function automatic logic [255:0] image_word(logic [31:0] addr);
    logic [255:0] data;
    for (int lane = 0; lane < 8; lane++)
    data[32*lane+:32] = addr * 32'h9e37_79b1 + lane * 32'h85eb_ca77;
    return data;
  endfunction

  function automatic void report(string text);
    errors++;
    $display("axi master: %s", text);
  endfunction

  // ADDRESS
  initial begin
    logic [31:0] random_state;
    random_state = SEED;
    issued = 0;
    arvalid = 1'b0;
    araddr = '0;
    arlen = '0;
    arsize = 3'd5;
    arburst = 2'b01;
    arid = '0;
    forever begin
      @(negedge clk);
      if (arvalid && arready) arvalid = 1'b0;
      if (!arvalid && issued < BURSTS && outstanding < MAX_IN_FLIGHT) begin
        int unsigned beats;
        int unsigned span;
        random_state = xorshift32(random_state);
        beats = 1 + random_state % 16;
        random_state = xorshift32(random_state);
        span = (READ_LAST - IMAGE_FIRST) / 32 + 2 - beats;
        araddr = IMAGE_FIRST + 32 * (random_state % span);
        arlen = 8'(beats - 1);
        random_state = xorshift32(random_state);
        arid = 3'(random_state % 8);
        arvalid = 1'b1;
        issued++;
      end
    end
  end

  // DATA
  initial begin
    logic [31:0] random_state;
    random_state = SEED ^ 32'hffff;
    rready = 1'b0;
    forever begin
      @(negedge clk);
      random_state = xorshift32(random_state);
      rready = random_state % 4 != 0;
    end
  end

  initial begin
    checks = 0;
    errors = 0;
    bursts_done = 0;
    outstanding = 0;
    peak_outstanding = 0;
    fill_reads = 0;
    forever begin
      @(posedge clk);
      if (arvalid && arready) begin
        burst_t burst;
        burst.addr = araddr;
        burst.len = arlen;
        burst.accepted = cycle;
        burst.beat = 0;
        in_flight[arid].push_back(burst);
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
      end

      if (rvalid && rready) begin
        if (in_flight[rid].size() == 0) begin
          report($sformatf("beat with ID %0d and nothing outstanding", rid));
        end else begin
          burst_t burst;
          logic [31:0] addr;
          logic [1:0] resp;
          burst = in_flight[rid][0];
          addr  = burst.addr + 32 * burst.beat;
          resp  = (addr >= ERROR_FIRST && addr <= ERROR_LAST) ? 2'b10 : 2'b00;
          checks++;
          if (burst.beat == 0 && cycle < burst.accepted + tb_cycle_t'(LATENCY_MIN))
            report($sformatf(
                   "burst at %h answered %0d cycles after its address",
                   burst.addr,
                   cycle - burst.accepted
                   ));
          if (rresp != resp)
            report($sformatf("beat %h rresp %0d, expected %0d", addr, rresp, resp));
          if (rlast != (burst.beat == int'(burst.len)))
            report($sformatf("beat %0d of burst at %h with rlast %0d", burst.beat, burst.addr, rlast
                   ));
          if (addr <= IMAGE_LAST) begin
            if (rdata != image_word(addr)) report($sformatf("beat %h data %h", addr, rdata));
          end else begin
            fill_reads++;
            if (rdata == '0 || rdata == image_word(addr))
              report($sformatf("beat %h outside the image reads %h", addr, rdata));
          end
          if (burst.beat == int'(burst.len)) begin
            void'(in_flight[rid].pop_front());
            outstanding--;
            bursts_done++;
          end else begin
            in_flight[rid][0].beat++;
          end
        end
      end
    end
  end

endmodule
