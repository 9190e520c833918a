// Upper triangle of a Hermitian matrix in sixteen skewed RAM banks, written by rows and read as full rows.
module kt_sme_step_herm
  import kt_pkg::*;
#(
    parameter int ENTRY_WIDTH = 36,
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic                                       clk,

    // entries j >= i of row i
    input  logic                                       write,
    input  logic [   KtLayerW-1:0]                     write_row,
    input  logic [KtMaxLayers-1:0][ENTRY_WIDTH-1:0]    write_data,

    // entry j of row r a cycle later, (r, j) at and above the diagonal and
    // (j, r) below it, which the reader conjugates
    input  logic                                       read,
    input  logic [   KtLayerW-1:0]                     read_row,
    output logic [KtMaxLayers-1:0][ENTRY_WIDTH-1:0]    read_data
);

  localparam int Banks = KtMaxLayers;

  // BANK LAYOUT
  // Entry (i, j) with i <= j sits in bank (i + j) mod 16 at address i, so
  // a row and the column that completes it each take every bank once.
  logic [Banks-1:0] bank_write;
  logic [KtLayerW-1:0] bank_write_address[Banks];
  logic [ENTRY_WIDTH-1:0] bank_write_data[Banks];
  logic [KtLayerW-1:0] bank_read_address[Banks];
  logic [ENTRY_WIDTH-1:0] bank_read_data[Banks];
  logic [KtLayerW-1:0] data_row;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [KtLayerW-1:0] write_col;
      logic [KtLayerW-1:0] read_col;
      write_col = KtLayerW'(b) - write_row;
      read_col = KtLayerW'(b) - read_row;
      bank_write[b] = write && write_col >= write_row;
      bank_write_address[b] = write_row;
      bank_write_data[b] = write_data[write_col];
      bank_read_address[b] = (read_col >= read_row) ? read_row : read_col;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    kt_ram_1r1w #(
        .WIDTH        (ENTRY_WIDTH),
        .DEPTH        (KtMaxLayers),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (read),
        .rd_addr(bank_read_address[b]),
        .rd_data(bank_read_data[b]),
        .wr_en  (bank_write[b]),
        .wr_addr(bank_write_address[b]),
        .wr_data(bank_write_data[b])
    );
  end

  // ROW ORDER
  always_ff @(posedge clk) begin
    if (read) begin
      data_row <= read_row;
    end
  end

  always_comb begin
    for (int j = 0; j < KtMaxLayers; j++) begin
      read_data[j] = bank_read_data[KtLayerW'(j) + data_row];
    end
  end

endmodule
