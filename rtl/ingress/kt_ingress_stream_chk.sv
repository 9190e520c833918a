// Assertions for kt_ingress_stream, attached by bind.
module kt_ingress_stream_chk
  import kt_ingress_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       chan_read,    // a channel read is issued next cycle
    input logic [2:0] layer_pair,
    input logic [3:0] half_layers,  // of the tile being streamed
    input logic       chan_land,    // read data of a bank lands this cycle
    input logic [1:0] chan_bank,
    input logic       smp_land,
    input logic [1:0] smp_bank
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // CHANNEL READS
  // A read past the last layer pair of the tile fills layers that the output sets to zero, so
  // only this check sees it.
  a_chan_read_in_tile :
  assert property (chan_read |-> {1'b0, layer_pair} < half_layers);

  // BANK SELECT
  // Data of a bank past the third reads zero.
  a_chan_bank_range :
  assert property (chan_land |-> chan_bank < 2'(IngBanks));

  a_smp_bank_range :
  assert property (smp_land |-> smp_bank < 2'(IngBanks));

endmodule
