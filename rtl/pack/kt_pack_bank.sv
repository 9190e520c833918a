// Lane bank of the gather on two RAMs of 2,048 and 256 words.
module kt_pack_bank
  import kt_pack_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [PackBankAddrW-1:0] addr,
    input  logic [    PackWordW-1:0] wdata,
    output logic [    PackWordW-1:0] rdata
);

  // Words 2,048 and up sit in the upper RAM. Its address drops bits 10:8, so
  // an address of 2,304 or more would alias, and the checker asserts that none
  // is used.
  logic                 upper;
  logic                 upper_read_q;
  logic [PackWordW-1:0] lower_rdata;
  logic [PackWordW-1:0] upper_rdata;

  assign upper = addr[PackLowAddrW];

  kt_ram_sp #(
      .WIDTH(PackWordW),
      .DEPTH(PackLowWords)
  ) u_lower (
      .clk  (clk),
      .en   (en && !upper),
      .we   (we),
      .addr (addr[PackLowAddrW-1:0]),
      .wdata(wdata),
      .rdata(lower_rdata)
  );

  kt_ram_sp #(
      .WIDTH(PackWordW),
      .DEPTH(PackHighWords)
  ) u_upper (
      .clk  (clk),
      .en   (en && upper),
      .we   (we),
      .addr (addr[PackHighAddrW-1:0]),
      .wdata(wdata),
      .rdata(upper_rdata)
  );

  // READ SELECT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_read_q <= 1'b0;
    end else if (en && !we) begin
      upper_read_q <= upper;
    end
  end

  assign rdata = upper_read_q ? upper_rdata : lower_rdata;

endmodule
