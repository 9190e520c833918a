// Assertions and cover points for kt_bp_sched, attached by bind.
module kt_bp_sched_chk
  import kt_pkg::*;
#(
    parameter  int Slots       = 64,
    parameter  int WindowWords = 1856,
    parameter  int Entries     = 32,  // store entries of eight rows
    parameter  int RetireGapMax = 1024,  // cycles the scheduler alone may take per retirement
    localparam int SlotW       = $clog2(Slots),
    localparam int EntryW      = $clog2(Entries),
    localparam int CountW      = $clog2(Slots + 1),
    localparam int UsedW       = $clog2(WindowWords + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               gram_valid,
    input logic               gram_ready,
    input logic               gram_last,
    input logic [ KtTagW-1:0] gram_tag,
    input logic [  KtScW-1:0] gram_sc,
    input logic [ KtTags-1:0] abort,
    input logic               alloc_event,
    input logic [  SlotW-1:0] alloc_slot,
    input logic               hold_valid,
    input logic               hold_stall,
    input logic               can_alloc,
    input logic               chol_req_valid,
    input logic               chol_req_ready,
    input logic               chol_req_last,
    input logic [        5:0] chol_req_slot,
    input logic               chol_rsp_valid,
    input logic               chol_rsp_ready,
    input logic               chol_rsp_last,
    input logic [        5:0] chol_rsp_slot,
    input logic               step_req_valid,
    input logic               step_req_ready,
    input logic               step_req_last,
    input logic [        5:0] step_req_slot,
    input logic               step_rsp_valid,
    input logic               step_rsp_ready,
    input logic               step_rsp_last,
    input logic               step_rsp_pass,
    input logic [        5:0] step_rsp_slot,
    input logic               step_rsp_is_mf,
    input logic               step_overrun,
    input logic               sme_valid,
    input logic               sme_ready,
    input logic               sme_last,
    input logic [        5:0] sme_slot,
    input logic [ KtTagW-1:0] sme_tag,
    input logic [  KtScW-1:0] sme_sc,
    input logic               sme_promoted,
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

  // SUBCARRIER RECORDS
  // Subcarriers enter with their first Gram row and must leave the SME link in that order. Only
  // those of a job aborted since they entered may be passed over.
  typedef struct {
    logic [KtTagW-1:0] tag;
    logic [KtScW-1:0]  sc;
    bit                complete;  // every row taken
    bit                aborted;
  } entered_t;

  entered_t entered[$];
  logic gram_first;
  logic [Slots-1:0] slot_chol;  // Cholesky request sent since allocation
  logic [Slots-1:0] slot_step;  // step request sent
  logic [Slots-1:0] slot_fail;  // step failed
  int chol_owed;
  int step_owed;
  int retire_gap;
  logic sme_retire;
  logic retire_skipped;  // the last retirement passed over a live subcarrier
  logic chol_req_end;
  logic step_req_end;

  assign sme_retire = sme_valid && sme_ready && sme_last;
  assign chol_req_end = chol_req_valid && chol_req_ready && chol_req_last;
  assign step_req_end = step_req_valid && step_req_ready && step_req_last;

  function automatic bit retire_in_order(input logic [KtTagW-1:0] tag, input logic [KtScW-1:0] sc);
    foreach (entered[i]) begin
      if (entered[i].tag == tag && entered[i].sc == sc) return 1'b1;
      if (!entered[i].aborted && !abort[entered[i].tag]) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic bit live_waiting();
    foreach (entered[i]) begin
      if (entered[i].complete && !entered[i].aborted && !abort[entered[i].tag]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The records change on one edge in several places, which needs blocking writes.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      entered.delete();
      gram_first = 1'b1;
      slot_chol <= '0;
      slot_step <= '0;
      slot_fail <= '0;
      chol_owed <= 0;
      step_owed <= 0;
      retire_gap <= 0;
      retire_skipped <= 1'b0;
    end else begin
      retire_skipped <= sme_retire && !retire_in_order(sme_tag, sme_sc);
      foreach (entered[i]) begin
        if (abort[entered[i].tag]) entered[i].aborted = 1'b1;
      end
      // An aborted subcarrier is closed at once, as its remaining rows may never come.
      if (entered.size() != 0 && entered[$].aborted) gram_first = 1'b1;
      if (sme_retire) begin
        while (entered.size() != 0 &&
               !(entered[0].tag == sme_tag && entered[0].sc == sme_sc)) begin
          void'(entered.pop_front());
        end
        if (entered.size() != 0) void'(entered.pop_front());
      end
      if (gram_valid && gram_ready) begin
        if (gram_first) entered.push_back('{tag: gram_tag, sc: gram_sc, complete: 1'b0,
                                            aborted: abort[gram_tag]});
        if (gram_last && entered.size() != 0) entered[$].complete = 1'b1;
        gram_first = gram_last;
      end
      for (int s = 0; s < Slots; s++) begin
        if (alloc_event && alloc_slot == SlotW'(s)) begin
          slot_chol[s] <= 1'b0;
          slot_step[s] <= 1'b0;
          slot_fail[s] <= 1'b0;
        end else begin
          if (chol_req_end && chol_req_slot == 6'(s)) slot_chol[s] <= 1'b1;
          if (step_req_end && step_req_slot == 6'(s)) slot_step[s] <= 1'b1;
          if (step_rsp_valid && !step_rsp_pass && step_rsp_slot == 6'(s)) slot_fail[s] <= 1'b1;
        end
      end
      chol_owed <= chol_owed + int'(chol_req_end) - int'(chol_rsp_valid && chol_rsp_last);
      step_owed <= step_owed + int'(step_req_end) - int'(step_rsp_valid && step_rsp_last);
      // Only cycles in which neither engine, the SME nor the transform pass hold holds anything back count.
      if (sme_retire || free_event || !live_waiting()) begin
        retire_gap <= 0;
      end else if (!pass_block && chol_owed == 0 && step_owed == 0 && !(chol_req_valid && !chol_req_ready) &&
                   !(step_req_valid && !step_req_ready) && !(sme_valid && !sme_ready)) begin
        retire_gap <= retire_gap + 1;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge); a_control_known :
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

  // SUBCARRIER ORDER AND INVERSES
  a_retire_in_order :
  assert property (!retire_skipped);

  a_chol_once :
  assert property (chol_req_end |-> !slot_chol[SlotW'(chol_req_slot)]);

  a_step_once :
  assert property (step_req_end |-> !slot_step[SlotW'(step_req_slot)]);

  a_promoted_gets_chol :
  assert property (chol_req_end |-> !slot_step[SlotW'(chol_req_slot)] ||
                   slot_fail[SlotW'(chol_req_slot)]);

  a_sme_promoted :
  assert property (sme_valid |-> sme_promoted == slot_fail[SlotW'(sme_slot)]);

  a_retire_gap :
  assert property (retire_gap <= RetireGapMax);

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
