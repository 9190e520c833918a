// Assertions and cover points for kt_bp_sched, attached by bind.
module kt_bp_sched_chk
  import kt_pkg::*;
#(
    parameter  int Slots       = 64,
    parameter  int WindowWords = 1856,
    parameter  int Entries     = 16,
    localparam int SlotW       = $clog2(Slots),
    localparam int CountW      = $clog2(Slots + 1),
    localparam int UsedW       = $clog2(WindowWords + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               gram_valid,
    input logic               gram_ready,
    input logic               hold_valid,
    input logic               hold_stall,
    input logic               can_alloc,
    input logic               chol_req_valid,
    input logic [        5:0] chol_req_slot,
    input logic               chol_rsp_valid,
    input logic               chol_rsp_ready,
    input logic [        5:0] chol_rsp_slot,
    input logic               sme_valid,
    input logic               sme_ready,
    input logic [  Slots-1:0] slot_valid,
    input logic [  Slots-1:0] slot_decided,
    input logic [  Slots-1:0] slot_need_x,
    input logic [  Slots-1:0] slot_x_ready,
    input logic [ CountW-1:0] slot_count,
    input logic [  UsedW-1:0] used_words,
    input logic [  SlotW-1:0] feed_slot,
    input logic [  SlotW-1:0] free_slot,
    input logic [Entries-1:0] entry_used,
    input logic               entry_free,
    input logic               issue_candidate,
    input logic               decide_event,
    input logic               reader_busy,
    input logic               feed_busy,
    input logic               feed_candidate,
    input logic               feed_drop,
    input logic               feed_idle_out,
    input logic               free_event,
    input logic               req_fifo_push,
    input logic               req_fifo_ready,
    input logic               sme_fifo_push,
    input logic               sme_fifo_ready,
    input logic [ KtTags-1:0] busy_tag
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_control_known :
  assert property (!$isunknown({gram_ready, chol_req_valid, sme_valid, busy_tag}));

  // WINDOW ACCOUNTING
  a_slot_count :
  assert property (slot_count == CountW'($countones(slot_valid)));

  a_slot_count_range :
  assert property (slot_count <= CountW'(Slots) && used_words <= UsedW'(WindowWords));

  a_free_oldest :
  assert property (free_event |-> slot_valid[free_slot]);

  a_busy_with_slots :
  assert property (slot_count != '0 |-> busy_tag != '0);

  a_fifo_push_has_room :
  assert property ((req_fifo_push |-> req_fifo_ready) and(sme_fifo_push |-> sme_fifo_ready));

  // NO CYCLE OF WAITS
  // The Gram side waits only for window space or for the beats of the row it gave.
  a_gram_waits_on_space :
  assert property (gram_valid && !gram_ready |-> hold_valid && (!hold_stall || !can_alloc));

  // Every response has its inverse entry reserved, so the engine never waits on the scheduler.
  a_rsp_ready_high :
  assert property (chol_rsp_ready);

  a_rsp_space_reserved :
  assert property (chol_rsp_valid |-> slot_valid[chol_rsp_slot] && slot_need_x[chol_rsp_slot] &&
                   !slot_x_ready[chol_rsp_slot]);

  a_req_space_reserved :
  assert property (chol_req_valid |-> slot_valid[chol_req_slot] && slot_need_x[chol_req_slot]);

  // Dispatch waits only for a free entry or the request reader, never for the feed.
  a_dispatch_waits_on_entry :
  assert property (issue_candidate && !decide_event |-> reader_busy || !entry_free);

  // Entries are taken and returned in window order. When all are taken, the next subcarrier to
  // feed holds one or is feeding, so the feed never waits on an entry held behind it.
  a_entries_held_in_order :
  assert property (!entry_free && !feed_busy |-> slot_need_x[feed_slot] || feed_drop);

  // The feed waits only for the inverse of its own subcarrier.
  a_feed_starts :
  assert property (feed_candidate && !feed_busy && !feed_drop |=> feed_busy);

  a_feed_waits_on_inverse :
  assert property (!feed_busy && slot_valid[feed_slot] && slot_decided[feed_slot] &&
                   !feed_candidate |-> slot_need_x[feed_slot] && !slot_x_ready[feed_slot]);

  a_drop_released :
  assert property (feed_candidate && !feed_busy && feed_drop && feed_idle_out |-> free_event);

  // COVERAGE
  c_window_full :
  cover property (slot_count == CountW'(Slots));

  c_words_full :
  cover property (gram_valid && !gram_ready && !can_alloc && slot_count != CountW'(Slots));

  c_entries_full :
  cover property (entry_used == '1);

  c_drop_with_inverse :
  cover property (free_event && feed_drop && slot_need_x[feed_slot]);

  c_sme_stalled :
  cover property (sme_valid && !sme_ready);

endmodule
