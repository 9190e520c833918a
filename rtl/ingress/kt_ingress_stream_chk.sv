// Assertions for kt_ingress_stream, attached by bind.
module kt_ingress_stream_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       chan_read,    // a channel read is issued next cycle
    input logic [2:0] layer_pair,
    input logic [3:0] half_layers   // of the tile being streamed
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CHANNEL READS
  // A read past the last layer pair of the tile fills layers that the output sets to zero, so
  // only this check sees it.
  a_chan_read_in_tile :
  assert property (chan_read |-> {1'b0, layer_pair} < half_layers);

endmodule
