// Behavioral model of a 1R1W fakeregfile macro with bit write mask.
module kt_fakeregfile_model #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 128,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // READ PORT
  // A read of the address written on the same edge returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule
