// Testbench of kt_dfts_pass with a scratch memory of random latency and order, against the arithmetic note.
module tb_dfts_pass;
  import kt_pkg::*;

  localparam int WatchdogCycles = 3_000_000;
  localparam int Slots = 32;
  localparam int BeatBytes = KtSmpDataW / 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KtTags-1:0] busy_tag;
  int cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "dfts_pass: cycle watchdog at %0d cycles", cycle);
    end
  end

  kt_ctx_if ctx ();
  kt_re_if tap ();
  kt_llr_if llr_tap ();
  kt_dfts_if link ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd ();
  kt_re_if out ();
  kt_hold_if hold ();

  kt_dfts_pass #(
      .Slots(Slots)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.user),
      .tap     (tap.mon),
      .llr_tap (llr_tap.mon),
      .link    (link.pass),
      .rd      (rd.client),
      .out     (out.src),
      .hold    (hold.pass),
      .busy_tag(busy_tag)
  );

  task automatic error(string text);
    errors++;
    $display("[tb] ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "dfts_pass: too many errors");
  endtask

  always @(posedge clk) begin
    if (rst_n && $isunknown({busy_tag, hold.done_valid, rd.req_valid})) begin
      error($sformatf("control output unknown: busy_tag %b done %b read %b", busy_tag,
                      hold.done_valid, rd.req_valid));
    end
  end

  // REFERENCE
  // Written from the transform-pass and gain sections of the arithmetic note.
  function automatic int nbits(longint value);
    int n = 0;
    while (value > 0) begin
      n++;
      value >>= 1;
    end
    return n;
  endfunction

  function automatic longint recip(longint x);
    longint i = (x % (1 << 17)) >> 10;
    longint y0 = longint'($floor(262144.0 / (1.0 + (real'(i) + 0.5) / 128.0) + 0.5));
    longint w;
    longint u;
    longint r;
    if (y0 > 262143) y0 = 262143;
    w = (x * y0) >> 17;
    u = (1 << 19) - w;
    if (u < 0) u = 0;
    r = (y0 * u) >> 18;
    return (r > 262143) ? 262143 : r;
  endfunction

  function automatic longint rnd(longint x, int s);
    if (s > 0) return (x + (longint'(1) << (s - 1))) >>> s;
    return x <<< (-s);
  endfunction

  typedef struct {
    int mu;
    int rho;
    int scale;
    int shift;
  } layer_ref_t;

  function automatic layer_ref_t layer_ref(longint sum, int rb_count, int modulation, int llr_scale);
    layer_ref_t r;
    longint nu;
    longint g;
    longint c;
    longint rho;
    int ge;
    int q;
    int nc;
    int t;
    longint weight[4] = '{131072, 26214, 6242, 1542};
    r.mu = int'((sum + 6 * rb_count) / (12 * rb_count));
    nu = 65536 - r.mu;
    if (nu == 0) begin
      g = 1 << 17;
      ge = 32;
    end else begin
      longint pn;
      q = nbits(nu);
      pn = (q >= 18) ? nu >> (q - 18) : nu << (18 - q);
      g = recip(pn);
      ge = -1 - q;
    end
    rho = rnd(g, -ge - 4) - 16;
    if (rho < 0) rho = 0;
    if (rho > (1 << 20) - 1) rho = (1 << 20) - 1;
    r.rho = int'(rho);
    c = g * weight[modulation] * longint'(llr_scale);
    nc = nbits(c);
    if (nc > 16) begin
      r.scale = int'(c >> (nc - 16));
      t = nc - 16;
    end else begin
      r.scale = int'(c);
      t = 0;
    end
    r.shift = 54 - t - ge;
    return r;
  endfunction

  // JOB
  typedef struct {
    int tag;
    int layers;
    int rb_count;
    logic [15:0] dfts;  // DFT-s-OFDM layers below U
    logic [15:0] dfts_field;  // as in the descriptor, with bits at and above U
    longint base;
    int modulation[KtMaxLayers];
    int llr_scale;
    int abort_mid;  // 1 while rows are read, 2 once beats are out
    real min_rate;  // points per cycle into the IDFT
  } job_t;

  job_t job;
  logic [31:0] scratch[longint];
  longint sums[KtMaxLayers];
  bit erased[KtMaxLayers][KtSymbols];
  layer_ref_t expect_layer[KtMaxLayers];
  bit sinr_seen[KtMaxLayers];
  int beats_seen;
  bit last_seen;

  localparam int Lengths[53] = '{1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 15, 16, 18, 20, 24, 25, 27, 30, 32,
      36, 40, 45, 48, 50, 54, 60, 64, 72, 75, 80, 81, 90, 96, 100, 108, 120, 125, 128, 135, 144, 150,
      160, 162, 180, 192, 200, 216, 225, 240, 243, 250, 256, 270};

  function automatic longint point_addr(int layer, int symbol, int k);
    return (job.base & ~longint'(63)) + 576 * job.rb_count * layer + 4 * (12 * job.rb_count * symbol + k);
  endfunction

  function automatic logic [31:0] scratch_word(longint addr);
    if (!scratch.exists(addr)) scratch[addr] = $urandom;
    return scratch[addr];
  endfunction

  // SCRATCH MEMORY
  // Requests are served in random order, one beat per cycle, after a random latency.
  typedef struct {
    longint addr;
    int beats;
    kt_rd_route_t route;
    int due;
  } request_t;

  request_t pending[$];
  int ready_percent = 70;

  always @(posedge clk) begin
    rd.req_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && rd.req_valid === 1'b1 && rd.req_ready) begin
      request_t r;
      if ($isunknown({rd.req_addr, rd.req_beats, rd.req_route})) error("read request unknown");
      r.addr = longint'(rd.req_addr);
      r.beats = int'(rd.req_beats);
      r.route = rd.req_route;
      r.due = cycle + $urandom_range(20, 200);
      if (rd.req_route.tag !== KtTagW'(job.tag)) error("read of another tag");
      pending.push_back(r);
    end
  end

  int serving = -1;

  always @(posedge clk) begin
    logic rsp_valid;
    rsp_valid = 1'b0;
    if (serving < 0 && pending.size() != 0) begin
      int pick;
      pick = $urandom_range(0, pending.size() - 1);
      if (pending[pick].due <= cycle) serving = pick;
    end
    // reads of an aborted job are dropped, as the DMA does
    if (serving >= 0 && ctx.abort[pending[serving].route.tag]) begin
      pending.delete(serving);
      serving = -1;
    end
    if (serving >= 0 && $urandom_range(0, 9) != 0) begin
      logic [KtSmpDataW-1:0] data;
      for (int w = 0; w < BeatBytes / 4; w++) begin
        data[32*w+:32] = scratch_word(pending[serving].addr + 4 * w);
      end
      rsp_valid = 1'b1;
      rd.rsp_data <= data;
      rd.rsp_route <= pending[serving].route;
      pending[serving].route.beat++;
      pending[serving].addr += BeatBytes;
      pending[serving].beats--;
      if (pending[serving].beats == 0) begin
        pending.delete(serving);
        serving = -1;
      end
    end
    rd.rsp_valid <= rsp_valid;
  end

  // FEED MONITOR
  // The points that enter the IDFT must be the scratch rows in pass order.
  int feed_layer;
  int feed_symbol;
  int feed_k;
  bit feed_done;
  int feed_points;
  int feed_first;
  int feed_last_cycle;

  function automatic void feed_next_row();
    feed_symbol++;
    if (feed_symbol == KtSymbols) begin
      feed_symbol = 0;
      do begin
        feed_layer++;
      end while (feed_layer < KtMaxLayers && !job.dfts[feed_layer]);
      if (feed_layer >= job.layers) feed_done = 1;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && $isunknown({u_dut.feed.valid, u_dut.feed.ready})) error("IDFT input handshake unknown");
    if (rst_n && u_dut.feed.valid === 1'b1 && u_dut.feed.ready === 1'b1 && !ctx.abort[job.tag]) begin
      logic [31:0] want;
      if (feed_done) begin
        error("IDFT input after the last row");
      end else begin
        want = scratch_word(point_addr(feed_layer, feed_symbol, feed_k));
        if (feed_points == 0) feed_first = cycle;
        feed_points++;
        feed_last_cycle = cycle;
        if ({u_dut.feed.im, u_dut.feed.re} !== want) begin
          error($sformatf("IDFT input layer %0d symbol %0d point %0d: %h, want %h", feed_layer,
                          feed_symbol, feed_k, {u_dut.feed.im, u_dut.feed.re}, want));
        end
        if (u_dut.feed.last !== (feed_k == 12 * job.rb_count - 1)) error("IDFT input last misplaced");
        feed_k++;
        if (feed_k == 12 * job.rb_count) begin
          feed_k = 0;
          feed_next_row();
        end
      end
    end
  end

  // IDFT OUTPUT MONITOR
  logic [31:0] results[$];

  always @(posedge clk) begin
    if (rst_n && $isunknown({u_dut.result.valid, u_dut.result.ready})) begin
      error("IDFT output handshake unknown");
    end
    if (rst_n && u_dut.result.valid === 1'b1 && u_dut.result.ready === 1'b1) begin
      if ($isunknown(u_dut.result.tag)) error("IDFT output tag unknown");
      else if (!ctx.abort[u_dut.result.tag]) results.push_back({u_dut.result.im, u_dut.result.re});
    end
  end

  // SINR PULSES
  always @(posedge clk) begin
    if (rst_n && $isunknown(link.sinr_valid)) error("SINR valid unknown");
    if (rst_n && link.sinr_valid === 1'b1) begin
      int l;
      if ($isunknown({link.sinr_tag, link.sinr_layer, link.sinr_rho})) error("SINR pulse unknown");
      l = int'(link.sinr_layer);
      if (link.sinr_tag !== KtTagW'(job.tag)) error("SINR pulse of another tag");
      if (!job.dfts[l] || l >= job.layers) error($sformatf("SINR pulse of layer %0d", l));
      if (sinr_seen[l]) error($sformatf("second SINR pulse of layer %0d", l));
      if (beats_seen != 0) error("SINR pulse after a transform beat");
      if (link.sinr_rho !== KtRhoW'(expect_layer[l].rho)) begin
        error($sformatf("rho_bar of layer %0d: %0d, want %0d", l, link.sinr_rho,
                        expect_layer[l].rho));
      end
      sinr_seen[l] = 1;
    end
  end

  // TRANSFORM BEATS
  int out_ready_percent = 80;
  int beat_layer;
  int beat_symbol;
  int beat_n;

  always @(posedge clk) begin
    out.ready <= ($urandom_range(0, 99) < out_ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && $isunknown(out.valid)) error("beat valid unknown");
    if (rst_n && out.valid === 1'b1 && $isunknown(out.tag)) error("beat tag unknown");
    if (rst_n && out.valid === 1'b1 && out.ready && !$isunknown(out.tag) && !ctx.abort[out.tag]) begin
      bit last_beat;
      beats_seen++;
      if ($isunknown({out.sc, out.symbol, out.job_last, out.transform, out.lane})) begin
        error("beat with unknown bits");
      end
      last_beat = (beat_n + 4 == 12 * job.rb_count) && beat_symbol == KtSymbols - 1 &&
          (job.dfts >> (beat_layer + 1)) == 0;
      if (out.transform !== 1'b1) error("beat without transform");
      if (out.tag !== KtTagW'(job.tag)) error("beat of another tag");
      if (out.symbol !== KtSymbolW'(beat_symbol) || out.sc !== KtScW'(beat_n)) begin
        error($sformatf("beat symbol %0d sc %0d, want %0d %0d", out.symbol, out.sc, beat_symbol,
                        beat_n));
      end
      if (out.job_last !== last_beat) error("job_last misplaced");
      if (!sinr_seen[beat_layer]) error("beat before the SINR pulse of its layer");
      for (int k = 0; k < KtLanesPerBeat; k++) begin
        logic [31:0] want;
        if (results.size() == 0) begin
          error($sformatf("lane %0d without an IDFT output", k));
          want = '0;
        end else begin
          want = results.pop_front();
        end
        if (out.lane[k].valid !== 1'b1 || out.lane[k].layer !== KtLayerW'(beat_layer)) begin
          error($sformatf("lane %0d layer %0d, want %0d", k, out.lane[k].layer, beat_layer));
        end
        if (out.lane[k].x !== want) error($sformatf("lane %0d x %h, want %h", k, out.lane[k].x, want));
        if (out.lane[k].modulation !== kt_mod_e'(job.modulation[beat_layer])) error("lane modulation");
        if (out.lane[k].erase !== erased[beat_layer][beat_symbol]) begin
          error($sformatf("erase of layer %0d symbol %0d", beat_layer, beat_symbol));
        end
        if (out.lane[k].mu !== KtMuW'(expect_layer[beat_layer].mu) ||
            out.lane[k].scale !== KtScaleW'(expect_layer[beat_layer].scale) ||
            out.lane[k].shift !== KtShiftW'(expect_layer[beat_layer].shift)) begin
          error($sformatf("layer %0d mu %0d scale %0d shift %0d, want %0d %0d %0d", beat_layer,
                          out.lane[k].mu, out.lane[k].scale, int'(out.lane[k].shift),
                          expect_layer[beat_layer].mu, expect_layer[beat_layer].scale,
                          expect_layer[beat_layer].shift));
        end
      end
      beat_n += 4;
      if (beat_n == 12 * job.rb_count) begin
        beat_n = 0;
        beat_symbol++;
        if (beat_symbol == KtSymbols) begin
          beat_symbol = 0;
          do begin
            beat_layer++;
          end while (beat_layer < KtMaxLayers && !job.dfts[beat_layer]);
        end
      end
      if (last_beat) last_seen = 1;
    end
  end

  // JOB SEQUENCE
  // Every driven signal is written at most once per clock edge. The Verilator
  // release in use keeps the first of two nonblocking writes that a suspended
  // process makes to one variable in one time step, where the language keeps
  // the last, and a valid lowered after one beat then hid the next beat.
  task automatic set_context();
    kt_ctx_t c = '0;
    c.layers = 5'(job.layers);
    c.rb_count = KtRbW'(job.rb_count);
    c.dfts = job.dfts_field;
    c.llr_scale = 16'(job.llr_scale);
    c.scratch_addr = KtAddrW'(job.base);
    for (int l = 0; l < KtMaxLayers; l++) c.modulation[l] = 2'(job.modulation[l]);
    ctx.ctx[job.tag] <= c;
    ctx.valid[job.tag] <= 1'b1;
    @(posedge clk);
  endtask

  function automatic int draw_mu();
    case ($urandom_range(0, 9))
      0: return 0;
      1: return 65536;
      2: return 65535;
      default: return $urandom_range(0, 65536);
    endcase
  endfunction

  task automatic send_tap(int symbol, int group, int sc, ref int mu[KtMaxLayers],
                          ref bit erase[KtMaxLayers]);
    tap.tag <= KtTagW'(job.tag);
    tap.sc <= KtScW'(sc);
    tap.symbol <= KtSymbolW'(symbol);
    tap.job_last <= 1'b0;
    tap.transform <= 1'b0;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      int l = 4 * group + k;
      kt_re_lane_t lane = '0;
      if (l < job.layers) begin
        lane.valid = 1'b1;
        lane.layer = KtLayerW'(l);
        lane.mu = KtMuW'(mu[l]);
        lane.erase = erase[l];
      end
      tap.lane[k] <= lane;
    end
    tap.valid <= 1'b1;
    tap.ready <= 1'b1;
    @(posedge clk);
    if ($urandom_range(0, 3) == 0) begin
      tap.valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic run_job(job_t j);
    int groups;
    int length;
    @(posedge clk);
    job = j;
    length = 12 * job.rb_count;
    groups = (job.layers + 3) / 4;
    set_context();
    foreach (sums[l]) sums[l] = 0;
    foreach (erased[l, t]) erased[l][t] = 0;
    foreach (sinr_seen[l]) sinr_seen[l] = 0;
    beats_seen = 0;
    last_seen = 0;
    results.delete();
    feed_layer = 0;
    while (!job.dfts[feed_layer]) feed_layer++;
    feed_symbol = 0;
    feed_k = 0;
    feed_done = 0;
    feed_points = 0;
    beat_layer = feed_layer;
    beat_symbol = 0;
    beat_n = 0;

    // retirement beats: every symbol-0 beat, and beats of other symbols now and then
    for (int sc = 0; sc < length; sc++) begin
      for (int symbol = 0; symbol < KtSymbols; symbol++) begin
        if (symbol != 0 && $urandom_range(0, 15) != 0) continue;
        for (int g = 0; g < groups; g++) begin
          int mu[KtMaxLayers];
          bit erase[KtMaxLayers];
          for (int k = 0; k < KtLanesPerBeat; k++) begin
            int l = 4 * g + k;
            mu[l] = draw_mu();
            erase[l] = ($urandom_range(0, 4 * length) == 0);
            if (l < job.layers && job.dfts[l]) begin
              if (symbol == 0) sums[l] += mu[l];
              if (erase[l]) erased[l][symbol] = 1;
            end
          end
          send_tap(symbol, g, sc, mu, erase);
        end
      end
    end
    tap.valid <= 1'b0;
    for (int l = 0; l < KtMaxLayers; l++) begin
      expect_layer[l] = layer_ref(sums[l], job.rb_count, job.modulation[l], job.llr_scale);
    end

    // fence, then wait for the last beat or the abort
    repeat ($urandom_range(1, 50)) @(posedge clk);
    link.fence_valid <= 1'b1;
    link.fence_tag <= KtTagW'(job.tag);
    @(posedge clk);
    link.fence_valid <= 1'b0;
    if (job.abort_mid) begin
      if (job.abort_mid == 2) wait (beats_seen > 10);
      else wait (feed_layer > 0 || feed_symbol > 1);
      repeat ($urandom_range(0, 300)) @(posedge clk);
      ctx.abort[job.tag] <= 1'b1;
      @(posedge clk);
      while (busy_tag[job.tag] !== 1'b0) @(posedge clk);
      repeat (20) @(posedge clk);
      if (out.valid !== 1'b0 && out.tag === KtTagW'(job.tag)) error("beat offered after the aborted pass");
      ctx.abort[job.tag] <= 1'b0;
      ctx.valid[job.tag] <= 1'b0;
      $display("[tb] job tag %0d N %0d aborted after %0d beats", job.tag, job.rb_count, beats_seen);
      return;
    end
    wait (last_seen);
    for (int l = 0; l < job.layers; l++) begin
      if (job.dfts[l] && !sinr_seen[l]) error($sformatf("no SINR pulse for layer %0d", l));
    end
    if (!feed_done) error("IDFT input ended early");
    begin
      real rate = real'(feed_points) / real'(feed_last_cycle - feed_first + 1);
      $display("[tb] %0d points into the IDFT at %0.3f per cycle", feed_points, rate);
      if (rate < job.min_rate) error($sformatf("rate %0.3f below %0.2f", rate, job.min_rate));
    end

    // the last LLR reaches the packer
    repeat ($urandom_range(3, 30)) @(posedge clk);
    if (hold.done_valid !== 1'b0) error("pass done before its last LLR");
    llr_tap.valid <= 1'b1;
    llr_tap.ready <= 1'b1;
    llr_tap.transform <= 1'b1;
    llr_tap.job_last <= 1'b1;
    llr_tap.tag <= KtTagW'(job.tag);
    @(posedge clk);
    llr_tap.valid <= 1'b0;
    @(posedge clk);
    if (hold.done_valid !== 1'b1 || hold.done_tag !== KtTagW'(job.tag)) error("no done pulse");
    repeat (3) @(posedge clk);
    if (busy_tag !== '0) error($sformatf("busy_tag %b after the pass", busy_tag));
    ctx.valid[job.tag] <= 1'b0;
    $display("[tb] job tag %0d U %0d N %0d layers %h: %0d beats", job.tag, job.layers,
             job.rb_count, job.dfts, beats_seen);
  endtask

  function automatic job_t draw_job(int tag, int rb_count, int abort_mid);
    job_t j;
    j.tag = tag;
    j.rb_count = rb_count;
    j.layers = $urandom_range(1, (rb_count > 60) ? 2 : 8);
    do begin
      j.dfts_field = 16'($urandom);
      j.dfts = j.dfts_field & ~(16'hffff << j.layers);
    end while (j.dfts == 0);
    j.base = (longint'($urandom) << 6) + $urandom_range(0, 127);
    for (int l = 0; l < KtMaxLayers; l++) j.modulation[l] = $urandom_range(0, 3);
    j.llr_scale = $urandom_range(1, 65535);
    j.abort_mid = abort_mid;
    j.min_rate = 0.0;
    return j;
  endfunction

  initial begin
    int seed;
    int tag = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tap.valid = 1'b0;
    tap.ready = 1'b0;
    llr_tap.valid = 1'b0;
    llr_tap.ready = 1'b0;
    llr_tap.transform = 1'b0;
    llr_tap.job_last = 1'b0;
    llr_tap.tag = '0;
    llr_tap.sc = '0;
    llr_tap.symbol = '0;
    llr_tap.lane = '0;
    link.fence_valid = 1'b0;
    link.fence_tag = '0;
    rd.rsp_valid = 1'b0;
    ctx.ctx = '0;
    ctx.valid = '0;
    ctx.abort = '0;
    ctx.err = '0;
    ctx.halted = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // shortest lengths, where rows change every few points, then random ones
    foreach (Lengths[i]) begin
      if (i < 6) begin
        run_job(draw_job(tag, Lengths[i], 0));
        tag = (tag + 1) % KtTags;
      end
    end
    for (int n = 0; n < 10; n++) begin
      if (n % 3 == 1) begin
        ready_percent = 20;
        out_ready_percent = 30;
      end else begin
        ready_percent = 90;
        out_ready_percent = 95;
      end
      run_job(draw_job(tag, Lengths[$urandom_range(6, 40)], (n == 4) ? 1 : (n == 8) ? 2 : 0));
      tag = (tag + 1) % KtTags;
    end
    ready_percent = 90;
    out_ready_percent = 100;
    // one full-length row after another, with the memory nearly always ready
    begin
      job_t j = draw_job(tag, 270, 0);
      j.min_rate = 0.99;
      run_job(j);
    end

    if (errors != 0) $fatal(1, "tb_dfts_pass: FAIL with %0d errors", errors);
    $display("tb_dfts_pass: PASS");
    $finish;
  end

endmodule
