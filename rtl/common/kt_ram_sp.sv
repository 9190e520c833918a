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

  // depth, width and footprint in nm from the platform LEF
  function automatic kt_ram_pkg::kt_macro_table_t macro_table();
    macro_table = '0;
    macro_table[FAKERAM7_64X21] = kt_ram_pkg::macro(64, 21, 5510, 11200);
    macro_table[FAKERAM7_128X64] = kt_ram_pkg::macro(128, 64, 16720, 21600);
    macro_table[FAKERAM7_256X32] = kt_ram_pkg::macro(256, 32, 8360, 42000);
    macro_table[FAKERAM7_256X256] = kt_ram_pkg::macro(256, 256, 33250, 84000);
    macro_table[FAKERAM7_2048X39] = kt_ram_pkg::macro(2048, 39, 20330, 166600);
  endfunction

  localparam kt_ram_pkg::kt_macro_table_t MACROS = macro_table();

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

    // An address past a depth that is not a power of two reads zero, so that
    // simulation and every netlist agree there.
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= (32'(addr) < DEPTH) ? mem[addr] : '0;
      end
    end

  end else begin : g_macros

    // TILING
    localparam macro_e MACRO = macro_e'(kt_ram_pkg::best_macro(MACROS, MACRO_COUNT, WIDTH, DEPTH));
    localparam int MACRO_DEPTH = MACROS[MACRO].depth;
    localparam int MACRO_WIDTH = MACROS[MACRO].width;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = kt_ram_pkg::ceil_div(WIDTH, MACRO_WIDTH);
    localparam int ROWS = kt_ram_pkg::ceil_div(DEPTH, MACRO_DEPTH);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int ROW_SLOTS = 1 << ROW_WIDTH;
    localparam int WIDE_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

    logic [WIDE_ADDR_WIDTH-1:0] wide_addr;
    logic [MACRO_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata[ROW_SLOTS];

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
    // The row select is padded to a power of two with rows that read zero.
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = WIDTH'(row_rdata[read_row]);

  end

endmodule
