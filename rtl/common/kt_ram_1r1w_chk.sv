// Assertions and cover points for kt_ram_1r1w, attached by bind.
module kt_ram_1r1w_chk #(
    parameter int DEPTH = 128,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr
);

  // The wrapper has no reset, so checking starts two edges into simulation.
  // Enables are random before the first reset edge of the units that drive
  // them, and a request then is not an error.
  logic [1:0] armed;

  initial armed = '0;

  always @(posedge clk) begin
    armed <= {armed[0], 1'b1};
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed[1]); a_read_address_range :
  assert property (rd_en |-> 32'(rd_addr) < DEPTH);

  a_write_address_range :
  assert property (wr_en |-> 32'(wr_addr) < DEPTH);

  a_read_known :
  assert property (rd_en |-> !$isunknown(rd_addr));

  a_write_known :
  assert property (wr_en |-> !$isunknown(wr_addr));

  c_read_during_write :
  cover property (rd_en && wr_en && rd_addr == wr_addr);

endmodule
