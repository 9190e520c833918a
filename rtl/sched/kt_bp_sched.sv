// Subcarrier window with base-point, step and promotion dispatch and in-order feed of the SME.
module kt_bp_sched
  import kt_pkg::*;
  import kt_sched_pkg::*;
#(
    parameter int Slots       = 64,
    parameter int WindowWords = 1856,  // 64 slots of 8 layers or 32 of 16
    parameter int Entries     = 16,    // inverse store
    parameter int StepRows    = 32,    // step result buffer
    parameter bit HasIdft     = 1'b0,
    parameter int Symbols     = KtSymbols  // Y rows of a subcarrier
) (
    input  logic                       clk,
    input  logic                       rst_n,
           kt_ctx_if.user              ctx,
           kt_mat_if.dst               gram,
           kt_mat_if.src               chol_req,
           kt_mat_if.dst               chol_rsp,
           kt_step_if.src              step_req,
           kt_mat_if.dst               step_rsp,
           kt_mat_if.src               sme,
           kt_hold_if.sched            pass_hold,
    output logic          [KtTags-1:0] busy_tag
);

  localparam int InfoW = $bits(kt_gram_info_t);
  localparam int SlotW = $clog2(Slots);
  localparam int WordW = $clog2(WindowWords);
  localparam int Units = 2 * Entries;  // store entries of eight rows
  localparam int EntryW = $clog2(Units);
  localparam int StoreW = EntryW - 1 + KtLayerW;
  localparam int CountW = $clog2(Slots + 1);
  localparam int UsedW = $clog2(WindowWords + 1);
  localparam int SeqW = KtSchedSeqW;
  localparam int CreditW = $clog2(StepRows + 1);
  localparam logic [SeqW-1:0] YRows = SeqW'(Symbols);

  if (InfoW > KtSchedInfoWords * KtSchedHalfW) begin : g_info_check
    $error("kt_bp_sched: subcarrier info does not fit two window words");
  end

  // The feed can reach the oldest slot while that slot's last rows still wait in its 4-row FIFO, and
  // it would then send the freed slot's stale rows again. Enough rows in the other slots rule it out.
  if ((Slots - 1) * (1 + Symbols) < 4) begin : g_feed_check
    $error("kt_bp_sched: the other slots must hold at least the feed FIFO's four rows");
  end

  if (StepRows < KtMaxLayers) begin : g_step_rows_check
    $error("kt_bp_sched: the step result buffer must hold one full result");
  end

  // How a slot gets its inverse
  typedef enum logic [1:0] {
    KT_SLOT_BASE,  // own Cholesky inverse, also the base of its group
    KT_SLOT_STEP,  // step from the group's base inverse
    KT_SLOT_INIT   // step from the initializer
  } slot_kind_e;

  function automatic logic [WordW-1:0] ring_add(input logic [WordW-1:0] base,
                                                input logic [SeqW-1:0] offset);
    logic [WordW:0] sum;
    sum = (WordW + 1)'(base) + (WordW + 1)'(offset);
    if (sum >= (WordW + 1)'(WindowWords)) begin
      sum = sum - (WordW + 1)'(WindowWords);
    end
    return WordW'(sum);
  endfunction

  // SLOT TABLE
  logic       [  Slots-1:0] slot_valid;
  logic       [  Slots-1:0] slot_complete;  // every row written, or closed by an abort
  logic       [  Slots-1:0] slot_drop;
  logic       [  Slots-1:0] slot_decided;  // dispatch decision taken
  logic       [  Slots-1:0] slot_stepped;  // step sent or not needed
  logic       [  Slots-1:0] slot_owed;  // an engine owes a result, or a promotion waits
  logic       [  Slots-1:0] slot_x_ready;
  logic       [  Slots-1:0] slot_promoted;
  logic       [  Slots-1:0] slot_has_entry;
  logic       [  Slots-1:0] slot_in_group;  // shares a group entry
  logic       [  Slots-1:0] slot_group_start;
  logic       [  Slots-1:0] slot_group_last;
  slot_kind_e               slot_kind        [ Slots];
  logic       [ KtTagW-1:0] slot_tag         [ Slots];
  logic       [        4:0] slot_layers      [ Slots];
  logic       [  WordW-1:0] slot_base        [ Slots];
  logic       [ EntryW-1:0] slot_entry       [ Slots];
  logic       [ EntryW-1:0] slot_group_entry [ Slots];

  logic       [  SlotW-1:0] alloc_slot;  // next slot to allocate
  logic       [  SlotW-1:0] issue_slot;  // next slot to dispatch
  logic       [  SlotW-1:0] step_slot;  // next slot to step
  logic       [  SlotW-1:0] feed_slot;  // next slot to feed
  logic       [  SlotW-1:0] free_slot;  // oldest slot
  logic       [ CountW-1:0] slot_count;
  logic       [  UsedW-1:0] used_words;
  logic       [ CountW-1:0] tag_count        [KtTags];

  // INPUT
  logic                     alloc_event;
  logic                     close_event;
  logic                     close_drop;
  logic       [  SlotW-1:0] close_slot;
  logic                     hold_valid;
  logic                     hold_stall;
  logic                     can_alloc;
  logic       [ KtTagW-1:0] hold_tag;
  logic       [  KtScW-1:0] hold_sc;
  logic       [        4:0] hold_layers;
  logic       [  WordW-1:0] alloc_word;
  logic       [   SeqW-1:0] need_words;
  logic                     win_wr_en;
  logic       [  WordW-1:0] win_wr_addr;
  kt_sched_half_t           win_wr_data;

  kt_sched_input #(
      .Slots      (Slots),
      .WindowWords(WindowWords),
      .Symbols    (Symbols)
  ) u_input (
      .clk        (clk),
      .rst_n      (rst_n),
      .gram       (gram),
      .abort      (ctx.abort),
      .slot_full  (slot_count == CountW'(Slots)),
      .used_words (used_words),
      .alloc_slot (alloc_slot),
      .alloc_event(alloc_event),
      .alloc_word (alloc_word),
      .need_words (need_words),
      .hold_tag   (hold_tag),
      .hold_sc    (hold_sc),
      .hold_layers(hold_layers),
      .hold_valid (hold_valid),
      .hold_stall (hold_stall),
      .can_alloc  (can_alloc),
      .close_event(close_event),
      .close_drop (close_drop),
      .close_slot (close_slot),
      .win_wr_en  (win_wr_en),
      .win_wr_addr(win_wr_addr),
      .win_wr_data(win_wr_data)
  );

  // GROUP POSITION
  // Groups of S subcarriers start at subcarrier 0 of the job, and S divides 12, so a counter that
  // restarts at subcarrier 0 gives each subcarrier's offset without a divide.
  kt_mode_e   hold_mode;
  logic [3:0] hold_spacing;  // S, 1 outside adaptive mode
  logic [3:0] last_offset;
  logic [3:0] alloc_offset;
  slot_kind_e alloc_kind;

  assign hold_mode = ctx.ctx[hold_tag].mode;
  assign hold_spacing = (hold_mode == KT_MODE_ADAPTIVE) ? ctx.ctx[hold_tag].spacing : 4'd1;

  always_comb begin
    if (hold_sc == '0 || last_offset + 4'd1 >= hold_spacing) begin
      alloc_offset = '0;
    end else begin
      alloc_offset = last_offset + 4'd1;
    end
    if (hold_mode == KT_MODE_APPROX) begin
      alloc_kind = KT_SLOT_INIT;
    end else if (alloc_offset == hold_spacing >> 1) begin
      alloc_kind = KT_SLOT_BASE;
    end else begin
      alloc_kind = KT_SLOT_STEP;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_offset <= '0;
    end else if (alloc_event) begin
      last_offset <= alloc_offset;
    end
  end

  // WINDOW READ DATA
  kt_sched_half_t feed_window_data;
  kt_sched_half_t chol_window_data;
  kt_sched_half_t step_window_data;

  // DISPATCH
  // The one place that decides how a subcarrier gets its inverse. A group's entry is reserved here
  // when the group starts, so that the subcarriers ahead of the base know where to find it, and
  // the base is sent to the Cholesky engine at once. Stepped subcarriers reserve their own entry
  // when their step is sent. Dropped subcarriers get none.
  logic issue_candidate;
  logic issue_skip;
  slot_kind_e issue_kind;
  logic issue_group_start;
  logic need_group_entry;
  logic issue_steps;
  logic needs_reader;
  logic entries_ok;
  logic decide_event;
  logic [Units-1:0] entry_used;
  logic [Units-1:0] entry_ready;
  logic [Units-1:0] abort_release;
  logic entry_free;
  logic group_ok;
  logic caught_up;
  logic [EntryW-1:0] entry_low;
  logic [EntryW-1:0] new_group_entry;
  logic group_open;
  logic [EntryW-1:0] group_entry;
  logic reader_busy;
  logic promo_valid;
  logic promo_start;

  assign issue_candidate = slot_valid[issue_slot] && slot_complete[issue_slot] &&
      !slot_decided[issue_slot];
  assign issue_skip = slot_drop[issue_slot] || ctx.abort[slot_tag[issue_slot]];
  assign issue_kind = slot_kind[issue_slot];
  assign issue_group_start = slot_group_start[issue_slot];
  assign need_group_entry = !issue_skip && issue_group_start && issue_kind != KT_SLOT_INIT;
  assign issue_steps = !issue_skip && issue_kind != KT_SLOT_BASE;
  assign needs_reader = !issue_skip && issue_kind == KT_SLOT_BASE;

  assign entries_ok = !need_group_entry || group_ok;
  assign caught_up = step_slot == issue_slot;

  // A base waits for the request reader, and promotions go first because the feed waits on them.
  assign decide_event = issue_candidate && entries_ok &&
      (!needs_reader || (!reader_busy && !promo_valid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_slot <= '0;
      group_open <= 1'b0;
      group_entry <= '0;
    end else if (decide_event) begin
      issue_slot <= issue_slot + 1'b1;
      if (issue_group_start) begin
        group_open  <= need_group_entry;
        group_entry <= new_group_entry;
      end
    end
  end

  // CHOLESKY REQUESTS
  logic reader_start;
  logic [SlotW-1:0] reader_slot;
  logic [SlotW-1:0] promo_slot;
  logic reader_want;
  logic reader_grant;
  logic [WordW-1:0] reader_base;
  logic [SeqW-1:0] reader_word;
  logic req_fifo_push;
  logic req_fifo_ready;

  assign reader_start = (decide_event && needs_reader) || promo_start;
  assign reader_slot = promo_start ? promo_slot : issue_slot;

  kt_sched_chol_reader #(
      .Slots      (Slots),
      .WindowWords(WindowWords)
  ) u_chol_reader (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (reader_start),
      .start_slot  (reader_slot),
      .start_base  (slot_base[reader_slot]),
      .start_layers(slot_layers[reader_slot]),
      .busy        (reader_busy),
      .want        (reader_want),
      .grant       (reader_grant),
      .read_base   (reader_base),
      .read_word   (reader_word),
      .win_rd_data (chol_window_data),
      .chol_req    (chol_req),
      .fifo_push   (req_fifo_push),
      .fifo_ready  (req_fifo_ready)
  );

  // PROMOTIONS
  // Every slot is queued at most once, so the queue never fills. A promotion of an aborted job
  // leaves without a request.
  localparam int PromoCountW = $clog2(Slots + 1);

  logic promo_push;
  logic promo_pop;
  logic promo_skip;
  logic promo_ready;
  logic [SlotW-1:0] result_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PromoCountW-1:0] promo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign promo_skip = ctx.abort[slot_tag[promo_slot]];
  assign promo_start = promo_valid && !promo_skip && !reader_busy;
  assign promo_pop = promo_valid && (promo_skip || !reader_busy);

  kt_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_promotions (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (promo_push),
      .in_ready (promo_ready),
      .in_data  (result_slot),
      .out_valid(promo_valid),
      .out_ready(promo_pop),
      .out_data (promo_slot),
      .count    (promo_count)
  );

  // STEP REQUESTS
  // Steps go in window order. A step waits for its base inverse and for space for its result.
  logic step_candidate;
  logic step_needed;
  logic step_skip;
  logic step_base_ready;
  logic step_start;
  logic step_advance;
  logic step_busy;
  logic [CreditW-1:0] step_credits;
  logic step_credit_ok;
  logic step_want_window;
  logic step_window_grant;
  logic [WordW-1:0] step_read_base;
  logic [SeqW-1:0] step_read_word;
  logic step_want_store;
  logic step_store_grant;
  logic [StoreW-1:0] step_store_addr;
  logic step_fifo_push;
  logic step_fifo_ready;
  logic [EntryW-1:0] step_group_entry;
  kt_sched_row_t store_rd_data;

  logic signed [KtShiftW-1:0] entry_exp[Units];
  logic [Units-1:0] entry_loaded;
  logic [Units-1:0] entry_failed;
  logic [KtStepErrW-1:0] entry_step_err[Units];
  logic [KtMaxLayers-1:0][KtLayerExpW-1:0] entry_layer_exp[Units];
  logic [KtBfpExpW-1:0] entry_exp_h[Units];

  assign step_candidate = slot_valid[step_slot] && slot_decided[step_slot];
  assign step_needed = step_candidate && !slot_stepped[step_slot];
  assign step_skip = ctx.abort[slot_tag[step_slot]];
  assign step_group_entry = slot_group_entry[step_slot];
  assign step_base_ready = slot_kind[step_slot] == KT_SLOT_INIT || entry_ready[step_group_entry];
  assign step_credit_ok = step_credits >= CreditW'(slot_layers[step_slot]);
  assign step_start = step_needed && !step_skip && !step_busy && step_base_ready && step_credit_ok &&
      entry_free;
  assign step_advance = step_candidate && (slot_stepped[step_slot] || step_skip || step_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_slot <= '0;
    end else if (step_advance) begin
      step_slot <= step_slot + 1'b1;
    end
  end

  kt_sched_step_reader #(
      .Slots      (Slots),
      .WindowWords(WindowWords),
      .Entries    (Units)
  ) u_step_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (step_start),
      .start_slot    (step_slot),
      .start_base    (slot_base[step_slot]),
      .start_layers  (slot_layers[step_slot]),
      .start_approx  (slot_kind[step_slot] == KT_SLOT_INIT),
      .start_terms   ((slot_kind[step_slot] == KT_SLOT_INIT) ?
                      ctx.ctx[slot_tag[step_slot]].neumann_terms : KtTermsW'(1)),
      .start_entry   (step_group_entry),
      .base_exp      (entry_exp[step_group_entry]),
      .base_loaded   (entry_loaded[step_group_entry]),
      .base_failed   (entry_failed[step_group_entry]),
      .base_layer_exp(entry_layer_exp[step_group_entry]),
      .base_exp_h    (entry_exp_h[step_group_entry]),
      .busy          (step_busy),
      .want_window   (step_want_window),
      .window_grant  (step_window_grant),
      .read_base     (step_read_base),
      .read_word     (step_read_word),
      .win_rd_data   (step_window_data),
      .want_store    (step_want_store),
      .store_grant   (step_store_grant),
      .store_addr    (step_store_addr),
      .store_rd_data (store_rd_data),
      .step_req      (step_req),
      .fifo_push     (step_fifo_push),
      .fifo_ready    (step_fifo_ready)
  );

  // RESULTS
  logic [SlotW-1:0] chol_slot;
  logic chol_done;
  logic step_pass;
  logic step_fail;
  logic step_row_taken;
  logic step_overrun;
  logic store_rd_en;
  logic [StoreW-1:0] store_rd_addr;

  kt_sched_store #(
      .Slots   (Slots),
      .Entries (Units),
      .StepRows(StepRows)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .chol_rsp       (chol_rsp),
      .step_rsp       (step_rsp),
      .chol_slot      (chol_slot),
      .chol_entry     (slot_entry[chol_slot]),
      .chol_done      (chol_done),
      .step_slot      (result_slot),
      .step_entry     (slot_entry[result_slot]),
      .step_pass      (step_pass),
      .step_fail      (step_fail),
      .step_row_taken (step_row_taken),
      .step_overrun   (step_overrun),
      .rd_en          (store_rd_en),
      .rd_addr        (store_rd_addr),
      .rd_data        (store_rd_data),
      .entry_exp      (entry_exp),
      .entry_loaded   (entry_loaded),
      .entry_failed   (entry_failed),
      .entry_step_err (entry_step_err),
      .entry_layer_exp(entry_layer_exp),
      .entry_exp_h    (entry_exp_h)
  );

  assign promo_push = step_fail;

  // Space for a step's result is taken at the request and returned as its rows are written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_credits <= CreditW'(StepRows);
    end else begin
      step_credits <= step_credits - (step_start ? CreditW'(slot_layers[step_slot]) : '0) +
          (step_fail ? CreditW'(slot_layers[result_slot]) : CreditW'(step_row_taken));
    end
  end

  // SME FEED
  logic feed_busy;
  logic feed_candidate;
  logic feed_drop;
  logic feed_drop_free;
  logic feed_idle_out;
  logic feed_sent_last;
  logic feed_want_window;
  logic feed_grant;
  logic [WordW-1:0] feed_base;
  logic [SeqW-1:0] feed_offset;
  logic feed_want_store;
  logic feed_store_grant;
  logic [StoreW-1:0] feed_store_addr;
  logic feed_x_done;
  logic [SlotW-1:0] feed_x_slot;
  logic sme_fifo_push;
  logic sme_fifo_ready;

  // TRANSFORM PASS HOLD
  // Once a job with DFT-s-OFDM layers has started into the SME, no subcarrier of
  // another job follows until its transform pass is done or the job is aborted.
  // Slots of the job itself stay free to go, and so do dropped slots.
  logic pass_wait;
  logic [KtTagW-1:0] pass_wait_tag;
  logic pass_block;
  logic feed_start;
  logic feed_dfts;

  function automatic logic has_dfts(logic [KtMaxLayers-1:0] dfts, logic [4:0] layers);
    return (dfts & ~({KtMaxLayers{1'b1}} << layers)) != '0;
  endfunction

  assign pass_block = HasIdft && pass_wait && slot_tag[feed_slot] != pass_wait_tag && !feed_drop;
  assign feed_start = !feed_busy && feed_candidate && !feed_drop;
  assign feed_dfts = HasIdft &&
      has_dfts(ctx.ctx[slot_tag[feed_slot]].dfts, ctx.ctx[slot_tag[feed_slot]].layers);

  // pass_wait is written under one enable from a two-way select, which leaves no unknown
  // default in the netlist's reference.
  logic pass_enter;
  logic pass_leave;

  assign pass_enter = feed_start && (!pass_wait || slot_tag[feed_slot] != pass_wait_tag);
  assign pass_leave = pass_wait && ((pass_hold.done_valid && pass_hold.done_tag == pass_wait_tag) ||
                                    ctx.abort[pass_wait_tag]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_wait <= 1'b0;
      pass_wait_tag <= '0;
    end else begin
      if (pass_enter || pass_leave) begin
        pass_wait <= pass_enter && feed_dfts;
      end
      if (pass_enter) begin
        pass_wait_tag <= slot_tag[feed_slot];
      end
    end
  end

  assign feed_candidate = slot_valid[feed_slot] && slot_complete[feed_slot] &&
      slot_decided[feed_slot] && slot_stepped[feed_slot] && !slot_owed[feed_slot] &&
      (slot_x_ready[feed_slot] || feed_drop) && !pass_block;
  assign feed_drop = slot_drop[feed_slot] || ctx.abort[slot_tag[feed_slot]];

  kt_sched_feed #(
      .Slots      (Slots),
      .WindowWords(WindowWords),
      .Entries    (Units),
      .Symbols    (Symbols)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .candidate     (feed_candidate),
      .drop          (feed_drop),
      .free_slot     (free_slot),
      .slot_base     (slot_base[feed_slot]),
      .slot_layers   (slot_layers[feed_slot]),
      .slot_entry    (slot_entry[feed_slot]),
      .entry_exp     (entry_exp[slot_entry[feed_slot]]),
      .entry_loaded  (entry_loaded[slot_entry[feed_slot]]),
      .entry_failed  (entry_failed[slot_entry[feed_slot]]),
      .entry_step_err(entry_step_err[slot_entry[feed_slot]]),
      .slot_promoted (slot_promoted[feed_slot]),
      .feed_slot     (feed_slot),
      .busy          (feed_busy),
      .drop_free     (feed_drop_free),
      .idle_out      (feed_idle_out),
      .sent_last     (feed_sent_last),
      .want_window   (feed_want_window),
      .grant         (feed_grant),
      .read_base     (feed_base),
      .read_offset   (feed_offset),
      .win_rd_data   (feed_window_data),
      .x_rd_en       (feed_want_store),
      .x_grant       (feed_store_grant),
      .x_rd_addr     (feed_store_addr),
      .x_rd_data     (store_rd_data),
      .x_done        (feed_x_done),
      .x_slot        (feed_x_slot),
      .sme           (sme),
      .fifo_push     (sme_fifo_push),
      .fifo_ready    (sme_fifo_ready)
  );

  // ENTRIES
  // A stepped subcarrier frees its own entry once its X rows are read, and the group entry goes
  // with the group's last subcarrier.
  logic release_slot_valid;
  logic [SlotW-1:0] release_slot;
  logic [KtTags-1:0] tag_empty;

  assign release_slot_valid = feed_x_done || feed_drop_free;
  assign release_slot = feed_drop_free ? feed_slot : feed_x_slot;

  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      tag_empty[t] = tag_count[t] == '0;
    end
  end

  kt_sched_entries #(
      .Entries(Units)
  ) u_entries (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_own     (step_start),
      .own_wide     (kt_sched_wide(slot_layers[step_slot])),
      .take_group   (decide_event && need_group_entry),
      .group_wide   (kt_sched_wide(slot_layers[issue_slot])),
      .take_tag     (slot_tag[issue_slot]),
      .own_ok       (entry_free),
      .caught_up    (caught_up),
      .group_ok     (group_ok),
      .own_pick     (entry_low),
      .group_pick   (new_group_entry),
      .own_release  (release_slot_valid && slot_has_entry[release_slot] &&
                     slot_kind[release_slot] != KT_SLOT_BASE),
      .own_entry    (slot_entry[release_slot]),
      .group_release(release_slot_valid && slot_in_group[release_slot] &&
                     slot_group_last[release_slot]),
      .group_entry  (slot_group_entry[release_slot]),
      .ready_a      (chol_done),
      .ready_a_entry(slot_entry[chol_slot]),
      .ready_b      (step_pass),
      .ready_b_entry(slot_entry[result_slot]),
      .abort        (ctx.abort),
      .tag_empty    (tag_empty),
      .entry_used   (entry_used),
      .entry_ready  (entry_ready),
      .abort_release(abort_release)
  );

  // READ PORTS
  kt_sched_ports #(
      .WindowWords(WindowWords),
      .StoreW     (StoreW)
  ) u_ports (
      .clk              (clk),
      .rst_n            (rst_n),
      .win_wr_en        (win_wr_en),
      .win_wr_addr      (win_wr_addr),
      .win_wr_data      (win_wr_data),
      .feed_want_window (feed_want_window),
      .feed_window_addr (ring_add(feed_base, feed_offset)),
      .chol_want_window (reader_want),
      .chol_window_addr (ring_add(reader_base, reader_word)),
      .step_want_window (step_want_window),
      .step_window_addr (ring_add(step_read_base, step_read_word)),
      .feed_window_grant(feed_grant),
      .chol_window_grant(reader_grant),
      .step_window_grant(step_window_grant),
      .feed_window_data (feed_window_data),
      .chol_window_data (chol_window_data),
      .step_window_data (step_window_data),
      .feed_want_store  (feed_want_store),
      .feed_store_addr  (feed_store_addr),
      .step_want_store  (step_want_store),
      .step_store_addr  (step_store_addr),
      .feed_store_grant (feed_store_grant),
      .step_store_grant (step_store_grant),
      .store_rd_en      (store_rd_en),
      .store_rd_addr    (store_rd_addr)
  );

  // SLOT RELEASE
  logic free_event;

  assign free_event = feed_sent_last || feed_drop_free;

  // SLOT TABLE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_complete <= '0;
      slot_drop <= '0;
      slot_decided <= '0;
      slot_stepped <= '0;
      slot_owed <= '0;
      slot_x_ready <= '0;
      slot_promoted <= '0;
      alloc_slot <= '0;
      free_slot <= '0;
      slot_count <= '0;
      used_words <= '0;
      for (int t = 0; t < KtTags; t++) begin
        tag_count[t] <= '0;
      end
    end else begin
      if (alloc_event) begin
        slot_valid[alloc_slot] <= 1'b1;
        slot_complete[alloc_slot] <= 1'b0;
        slot_drop[alloc_slot] <= 1'b0;
        slot_decided[alloc_slot] <= 1'b0;
        slot_stepped[alloc_slot] <= 1'b0;
        slot_owed[alloc_slot] <= 1'b0;
        slot_x_ready[alloc_slot] <= 1'b0;
        slot_promoted[alloc_slot] <= 1'b0;
        alloc_slot <= alloc_slot + 1'b1;
      end
      if (close_event) begin
        slot_complete[close_slot] <= 1'b1;
        slot_drop[close_slot] <= close_drop;
      end
      if (decide_event) begin
        slot_decided[issue_slot] <= 1'b1;
        slot_stepped[issue_slot] <= !issue_steps;
        slot_owed[issue_slot] <= needs_reader;
      end
      if (step_advance) begin
        slot_stepped[step_slot] <= 1'b1;
      end
      if (step_start) begin
        slot_owed[step_slot] <= 1'b1;
      end
      if (step_fail) begin
        slot_promoted[result_slot] <= 1'b1;
      end
      if (step_pass) begin
        slot_owed[result_slot] <= 1'b0;
        slot_x_ready[result_slot] <= 1'b1;
      end
      if (promo_pop && promo_skip) begin
        slot_owed[promo_slot] <= 1'b0;
      end
      if (chol_done) begin
        slot_owed[chol_slot] <= 1'b0;
        slot_x_ready[chol_slot] <= 1'b1;
      end
      if (free_event) begin
        slot_valid[free_slot] <= 1'b0;
        free_slot <= free_slot + 1'b1;
      end
      slot_count <= slot_count + CountW'(alloc_event) - CountW'(free_event);
      used_words <= used_words + (alloc_event ? UsedW'(need_words) : '0) -
          (free_event ? UsedW'(kt_sched_slot_words(slot_layers[free_slot], YRows)) : '0);
      for (int t = 0; t < KtTags; t++) begin
        tag_count[t] <= tag_count[t] +
            CountW'(alloc_event && hold_tag == KtTagW'(t)) -
            CountW'(free_event && slot_tag[free_slot] == KtTagW'(t));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_event) begin
      slot_tag[alloc_slot] <= hold_tag;
      slot_layers[alloc_slot] <= hold_layers;
      slot_base[alloc_slot] <= alloc_word;
      slot_kind[alloc_slot] <= alloc_kind;
      slot_group_start[alloc_slot] <= alloc_offset == '0;
      slot_group_last[alloc_slot] <= alloc_offset + 4'd1 == hold_spacing;
    end
    if (decide_event) begin
      slot_has_entry[issue_slot] <= needs_reader;
      slot_entry[issue_slot] <= issue_group_start ? new_group_entry : group_entry;
      slot_group_entry[issue_slot] <= issue_group_start ? new_group_entry : group_entry;
      slot_in_group[issue_slot] <= issue_group_start ? need_group_entry : group_open;
    end
    if (step_start) begin
      slot_has_entry[step_slot] <= 1'b1;
      slot_entry[step_slot] <= entry_low;
    end
  end

  // BUSY
  // Slots stay valid while an engine holds their request, so the count covers both engines.
  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      busy_tag[t] = tag_count[t] != '0 || (hold_valid && hold_tag == KtTagW'(t));
    end
  end

endmodule
