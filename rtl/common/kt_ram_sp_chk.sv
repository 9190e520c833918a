// Assertions and cover points for kt_ram_sp, attached by bind.
module kt_ram_sp_chk #(
    parameter int DEPTH = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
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

  default disable iff (!armed[1]); a_address_range :
  assert property (en |-> 32'(addr) < DEPTH);

  a_request_known :
  assert property (en |-> !$isunknown({we, addr}));

  c_read_after_write :
  cover property (en && we ##1 en && !we && $stable(addr));

endmodule
