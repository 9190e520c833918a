// Formal harness for kt_bp_sched with free Cholesky and step responders and a free SME sink.
module kt_fv_sched
  import kt_pkg::*;
  import kt_sched_pkg::*;
#(
    parameter int Slots = 4,
    parameter int Symbols = 1,
    parameter int WindowWords = 20,
    parameter int Entries = 2,
    parameter int Wait = 2,  // longest wait of a fair engine or sink
    parameter int Bound = 24,  // longest gap between retirements while a subcarrier waits
    parameter bit Fair = 1'b0,  // engines and sink keep the fairness rules
    parameter logic [2:0] Modes = 3'b111,  // modes a job may take, by mode code
    parameter logic [KtTags-1:0] Aborts = '1,  // tags whose job may be aborted
    parameter bit RequestStall = 1'b1,  // engines may withhold ready on their request links
    parameter bit SourceStall = 1'b1,  // the Gram side may pause between rows
    parameter int LayersMax = 2
) (
    input logic clk,
    input logic rst_n,

    // jobs
    input logic [KtTags-1:0][1:0] mode_in,
    input logic [KtTags-1:0][3:0] spacing_in,
    input logic [KtTags-1:0][1:0] terms_in,
    input logic [KtTags-1:0]      abort_in,

    // Gram source
    input logic       gram_offer,
    input logic [1:0] layers_in,  // layers of the next job
    input logic       job_end_in,  // the next subcarrier closes its job

    // engines and sink
    input logic             chol_req_ready,
    input logic             chol_go,
    input logic [$clog2(Slots)-1:0] chol_pick,
    input logic             step_req_ready,
    input logic             step_go,
    input logic             step_pass_in,
    input logic             sme_ready
);

  localparam int SlotW = $clog2(Slots);
  localparam int SeqW = 3;
  localparam int Seqs = 1 << SeqW;
  localparam logic Chol = 1'b1;
  localparam logic Step = 1'b0;

  typedef logic [SeqW+6:0] token_t;

  function automatic token_t token(input logic source, input logic [SeqW-1:0] seq,
                                   input logic is_mf, input logic [KtLayerW-1:0] row);
    return {source, seq, is_mf, row, 1'b1};
  endfunction

  function automatic kt_sched_row_t token_row(input token_t value);
    kt_sched_row_t row;
    row = '0;
    row[0] = kt_cm18_t'($bits(kt_cm18_t)'(value));
    return row;
  endfunction

  // INTERFACES
  kt_ctx_if ctx ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) gram ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) chol_req ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) chol_rsp ();
  kt_step_if step_req ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) step_rsp ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme ();
  kt_hold_if pass_hold ();
  logic [KtTags-1:0] busy_tag;

  assign pass_hold.done_valid = 1'b0;
  assign pass_hold.done_tag = '0;

  kt_bp_sched #(
      .Slots      (Slots),
      .WindowWords(WindowWords),
      .Entries    (Entries),
      .StepRows   (KtMaxLayers),
      .Symbols    (Symbols)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx),
      .gram     (gram),
      .chol_req (chol_req),
      .chol_rsp (chol_rsp),
      .step_req (step_req),
      .step_rsp (step_rsp),
      .sme      (sme),
      .pass_hold(pass_hold),
      .busy_tag (busy_tag)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // One reset, at the start.
  always_comb begin
    assume (rst_n == started);
  end

  // CONTEXTS
  // Modes, spacings and terms are fixed for the run. An abort stays raised, so every tag
  // carries one job.
  logic [KtTags-1:0][5:0] job_held;
  logic [KtTags-1:0] abort_q;

  always_ff @(posedge clk) begin
    job_held <= {mode_in, spacing_in};
    abort_q  <= rst_n ? ctx.abort : '0;
  end

  always_comb begin
    ctx.ctx = '0;
    for (int t = 0; t < KtTags; t++) begin
      ctx.ctx[t].mode = kt_mode_e'(mode_in[t]);
      ctx.ctx[t].spacing = spacing_in[t];
      ctx.ctx[t].neumann_terms = terms_in[t];
      assume (mode_in[t] <= 2'd2 && Modes[mode_in[t]]);
      assume (spacing_in[t] >= 4'd1 && spacing_in[t] <= 4'd3);
      assume (terms_in[t] != 2'd0);
    end
    if (started) assume ({mode_in, spacing_in} == job_held);
  end

  assign ctx.valid = '1;
  assign ctx.abort = abort_q | (rst_n ? abort_in & Aborts : '0);
  assign ctx.err = '0;
  assign ctx.halted = 1'b0;

  // GRAM SOURCE
  // Jobs take tags 0 to 3 in turn, with one or two layers each. A subcarrier brings U rows of A'
  // and then Symbols rows of Y, and the first lane of each row names the subcarrier and row.
  logic [KtTagW-1:0] source_tag;
  logic [KtScW-1:0] source_sc;
  logic [SeqW-1:0] source_seq;  // subcarriers begun
  logic [4:0] source_layers;
  logic [KtLayerW:0] source_row;  // within the subcarrier
  logic source_job_end;
  logic source_stop;
  logic source_is_mf;
  logic source_last;
  logic gram_taken;
  logic gram_stalled;

  assign source_is_mf = source_row >= (KtLayerW + 1)'(source_layers);
  assign source_last = source_row == (KtLayerW + 1)'(source_layers) + (KtLayerW + 1)'(Symbols - 1);
  assign gram_taken = gram.valid && gram.ready;

  always_comb begin
    gram.valid = (gram_offer || !SourceStall) && !source_stop;
    gram.info = '0;
    gram.info.flags.tag = source_tag;
    gram.info.flags.sc = source_sc;
    gram.info.flags.layers = source_layers;
    gram.info.flags.job_last = source_job_end;
    gram.slot = '0;
    gram.is_mf = source_is_mf;
    gram.row = source_is_mf ? KtLayerW'(source_row - (KtLayerW + 1)'(source_layers)) :
        KtLayerW'(source_row);
    gram.last = source_last;
    gram.data = token_row(token(Step, source_seq, gram.is_mf, gram.row));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_tag <= '0;
      source_sc <= '0;
      source_seq <= '0;
      source_layers <= 5'(layers_in);
      source_row <= '0;
      source_job_end <= 1'b0;
      source_stop <= 1'b0;
      gram_stalled <= 1'b0;
    end else begin
      gram_stalled <= gram.valid && !gram.ready;
      if (gram_taken) begin
        source_row <= source_row + 1'b1;
        if (source_last) begin
          source_row <= '0;
          source_seq <= source_seq + 1'b1;
          source_sc <= source_sc + 1'b1;
          source_job_end <= job_end_in;
          if (source_seq == SeqW'(Seqs - 2)) source_stop <= 1'b1;
          if (source_job_end) begin
            source_tag <= source_tag + 1'b1;
            source_sc <= '0;
            source_layers <= 5'(layers_in);
            if (source_tag == KtTagW'(KtTags - 1)) source_stop <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    assume (layers_in != 2'd0 && layers_in <= 2'(LayersMax));
    if (gram_stalled) assume (gram_offer);
  end

  // SUBCARRIERS AND SLOTS
  // The slot allocated takes the subcarrier whose first row the scheduler holds.
  logic [SeqW-1:0] held_seq;
  logic [KtTagW-1:0] seq_tag[Seqs];
  logic [4:0] seq_layers[Seqs];
  logic [Seqs-1:0] seq_complete;  // every row taken
  logic [SeqW-1:0] slot_seq[Slots];
  logic [4:0] slot_layers[Slots];
  logic [Slots-1:0] slot_stepped;  // a step request was sent
  logic [Slots-1:0] slot_failed;  // its step failed
  logic [Slots-1:0] slot_chol;  // a Cholesky request was sent
  logic [SlotW-1:0] alloc_slot;

  assign alloc_slot = u_dut.alloc_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_complete <= '0;
    end else if (gram_taken) begin
      if (source_row == '0) begin
        held_seq <= source_seq;
        seq_tag[source_seq] <= source_tag;
        seq_layers[source_seq] <= source_layers;
      end
      if (source_last) seq_complete[source_seq] <= 1'b1;
    end
  end

  // CHOLESKY ENGINE
  // Requests are taken at any rate. Completions start in any slot order after any delay, and
  // each sends the request's rows back to back.
  logic [KtLayerW-1:0] chol_req_row;
  logic [Slots-1:0] chol_owed;
  logic chol_active;
  logic [SlotW-1:0] chol_slot;
  logic [KtLayerW-1:0] chol_row;
  logic chol_start;
  logic chol_last;
  logic chol_req_taken;

  assign chol_req.ready = chol_req_ready || !RequestStall;
  assign chol_req_taken = chol_req.valid && chol_req.ready;
  logic [SlotW-1:0] chol_out_slot;
  logic [KtLayerW-1:0] chol_out_row;

  assign chol_start = !chol_active && chol_go && chol_owed[chol_pick];
  assign chol_out_slot = chol_active ? chol_slot : chol_pick;
  assign chol_out_row = chol_active ? chol_row : '0;
  assign chol_last = 5'(chol_out_row) == slot_layers[chol_out_slot] - 5'd1;

  always_comb begin
    chol_rsp.valid = chol_active || chol_start;
    chol_rsp.info = '0;
    chol_rsp.slot = 6'(chol_out_slot);
    chol_rsp.is_mf = 1'b0;
    chol_rsp.row = chol_out_row;
    chol_rsp.last = chol_last;
    chol_rsp.data = token_row(token(Chol, slot_seq[chol_out_slot], 1'b0, chol_out_row));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chol_req_row <= '0;
      chol_owed <= '0;
      chol_active <= 1'b0;
    end else begin
      if (chol_req_taken) begin
        chol_req_row <= chol_req.last ? '0 : chol_req_row + 1'b1;
        if (chol_req.last) chol_owed[SlotW'(chol_req.slot)] <= 1'b1;
      end
      if (chol_rsp.valid) begin
        chol_active <= !chol_last;
        chol_slot <= chol_out_slot;
        chol_row <= chol_out_row + 1'b1;
      end
      if (chol_start) chol_owed[chol_pick] <= 1'b0;
    end
  end

  // STEP ENGINE
  // Responses leave in request order after any delay: U rows on a pass, one row on a fail.
  logic [KtLayerW-1:0] step_req_row;
  logic [SlotW-1:0] step_queue[Slots];
  logic [SlotW-1:0] step_head;
  logic [SlotW:0] step_count;
  logic step_active;
  logic step_pass;
  logic [SlotW-1:0] step_slot;
  logic [KtLayerW-1:0] step_row;
  logic step_start;
  logic step_last;
  logic step_req_taken;

  assign step_req.ready = step_req_ready || !RequestStall;
  assign step_req_taken = step_req.valid && step_req.ready;
  logic step_out_pass;
  logic [SlotW-1:0] step_out_slot;
  logic [KtLayerW-1:0] step_out_row;

  assign step_start = !step_active && step_go && step_count != '0;
  assign step_out_pass = step_active ? step_pass : step_pass_in;
  assign step_out_slot = step_active ? step_slot : step_queue[step_head];
  assign step_out_row = step_active ? step_row : '0;
  assign step_last = !step_out_pass || 5'(step_out_row) == slot_layers[step_out_slot] - 5'd1;

  always_comb begin
    step_rsp.valid = step_active || step_start;
    step_rsp.info = '0;
    step_rsp.info.pass = step_out_pass;
    step_rsp.slot = 6'(step_out_slot);
    step_rsp.is_mf = 1'b0;
    step_rsp.row = step_out_row;
    step_rsp.last = step_last;
    step_rsp.data = token_row(token(Step, slot_seq[step_out_slot], 1'b0, step_out_row));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_req_row <= '0;
      step_head <= '0;
      step_count <= '0;
      step_active <= 1'b0;
    end else begin
      if (step_req_taken) begin
        step_req_row <= step_req.last ? '0 : step_req_row + 1'b1;
        if (step_req.last) step_queue[step_head+SlotW'(step_count)] <= SlotW'(step_req.slot);
      end
      step_count <= step_count + (SlotW + 1)'(step_req_taken && step_req.last) -
          (SlotW + 1)'(step_start);
      if (step_rsp.valid) begin
        step_active <= !step_last;
        step_slot <= step_out_slot;
        step_pass <= step_out_pass;
        step_row <= step_out_row + 1'b1;
      end
      if (step_start) step_head <= step_head + 1'b1;
    end
  end

  // SLOT RECORDS
  always_ff @(posedge clk) begin
    if (u_dut.alloc_event) begin
      slot_seq[alloc_slot] <= held_seq;
      slot_layers[alloc_slot] <= seq_layers[held_seq];
      slot_stepped[alloc_slot] <= 1'b0;
      slot_failed[alloc_slot] <= 1'b0;
      slot_chol[alloc_slot] <= 1'b0;
    end
    if (step_req_taken && step_req.last) slot_stepped[SlotW'(step_req.slot)] <= 1'b1;
    if (step_rsp.valid && !step_out_pass) slot_failed[step_out_slot] <= 1'b1;
    if (chol_req_taken && chol_req.last) slot_chol[SlotW'(chol_req.slot)] <= 1'b1;
  end

  // SME SINK
  logic sme_taken;
  logic [KtLayerW:0] sme_position;
  logic [SlotW-1:0] sme_slot;
  logic [SeqW-1:0] sme_seq;
  logic [4:0] sme_layers;
  logic sme_x;
  token_t sme_token;
  token_t sme_expected;
  logic [SeqW-1:0] retire_next;
  logic retire_skips_live;  // a subcarrier of a live job is passed over

  assign sme.ready = sme_ready;
  assign sme_taken = sme.valid && sme_ready;
  assign sme_slot = SlotW'(sme.slot);
  assign sme_seq = slot_seq[sme_slot];
  assign sme_layers = slot_layers[sme_slot];
  assign sme_x = sme_position < (KtLayerW + 1)'(sme_layers);
  assign sme_token = sme.data[0][SeqW+6:0];

  always_comb begin
    if (sme_x) begin
      sme_expected = token((slot_stepped[sme_slot] && !slot_failed[sme_slot]) ? Step : Chol,
                           sme_seq, 1'b0, KtLayerW'(sme_position));
    end else begin
      sme_expected = token(Step, sme_seq, 1'b1,
                           KtLayerW'(sme_position - (KtLayerW + 1)'(sme_layers)));
    end
    retire_skips_live = 1'b0;
    for (int s = 0; s < Seqs; s++) begin
      if (SeqW'(s) - retire_next < sme_seq - retire_next && !ctx.abort[seq_tag[s]]) begin
        retire_skips_live = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sme_position <= '0;
      retire_next <= '0;
    end else if (sme_taken) begin
      sme_position <= sme.last ? '0 : sme_position + 1'b1;
      if (sme.last) retire_next <= sme_seq + 1'b1;
    end
  end

  // PROGRESS
  // A subcarrier waits while every row of it is in, its job is live and it has not retired.
  logic waiting;
  logic retire_event;
  logic [5:0] gap;

  assign retire_event = (sme_taken && sme.last) || u_dut.feed_drop_free;

  always_comb begin
    waiting = 1'b0;
    for (int s = 0; s < Seqs; s++) begin
      if (seq_complete[s] && SeqW'(s) - retire_next < source_seq - retire_next &&
          !ctx.abort[seq_tag[s]]) begin
        waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || retire_event || !waiting) gap <= '0;
    else if (gap != '1) gap <= gap + 1'b1;
  end

  // FAIRNESS
  // Used by the progress task: no ready is withheld and no owed result is held back for more
  // than Wait cycles.
  logic [2:0] chol_req_wait;
  logic [2:0] step_req_wait;
  logic [2:0] sme_wait;
  logic [2:0] chol_owed_wait;
  logic [2:0] step_owed_wait;

  always_ff @(posedge clk) begin
    chol_req_wait <= (!rst_n || !chol_req.valid || chol_req.ready) ? '0 : chol_req_wait + 1'b1;
    step_req_wait <= (!rst_n || !step_req.valid || step_req.ready) ? '0 : step_req_wait + 1'b1;
    sme_wait <= (!rst_n || !sme.valid || sme_ready) ? '0 : sme_wait + 1'b1;
    chol_owed_wait <= (!rst_n || chol_owed == '0 || chol_active || chol_start) ? '0 :
        chol_owed_wait + 1'b1;
    step_owed_wait <= (!rst_n || step_count == '0 || step_active || step_start) ? '0 :
        step_owed_wait + 1'b1;
  end

  always_comb begin
    if (Fair && rst_n) begin
      if (chol_req_wait == 3'(Wait)) assume (chol_req_ready);
      if (step_req_wait == 3'(Wait)) assume (step_req_ready);
      if (sme_wait == 3'(Wait)) assume (sme_ready);
      if (chol_owed_wait == 3'(Wait)) assume (chol_go && chol_owed[chol_pick]);
      if (step_owed_wait == 3'(Wait)) assume (step_go);
    end
  end

  // PROPERTIES
  logic [SlotW-1:0] chol_req_slot;
  logic [SlotW-1:0] step_req_slot;
  logic chol_req_end;
  logic step_req_end;
  logic sme_retire;
  logic sme_last_expected;

  assign chol_req_slot = SlotW'(chol_req.slot);
  assign step_req_slot = SlotW'(step_req.slot);
  assign chol_req_end = chol_req_taken && chol_req.last;
  assign step_req_end = step_req_taken && step_req.last;
  assign sme_retire = sme_taken && sme.last;
  assign sme_last_expected =
      sme_position == (KtLayerW + 1)'(sme_layers) + (KtLayerW + 1)'(Symbols - 1);

  always_comb begin
    if (rst_n) begin
      a_chol_once : assert (!(chol_req_taken && chol_req.row == '0) || !slot_chol[chol_req_slot]);
      a_chol_rows :
      assert (!chol_req_taken || (chol_req.row == chol_req_row && chol_req.last ==
                                  (5'(chol_req_row) == slot_layers[chol_req_slot] - 5'd1)));
      a_step_once : assert (!step_req_end || !slot_stepped[step_req_slot]);
      a_promoted_chol :
      assert (!chol_req_end || !slot_stepped[chol_req_slot] || slot_failed[chol_req_slot]);
      a_sme_row :
      assert (!sme.valid || (sme.is_mf == !sme_x && sme_token == sme_expected &&
                             sme.row == sme_expected[4:1] && sme.last == sme_last_expected));
      a_sme_promoted : assert (!sme.valid || sme.info.promoted == slot_failed[sme_slot]);
      a_retire_order : assert (!sme_retire || !retire_skips_live);
      a_retire_once : assert (!sme_retire || sme_seq - retire_next < source_seq - retire_next);
    end
    if (rst_n && Fair) begin
      a_progress : assert (gap <= 6'(Bound));
    end
  end

  // REACH
  // Each run covers what its modes and aborts allow.
  always_comb begin
    if (rst_n) begin
      c_full : cover (u_dut.slot_count == ($clog2(Slots + 1))'(Slots) && u_dut.hold_stall);
    end
    if (rst_n && Modes[2:1] != '0) begin
      c_promoted : cover (sme_retire && sme.info.promoted);
      c_stepped : cover (sme_retire && slot_stepped[sme_slot] && !slot_failed[sme_slot]);
    end
    if (rst_n && Aborts[0]) begin
      c_after_abort : cover (sme_retire && seq_tag[sme_seq] != '0 && abort_q[0]);
    end
    if (rst_n && Fair) begin
      c_gap_bound : cover (gap == 6'(Bound));
    end
  end

endmodule
