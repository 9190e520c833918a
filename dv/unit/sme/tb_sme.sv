// Testbench of the equalization stream of kt_sme_top against a reference written from the arithmetic note.
module tb_sme;
  import kt_pkg::*;
`include "kt_model_dpi.svh"

  localparam int WatchdogCycles = 3_000_000;
  localparam int StallCycles = 3000;
  localparam int RandomJobs = 120;
  localparam int AbortRounds = 24;
  localparam int AcrossRounds = 12;
  localparam int RateSubcarriers = 40;
  localparam int BigW = 128;

  typedef logic signed [BigW-1:0] big_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KtTags-1:0] busy_tag;
  int cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "sme: cycle watchdog at %0d cycles", cycle);
    end
  end

  kt_ctx_if ctx ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) mat ();
  kt_re_if re ();
  kt_stat_if stat ();

  kt_step_if step_req ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) step_rsp ();

  // The step stream is idle here, tb_sme_step drives it.
  kt_sme_top u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.user),
      .mat     (mat.dst),
      .re      (re.src),
      .stat    (stat.src),
      .step_req(step_req.dst),
      .step_rsp(step_rsp.src),
      .busy_tag(busy_tag)
  );

  assign step_req.valid = 1'b0;
  assign step_req.info = '0;
  assign step_req.slot = '0;
  assign step_req.base = 1'b0;
  assign step_req.row = '0;
  assign step_req.last = 1'b0;
  assign step_req.data = '0;
  assign step_rsp.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && step_rsp.valid) begin
      $fatal(1, "sme: step response without a request");
    end
  end

  // REFERENCE ARITHMETIC
  function automatic int nbits(longint value);
    int n = 0;
    while (value > 0) begin
      n++;
      value = value >> 1;
    end
    return n;
  endfunction

  function automatic big_t rnd(big_t value, int shift);
    if (shift > 0) begin
      return (value + (big_t'(1) <<< (shift - 1))) >>> shift;
    end
    return value <<< (-shift);
  endfunction

  function automatic longint sat(big_t value, int n);
    big_t limit = (big_t'(1) <<< (n - 1)) - 1;
    if (value > limit) return longint'(limit);
    if (value < -limit) return -longint'(limit);
    return longint'(value);
  endfunction

  function automatic longint usat(big_t value, int n);
    big_t limit = (big_t'(1) <<< n) - 1;
    if (value > limit) return longint'(limit);
    if (value < 0) return 0;
    return longint'(value);
  endfunction

  function automatic int k_squared(int m);
    case (m)
      1: return 2;
      2: return 10;
      3: return 42;
      default: return 170;
    endcase
  endfunction

  // W_m = round(2^18 / K^2)
  function automatic longint weight(int m);
    return (2 * 262144 + k_squared(m)) / (2 * k_squared(m));
  endfunction

  // TRC[i] = min(2^18 - 1, floor(2^18 / (1 + (i + 0.5) / 128) + 0.5))
  function automatic longint recip_table(int index);
    longint value = (longint'(1) << 27) + 257 + 2 * index;
    value = value / (2 * (257 + 2 * longint'(index)));
    return (value > 262143) ? 262143 : value;
  endfunction

  function automatic longint recip(longint x);
    longint y0 = recip_table(int'((x % 131072) >> 10));
    longint w = (x * y0) >> 17;
    longint u = (longint'(1) << 19) - w;
    longint result;
    if (u < 0) u = 0;
    result = (y0 * u) >> 18;
    return (result > 262143) ? 262143 : result;
  endfunction

  // SUBCARRIERS AND JOBS
  typedef struct {
    kt_eq_info_t info;
    kt_cm18_t [KtMaxLayers-1:0][KtMaxLayers-1:0] x_mat;  // X[i][j]
    kt_cm18_t [KtSymbols-1:0][KtMaxLayers-1:0] y_mat;  // Y[t][j] = Y_jt
    int id;
  } subcarrier_t;

  typedef struct {
    kt_eq_info_t info;
    logic is_mf;
    logic [KtLayerW-1:0] row;
    logic last;
    kt_cm18_t [KtMaxLayers-1:0] data;
    int id;
    bit first;
  } row_t;

  typedef struct {
    logic [KtTagW-1:0] tag;
    logic [KtScW-1:0] sc;
    logic [KtSymbolW-1:0] symbol;
    logic job_last;
    kt_re_lane_t [KtLanesPerBeat-1:0] lane;
    int id;
    bit droppable;
  } beat_t;

  typedef struct {
    kt_sc_stat_t record;
    int id;
    bit droppable;
  } record_t;

  kt_ctx_t contexts[KtTags];
  logic [KtTags-1:0] abort_now = '0;
  row_t row_queue[$];
  beat_t beat_queue[$];
  record_t record_queue[$];
  int remaining[int];  // outputs still expected per subcarrier
  bit started[int];  // first row accepted
  int open_subcarriers[KtTags];
  int next_id = 0;
  int next_tag = 0;
  int checked_beats = 0;
  int checked_records = 0;
  int skipped = 0;
  int rounds_with_loss = 0;
  int last_progress = 0;
  bit exact_busy = 1'b1;

  // counts of conditions met, printed at the end
  int seen_mu_zero = 0;
  int seen_mu_full = 0;
  int seen_mu_mid = 0;
  int seen_rho_mid = 0;
  int seen_rho_full = 0;
  int seen_csh_outside = 0;
  int seen_cm_exact = 0;
  int seen_x_saturated = 0;
  int seen_x_mid = 0;
  int seen_loaded = 0;
  int seen_failed = 0;
  int seen_zero_column = 0;
  int seen_all_clipped = 0;
  int seen_step_error = 0;

  assign ctx.abort = abort_now;
  assign ctx.valid = '1;
  assign ctx.err = '0;
  assign ctx.halted = 1'b0;

  always_comb begin
    for (int t = 0; t < KtTags; t++) ctx.ctx[t] = contexts[t];
  end

  initial begin
    for (int t = 0; t < KtTags; t++) begin
      contexts[t] = '0;
      open_subcarriers[t] = 0;
    end
  end

  function automatic kt_cm18_t conj(kt_cm18_t value);
    kt_cm18_t result;
    result.i = value.i;
    result.q = -value.q;
    return result;
  endfunction

  // X_ij of the note: the upper triangle as given, the lower as its conjugate
  function automatic kt_cm18_t x_entry(subcarrier_t s, int i, int j);
    return (i <= j) ? s.x_mat[i][j] : conj(s.x_mat[j][i]);
  endfunction

  function automatic void expect_subcarrier(subcarrier_t s, kt_ctx_t c, bit droppable);
    kt_sc_flags_t flags = s.info.gram.flags;
    int layers = int'(flags.layers);
    int groups = (layers + 3) / 4;
    int xe = int'(s.info.inv_exp);
    longint mu16[KtMaxLayers];
    longint rho[KtMaxLayers];
    longint cm[KtMaxLayers];
    int csh[KtMaxLayers];
    record_t record;
    logic [KtMaxLayers-1:0] mask;
    logic [KtMaxLayers-1:0] zeros;
    bit every;

    // gain, SINR and LLR scale per layer
    for (int i = 0; i < layers; i++) begin
      int noise_exp = int'($signed(s.info.gram.noise_exp[i]));
      longint noise_term;
      int term_exp;
      longint p;
      longint g;
      int ge;
      longint scale_product;
      int nc;
      int truncated;
      int m = int'(c.modulation[i]) + 1;
      if (s.info.loaded) begin
        noise_term = longint'(rnd(big_t'(s.info.gram.noise[i]), -(noise_exp + 17))) + 512;
        term_exp   = -17;
      end else begin
        noise_term = longint'(s.info.gram.noise[i]);
        term_exp   = noise_exp;
      end
      p = noise_term * longint'(s.x_mat[i][i].i);
      if (p == 0 && s.info.failed) begin
        g = 0;
        ge = 0;
        mu16[i] = 0;
      end else if (p == 0) begin
        g = 1 << 17;
        ge = 32;
        mu16[i] = 65536;
      end else begin
        int q = nbits(p);
        longint nu16 = usat(rnd(big_t'(p), -(term_exp + xe + 16)), 62);
        longint normalized = (q >= 18) ? (p >> (q - 18)) : (p << (18 - q));
        if (nu16 > 65536) nu16 = 65536;
        mu16[i] = 65536 - nu16;
        g = recip(normalized);
        ge = -17 - q - term_exp - xe;
      end
      rho[i] = usat(rnd(big_t'(g), -ge - 4) - 16, KtRhoW);
      scale_product = g * weight(m) * longint'(c.llr_scale);
      nc = nbits(scale_product);
      if (nc > 16) begin
        cm[i] = scale_product >> (nc - 16);
        truncated = nc - 16;
      end else begin
        cm[i] = scale_product;
        truncated = 0;
      end
      csh[i] = 54 - truncated - ge;
      if (mu16[i] == 0) seen_mu_zero++;
      else if (mu16[i] == 65536) seen_mu_full++;
      else seen_mu_mid++;
      if (rho[i] > 0 && rho[i] < (1 << KtRhoW) - 1) seen_rho_mid++;
      if (rho[i] == (1 << KtRhoW) - 1) seen_rho_full++;
      if (csh[i] < 0 || csh[i] > 56) seen_csh_outside++;
      if (truncated == 0) seen_cm_exact++;
    end

    // The gain of a subcarrier with a step error comes from the bit-true model.
    if (s.info.step_err != '0) begin
      int x_words[512];
      int mf_words[384];
      int layer_exp[16];
      int noise[16];
      int noise_shift[16];
      int modulation[16];
      int eq[384];
      int model_mu16[16];
      int model_gain[16];
      int model_gain_exp[16];
      int model_rho[16];
      int model_scale[16];
      int model_shift[16];
      for (int i = 0; i < KtMaxLayers; i++) begin
        for (int j = 0; j < KtMaxLayers; j++) begin
          x_words[2*(16*i+j)] = int'(x_entry(s, i, j).i);
          x_words[2*(16*i+j)+1] = int'(x_entry(s, i, j).q);
        end
        layer_exp[i] = int'(s.info.gram.layer_exp[i]);
        noise[i] = int'(s.info.gram.noise[i]);
        noise_shift[i] = int'($signed(s.info.gram.noise_exp[i]));
        modulation[i] = int'(c.modulation[i]);
      end
      for (int t = 0; t < KtSymbols; t++) begin
        for (int j = 0; j < KtMaxLayers; j++) begin
          mf_words[2*(16*t+j)] = int'(s.y_mat[t][j].i);
          mf_words[2*(16*t+j)+1] = int'(s.y_mat[t][j].q);
        end
      end
      kt_model_sme_step(layers, x_words, xe, 0, 0, s.info.step_err, mf_words, layer_exp, noise,
                        noise_shift, int'(s.info.gram.mf_exp), int'(flags.exp_h),
                        int'(flags.exp_y), modulation, int'(c.llr_scale), eq, model_mu16,
                        model_gain, model_gain_exp, model_rho, model_scale, model_shift);
      for (int i = 0; i < layers; i++) begin
        mu16[i] = longint'(model_mu16[i]);
        rho[i] = longint'(model_rho[i]);
        cm[i] = longint'(model_scale[i]);
        csh[i] = model_shift[i];
      end
      seen_step_error++;
    end

    // equalized symbols, four layers per beat
    for (int t = 0; t < KtSymbols; t++) begin
      for (int g = 0; g < groups; g++) begin
        beat_t beat;
        beat.tag = flags.tag;
        beat.sc = flags.sc;
        beat.symbol = KtSymbolW'(t);
        beat.job_last = flags.job_last && t == KtSymbols - 1 && g == groups - 1;
        beat.id = s.id;
        beat.droppable = droppable;
        for (int k = 0; k < KtLanesPerBeat; k++) begin
          int i = 4 * g + k;
          beat.lane[k] = '0;
          if (i < layers) begin
            longint sum_i = 0;
            longint sum_q = 0;
            int shift = int'(s.info.gram.layer_exp[i]) + int'(flags.exp_y) - int'(flags.exp_h) - xe
                - int'(s.info.gram.mf_exp) - 12;
            for (int j = 0; j < layers; j++) begin
              kt_cm18_t a = x_entry(s, i, j);
              kt_cm18_t b = s.y_mat[t][j];
              sum_i += longint'(a.i) * longint'(b.i) - longint'(a.q) * longint'(b.q);
              sum_q += longint'(a.i) * longint'(b.q) + longint'(a.q) * longint'(b.i);
            end
            beat.lane[k].valid = 1'b1;
            beat.lane[k].layer = KtLayerW'(i);
            beat.lane[k].modulation = kt_mod_e'(c.modulation[i]);
            beat.lane[k].erase = flags.clip_channel || s.info.failed || flags.zero_column[i] ||
                flags.clip_sample[t];
            beat.lane[k].x.i = 16'(sat(rnd(big_t'(sum_i), shift), 16));
            beat.lane[k].x.q = 16'(sat(rnd(big_t'(sum_q), shift), 16));
            beat.lane[k].mu = KtMuW'(mu16[i]);
            beat.lane[k].scale = KtScaleW'(cm[i]);
            beat.lane[k].shift = KtShiftW'(csh[i]);
            if (beat.lane[k].x.i == 16'sd32767 || beat.lane[k].x.i == -16'sd32767)
              seen_x_saturated++;
            else if (beat.lane[k].x.i != 0) seen_x_mid++;
          end
        end
        beat_queue.push_back(beat);
      end
    end

    // fault entry and record
    for (int l = 0; l < KtMaxLayers; l++) mask[l] = (l < layers);
    zeros = flags.zero_column & mask;
    every = flags.clip_channel || s.info.loaded || s.info.failed || (&flags.clip_sample);
    record.id = s.id;
    record.droppable = droppable;
    record.record = '0;
    record.record.tag = flags.tag;
    record.record.sc = flags.sc;
    record.record.job_last = flags.job_last;
    record.record.fault[15:0] = zeros | (every ? mask : '0);
    record.record.fault[16] = |flags.clip_sample;
    record.record.fault[17] = flags.clip_channel;
    record.record.fault[18] = |zeros;
    record.record.fault[19] = s.info.loaded;
    record.record.fault[20] = s.info.failed;
    record.record.fault[21] = s.info.promoted;
    for (int l = 0; l < layers; l++) begin
      record.record.sinr_valid[l] = !(flags.clip_channel || s.info.failed || flags.zero_column[l]);
      record.record.rho[l] = KtRhoW'(rho[l]);
    end
    record.record.clipped_res = 4'($countones(flags.clip_sample));
    record_queue.push_back(record);
    remaining[s.id] = KtSymbols * groups + 1;
    started[s.id]   = 1'b0;
    if (s.info.loaded) seen_loaded++;
    if (s.info.failed) seen_failed++;
    if (zeros != '0) seen_zero_column++;
    if (&flags.clip_sample) seen_all_clipped++;
  endfunction

  // STIMULUS
  // style 0 mixes extremes, small, log-uniform and full-range values
  function automatic logic signed [KtMantW-1:0] pick_mantissa(int style);
    int kind = (style == 0) ? $urandom_range(9) : style + 1;
    case (kind)
      0: return 18'sd131071;
      1: return -18'sd131072;
      2:
      return KtMantW'($urandom_range(
          (1 << $urandom_range(17)) - 1
      )) * (($urandom_range(
          1
      ) == 1) ? 1 : -1);
      3: return KtMantW'($urandom_range(64)) - 18'sd32;
      default: return KtMantW'($urandom);
    endcase
  endfunction

  function automatic kt_cm18_t pick_complex(int style);
    kt_cm18_t value;
    value.i = pick_mantissa(style);
    value.q = pick_mantissa(style);
    return value;
  endfunction

  function automatic kt_ctx_t random_context(int layers);
    kt_ctx_t c = '0;
    c.layers = 5'(layers);
    case ($urandom_range(
        7
    ))
      0: c.llr_scale = 16'hffff;
      1: c.llr_scale = 16'd0;
      2: c.llr_scale = 16'd4096;
      default: c.llr_scale = 16'($urandom);
    endcase
    for (int l = 0; l < KtMaxLayers; l++) c.modulation[l] = 2'($urandom);
    return c;
  endfunction

  function automatic subcarrier_t random_subcarrier(int tag, int index, int layers, bit job_last);
    subcarrier_t s;
    kt_sc_flags_t flags;
    int style = $urandom_range(3);
    int target;
    s.info = '0;
    s.id = next_id++;
    flags = '0;
    flags.tag = KtTagW'(tag);
    flags.sc = KtScW'(index);
    flags.job_last = job_last;
    flags.layers = 5'(layers);
    flags.exp_h = KtBfpExpW'($urandom_range(14));
    flags.exp_y = KtBfpExpW'($urandom_range(14));
    flags.clip_channel = ($urandom_range(19) == 0);
    case ($urandom_range(
        9
    ))
      0: flags.clip_sample = '1;
      1, 2, 3: flags.clip_sample = KtSymbols'($urandom) & KtSymbols'($urandom);
      default: flags.clip_sample = '0;
    endcase
    for (int l = 0; l < layers; l++) flags.zero_column[l] = ($urandom_range(11) == 0);
    s.info.loaded   = ($urandom_range(7) == 0);
    s.info.failed   = s.info.loaded && ($urandom_range(2) == 0);
    s.info.promoted = ($urandom_range(15) == 0);
    s.info.inv_exp  = s.info.failed ? '0 : KtShiftW'($urandom_range(55)) - 8'sd50;
    // an inverse from a passing step carries b2 and is never loaded
    if (!s.info.loaded && $urandom_range(3) == 0) begin
      s.info.step_err = (KtStepErrW'($urandom) >> $urandom_range(31)) | KtStepErrW'(1);
    end
    // n'_i and ne_i as the Gram array derives them from nq < 2^(2 e_i)
    for (int l = 0; l < KtMaxLayers; l++) begin
      if (flags.zero_column[l]) begin
        s.info.gram.layer_exp[l] = '0;
        s.info.gram.noise[l] = KtNoiseW'(1 << 16);
        s.info.gram.noise_exp[l] = -KtShiftW'(17);
      end else begin
        int e = $urandom_range(20, 1);
        longint nq = 0;
        s.info.gram.layer_exp[l] = KtLayerExpW'(e);
        if ($urandom_range(5) != 0) begin
          int bits = $urandom_range(2 * e);
          nq = (longint'($urandom) << 32 | longint'($urandom)) & ((longint'(1) << bits) - 1);
        end
        if (nq == 0) begin
          s.info.gram.noise[l] = '0;
          s.info.gram.noise_exp[l] = '0;
        end else begin
          int scale = nbits(nq) - 17;
          longint mantissa = longint'(rnd(big_t'(nq), scale));
          s.info.gram.noise[l] = KtNoiseW'((mantissa > 131071) ? 131071 : mantissa);
          s.info.gram.noise_exp[l] = KtShiftW'(scale - 2 * e);
        end
      end
    end
    // F aims the rounding shift of layer 0 at a random point, mostly where
    // the symbols neither saturate nor vanish
    target = ($urandom_range(3) == 0) ? $urandom_range(60) - 18 : $urandom_range(30, 16);
    s.info.gram.mf_exp = KtShiftW'(int'(s.info.gram.layer_exp[0]) + int'(flags.exp_y) -
                                   int'(flags.exp_h) - int'(s.info.inv_exp) - 12 - target);
    s.info.gram.flags = flags;

    // Hermitian X with a non-negative real diagonal, and Y
    for (int i = 0; i < KtMaxLayers; i++) begin
      for (int j = 0; j < KtMaxLayers; j++) begin
        s.x_mat[i][j] = pick_complex(style);
      end
    end
    for (int i = 0; i < KtMaxLayers; i++) begin
      s.x_mat[i][i].q = '0;
      if (s.x_mat[i][i].i < 0) s.x_mat[i][i].i = -(s.x_mat[i][i].i + 1);
      for (int j = 0; j < i; j++) s.x_mat[i][j] = conj(s.x_mat[j][i]);
    end
    if (s.info.failed) s.x_mat = '0;
    for (int t = 0; t < KtSymbols; t++) begin
      for (int j = 0; j < KtMaxLayers; j++) begin
        s.y_mat[t][j] = (j < layers && flags.zero_column[j]) ? '0 : pick_complex(style);
      end
    end
    return s;
  endfunction

  // Rows on the link: the full Hermitian rows of X, then the Y rows. Entries
  // beyond U carry noise, which the engine must ignore.
  task automatic send_subcarrier(subcarrier_t s);
    int layers = int'(s.info.gram.flags.layers);
    for (int i = 0; i < layers; i++) begin
      row_t r;
      r.info = s.info;
      r.is_mf = 1'b0;
      r.row = KtLayerW'(i);
      r.last = 1'b0;
      r.id = s.id;
      r.first = (i == 0);
      for (int j = 0; j < KtMaxLayers; j++)
      r.data[j] = (j < layers) ? x_entry(s, i, j) : pick_complex(0);
      row_queue.push_back(r);
    end
    for (int t = 0; t < KtSymbols; t++) begin
      row_t r;
      r.info = s.info;
      r.is_mf = 1'b1;
      r.row = KtLayerW'(t);
      r.last = (t == KtSymbols - 1);
      r.id = s.id;
      r.first = 1'b0;
      for (int j = 0; j < KtMaxLayers; j++)
      r.data[j] = (j < layers) ? s.y_mat[t][j] : pick_complex(0);
      row_queue.push_back(r);
    end
  endtask

  function automatic bit tag_idle(int tag);
    foreach (row_queue[n]) if (int'(row_queue[n].info.gram.flags.tag) == tag) return 1'b0;
    foreach (beat_queue[n]) if (int'(beat_queue[n].tag) == tag) return 1'b0;
    foreach (record_queue[n]) if (int'(record_queue[n].record.tag) == tag) return 1'b0;
    if (mat.valid && int'(mat.info.gram.flags.tag) == tag) return 1'b0;
    return !busy_tag[tag] && !abort_now[tag];
  endfunction

  // Starts a job on the next tag once that tag is free, and returns its tag.
  task automatic run_job(int layers, int count, bit droppable, output int tag);
    kt_ctx_t c;
    tag = next_tag;
    next_tag = (next_tag + 1) % KtTags;
    while (!tag_idle(tag)) @(posedge clk);
    c = random_context(layers);
    contexts[tag] = c;
    for (int n = 0; n < count; n++) begin
      subcarrier_t s = random_subcarrier(tag, n, layers, n == count - 1);
      expect_subcarrier(s, c, droppable);
      send_subcarrier(s);
    end
  endtask

  // Jobs are started from one process, which keeps one copy of the model
  // code in the simulation build.
  typedef struct {
    int layers;
    int count;
    bit droppable;
  } request_t;

  request_t requests[$];
  int started_tags[$];

  initial begin
    forever begin
      request_t request;
      int tag;
      wait (requests.size() > 0);
      request = requests.pop_front();
      run_job(request.layers, request.count, request.droppable, tag);
      started_tags.push_back(tag);
    end
  end

  task automatic submit(int layers, int count, bit droppable, output int tag);
    request_t request;
    request.layers = layers;
    request.count = count;
    request.droppable = droppable;
    requests.push_back(request);
    wait (started_tags.size() > 0);
    tag = started_tags.pop_front();
  endtask

  // LINK DRIVERS
  int   valid_percent = 100;
  int   ready_percent = 100;
  int   stat_ready_percent = 100;
  int   link_budget = -1;  // beats the RE link may still take, -1 for no limit
  row_t current_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      mat.valid <= 1'b0;
    end else begin
      if (mat.valid && mat.ready) begin
        last_progress = cycle;
        if (current_row.first && !abort_now[current_row.info.gram.flags.tag] && remaining.exists(
                current_row.id
            )) begin
          started[current_row.id] = 1'b1;
          open_subcarriers[current_row.info.gram.flags.tag]++;
        end
        mat.valid <= 1'b0;
      end
      if ((!mat.valid || mat.ready) && row_queue.size() > 0 && $urandom_range(
              99
          ) < valid_percent) begin
        current_row = row_queue.pop_front();
        mat.valid <= 1'b1;
        mat.info  <= current_row.info;
        mat.slot  <= 6'($urandom);
        mat.is_mf <= current_row.is_mf;
        mat.row   <= current_row.row;
        mat.last  <= current_row.last;
        mat.data  <= current_row.data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      re.ready   <= 1'b0;
      stat.ready <= 1'b0;
    end else begin
      if (re.valid && re.ready && link_budget > 0) link_budget--;
      re.ready   <= link_budget != 0 && $urandom_range(99) < ready_percent;
      stat.ready <= ($urandom_range(99) < stat_ready_percent);
    end
  end

  function automatic void retire(int id, logic [KtTagW-1:0] tag);
    remaining[id]--;
    if (remaining[id] == 0) begin
      if (started[id]) open_subcarriers[tag]--;
      remaining.delete(id);
      started.delete(id);
    end
  endfunction

  // BEAT AND RECORD MONITORS
  int beat_cycle[int];  // cycle of the first beat per subcarrier, rate phase

  always @(posedge clk) begin
    if (rst_n && re.valid && re.ready) begin
      beat_t entry;
      bit found;
      found = 1'b0;
      last_progress = cycle;
      while (!found) begin
        if (beat_queue.size() == 0) begin
          $fatal(1, "sme: beat tag %0d sc %0d symbol %0d with nothing expected", re.tag, re.sc,
                 re.symbol);
        end
        entry = beat_queue.pop_front();
        if (entry.tag == re.tag && entry.sc == re.sc && entry.symbol == re.symbol &&
            entry.job_last == re.job_last && !re.transform && entry.lane == re.lane) begin
          found = 1'b1;
        end else if (entry.droppable) begin
          skipped++;
          retire(entry.id, entry.tag);
        end else begin
          for (int k = 0; k < KtLanesPerBeat; k++) begin
            $display("sme: lane %0d got %0d L%0d m%0d e%0d x %0d,%0d mu %0d cm %0d csh %0d", k,
                     re.lane[k].valid, re.lane[k].layer, re.lane[k].modulation, re.lane[k].erase,
                     re.lane[k].x.i, re.lane[k].x.q, re.lane[k].mu, re.lane[k].scale,
                     re.lane[k].shift);
            $display("sme: lane %0d exp %0d L%0d m%0d e%0d x %0d,%0d mu %0d cm %0d csh %0d", k,
                     entry.lane[k].valid, entry.lane[k].layer, entry.lane[k].modulation,
                     entry.lane[k].erase, entry.lane[k].x.i, entry.lane[k].x.q, entry.lane[k].mu,
                     entry.lane[k].scale, entry.lane[k].shift);
          end
          $fatal(1, "sme: beat %0d differs, tag %0d/%0d sc %0d/%0d symbol %0d/%0d end %0d/%0d",
                 checked_beats, re.tag, entry.tag, re.sc, entry.sc, re.symbol, entry.symbol,
                 re.job_last, entry.job_last);
        end
      end
      if (entry.symbol == 0 && !beat_cycle.exists(entry.id)) beat_cycle[entry.id] = cycle;
      checked_beats++;
      retire(entry.id, entry.tag);
    end
  end

  always @(posedge clk) begin
    if (rst_n && stat.valid && stat.ready) begin
      record_t entry;
      bit found;
      found = 1'b0;
      last_progress = cycle;
      while (!found) begin
        if (record_queue.size() == 0) begin
          $fatal(1, "sme: record tag %0d sc %0d with nothing expected", stat.stat.tag,
                 stat.stat.sc);
        end
        entry = record_queue.pop_front();
        if (entry.record == stat.stat) begin
          found = 1'b1;
        end else if (entry.droppable) begin
          skipped++;
          retire(entry.id, entry.record.tag);
        end else begin
          $display("sme: got fault %h sinr %h clipped %0d", stat.stat.fault, stat.stat.sinr_valid,
                   stat.stat.clipped_res);
          $display("sme: exp fault %h sinr %h clipped %0d", entry.record.fault,
                   entry.record.sinr_valid, entry.record.clipped_res);
          for (int l = 0; l < KtMaxLayers; l++) begin
            $display("sme: layer %0d rho %0d expected %0d", l, stat.stat.rho[l],
                     entry.record.rho[l]);
          end
          $fatal(1, "sme: record mismatch after %0d records, tag %0d/%0d sc %0d/%0d",
                 checked_records, stat.stat.tag, entry.record.tag, stat.stat.sc, entry.record.sc);
        end
      end
      checked_records++;
      retire(entry.id, entry.record.tag);
    end
  end

  // Outside abort rounds busy_tag is high exactly while a subcarrier of the
  // tag has a row inside and an output not yet taken.
  always @(negedge clk) begin
    if (rst_n && exact_busy) begin
      for (int t = 0; t < KtTags; t++) begin
        if (busy_tag[t] != (open_subcarriers[t] != 0)) begin
          $fatal(1, "sme: busy_tag[%0d] is %0d with %0d subcarriers inside", t, busy_tag[t],
                 open_subcarriers[t]);
        end
      end
    end
    if (rst_n && cycle - last_progress > StallCycles && work_left()) begin
      $fatal(1, "sme: no progress for %0d cycles, %0d rows, %0d beats, %0d records waiting",
             StallCycles, row_queue.size(), beat_queue.size(), record_queue.size());
    end
  end

  function automatic bit work_left();
    return row_queue.size() > 0 || beat_queue.size() > 0 || record_queue.size() > 0;
  endfunction

  task automatic drain();
    while (work_left() || mat.valid) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (busy_tag != '0) $fatal(1, "sme: busy %b with nothing left to deliver", busy_tag);
  endtask

  // ABORTS
  // Waits until the aborted tag is idle, then forgets its expected outputs.
  task automatic settle_abort(int victim);
    int wait_cycles = 0;
    // the scheduler drops the rows of the aborted job it still holds
    row_queue = row_queue.find(r) with (int'(r.info.gram.flags.tag) != victim);
    while (busy_tag[victim] || mat.valid && int'(mat.info.gram.flags.tag) == victim) begin
      @(posedge clk);
      if (++wait_cycles > 2000)
        $fatal(1, "sme: aborted tag %0d busy for %0d cycles", victim, wait_cycles);
    end
    foreach (beat_queue[n]) begin
      if (int'(beat_queue[n].tag) == victim) begin
        retire(beat_queue[n].id, beat_queue[n].tag);
        skipped++;
      end
    end
    foreach (record_queue[n]) begin
      if (int'(record_queue[n].record.tag) == victim) begin
        retire(record_queue[n].id, record_queue[n].record.tag);
        skipped++;
      end
    end
    beat_queue   = beat_queue.find(b) with (int'(b.tag) != victim);
    record_queue = record_queue.find(r) with (int'(r.record.tag) != victim);
    abort_now[victim] <= 1'b0;
  endtask

  // A packed job is aborted with read_side at 1 and beats on both sides,
  // just after the lanes push the first group of a symbol pair, so that the
  // rest of the pair is dropped. The link has taken symbol 0, or symbol 0
  // and the first group of symbol 1, and holds the next beat offered. A job above 8 layers and a packed job
  // follow, queued behind the victim in odd rounds and after it has
  // settled in even ones.
  task automatic abort_across_sides(int round);
    int victim;
    int tag;
    int pushes;
    int wait_cycles;
    bit queued;
    queued = round % 2 == 1;
    valid_percent = 100;
    ready_percent = 100;
    stat_ready_percent = 100;
    link_budget = 0;
    submit($urandom_range(8, 5), 3, 1'b1, victim);
    if (queued) begin
      submit($urandom_range(KtMaxLayers, 9), 2, 1'b0, tag);
      submit($urandom_range(8, 1), 2, 1'b0, tag);
    end

    // symbol 0 and the first group of symbol 2 on side 0
    wait_cycles = 0;
    while (u_dut.u_sme.fifo_count[0] < 3) begin
      @(negedge clk);
      if (++wait_cycles > 1000) $fatal(1, "sme: side 0 never held three beats");
    end
    link_budget = 2 + (round / 2) % 2;
    while (link_budget != 0) @(negedge clk);
    if (u_dut.u_sme.read_side !== 1'b1) $fatal(1, "sme: link not on side 1 before the abort");

    pushes = 0;
    wait_cycles = 0;
    forever begin
      @(negedge clk);
      if (u_dut.u_sme.push_valid && u_dut.u_sme.out_meta.packed_pair &&
          !u_dut.u_sme.out_meta.switch_side && int'(u_dut.u_sme.out_meta.tag) == victim) begin
        if (pushes++ == round % 3) break;
      end
      if (++wait_cycles > 1000) $fatal(1, "sme: no first group of a pair before the abort");
    end
    if (u_dut.u_sme.fifo_count[0] == 0 || u_dut.u_sme.fifo_count[1] == 0)
      $fatal(1, "sme: a side was empty at the abort");
    @(posedge clk);
    abort_now[victim] <= 1'b1;
    @(posedge clk);
    link_budget   = -1;
    ready_percent = 40 + 20 * (round % 4);
    settle_abort(victim);
    if (!queued) begin
      submit($urandom_range(KtMaxLayers, 9), 2, 1'b0, tag);
      drain();
      submit($urandom_range(8, 1), 2, 1'b0, tag);
    end
    drain();
  endtask

  // RATE
  task automatic measure_rate(int layers, int limit);
    int  tag;
    int  first_id = next_id;
    real per_subcarrier;
    valid_percent = 100;
    ready_percent = 100;
    stat_ready_percent = 100;
    beat_cycle.delete();
    submit(layers, RateSubcarriers, 1'b0, tag);
    drain();
    per_subcarrier = real'(beat_cycle[first_id+RateSubcarriers-1] - beat_cycle[first_id+4]) /
        real'(RateSubcarriers - 5);
    $display("sme: U = %0d, %.2f cycles per subcarrier with input and output always ready", layers,
             per_subcarrier);
    if (per_subcarrier > real'(limit)) begin
      $fatal(1, "sme: U = %0d takes %.2f cycles per subcarrier, limit %0d", layers, per_subcarrier,
             limit);
    end
  endtask

  // MAIN
  initial begin
    int tag;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // One beat per cycle takes 12 ceil(U / 4) cycles, and the input link
    // takes U + 12 rows, so the larger of the two is the limit.
    measure_rate(8, 3 * 8);
    measure_rate(16, 3 * 16);
    for (int layers = 1; layers <= KtMaxLayers; layers += 3) begin
      int beats;
      beats = KtSymbols * ((layers + 3) / 4);
      measure_rate(layers, (beats > layers + KtSymbols) ? beats : layers + KtSymbols);
    end

    for (int job = 0; job < RandomJobs; job++) begin
      if (job % 10 == 0) begin
        valid_percent = 30 + 10 * ((job / 10) % 8);
        ready_percent = (job % 20 == 0) ? 100 : 20 + 10 * ((job / 10) % 9);
        // every third group holds the records back far longer than the beats
        stat_ready_percent = ((job / 10) % 3 == 1) ? 2 : ready_percent;
      end
      submit($urandom_range(KtMaxLayers, 1), $urandom_range(6, 1), 1'b0, tag);
    end
    drain();
    stat_ready_percent = 100;
    $display("sme: %0d random jobs, %0d beats and %0d records matched the reference", RandomJobs,
             checked_beats, checked_records);

    // An aborted job may lose any of its outputs, and no other job any.
    exact_busy = 1'b0;
    for (int round = 0; round < AbortRounds; round++) begin
      int victim;
      int others;
      int skipped_before;
      skipped_before = skipped;
      valid_percent = 100;
      ready_percent = 30 + 10 * (round % 8);
      // every other round holds the records back, so that the victim's records wait behind
      // another job's and reach the head of the record FIFO after the abort
      stat_ready_percent = (round % 2 == 1) ? 2 : ready_percent;
      submit($urandom_range(KtMaxLayers, 1), 2, 1'b0, others);
      submit($urandom_range(KtMaxLayers, 1), $urandom_range(5, 1), 1'b1, victim);
      submit($urandom_range(KtMaxLayers, 1), 2, 1'b0, others);
      repeat ($urandom_range(150, 1)) @(posedge clk);
      abort_now[victim] <= 1'b1;
      repeat ($urandom_range(3)) @(posedge clk);
      settle_abort(victim);
      if (skipped > skipped_before) rounds_with_loss++;
      drain();
    end
    for (int round = 0; round < AcrossRounds; round++) begin
      abort_across_sides(round);
    end
    exact_busy = 1'b1;
    $display("sme: %0d aborts with beats on both sides, then jobs of 9 to 16 and of 1 to 8 layers",
             AcrossRounds);
    $display("sme: %0d abort rounds, %0d of them lost outputs, %0d outputs of aborted jobs dropped",
             AbortRounds, rounds_with_loss, skipped);
    if (rounds_with_loss == 0) $fatal(1, "sme: no abort round dropped anything");

    $display("sme: mu16 0 in %0d layers, 65536 in %0d, between in %0d, x saturated %0d, inside %0d",
             seen_mu_zero, seen_mu_full, seen_mu_mid, seen_x_saturated, seen_x_mid);
    $display(
        "sme: rho between in %0d layers, saturated in %0d, csh not in 0 to 56 in %0d, C = 0 in %0d",
        seen_rho_mid, seen_rho_full, seen_csh_outside, seen_cm_exact);
    $display("sme: %0d loaded, %0d failed, %0d with a zero column, %0d with every symbol clipped",
             seen_loaded, seen_failed, seen_zero_column, seen_all_clipped);
    $display("sme: %0d subcarriers with a step error, gain from the bit-true model",
             seen_step_error);
    if (seen_mu_zero == 0 || seen_mu_full == 0 || seen_mu_mid == 0 || seen_x_saturated == 0 ||
        seen_x_mid == 0 || seen_rho_mid == 0 || seen_rho_full == 0 || seen_csh_outside == 0 ||
        seen_cm_exact == 0 || seen_failed == 0 || seen_all_clipped == 0 || seen_step_error == 0) begin
      $fatal(1, "sme: a planned corner was never generated");
    end
    $display("sme: PASS, %0d beats and %0d records checked in %0d cycles", checked_beats,
             checked_records, cycle);
    $finish;
  end

endmodule
