// Two-port RAM wrapper with one read and one write port and one cycle of read latency.
module kt_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 128,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data
);

  // MACRO SELECTION
  // The 128 x 64 register file is left out. Its M4 power pins begin 24 nm from the
  // signal pins on its edge, so a wire that lands on a signal pin level with
  // a power pin breaks the 72 nm spacing of wide M4, and the router cannot
  // reach such pins.
  typedef enum int {
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64
  } macro_e;

  localparam int MACRO_COUNT = 2;

  // depth, width and footprint in nm from the platform LEF
  function automatic kt_ram_pkg::kt_macro_table_t macro_table();
    macro_table = '0;
    macro_table[FAKEREGFILE_32X46] = kt_ram_pkg::macro(32, 46, 6080, 16800);
    macro_table[FAKEREGFILE_64X64] = kt_ram_pkg::macro(64, 64, 8360, 28000);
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
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // A read of the address written in the same cycle returns the old word.
    // An address past a depth that is not a power of two reads zero, so that
    // simulation and every netlist agree there.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= (32'(rd_addr) < DEPTH) ? mem[rd_addr] : '0;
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

    logic [WIDE_ADDR_WIDTH-1:0] wide_rd_addr;
    logic [WIDE_ADDR_WIDTH-1:0] wide_wr_addr;
    logic [MACRO_ADDR_WIDTH-1:0] tile_rd_addr;
    logic [MACRO_ADDR_WIDTH-1:0] tile_wr_addr;
    logic [ROW_WIDTH-1:0] rd_row;
    logic [ROW_WIDTH-1:0] wr_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wr_data;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rd_data[ROW_SLOTS];

    assign wide_rd_addr = WIDE_ADDR_WIDTH'(rd_addr);
    assign wide_wr_addr = WIDE_ADDR_WIDTH'(wr_addr);
    assign tile_rd_addr = wide_rd_addr[MACRO_ADDR_WIDTH-1:0];
    assign tile_wr_addr = wide_wr_addr[MACRO_ADDR_WIDTH-1:0];
    assign rd_row = wide_rd_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wr_row = wide_wr_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wide_wr_data = (COLUMNS * MACRO_WIDTH)'(wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ren;
      logic tile_wen;

      assign tile_ren = rd_en && (rd_row == ROW_WIDTH'(r));
      assign tile_wen = wr_en && (wr_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wide_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          FAKEREGFILE_32X46: begin : g_tile
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(tile_ren),
                .raddr_in(tile_rd_addr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(tile_wen),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wdata),
                .wmask_in('1)
            );
          end
          default:
          begin : g_tile
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(tile_ren),
                .raddr_in(tile_rd_addr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(tile_wen),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wdata),
                .wmask_in('1)
            );
          end
        endcase
      end
    end

    // READ ROW MUX
    // The row select is padded to a power of two with rows that read zero.
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_empty_row
      assign row_rd_data[r] = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row <= rd_row;
      end
    end

    assign rd_data = WIDTH'(row_rd_data[read_row]);

  end

endmodule
