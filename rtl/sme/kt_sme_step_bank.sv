// Matrix rows in eight RAM banks of half rows, read four or eight rows at a time.
module kt_sme_step_bank
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    parameter int SETS = 1,  // matrices held, selected by set
    parameter int WRITES = 1,  // rows written per cycle
    parameter bit BYPASS = 1'b0,  // a read returns the row written in the same cycle
    parameter int FLOP_MAX_BITS = 4096,
    localparam int SetW = (SETS > 1) ? $clog2(SETS) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,

    // rows, consecutive when more than one is written
    input  logic    [    WRITES-1:0]                 write,
    input  logic    [      SetW-1:0]                 write_set,
    input  logic    [    WRITES-1:0][KtLayerW-1:0]   write_row,
    input  kt_row_t                                  write_data [WRITES],

    // one row per lane, the data a cycle later
    input  logic                                     read,
    input  logic    [      SetW-1:0]                 read_set,
    input  logic                                     read_split,  // only entries 7:0
    input  logic    [ StepLanes-1:0]                 read_ok,
    input  logic    [ StepLanes-1:0][KtLayerW-1:0]   read_row,
    output kt_row_t                                  read_data  [StepLanes]
);

  localparam int Banks = 8;
  localparam int Half = KtMaxLayers / 2;
  localparam int HalfW = Half * $bits(kt_cm18_t);
  localparam int Depth = 4 * SETS;
  localparam int AddrW = $clog2(Depth);

  typedef logic [HalfW-1:0] half_t;

  // BANK LAYOUT
  // Half h of row i sits in bank (i + 4h) mod 8 at {set, h, i[3]}. Four
  // consecutive rows, or any rows below 8 with their low halves, fall
  // into distinct banks, and the sequencer keeps the rows of a group
  // within such a window.
  function automatic logic [2:0] bank_of(logic [2:0] row_low, logic half);
    return {row_low[2] ^ half, row_low[1:0]};
  endfunction

  // The set sits above {h, i[3]} only when there is more than one.
  function automatic logic [AddrW-1:0] address_of(logic [SetW-1:0] set, logic row_high, logic half);
    logic [AddrW-1:0] address;
    address = AddrW'({half, row_high});
    if (SETS > 1) begin
      address = address | (AddrW'(set) << 2);
    end
    return address;
  endfunction

  logic [Banks-1:0] bank_write;
  logic [AddrW-1:0] bank_write_address[Banks];
  half_t bank_write_data[Banks];
  logic [Banks-1:0] bank_read;
  logic [AddrW-1:0] bank_read_address[Banks];
  half_t bank_read_data[Banks];

  // WRITE ROUTING
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_write[b] = 1'b0;
      bank_write_address[b] = '0;
      bank_write_data[b] = '0;
      for (int w = 0; w < WRITES; w++) begin
        for (int h = 0; h < 2; h++) begin
          if (write[w] && bank_of(write_row[w][2:0], 1'(h)) == 3'(b)) begin
            bank_write[b] = 1'b1;
            bank_write_address[b] = address_of(write_set, write_row[w][3], 1'(h));
            bank_write_data[b] = write_data[w][h*Half+:Half];
          end
        end
      end
    end
  end

  // READ ROUTING
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_read[b] = 1'b0;
      bank_read_address[b] = '0;
      for (int l = 0; l < StepLanes; l++) begin
        for (int h = 0; h < 2; h++) begin
          if (read && read_ok[l] && (h == 0 || !read_split)
              && bank_of(read_row[l][2:0], 1'(h)) == 3'(b)) begin
            bank_read[b] = 1'b1;
            bank_read_address[b] = address_of(read_set, read_row[l][3], 1'(h));
          end
        end
      end
    end
  end

  // BANKS
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    half_t ram_data;

    kt_ram_1r1w #(
        .WIDTH        (HalfW),
        .DEPTH        (Depth),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_read[b]),
        .rd_addr(bank_read_address[b]),
        .rd_data(ram_data),
        .wr_en  (bank_write[b]),
        .wr_addr(bank_write_address[b]),
        .wr_data(bank_write_data[b])
    );

    if (BYPASS) begin : g_bypass
      logic hit;
      half_t hit_data;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          hit <= 1'b0;
        end else if (bank_read[b]) begin
          hit <= bank_write[b] && bank_write_address[b] == bank_read_address[b];
        end
      end

      always_ff @(posedge clk) begin
        if (bank_read[b]) begin
          hit_data <= bank_write_data[b];
        end
      end

      assign bank_read_data[b] = hit ? hit_data : ram_data;
    end else begin : g_direct
      assign bank_read_data[b] = ram_data;
    end
  end

  // LANE ROUTING
  // The rows of the read are kept until the next read, as the banks keep
  // their data.
  logic [StepLanes-1:0][2:0] lane_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_row <= '0;
    end else if (read) begin
      for (int l = 0; l < StepLanes; l++) begin
        lane_row[l] <= read_row[l][2:0];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < StepLanes; l++) begin
      read_data[l] = {bank_read_data[bank_of(lane_row[l], 1'b1)],
                      bank_read_data[bank_of(lane_row[l], 1'b0)]};
    end
  end

endmodule
