// Job records, register map and model imports shared by the top-level testbench.
package kt_tb_pkg;
`include "kt_model_dpi.svh"

  typedef logic [39:0] addr_t;

  // REGISTER MAP
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCaps = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStat = 12'h014;
  localparam logic [11:0] RegRingBaseLo = 12'h020;
  localparam logic [11:0] RegRingBaseHi = 12'h024;
  localparam logic [11:0] RegRingSize = 12'h028;
  localparam logic [11:0] RegProdIdx = 12'h02C;
  localparam logic [11:0] RegConsIdx = 12'h030;
  localparam logic [11:0] RegTimeout = 12'h034;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegErrlogStat = 12'h050;
  localparam logic [11:0] RegErrlogPop = 12'h054;
  localparam logic [11:0] RegErrlogCode = 12'h058;
  localparam logic [11:0] RegErrlogJob = 12'h05C;
  localparam logic [11:0] RegErrlogAddrLo = 12'h060;
  localparam logic [11:0] RegErrlogAddrHi = 12'h064;
  localparam logic [11:0] RegJobsDone = 12'h070;
  localparam logic [11:0] RegJobsFailed = 12'h074;

  localparam logic [31:0] IrqDone = 32'h1;
  localparam logic [31:0] IrqJobError = 32'h2;
  localparam logic [31:0] IrqFatal = 32'h4;
  localparam logic [31:0] IrqErrlog = 32'h8;

  // COMPLETION CODES
  localparam int CodeOk = 0;
  localparam int CodeBadDescriptor = 1;
  localparam int CodeUnsupported = 2;
  localparam int CodeAborted = 3;
  localparam int CodeSequenceError = 4;
  localparam int CodeWriteError = 5;
  localparam int CodeDescReadError = 6;

  // region kinds of an output byte
  localparam int KindLlr = 0;
  localparam int KindFault = 1;
  localparam int KindStatus = 2;
  localparam int KindScratch = 4;
  localparam int KindPrecoder = 3;

  // Input and output buffers are taken in address order with random gaps, so every job has its
  // own bytes and runs start at varied offsets from 4 KB boundaries.
  class kt_tb_heap;
    static addr_t next = 40'h01_0000_0000;

    static function addr_t take(longint unsigned bytes, int unsigned align);
      addr_t at = (next + addr_t'(align - 1)) & ~addr_t'(align - 1);
      next = at + addr_t'(bytes) + addr_t'(64 * $urandom_range(0, 80));
      return at;
    endfunction
  endclass

  // ONE JOB
  class kt_tb_job;
    int unsigned seq;  // submission order over the run
    int unsigned ring_index;
    logic [31:0] word[64];  // descriptor, 256 bytes

    // descriptor fields as written
    int unsigned job_id;
    int unsigned antennas;
    int unsigned layers;
    int unsigned rbs;
    int unsigned qm[16];
    int unsigned mode;  // 0 exact, 1 adaptive, 2 approximate
    addr_t llr_addr;
    longint unsigned llr_stride;
    addr_t fault_addr;
    addr_t status_addr;  // bits 5:0 cleared
    logic [15:0] dfts = 0;  // DFT-s-OFDM layers
    addr_t scratch_addr;
    bit precoder;  // export bit of CFG
    addr_t precoder_addr;  // bits 5:0 cleared

    // model prediction
    int handle = -1;
    int code;
    int detail;
    longint unsigned addr;
    int detail_known;
    int addr_known;
    int status_written;
    int status_failed;
    int halts;
    int error_log;

    // allowances
    longint unsigned extra_cycles = 0;  // added to the cycle bound, e.g. a read timeout
    bit killed = 0;  // reset while in flight

    // observed
    longint unsigned fetched = 0;  // descriptor AR accepted
    longint unsigned arrival = 0;  // descriptor RLAST accepted
    longint unsigned finish = 0;  // status B accepted
    int unsigned status_bursts = 0;  // status AWs at the record's first line
    longint unsigned res_seen = 0;  // equalized layer-REs on the monitor
    bit checked = 0;

    // inputs placed by build(), written to both memories by the testbench and then dropped
    addr_t line_addr[$];
    logic [511:0] line_data[$];

    function int unsigned subcarriers();
      return 12 * rbs;
    endfunction

    function bit moves_data();
      return code == CodeOk || code == CodeWriteError || code == CodeAborted ||
          code == CodeSequenceError || killed;
    endfunction

    function bit writes_once();
      return !killed && (code == CodeOk || code == CodeWriteError);
    endfunction

    function bit has_status();
      return !killed && status_written != 0;
    endfunction

    function longint unsigned llr_bytes(int unsigned layer);
      return 144 * longint'(rbs) * qm[layer];
    endfunction

    // Scratch rows are written for DFT-s-OFDM layers only.
    function addr_t scratch_row(int unsigned layer);
      return scratch_addr + addr_t'(576 * longint'(rbs) * layer);
    endfunction

    function longint unsigned scratch_bytes();
      return 576 * longint'(rbs);
    endfunction

    function longint unsigned precoder_bytes();
      return (64 + 4 * longint'(antennas) * layers) * rbs;
    endfunction

    // Region kind of a byte, or -1 when the job does not own it.
    function int region_of(addr_t a);
      if (has_status() && a >= status_addr && a < status_addr + 128) return KindStatus;
      if (killed && a >= status_addr && a < status_addr + 128) return KindStatus;
      if (!moves_data()) return -1;
      if (a >= fault_addr && a < fault_addr + 48 * rbs) return KindFault;
      if (precoder && a >= precoder_addr && a < precoder_addr + addr_t'(precoder_bytes()))
        return KindPrecoder;
      for (int unsigned l = 0; l < layers; l++)
        if (dfts[l] && a >= scratch_row(l) && a < scratch_row(l) + addr_t'(scratch_bytes()))
          return KindScratch;
      for (int unsigned l = 0; l < layers; l++)
        if (a >= llr_addr + addr_t'(l * llr_stride) && a < llr_addr + addr_t'(l * llr_stride) +
            addr_t'(llr_bytes(l)))
          return KindLlr;
      return -1;
    endfunction

    // INPUT DATA
    local addr_t stage_line = '1;
    local logic [511:0] stage_data;

    local function void stage_flush();
      if (stage_line != '1) begin
        line_addr.push_back(stage_line);
        line_data.push_back(stage_data);
      end
      stage_line = '1;
    endfunction

    // Rows are whole lines, so a line is never merged with older memory content.
    local function void put_word(addr_t a, logic [31:0] value);
      addr_t line = {a[39:6], 6'd0};
      if (line != stage_line) begin
        stage_flush();
        stage_line = line;
        stage_data = '0;
      end
      stage_data[8*a[5:0]+:32] = value;
    endfunction

    local static function real uniform();
      return real'($urandom) / 4294967296.0;
    endfunction

    local static function int clamp16(real value);
      if (value > 32767.0) return 32767;
      if (value < -32768.0) return -32768;
      return $rtoi(value + (value >= 0 ? 0.5 : -0.5));
    endfunction

    local static function real pam_level(int unsigned bits);
      int m = bits / 2;
      int level = 2 * $urandom_range(0, (1 << m) - 1) - ((1 << m) - 1);
      real k2 = (m == 1) ? 2.0 : (m == 2) ? 10.0 : (m == 3) ? 42.0 : 170.0;
      return real'(level) / $sqrt(k2);
    endfunction

    // Channels and samples follow y = H s + n with a random peak, layer power spread and noise.
    // With a delay of zero every channel value is drawn alone. Otherwise each (layer, antenna)
    // channel is a sum of four taps up to that delay in samples of a 4096-point symbol, so that
    // it varies smoothly across subcarriers as the adaptive step expects. The tap scale keeps the
    // power of the independent draw.
    local function void fill_inputs(addr_t smp_addr, longint unsigned smp_stride, addr_t chn_addr,
                                    longint unsigned chn_stride, real spread_db, real snr_db,
                                    real delay);
      int unsigned k_total = subcarriers();
      real h_re[], h_im[], gain[16], amp, y_scale, power = 0, sigma;
      real tap_re[4], tap_im[4], tap_delay[4];
      amp = real'(1 << $urandom_range(7, 13));
      foreach (gain[l]) begin
        gain[l] = 10.0 ** (-uniform() * spread_db / 20.0);
        if (l < layers) power += gain[l] * gain[l];
      end
      h_re = new[k_total * antennas * layers];
      h_im = new[k_total * antennas * layers];
      if (delay > 0.0)
        for (int unsigned l = 0; l < layers; l++)
          for (int unsigned b = 0; b < antennas; b++) begin
            foreach (tap_re[p]) begin
              tap_re[p] = (2.0 * uniform() - 1.0) * 0.3536;
              tap_im[p] = (2.0 * uniform() - 1.0) * 0.3536;
              tap_delay[p] = uniform() * delay;
            end
            for (int unsigned k = 0; k < k_total; k++) begin
              int n = (k * antennas + b) * layers + l;
              real v_re = 0.0, v_im = 0.0;
              foreach (tap_re[p]) begin
                real phase = -6.283185307179586 * real'(k) * tap_delay[p] / 4096.0;
                v_re += tap_re[p] * $cos(phase) - tap_im[p] * $sin(phase);
                v_im += tap_re[p] * $sin(phase) + tap_im[p] * $cos(phase);
              end
              h_re[n] = clamp16(v_re * amp * gain[l]);
              h_im[n] = clamp16(v_im * amp * gain[l]);
            end
          end
      else
        for (int unsigned l = 0; l < layers; l++)
          for (int unsigned k = 0; k < k_total; k++)
            for (int unsigned b = 0; b < antennas; b++) begin
              int n = (k * antennas + b) * layers + l;
              h_re[n] = clamp16((2.0 * uniform() - 1.0) * amp * gain[l]);
              h_im[n] = clamp16((2.0 * uniform() - 1.0) * amp * gain[l]);
            end
      for (int unsigned l = 0; l < layers; l++)
        for (int unsigned k = 0; k < k_total; k++)
          for (int unsigned b = 0; b < antennas; b++) begin
            int n = (k * antennas + b) * layers + l;
            put_word(chn_addr + addr_t'(l * chn_stride + 4 * (k * antennas + b)),
                     {16'(int'(h_im[n])), 16'(int'(h_re[n]))});
          end
      stage_flush();

      // samples at an RMS near 2^11 so that few clip
      y_scale = 2048.0 / (amp * $sqrt(power / 3.0) + 1.0);
      sigma = 2048.0 * 10.0 ** (-snr_db / 20.0);
      for (int unsigned t = 0; t < 12; t++)
        for (int unsigned k = 0; k < k_total; k++) begin
          real s_re[16], s_im[16];
          for (int unsigned l = 0; l < layers; l++) begin
            s_re[l] = pam_level(qm[l]);
            s_im[l] = pam_level(qm[l]);
          end
          for (int unsigned b = 0; b < antennas; b++) begin
            real y_re = 0, y_im = 0;
            for (int unsigned l = 0; l < layers; l++) begin
              int n = (k * antennas + b) * layers + l;
              y_re += h_re[n] * s_re[l] - h_im[n] * s_im[l];
              y_im += h_re[n] * s_im[l] + h_im[n] * s_re[l];
            end
            y_re = y_re * y_scale + sigma * (uniform() + uniform() + uniform() - 1.5);
            y_im = y_im * y_scale + sigma * (uniform() + uniform() + uniform() - 1.5);
            put_word(smp_addr + addr_t'(t * smp_stride + 4 * (k * antennas + b)),
                     {16'(clamp16(y_im)), 16'(clamp16(y_re))});
          end
        end
      stage_flush();
    endfunction

    // DESCRIPTOR
    function void set_addr(int offset, addr_t a);
      word[offset/4]   = a[31:0];
      word[offset/4+1] = {24'd0, a[39:32]};
    endfunction

    function addr_t get_addr(int offset);
      return {word[offset/4+1][7:0], word[offset/4]};
    endfunction

    function void set_field(int offset, int lsb, int width, longint unsigned value);
      logic [31:0] mask = 32'(((64'd1 << width) - 1) << lsb);
      word[offset/4] = (word[offset/4] & ~mask) | ((32'(value) << lsb) & mask);
    endfunction

    // Fields of a descriptor read back from memory, for cases written by kt_case.py.
    function void decode();
      logic [63:0] mods = {word[7], word[6]};
      job_id = word[1];
      layers = word[0][4:0];
      antennas = 16 << word[0][6:5];
      dfts = word[8][15:0] & 16'((32'd1 << layers) - 1);
      scratch_addr = {get_addr('h68)[39:6], 6'd0};
      rbs = word[2][24:16];
      mode = word[0][9:8];
      for (int l = 0; l < 16; l++) qm[l] = 2 * (mods[4*l+:2] + 1);
      llr_addr = get_addr('h48);
      llr_stride = word['h50/4];
      fault_addr = get_addr('h58);
      status_addr = {get_addr('h60)[39:6], 6'd0};
      precoder = word[0][17];
      precoder_addr = {get_addr('h78)[39:6], 6'd0};
    endfunction

    // Mode fields of a built job. tau is Q0.16 and alpha Q2.14 as coded in the descriptor.
    function void set_mode(int unsigned mode_code, int unsigned spacing, int unsigned terms,
                           bit initializer, int unsigned tau, int unsigned alpha);
      mode = mode_code;
      set_field('h00, 8, 2, mode_code);
      set_field('h00, 10, 4, spacing);
      set_field('h00, 14, 2, terms);
      set_field('h00, 16, 1, initializer);
      word['h10/4] = {16'd0, 16'(tau)};
      word['h24/4] = {16'd0, 16'(alpha)};
    endfunction

    // DFT-s-OFDM layers of a built job, with a scratch buffer of its own. N must be one of the
    // supported lengths. Bits of the waveform word above U keep their random values, which the
    // block ignores, and so may bits 5:0 of SCRATCH_ADDR.
    function void set_dfts(logic [15:0] mask, bit low_bits = 0);
      logic [15:0] used = 16'((32'd1 << layers) - 1);
      dfts = mask & used;
      word['h20/4] = {16'd0, (word['h20/4][15:0] & ~used) | dfts};
      scratch_addr = kt_tb_heap::take(576 * longint'(rbs) * layers, 64);
      set_addr('h68, scratch_addr | addr_t'(low_bits ? $urandom_range(1, 63) : 0));
    endfunction

    // A valid exact-mode job with its inputs. mod_code below 0 draws one per layer.
    function void build(int unsigned id, int unsigned b_count, int unsigned u_count,
                        int unsigned rb_count, int mod_code, real spread_db, real snr_db,
                        real delay = 0.0);
      int unsigned qmax = 0;
      int unsigned ant_code = (b_count == 16) ? 0 : (b_count == 32) ? 1 : 2;
      int unsigned first_rb = $urandom_range(0, 273 - rb_count);
      logic [63:0] mods = {$urandom, $urandom};
      logic [15:0] waveform = 16'($urandom);
      longint unsigned row = 48 * longint'(b_count) * rb_count;
      longint unsigned smp_stride, chn_stride;
      addr_t smp_addr, chn_addr;

      job_id = id;
      mode = 0;
      precoder = 0;
      antennas = b_count;
      layers = u_count;
      rbs = rb_count;
      for (int l = 0; l < 16; l++) begin
        if (l < layers) begin
          mods[4*l+:4] = (mod_code < 0) ? 4'($urandom_range(0, 3)) : 4'(mod_code);
          waveform[l] = 1'b0;
        end
        qm[l] = 2 * (mods[4*l+:2] + 1);
        if (l < layers && qm[l] > qmax) qmax = qm[l];
      end
      foreach (word[i]) word[i] = $urandom;  // reserved words and bytes 0x80 to 0xFF

      // exact mode with random spacing, terms and initializer, which it ignores
      word[0] = {14'd0, 1'b0, 1'($urandom), 2'($urandom), 4'($urandom), 2'd0, 1'b0, 2'(ant_code),
                 5'(layers)};
      word[1] = job_id;
      word[2] = {7'd0, 9'(rbs), 7'd0, 9'(first_rb)};
      if ($urandom_range(0, 3) == 0) word[3] = 32'd0;
      else word[3] = {8'd0, 8'($urandom_range(0, 24) - 16), 16'($urandom)};
      word[4] = {16'd0, 16'($urandom)};
      word[5] = {16'd0, 16'($urandom_range(16'h0400, 16'h4000))};
      word[6] = mods[31:0];
      word[7] = mods[63:32];
      word[8] = {16'd0, waveform};
      word[9] = {16'd0, 16'($urandom)};

      smp_stride = ((row + 127) / 128 + $urandom_range(0, 3)) * 128;
      chn_stride = ((row + 63) / 64 + $urandom_range(0, 3)) * 64;
      llr_stride = ((144 * longint'(rbs) * qmax + 63) / 64 + $urandom_range(0, 2)) * 64;
      smp_addr = kt_tb_heap::take(smp_stride * 12, 128);
      chn_addr = kt_tb_heap::take(chn_stride * layers, 64);
      llr_addr = kt_tb_heap::take(llr_stride * layers, 64);
      fault_addr = kt_tb_heap::take(48 * rbs, 64);
      status_addr = kt_tb_heap::take(128, 64);

      set_addr('h28, smp_addr);
      word['h30/4] = 32'(smp_stride);
      set_addr('h38, chn_addr);
      word['h40/4] = 32'(chn_stride);
      set_addr('h48, llr_addr);
      word['h50/4] = 32'(llr_stride);
      set_addr('h58, fault_addr);
      set_addr('h60, status_addr | addr_t'($urandom_range(0, 63)));  // bits 5:0 are ignored
      word['h6C/4] = {24'd0, 8'($urandom)};
      word['h7C/4] = {24'd0, 8'($urandom)};

      fill_inputs(smp_addr, smp_stride, chn_addr, chn_stride, spread_db, snr_db, delay);
    endfunction
  endclass

  // REGISTRY
  kt_tb_job jobs[$];
  int unsigned axi_timeout = 65536;  // TIMEOUT as last written without PSLVERR
  int unsigned next_seq = 0;
  int unsigned handle_of_id[int unsigned];  // job ID to model handle

  // equalized-symbol monitor results
  longint unsigned re_errors = 0;
  longint unsigned re_total = 0;
  longint unsigned bound_checked = 0;  // RE vectors of stepped subcarriers held to the error bound
  longint unsigned bound_errors = 0;
  real             bound_worst = 0.0;  // largest error over its bound
  real             bound_worst_fixed = 0.0;  // the same over b / (1 - b) ||x|| + 2^-11 U ||x|| + 2^-12 sqrt(U)
  longint unsigned steps_checked = 0;  // step responses of predicted jobs
  longint unsigned step_errors = 0;  // step decisions, b2 or promotions that differ from the model
  int unsigned re_seen[int unsigned];  // per job ID

  function automatic void registry_clear();
    jobs.delete();
    handle_of_id.delete();
    re_seen.delete();
  endfunction

  // Job owning a written byte, newest first, or -1.
  function automatic int owner_of(input addr_t a, output int kind);
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      kind = jobs[i].region_of(a);
      if (kind >= 0) return i;
    end
    kind = -1;
    return -1;
  endfunction

  function automatic int find_job_id(input int unsigned job_id);
    for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].job_id == job_id) return i;
    return -1;
  endfunction

  // CYCLE BOUND
  function automatic int unsigned cholesky_interval(input int unsigned layers);
    return layers <= 8 ? 33 : 82;
  endfunction

`include "kt_tb_interval.svh"

  function automatic longint unsigned cycle_bound(input int unsigned antennas,
                                                  input int unsigned layers,
                                                  input int unsigned subcarriers,
                                                  input int unsigned lanes,
                                                  input int unsigned read_latency,
                                                  input int unsigned write_latency,
                                                  input int unsigned dfts_layers = 0,
                                                  input int unsigned mode = 0,
                                                  input int unsigned terms = 1);
    longint unsigned c = antennas / 2;
    longint unsigned gram;
    if (lanes == 0) lanes = 1;
    gram = (longint'(antennas) * (layers * (layers + 1) / 2 + 12 * layers) + lanes - 1) / lanes;
    if (gram > c) c = gram;
    if (3 * layers > c) c = 3 * layers;
    if (cholesky_interval(layers) > c) c = cholesky_interval(layers);
    if (engine_interval(layers, mode, terms) > c) c = engine_interval(layers, mode, terms);
    return 4000 + 4 * (longint'(read_latency) + write_latency) + 3 * longint'(subcarriers) * c +
        (dfts_layers == 0 ? 0 : 3 * (12 * longint'(dfts_layers) * (subcarriers + 32) + 8 * subcarriers) +
         4 * (longint'(read_latency) + write_latency));
  endfunction

  function automatic string code_name(input int code);
    case (code)
      CodeOk: return "OK";
      CodeBadDescriptor: return "BAD_DESCRIPTOR";
      CodeUnsupported: return "UNSUPPORTED";
      CodeAborted: return "ABORTED";
      CodeSequenceError: return "SEQUENCE_ERROR";
      CodeWriteError: return "WRITE_ERROR";
      CodeDescReadError: return "DESC_READ_ERROR";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction
endpackage
