// Assertions and cover points for kt_bp_sched, attached by bind.
module kt_bp_sched_chk
  import kt_pkg::*;
#(
    parameter  int Slots       = 64,
    parameter  int WindowWords = 1856,
    parameter  int Entries     = 32,  // store entries of eight rows
    localparam int SlotW       = $clog2(Slots),
    localparam int EntryW      = $clog2(Entries),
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
    input logic               step_req_valid,
    input logic               step_req_ready,
    input logic [        5:0] step_req_slot,
    input logic               step_rsp_valid,
    input logic               step_rsp_ready,
    input logic [        5:0] step_rsp_slot,
    input logic               step_rsp_is_mf,
    input logic               step_overrun,
    input logic               sme_valid,
    input logic               sme_ready,
    input logic [  Slots-1:0] slot_valid,
    input logic [  Slots-1:0] slot_decided,
    input logic [  Slots-1:0] slot_stepped,
    input logic [  Slots-1:0] slot_owed,
    input logic [  Slots-1:0] slot_x_ready,
    input logic [  Slots-1:0] slot_has_entry,
    input logic [  Slots-1:0] slot_promoted,
    input logic [ CountW-1:0] slot_count,
    input logic [  UsedW-1:0] used_words,
    input logic [  SlotW-1:0] feed_slot,
    input logic [  SlotW-1:0] free_slot,
    input logic [Entries-1:0] entry_used,
    input logic               entry_free,
    input logic               entries_ok,
    input logic               needs_reader,
    input logic               issue_candidate,
    input logic               decide_event,
    input logic               reader_busy,
    input logic               promo_valid,
    input logic               promo_pop,
    input logic               promo_push,
    input logic               promo_ready,
    input logic               step_needed,
    input logic               step_skip,
    input logic               step_start,
    input logic               step_busy,
    input logic               step_base_ready,
    input logic               step_credit_ok,
    input logic               step_is_member,
    input logic               step_at_feed,
    input logic [ EntryW-1:0] step_group_entry,
    input logic               step_fail,
    input logic [Entries-1:0] abort_release,
    input logic               feed_busy,
    input logic               feed_candidate,
    input logic               feed_drop,
    input logic               feed_idle_out,
    input logic               free_event,
    input logic               req_fifo_push,
    input logic               req_fifo_ready,
    input logic               step_fifo_push,
    input logic               step_fifo_ready,
    input logic               sme_fifo_push,
    input logic               sme_fifo_ready,
    input logic               pass_wait,
    input logic [ KtTagW-1:0] pass_wait_tag,
    input logic               pass_block,
    input logic               feed_start,
    input logic [ KtTagW-1:0] feed_tag,
    input logic [ KtTags-1:0] busy_tag
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_control_known :
  assert property (!$isunknown(
      {gram_ready, chol_req_valid, step_req_valid, sme_valid, busy_tag}
  ));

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
  assert property ((req_fifo_push |-> req_fifo_ready) and (step_fifo_push |-> step_fifo_ready) and
                   (sme_fifo_push |-> sme_fifo_ready) and (promo_push |-> promo_ready));

  // NO CYCLE OF WAITS
  // The Gram side waits only for window space or for the beats of the row it gave.
  a_gram_waits_on_space :
  assert property (gram_valid && !gram_ready |-> hold_valid && (!hold_stall || !can_alloc));

  // Both engines find their result space reserved, so neither ever waits on the scheduler.
  a_rsp_ready_high :
  assert property (chol_rsp_ready && step_rsp_ready && !step_overrun);

  a_rsp_space_reserved :
  assert property (chol_rsp_valid |-> slot_valid[chol_rsp_slot] && slot_owed[chol_rsp_slot] &&
                   !slot_x_ready[chol_rsp_slot]);

  a_step_rsp_space_reserved :
  assert property (step_rsp_valid |-> slot_valid[step_rsp_slot] && slot_owed[step_rsp_slot] &&
                   slot_has_entry[step_rsp_slot] && !slot_x_ready[step_rsp_slot]);

  a_req_space_reserved :
  assert property (chol_req_valid |-> slot_valid[chol_req_slot] && slot_owed[chol_req_slot]);

  a_step_req_space_reserved :
  assert property (step_req_valid |-> slot_valid[step_req_slot] && slot_owed[step_req_slot] &&
                   slot_has_entry[step_req_slot]);

  // Dispatch waits only for entries or, for a base, the request reader, never for the feed.
  a_dispatch_waits_on_entry :
  assert property (issue_candidate && !decide_event |->
                   !entries_ok || (needs_reader && (reader_busy || promo_valid)));

  // A promotion waits only for the request reader.
  a_promotion_served :
  assert property (promo_valid && !reader_busy |-> promo_pop);

  // A step waits only for its base inverse, the step reader, result space or an entry. The base's
  // entry stays held while a member of its group still has to step.
  a_step_waits :
  assert property (step_needed && !step_skip && !step_start |->
                   step_busy || !step_base_ready || !step_credit_ok || !entry_free);

  a_step_base_held :
  assert property (step_needed && step_is_member |-> entry_used[step_group_entry]);

  // Group entries leave room for the steps, so the step of the oldest subcarrier always finds an
  // entry and the feed never waits on an entry held behind it.
  a_oldest_step_finds_entry :
  assert property (step_needed && !step_skip && step_at_feed && step_base_ready |-> entry_free);

  // The feed waits only for the inverse of its own subcarrier, or behind a transform pass.
  a_feed_starts :
  assert property (feed_candidate && !feed_busy && !feed_drop |=> feed_busy);

  a_feed_waits_on_inverse :
  assert property (!feed_busy && slot_valid[feed_slot] && slot_decided[feed_slot] &&
                   !feed_candidate |-> !slot_stepped[feed_slot] || slot_owed[feed_slot] ||
                   pass_block);

  a_drop_released :
  assert property (feed_candidate && !feed_busy && feed_drop && feed_idle_out |-> free_event);

  a_step_rsp_rows :
  assert property (step_rsp_valid |-> !step_rsp_is_mf);

  a_step_handshake_stable :
  assert property (step_req_valid && !step_req_ready |=> step_req_valid && $stable(step_req_slot));

  // COVERAGE
  c_window_full :
  cover property (slot_count == CountW'(Slots));

  c_words_full :
  cover property (gram_valid && !gram_ready && !can_alloc && slot_count != CountW'(Slots));

  c_entries_full :
  cover property (entry_used == '1);

  c_drop_with_inverse :
  cover property (free_event && feed_drop && slot_has_entry[feed_slot]);

  c_sme_stalled :
  cover property (sme_valid && !sme_ready);

  // TRANSFORM PASS HOLD
  a_hold_keeps_job :
  assert property (feed_start && pass_wait |-> feed_tag == pass_wait_tag);

  a_hold_blocks_only_others :
  assert property (pass_block |-> pass_wait && feed_tag != pass_wait_tag);

  c_hold_blocks :
  cover property (pass_block);

  c_promotion :
  cover property (step_fail);

  // every entry held by a promoted subcarrier that waits for its Cholesky inverse
  c_store_full_promoted :
  cover property (entry_used == '1 && (slot_valid & slot_has_entry & ~slot_promoted) == '0);

  c_step_waits_on_base :
  cover property (step_needed && !step_skip && step_is_member && !step_base_ready);

  c_step_waits_on_space :
  cover property (step_needed && !step_skip && !step_busy && !step_credit_ok);

  c_promotion_waits :
  cover property (promo_valid && reader_busy);

  c_aborted_group_released :
  cover property (abort_release != '0);

endmodule
