// Testbench of kt_bp_sched driving kt_sme_top, with jobs and inverses from the bit-true model.
module tb_sched_sme;
  import kt_pkg::*;
`include "kt_model_dpi.svh"

  localparam int N = KtMaxLayers;
  localparam int Antennas = 64;
  localparam int Paths = 6;
  localparam int StallCycles = 4000;  // no handshake on any link with work left
  localparam int HoldCycles = 1500;  // RE sink held off once per stress phase
  localparam int DrainBound = 6000;  // cycles for an aborted job to leave both units
  localparam int CholMaxInFlight = 15;
  localparam real Pi = 3.14159265358979;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_cycles = 1_500_000;
  longint last_progress = 0;

  always #5 clk = !clk;

  // DESIGN
  kt_ctx_if ctx ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) gram ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) chol_req ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) chol_rsp ();
  kt_step_if step_req ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) step_rsp ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme ();
  kt_re_if re ();
  kt_stat_if stat ();
  kt_hold_if pass_hold ();
  logic [KtTags-1:0] sched_busy;
  logic [KtTags-1:0] sme_busy;

  assign pass_hold.done_valid = 1'b0;
  assign pass_hold.done_tag = '0;

  kt_bp_sched u_sched (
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
      .busy_tag (sched_busy)
  );

  kt_sme_top u_sme (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.user),
      .mat     (sme.dst),
      .re      (re.src),
      .stat    (stat.src),
      .step_req(step_req.dst),
      .step_rsp(step_rsp.src),
      .busy_tag(sme_busy)
  );

  kt_ctx_t contexts[KtTags];
  logic [KtTags-1:0] abort_now = '0;

  assign ctx.valid  = '1;
  assign ctx.abort  = abort_now;
  assign ctx.err    = '0;
  assign ctx.halted = 1'b0;

  always_comb begin
    for (int t = 0; t < KtTags; t++) ctx.ctx[t] = contexts[t];
  end

  // SUBCARRIERS AND JOBS
  // Every subcarrier of every job sits in one list, and a job names its first entry. The model's
  // results are kept in its own array layouts (dv/model/kt_model.h).
  typedef kt_cm18_t [N-1:0] row_t;

  typedef struct {
    int job;
    int index;  // within the job
    kt_gram_info_t info;
    int a[512];
    int mf[384];
    int kind;  // 0 own Cholesky inverse, 1 adaptive step, 2 initializer
    int base;  // list index of the group's base, adaptive mode
    int pass;
    int step_x[512];
    int step_exp;
    int unsigned step_b2;
    int chol_x[512];
    int chol_exp;
    int chol_loaded;
    int chol_failed;
    int x[512];
    int inv_exp;
    int loaded;
    int failed;
    int promoted;
    int unsigned b2;
    int eq[384];
    int mu16[16];
    int rho[16];
    int scale[16];
    int shift[16];
    int fault;
  } sc_t;

  typedef struct {
    int tag;
    int layers;
    int mode;
    int spacing;
    int terms;
    int tau;
    int first;
    int count;
    bit aborted;
    longint start_cycle;
    longint done_cycle;
    int entered;  // subcarriers with a row taken
    int sent;  // subcarriers whose every row was taken
    int retired;
    int promoted;
    int stepped;
  } job_t;

  sc_t all_sc[$];
  job_t jobs[$];
  int tag_job[KtTags];  // job on each tag
  int chol_count[int];  // Cholesky requests per list index
  int step_count[int];  // step requests per list index

  function automatic kt_cm18_t cm_of(int value_i, int value_q);
    kt_cm18_t value;
    value.i = KtMantW'(value_i);
    value.q = KtMantW'(value_q);
    return value;
  endfunction

  // entry (i, j) of a matrix in the model's layout
`define KT_AT(words, i, j) cm_of(words[2*(16*(i)+(j))], words[2*(16*(i)+(j))+1])

  function automatic real gauss();
    real u1 = real'($urandom_range(1_000_000, 1)) / 1_000_001.0;
    real u2 = real'($urandom_range(1_000_000)) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic int clip16(real value);
    int v = int'(value);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  // MODEL MEMORY
  // The job also runs in the model from a descriptor, so that the equalized symbols and step
  // results below are checked against the model's own job flow.
  localparam longint unsigned RingBase = 64'h00_0010_0000;
  localparam longint unsigned SmpBase = 64'h00_1000_0000;
  localparam longint unsigned ChnBase = 64'h00_2000_0000;
  localparam longint unsigned LlrBase = 64'h00_3000_0000;
  localparam longint unsigned FaultBase = 64'h00_4000_0000;

  task automatic write_words(longint unsigned addr, int words[16]);
    bit [511:0] line;
    for (int n = 0; n < 16; n++) line[32*n+:32] = words[n];
    kt_model_mem_write_line(addr, line);
  endtask

  function automatic int pack_iq(int i, int q);
    return (q << 16) | (i & 32'hffff);
  endfunction

  // JOB GENERATION
  // The channel of each (layer, antenna) is a sum of paths with random delays, so neighbouring
  // subcarriers are close and steps from a base mostly pass at a small delay spread. Each layer
  // is strongest on a block of antennas of its own and weaker by the leak elsewhere. A small
  // leak keeps A' close to diagonal, which approximate mode needs to pass at 64 antennas.
  typedef struct {
    int mode;
    int spacing;
    int terms;
    int tau;
    int alpha;
    int initializer;
    real spread;  // largest path delay, in 1/4096 of the symbol
    real leak;  // gain of a layer outside its own block of antennas
    real snr_db;
  } spec_t;

  task automatic make_job(input int tag, input int layers, input int rbs, input spec_t spec,
                          output int id);
    job_t job;
    kt_ctx_t c;
    int count = KtScPerRb * rbs;
    real gain_i[Paths][N][Antennas];
    real gain_q[Paths][N][Antennas];
    real delay[Paths];
    real amplitude[N];
    real power;
    real n0;
    int noise_mant;
    int noise_exp;
    int llr_scale;
    int modulation[16];
    longint unsigned chn_stride;
    longint unsigned smp_stride;
    int group;
    int words[16];
    int handle;
    int job_id;
    int code;
    int detail;
    longint unsigned addr;
    int known[6];

    id = jobs.size();
    job.tag = tag;
    job.layers = layers;
    job.mode = spec.mode;
    job.spacing = spec.spacing;
    job.terms = spec.terms;
    job.tau = spec.tau;
    job.first = all_sc.size();
    job.count = count;
    job.aborted = 1'b0;
    job.start_cycle = -1;
    job.done_cycle = -1;
    job.entered = 0;
    job.sent = 0;
    job.retired = 0;
    job.promoted = 0;
    job.stepped = 0;

    // channel paths and layer powers
    power = 0.0;
    for (int l = 0; l < layers; l++) begin
      amplitude[l] = (1500.0 + real'($urandom_range(2500))) *
          $pow(10.0, -real'($urandom_range(8)) / 20.0);
      power += amplitude[l] * amplitude[l];
    end
    power = power / real'(layers);
    for (int p = 0; p < Paths; p++) begin
      real weight = $sqrt($pow(0.6, real'(p)) * 0.45);
      delay[p] = (p == 0) ? 0.0 : spec.spread * real'($urandom_range(1000)) / 1000.0;
      for (int l = 0; l < layers; l++) begin
        for (int b = 0; b < Antennas; b++) begin
          real level = amplitude[l] * weight / $sqrt(2.0);
          if (b * layers / Antennas != l) level = level * spec.leak;
          gain_i[p][l][b] = level * gauss();
          gain_q[p][l][b] = level * gauss();
        end
      end
    end

    // descriptor fields
    n0 = power * $pow(10.0, -spec.snr_db / 10.0);
    noise_exp = int'($floor($ln(n0) / $ln(2.0))) - 15;
    noise_mant = int'(n0 / $pow(2.0, real'(noise_exp)));
    if (noise_mant > 65535) noise_mant = 65535;
    llr_scale = ($urandom_range(3) == 0) ? 16'hffff : $urandom_range(16000, 1000);
    for (int l = 0; l < 16; l++) modulation[l] = (l < layers) ? $urandom_range(3) : 0;
    chn_stride = longint'(4 * Antennas * count);
    smp_stride = chn_stride;

    c = '0;
    c.job_id = 32'(id);
    c.layers = 5'(layers);
    c.antennas = 7'(Antennas);
    c.mode = kt_mode_e'(spec.mode);
    c.spacing = 4'(spec.spacing);
    c.neumann_terms = 2'(spec.terms);
    c.init_per_layer = 1'(spec.initializer);
    c.rb_count = KtRbW'(rbs);
    c.n0_mant = 16'(noise_mant);
    c.n0_exp = 8'(noise_exp);
    c.tau = 16'(spec.tau);
    c.llr_scale = 16'(llr_scale);
    for (int l = 0; l < N; l++) c.modulation[l] = 2'(modulation[l]);
    c.alpha = 16'(spec.alpha);
    c.smp_addr = KtAddrW'(SmpBase);
    c.smp_stride = 32'(smp_stride);
    c.chn_addr = KtAddrW'(ChnBase);
    c.chn_stride = 32'(chn_stride);
    c.llr_addr = KtAddrW'(LlrBase);
    c.llr_stride = 32'(1152 * rbs);
    c.fault_addr = KtAddrW'(FaultBase);
    contexts[tag] = c;

    kt_model_reset();
    kt_model_set_caps(15);

    // ingress and Gram array of every subcarrier, and the same inputs into the model's memory
    for (int k = 0; k < count; k++) begin
      sc_t s;
      int h[2048];
      int y[1536];
      int h_shifted[2048];
      int y_shifted[1536];
      int a[512];
      int mf[384];
      int layer_exp[16];
      int noise[16];
      int noise_shift[16];
      int exp_h;
      int exp_y;
      int clip_channel;
      int clip_sample;
      int zero_column;
      int mf_exp;
      real phase_i[Paths];
      real phase_q[Paths];
      real symbol_i[KtSymbols][N];
      real symbol_q[KtSymbols][N];
      real sigma = $sqrt(n0 / 2.0);
      for (int p = 0; p < Paths; p++) begin
        real angle = -2.0 * Pi * real'(k) * delay[p] / 4096.0;
        phase_i[p] = $cos(angle);
        phase_q[p] = $sin(angle);
      end
      for (int i = 0; i < 2048; i++) h[i] = 0;
      for (int i = 0; i < 1536; i++) y[i] = 0;
      for (int t = 0; t < KtSymbols; t++) begin
        for (int l = 0; l < layers; l++) begin
          symbol_i[t][l] = ($urandom_range(1) == 0) ? 0.7071 : -0.7071;
          symbol_q[t][l] = ($urandom_range(1) == 0) ? 0.7071 : -0.7071;
        end
      end
      for (int b = 0; b < Antennas; b++) begin
        real hi[N];
        real hq[N];
        for (int l = 0; l < layers; l++) begin
          hi[l] = 0.0;
          hq[l] = 0.0;
          for (int p = 0; p < Paths; p++) begin
            hi[l] += gain_i[p][l][b] * phase_i[p] - gain_q[p][l][b] * phase_q[p];
            hq[l] += gain_i[p][l][b] * phase_q[p] + gain_q[p][l][b] * phase_i[p];
          end
          h[2*(64*l+b)] = clip16(hi[l]);
          h[2*(64*l+b)+1] = clip16(hq[l]);
        end
        for (int t = 0; t < KtSymbols; t++) begin
          real yi = sigma * gauss();
          real yq = sigma * gauss();
          for (int l = 0; l < layers; l++) begin
            yi += hi[l] * symbol_i[t][l] - hq[l] * symbol_q[t][l];
            yq += hi[l] * symbol_q[t][l] + hq[l] * symbol_i[t][l];
          end
          y[2*(64*t+b)] = clip16(yi);
          y[2*(64*t+b)+1] = clip16(yq);
        end
      end
      kt_model_ingress(Antennas, layers, h, y, exp_h, exp_y, clip_channel, clip_sample,
                       zero_column, h_shifted, y_shifted);
      kt_model_gram(Antennas, layers, h_shifted, y_shifted, exp_h, zero_column, noise_mant,
                    noise_exp, a, mf, layer_exp, noise, noise_shift, mf_exp);

      for (int l = 0; l < layers; l++) begin
        for (int n = 0; n < Antennas / 16; n++) begin
          for (int w = 0; w < 16; w++) begin
            words[w] = pack_iq(h[2*(64*l+16*n+w)], h[2*(64*l+16*n+w)+1]);
          end
          write_words(ChnBase + longint'(l) * chn_stride + longint'(4 * (k * Antennas + 16 * n)),
                      words);
        end
      end
      for (int t = 0; t < KtSymbols; t++) begin
        for (int n = 0; n < Antennas / 16; n++) begin
          for (int w = 0; w < 16; w++) begin
            words[w] = pack_iq(y[2*(64*t+16*n+w)], y[2*(64*t+16*n+w)+1]);
          end
          write_words(SmpBase + longint'(t) * smp_stride + longint'(4 * (k * Antennas + 16 * n)),
                      words);
        end
      end

      s.job = id;
      s.index = k;
      s.a = a;
      s.mf = mf;
      s.info = '0;
      s.info.flags.tag = KtTagW'(tag);
      s.info.flags.sc = KtScW'(k);
      s.info.flags.job_last = k == count - 1;
      s.info.flags.layers = 5'(layers);
      s.info.flags.exp_h = KtBfpExpW'(exp_h);
      s.info.flags.exp_y = KtBfpExpW'(exp_y);
      s.info.flags.zero_column = KtMaxLayers'(zero_column);
      s.info.flags.clip_channel = clip_channel != 0;
      s.info.flags.clip_sample = KtSymbols'(clip_sample);
      for (int l = 0; l < N; l++) begin
        s.info.layer_exp[l] = KtLayerExpW'(layer_exp[l]);
        s.info.noise[l] = KtNoiseW'(noise[l]);
        s.info.noise_exp[l] = KtShiftW'(noise_shift[l]);
      end
      s.info.mf_exp = KtShiftW'(mf_exp);
      s.kind = 0;
      s.base = -1;
      s.pass = 0;
      s.step_exp = 0;
      s.step_b2 = 0;
      s.chol_exp = 0;
      s.chol_loaded = 0;
      s.chol_failed = 0;
      s.promoted = 0;
      s.b2 = 0;
      all_sc.push_back(s);
    end

    // inverses as the model's job forms them: bases by Cholesky, the rest by a step that is
    // promoted to its own Cholesky inverse when it fails
    group = (spec.mode == 1) ? spec.spacing : 1;
    for (int first = 0; first < count; first += group) begin
      int base = job.first + first + group / 2;
      if (spec.mode != 2) chol_of(base);
      for (int k = first; k < first + group; k++) begin
        int n = job.first + k;
        sc_t s;
        if (spec.mode != 0 && !(spec.mode == 1 && n == base)) begin
          step_of(n, (spec.mode == 1) ? base : -1, spec);
          if (all_sc[n].pass == 0) chol_of(n);
        end
        s = all_sc[n];
        if (s.kind == 0) begin
          s.x = s.chol_x;
          s.inv_exp = s.chol_exp;
          s.loaded = s.chol_loaded;
          s.failed = s.chol_failed;
        end else if (s.pass != 0) begin
          s.x = s.step_x;
          s.inv_exp = s.step_exp;
          s.b2 = s.step_b2;
          s.loaded = 0;
          s.failed = 0;
          job.stepped++;
        end else begin
          s.promoted = 1;
          s.x = s.chol_x;
          s.inv_exp = s.chol_exp;
          s.loaded = s.chol_loaded;
          s.failed = s.chol_failed;
          job.promoted++;
        end
        all_sc[n] = s;
        equalize(n, modulation, llr_scale);
      end
    end

    // the same job through the model's job flow
    for (int w = 0; w < 16; w++) words[w] = 0;
    words[0] = layers | (2 << 5) | (spec.mode << 8) | (spec.spacing << 10) | (spec.terms << 14) |
        (spec.initializer << 16);
    words[1] = id;
    words[2] = rbs << 16;
    words[3] = (noise_mant & 16'hffff) | ((noise_exp & 8'hff) << 16);
    words[4] = spec.tau;
    words[5] = llr_scale;
    for (int l = 0; l < 8; l++) begin
      words[6] |= modulation[l] << (4 * l);
      words[7] |= modulation[l+8] << (4 * l);
    end
    words[9] = spec.alpha;
    words[10] = int'(SmpBase);
    words[12] = int'(smp_stride);
    words[14] = int'(ChnBase);
    write_words(RingBase, words);
    for (int w = 0; w < 16; w++) words[w] = 0;
    words[0] = int'(chn_stride);
    words[2] = int'(LlrBase);
    words[4] = 1152 * rbs;
    words[6] = int'(FaultBase);
    words[8] = 32'h5000_0000;
    words[10] = 32'h6000_0000;
    words[14] = 32'h7000_0000;
    write_words(RingBase + 64, words);
    handle = kt_model_run_job(RingBase, 0);
    void'(kt_model_job_result(handle, job_id, code, detail, addr, known[0], known[1], known[2],
                              known[3], known[4], known[5]));
    if (code != 0) $fatal(1, "sched_sme: model job %0d ended with code %0d detail %0d", id, code, detail);
    for (int k = 0; k < count; k++) begin
      int n = job.first + k;
      for (int t = 0; t < KtSymbols; t++) begin
        for (int l = 0; l < layers; l++) begin
          int x_i;
          int x_q;
          int erased;
          void'(kt_model_job_eq(handle, k, t, l, x_i, x_q, erased));
          if (x_i != all_sc[n].eq[2*(16*t+l)] || x_q != all_sc[n].eq[2*(16*t+l)+1]) begin
            $fatal(1, "sched_sme: job %0d sc %0d: the model's job gives another x at symbol %0d layer %0d",
                   id, k, t, l);
          end
        end
      end
      if (spec.mode != 0) begin
        int stepped;
        int unsigned b2;
        int inv_exp;
        void'(kt_model_job_step(handle, k, stepped, b2, inv_exp));
        if (stepped != (all_sc[n].kind != 0 && all_sc[n].pass != 0) ||
            (stepped != 0 && (b2 != all_sc[n].b2 || inv_exp != all_sc[n].inv_exp))) begin
          $fatal(1, "sched_sme: job %0d sc %0d: the model's job gives another step result", id, k);
        end
      end
    end
    jobs.push_back(job);
    tag_job[tag] = id;
  endtask

  task automatic chol_of(int n);
    int x[512];
    int inv_exp;
    int loaded;
    int failed;
    sc_t s;
    kt_model_chol(int'(all_sc[n].info.flags.layers), all_sc[n].a, x, inv_exp, loaded, failed);
    s = all_sc[n];
    s.chol_x = x;
    s.chol_exp = inv_exp;
    s.chol_loaded = loaded;
    s.chol_failed = failed;
    all_sc[n] = s;
  endtask

  task automatic step_of(int n, int base, spec_t spec);
    int x[512];
    int inv_exp;
    int unsigned b2;
    longint unsigned norm;
    int base_x[512];
    int base_layer_exp[16];
    int layer_exp[16];
    int base_exp;
    int base_exp_h;
    sc_t s;
    for (int i = 0; i < 512; i++) base_x[i] = 0;
    for (int l = 0; l < 16; l++) begin
      layer_exp[l] = int'(all_sc[n].info.layer_exp[l]);
      base_layer_exp[l] = 0;
    end
    base_exp = 0;
    base_exp_h = 0;
    if (base >= 0) begin
      base_x = all_sc[base].chol_x;
      base_exp = all_sc[base].chol_exp;
      base_exp_h = int'(all_sc[base].info.flags.exp_h);
      for (int l = 0; l < 16; l++) base_layer_exp[l] = int'(all_sc[base].info.layer_exp[l]);
    end
    s = all_sc[n];
    s.kind = (base >= 0) ? 1 : 2;
    s.base = base;
    s.pass = kt_model_step(int'(s.info.flags.layers), spec.mode, spec.terms, spec.initializer,
                           spec.alpha, spec.tau, s.a, layer_exp, int'(s.info.flags.exp_h), base_x,
                           base_exp, base_layer_exp, base_exp_h, x, inv_exp, b2, norm);
    s.step_x = x;
    s.step_exp = inv_exp;
    s.step_b2 = b2;
    all_sc[n] = s;
  endtask

  task automatic equalize(int n, int modulation[16], int llr_scale);
    int layer_exp[16];
    int noise[16];
    int noise_shift[16];
    int eq[384];
    int mu16[16];
    int gain[16];
    int gain_exp[16];
    int rho[16];
    int scale[16];
    int shift[16];
    sc_t s;
    kt_gram_info_t info = all_sc[n].info;
    for (int l = 0; l < 16; l++) begin
      layer_exp[l] = int'(info.layer_exp[l]);
      noise[l] = int'(info.noise[l]);
      noise_shift[l] = int'($signed(info.noise_exp[l]));
    end
    kt_model_sme_step(int'(info.flags.layers), all_sc[n].x, all_sc[n].inv_exp, all_sc[n].loaded,
                      all_sc[n].failed, all_sc[n].b2, all_sc[n].mf, layer_exp, noise, noise_shift,
                      int'(info.mf_exp), int'(info.flags.exp_h), int'(info.flags.exp_y),
                      modulation, llr_scale, eq, mu16, gain, gain_exp, rho, scale, shift);
    // Array members are written into a copy, because some simulators mishandle them on a queue
    // entry.
    s = all_sc[n];
    s.eq = eq;
    s.mu16 = mu16;
    s.rho = rho;
    s.scale = scale;
    s.shift = shift;
    s.fault = kt_model_fault_entry(int'(info.flags.layers), int'(info.flags.clip_channel),
                                   int'(info.flags.clip_sample), int'(info.flags.zero_column),
                                   s.loaded, s.failed);
    if (s.promoted != 0) s.fault |= 1 << KtFaultPromoted;
    all_sc[n] = s;
  endtask

  // EXPECTED OUTPUTS
  typedef struct {
    int n;  // list index
    logic [KtSymbolW-1:0] symbol;
    logic job_last;
    kt_re_lane_t [KtLanesPerBeat-1:0] lane;
    bit retires;  // last beat of the subcarrier
  } beat_t;

  int exp_mat[$];  // list indices in the order the SME must get them
  beat_t exp_beats[$];
  int exp_records[$];
  bit beats_done[int];
  bit record_done[int];
  int last_retired = -1;
  longint retire_cycle[int];
  int retired_total = 0;
  int skipped_outputs = 0;

  function automatic void expect_outputs(int n);
    sc_t s = all_sc[n];
    int layers = int'(s.info.flags.layers);
    int groups = (layers + 3) / 4;
    kt_ctx_t c = contexts[int'(s.info.flags.tag)];
    for (int t = 0; t < KtSymbols; t++) begin
      for (int g = 0; g < groups; g++) begin
        beat_t beat;
        beat.n = n;
        beat.symbol = KtSymbolW'(t);
        beat.job_last = s.info.flags.job_last && t == KtSymbols - 1 && g == groups - 1;
        beat.retires = t == KtSymbols - 1 && g == groups - 1;
        for (int k = 0; k < KtLanesPerBeat; k++) begin
          int l = 4 * g + k;
          beat.lane[k] = '0;
          if (l < layers) begin
            beat.lane[k].valid = 1'b1;
            beat.lane[k].layer = KtLayerW'(l);
            beat.lane[k].modulation = kt_mod_e'(c.modulation[l]);
            beat.lane[k].erase = s.info.flags.clip_channel || s.failed != 0 ||
                s.info.flags.zero_column[l] || s.info.flags.clip_sample[t];
            beat.lane[k].x.i = KtIqW'(s.eq[2*(16*t+l)]);
            beat.lane[k].x.q = KtIqW'(s.eq[2*(16*t+l)+1]);
            beat.lane[k].mu = KtMuW'(s.mu16[l]);
            beat.lane[k].scale = KtScaleW'(s.scale[l]);
            beat.lane[k].shift = KtShiftW'(s.shift[l]);
          end
        end
        exp_beats.push_back(beat);
      end
    end
    exp_records.push_back(n);
    exp_mat.push_back(n);
  endfunction

  function automatic kt_sc_stat_t record_of(int n);
    kt_sc_stat_t record = '0;
    sc_t s = all_sc[n];
    int layers = int'(s.info.flags.layers);
    record.tag = s.info.flags.tag;
    record.sc = s.info.flags.sc;
    record.job_last = s.info.flags.job_last;
    record.fault = KtFaultW'(s.fault);
    for (int l = 0; l < layers; l++) begin
      record.sinr_valid[l] = !(s.info.flags.clip_channel || s.failed != 0 ||
                               s.info.flags.zero_column[l]);
      record.rho[l] = KtRhoW'(s.rho[l]);
    end
    record.clipped_res = 4'($countones(s.info.flags.clip_sample));
    return record;
  endfunction

  function automatic bit dropped(int n);
    return jobs[all_sc[n].job].aborted;
  endfunction

  function automatic void retire_check(int n);
    int id;
    if (!beats_done.exists(n) || !record_done.exists(n)) return;
    if (n <= last_retired) begin
      $fatal(1, "sched_sme: subcarrier %0d retired after %0d", n, last_retired);
    end
    last_retired = n;
    retire_cycle[n] = cycle;
    retired_total++;
    id = all_sc[n].job;
    jobs[id].retired++;
    if (jobs[id].retired == jobs[id].count) jobs[id].done_cycle = cycle;
  endfunction

  // GRAM DRIVER
  // Inputs change one time unit after the rising edge, and ready is sampled at the falling edge.
  int gram_gap_percent = 0;
  bit sending = 1'b0;
  int entered = 0;  // subcarriers with a row taken
  int dropped_total = 0;  // of those, dropped by an abort
  int most_inside = 0;  // most subcarriers entered and not retired during a phase

  initial begin
    gram.valid = 1'b0;
    gram.info  = '0;
    gram.slot  = '0;
    gram.is_mf = 1'b0;
    gram.row   = '0;
    gram.last  = 1'b0;
    gram.data  = '0;
  end

  task automatic send_job(int id);
    int layers = jobs[id].layers;
    for (int k = 0; k < jobs[id].count; k++) begin
      int n = jobs[id].first + k;
      for (int r = 0; r < layers + KtSymbols; r++) begin
        row_t data;
        if (jobs[id].aborted) break;
        while ($urandom_range(99) < gram_gap_percent) begin
          gram.valid = 1'b0;
          @(posedge clk);
          #1;
        end
        for (int j = 0; j < N; j++) begin
          data[j] = '0;
          if (r < layers && j >= r && j < layers) data[j] = `KT_AT(all_sc[n].a, r, j);
          if (r >= layers && j < layers) begin
            data[j].i = KtMantW'(all_sc[n].mf[2*(16*(r-layers)+j)]);
            data[j].q = KtMantW'(all_sc[n].mf[2*(16*(r-layers)+j)+1]);
          end
        end
        gram.valid = 1'b1;
        gram.info  = all_sc[n].info;
        gram.is_mf = r >= layers;
        gram.row   = KtLayerW'((r >= layers) ? r - layers : r);
        gram.last  = r == layers + KtSymbols - 1;
        gram.data  = data;
        @(negedge clk);
        while (!gram.ready) @(negedge clk);
        @(posedge clk);
        #1;
        last_progress = cycle;
        if (jobs[id].start_cycle < 0) jobs[id].start_cycle = cycle;
        if (r == 0) begin
          entered++;
          jobs[id].entered++;
          if (entered - retired_total - dropped_total > most_inside) begin
            most_inside = entered - retired_total - dropped_total;
          end
        end
      end
      gram.valid = 1'b0;
      if (jobs[id].aborted) break;
      jobs[id].sent++;
    end
  endtask

  // CHOLESKY RESPONDER
  // Requests are taken with random ready, at most CholMaxInFlight at once, and each gets the
  // model's inverse of the A' it carried after a random latency, so completions return out of
  // order.
  typedef struct {
    longint due;
    int slot;
    int n;
    kt_gram_info_t info;
    int x[512];
    int inv_exp;
    int loaded;
    int failed;
  } chol_job_t;

  chol_job_t running[$];
  chol_job_t loading;
  int load_row = 0;
  int load_a[512];
  int chol_latency = 0;  // 0 picks 25 U
  int chol_requests = 0;
  logic chol_ready_q;
  bit rsp_busy = 1'b0;

  assign chol_req.ready = chol_ready_q;

  function automatic int list_index(kt_gram_info_t info);
    int id = tag_job[int'(info.flags.tag)];
    return jobs[id].first + int'(info.flags.sc);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      chol_ready_q <= 1'b0;
      load_row = 0;
    end else begin
      if (chol_req.valid && chol_req.ready) begin
        int layers;
        last_progress = cycle;
        if (int'(chol_req.row) != load_row || chol_req.is_mf) begin
          $fatal(1, "sched_sme: Cholesky request row %0d, expected %0d", chol_req.row, load_row);
        end
        if (load_row == 0) begin
          loading.slot = int'(chol_req.slot);
          loading.info = chol_req.info;
          loading.n = list_index(chol_req.info);
          for (int i = 0; i < 512; i++) load_a[i] = 0;
          if (chol_req.info != all_sc[loading.n].info) begin
            $fatal(1, "sched_sme: Cholesky request info of tag %0d sc %0d differs from its Gram info",
                   chol_req.info.flags.tag, chol_req.info.flags.sc);
          end
        end
        if (chol_req.slot != 6'(loading.slot) || chol_req.info != loading.info) begin
          $fatal(1, "sched_sme: Cholesky request slot or info changed inside a subcarrier");
        end
        layers = int'(loading.info.flags.layers);
        for (int j = load_row; j < layers; j++) begin
          if (chol_req.data[j] != `KT_AT(all_sc[loading.n].a, load_row, j)) begin
            $fatal(1, "sched_sme: Cholesky request of tag %0d sc %0d carries the wrong A' row %0d",
                   loading.info.flags.tag, loading.info.flags.sc, load_row);
          end
          load_a[2*(16*load_row+j)] = int'(chol_req.data[j].i);
          load_a[2*(16*load_row+j)+1] = int'(chol_req.data[j].q);
        end
        load_row++;
        if (chol_req.last != (load_row == layers)) begin
          $fatal(1, "sched_sme: Cholesky request last on row %0d of %0d", load_row - 1, layers);
        end
        if (chol_req.last) begin
          int x[512];
          int latency;
          latency = (chol_latency > 0) ? chol_latency : 25 * layers;
          kt_model_chol(layers, load_a, x, loading.inv_exp, loading.loaded, loading.failed);
          loading.x = x;
          loading.due = cycle + longint'($urandom_range(latency, 3 * latency / 5));
          running.push_back(loading);
          chol_count[loading.n] = chol_count.exists(loading.n) ? chol_count[loading.n] + 1 : 1;
          chol_requests++;
          load_row = 0;
        end
      end
      chol_ready_q <= $urandom_range(3) != 0 && running.size() < CholMaxInFlight;
    end
  end

  // one response at a time, rows back to back
  int rsp_row = 0;
  chol_job_t rsp_current;

  always @(posedge clk) begin
    if (!rst_n) begin
      chol_rsp.valid <= 1'b0;
    end else begin
      if (chol_rsp.valid && !chol_rsp.ready) begin
        $fatal(1, "sched_sme: Cholesky response refused");
      end
      if (!rsp_busy) begin
        for (int n = 0; n < running.size(); n++) begin
          if (!rsp_busy && running[n].due <= cycle) begin
            rsp_current = running[n];
            running.delete(n);
            rsp_busy = 1'b1;
            rsp_row = 0;
          end
        end
      end
      if (rsp_busy) begin
        kt_eq_info_t info;
        row_t data;
        int layers;
        layers = int'(rsp_current.info.flags.layers);
        info.gram = rsp_current.info;
        info.inv_exp = KtShiftW'(rsp_current.inv_exp);
        info.loaded = rsp_current.loaded != 0;
        info.failed = rsp_current.failed != 0;
        info.promoted = 1'b0;
        info.step_err = '0;
        for (int j = 0; j < N; j++) begin
          data[j] = (j < layers) ? `KT_AT(rsp_current.x, rsp_row, j) : '0;
        end
        chol_rsp.valid <= 1'b1;
        chol_rsp.info  <= info;
        chol_rsp.slot  <= 6'(rsp_current.slot);
        chol_rsp.is_mf <= 1'b0;
        chol_rsp.row   <= KtLayerW'(rsp_row);
        chol_rsp.last  <= rsp_row == layers - 1;
        chol_rsp.data  <= data;
        last_progress = cycle;
        rsp_row++;
        if (rsp_row == layers) rsp_busy = 1'b0;
      end else begin
        chol_rsp.valid <= 1'b0;
      end
    end
  end

  // STEP LINK MONITOR
  // Requests from the scheduler carry the subcarrier's A' and, in adaptive mode, the base's
  // inverse. Responses from the engine must be the model's step, in request order.
  int step_row = 0;
  int step_base_row = 0;
  int step_n = -1;
  kt_step_req_t step_info;
  int step_order[$];
  int step_rsp_row = 0;
  int step_requests = 0;
  int step_passes = 0;
  int step_fails = 0;

  always @(posedge clk) begin
    if (rst_n && step_req.valid && step_req.ready) begin
      int layers;
      last_progress = cycle;
      if (step_row == 0 && step_base_row == 0) begin
        step_info = step_req.info;
        step_n = list_index(step_req.info.gram);
      end
      layers = int'(all_sc[step_n].info.flags.layers);
      if (step_req.info != step_info) $fatal(1, "sched_sme: step request info changed");
      if (!step_req.base) begin
        if (int'(step_req.row) != step_row || step_base_row != 0) begin
          $fatal(1, "sched_sme: step request A' row %0d, expected %0d", step_req.row, step_row);
        end
        for (int j = step_row; j < layers; j++) begin
          if (step_req.data[j] != `KT_AT(all_sc[step_n].a, step_row, j)) begin
            $fatal(1, "sched_sme: step request of tag %0d sc %0d carries the wrong A' row %0d",
                   all_sc[step_n].info.flags.tag, all_sc[step_n].index, step_row);
          end
        end
        step_row++;
      end else begin
        if (all_sc[step_n].kind != 1 || step_row != layers || int'(step_req.row) != step_base_row) begin
          $fatal(1, "sched_sme: step request base row %0d out of place", step_req.row);
        end
        for (int j = 0; j < layers; j++) begin
          if (step_req.data[j] != `KT_AT(all_sc[all_sc[step_n].base].chol_x, step_base_row, j)) begin
            $fatal(1, "sched_sme: step request of tag %0d sc %0d carries the wrong base row %0d",
                   all_sc[step_n].info.flags.tag, all_sc[step_n].index, step_base_row);
          end
        end
        step_base_row++;
      end
      if (step_req.last) begin
        bit wrong;
        if (all_sc[step_n].kind == 0) begin
          $fatal(1, "sched_sme: tag %0d sc %0d, which gets its own inverse, was sent to the steps",
                 all_sc[step_n].info.flags.tag, all_sc[step_n].index);
        end
        if (step_row != layers || step_base_row != ((all_sc[step_n].kind == 1) ? layers : 0)) begin
          $fatal(1, "sched_sme: step request of tag %0d sc %0d ends after %0d and %0d rows",
                 all_sc[step_n].info.flags.tag, all_sc[step_n].index, step_row, step_base_row);
        end
        wrong = step_info.gram != all_sc[step_n].info || step_info.approx != (all_sc[step_n].kind == 2) ||
            int'(step_info.terms) != ((all_sc[step_n].kind == 2) ? jobs[all_sc[step_n].job].terms : 1);
        if (all_sc[step_n].kind == 1) begin
          int b;
          b = all_sc[step_n].base;
          wrong |= step_info.base_layer_exp != all_sc[b].info.layer_exp ||
              int'(step_info.base_inv_exp) != all_sc[b].chol_exp ||
              step_info.base_exp_h != all_sc[b].info.flags.exp_h ||
              step_info.base_loaded != (all_sc[b].chol_loaded != 0) ||
              step_info.base_failed != (all_sc[b].chol_failed != 0);
        end
        if (wrong) begin
          $fatal(1, "sched_sme: step request of tag %0d sc %0d carries the wrong information",
                 all_sc[step_n].info.flags.tag, all_sc[step_n].index);
        end
        step_count[step_n] = step_count.exists(step_n) ? step_count[step_n] + 1 : 1;
        step_order.push_back(step_n);
        step_requests++;
        step_row = 0;
        step_base_row = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && step_rsp.valid) begin
      int layers;
      int rsp_n;
      last_progress = cycle;
      if (!step_rsp.ready) $fatal(1, "sched_sme: step response refused");
      if (step_order.size() == 0) $fatal(1, "sched_sme: step response with no request");
      rsp_n = step_order[0];
      layers = int'(all_sc[rsp_n].info.flags.layers);
      if (step_rsp.info.tag != all_sc[rsp_n].info.flags.tag || int'(step_rsp.info.sc) != all_sc[rsp_n].index) begin
        $fatal(1, "sched_sme: step response for tag %0d sc %0d, expected tag %0d sc %0d",
               step_rsp.info.tag, step_rsp.info.sc, all_sc[rsp_n].info.flags.tag, all_sc[rsp_n].index);
      end
      if (int'(step_rsp.info.pass) != all_sc[rsp_n].pass) begin
        $fatal(1, "sched_sme: step of tag %0d sc %0d (U %0d, mode %0d): pass %0d, model %0d",
               all_sc[rsp_n].info.flags.tag, all_sc[rsp_n].index, layers, jobs[all_sc[rsp_n].job].mode, step_rsp.info.pass, all_sc[rsp_n].pass);
      end
      if (all_sc[rsp_n].pass != 0) begin
        if (int'(step_rsp.row) != step_rsp_row || int'(step_rsp.info.inv_exp) != all_sc[rsp_n].step_exp ||
            step_rsp.info.step_err != all_sc[rsp_n].step_b2) begin
          $fatal(1, "sched_sme: step of tag %0d sc %0d row %0d: xe %0d b2 %0d, model xe %0d b2 %0d",
                 all_sc[rsp_n].info.flags.tag, all_sc[rsp_n].index, step_rsp.row, step_rsp.info.inv_exp,
                 step_rsp.info.step_err, all_sc[rsp_n].step_exp, all_sc[rsp_n].step_b2);
        end
        for (int j = 0; j < layers; j++) begin
          if (step_rsp.data[j] != `KT_AT(all_sc[rsp_n].step_x, step_rsp_row, j)) begin
            $fatal(1, "sched_sme: step of tag %0d sc %0d: X[%0d][%0d] differs from the model",
                   all_sc[rsp_n].info.flags.tag, all_sc[rsp_n].index, step_rsp_row, j);
          end
        end
      end
      if (step_rsp.last != (all_sc[rsp_n].pass == 0 || step_rsp_row == layers - 1)) begin
        $fatal(1, "sched_sme: step response of tag %0d sc %0d ends on row %0d", all_sc[rsp_n].info.flags.tag,
               all_sc[rsp_n].index, step_rsp_row);
      end
      step_rsp_row++;
      if (step_rsp.last) begin
        if (all_sc[rsp_n].pass != 0) step_passes++;
        else step_fails++;
        void'(step_order.pop_front());
        step_rsp_row = 0;
      end
    end
  end

  // SME INPUT MONITOR
  // Each subcarrier must reach the SME in order with the inverse the model chose for it.
  int mat_row = 0;
  int mat_n = -1;
  int mat_checked = 0;

  always @(posedge clk) begin
    if (rst_n && sme.valid && sme.ready) begin
      int layers;
      kt_eq_info_t want;
      last_progress = cycle;
      if (mat_row == 0) begin
        while (exp_mat.size() > 0 && dropped(exp_mat[0]) &&
               !(sme.info.gram == all_sc[exp_mat[0]].info)) begin
          void'(exp_mat.pop_front());
        end
        if (exp_mat.size() == 0 || !(sme.info.gram == all_sc[exp_mat[0]].info)) begin
          $fatal(1, "sched_sme: SME got tag %0d sc %0d out of order", sme.info.gram.flags.tag,
                 sme.info.gram.flags.sc);
        end
        mat_n = exp_mat.pop_front();
      end
      layers = int'(all_sc[mat_n].info.flags.layers);
      want.gram = all_sc[mat_n].info;
      want.inv_exp = KtShiftW'(all_sc[mat_n].inv_exp);
      want.loaded = all_sc[mat_n].loaded != 0;
      want.failed = all_sc[mat_n].failed != 0;
      want.promoted = all_sc[mat_n].promoted != 0;
      want.step_err = all_sc[mat_n].b2;
      if (sme.info != want) begin
        $fatal(1, "sched_sme: SME info of tag %0d sc %0d: xe %0d promoted %0d b2 %0d, model %0d %0d %0d",
               all_sc[mat_n].info.flags.tag, all_sc[mat_n].index, sme.info.inv_exp, sme.info.promoted, sme.info.step_err,
               all_sc[mat_n].inv_exp, all_sc[mat_n].promoted, all_sc[mat_n].b2);
      end
      if (sme.is_mf != (mat_row >= layers) ||
          int'(sme.row) != ((mat_row >= layers) ? mat_row - layers : mat_row) ||
          sme.last != (mat_row == layers + KtSymbols - 1)) begin
        $fatal(1, "sched_sme: SME row framing of tag %0d sc %0d at row %0d", all_sc[mat_n].info.flags.tag,
               all_sc[mat_n].index, mat_row);
      end
      for (int j = 0; j < layers; j++) begin
        kt_cm18_t want_value;
        if (mat_row < layers) begin
          want_value = `KT_AT(all_sc[mat_n].x, mat_row, j);
        end else begin
          want_value.i = KtMantW'(all_sc[mat_n].mf[2*(16*(mat_row-layers)+j)]);
          want_value.q = KtMantW'(all_sc[mat_n].mf[2*(16*(mat_row-layers)+j)+1]);
        end
        if (sme.data[j] != want_value) begin
          $fatal(1, "sched_sme: SME row %0d of tag %0d sc %0d differs in column %0d", mat_row,
                 all_sc[mat_n].info.flags.tag, all_sc[mat_n].index, j);
        end
      end
      mat_row++;
      if (sme.last) begin
        mat_row = 0;
        mat_checked++;
      end
    end
  end

  // RE AND RECORD SINKS
  int   re_ready_percent = 100;
  int   stat_ready_percent = 100;
  bit   sink_hold = 1'b0;
  int   beats_checked = 0;
  int   records_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      re.ready   <= 1'b0;
      stat.ready <= 1'b0;
    end else begin
      re.ready   <= !sink_hold && $urandom_range(99) < re_ready_percent;
      stat.ready <= $urandom_range(99) < stat_ready_percent;
    end
  end

  function automatic bit beat_matches(beat_t beat);
    return re.tag == all_sc[beat.n].info.flags.tag && int'(re.sc) == all_sc[beat.n].index && re.symbol == beat.symbol &&
        re.job_last == beat.job_last && !re.transform && re.lane == beat.lane;
  endfunction

  always @(posedge clk) begin
    if (rst_n && re.valid && re.ready) begin
      beat_t beat;
      last_progress = cycle;
      while (exp_beats.size() > 0 && dropped(exp_beats[0].n) && !beat_matches(exp_beats[0])) begin
        void'(exp_beats.pop_front());
        skipped_outputs++;
      end
      if (exp_beats.size() == 0) begin
        $fatal(1, "sched_sme: beat tag %0d sc %0d symbol %0d with nothing owed", re.tag, re.sc,
               re.symbol);
      end
      beat = exp_beats[0];
      if (!beat_matches(beat)) begin
        for (int k = 0; k < KtLanesPerBeat; k++) begin
          $display("sched_sme: lane %0d got L%0d v%0d e%0d x %0d,%0d mu %0d cm %0d csh %0d", k,
                   re.lane[k].layer, re.lane[k].valid, re.lane[k].erase, re.lane[k].x.i,
                   re.lane[k].x.q, re.lane[k].mu, re.lane[k].scale, re.lane[k].shift);
          $display("sched_sme: lane %0d want L%0d v%0d e%0d x %0d,%0d mu %0d cm %0d csh %0d", k,
                   beat.lane[k].layer, beat.lane[k].valid, beat.lane[k].erase, beat.lane[k].x.i,
                   beat.lane[k].x.q, beat.lane[k].mu, beat.lane[k].scale, beat.lane[k].shift);
        end
        $fatal(1, "sched_sme: cycle %0d: beat tag %0d sc %0d symbol %0d, expected tag %0d sc %0d symbol %0d (job %0d, mode %0d, promoted %0d, kind %0d)",
               cycle, re.tag, re.sc, re.symbol, all_sc[beat.n].info.flags.tag,
               all_sc[beat.n].index, beat.symbol, all_sc[beat.n].job,
               jobs[all_sc[beat.n].job].mode, all_sc[beat.n].promoted, all_sc[beat.n].kind);
      end
      void'(exp_beats.pop_front());
      beats_checked++;
      if (beat.retires) begin
        if (beats_done.exists(beat.n)) $fatal(1, "sched_sme: subcarrier %0d retired twice", beat.n);
        beats_done[beat.n] = 1'b1;
        retire_check(beat.n);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && stat.valid && stat.ready) begin
      kt_sc_stat_t want;
      last_progress = cycle;
      while (exp_records.size() > 0 && dropped(exp_records[0]) &&
             stat.stat != record_of(exp_records[0])) begin
        void'(exp_records.pop_front());
        skipped_outputs++;
      end
      if (exp_records.size() == 0) begin
        $fatal(1, "sched_sme: record tag %0d sc %0d with nothing owed", stat.stat.tag, stat.stat.sc);
      end
      want = record_of(exp_records[0]);
      if (stat.stat != want) begin
        $display("sched_sme: record got fault %h sinr %h clipped %0d", stat.stat.fault,
                 stat.stat.sinr_valid, stat.stat.clipped_res);
        $display("sched_sme: record want fault %h sinr %h clipped %0d", want.fault,
                 want.sinr_valid, want.clipped_res);
        $fatal(1, "sched_sme: cycle %0d: record tag %0d sc %0d, expected tag %0d sc %0d", cycle,
               stat.stat.tag, stat.stat.sc, want.tag, want.sc);
      end
      if (record_done.exists(exp_records[0])) $fatal(1, "sched_sme: record sent twice");
      record_done[exp_records[0]] = 1'b1;
      retire_check(exp_records.pop_front());
      records_checked++;
    end
  end

  // LINK OCCUPANCY
  // Cycles of the SME link moving, refused by the SME and left idle by the scheduler, while a
  // phase runs.
  bit measuring = 1'b0;
  longint sme_moving = 0;
  longint sme_refused = 0;
  longint sme_idle = 0;
  longint gram_refused = 0;
  longint chol_sent = 0;

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      if (sme.valid && sme.ready) sme_moving++;
      else if (sme.valid) sme_refused++;
      else sme_idle++;
      if (gram.valid && !gram.ready) gram_refused++;
      if (chol_req.valid && chol_req.ready) chol_sent++;
    end
  end

  // WATCHDOGS
  function automatic bit work_left();
    return exp_beats.size() > 0 || exp_records.size() > 0 || sending || rsp_busy ||
        running.size() > 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "sched_sme: cycle watchdog at %0d cycles", cycle);
    end
    if (rst_n && work_left() && cycle - last_progress > StallCycles && !sink_hold) begin
      $fatal(1, "sched_sme: no handshake on any link for %0d cycles, %0d beats and %0d records owed",
             StallCycles, exp_beats.size(), exp_records.size());
    end
  end

  // PHASES
  int layers = 8;
  int rbs = 6;
  int next_tag = 0;
  string summary_name[$];
  real summary_rate[$];
  real summary_steady[$];
  int total_promoted = 0;
  int total_stepped = 0;

  // Once everything owed has left, nothing of the phase may stay inside either unit.
  task automatic drain(string name);
    longint start = cycle;
    while (work_left()) begin
      @(posedge clk);
      if (cycle - start > 50_000 + 500 * longint'(all_sc.size())) begin
        $fatal(1, "sched_sme: %s did not drain", name);
      end
    end
    repeat (8) @(posedge clk);
    if (sched_busy != '0 || sme_busy != '0) begin
      $fatal(1, "sched_sme: busy %b (scheduler) %b (SME) after %s drained", sched_busy, sme_busy,
             name);
    end
    if (step_order.size() != 0 || exp_mat.size() != 0) begin
      $fatal(1, "sched_sme: %0d step responses and %0d SME subcarriers owed after %s", step_order.size(),
             exp_mat.size(), name);
    end
  endtask

  // Every subcarrier of a finished job went to the engines exactly as the model decided.
  task automatic check_job(int id);
    job_t job = jobs[id];
    if (job.aborted) return;
    if (job.retired != job.count) begin
      $fatal(1, "sched_sme: job %0d retired %0d of %0d subcarriers", id, job.retired, job.count);
    end
    for (int n = job.first; n < job.first + job.count; n++) begin
      int chol_want = (all_sc[n].kind == 0 || all_sc[n].promoted != 0) ? 1 : 0;
      int step_want = (all_sc[n].kind != 0) ? 1 : 0;
      int chol_got = chol_count.exists(n) ? chol_count[n] : 0;
      int step_got = step_count.exists(n) ? step_count[n] : 0;
      if (chol_got != chol_want || step_got != step_want) begin
        $fatal(1, "sched_sme: job %0d sc %0d went %0d times to the Cholesky engine and %0d to the steps, expected %0d and %0d",
               id, n - job.first, chol_got, step_got, chol_want, step_want);
      end
    end
  endtask

  // Jobs of one phase run back to back on consecutive tags. In a stress phase the Gram link has
  // gaps, the RE and record sinks withhold ready at random, and the RE sink is held off once for
  // HoldCycles while the first job is inside, and the window must fill. Job early_abort, when
  // not negative, is aborted once half of it has crossed the Gram link, and job late_abort once
  // three of its subcarriers have retired. Every job of tau = 0 in adaptive mode must have every
  // step promoted in the model.
  typedef struct {
    string name;
    int jobs;
    spec_t specs[4];
    bit stress;
    int early_abort;
    int late_abort;
  } plan_t;

  task automatic phase(plan_t plan);
    string name = plan.name;
    bit stress = plan.stress;
    int ids[$];
    int total = 0;
    int stepped = 0;
    int promoted = 0;
    real rate;
    real steady;
    @(posedge clk);
    #1;

    // Nothing is inside between phases, so the lists start afresh and long runs stay small.
    all_sc.delete();
    jobs.delete();
    chol_count.delete();
    step_count.delete();
    beats_done.delete();
    record_done.delete();
    retire_cycle.delete();
    last_retired = -1;
    for (int j = 0; j < plan.jobs; j++) begin
      int id;
      make_job(next_tag, layers, rbs, plan.specs[j], id);
      next_tag = (next_tag + 1) % KtTags;
      ids.push_back(id);
    end
    foreach (ids[j]) begin
      for (int n = jobs[ids[j]].first; n < jobs[ids[j]].first + jobs[ids[j]].count; n++) begin
        expect_outputs(n);
      end
    end
    gram_gap_percent = stress ? 20 : 0;
    re_ready_percent = stress ? 60 : 100;
    stat_ready_percent = stress ? 70 : 100;
    last_progress = cycle;
    sme_moving = 0;
    sme_refused = 0;
    sme_idle = 0;
    gram_refused = 0;
    most_inside = 0;
    chol_sent = 0;
    measuring = 1'b1;
    fork
      begin
        sending = 1'b1;
        foreach (ids[j]) send_job(ids[j]);
        sending = 1'b0;
      end
      if (stress) begin
        while (jobs[ids[0]].sent < jobs[ids[0]].count / 3 && !jobs[ids[0]].aborted) begin
          @(posedge clk);
        end
        sink_hold = 1'b1;
        repeat (HoldCycles) @(posedge clk);
        sink_hold = 1'b0;
        last_progress = cycle;
      end
      // aborts in job order, which is also the order of their triggers
      foreach (ids[j]) begin
        if (j == plan.early_abort || j == plan.late_abort) abort(ids[j], j == plan.late_abort);
      end
    join
    drain(name);
    measuring = 1'b0;
    foreach (ids[j]) begin
      job_t job;
      job = jobs[ids[j]];
      check_job(ids[j]);
      if (job.mode == 1 && job.tau == 0 && job.promoted != job.count - job.count / job.spacing) begin
        $fatal(1, "sched_sme: tau = 0 promoted %0d of %0d steps in the model", job.promoted,
               job.count - job.count / job.spacing);
      end
      total += jobs[ids[j]].aborted ? jobs[ids[j]].retired : jobs[ids[j]].count;
      stepped += jobs[ids[j]].stepped;
      promoted += jobs[ids[j]].promoted;
    end
    total_promoted += promoted;
    total_stepped += stepped;
    // from the first Gram row, and from the eighth retirement on, which leaves out the fill
    rate = real'(jobs[ids[ids.size()-1]].done_cycle - jobs[ids[0]].start_cycle) / real'(total);
    steady = 0.0;
    if (retire_cycle.exists(jobs[ids[0]].first + 7)) begin
      steady = real'(jobs[ids[ids.size()-1]].done_cycle - retire_cycle[jobs[ids[0]].first+7]) /
          real'(total - 8);
    end
    $display("sched_sme: U = %0d, %s%s: %0d jobs, %0d subcarriers retired, %0d stepped and %0d promoted in the model, %.1f cycles per subcarrier, %.1f after the first eight",
             layers, name, stress ? ", stress" : "", ids.size(), total, stepped, promoted, rate,
             steady);
    $display("sched_sme: U = %0d, %s%s: up to %0d subcarriers inside, SME link moving in %.1f%% of cycles, refused by the SME in %.1f%%, idle in %.1f%%, Gram rows refused in %.1f%%, Cholesky request rows in %.1f%%",
             layers, name, stress ? ", stress" : "", most_inside,
             100.0 * real'(sme_moving) / real'(sme_moving + sme_refused + sme_idle),
             100.0 * real'(sme_refused) / real'(sme_moving + sme_refused + sme_idle),
             100.0 * real'(sme_idle) / real'(sme_moving + sme_refused + sme_idle),
             100.0 * real'(gram_refused) / real'(sme_moving + sme_refused + sme_idle),
             100.0 * real'(chol_sent) / real'(sme_moving + sme_refused + sme_idle));
    if (stress && most_inside < ((layers > 8) ? 32 : 64)) begin
      $fatal(1, "sched_sme: the window never filled in %s (at most %0d subcarriers inside)", name,
             most_inside);
    end
    if (!stress) begin
      summary_name.push_back(name);
      summary_rate.push_back(rate);
      summary_steady.push_back(steady);
    end
  endtask

  // The job's remaining rows stay away from the Gram link, as after a read error, and both units
  // must drop the job within DrainBound cycles.
  task automatic abort(int id, bit late);
    int tag = jobs[id].tag;
    longint at;
    longint sched_free;
    longint sme_free;
    if (late) begin
      while (jobs[id].retired < 3) @(posedge clk);
    end else begin
      while (jobs[id].sent < jobs[id].count / 2) @(posedge clk);
    end
    @(posedge clk);
    abort_now[tag] <= 1'b1;
    jobs[id].aborted = 1'b1;
    at = cycle;
    sched_free = -1;
    sme_free = -1;
    while (sched_busy[tag] || sme_busy[tag]) begin
      @(posedge clk);
      if (!sched_busy[tag] && sched_free < 0) sched_free = cycle - at;
      if (!sme_busy[tag] && sme_free < 0) sme_free = cycle - at;
      if (cycle - at > DrainBound) begin
        $fatal(1, "sched_sme: aborted job still busy after %0d cycles (scheduler %0d, SME %0d)",
               DrainBound, sched_busy[tag], sme_busy[tag]);
      end
    end
    $display("sched_sme: U = %0d, job %0d aborted with %0d of %0d subcarriers sent and %0d retired, both units free %0d cycles later (scheduler %0d, SME %0d)",
             layers, id, jobs[id].sent, jobs[id].count, jobs[id].retired, cycle - at, sched_free,
             sme_free);

    // Nothing of the job can leave now, so what it still owed is dropped.
    dropped_total += jobs[id].entered - jobs[id].retired;
    foreach (exp_beats[n]) if (all_sc[exp_beats[n].n].job == id) skipped_outputs++;
    exp_mat = exp_mat.find(n) with (all_sc[n].job != id);
    exp_beats = exp_beats.find(b) with (all_sc[b.n].job != id);
    exp_records = exp_records.find(n) with (all_sc[n].job != id);
    repeat (2) @(posedge clk);
    abort_now[tag] <= 1'b0;
  endtask

  function automatic spec_t make_spec(int mode, int spacing, int terms, int tau, int alpha,
                                      int initializer, real spread, real leak);
    spec_t spec;
    spec.mode = mode;
    spec.spacing = spacing;
    spec.terms = terms;
    spec.tau = tau;
    spec.alpha = alpha;
    spec.initializer = initializer;
    spec.spread = spread;
    spec.leak = leak;
    spec.snr_db = 15.0 + real'($urandom_range(15));
    return spec;
  endfunction

  // CONFIGURATION
  // Every mode at one layer count: two jobs back to back with the RE sink always ready, which
  // gives the cycles per subcarrier, and two more under stress. Approximate mode gets channels
  // closer to diagonal at 16 layers, and adaptive mode a looser tau, so that both see passing
  // and failing steps. Each task has one call site, because some simulators copy a task's body
  // into every place that calls it.
  plan_t plan[$];

  function automatic void add(string name, spec_t specs[$], bit stress, int early_abort = -1,
                              int late_abort = -1);
    plan_t entry;
    entry.name = name;
    entry.jobs = specs.size();
    foreach (specs[j]) entry.specs[j] = specs[j];
    entry.stress = stress;
    entry.early_abort = early_abort;
    entry.late_abort = late_abort;
    plan.push_back(entry);
  endfunction

  function automatic void make_plan(int layer_count, bit stress);
    spec_t specs[$];
    int tau_step = (layer_count > 8) ? 13107 : 6554;  // 0.2 and 0.1
    int tau_approx = 45875;  // 0.7
    real leak = 8.0 / real'(layer_count);
    plan.delete();

    // exact
    specs = '{make_spec(0, 1, 1, 0, 0, 0, 10.0, 1.0), make_spec(0, 1, 1, 0, 0, 0, 40.0, 1.0)};
    add("exact", specs, 1'b0);
    if (stress) add("exact", specs, 1'b1);

    // adaptive, a slow and a fast channel, each pair with two spacings
    specs = '{make_spec(1, 12, 1, tau_step, 0, 0, 6.0, 1.0),
              make_spec(1, 6, 1, tau_step / 2, 0, 0, 200.0, 1.0)};
    add("adaptive", specs, 1'b0);
    specs = '{make_spec(1, 4, 1, tau_step, 0, 0, 120.0, 1.0),
              make_spec(1, 3, 1, tau_step / 2, 0, 0, 300.0, 1.0)};
    if (stress) add("adaptive", specs, 1'b1);

    // approximate, both initializers and a fixed alpha
    for (int k = 1; k <= 3; k++) begin
      specs = '{make_spec(2, 1, k, tau_approx, 0, 0, 10.0, 0.05 * leak),
                make_spec(2, 1, k, tau_approx, 0, 1, 10.0, 0.1 * leak)};
      add($sformatf("approximate K = %0d", k), specs, 1'b0);
      specs = '{make_spec(2, 1, k, tau_approx, 14000, 0, 10.0, 0.08 * leak),
                make_spec(2, 1, k, tau_approx / 2, 0, 1, 10.0, 0.15 * leak)};
      if (stress) add($sformatf("approximate K = %0d", k), specs, 1'b1);
    end

    // full promotion
    specs = '{make_spec(1, 12, 1, 0, 0, 0, 6.0, 1.0), make_spec(1, 12, 1, 0, 0, 0, 6.0, 1.0)};
    add("full promotion", specs, 1'b0);
    specs = '{make_spec(1, 6, 1, 0, 0, 0, 6.0, 1.0), make_spec(1, 2, 1, 0, 0, 0, 30.0, 1.0)};
    if (stress) add("full promotion", specs, 1'b1);

    // aborts of the first job once three of its subcarriers have left and of the third halfway in
    specs = '{make_spec(1, 6, 1, tau_step, 0, 0, 60.0, 1.0), make_spec(0, 1, 1, 0, 0, 0, 20.0, 1.0),
              make_spec(2, 1, 2, tau_approx, 0, 0, 10.0, 0.08 * leak),
              make_spec(1, 12, 1, tau_step, 0, 0, 20.0, 1.0)};
    add("abort", specs, 1'b1, 2, 0);
  endfunction

  task automatic run_config(int layer_count, int rb_count, bit stress);
    int beats_before = beats_checked;
    int records_before = records_checked;
    int passes_before = step_passes;
    int fails_before = step_fails;
    longint start = cycle;
    layers = layer_count;
    rbs = rb_count;
    summary_name.delete();
    summary_rate.delete();
    summary_steady.delete();
    $display("sched_sme: U = %0d, B = %0d, %0d RBs (%0d subcarriers) per job, Cholesky latency %0d to %0d cycles",
             layers, Antennas, rbs, KtScPerRb * rbs,
             3 * ((chol_latency > 0) ? chol_latency : 25 * layers) / 5,
             (chol_latency > 0) ? chol_latency : 25 * layers);
    make_plan(layer_count, stress);
    foreach (plan[p]) phase(plan[p]);

    $display("sched_sme: cycles per subcarrier at U = %0d, two jobs back to back, RE sink always ready, from the first Gram row and after the first eight retirements:",
             layers);
    foreach (summary_name[n]) begin
      $display("sched_sme:   %s: %.1f, %.1f", summary_name[n], summary_rate[n], summary_steady[n]);
    end
    $display("sched_sme: U = %0d: %0d beats and %0d records checked, %0d steps passed and %0d failed, %0d cycles",
             layers, beats_checked - beats_before, records_checked - records_before,
             step_passes - passes_before, step_fails - fails_before, cycle - start);
    if (step_passes == passes_before || step_fails == fails_before) begin
      $fatal(1, "sched_sme: no passing or no failing step at U = %0d", layers);
    end
  endtask

  // MAIN
  // +layers=N runs one layer count, +rbs=N sets the RBs per job, +chol_latency=N the longest
  // Cholesky latency, +watchdog=N the cycle watchdog (300,000 cycles per RB with +rbs) and
  // +no_stress leaves out the stress phases.
  initial begin
    int only = 0;
    int rb_count = 0;
    int configs[$];
    bit stress = 1'b1;
    void'($value$plusargs("layers=%d", only));
    void'($value$plusargs("rbs=%d", rb_count));
    void'($value$plusargs("chol_latency=%d", chol_latency));
    if (rb_count > 0) watchdog_cycles = 300_000 * longint'(rb_count);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    if ($test$plusargs("no_stress")) stress = 1'b0;
    for (int t = 0; t < KtTags; t++) begin
      contexts[t] = '0;
      tag_job[t] = 0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    #1;

    // Jobs are longer than the window (64 slots at 8 layers, 32 at 16).
    if (only == 0) begin
      configs = '{8, 16};
    end else begin
      configs = '{only};
    end
    foreach (configs[c]) begin
      run_config(configs[c], (rb_count > 0) ? rb_count : ((configs[c] > 8) ? 4 : 6), stress);
    end

    $display("sched_sme: %0d beats and %0d records checked, %0d subcarriers to the SME, %0d beats of aborted jobs dropped",
             beats_checked, records_checked, mat_checked, skipped_outputs);
    $display("sched_sme: %0d inverses requested, %0d steps requested (%0d passed, %0d failed), %0d stepped and %0d promoted in the model",
             chol_requests, step_requests, step_passes, step_fails, total_stepped, total_promoted);
    $display("sched_sme: PASS in %0d cycles", cycle);
    $finish;
  end

`undef KT_AT

endmodule
