// Testbench of kt_bp_sched with a behavioral Cholesky engine of random latency.
module tb_sched;
  import kt_pkg::*;

  parameter int RandomSubcarriers = 600;
  parameter int AbortSubcarriers = 80;

  localparam int N = KtMaxLayers;
  localparam int WatchdogCycles = 600_000;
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
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme ();
  logic [KtTags-1:0] busy_tag;

  kt_bp_sched u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.user),
      .gram    (gram.dst),
      .chol_req(chol_req.src),
      .chol_rsp(chol_rsp.dst),
      .sme     (sme.src),
      .busy_tag(busy_tag)
  );

  // SUBCARRIERS
  typedef kt_cm18_t [N-1:0] row_t;

  typedef struct {
    kt_gram_info_t info;
    row_t          rows[N+KtSymbols];  // U rows of A', then 12 rows of Y
  } sc_t;

  sc_t sent[$];  // every subcarrier whose first row the scheduler accepted, in order
  int next_expected = 0;  // index into sent of the next subcarrier the SME must see
  int sc_counter[KtTags];

  initial begin
    ctx.ctx   = '0;
    ctx.valid = '1;
    ctx.abort = '0;
    ctx.err   = '0;
  end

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

  // the behavioral engine's answer, a fixed function of the request
  function automatic kt_cm18_t x_value(kt_cm18_t a, int row, int lane);
    kt_cm18_t x;
    x.i = a.q ^ KtMantW'(row * 977 + lane);
    x.q = a.i + KtMantW'(lane * 31 + 7);
    return x;
  endfunction

  function automatic logic [9:0] x_flags(kt_gram_info_t info);
    return 10'({info.flags.sc, info.flags.tag} * 37 + 11);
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
    for (int r = 0; r < layers + KtSymbols; r++) begin
      if (stop_tag == int'(sc.info.flags.tag)) begin
        break;
      end
      while ($urandom_range(
          99, 0
      ) < gram_gap_percent) begin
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
        sent.push_back(sc);
      end
    end
    gram.valid = 1'b0;
    complete_sc++;
    sc_counter[int'(sc.info.flags.tag)]++;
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

  // SME SINK AND ORDER CHECK
  int   sme_ready_percent = 70;
  bit   sme_hold = 1'b0;
  logic sme_ready_q;
  int   sme_row = 0;
  int   delivered = 0;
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
        logic [9:0] flags;
        row_t want;
        if (!in_sc) begin
          while (next_expected < sent.size() && !same_sc(
              sent[next_expected], sme.info
          ) && ctx.abort[sent[next_expected].info.flags.tag]) begin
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
        flags  = x_flags(current.info);
        if (sme.info.gram != current.info || sme.info.inv_exp != KtShiftW'(flags[7:0]) ||
            sme.info.loaded != flags[8] || sme.info.failed != flags[9] || sme.info.promoted) begin
          $fatal(1, "SME info mismatch on tag %0d sc %0d row %0d", current.info.flags.tag,
                 current.info.flags.sc, sme_row);
        end
        if (sme.is_mf != (sme_row >= layers) ||
            int'(sme.row) != ((sme_row >= layers) ? sme_row - layers : sme_row) ||
            sme.last != (sme_row == layers + KtSymbols - 1)) begin
          $fatal(1, "SME row framing: is_mf %0d row %0d last %0d at position %0d of U %0d",
                 sme.is_mf, sme.row, sme.last, sme_row, layers);
        end
        for (int j = 0; j < N; j++) begin
          want[j] = (sme_row < layers) ? x_value(current.rows[sme_row], sme_row, j) :
              current.rows[sme_row][j];
        end
        if (sme.data != want) begin
          $fatal(1, "SME data mismatch on tag %0d sc %0d row %0d", current.info.flags.tag,
                 current.info.flags.sc, sme_row);
        end
        rows_checked++;
        sme_row++;
        if (sme.last) begin
          in_sc = 1'b0;
          delivered++;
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

  task automatic wait_idle();
    int guard = 0;
    while (next_expected < sent.size() || in_sc) begin
      @(posedge clk);
      guard++;
      if (guard > 200_000) $fatal(1, "scheduler did not drain");
    end
    repeat (5) @(posedge clk);
    if (busy_tag != '0) $fatal(1, "busy_tag %b after the window drained", busy_tag);
    #1;
  endtask

  // FULL WINDOW
  // With the SME held off, the window must take its full number of subcarriers before the
  // Gram side stalls, and everything must come out intact once the SME resumes.
  task automatic full_window(int layers, int expect_slots);
    int start = complete_sc;
    int filled;
    sme_hold = 1'b1;
    gram_gap_percent = 0;
    fork
      begin
        for (int n = 0; n < expect_slots + 4; n++) begin
          send_sc(make_sc(0, layers));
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
        $display("tb_sched: window full at U = %0d after %0d subcarriers (%0d slots required)",
                 layers, filled, expect_slots);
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

  // ABORT
  // Job 1 is aborted while its subcarriers fill the window and wait on the engine. Job 2 follows
  // and must come out complete and in order, and job 1 must leave the scheduler.
  task automatic abort_job();
    int aborted_at;
    int start = complete_sc;
    fork
      begin
        for (int n = 0; n < AbortSubcarriers; n++) begin
          send_sc(make_sc(1, $urandom_range(N, 1)));
        end
        for (int n = 0; n < AbortSubcarriers; n++) begin
          send_sc(make_sc(2, $urandom_range(N, 1)));
        end
      end
      begin
        while (complete_sc < start + AbortSubcarriers / 2) @(posedge clk);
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
        $display(
            "tb_sched: aborted job left the scheduler %0d cycles after the abort, %0d responses still due",
            int'(cycle) - aborted_at, running.size());
      end
    join
    wait_idle();
    ctx.abort[1] = 1'b0;
    stop_tag = -1;
  endtask

  // SEQUENCE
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

    full_window(8, 64);
    full_window(16, 32);
    full_window(3, 64);

    max_latency = 1500;
    abort_job();

    $display(
        "tb_sched: %0d subcarriers delivered, %0d rows checked, %0d of the aborted job dropped",
        delivered, rows_checked, skipped_aborted);
    $display("tb_sched: %0d inverses requested, %0d returned", chol_requests, chol_responses);
    if (skipped_aborted == 0) $fatal(1, "no subcarrier of the aborted job was dropped");
    $display("tb_sched: PASS");
    $finish;
  end

endmodule
