module bfm_loopback
  import asd_tb_pkg::*;
#(
    parameter int DELAY = 5,
    parameter int STALL_MODULUS = 7,
    parameter int STALL_PHASE = 3
) (
    input  logic              clk,
    input  tb_cycle_t         cycle,
    input  logic              in_tvalid,
    output logic              in_tready,
    input  logic      [255:0] in_tdata,
    input  logic      [ 15:0] in_tuser,
    output logic              out_tvalid,
    input  logic              out_tready,
    output logic      [255:0] out_tdata,
    output logic      [ 31:0] out_tkeep,
    output logic      [ 16:0] out_tuser,
    output logic              out_tlast
);

  typedef struct {
    tb_cycle_t    due;
    logic [255:0] data;
    logic [15:0]  user;
  } entry_t;

  entry_t fifo[$];
  bit out_taken;

  // INPUT
  initial begin
    forever begin
      @(posedge clk);
      if (in_tvalid && in_tready) begin
        entry_t entry;
        entry.due  = cycle + tb_cycle_t'(DELAY);
        entry.data = in_tdata;
        entry.user = in_tuser;
        fifo.push_back(entry);
      end
      out_taken <= out_tvalid && out_tready;
    end
  end

  // OUTPUT
  initial begin
    in_tready  = 1'b0;
    out_tvalid = 1'b0;
    out_tdata  = '0;
    out_tkeep  = '0;
    out_tuser  = '0;
    out_tlast  = 1'b0;
    forever begin
      @(negedge clk);
      in_tready = cycle % tb_cycle_t'(STALL_MODULUS) != tb_cycle_t'(STALL_PHASE);
      if (out_tvalid && out_taken) begin
        void'(fifo.pop_front());
        out_tvalid = 1'b0;
      end
      if (!out_tvalid && fifo.size() != 0 && fifo[0].due <= cycle) begin
        out_tdata  = fifo[0].data;
        out_tkeep  = fifo[0].data[31:0];
        out_tuser  = {fifo[0].data[255], fifo[0].user};
        out_tlast  = fifo[0].data[254];
        out_tvalid = 1'b1;
      end
    end
  end

endmodule
