// Subcarrier window with Cholesky dispatch and in-order feed of the small-matrix engine.
module kt_bp_sched
  import kt_pkg::*;
#(
    parameter int Slots       = 64,
    parameter int WindowWords = 1856,  // 64 slots of 8 layers or 32 of 16
    parameter int Entries     = 16     // inverse store
) (
    input  logic                       clk,
    input  logic                       rst_n,
           kt_ctx_if.user              ctx,
           kt_mat_if.dst               gram,
           kt_mat_if.src               chol_req,
           kt_mat_if.dst               chol_rsp,
           kt_mat_if.src               sme,
    output logic          [KtTags-1:0] busy_tag
);

  localparam int Lanes = KtMaxLayers;
  localparam int HalfLanes = Lanes / 2;
  localparam int HalfW = HalfLanes * $bits(kt_cm18_t);
  localparam int InfoW = $bits(kt_gram_info_t);
  localparam int SlotW = $clog2(Slots);
  localparam int WordW = $clog2(WindowWords);
  localparam int EntryW = $clog2(Entries);
  localparam int CountW = $clog2(Slots + 1);
  localparam int UsedW = $clog2(WindowWords + 1);
  localparam int SeqW = 6;  // word index within a subcarrier, below 58
  localparam int FifoDepth = 4;
  localparam int FifoCountW = $clog2(FifoDepth + 1);
  localparam int InfoWords = 2;

  if (InfoW > InfoWords * HalfW) begin : g_info_check
    $error("kt_bp_sched: subcarrier info does not fit two window words");
  end

  typedef logic [HalfW-1:0] half_t;
  typedef kt_cm18_t [Lanes-1:0] row_data_t;

  typedef struct packed {
    kt_gram_info_t       info;
    logic [5:0]          slot;
    logic [KtLayerW-1:0] row;
    logic                last;
    row_data_t           data;
  } chol_row_t;

  typedef struct packed {
    kt_eq_info_t         info;
    logic [5:0]          slot;
    logic                is_mf;
    logic [KtLayerW-1:0] row;
    logic                last;
    row_data_t           data;
  } sme_row_t;

  // A subcarrier takes two info words, then its A' and Y rows, each one word (U <= 8) or two.
  function automatic logic wide_rows(input logic [4:0] layers);
    return layers > 5'(HalfLanes);
  endfunction

  function automatic logic [SeqW-1:0] slot_words(input logic [4:0] layers);
    logic [SeqW-1:0] rows;
    rows = SeqW'(layers) + SeqW'(KtSymbols);
    return SeqW'(InfoWords) + (wide_rows(layers) ? rows << 1 : rows);
  endfunction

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
  logic          [  Slots-1:0] slot_valid;
  logic          [  Slots-1:0] slot_complete;  // every row written, or closed by an abort
  logic          [  Slots-1:0] slot_drop;
  logic          [  Slots-1:0] slot_decided;  // dispatch decision taken
  logic          [  Slots-1:0] slot_need_x;  // an inverse was requested
  logic          [  Slots-1:0] slot_x_ready;
  logic          [ KtTagW-1:0] slot_tag                                                   [ Slots];
  logic          [        4:0] slot_layers                                                [ Slots];
  logic          [  WordW-1:0] slot_base                                                  [ Slots];
  logic          [ EntryW-1:0] slot_entry                                                 [ Slots];

  logic          [  SlotW-1:0] alloc_slot;  // next slot to allocate
  logic          [  SlotW-1:0] issue_slot;  // next slot to dispatch
  logic          [  SlotW-1:0] feed_slot;  // next slot to feed
  logic          [  SlotW-1:0] free_slot;  // oldest slot
  logic          [ CountW-1:0] slot_count;
  logic          [  WordW-1:0] alloc_word;
  logic          [  UsedW-1:0] used_words;
  logic          [ CountW-1:0] tag_count                                                  [KtTags];

  // events, all on the slot table
  logic                        alloc_event;
  logic                        close_event;
  logic                        close_drop;
  logic          [  SlotW-1:0] close_slot;
  logic                        decide_event;
  logic                        decide_need_x;
  logic          [ EntryW-1:0] decide_entry;
  logic                        x_ready_event;
  logic          [  SlotW-1:0] x_ready_slot;
  logic                        free_event;

  // INPUT ROWS
  logic                        hold_valid;
  kt_gram_info_t               hold_info;
  logic                        hold_last;
  logic                        hold_start;
  row_data_t                   hold_data;
  logic          [        1:0] hold_beat;
  logic                        hold_done;
  logic                        hold_drop;
  logic                        hold_stall;
  logic                        open;  // a subcarrier is being written
  logic          [  SlotW-1:0] open_slot;
  logic          [  WordW-1:0] write_word;
  logic          [        4:0] hold_layers;
  logic          [        1:0] hold_beats;
  logic          [   SeqW-1:0] need_words;
  logic                        can_alloc;
  logic                        win_wr_en;
  logic          [  WordW-1:0] win_wr_addr;
  half_t                       win_wr_data;
  logic          [2*HalfW-1:0] info_words;

  assign hold_layers = hold_info.flags.layers;
  assign hold_drop = ctx.abort[hold_info.flags.tag];
  assign hold_beats = (hold_start ? 2'd2 : 2'd0) + (wide_rows(hold_layers) ? 2'd1 : 2'd0);
  assign need_words = slot_words(hold_layers);
  assign can_alloc = (slot_count != CountW'(Slots)) &&
      (UsedW'(WindowWords) - used_words >= UsedW'(need_words));
  assign hold_stall = hold_valid && !hold_drop && hold_start && hold_beat == '0 && !can_alloc;
  assign hold_done = hold_valid && (hold_drop || (!hold_stall && hold_beat == hold_beats));
  assign gram.ready = !hold_valid || hold_done;
  assign alloc_event = hold_valid && !hold_drop && hold_start && hold_beat == '0 && can_alloc;
  assign info_words = (2 * HalfW)'(hold_info);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_beat  <= '0;
    end else begin
      if (gram.valid && gram.ready) begin
        hold_valid <= 1'b1;
        hold_beat  <= '0;
      end else if (hold_done) begin
        hold_valid <= 1'b0;
      end else if (hold_valid && !hold_stall) begin
        hold_beat <= hold_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gram.valid && gram.ready) begin
      hold_info  <= gram.info;
      hold_last  <= gram.last;
      hold_start <= !open || close_event;
      hold_data  <= gram.data;
    end
  end

  // Rows of an aborted job are dropped. An open subcarrier of an aborted job is closed at once,
  // because its remaining rows may never arrive.
  always_comb begin
    close_event = 1'b0;
    close_drop  = 1'b0;
    close_slot  = open_slot;
    if (open && ctx.abort[slot_tag[open_slot]]) begin
      close_event = 1'b1;
      close_drop  = 1'b1;
    end else if (open && hold_valid && !hold_drop && hold_last && hold_beat == hold_beats) begin
      close_event = 1'b1;
    end
  end

  always_comb begin
    win_wr_en   = hold_valid && !hold_drop && !hold_stall;
    win_wr_addr = alloc_event ? alloc_word : write_word;
    if (hold_start && hold_beat < 2'd2) begin
      win_wr_data = hold_beat[0] ? info_words[HalfW+:HalfW] : info_words[0+:HalfW];
    end else if (hold_beat == hold_beats && wide_rows(hold_layers)) begin
      win_wr_data = hold_data[HalfLanes+:HalfLanes];
    end else begin
      win_wr_data = hold_data[0+:HalfLanes];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_slot <= '0;
      alloc_word <= '0;
      write_word <= '0;
    end else begin
      if (close_event) begin
        open <= 1'b0;
      end
      if (alloc_event) begin
        open <= 1'b1;
        open_slot <= alloc_slot;
        alloc_word <= ring_add(alloc_word, need_words);
      end
      if (win_wr_en) begin
        write_word <= ring_add(win_wr_addr, SeqW'(1));
      end
    end
  end

  // WINDOW RAM
  logic win_rd_en;
  logic [WordW-1:0] win_rd_addr;
  half_t win_rd_data;

  kt_ram_1r1w #(
      .WIDTH(HalfW),
      .DEPTH(WindowWords)
  ) u_window (
      .clk    (clk),
      .rd_en  (win_rd_en),
      .rd_addr(win_rd_addr),
      .rd_data(win_rd_data),
      .wr_en  (win_wr_en),
      .wr_addr(win_wr_addr),
      .wr_data(win_wr_data)
  );

  // DISPATCH
  // The one place that decides whether a subcarrier gets its own inverse. In exact mode every
  // subcarrier is a base point. Dropped subcarriers get none.
  logic issue_candidate;
  logic issue_skip;
  logic issue_needs_inverse;
  logic reader_busy;
  logic [Entries-1:0] entry_used;
  logic entry_free;
  logic [EntryW-1:0] entry_pick;
  logic entry_release;
  logic [EntryW-1:0] release_entry;

  assign issue_candidate = slot_valid[issue_slot] && slot_complete[issue_slot] &&
      !slot_decided[issue_slot];
  assign issue_skip = slot_drop[issue_slot] || ctx.abort[slot_tag[issue_slot]];
  assign issue_needs_inverse = !issue_skip;

  always_comb begin
    entry_free = 1'b0;
    entry_pick = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!entry_used[e]) begin
        entry_free = 1'b1;
        entry_pick = EntryW'(e);
      end
    end
  end

  assign decide_event  = issue_candidate && !reader_busy && (!issue_needs_inverse || entry_free);
  assign decide_need_x = issue_needs_inverse;
  assign decide_entry  = entry_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_used <= '0;
    end else begin
      if (entry_release) begin
        entry_used[release_entry] <= 1'b0;
      end
      if (decide_event && decide_need_x) begin
        entry_used[entry_pick] <= 1'b1;
      end
    end
  end

  // CHOLESKY REQUEST READER
  logic [SlotW-1:0] reader_slot;
  logic [WordW-1:0] reader_base;
  logic [4:0] reader_layers;
  logic [SeqW-1:0] reader_word;
  logic [SeqW-1:0] reader_end;
  logic reader_want;
  logic reader_grant;
  logic reader_row_start;
  logic [1:0] reader_pending;
  logic [FifoCountW-1:0] req_fifo_count;
  logic req_fifo_push;
  chol_row_t req_fifo_in;
  chol_row_t req_fifo_out;
  // The bound checker asserts that every push finds room, since pushes are credited.
  /* verilator lint_off UNUSEDSIGNAL */
  logic req_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // word w >= 2 is half w[0] of row (w - 2) / 2 for wide rows, row w - 2 otherwise
  function automatic logic [KtLayerW-1:0] word_row(input logic [SeqW-1:0] word, input logic wide);
    logic [SeqW-1:0] offset;
    offset = word - SeqW'(InfoWords);
    return KtLayerW'(wide ? offset >> 1 : offset);
  endfunction

  assign reader_row_start = reader_word >= SeqW'(InfoWords) && (!wide_rows(
      reader_layers
  ) || reader_word[0] == 1'b0);
  assign reader_want = reader_busy && (!reader_row_start ||
      (req_fifo_count + FifoCountW'(reader_pending) < FifoCountW'(FifoDepth)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_busy <= 1'b0;
      issue_slot  <= '0;
    end else begin
      if (decide_event && !decide_need_x) begin
        issue_slot <= issue_slot + 1'b1;
      end
      if (decide_event && decide_need_x) begin
        reader_busy <= 1'b1;
      end
      if (reader_grant && reader_word == reader_end) begin
        reader_busy <= 1'b0;
        issue_slot  <= issue_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_event && decide_need_x) begin
      reader_slot <= issue_slot;
      reader_base <= slot_base[issue_slot];
      reader_layers <= slot_layers[issue_slot];
      reader_word <= '0;
      reader_end <= SeqW'(InfoWords) - 1'b1 + (wide_rows(
          slot_layers[issue_slot]
      ) ? SeqW'(slot_layers[issue_slot]) << 1 : SeqW'(slot_layers[issue_slot]));
    end else if (reader_grant) begin
      reader_word <= reader_word + 1'b1;
    end
  end

  // returning words
  logic reader_ret_valid;
  logic [SeqW-1:0] reader_ret_word;
  logic reader_ret_last;
  kt_gram_info_t reader_info;
  logic [InfoW-1:0] reader_info_words;
  half_t reader_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_ret_valid <= 1'b0;
      reader_pending   <= '0;
    end else begin
      reader_ret_valid <= reader_grant;
      reader_pending   <= reader_pending + 2'(reader_grant && reader_row_start) - 2'(req_fifo_push);
    end
  end

  always_ff @(posedge clk) begin
    if (reader_grant) begin
      reader_ret_word <= reader_word;
      reader_ret_last <= reader_word == reader_end;
    end
    if (reader_ret_valid) begin
      if (reader_ret_word == '0) begin
        reader_info_words[0+:HalfW] <= win_rd_data;
      end else if (reader_ret_word == SeqW'(1)) begin
        reader_info_words[InfoW-1:HalfW] <= win_rd_data[InfoW-HalfW-1:0];
      end else begin
        reader_low <= win_rd_data;
      end
    end
  end

  assign reader_info = kt_gram_info_t'(reader_info_words);
  assign req_fifo_push = reader_ret_valid && reader_ret_word >= SeqW'(InfoWords) && (!wide_rows(
      reader_layers
  ) || reader_ret_word[0]);

  always_comb begin
    req_fifo_in.info = reader_info;
    req_fifo_in.slot = 6'(reader_slot);
    req_fifo_in.row  = word_row(reader_ret_word, wide_rows(reader_layers));
    req_fifo_in.last = reader_ret_last;
    req_fifo_in.data = '0;
    if (wide_rows(reader_layers)) begin
      req_fifo_in.data = {win_rd_data, reader_low};
    end else begin
      req_fifo_in.data[0+:HalfLanes] = win_rd_data;
    end
  end

  kt_fifo #(
      .WIDTH($bits(chol_row_t)),
      .DEPTH(FifoDepth),
      .FLOP_MAX_BITS(FifoDepth * $bits(sme_row_t))
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fifo_push),
      .in_ready (req_fifo_ready),
      .in_data  (req_fifo_in),
      .out_valid(chol_req.valid),
      .out_ready(chol_req.ready),
      .out_data (req_fifo_out),
      .count    (req_fifo_count)
  );

  assign chol_req.info  = req_fifo_out.info;
  assign chol_req.slot  = req_fifo_out.slot;
  assign chol_req.is_mf = 1'b0;
  assign chol_req.row   = req_fifo_out.row;
  assign chol_req.last  = req_fifo_out.last;
  assign chol_req.data  = req_fifo_out.data;

  // CHOLESKY RESPONSES
  // Every response has its entry reserved, so the link is never stalled.
  logic rsp_valid;
  logic [SlotW-1:0] rsp_slot;
  logic [KtLayerW-1:0] rsp_row;
  logic rsp_last;
  row_data_t rsp_data;
  logic signed [KtShiftW-1:0] rsp_exp;
  logic rsp_loaded;
  logic rsp_failed;
  logic signed [KtShiftW-1:0] entry_exp[Entries];
  logic [Entries-1:0] entry_loaded;
  logic [Entries-1:0] entry_failed;
  logic [EntryW-1:0] rsp_entry;

  assign chol_rsp.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= chol_rsp.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chol_rsp.valid) begin
      rsp_slot <= SlotW'(chol_rsp.slot);
      rsp_row <= chol_rsp.row;
      rsp_last <= chol_rsp.last;
      rsp_data <= chol_rsp.data;
      rsp_exp <= chol_rsp.info.inv_exp;
      rsp_loaded <= chol_rsp.info.loaded;
      rsp_failed <= chol_rsp.info.failed;
    end
  end

  assign rsp_entry = slot_entry[rsp_slot];
  assign x_ready_event = rsp_valid && rsp_last;
  assign x_ready_slot = rsp_slot;

  always_ff @(posedge clk) begin
    if (x_ready_event) begin
      entry_exp[rsp_entry] <= rsp_exp;
      entry_loaded[rsp_entry] <= rsp_loaded;
      entry_failed[rsp_entry] <= rsp_failed;
    end
  end

  logic x_rd_en;
  logic [EntryW+KtLayerW-1:0] x_rd_addr;
  row_data_t x_rd_data;

  kt_ram_1r1w #(
      .WIDTH($bits(row_data_t)),
      .DEPTH(Entries * Lanes)
  ) u_inverse (
      .clk    (clk),
      .rd_en  (x_rd_en),
      .rd_addr(x_rd_addr),
      .rd_data(x_rd_data),
      .wr_en  (rsp_valid),
      .wr_addr({rsp_entry, rsp_row}),
      .wr_data(rsp_data)
  );

  // SME FEEDER
  // Per subcarrier in window order: the info words, U rows of X, then 12 rows of Y. A dropped
  // subcarrier is released only once every earlier one has left, so that slots free in order.
  typedef enum logic [1:0] {
    KT_FEED_INFO,
    KT_FEED_X,
    KT_FEED_Y
  } feed_phase_e;

  logic feed_busy;
  feed_phase_e feed_phase;
  logic [SeqW-1:0] feed_index;
  logic [WordW-1:0] feed_base;
  logic [4:0] feed_layers;
  logic [EntryW-1:0] feed_entry;
  logic [SlotW-1:0] feed_cur;
  logic feed_candidate;
  logic feed_drop;
  logic feed_start;
  logic feed_drop_free;
  logic feed_want_window;
  logic feed_grant;
  logic feed_x_read;
  logic feed_row_start;
  logic feed_issue;
  logic feed_end;
  logic [1:0] feed_pending;
  logic [FifoCountW-1:0] sme_fifo_count;
  logic sme_fifo_push;
  sme_row_t sme_fifo_in;
  sme_row_t sme_fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic sme_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic feed_idle_out;

  assign feed_candidate = slot_valid[feed_slot] && slot_complete[feed_slot] &&
      slot_decided[feed_slot] && (!slot_need_x[feed_slot] || slot_x_ready[feed_slot]);
  assign feed_drop = slot_drop[feed_slot] || ctx.abort[slot_tag[feed_slot]];
  assign feed_idle_out = feed_slot == free_slot && sme_fifo_count == '0 && feed_pending == '0;
  assign feed_start = !feed_busy && feed_candidate && !feed_drop;
  assign feed_drop_free = !feed_busy && feed_candidate && feed_drop && feed_idle_out;

  // Y word index i covers row i / 2 (wide) or i, starting after the A' rows
  assign feed_row_start = feed_phase == KT_FEED_X || (feed_phase == KT_FEED_Y && (!wide_rows(
      feed_layers
  ) || !feed_index[0]));
  assign feed_issue = feed_busy && (!feed_row_start ||
      (sme_fifo_count + FifoCountW'(feed_pending) < FifoCountW'(FifoDepth)));
  assign feed_want_window = feed_issue && feed_phase != KT_FEED_X;
  assign feed_x_read = feed_issue && feed_phase == KT_FEED_X;

  always_comb begin
    feed_end = 1'b0;
    unique case (feed_phase)
      KT_FEED_INFO: feed_end = 1'b0;
      KT_FEED_X: feed_end = 1'b0;
      default:
      feed_end = feed_index ==
          (wide_rows(feed_layers) ? SeqW'(2 * KtSymbols - 1) : SeqW'(KtSymbols - 1));
    endcase
  end

  logic feed_step;

  assign feed_step = feed_grant || feed_x_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_busy  <= 1'b0;
      feed_phase <= KT_FEED_INFO;
      feed_index <= '0;
      feed_slot  <= '0;
    end else begin
      if (feed_start) begin
        feed_busy  <= 1'b1;
        feed_phase <= KT_FEED_INFO;
        feed_index <= '0;
      end else if (feed_step) begin
        unique case (feed_phase)
          KT_FEED_INFO: begin
            feed_index <= feed_index + 1'b1;
            if (feed_index == SeqW'(InfoWords - 1)) begin
              feed_phase <= KT_FEED_X;
              feed_index <= '0;
            end
          end
          KT_FEED_X: begin
            feed_index <= feed_index + 1'b1;
            if (feed_index == SeqW'(feed_layers) - 1'b1) begin
              feed_phase <= KT_FEED_Y;
              feed_index <= '0;
            end
          end
          default: begin
            feed_index <= feed_index + 1'b1;
            if (feed_end) begin
              feed_busy <= 1'b0;
              feed_slot <= feed_slot + 1'b1;
            end
          end
        endcase
      end
      if (feed_drop_free) begin
        feed_slot <= feed_slot + 1'b1;
      end
    end
  end

  // The entry is released after its last X row, so its exponent and flags are kept here.
  logic signed [KtShiftW-1:0] feed_exp;
  logic feed_loaded;
  logic feed_failed;

  always_ff @(posedge clk) begin
    if (feed_start) begin
      feed_cur <= feed_slot;
      feed_base <= slot_base[feed_slot];
      feed_layers <= slot_layers[feed_slot];
      feed_entry <= slot_entry[feed_slot];
      feed_exp <= entry_exp[slot_entry[feed_slot]];
      feed_loaded <= entry_loaded[slot_entry[feed_slot]];
      feed_failed <= entry_failed[slot_entry[feed_slot]];
    end
  end

  assign entry_release = (feed_x_read && feed_index == SeqW'(feed_layers) - 1'b1) ||
      (feed_drop_free && slot_need_x[feed_slot]);
  assign release_entry = feed_drop_free ? slot_entry[feed_slot] : feed_entry;

  assign x_rd_en = feed_x_read;
  assign x_rd_addr = {feed_entry, KtLayerW'(feed_index)};

  // returning words
  logic feed_ret_valid;
  feed_phase_e feed_ret_phase;
  logic [SeqW-1:0] feed_ret_index;
  logic [InfoW-1:0] feed_info_words;
  half_t feed_low;
  kt_eq_info_t feed_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_ret_valid <= 1'b0;
      feed_pending   <= '0;
    end else begin
      feed_ret_valid <= feed_step;
      feed_pending   <= feed_pending + 2'(feed_step && feed_row_start) - 2'(sme_fifo_push);
    end
  end

  always_ff @(posedge clk) begin
    if (feed_step) begin
      feed_ret_phase <= feed_phase;
      feed_ret_index <= feed_index;
    end
    if (feed_ret_valid && feed_ret_phase == KT_FEED_INFO) begin
      if (feed_ret_index == '0) begin
        feed_info_words[0+:HalfW] <= win_rd_data;
      end else begin
        feed_info_words[InfoW-1:HalfW] <= win_rd_data[InfoW-HalfW-1:0];
      end
    end
    if (feed_ret_valid && feed_ret_phase == KT_FEED_Y) begin
      feed_low <= win_rd_data;
    end
  end

  always_comb begin
    feed_info.gram = kt_gram_info_t'(feed_info_words);
    feed_info.inv_exp = feed_exp;
    feed_info.loaded = feed_loaded;
    feed_info.failed = feed_failed;
    feed_info.promoted = 1'b0;
  end

  assign sme_fifo_push = feed_ret_valid && (feed_ret_phase == KT_FEED_X ||
      (feed_ret_phase == KT_FEED_Y && (!wide_rows(
      feed_layers
  ) || feed_ret_index[0])));

  always_comb begin
    logic [SeqW-1:0] y_row;
    y_row = wide_rows(feed_layers) ? feed_ret_index >> 1 : feed_ret_index;
    sme_fifo_in.info = feed_info;
    sme_fifo_in.slot = 6'(feed_cur);
    sme_fifo_in.is_mf = feed_ret_phase == KT_FEED_Y;
    sme_fifo_in.row = (feed_ret_phase == KT_FEED_Y) ? KtLayerW'(y_row) : KtLayerW'(feed_ret_index);
    sme_fifo_in.last = feed_ret_phase == KT_FEED_Y && y_row == SeqW'(KtSymbols - 1);
    sme_fifo_in.data = '0;
    if (feed_ret_phase == KT_FEED_X) begin
      sme_fifo_in.data = x_rd_data;
    end else if (wide_rows(feed_layers)) begin
      sme_fifo_in.data = {win_rd_data, feed_low};
    end else begin
      sme_fifo_in.data[0+:HalfLanes] = win_rd_data;
    end
  end

  kt_fifo #(
      .WIDTH($bits(sme_row_t)),
      .DEPTH(FifoDepth),
      .FLOP_MAX_BITS(FifoDepth * $bits(sme_row_t))
  ) u_sme_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sme_fifo_push),
      .in_ready (sme_fifo_ready),
      .in_data  (sme_fifo_in),
      .out_valid(sme.valid),
      .out_ready(sme.ready),
      .out_data (sme_fifo_out),
      .count    (sme_fifo_count)
  );

  assign sme.info  = sme_fifo_out.info;
  assign sme.slot  = sme_fifo_out.slot;
  assign sme.is_mf = sme_fifo_out.is_mf;
  assign sme.row   = sme_fifo_out.row;
  assign sme.last  = sme_fifo_out.last;
  assign sme.data  = sme_fifo_out.data;

  // WINDOW READ PORT
  // The request reader and the feeder alternate when both want the port.
  logic prefer_feed;
  logic [WordW-1:0] feed_addr;
  logic [SeqW-1:0] feed_offset;

  always_comb begin
    if (feed_phase == KT_FEED_INFO) begin
      feed_offset = feed_index;
    end else begin
      feed_offset = SeqW'(InfoWords) + feed_index +
          (wide_rows(feed_layers) ? SeqW'(feed_layers) << 1 : SeqW'(feed_layers));
    end
  end

  assign feed_addr = ring_add(feed_base, feed_offset);
  assign feed_grant = feed_want_window && (prefer_feed || !reader_want);
  assign reader_grant = reader_want && !feed_grant;
  assign win_rd_en = feed_grant || reader_grant;
  assign win_rd_addr = feed_grant ? feed_addr : ring_add(reader_base, reader_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_feed <= 1'b0;
    end else if (feed_want_window && reader_want) begin
      prefer_feed <= !prefer_feed;
    end
  end

  // SLOT RELEASE
  assign free_event = (sme.valid && sme.ready && sme.last) || feed_drop_free;

  // SLOT TABLE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_complete <= '0;
      slot_drop <= '0;
      slot_decided <= '0;
      slot_need_x <= '0;
      slot_x_ready <= '0;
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
        slot_need_x[alloc_slot] <= 1'b0;
        slot_x_ready[alloc_slot] <= 1'b0;
        alloc_slot <= alloc_slot + 1'b1;
      end
      if (close_event) begin
        slot_complete[close_slot] <= 1'b1;
        slot_drop[close_slot] <= close_drop;
      end
      if (decide_event) begin
        slot_decided[issue_slot] <= 1'b1;
        slot_need_x[issue_slot]  <= decide_need_x;
      end
      if (x_ready_event) begin
        slot_x_ready[x_ready_slot] <= 1'b1;
      end
      if (free_event) begin
        slot_valid[free_slot] <= 1'b0;
        free_slot <= free_slot + 1'b1;
      end
      slot_count <= slot_count + CountW'(alloc_event) - CountW'(free_event);
      used_words <= used_words + (alloc_event ? UsedW'(need_words) : '0) -
          (free_event ? UsedW'(slot_words(
          slot_layers[free_slot]
      )) : '0);
      for (int t = 0; t < KtTags; t++) begin
        tag_count[t] <= tag_count[t] +
            CountW'(alloc_event && hold_info.flags.tag == KtTagW'(t)) -
            CountW'(free_event && slot_tag[free_slot] == KtTagW'(t));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_event) begin
      slot_tag[alloc_slot] <= hold_info.flags.tag;
      slot_layers[alloc_slot] <= hold_layers;
      slot_base[alloc_slot] <= alloc_word;
    end
    if (decide_event && decide_need_x) begin
      slot_entry[issue_slot] <= decide_entry;
    end
  end

  // BUSY
  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      busy_tag[t] = tag_count[t] != '0 || (hold_valid && hold_info.flags.tag == KtTagW'(t));
    end
  end

endmodule
