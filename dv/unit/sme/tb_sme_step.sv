// Testbench of the step stream of kt_sme_top against the bit-true model.
module tb_sme_step;
  import kt_pkg::*;
`include "kt_model_dpi.svh"

  localparam int WatchdogCycles = 4_000_000;
  localparam int StallCycles = 2000;
  localparam int Rounds = 40;
  localparam int CasesPerRound = 24;
  localparam int RateCases = 40;
  localparam int MaxAntennas = 64;
  localparam real Pi = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "sme_step: cycle watchdog at %0d cycles", cycle);
    end
  end

  kt_ctx_if ctx ();
  kt_step_if req ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) rsp ();

  kt_mat_if #(.InfoT(kt_eq_info_t)) mat ();
  kt_re_if re ();
  kt_stat_if stat ();
  logic [KtTags-1:0] busy_tag;

  // The equalization stream is idle here, tb_sme drives it.
  kt_sme_top u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.user),
      .mat     (mat.dst),
      .re      (re.src),
      .stat    (stat.src),
      .step_req(req.dst),
      .step_rsp(rsp.src),
      .busy_tag(busy_tag)
  );

  assign rsp.ready = 1'b1;
  assign re.ready = 1'b1;
  assign stat.ready = 1'b1;
  assign ctx.abort = '0;
  assign ctx.valid = '1;

  // CASES
  typedef enum int {
    StyleRandom,
    StyleNearSingular,
    StyleFailedBase,
    StyleSpread
  } style_e;

  typedef struct {
    int id;
    int tag;
    int antennas;
    int layers;
    int mode;  // 1 adaptive, 2 approximate
    int terms;
    int initializer;
    int alpha;
    int tau;
    style_e style;
    int a[512];
    int layer_exp[16];
    int noise[16];
    int noise_shift[16];
    int base_x[512];
    int base_inv_exp;
    int base_layer_exp[16];
    int exp_h;
    int base_exp_h;
    int base_loaded;
    int base_failed;
    // expected
    int pass;
    int x[512];
    int inv_exp;
    int unsigned b2;
    longint unsigned norm;
  } case_t;

  case_t sent[$];
  int next_id = 0;
  int valid_percent = 70;

  // counts
  int passes[3];
  int fails[3];
  int pass_terms[4];
  int layer_seen[17];
  int style_count[4];
  int failed_base_cases = 0;
  int loaded_base_cases = 0;
  int channel_shift_cases = 0;
  int responses = 0;
  int last_progress = 0;

  function automatic real gauss();
    real u1 = (real'($urandom_range(1_000_000, 1)) / 1_000_001.0);
    real u2 = real'($urandom_range(1_000_000)) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic int clip16(real value);
    int v = int'(value);
    if (v > 32766) v = 32766;
    if (v < -32767) v = -32767;
    return v;
  endfunction

  // Channel of one subcarrier: layer powers, an optional near copy of layer 0
  // and the base channel as a perturbation of it.
  task automatic make_channels(input int antennas, input int layers, input style_e style,
                               input real change, output int h_w[2048], output int h_c[2048],
                               output real power);
    real amplitude[16];
    real level = 2000.0 + real'($urandom_range(6000));
    power = 0.0;
    for (int l = 0; l < 16; l++) begin
      amplitude[l] = level;
      if (style == StyleSpread) begin
        amplitude[l] = level * $pow(10.0, -real'($urandom_range(40)) / 20.0);
      end
    end
    for (int i = 0; i < 2048; i++) begin
      h_w[i] = 0;
      h_c[i] = 0;
    end
    for (int l = 0; l < layers; l++) begin
      for (int b = 0; b < antennas; b++) begin
        for (int c = 0; c < 2; c++) begin
          real value = amplitude[l] * gauss() / $sqrt(2.0);
          real moved;
          if (style == StyleNearSingular && l == 1) begin
            value = real'(h_w[2*(64*0+b)+c]) + 0.01 * level * gauss();
          end
          moved = value + change * amplitude[l] * gauss() / $sqrt(2.0);
          h_w[2*(64*l+b)+c] = clip16(value);
          h_c[2*(64*l+b)+c] = clip16(moved);
        end
      end
      power += amplitude[l] * amplitude[l];
    end
    power = power / real'(layers);
  endtask

  task automatic gram_of(input int antennas, input int layers, input int h[2048],
                         input int noise_mant, input int noise_exp, output int a[512],
                         output int layer_exp[16], output int noise[16],
                         output int noise_shift[16], output int exp_h);
    int y[1536];
    int h_shifted[2048];
    int y_shifted[1536];
    int mf[384];
    int exp_y;
    int clip_channel;
    int clip_sample;
    int zero_column;
    int mf_exp;
    for (int i = 0; i < 1536; i++) y[i] = clip16(3000.0 * gauss());
    kt_model_ingress(antennas, layers, h, y, exp_h, exp_y, clip_channel, clip_sample, zero_column,
                     h_shifted, y_shifted);
    kt_model_gram(antennas, layers, h_shifted, y_shifted, exp_h, zero_column, noise_mant,
                  noise_exp, a, mf, layer_exp, noise, noise_shift, mf_exp);
  endtask

  function automatic int pick_tau();
    case ($urandom_range(4))
      0: return 655;  // 0.01
      1: return 3277;  // 0.05
      2: return 13107;  // 0.2
      3: return 52429;  // 0.8
      default: return $urandom_range(65535);
    endcase
  endfunction

  // DPI outputs land in plain arrays, then in the case.
  task automatic expect_step(inout case_t c);
    int x[512];
    int inv_exp;
    int unsigned b2;
    longint unsigned norm;
    c.pass = kt_model_step(c.layers, c.mode, c.terms, c.initializer, c.alpha, c.tau, c.a,
                           c.layer_exp, c.exp_h, c.base_x, c.base_inv_exp, c.base_layer_exp,
                           c.base_exp_h, x, inv_exp, b2, norm);
    c.x = x;
    c.inv_exp = inv_exp;
    c.b2 = b2;
    c.norm = norm;
  endtask

  task automatic make_case(input int tag, input int antennas, input int tau, input int alpha,
                           input int initializer, input int mode, input int layers_in,
                           output case_t c);
    int h_w[2048];
    int h_c[2048];
    real power;
    real change;
    real n0;
    int noise_exp;
    int noise_mant;
    int base_noise[16];
    int base_shift[16];
    int base_a[512];
    int base_x[512];
    int style_draw;

    c.id = next_id++;
    c.tag = tag;
    c.antennas = antennas;
    c.layers = (layers_in > 0) ? layers_in : $urandom_range((antennas < 16) ? antennas : 16, 1);
    c.mode = mode;
    c.terms = (mode == 2) ? $urandom_range(3, 1) : $urandom_range(3, 1);
    c.initializer = initializer;
    c.alpha = alpha;
    c.tau = tau;
    style_draw = $urandom_range(9);
    c.style = (style_draw < 5) ? StyleRandom : (style_draw < 7) ? StyleSpread
            : (style_draw < 9) ? StyleNearSingular : StyleFailedBase;
    if (c.style == StyleNearSingular && c.layers < 2) c.style = StyleRandom;
    case ($urandom_range(4))
      0: change = 0.0;
      1: change = 0.003;
      2: change = 0.02;
      3: change = 0.1;
      default: change = 0.5;
    endcase
    make_channels(antennas, c.layers, c.style, change, h_w, h_c, power);

    // N0 from 0 to 40 dB below the layer power, sometimes zero
    n0 = power * $pow(10.0, -real'($urandom_range(40)) / 10.0);
    if ($urandom_range(9) == 0 || c.style == StyleNearSingular) n0 = 0.0;
    if (n0 < 1.0) begin
      noise_mant = 0;
      noise_exp = 0;
    end else begin
      noise_exp = int'($floor($ln(n0) / $ln(2.0))) - 15;
      noise_mant = int'(n0 / $pow(2.0, real'(noise_exp)));
      if (noise_mant > 65535) noise_mant = 65535;
    end

    gram_of(antennas, c.layers, h_w, noise_mant, noise_exp, c.a, c.layer_exp, c.noise,
            c.noise_shift, c.exp_h);
    gram_of(antennas, c.layers, h_c, noise_mant, noise_exp, base_a, c.base_layer_exp, base_noise,
            base_shift, c.base_exp_h);
    kt_model_chol(c.layers, base_a, base_x, c.base_inv_exp, c.base_loaded, c.base_failed);
    c.base_x = base_x;
    if (c.style == StyleFailedBase) begin
      for (int i = 0; i < 512; i++) c.base_x[i] = 0;
      c.base_inv_exp = 0;
      c.base_loaded = 0;
      c.base_failed = 1;
    end

    expect_step(c);
  endtask

  // CONTEXTS
  task automatic set_context(input int tag, input int antennas, input int tau, input int alpha,
                             input int initializer, input int mode);
    kt_ctx_t value;
    value = '0;
    value.antennas = 7'(antennas);
    value.layers = 5'd1;
    value.mode = kt_mode_e'(mode);
    value.tau = 16'(tau);
    value.alpha = 16'(alpha);
    value.init_per_layer = 1'(initializer);
    ctx.ctx[tag] = value;
  endtask

  // REQUEST DRIVER
  task automatic drive_row(input case_t c, input bit base, input int row, input bit last);
    kt_step_req_t info;
    kt_cm18_t [KtMaxLayers-1:0] data;
    info = '0;
    info.gram.flags.tag = KtTagW'(c.tag);
    info.gram.flags.sc = KtScW'(c.id);
    info.gram.flags.layers = 5'(c.layers);
    for (int l = 0; l < 16; l++) begin
      info.gram.layer_exp[l] = KtLayerExpW'(c.layer_exp[l]);
      info.gram.noise[l] = KtNoiseW'(c.noise[l]);
      info.gram.noise_exp[l] = KtShiftW'(c.noise_shift[l]);
      info.base_layer_exp[l] = KtLayerExpW'(c.base_layer_exp[l]);
    end
    info.base_inv_exp = KtShiftW'(c.base_inv_exp);
    info.base_exp_h = KtBfpExpW'(c.base_exp_h);
    info.gram.flags.exp_h = KtBfpExpW'(c.exp_h);
    info.base_loaded = 1'(c.base_loaded);
    info.base_failed = 1'(c.base_failed);
    info.approx = c.mode == 2;
    info.terms = KtTermsW'(c.terms);
    for (int j = 0; j < 16; j++) begin
      int index = 2 * (16 * row + j);
      if (j < c.layers && (base || j >= row)) begin
        data[j].i = KtMantW'(base ? c.base_x[index] : c.a[index]);
        data[j].q = KtMantW'(base ? c.base_x[index+1] : c.a[index+1]);
      end else begin
        // entries outside the rows carry noise, which the engine must ignore
        data[j].i = KtMantW'($urandom);
        data[j].q = KtMantW'($urandom);
      end
    end
    // Rows change at the falling edge, and ready depends on the engine's
    // state only, so its value there decides the rising edge.
    @(negedge clk);
    while ($urandom_range(99) >= valid_percent) @(negedge clk);
    req.valid = 1'b1;
    req.info = info;
    req.slot = 6'(c.id);
    req.base = base;
    req.row = KtLayerW'(row);
    req.last = last;
    req.data = data;
    while (!req.ready) @(negedge clk);
    @(posedge clk);
    if (row == 0 && !base) request_cycle[c.id] = cycle;
    req.valid <= 1'b0;
  endtask

  int request_cycle[int];

  task automatic send(input case_t c);
    sent.push_back(c);
    request_cycle[c.id] = -1;
    for (int i = 0; i < c.layers; i++) begin
      drive_row(c, 1'b0, i, c.mode == 2 && i == c.layers - 1);
    end
    if (c.mode == 1) begin
      for (int i = 0; i < c.layers; i++) begin
        drive_row(c, 1'b1, i, i == c.layers - 1);
      end
    end
  endtask

  // SCOREBOARD
  int rsp_row_count = 0;
  int response_cycle[int];

  always @(posedge clk) begin
    if (rst_n && rsp.valid) begin
      case_t c;
      if (sent.size() == 0) $fatal(1, "sme_step: response with no request");
      c = sent[0];
      if (int'(rsp.slot) != c.id % 64 || int'(rsp.info.sc) != c.id % 4096
          || int'(rsp.info.tag) != c.tag) begin
        $fatal(1, "sme_step: case %0d: response for slot %0d sc %0d tag %0d", c.id, rsp.slot,
               rsp.info.sc, rsp.info.tag);
      end
      if (int'(rsp.info.pass) != c.pass) begin
        $fatal(1, "sme_step: case %0d (U %0d, mode %0d, K %0d, style %s): pass %0d, model %0d, norm %0d",
               c.id, c.layers, c.mode, c.terms, c.style.name(), rsp.info.pass, c.pass, c.norm);
      end
      if (c.pass != 0) begin
        if (int'(rsp.row) != rsp_row_count) $fatal(1, "sme_step: case %0d: row %0d out of order", c.id, rsp.row);
        if (int'(rsp.info.inv_exp) != c.inv_exp) begin
          $fatal(1, "sme_step: case %0d: xe %0d, model %0d", c.id, rsp.info.inv_exp, c.inv_exp);
        end
        if (rsp.info.step_err != c.b2) begin
          $fatal(1, "sme_step: case %0d: b2 %0d, model %0d", c.id, rsp.info.step_err, c.b2);
        end
        for (int j = 0; j < 16; j++) begin
          int index;
          int want_i;
          int want_q;
          index = 2 * (16 * rsp_row_count + j);
          want_i = (j < c.layers) ? c.x[index] : 0;
          want_q = (j < c.layers) ? c.x[index+1] : 0;
          if (int'(rsp.data[j].i) != want_i || int'(rsp.data[j].q) != want_q) begin
            $display("sme_step: case %0d: B %0d alpha %0d tau %0d init %0d a00 %0d e0 %0d n0 %0d ne0 %0d xe %0d b2 %0d norm %0d",
                     c.id, c.antennas, c.alpha, c.tau, c.initializer, c.a[0], c.layer_exp[0],
                     c.noise[0], c.noise_shift[0], c.inv_exp, c.b2, c.norm);
            $fatal(1, "sme_step: case %0d (U %0d, mode %0d, K %0d): X[%0d][%0d] = (%0d, %0d), model (%0d, %0d)",
                   c.id, c.layers, c.mode, c.terms, rsp_row_count, j, rsp.data[j].i, rsp.data[j].q,
                   want_i, want_q);
          end
        end
      end
      if (rsp.last != (c.pass == 0 || rsp_row_count == c.layers - 1)) begin
        $fatal(1, "sme_step: case %0d: last on row %0d", c.id, rsp_row_count);
      end
      rsp_row_count = rsp_row_count + 1;
      if (rsp.last) begin
        if (c.pass != 0) begin
          passes[c.mode]++;
          if (c.mode == 2) pass_terms[c.terms]++;
        end else begin
          fails[c.mode]++;
        end
        layer_seen[c.layers]++;
        style_count[int'(c.style)]++;
        if (c.base_failed != 0) failed_base_cases++;
        if (c.base_loaded != 0) loaded_base_cases++;
        if (c.mode == 1 && c.exp_h != c.base_exp_h) channel_shift_cases++;
        response_cycle[c.id] = cycle;
        responses++;
        last_progress = cycle;
        rsp_row_count = 0;
        void'(sent.pop_front());
      end
    end
    if (rst_n && sent.size() > 0 && cycle - last_progress > StallCycles) begin
      $fatal(1, "sme_step: no response for %0d cycles with %0d requests waiting", StallCycles,
             sent.size());
    end
  end

  task automatic drain();
    while (sent.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // RANDOM ROUNDS
  task automatic random_round(input int layers);
    int antennas[4];
    int tau[4];
    int alpha[4];
    int initializer[4];
    int mode[4];
    drain();
    for (int t = 0; t < 4; t++) begin
      antennas[t] = 16 << $urandom_range(2);
      tau[t] = pick_tau();
      alpha[t] = ($urandom_range(1) == 0) ? 0 : $urandom_range(20000, 5000);
      initializer[t] = $urandom_range(1);
      mode[t] = $urandom_range(2, 1);
      set_context(t, antennas[t], tau[t], alpha[t], initializer[t], mode[t]);
    end
    last_progress = cycle;
    for (int n = 0; n < CasesPerRound; n++) begin
      case_t c;
      int t = $urandom_range(3);
      make_case(t, antennas[t], tau[t], alpha[t], initializer[t], mode[t], layers, c);
      send(c);
    end
  endtask

  // EQUALIZATION LOAD
  // The rate cases run subcarriers with random rows through the equalization stream beside the
  // steps, as the scheduler does. Their beats and records are checked for order and count here,
  // and tb_sme checks their values.
  int eq_sent = 0;
  int eq_layers = 1;
  int eq_beat = 0;  // beat within the subcarrier on the link
  int eq_done = 0;  // subcarriers whose last beat has left
  int eq_records = 0;
  int eq_done_cycle[int];

  initial begin
    mat.valid = 1'b0;
    mat.info = '0;
    mat.slot = '0;
    mat.is_mf = 1'b0;
    mat.row = '0;
    mat.last = 1'b0;
    mat.data = '0;
  end

  task automatic eq_send(input int layers, input int count);
    for (int n = 0; n < count; n++) begin
      kt_eq_info_t info;
      info = '0;
      info.gram.flags.sc = KtScW'(eq_sent);
      info.gram.flags.layers = 5'(layers);
      info.gram.flags.job_last = 1'b0;
      for (int l = 0; l < 16; l++) begin
        info.gram.noise[l] = KtNoiseW'($urandom);
        info.gram.noise_exp[l] = KtShiftW'($urandom_range(8));
      end
      info.inv_exp = KtShiftW'($urandom_range(8));
      for (int r = 0; r < layers + KtSymbols; r++) begin
        @(negedge clk);
        mat.valid = 1'b1;
        mat.info = info;
        mat.is_mf = r >= layers;
        mat.row = KtLayerW'(r >= layers ? r - layers : r);
        mat.last = r == layers + KtSymbols - 1;
        for (int j = 0; j < 16; j++) begin
          mat.data[j].i = KtMantW'($urandom);
          mat.data[j].q = KtMantW'($urandom);
        end
        while (!mat.ready) @(negedge clk);
        @(posedge clk);
        mat.valid <= 1'b0;
      end
      eq_sent++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && re.valid) begin
      int groups;
      groups = (eq_layers + 3) / 4;
      if (eq_done >= eq_sent) $fatal(1, "sme_step: equalized beat without a subcarrier");
      if (int'(re.sc) != eq_done % 4096 || int'(re.symbol) != eq_beat / groups
          || int'(re.lane[0].layer) != 4 * (eq_beat % groups) || !re.lane[0].valid) begin
        $fatal(1, "sme_step: beat sc %0d symbol %0d layer %0d, expected sc %0d beat %0d", re.sc,
               re.symbol, re.lane[0].layer, eq_done % 4096, eq_beat);
      end
      for (int k = 0; k < KtLanesPerBeat; k++) begin
        if (re.lane[k].valid != (4 * (eq_beat % groups) + k < eq_layers)) begin
          $fatal(1, "sme_step: beat of subcarrier %0d with lane %0d valid %0d", eq_done, k,
                 re.lane[k].valid);
        end
      end
      eq_beat++;
      if (eq_beat == KtSymbols * groups) begin
        eq_done_cycle[eq_done] = cycle;
        eq_done++;
        eq_beat = 0;
        last_progress = cycle;
      end
    end
    if (rst_n && stat.valid) begin
      if (int'(stat.stat.sc) != eq_records % 4096) begin
        $fatal(1, "sme_step: record of subcarrier %0d, expected %0d", stat.stat.sc, eq_records);
      end
      eq_records++;
    end
  end

  task automatic eq_drain();
    int start;
    start = cycle;
    while (eq_done < eq_sent || eq_records < eq_sent) begin
      @(posedge clk);
      if (cycle - start > StallCycles * 4) begin
        $fatal(1, "sme_step: %0d of %0d subcarriers equalized", eq_done, eq_sent);
      end
    end
  endtask

`include "kt_tb_interval.svh"

  task automatic check_interval(input int layers, input int mode, input int terms, input real rate);
    if (rate > real'(engine_interval(layers, mode, terms))) begin
      $fatal(1, "sme_step: U = %0d, mode %0d, K = %0d takes %.2f cycles per subcarrier, interval E %0d",
             layers, mode, terms, rate, engine_interval(layers, mode, terms));
    end
  endtask

  // Groups of twelve subcarriers, each equalized and, but for one base in adaptive mode, stepped,
  // with every input valid and every output ready. The rate runs from the end of the first group
  // to the end of the last, a group ending when its last beat and its last response have left.
  task automatic measure_joint(input int antennas, input int layers, input int mode,
                               input int terms, output real per_subcarrier);
    localparam int Groups = 6;
    case_t cases[$];
    int group_step_id[Groups];
    int eq_first;
    int group_end[Groups];
    drain();
    eq_drain();
    valid_percent = 100;
    eq_layers = layers;
    eq_first = eq_sent;
    set_context(0, antennas, 65535, 0, 0, mode);
    for (int g = 0; g < Groups; g++) begin
      group_step_id[g] = -1;
      for (int n = 0; n < 12; n++) begin
        case_t c;
        if (mode == 0 || (mode == 1 && n == 0)) continue;
        make_case(0, antennas, 65535, 0, 0, mode, layers, c);
        c.terms = terms;
        expect_step(c);
        cases.push_back(c);
        group_step_id[g] = c.id;
      end
    end
    last_progress = cycle;
    fork
      eq_send(layers, 12 * Groups);
      foreach (cases[n]) send(cases[n]);
    join
    drain();
    eq_drain();
    for (int g = 0; g < Groups; g++) begin
      group_end[g] = eq_done_cycle[eq_first+12*g+11];
      if (group_step_id[g] >= 0 && response_cycle[group_step_id[g]] > group_end[g]) begin
        group_end[g] = response_cycle[group_step_id[g]];
      end
    end
    per_subcarrier = real'(group_end[Groups-1] - group_end[0]) / real'(12 * (Groups - 1));
    $display("sme_step: B = %0d, U = %0d, %s: %.2f cycles per subcarrier with equalization and steps",
             antennas, layers, mode == 0 ? "exact" : mode == 1 ? "adaptive, S = 12" :
             $sformatf("approximate, K = %0d", terms), per_subcarrier);
    valid_percent = 70;
  endtask

  // RATE
  task automatic measure_rate(input int antennas, input int layers, input int mode, input int terms,
                              input real limit, input bit enforce);
    case_t cases[$];
    int first_id;
    real per_request;
    real latency;
    drain();
    valid_percent = 100;
    set_context(0, antennas, 65535, 0, 0, mode);
    for (int n = 0; n < RateCases; n++) begin
      case_t c;
      make_case(0, antennas, 65535, 0, 0, mode, layers, c);
      c.terms = terms;
      expect_step(c);
      cases.push_back(c);
    end
    first_id = cases[0].id;
    last_progress = cycle;
    foreach (cases[n]) send(cases[n]);
    drain();
    per_request = real'(response_cycle[first_id+RateCases-1] - response_cycle[first_id+4])
        / real'(RateCases - 5);
    // latency of a lone request, from its first row to its last response row
    latency = 0.0;
    begin
      case_t lone;
      make_case(0, antennas, 65535, 0, 0, mode, layers, lone);
      lone.terms = terms;
      expect_step(lone);
      send(lone);
      drain();
      latency = real'(response_cycle[lone.id] - request_cycle[lone.id]);
    end
    $display("sme_step: B = %0d, U = %0d, mode %0d, K = %0d: %.2f cycles per request, %.0f cycles from first row to last response row of a lone request",
             antennas, layers, mode, terms, per_request, latency);
    if (enforce && per_request > limit) begin
      $fatal(1, "sme_step: U = %0d takes %.2f cycles per request, limit %.0f", layers, per_request,
             limit);
    end
    valid_percent = 70;
  endtask

  // MAIN
  initial begin
    req.valid = 1'b0;
    for (int t = 0; t < KtTags; t++) set_context(t, 64, 0, 0, 0, 1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // every U once, then random sizes
    for (int u = 1; u <= 16; u++) random_round(u);
    for (int r = 0; r < Rounds; r++) random_round(0);
    drain();

    // The Gram array takes 33 cycles per subcarrier at 64 antennas and 8 layers.
    measure_rate(64, 8, 1, 1, 33.0, 1'b1);
    measure_rate(64, 16, 1, 1, 0.0, 1'b0);
    measure_rate(64, 8, 2, 3, 0.0, 1'b0);

    // Both streams on the shared array, at every U against the engine's interval of the cycle
    // bound. At (64, 8) adaptive mode must also keep pace with the Gram array.
    for (int u = 1; u <= 16; u++) begin
      real rate;
      measure_joint(64, u, 0, 1, rate);
      check_interval(u, 0, 1, rate);
      measure_joint(64, u, 1, 1, rate);
      check_interval(u, 1, 1, rate);
      if (u == 8 && rate > 33.0) begin
        $fatal(1, "sme_step: adaptive mode at U = 8 takes %.2f cycles per subcarrier, limit 33", rate);
      end
      for (int k = 1; k <= 3; k++) begin
        measure_joint(64, u, 2, k, rate);
        check_interval(u, 2, k, rate);
      end
    end

    $display("sme_step: adaptive %0d passed, %0d failed; approximate %0d passed, %0d failed",
             passes[1], fails[1], passes[2], fails[2]);
    $display("sme_step: passing approximate steps with K = 1, 2, 3: %0d, %0d, %0d", pass_terms[1],
             pass_terms[2], pass_terms[3]);
    $display("sme_step: styles random %0d, near-singular %0d, failed base %0d, spread %0d",
             style_count[0], style_count[1], style_count[2], style_count[3]);
    $display("sme_step: %0d FAILED bases, %0d LOADED bases, %0d bases with another eH",
             failed_base_cases, loaded_base_cases, channel_shift_cases);
    for (int u = 1; u <= 16; u++) begin
      if (layer_seen[u] == 0) $fatal(1, "sme_step: no case with U = %0d", u);
    end
    if (passes[1] == 0 || fails[1] == 0 || passes[2] == 0 || fails[2] == 0) begin
      $fatal(1, "sme_step: every mode needs passing and failing steps");
    end
    for (int k = 1; k <= 3; k++) begin
      if (pass_terms[k] == 0) $fatal(1, "sme_step: no passing approximate step with K = %0d", k);
    end
    if (failed_base_cases == 0) $fatal(1, "sme_step: no FAILED base");
    if (channel_shift_cases == 0) $fatal(1, "sme_step: no base with another channel exponent");
    $display("sme_step: PASS, %0d responses checked in %0d cycles", responses, cycle);
    $finish;
  end

endmodule
