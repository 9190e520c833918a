// Single-port RAM wrapper with one cycle of read latency.
module kt_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // MACRO SELECTION
  typedef enum int {
    FAKERAM7_64X21,
    FAKERAM7_128X64,
    FAKERAM7_256X32,
    FAKERAM7_256X256,
    FAKERAM7_2048X39
  } macro_e;

  localparam int MACRO_COUNT = 5;
  localparam longint HALO_NM = 4000;  // 2 um placement halo on each side

  function automatic int macro_depth(macro_e macro);
    case (macro)
      FAKERAM7_64X21: return 64;
      FAKERAM7_128X64: return 128;
      FAKERAM7_256X32: return 256;
      FAKERAM7_256X256: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_width(macro_e macro);
    case (macro)
      FAKERAM7_64X21: return 21;
      FAKERAM7_128X64: return 64;
      FAKERAM7_256X32: return 32;
      FAKERAM7_256X256: return 256;
      default: return 39;
    endcase
  endfunction

  // Footprint in square nanometres, halo included, from the platform LEF.
  function automatic longint macro_area(macro_e macro);
    case (macro)
      FAKERAM7_64X21: return (5510 + HALO_NM) * (11200 + HALO_NM);
      FAKERAM7_128X64: return (16720 + HALO_NM) * (21600 + HALO_NM);
      FAKERAM7_256X32: return (8360 + HALO_NM) * (42000 + HALO_NM);
      FAKERAM7_256X256: return (33250 + HALO_NM) * (84000 + HALO_NM);
      default: return (20330 + HALO_NM) * (166600 + HALO_NM);
    endcase
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic macro_e best_macro();
    macro_e best = FAKERAM7_64X21;
    longint best_area = -1;
    for (int index = 0; index < MACRO_COUNT; index++) begin
      macro_e candidate = macro_e'(index);
      int tiles = ceil_div(WIDTH, macro_width(candidate)) * ceil_div(DEPTH, macro_depth(candidate));
      longint area = longint'(tiles) * macro_area(candidate);
      if (best_area < 0 || area < best_area) begin
        best = candidate;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef KT_RAM_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && (WIDTH * DEPTH > FLOP_MAX_BITS);

  if (!USE_MACROS) begin : g_array

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    // TILING
    localparam macro_e MACRO = best_macro();
    localparam int MACRO_DEPTH = macro_depth(MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int WIDE_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

    logic [WIDE_ADDR_WIDTH-1:0] wide_addr;
    logic [MACRO_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata[ROWS];

    assign wide_addr = WIDE_ADDR_WIDTH'(addr);
    assign tile_addr = wide_addr[MACRO_ADDR_WIDTH-1:0];
    assign row = wide_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wide_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = en && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wd;
        logic [MACRO_WIDTH-1:0] tile_rd;

        assign tile_wd = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

        case (MACRO)
          FAKERAM7_64X21: begin : g_tile
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          FAKERAM7_128X64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          FAKERAM7_256X32: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          FAKERAM7_256X256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          default:
          begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
        endcase
      end
    end

    // READ ROW MUX
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = WIDTH'(row_rdata[read_row]);

  end

endmodule
