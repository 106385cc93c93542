// Single-port RAM wrapper with registered read data.
module asd_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    // The macro choice is read only in the fakeram build.
    /* verilator lint_off UNUSEDPARAM */
    parameter int MACRO = -1,  // fakeram index, -1 picks the smallest tiling
    /* verilator lint_on UNUSEDPARAM */
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef ASD_SYN_FAKERAM

  // MACRO TABLE
  // Index: 0 fakeram7_256x256, 1 fakeram7_64x256, 2 fakeram7_2048x39, 3 fakeram7_128x64.
  localparam int NUM_MACROS = 4;

  function automatic int macro_depth(int index);
    case (index)
      0: return 256;
      1: return 64;
      2: return 2048;
      default: return 128;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 39;
      default: return 64;
    endcase
  endfunction

  // Macro area from the platform LEF, in square micrometres.
  function automatic int macro_area(int index);
    case (index)
      0: return 2793;
      1: return 1556;
      2: return 3387;
      default: return 361;
    endcase
  endfunction

  function automatic int tile_count(int index);
    return ((DEPTH + macro_depth(index) - 1) / macro_depth(index)) *
        ((WIDTH + macro_width(index) - 1) / macro_width(index));
  endfunction

  function automatic int tiling_area(int index);
    return tile_count(index) * macro_area(index);
  endfunction

  // Smallest total area wins, and fewer tiles break a tie
  function automatic int pick_macro();
    int best = 0;
    for (int index = 1; index < NUM_MACROS; index++) begin
      int area = tiling_area(index);
      int best_area = tiling_area(best);
      if (area < best_area || (area == best_area && tile_count(index) < tile_count(best))) begin
        best = index;
      end
    end
    return best;
  endfunction

  // A chosen macro maps even an array that flops could hold
  localparam bit USE_MACRO = (MACRO >= 0) || (DEPTH * WIDTH > 4096);
  localparam int KIND = (MACRO >= 0) ? MACRO : pick_macro();
  localparam int TILE_DEPTH = macro_depth(KIND);
  localparam int TILE_WIDTH = macro_width(KIND);
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

`else

  localparam bit USE_MACRO = 1'b0;

`endif

  if (!USE_MACRO) begin : g_array

    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
    end

    // Read data is X except after a read so that a user relying on a held value fails in
    // simulation, as it would on the macro.
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata_q <= mem_q[addr];
      end else begin
        rdata_q <= 'x;
      end
    end

    assign rdata = rdata_q;

  end

`ifdef ASD_SYN_FAKERAM
  if (USE_MACRO) begin : g_macro

    logic [COLS*TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;
    logic [ROWS-1:0] row_select;
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign tile_wdata = (COLS * TILE_WIDTH)'(wdata);
    assign tile_addr  = TILE_ADDR_W'(addr);

    // ROW DECODE
    if (ROWS == 1) begin : g_one_row
      assign row_select = 1'b1;
    end else begin : g_rows
      localparam int ROW_W = ADDR_W - TILE_ADDR_W;
      logic [ROW_W-1:0] row;
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
      always_comb begin
        row_select = '0;
        row_select[row] = 1'b1;
      end
    end

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] macro_wdata;
        logic [TILE_WIDTH-1:0] macro_rdata;
        logic macro_ce;

        assign macro_ce = ce && row_select[row];
        assign macro_wdata = tile_wdata[col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = macro_rdata;

        case (KIND)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(macro_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(macro_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(macro_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(macro_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
        endcase
      end
    end

    // READ MUX
    // A single row of tiles drives the read data directly. The registered select would
    // otherwise gate every bit with a flop that only ever holds one.
    if (ROWS == 1) begin : g_one_row_read
      assign rdata = tile_rdata[0][WIDTH-1:0];
    end else begin : g_row_read
      logic [ROWS-1:0] row_select_q;

      always_ff @(posedge clk) begin
        if (ce && !we) begin
          row_select_q <= row_select;
        end
      end

      always_comb begin
        rdata = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (row_select_q[row]) begin
            rdata = tile_rdata[row][WIDTH-1:0];
          end
        end
      end
    end

  end
`endif

endmodule
