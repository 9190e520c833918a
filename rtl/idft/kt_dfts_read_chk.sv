// Assertions and cover points for kt_dfts_read, attached by bind.
module kt_dfts_read_chk
  import kt_pkg::*;
#(
    parameter  int Slots = 32,
    localparam int SlotW = $clog2(Slots),
    localparam int FreeW = $clog2(Slots + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             abort,
    input logic             rsp_write,
    input logic [      5:0] rsp_beat,
    input logic [Slots-1:0] filled,
    input logic [SlotW-1:0] rd_slot,
    input logic             slot_ready,
    input logic [FreeW-1:0] free_slots,
    input logic             load,
    input logic [      7:0] chunk,
    input logic [SlotW-1:0] wr_slot,
    input logic             feed_push,
    input logic             feed_push_ready,
    input logic             row_valid,
    input logic             row_ready,
    input logic             read_en,
    input logic             feed_valid,
    input logic             feed_ready,
    input logic             feed_last,
    input logic             idle
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge); a_response_in_buffer :
  assert property (rsp_write |-> rsp_beat < 6'(Slots) && !filled[rsp_beat[SlotW-1:0]]);

  a_slot_ready :
  assert property (slot_ready == filled[rd_slot]);

  a_free_bound :
  assert property (free_slots <= FreeW'(Slots));

  a_chunk_fits :
  assert property (load |-> chunk != '0 && FreeW'(chunk) <= free_slots &&
      9'(wr_slot) + 9'(chunk) <= 9'(Slots));

  a_feed_space :
  assert property (feed_push |-> feed_push_ready);

  a_feed_held :
  assert property (feed_valid && !feed_ready |=> feed_valid && $stable(feed_last));

  a_row_handshake :
  assert property (row_valid && !row_ready |=> row_valid || abort);

  c_buffer_full :
  cover property (free_slots == '0);

  c_read_waits :
  cover property (!read_en && !idle && !abort && filled == '0);

  c_abort_flush :
  cover property (abort && !idle);

endmodule
