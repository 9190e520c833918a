// Behavioral model of a single-port fakeram7 macro without write mask.
module kt_fakeram_model #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The output is made unknown on a write so that nothing above the macro
  // can rely on read data surviving a write cycle.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
