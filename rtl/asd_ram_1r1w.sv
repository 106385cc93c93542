// Two-port RAM wrapper with one read and one write port and registered read data.
module asd_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    // The macro choice is read only in the fakeram build.
    /* verilator lint_off UNUSEDPARAM */
    parameter int MACRO = -1,  // fakeregfile index, -1 picks the smallest tiling
    /* verilator lint_on UNUSEDPARAM */
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef ASD_SYN_FAKERAM

  // MACRO TABLE
  // Index: 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46.
  localparam int NUM_MACROS = 3;

  function automatic int macro_depth(int index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Macro area from the platform LEF, in square micrometres.
  function automatic int macro_area(int index);
    case (index)
      0: return 281;
      1: return 234;
      default: return 102;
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
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

    // A read of the address written in the same cycle returns X, because the macro does not
    // define it.
    always_ff @(posedge clk) begin
      if (re && !(we && waddr == raddr)) begin
        rdata_q <= mem_q[raddr];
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
    logic [ROWS-1:0] read_select;
    logic [ROWS-1:0] write_select;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;

    assign tile_wdata = (COLS * TILE_WIDTH)'(wdata);
    assign tile_raddr = TILE_ADDR_W'(raddr);
    assign tile_waddr = TILE_ADDR_W'(waddr);

    // ROW DECODE
    if (ROWS == 1) begin : g_one_row
      assign read_select  = 1'b1;
      assign write_select = 1'b1;
    end else begin : g_rows
      localparam int ROW_W = ADDR_W - TILE_ADDR_W;
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      assign read_row  = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row = waddr[ADDR_W-1:TILE_ADDR_W];
      always_comb begin
        read_select = '0;
        write_select = '0;
        read_select[read_row] = 1'b1;
        write_select[write_row] = 1'b1;
      end
    end

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] macro_wdata;
        logic [TILE_WIDTH-1:0] macro_rdata;
        logic macro_re;
        logic macro_we;

        assign macro_re = re && read_select[row];
        assign macro_we = we && write_select[row];
        assign macro_wdata = tile_wdata[col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = macro_rdata;

        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(macro_re),
                .raddr_in(tile_raddr),
                .rdata_out(macro_rdata),
                .wclk(clk),
                .wen_in(macro_we),
                .waddr_in(tile_waddr),
                .wdata_in(macro_wdata),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(macro_re),
                .raddr_in(tile_raddr),
                .rdata_out(macro_rdata),
                .wclk(clk),
                .wen_in(macro_we),
                .waddr_in(tile_waddr),
                .wdata_in(macro_wdata),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(macro_re),
                .raddr_in(tile_raddr),
                .rdata_out(macro_rdata),
                .wclk(clk),
                .wen_in(macro_we),
                .waddr_in(tile_waddr),
                .wdata_in(macro_wdata),
                .wmask_in({TILE_WIDTH{1'b1}})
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
      logic [ROWS-1:0] read_select_q;

      always_ff @(posedge clk) begin
        if (re) begin
          read_select_q <= read_select;
        end
      end

      always_comb begin
        rdata = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (read_select_q[row]) begin
            rdata = tile_rdata[row][WIDTH-1:0];
          end
        end
      end
    end

  end
`endif

endmodule
