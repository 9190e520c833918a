// Testbench of kt_bp_sched with behavioral Cholesky and step engines of random latency.
module tb_sched;
  import kt_pkg::*;

  parameter int RandomSubcarriers = 600;
  parameter int AbortSubcarriers = 84;  // whole RBs

  localparam int N = KtMaxLayers;
  localparam int WatchdogCycles = 2_000_000;
  localparam int StallCycles = 300;  // SME held off this long to fill the window
  localparam int DrainBound = 4000;  // cycles for an aborted job to leave

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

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

  kt_bp_sched u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx.user),
      .gram     (gram.dst),
      .chol_req (chol_req.src),
      .chol_rsp (chol_rsp.dst),
      .step_req (step_req.src),
      .step_rsp (step_rsp.dst),
      .sme      (sme.src),
      .pass_hold(pass_hold.sched),
      .busy_tag (busy_tag)
  );

  // JOBS
  // Each tag runs one job at a time. Subcarrier indices restart at 0 with every job, as from the
  // Gram array, and the testbench works out base points from them on its own.
  kt_mode_e job_mode[KtTags];
  int job_spacing[KtTags];
  int job_terms[KtTags];
  bit chol_fails_all[KtTags];  // every inverse of the tag comes back FAILED

  initial begin
    ctx.ctx   = '0;
    ctx.valid = '1;
    ctx.abort = '0;
    ctx.err   = '0;
    for (int t = 0; t < KtTags; t++) begin
      job_mode[t] = KT_MODE_EXACT;
      job_spacing[t] = 1;
      job_terms[t] = 1;
      chol_fails_all[t] = 1'b0;
    end
  end

  int sc_counter[KtTags];

  task automatic start_job(int tag, kt_mode_e mode, int spacing, int terms);
    job_mode[tag] = mode;
    job_spacing[tag] = spacing;
    job_terms[tag] = terms;
    ctx.ctx[tag].mode = mode;
    ctx.ctx[tag].spacing = 4'(spacing);
    ctx.ctx[tag].neumann_terms = 2'(terms);
    sc_counter[tag] = 0;
  endtask

  function automatic bit is_base(int tag, int sc);
    int spacing = job_spacing[tag];
    if (job_mode[tag] == KT_MODE_EXACT) return 1'b1;
    if (job_mode[tag] == KT_MODE_APPROX) return 1'b0;
    return sc % spacing == spacing / 2;
  endfunction

  function automatic int base_of(int tag, int sc);
    int spacing = job_spacing[tag];
    return sc - sc % spacing + spacing / 2;
  endfunction

  // SUBCARRIERS
  typedef kt_cm18_t [N-1:0] row_t;

  typedef struct {
    kt_gram_info_t info;
    row_t          rows[N+KtSymbols];  // U rows of A', then 12 rows of Y
  } sc_t;

  sc_t sent[$];  // every subcarrier whose first row the scheduler accepted, in order
  int by_key[int];  // index into sent, by tag and subcarrier of the running jobs
  int next_expected = 0;  // index into sent of the next subcarrier the SME must see

  function automatic int key(int tag, int sc);
    return sc * KtTags + tag;
  endfunction

  function automatic kt_cm18_t random_value();
    kt_cm18_t value;
    value.i = KtMantW'($urandom_range(262142, 0)) - KtMantW'(131071);
    value.q = KtMantW'($urandom_range(262142, 0)) - KtMantW'(131071);
    return value;
  endfunction

  function automatic sc_t make_sc(int tag, int layers);
    sc_t sc;
    logic [$bits(kt_gram_info_t)-1:0] bits;
    for (int b = 0; b < $bits(kt_gram_info_t); b += 32) begin
      bits[b+:32] = $urandom();
    end
    sc.info = bits;
    sc.info.flags.tag = KtTagW'(tag);
    sc.info.flags.layers = 5'(layers);
    sc.info.flags.sc = KtScW'(sc_counter[tag]);
    for (int r = 0; r < layers + KtSymbols; r++) begin
      for (int j = 0; j < N; j++) begin
        sc.rows[r][j] = '0;
        if (j < layers && (r >= layers || j >= r)) begin
          sc.rows[r][j] = random_value();
        end
      end
    end
    return sc;
  endfunction

  // the Cholesky engine's answer, a fixed function of the request
  function automatic kt_cm18_t x_value(kt_cm18_t a, int row, int lane);
    kt_cm18_t x;
    x.i = a.q ^ KtMantW'(row * 977 + lane);
    x.q = a.i + KtMantW'(lane * 31 + 7);
    return x;
  endfunction

  function automatic logic [9:0] x_flags(kt_gram_info_t info);
    logic [9:0] flags;
    flags = 10'({info.flags.sc, info.flags.tag} * 37 + 11);
    if (chol_fails_all[int'(info.flags.tag)]) begin
      flags[8] = 1'b0;
      flags[9] = 1'b1;
    end
    return flags;
  endfunction

  // the step engine's answer, another fixed function of the request
  function automatic kt_cm18_t step_value(kt_cm18_t a, int row, int lane);
    kt_cm18_t x;
    x.i = a.i ^ KtMantW'(row * 4099 + lane * 3 + 5);
    x.q = a.q - KtMantW'(lane * 53 + row);
    return x;
  endfunction

  function automatic logic [KtStepErrW-1:0] step_err_of(kt_gram_info_t info);
    return KtStepErrW'({info.flags.sc, info.flags.tag}) * 32'd2654435761 + 32'd1;
  endfunction

  function automatic logic [KtShiftW-1:0] step_exp_of(kt_gram_info_t info);
    return KtShiftW'({info.flags.sc, info.flags.tag} * 13 + 3);
  endfunction

  // GRAM DRIVER
  // Inputs change one time unit after the rising edge, and ready is sampled at the falling edge.
  int gram_gap_percent = 25;
  int stop_tag = -1;  // rows of this tag are no longer sent, as after an abort
  int accepted_rows = 0;
  int complete_sc = 0;

  initial begin
    gram.valid = 1'b0;
    gram.info  = '0;
    gram.slot  = '0;
    gram.is_mf = 1'b0;
    gram.row   = '0;
    gram.last  = 1'b0;
    gram.data  = '0;
  end

  task automatic send_sc(input sc_t sc);
    int layers = int'(sc.info.flags.layers);
    int tag = int'(sc.info.flags.tag);
    for (int r = 0; r < layers + KtSymbols; r++) begin
      if (stop_tag == tag) begin
        break;
      end
      while ($urandom_range(99, 0) < gram_gap_percent) begin
        gram.valid = 1'b0;
        @(posedge clk);
        #1;
      end
      gram.valid = 1'b1;
      gram.info  = sc.info;
      gram.is_mf = r >= layers;
      gram.row   = KtLayerW'((r >= layers) ? r - layers : r);
      gram.last  = r == layers + KtSymbols - 1;
      gram.data  = sc.rows[r];
      @(negedge clk);
      while (!gram.ready) @(negedge clk);
      @(posedge clk);
      #1;
      accepted_rows++;
      if (r == 0) begin
        by_key[key(tag, int'(sc.info.flags.sc))] = sent.size();
        sent.push_back(sc);
      end
    end
    gram.valid = 1'b0;
    complete_sc++;
    sc_counter[tag]++;
  endtask

  // BEHAVIORAL CHOLESKY ENGINE
  // Requests are taken with random ready, and each completes after a random latency, so
  // completions return out of order.
  typedef struct {
    longint        due;
    int            slot;
    kt_gram_info_t info;
    row_t          a[N];
  } job_t;

  job_t running[$];
  job_t loading;
  int load_row = 0;
  int max_latency = 400;
  int chol_requests = 0;
  int chol_responses = 0;
  bit slot_pending[64];
  logic chol_ready_q;

  assign chol_req.ready = chol_ready_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      chol_ready_q <= 1'b0;
      load_row = 0;
    end else begin
      if (chol_req.valid && chol_req.ready) begin
        if (int'(chol_req.row) != load_row || chol_req.is_mf) begin
          $fatal(1, "chol request row %0d, expected %0d", chol_req.row, load_row);
        end
        if (load_row == 0) begin
          loading.slot = int'(chol_req.slot);
          loading.info = chol_req.info;
          if (slot_pending[loading.slot]) $fatal(1, "request for busy slot %0d", loading.slot);
        end
        if (chol_req.slot != 6'(loading.slot) || chol_req.info != loading.info) begin
          $fatal(1, "chol request slot or info changed inside a subcarrier");
        end
        loading.a[load_row] = chol_req.data;
        load_row++;
        if (chol_req.last != (load_row == int'(loading.info.flags.layers))) begin
          $fatal(1, "chol request last on row %0d of %0d", load_row - 1, loading.info.flags.layers);
        end
        if (chol_req.last) begin
          loading.due = cycle + longint'($urandom_range(max_latency, 20));
          running.push_back(loading);
          slot_pending[loading.slot] = 1'b1;
          chol_requests++;
          load_row = 0;
        end
      end
      chol_ready_q <= $urandom_range(3, 0) != 0;
    end
  end

  // one response at a time, rows back to back
  int   rsp_job = -1;
  int   rsp_row = 0;
  job_t rsp_current;

  always @(posedge clk) begin
    if (!rst_n) begin
      chol_rsp.valid <= 1'b0;
    end else begin
      if (rsp_job < 0) begin
        for (int n = 0; n < running.size(); n++) begin
          if (rsp_job < 0 && running[n].due <= cycle) begin
            rsp_job = n;
          end
        end
        if (rsp_job >= 0) begin
          rsp_current = running[rsp_job];
          running.delete(rsp_job);
          rsp_row = 0;
        end
      end
      if (rsp_job >= 0) begin
        kt_eq_info_t info;
        row_t data;
        logic [9:0] flags;
        flags = x_flags(rsp_current.info);
        info.gram = rsp_current.info;
        info.inv_exp = KtShiftW'(flags[7:0]);
        info.loaded = flags[8];
        info.failed = flags[9];
        info.promoted = 1'b0;
        info.step_err = '0;
        for (int j = 0; j < N; j++) begin
          data[j] = x_value(rsp_current.a[rsp_row], rsp_row, j);
        end
        chol_rsp.valid <= 1'b1;
        chol_rsp.info  <= info;
        chol_rsp.slot  <= 6'(rsp_current.slot);
        chol_rsp.is_mf <= 1'b0;
        chol_rsp.row   <= KtLayerW'(rsp_row);
        chol_rsp.last  <= rsp_row == int'(rsp_current.info.flags.layers) - 1;
        chol_rsp.data  <= data;
        rsp_row++;
        if (rsp_row == int'(rsp_current.info.flags.layers)) begin
          slot_pending[rsp_current.slot] = 1'b0;
          chol_responses++;
          rsp_job = -1;
        end
      end else begin
        chol_rsp.valid <= 1'b0;
      end
    end
  end

  // BEHAVIORAL STEP ENGINE
  // Requests are checked against the subcarrier and, in adaptive mode, against the inverse its
  // base got from the Cholesky engine. Responses return in request order after a random latency.
  typedef struct {
    longint       due;
    int           slot;
    kt_step_req_t info;
    bit           pass;
    row_t         a[N];
  } step_job_t;

  step_job_t step_queue[$];
  step_job_t step_loading;
  int step_row = 0;
  int step_base_row = 0;
  int step_fail_percent = 0;
  bit step_fail_all = 1'b0;
  int step_max_latency = 120;
  int step_requests = 0;
  int step_fails = 0;
  int step_passes = 0;
  int failed_base_fails = 0;
  bit step_outcome[int];  // pass, by key
  logic step_ready_q;

  assign step_req.ready = step_ready_q;

  function automatic bit decide_pass(kt_step_req_t info);
    int tag = int'(info.gram.flags.tag);
    int sc = int'(info.gram.flags.sc);
    if (!info.approx && info.base_failed) return 1'b0;
    if (step_fail_all) return 1'b0;
    return ((sc * 7919 + tag * 104729) % 100) >= step_fail_percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      step_ready_q <= 1'b0;
      step_row = 0;
      step_base_row = 0;
    end else begin
      if (step_req.valid && step_req.ready) begin
        int layers;
        if (step_row == 0 && step_base_row == 0) begin
          step_loading.slot = int'(step_req.slot);
          step_loading.info = step_req.info;
        end
        layers = int'(step_loading.info.gram.flags.layers);
        if (step_req.slot != 6'(step_loading.slot) || step_req.info != step_loading.info) begin
          $fatal(1, "step request slot or info changed inside a subcarrier");
        end
        if (!step_req.base) begin
          if (int'(step_req.row) != step_row || step_base_row != 0) begin
            $fatal(1, "step request A' row %0d, expected %0d", step_req.row, step_row);
          end
          step_loading.a[step_row] = step_req.data;
          step_row++;
        end else begin
          int tag;
          int sc;
          sc_t base;
          row_t want;
          tag = int'(step_loading.info.gram.flags.tag);
          sc = int'(step_loading.info.gram.flags.sc);
          if (step_loading.info.approx || step_row != layers ||
              int'(step_req.row) != step_base_row) begin
            $fatal(1, "step request base row %0d out of place", step_req.row);
          end
          if (!by_key.exists(key(tag, base_of(tag, sc)))) begin
            $fatal(1, "step request of tag %0d sc %0d before its base arrived", tag, sc);
          end
          base = sent[by_key[key(tag, base_of(tag, sc))]];
          for (int j = 0; j < N; j++) begin
            want[j] = x_value(base.rows[step_base_row], step_base_row, j);
          end
          if (step_req.data != want) begin
            $fatal(1, "step request of tag %0d sc %0d carries the wrong base row %0d", tag, sc,
                   step_base_row);
          end
          step_base_row++;
        end
        if (step_req.last) begin
          int tag;
          int sc;
          sc_t own;
          tag = int'(step_loading.info.gram.flags.tag);
          sc = int'(step_loading.info.gram.flags.sc);
          own = sent[by_key[key(tag, sc)]];
          if (step_loading.info.gram != own.info) begin
            $fatal(1, "step request info of tag %0d sc %0d differs from the Gram info", tag, sc);
          end
          if (is_base(tag, sc)) begin
            $fatal(1, "base point tag %0d sc %0d sent to the step engine", tag, sc);
          end
          if (step_loading.info.approx != (job_mode[tag] == KT_MODE_APPROX) ||
              int'(step_loading.info.terms) != (step_loading.info.approx ? job_terms[tag] : 1)) begin
            $fatal(1, "step request of tag %0d sc %0d has the wrong mode or terms", tag, sc);
          end
          if (step_row != layers || step_base_row != (step_loading.info.approx ? 0 : layers)) begin
            $fatal(1, "step request of tag %0d sc %0d ends after %0d and %0d rows", tag, sc,
                   step_row, step_base_row);
          end
          for (int r = 0; r < layers; r++) begin
            if (step_loading.a[r] != own.rows[r]) begin
              $fatal(1, "step request of tag %0d sc %0d carries the wrong A' row %0d", tag, sc, r);
            end
          end
          if (!step_loading.info.approx) begin
            sc_t base;
            logic [9:0] flags;
            base = sent[by_key[key(tag, base_of(tag, sc))]];
            flags = x_flags(base.info);
            if (step_loading.info.base_inv_exp != KtShiftW'(flags[7:0]) ||
                step_loading.info.base_loaded != flags[8] ||
                step_loading.info.base_failed != flags[9] ||
                step_loading.info.base_layer_exp != base.info.layer_exp ||
                step_loading.info.base_exp_h != base.info.flags.exp_h) begin
              $fatal(1, "step request of tag %0d sc %0d carries the wrong base information", tag,
                     sc);
            end
            if (flags[9]) failed_base_fails++;
          end
          step_loading.pass = decide_pass(step_loading.info);
          step_outcome[key(tag, sc)] = step_loading.pass;
          step_loading.due = cycle + longint'($urandom_range(step_max_latency, 4));
          if (step_queue.size() > 0 && step_queue[$].due > step_loading.due) begin
            step_loading.due = step_queue[$].due;
          end
          step_queue.push_back(step_loading);
          step_requests++;
          step_row = 0;
          step_base_row = 0;
        end
      end
      step_ready_q <= $urandom_range(3, 0) != 0;
    end
  end

  int step_rsp_row = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_rsp.valid <= 1'b0;
      step_rsp_row = 0;
    end else if (step_queue.size() > 0 && step_queue[0].due <= cycle) begin
      step_job_t current;
      kt_step_rsp_t info;
      row_t data;
      int layers;
      current = step_queue[0];
      layers = int'(current.info.gram.flags.layers);
      info.tag = current.info.gram.flags.tag;
      info.sc = current.info.gram.flags.sc;
      info.pass = current.pass;
      info.inv_exp = current.pass ? step_exp_of(current.info.gram) : '0;
      info.step_err = current.pass ? step_err_of(current.info.gram) : '0;
      for (int j = 0; j < N; j++) begin
        data[j] = current.pass ? step_value(current.a[step_rsp_row], step_rsp_row, j) : '0;
      end
      step_rsp.valid <= 1'b1;
      step_rsp.info  <= info;
      step_rsp.slot  <= 6'(current.slot);
      step_rsp.is_mf <= 1'b0;
      step_rsp.row   <= KtLayerW'(step_rsp_row);
      step_rsp.data  <= data;
      if (!current.pass || step_rsp_row == layers - 1) begin
        step_rsp.last <= 1'b1;
        void'(step_queue.pop_front());
        step_rsp_row = 0;
        if (current.pass) step_passes++;
        else step_fails++;
      end else begin
        step_rsp.last <= 1'b0;
        step_rsp_row++;
      end
    end else begin
      step_rsp.valid <= 1'b0;
    end
  end

  // SME SINK AND ORDER CHECK
  int   sme_ready_percent = 70;
  bit   sme_hold = 1'b0;
  logic sme_ready_q;
  int   sme_row = 0;
  int   delivered = 0;
  int   delivered_promoted = 0;
  int   delivered_stepped = 0;
  int   rows_checked = 0;
  int   skipped_aborted = 0;
  sc_t  current;
  bit   in_sc = 1'b0;

  assign sme.ready = sme_ready_q;

  // subcarriers of aborted jobs may be dropped and are skipped when the SME does not see them
  function automatic bit same_sc(sc_t sc, kt_eq_info_t info);
    return info.gram == sc.info;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sme_ready_q <= 1'b0;
    end else begin
      if (sme.valid && sme.ready) begin
        int layers;
        int tag;
        int sc;
        bit stepped;
        bit promoted;
        kt_eq_info_t want_info;
        logic [9:0] flags;
        row_t want;
        if (!in_sc) begin
          while (next_expected < sent.size() && !same_sc(sent[next_expected], sme.info) &&
                 ctx.abort[sent[next_expected].info.flags.tag]) begin
            next_expected++;
            skipped_aborted++;
          end
          if (next_expected >= sent.size() || !same_sc(sent[next_expected], sme.info)) begin
            $fatal(1, "SME got tag %0d sc %0d out of order", sme.info.gram.flags.tag,
                   sme.info.gram.flags.sc);
          end
          current = sent[next_expected];
          next_expected++;
          in_sc   = 1'b1;
          sme_row = 0;
        end
        layers = int'(current.info.flags.layers);
        tag = int'(current.info.flags.tag);
        sc = int'(current.info.flags.sc);

        // which engine's inverse the subcarrier must carry
        stepped = 1'b0;
        promoted = 1'b0;
        if (!is_base(tag, sc)) begin
          if (!step_outcome.exists(key(tag, sc))) begin
            $fatal(1, "SME got tag %0d sc %0d, which never went to the step engine", tag, sc);
          end
          stepped  = step_outcome[key(tag, sc)];
          promoted = !stepped;
        end
        flags = x_flags(current.info);
        want_info.gram = current.info;
        want_info.inv_exp = stepped ? step_exp_of(current.info) : KtShiftW'(flags[7:0]);
        want_info.loaded = stepped ? 1'b0 : flags[8];
        want_info.failed = stepped ? 1'b0 : flags[9];
        want_info.promoted = promoted;
        want_info.step_err = stepped ? step_err_of(current.info) : '0;
        if (sme.info != want_info) begin
          $fatal(1, "SME info mismatch on tag %0d sc %0d row %0d (promoted %0d, want %0d)", tag, sc,
                 sme_row, sme.info.promoted, promoted);
        end
        if (sme.is_mf != (sme_row >= layers) ||
            int'(sme.row) != ((sme_row >= layers) ? sme_row - layers : sme_row) ||
            sme.last != (sme_row == layers + KtSymbols - 1)) begin
          $fatal(1, "SME row framing: is_mf %0d row %0d last %0d at position %0d of U %0d",
                 sme.is_mf, sme.row, sme.last, sme_row, layers);
        end
        for (int j = 0; j < N; j++) begin
          if (sme_row >= layers) begin
            want[j] = current.rows[sme_row][j];
          end else if (stepped) begin
            want[j] = step_value(current.rows[sme_row], sme_row, j);
          end else begin
            want[j] = x_value(current.rows[sme_row], sme_row, j);
          end
        end
        if (sme.data != want) begin
          $fatal(1, "SME data mismatch on tag %0d sc %0d row %0d", tag, sc, sme_row);
        end
        rows_checked++;
        sme_row++;
        if (sme.last) begin
          in_sc = 1'b0;
          delivered++;
          if (promoted) delivered_promoted++;
          if (stepped) delivered_stepped++;
        end
      end
      sme_ready_q <= !sme_hold && $urandom_range(99, 0) < sme_ready_percent;
    end
  end

  // BUSY CHECK
  // A subcarrier is held by the scheduler from its first accepted row until its last row leaves.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < KtTags; t++) begin
        bit held;
        held = 1'b0;
        for (int n = next_expected; n < sent.size(); n++) begin
          if (int'(sent[n].info.flags.tag) == t && !ctx.abort[t]) held = 1'b1;
        end
        if (in_sc && int'(current.info.flags.tag) == t) held = 1'b1;
        if (held && !busy_tag[t]) begin
          $fatal(1, "busy_tag[%0d] low with a subcarrier of the job inside", t);
        end
      end
    end
  end

  // Once everything has left, no inverse-store entry may stay reserved.
  task automatic wait_idle();
    int guard = 0;
    while (next_expected < sent.size() || in_sc) begin
      @(posedge clk);
      guard++;
      if (guard > 200_000) $fatal(1, "scheduler did not drain");
    end
    repeat (5) @(posedge clk);
    if (busy_tag != '0) $fatal(1, "busy_tag %b after the window drained", busy_tag);
    if (u_dut.entry_used != '0) begin
      $fatal(1, "inverse-store entries %b still reserved after the window drained",
             u_dut.entry_used);
    end
    if (step_queue.size() != 0 || running.size() != 0) begin
      $fatal(1, "engines still hold requests after the window drained");
    end
    #1;
  endtask

  // FULL WINDOW
  // With the SME held off, the window must take its full number of subcarriers before the
  // Gram side stalls, and everything must come out intact once the SME resumes.
  task automatic full_window(int tag, int layers, int expect_slots);
    int start = complete_sc;
    int filled;
    int jobs = (expect_slots + 4 + KtScPerRb - 1) / KtScPerRb;
    sme_hold = 1'b1;
    gram_gap_percent = 0;
    fork
      begin
        for (int n = 0; n < jobs * KtScPerRb; n++) begin
          send_sc(make_sc(tag, layers));
        end
      end
      begin
        int last_rows = -1;
        int still = 0;
        while (still < StallCycles) begin
          @(posedge clk);
          still = (accepted_rows == last_rows) ? still + 1 : 0;
          last_rows = accepted_rows;
        end
        filled = complete_sc - start;
        $display("tb_sched: window full at U = %0d, mode %0d, after %0d subcarriers (%0d slots)",
                 layers, job_mode[tag], filled, expect_slots);
        if (filled < expect_slots) begin
          $fatal(1, "window took only %0d subcarriers of %0d layers", filled, layers);
        end
        if (u_dut.slot_count != 7'(expect_slots) && layers <= 8) begin
          $fatal(1, "window holds %0d slots at U = %0d", u_dut.slot_count, layers);
        end
        sme_hold = 1'b0;
      end
    join
    gram_gap_percent = 25;
    wait_idle();
  endtask

  // FULL PROMOTION
  // Every step fails, so every subcarrier of a full window waits on its own Cholesky inverse
  // behind the step engine. The window must fill, every entry must be taken, and all of it must
  // drain once the SME resumes.
  task automatic full_promotion(kt_mode_e mode, int layers, int expect_slots);
    int promoted_before = delivered_promoted;
    int expect_promoted;
    int sent_before = sent.size();
    int entries_full = 0;
    start_job(3, mode, 12, 2);
    step_fail_all = 1'b1;
    fork
      full_window(3, layers, expect_slots);
      begin
        while (sme_hold == 1'b0) @(posedge clk);
        while (sme_hold == 1'b1) begin
          @(posedge clk);
          if (u_dut.entry_used == '1) entries_full++;
        end
      end
    join
    step_fail_all = 1'b0;
    expect_promoted = sent.size() - sent_before;
    if (mode == KT_MODE_ADAPTIVE) expect_promoted -= expect_promoted / 12;
    $display("tb_sched: full promotion, mode %0d, U = %0d: %0d promoted, entries full %0d cycles",
             mode, layers, delivered_promoted - promoted_before, entries_full);
    if (delivered_promoted - promoted_before != expect_promoted) begin
      $fatal(1, "%0d subcarriers promoted, %0d expected", delivered_promoted - promoted_before,
             expect_promoted);
    end
    if (entries_full == 0) $fatal(1, "the inverse store never filled with promotions");
  endtask

  // ABORT
  // A job is aborted while its subcarriers fill the window and wait on the engines. The next job
  // must come out complete and in order, and the aborted job must leave the scheduler.
  task automatic abort_job(kt_mode_e mode, int spacing, int layers_fixed);
    int aborted_at;
    int start = complete_sc;
    start_job(1, mode, spacing, 3);
    start_job(2, mode, spacing, 1);
    fork
      begin
        for (int n = 0; n < AbortSubcarriers; n++) begin
          send_sc(make_sc(1, layers_fixed > 0 ? layers_fixed : $urandom_range(N, 1)));
        end
        for (int n = 0; n < AbortSubcarriers; n++) begin
          send_sc(make_sc(2, layers_fixed > 0 ? layers_fixed : $urandom_range(N, 1)));
        end
      end
      begin
        while (complete_sc < start + AbortSubcarriers / 2 + 5) @(posedge clk);
        @(posedge clk);
        ctx.abort[1] = 1'b1;
        stop_tag = 1;
        aborted_at = int'(cycle);
        while (busy_tag[1]) begin
          @(posedge clk);
          if (int'(cycle) - aborted_at > DrainBound) begin
            $fatal(1, "aborted job still busy after %0d cycles", DrainBound);
          end
        end
        $display("tb_sched: aborted job (mode %0d) left %0d cycles after the abort", mode,
                 int'(cycle) - aborted_at);
      end
    join
    wait_idle();
    ctx.abort[1] = 1'b0;
    stop_tag = -1;
  endtask

  // ADAPTIVE AND APPROXIMATE JOBS
  // Whole RBs of one layer count per job, each tag in turn, with a share of steps failing.
  task automatic mode_jobs(kt_mode_e mode, int fail_percent, int rbs);
    int stepped_before = delivered_stepped;
    int promoted_before = delivered_promoted;
    int spacings[6] = '{1, 2, 3, 4, 6, 12};
    step_fail_percent = fail_percent;
    for (int t = 0; t < KtTags; t++) begin
      int layers = $urandom_range(N, 1);
      start_job(t, mode, spacings[$urandom_range(5, 0)], $urandom_range(3, 1));
      for (int n = 0; n < rbs * KtScPerRb; n++) begin
        send_sc(make_sc(t, layers));
      end
    end
    wait_idle();
    step_fail_percent = 0;
    $display("tb_sched: mode %0d, %0d%% failing: %0d stepped, %0d promoted", mode, fail_percent,
             delivered_stepped - stepped_before, delivered_promoted - promoted_before);
    if (delivered_stepped == stepped_before && fail_percent < 100) begin
      $fatal(1, "no step passed");
    end
    if (delivered_promoted == promoted_before && fail_percent > 0) begin
      $fatal(1, "no step was promoted");
    end
  endtask

  // SEQUENCE
  int promoted_before;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    #1;

    for (int n = 0; n < RandomSubcarriers; n++) begin
      send_sc(make_sc(n * KtTags / RandomSubcarriers, $urandom_range(N, 1)));
    end
    wait_idle();
    $display("tb_sched: %0d subcarriers of random size in order", delivered);

    full_window(0, 8, 64);
    full_window(0, 16, 32);
    full_window(0, 3, 64);

    mode_jobs(KT_MODE_ADAPTIVE, 30, 6);
    mode_jobs(KT_MODE_APPROX, 30, 6);
    mode_jobs(KT_MODE_ADAPTIVE, 0, 4);

    full_promotion(KT_MODE_APPROX, 8, 64);
    full_promotion(KT_MODE_APPROX, 16, 32);
    full_promotion(KT_MODE_ADAPTIVE, 8, 64);
    full_promotion(KT_MODE_ADAPTIVE, 16, 32);

    // a FAILED base promotes its whole group
    failed_base_fails = 0;
    promoted_before = delivered_promoted;
    chol_fails_all[0] = 1'b1;
    start_job(0, KT_MODE_ADAPTIVE, 6, 1);
    for (int n = 0; n < 2 * KtScPerRb; n++) send_sc(make_sc(0, 5));
    wait_idle();
    chol_fails_all[0] = 1'b0;
    $display("tb_sched: %0d steps failed on a FAILED base", failed_base_fails);
    if (failed_base_fails != 20 || delivered_promoted - promoted_before != 20) begin
      $fatal(1, "FAILED bases gave %0d failing steps and %0d promotions, 20 expected",
             failed_base_fails, delivered_promoted - promoted_before);
    end

    max_latency = 1500;
    abort_job(KT_MODE_EXACT, 1, 0);
    step_fail_percent = 40;
    abort_job(KT_MODE_ADAPTIVE, 12, 6);
    abort_job(KT_MODE_APPROX, 1, 16);
    step_fail_percent = 0;

    $display(
        "tb_sched: %0d subcarriers delivered, %0d rows checked, %0d of aborted jobs dropped",
        delivered, rows_checked, skipped_aborted);
    $display("tb_sched: %0d inverses requested, %0d returned", chol_requests, chol_responses);
    $display("tb_sched: %0d steps requested, %0d passed, %0d failed", step_requests, step_passes,
             step_fails);
    if (skipped_aborted == 0) $fatal(1, "no subcarrier of an aborted job was dropped");
    $display("tb_sched: PASS");
    $finish;
  end

endmodule

