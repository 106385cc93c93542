// AXI4 read-only memory for the channel fetch test: in-order bursts, random latency and errors.
module chan_fetch_mem
  import asd_pkg::*;
(
    input  logic                  clk,
    input  logic                  mem_rst_n,
    input  logic                  m_axi_ch_arvalid,
    output logic                  m_axi_ch_arready,
    input  logic [    ADDR_W-1:0] m_axi_ch_araddr,
    input  logic [           7:0] m_axi_ch_arlen,
    output logic                  m_axi_ch_rvalid,
    input  logic                  m_axi_ch_rready,
    output logic [AXI_DATA_W-1:0] m_axi_ch_rdata,
    output logic [           1:0] m_axi_ch_rresp,
    output logic                  m_axi_ch_rlast
);

  typedef struct {
    logic [ADDR_W-1:0] address;
    int beats;
    int sent;
    longint ready_cycle;
    int id;
  } burst_t;

  // SETTINGS
  int latency_min;
  int latency_max;
  int ready_percent;
  int gap_percent;
  logic [ADDR_W-1:0] error_first[$];
  logic [ADDR_W-1:0] error_last[$];

  longint cycle;

  burst_t pending[$];
  int next_id;

  initial begin
    latency_min = 1;
    latency_max = 256;
    ready_percent = 100;
    gap_percent = 0;
    cycle = 0;
    next_id = 0;
  end

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] result;
    result = value ^ (value >> 16);
    result = result * 32'h7feb_352d;
    result = result ^ (result >> 15);
    result = result * 32'h846c_a68b;
    return result ^ (result >> 16);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [ADDR_W-1:0] address);
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      data[word*32+:32] = mix((address & ~ADDR_W'(31)) | ADDR_W'(word));
    end
    return data;
  endfunction

  function automatic bit in_error(input logic [ADDR_W-1:0] address);
    foreach (error_first[index]) begin
      if (address >= error_first[index] && address <= error_last[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pending_count();
    return pending.size();
  endfunction

  task automatic clear_errors();
    error_first.delete();
    error_last.delete();
  endtask

  task automatic add_error(input logic [ADDR_W-1:0] first, input logic [ADDR_W-1:0] last);
    error_first.push_back(first);
    error_last.push_back(last);
  endtask

  // The memory keeps its pending bursts across a reset of the block, as an interconnect does.
  initial begin
    m_axi_ch_arready = 1'b0;
    m_axi_ch_rvalid  = 1'b0;
    m_axi_ch_rdata   = '0;
    m_axi_ch_rresp   = '0;
    m_axi_ch_rlast   = 1'b0;
    forever begin
      @(posedge clk);
      if (!mem_rst_n) begin
        pending.delete();
        m_axi_ch_arready <= 1'b0;
        m_axi_ch_rvalid  <= 1'b0;
      end else begin
        serve();
      end
    end
  end

  task automatic serve();
    cycle++;

    if (m_axi_ch_arvalid && m_axi_ch_arready) begin
      burst_t burst;
      burst.address = m_axi_ch_araddr;
      burst.beats = int'(m_axi_ch_arlen) + 1;
      burst.sent = 0;
      burst.ready_cycle = cycle + longint'($urandom_range(latency_max, latency_min));
      burst.id = next_id;
      next_id++;
      pending.push_back(burst);
    end

    if (m_axi_ch_rvalid && m_axi_ch_rready) begin
      pending[0].sent++;
      if (pending[0].sent == pending[0].beats) void'(pending.pop_front());
    end

    m_axi_ch_arready <= ($urandom_range(99) < ready_percent);

    if (!(m_axi_ch_rvalid && !m_axi_ch_rready)) begin
      if (pending.size() != 0 && pending[0].ready_cycle <= cycle + 1 && $urandom_range(
              99
          ) >= gap_percent) begin
        logic [ADDR_W-1:0] address;
        address = pending[0].address + ADDR_W'(32 * pending[0].sent);
        m_axi_ch_rvalid <= 1'b1;
        m_axi_ch_rdata  <= beat_data(address);
        m_axi_ch_rresp  <= in_error(address) ? 2'b10 : 2'b00;
        m_axi_ch_rlast  <= (pending[0].sent + 1 == pending[0].beats);
      end else begin
        m_axi_ch_rvalid <= 1'b0;
      end
    end
  endtask

endmodule
