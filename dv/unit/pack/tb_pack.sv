// Testbench of kt_pack against a memory image built from the layout rules.
module tb_pack;
  import kt_pkg::*;

  localparam int WatchdogCycles = 4_000_000;
  localparam int PhaseJobCycles = 200_000;  // from one job's done to the next one's
  localparam int DefaultJobs = 28;
  localparam longint FirstAddr = 40'h0F_FFF0_0000;  // jobs cross the 4 GB line early
  localparam int PrecBurstLines = 16;

  // JOB RECORD
  class pack_job;
    int index;
    int tag;
    bit no_data;
    kt_code_e early_code;
    int early_detail;
    int layers;
    int mods[KtMaxLayers];
    int rb_count;
    longint llr_addr;
    longint llr_stride;
    longint fault_addr;
    longint status_addr;
    int unsigned job_id;
    int ring_index;
    int antennas;
    bit precoder_en;
    longint precoder_addr;
    int dfts;  // DFT-s-OFDM layers
    longint scratch_addr;
    int unsigned rho_bar[KtMaxLayers];
    int pass_abort_beat;
    longint queued;  // cycles from the descriptor's arrival to the offer

    // planned events
    int abort_mode;  // 0 none, 1 during the LLR stream, 2 after its last beat, 3 in the transform pass,
                     // 4 once the packer has taken the pass's last beat
    int abort_beat;
    int extra_tokens;  // tokens still sent after the abort
    kt_code_e abort_code;
    int abort_detail;
    longint abort_addr;
    int write_error;  // largest detail injected on data writes, 0 for none
    int status_error;  // detail of the status write completion
    int gap_percent;

    // subcarrier records
    int unsigned fault[];
    int unsigned sinr_valid[];
    int unsigned rho[];  // K x 16
    int clipped[];

    // progress
    bit handed;
    bit aborted;
    bit llr_done;
    bit stat_done;
    bit prec_done;
    bit fenced;
    bit [KtMaxLayers-1:0] dfts_pulsed;
    longint arrival;  // edge of the descriptor's RLAST, before the start
    longint record_formed;
    longint status_request;
    int worst;
    bit first_data_write;
    bit [7:0] kinds_written;  // write kinds seen, bit 7 for LLRs of DFT-s-OFDM layers

    function int qm(int layer);
      return 2 * (mods[layer] + 1);
    endfunction

    function int sc_count();
      return 12 * rb_count;
    endfunction

    function int pass_beats();
      return $countones(dfts) * KtSymbols * sc_count() / KtLanesPerBeat;
    endfunction

    function int block_lines();
      return 1 + antennas * layers / 16;
    endfunction

    function int quads();
      return (layers + 3) / 4;
    endfunction

    // layers that the packer writes, at most 16 whatever the context holds
    function int packed_layers();
      return (layers > KtMaxLayers) ? KtMaxLayers : layers;
    endfunction
  endclass

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  kt_ctx_if ctx_link ();
  kt_job_if job_link ();
  kt_llr_if llr_link ();
  kt_stat_if stat_link ();
  kt_prec_if prec_link ();
  kt_dfts_if dfts_link ();
  kt_wr_if wr_link ();
  kt_done_if done_link ();
  logic [KtTags-1:0] pipe_busy;

  kt_pack u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx_link.user),
      .job      (job_link.dst),
      .llr      (llr_link.dst),
      .stat     (stat_link.dst),
      .prec     (prec_link.dst),
      .dfts     (dfts_link.packer),
      .wr       (wr_link.client),
      .done     (done_link.src),
      .pipe_busy(pipe_busy)
  );

  // TEST PLAN
  pack_job jobs[$];
  int job_count;
  longint next_free;

  function automatic longint round_up(longint value, longint unit);
    return ((value + unit - 1) / unit) * unit;
  endfunction

  function automatic byte unsigned llr_value(int job, int layer, int symbol, int sc, int bit_index);
    int unsigned mix;
    mix = job * 32'h9E37_79B1 ^ layer * 32'h85EB_CA6B ^ symbol * 32'hC2B2_AE35 ^ sc * 32'h27D4_EB2F ^
        bit_index * 32'h1656_67B1;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B_3C6D;
    mix = mix ^ (mix >> 12);
    return mix[7:0];
  endfunction

  function automatic pack_job make_job(int index, int context_layers = -1);
    pack_job job;
    int qmax;
    job = new();
    job.index = index;
    job.tag = index % KtTags;
    job.early_code = KT_CODE_OK;
    job.layers = $urandom_range(16, 1);
    job.rb_count = $urandom_range(40, 1);
    for (int layer = 0; layer < KtMaxLayers; layer++) job.mods[layer] = $urandom_range(3);
    job.job_id = $urandom();
    job.ring_index = (index * 7 + 3) % 4096;
    job.gap_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(70, 10);
    job.abort_code = KT_CODE_ABORTED;
    job.antennas = 16 << $urandom_range(2);
    job.precoder_en = ($urandom_range(2) == 0);
    job.dfts = ($urandom_range(2) == 0) ? $urandom() & 32'hFFFF : 0;

    // fixed cases
    case (index)
      0: begin
        job.layers   = 16;
        job.rb_count = 40;
        for (int layer = 0; layer < KtMaxLayers; layer++) job.mods[layer] = 3;
      end
      1: begin
        job.layers   = 1;
        job.rb_count = 1;
        job.mods[0]  = 0;
      end
      2: begin
        job.no_data = 1'b1;
        job.early_code = KT_CODE_BAD_DESCRIPTOR;
        job.early_detail = 7;
      end
      3: begin
        job.layers   = 1;
        job.rb_count = 40;
      end
      4: begin
        job.layers   = 3;
        job.rb_count = KtMaxRb;
      end
      6: begin
        job.layers   = 16;
        job.rb_count = KtMaxRb;
        for (int layer = 0; layer < KtMaxLayers; layer++) job.mods[layer] = layer % 2;
      end
      5: begin
        job.abort_mode   = 1;
        job.abort_detail = 2;
      end
      10: begin
        job.layers = 5;
        job.rb_count = 7;
        job.dfts = 16'h0015;
        job.write_error = 3;
      end
      13: begin
        job.layers = 16;
        job.rb_count = 1;
        job.dfts = 16'hFFFF;
        for (int layer = 0; layer < KtMaxLayers; layer++) job.mods[layer] = layer % 4;
      end
      14: begin
        job.layers = 2;
        job.rb_count = 9;
        job.dfts = 16'h0002;
        job.abort_mode = 3;
        job.abort_detail = 2;
      end
      16: begin
        job.layers = 3;
        job.rb_count = 45;
        job.dfts = 16'h0004;
        job.precoder_en = 1'b1;
        job.antennas = 32;
      end
      18: begin
        job.layers = 6;
        job.rb_count = 5;
        job.dfts = 16'h0021;
        job.precoder_en = 1'b1;
        job.abort_mode = 2;
        job.abort_detail = 3;
      end
      7: begin
        job.precoder_en = 1'b1;
        job.antennas = 64;
        job.layers = 16;
        job.rb_count = 12;
      end
      8: begin
        job.precoder_en = 1'b1;
        job.antennas = 16;
        job.layers = 1;
        job.rb_count = 3;
        job.write_error = 2;
      end
      9: job.write_error = 3;
      // Job 19 is aborted while the SINR sums of its DFT-s-OFDM layers are being
      // formed, and job 20 then needs its own sums formed.
      19: begin
        job.layers = 4;
        job.rb_count = 2;
        job.dfts = 16'h000A;
        job.precoder_en = 1'b0;
        job.abort_mode = 4;
        job.abort_detail = 2;
        job.gap_percent = 0;
      end
      11: job.write_error = 1;
      12: job.status_error = 1;
      15: begin
        job.abort_mode   = 2;
        job.abort_code   = KT_CODE_SEQUENCE_ERROR;
        job.abort_detail = 1;
      end
      17: begin
        job.no_data = 1'b1;
        job.early_code = KT_CODE_UNSUPPORTED;
        job.early_detail = 0;
      end
      20: begin
        job.write_error = 2;
        job.layers = 3;
        job.dfts = 16'h0005;
      end
      21: begin
        job.precoder_en  = 1'b1;
        job.abort_mode   = 1;
        job.abort_detail = 1;
      end
      23: begin
        job.abort_mode   = 1;
        job.abort_beat   = 0;
        job.abort_detail = 3;
      end
      // 16 layers of 256QAM in gathers of four RBs, aborted in RB 6 while the
      // first gather drains and the second is half full
      22: begin
        job.layers = 16;
        job.rb_count = 9;
        for (int layer = 0; layer < KtMaxLayers; layer++) job.mods[layer] = 3;
        job.dfts = 0;
        job.precoder_en = 1'b0;
        job.gap_percent = 0;
        job.abort_mode = 1;
        job.abort_beat = 6 * KtScPerRb * KtSymbols * 4 + 123;
        job.abort_detail = 1;
      end
      default: ;
    endcase
    if (context_layers >= 0) begin
      job.layers   = context_layers;
      job.rb_count = $urandom_range(8, 1);
    end
    job.dfts &= (1 << job.layers) - 1;
    if (job.no_data) job.dfts = 0;
    if (job.abort_mode == 1 && index != 22 && index != 23) begin
      job.abort_beat = $urandom_range(job.sc_count() * KtSymbols * job.quads() - 1);
    end
    if (job.abort_mode == 3) job.pass_abort_beat = $urandom_range(job.pass_beats() - 1);
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      job.rho_bar[layer] = ($urandom_range(5) == 0) ? 20'hF_FFFF : $urandom_range(20'hF_FFFF);
    end
    job.extra_tokens = $urandom_range(20);
    job.queued = $urandom_range(5000);
    job.abort_addr = {$urandom(), $urandom()} & 40'hFF_FFFF_FFC0;

    // buffers, each job in its own address range
    qmax = 0;
    for (int layer = 0; layer < job.packed_layers(); layer++) if (job.qm(layer) > qmax) qmax = job.qm(layer);
    // a job without layers still gets a stride, so that a stray LLR write is reported by its address
    if (qmax == 0) qmax = 2;
    job.llr_addr = round_up(next_free, 64) + 64 * $urandom_range(8);
    job.llr_stride = round_up(144 * job.rb_count * qmax, 64) + 64 * $urandom_range(2);
    job.fault_addr = round_up(job.llr_addr + job.packed_layers() * job.llr_stride, 64) +
        64 * $urandom_range(1);
    job.status_addr = round_up(job.fault_addr + 48 * job.rb_count, 64) + 64 * $urandom_range(1) +
        $urandom_range(63);
    job.precoder_addr = round_up(job.status_addr + 128, 64) + 64 * $urandom_range(1) + $urandom_range(63);
    // bits 5:0 of the scratch base are ignored
    job.scratch_addr = round_up(job.precoder_addr, 64) + job.rb_count * 64 * job.block_lines() +
        64 * $urandom_range(3) + $urandom_range(63);
    next_free = (job.scratch_addr & ~longint'(63)) + 576 * job.rb_count * job.packed_layers();

    // subcarrier records
    job.fault = new[job.sc_count()];
    job.sinr_valid = new[job.sc_count()];
    job.rho = new[job.sc_count() * KtMaxLayers];
    job.clipped = new[job.sc_count()];
    for (int sc = 0; sc < job.sc_count(); sc++) begin
      int unsigned entry;
      entry = 0;
      if ($urandom_range(3) == 0) entry = $urandom() & 32'h003F_FFFF;
      job.fault[sc] = entry;
      job.sinr_valid[sc] = $urandom() & 32'hFFFF;
      job.clipped[sc] = ($urandom_range(4) == 0) ? $urandom_range(12) : 0;
      for (int layer = 0; layer < KtMaxLayers; layer++) begin
        job.rho[sc*KtMaxLayers+layer] = ($urandom_range(9) == 0) ? 16'hFFFF : $urandom_range(65535);
      end
    end
    return job;
  endfunction

  // JOB QUEUE MODEL
  // Starts jobs in ring order on free contexts, applies the planned aborts,
  // frees a context on done and halts after a failed status write.
  // The queue also leaves reset halted with the first job already started, so that the halt meets
  // the packer's first request, as after a failed status write just before a reset of the queue.
  localparam int ResetHaltCycles = 3000;
  longint first_request_cycle = -1;
  int     issue_index;
  int     done_index;
  int     active_job    [KtTags];
  bit     abort_request [     $];
  int     busy_delay    [KtTags];
  int     halt_cycles;
  int     halts_seen;
  longint halted_cycles;
  int     code_seen     [int];

  function automatic kt_ctx_t job_context(pack_job job);
    kt_ctx_t context_value;
    context_value = '0;
    context_value.job_id = job.job_id;
    context_value.ring_index = KtRingIdxW'(job.ring_index);
    context_value.early_code = job.early_code;
    context_value.early_detail = 8'(job.early_detail);
    context_value.layers = 5'(job.layers);
    context_value.antennas = 7'(job.antennas);
    context_value.precoder_en = job.precoder_en;
    context_value.precoder_addr = KtAddrW'(job.precoder_addr);
    context_value.dfts = 16'(job.dfts);
    context_value.scratch_addr = KtAddrW'(job.scratch_addr);
    context_value.rb_count = KtRbW'(job.rb_count);
    for (int layer = 0; layer < KtMaxLayers; layer++)
    context_value.modulation[layer] = 2'(job.mods[layer]);
    context_value.llr_addr = KtAddrW'(job.llr_addr);
    context_value.llr_stride = 32'(job.llr_stride);
    context_value.fault_addr = KtAddrW'(job.fault_addr);
    context_value.status_addr = KtAddrW'(job.status_addr);
    return context_value;
  endfunction

  // The queue offers the count at the edge that ends the cycle plus one, so the packer takes it
  // over as it stands.
  function automatic logic [31:0] arrival_count(pack_job job, longint edge_index);
    longint count;
    count = edge_index - job.arrival;
    return (count > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(count);
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.status_load) jobs[done_index].record_formed = cycle;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_link.valid <= 1'b0;
      job_link.tag <= '0;
      job_link.no_data <= 1'b0;
      job_link.cycles <= '0;
      ctx_link.ctx <= '0;
      ctx_link.valid <= '0;
      ctx_link.abort <= '0;
      ctx_link.err <= '0;
      ctx_link.halted <= 1'b1;
      pipe_busy <= '0;
      issue_index = 0;
      done_index  = 0;
      halt_cycles = ResetHaltCycles;
    end else begin
      // job handshake
      if (job_link.valid && job_link.ready) begin
        pack_job job;
        job = jobs[issue_index];
        job.handed = 1'b1;
        active_job[job.tag] = job.index;
        if (!job.no_data) pipe_busy[job.tag] <= 1'b1;
        job_link.valid <= 1'b0;
        issue_index++;
      end else if (!job_link.valid && issue_index < job_count && (!ctx_link.halted || issue_index == 0) &&
                   !ctx_link.valid[jobs[issue_index].tag] && $urandom_range(
              3
          ) == 0) begin
        pack_job job;
        job = jobs[issue_index];
        ctx_link.ctx[job.tag] <= job_context(job);
        ctx_link.valid[job.tag] <= 1'b1;
        ctx_link.abort[job.tag] <= 1'b0;
        ctx_link.err[job.tag] <= '0;
        job_link.valid <= 1'b1;
        job_link.tag <= KtTagW'(job.tag);
        job_link.no_data <= job.no_data;
        job.arrival = cycle - job.queued;
        job_link.cycles <= arrival_count(job, cycle + 2);
      end else if (job_link.valid) begin
        job_link.cycles <= arrival_count(jobs[issue_index], cycle + 2);
      end

      // A job of abort mode 4 is aborted as soon as the packer has taken the last beat of its pass.
      if (done_index < job_count && jobs[done_index].abort_mode == 4 && jobs[done_index].llr_done &&
          u_dut.pass_done_q) begin
        abort_request[done_index] = 1'b1;
      end

      // planned aborts
      for (int index = 0; index < job_count; index++) begin
        pack_job job;
        job = jobs[index];
        if (abort_request[index] && !job.aborted) begin
          job.aborted = 1'b1;
          ctx_link.abort[job.tag] <= 1'b1;
          ctx_link.err[job.tag] <= '{
              valid: 1'b1,
              code: job.abort_code,
              detail: 8'(job.abort_detail),
              addr: KtAddrW'(job.abort_addr)
          };
          busy_delay[job.tag] = (job.abort_mode == 4) ? 0 : $urandom_range(3000, 200);
        end
      end

      // pipe_busy falls once both streams have handed over the job's last token
      for (int tag = 0; tag < KtTags; tag++) begin
        if (pipe_busy[tag]) begin
          pack_job job;
          job = jobs[active_job[tag]];
          if (job.llr_done && job.stat_done && job.prec_done) begin
            if (job.aborted && busy_delay[tag] > 0) busy_delay[tag]--;
            else pipe_busy[tag] <= 1'b0;
          end
        end
      end

      // halt after a failed status write, cleared later as software would
      if (halt_cycles > 0) begin
        halt_cycles--;
        halted_cycles++;
        if (halt_cycles == 0) ctx_link.halted <= 1'b0;
      end

      if (done_link.valid) begin
        check_done();
        ctx_link.valid[done_link.tag] <= 1'b0;
        ctx_link.abort[done_link.tag] <= 1'b0;
        ctx_link.err[done_link.tag]   <= '0;
        if (done_link.status_failed) begin
          ctx_link.halted <= 1'b1;
          halt_cycles = $urandom_range(200, 20);
          halts_seen++;
        end
      end
    end
  end

  // LLR SOURCE
  // Retirement beats of a job, then, for a job with DFT-s-OFDM layers, its
  // transform pass once the packer has fenced the scratch rows. Nothing of the
  // next job is sent meanwhile, as the scheduler holds it back.
  int llr_job;
  int llr_sc;
  int llr_symbol;
  int llr_quad;
  int llr_sent;
  int llr_extra;
  int llr_beats;
  int llr_dropped_sent;
  bit in_pass;
  int pass_layer;
  int pass_symbol;
  int pass_n;
  int pass_sent;
  int pass_beats_total;
  int sinr_pulses;
  int fences;
  int llr_high_beats;  // beats of layers 16 and up

  function automatic byte unsigned raw_value(int job, int layer, int symbol, int sc, int byte_index);
    return llr_value(job + 8192, layer, symbol, sc, byte_index);
  endfunction

  function automatic int next_dfts_layer(pack_job job, int after);
    for (int layer = after + 1; layer < job.layers; layer++) if (job.dfts[layer]) return layer;
    return -1;
  endfunction

  task automatic llr_advance(pack_job job);
    llr_sent++;
    if (job.aborted) llr_extra++;
    if (in_pass) begin
      pass_sent++;
      pass_n += KtLanesPerBeat;
      if (pass_n == job.sc_count()) begin
        pass_n = 0;
        pass_symbol++;
        if (pass_symbol == KtSymbols) begin
          pass_symbol = 0;
          pass_layer  = next_dfts_layer(job, pass_layer);
        end
      end
      return;
    end
    llr_quad++;
    if (llr_quad == job.quads()) begin
      llr_quad = 0;
      llr_symbol++;
      if (llr_symbol == KtSymbols) begin
        llr_symbol = 0;
        llr_sc++;
      end
    end
  endtask

  // SINR pulses and the first transform beat follow the fence after a random wait.
  int pass_wait;

  always @(posedge clk) begin
    dfts_link.sinr_valid <= 1'b0;
    if (!rst_n) begin
      llr_link.valid <= 1'b0;
      llr_job = 0;
      llr_sc = 0;
      llr_symbol = 0;
      llr_quad = 0;
      llr_sent = 0;
      llr_extra = 0;
      in_pass = 1'b0;
    end else begin
      if (dfts_link.fence_valid) begin
        pack_job job;
        job = jobs[llr_job];
        fences++;
        if (llr_job != done_index || int'(dfts_link.fence_tag) != job.tag || job.dfts == 0 ||
            job.fenced || llr_sc != job.sc_count()) begin
          $fatal(1, "pack: fence of tag %0d while job %0d streams and job %0d is unfinished",
                 dfts_link.fence_tag, llr_job, done_index);
        end
        check_scratch_written(job);
        job.fenced = 1'b1;
        pass_wait = $urandom_range(60, 1);
      end
      if (llr_link.valid && llr_link.ready) begin
        llr_beats++;
        if (jobs[llr_job].aborted) llr_dropped_sent++;
        if (llr_link.transform) pass_beats_total++;
        llr_advance(jobs[llr_job]);
      end
      if (!llr_link.valid || llr_link.ready) begin
        llr_link.valid <= 1'b0;
        if (llr_job < job_count && jobs[llr_job].handed) begin
          pack_job job;
          bit finished;
          bit retired;
          job = jobs[llr_job];
          retired = (llr_sc == job.sc_count()) || (job.quads() == 0);
          finished = job.no_data || (job.aborted && (llr_extra >= job.extra_tokens || (retired && !in_pass))) ||
              (retired && (job.dfts == 0 || (in_pass && pass_layer < 0)));
          if (job.abort_mode == 1 && llr_sent == job.abort_beat && !abort_request[llr_job]) begin
            abort_request[llr_job] = 1'b1;
          end
          if (job.abort_mode == 2 && retired && !abort_request[llr_job]) begin
            abort_request[llr_job] = 1'b1;
          end
          if (job.abort_mode == 3 && in_pass && pass_sent == job.pass_abort_beat && !abort_request[llr_job]) begin
            abort_request[llr_job] = 1'b1;
          end
          if (finished) begin
            job.llr_done = 1'b1;
            llr_job++;
            llr_sc = 0;
            llr_symbol = 0;
            llr_quad = 0;
            llr_sent = 0;
            llr_extra = 0;
            in_pass = 1'b0;
          end else if (retired && !in_pass) begin
            // the pass starts with one SINR pulse per DFT-s-OFDM layer
            if (job.fenced && !job.aborted) begin
              if (pass_wait > 0) begin
                pass_wait--;
              end else begin
                for (int layer = 0; layer < KtMaxLayers; layer++) begin
                  if (job.dfts[layer] && !job.dfts_pulsed[layer]) begin
                    dfts_link.sinr_valid <= 1'b1;
                    dfts_link.sinr_tag <= KtTagW'(job.tag);
                    dfts_link.sinr_layer <= KtLayerW'(layer);
                    dfts_link.sinr_rho <= KtRhoW'(job.rho_bar[layer]);
                    sinr_pulses++;
                    job.dfts_pulsed[layer] = 1'b1;
                    if (job.dfts_pulsed == job.dfts) begin
                      in_pass = 1'b1;
                      pass_layer = next_dfts_layer(job, -1);
                      pass_symbol = 0;
                      pass_n = 0;
                      pass_sent = 0;
                    end
                    break;
                  end
                end
              end
            end
          end else if ($urandom_range(99) >= job.gap_percent) begin
            llr_link.valid <= 1'b1;
            llr_link.tag <= KtTagW'(job.tag);
            if (in_pass) begin
              llr_link.sc <= KtScW'(pass_n);
              llr_link.symbol <= KtSymbolW'(pass_symbol);
              llr_link.job_last <= (next_dfts_layer(job, pass_layer) < 0) && (pass_symbol == KtSymbols - 1) &&
                  (pass_n + KtLanesPerBeat == job.sc_count());
              llr_link.transform <= 1'b1;
              for (int lane = 0; lane < KtLanesPerBeat; lane++) begin
                kt_llr_lane_t lane_value;
                lane_value.valid = 1'b1;
                lane_value.layer = KtLayerW'(pass_layer);
                lane_value.modulation = kt_mod_e'(job.mods[pass_layer]);
                for (int bit_index = 0; bit_index < KtMaxQm; bit_index++) begin
                  lane_value.llr[bit_index] = (bit_index < job.qm(pass_layer)) ?
                      llr_value(job.index, pass_layer, pass_symbol, pass_n + lane, bit_index) : 8'($urandom());
                end
                llr_link.lane[lane] <= lane_value;
              end
            end else begin
              llr_link.sc <= KtScW'(llr_sc);
              llr_link.symbol <= KtSymbolW'(llr_symbol);
              llr_link.job_last <= (llr_sc == job.sc_count() - 1) && (llr_symbol == KtSymbols - 1) &&
                  (llr_quad == job.quads() - 1);
              llr_link.transform <= 1'b0;
              if (4 * llr_quad >= KtMaxLayers) llr_high_beats++;
              for (int lane = 0; lane < KtLanesPerBeat; lane++) begin
                int layer;
                kt_llr_lane_t lane_value;
                layer = 4 * llr_quad + lane;
                lane_value.valid = (layer < job.layers);
                lane_value.layer = KtLayerW'(layer);
                lane_value.modulation = kt_mod_e'(job.mods[layer%KtMaxLayers]);
                for (int bit_index = 0; bit_index < KtMaxQm; bit_index++) begin
                  if (layer < job.layers && job.dfts[layer]) begin
                    lane_value.llr[bit_index] = (bit_index < 4) ?
                        raw_value(job.index, layer, llr_symbol, llr_sc, bit_index) : 8'd0;
                  end else begin
                    lane_value.llr[bit_index] = (layer < job.packed_layers() && bit_index < job.qm(layer)) ?
                        llr_value(job.index, layer, llr_symbol, llr_sc, bit_index) : 8'($urandom());
                  end
                end
                llr_link.lane[lane] <= lane_value;
              end
            end
          end
        end
      end
    end
  end

  // PRECODER SOURCE
  // Lines run in job order independently of the LLRs, so the packer must take
  // them while it waits for LLRs and the other way round.
  int prec_job;
  int prec_rb;
  int prec_line;
  int prec_extra;
  int prec_lines;

  function automatic byte unsigned prec_byte(int job, int rb, int line, int byte_index);
    return llr_value(job + 4096, rb, line % 16, line / 16 + 64 * byte_index, 9);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prec_link.valid <= 1'b0;
      prec_job = 0;
      prec_rb = 0;
      prec_line = 0;
      prec_extra = 0;
    end else begin
      if (prec_link.valid && prec_link.ready) begin
        prec_lines++;
        if (jobs[prec_job].aborted) prec_extra++;
        prec_line++;
        if (prec_line == jobs[prec_job].block_lines()) begin
          prec_line = 0;
          prec_rb++;
        end
      end
      if (!prec_link.valid || prec_link.ready) begin
        prec_link.valid <= 1'b0;
        if (prec_job < job_count && jobs[prec_job].handed) begin
          pack_job job;
          job = jobs[prec_job];
          if (job.no_data || !job.precoder_en || prec_rb == job.rb_count ||
              (job.aborted && prec_extra >= job.extra_tokens)) begin
            job.prec_done = 1'b1;
            prec_job++;
            prec_rb = 0;
            prec_line = 0;
            prec_extra = 0;
          end else if ($urandom_range(99) >= job.gap_percent) begin
            prec_link.valid <= 1'b1;
            prec_link.tag <= KtTagW'(job.tag);
            prec_link.rb <= KtRbW'(prec_rb);
            prec_link.line <= KtPrecLineW'(prec_line);
            prec_link.last <= (prec_line == job.block_lines() - 1);
            for (int byte_index = 0; byte_index < KtWrDataW / 8; byte_index++) begin
              prec_link.data[8*byte_index+:8] <= prec_byte(job.index, prec_rb, prec_line, byte_index);
            end
          end
        end
      end
    end
  end

  // STAT SOURCE
  int stat_job;
  int stat_sc;
  int stat_extra;
  int stat_records;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_link.valid <= 1'b0;
      stat_job = 0;
      stat_sc = 0;
      stat_extra = 0;
    end else begin
      if (stat_link.valid && stat_link.ready) begin
        stat_records++;
        if (jobs[stat_job].aborted) stat_extra++;
        stat_sc++;
      end
      if (!stat_link.valid || stat_link.ready) begin
        stat_link.valid <= 1'b0;
        if (stat_job < job_count && jobs[stat_job].handed) begin
          pack_job job;
          job = jobs[stat_job];
          if (job.no_data || (stat_sc == job.sc_count()) || (job.aborted && stat_extra >= job.extra_tokens)) begin
            job.stat_done = 1'b1;
            stat_job++;
            stat_sc = 0;
            stat_extra = 0;
          end else if ($urandom_range(99) >= job.gap_percent) begin
            kt_sc_stat_t record;
            record.tag = KtTagW'(job.tag);
            record.sc = KtScW'(stat_sc);
            record.job_last = (stat_sc == job.sc_count() - 1);
            record.fault = job.fault[stat_sc];
            record.sinr_valid = 16'(job.sinr_valid[stat_sc]);
            for (int layer = 0; layer < KtMaxLayers; layer++) begin
              record.rho[layer] = 16'(job.rho[stat_sc*KtMaxLayers+layer]);
            end
            record.clipped_res = 4'(job.clipped[stat_sc]);
            stat_link.valid <= 1'b1;
            stat_link.stat  <= record;
          end
        end
      end
    end
  end

  // WRITE PORT MODEL
  typedef struct {
    longint      addr;
    int          beats;
    int          beat;
    int          job;
    kt_wr_kind_e kind;
    int          detail;
  } request_t;

  typedef struct {
    int          tag;
    kt_wr_kind_e kind;
    int          detail;
    longint      due;
  } completion_t;

  request_t     requests        [$];
  completion_t  completions     [$];
  byte unsigned memory          [longint];
  int           write_count     [longint];
  int           ready_percent;
  int           w_ready_percent;
  int           request_total;
  int           beat_total;
  int           error_total;
  int           error_scratch;
  int           error_precoder;
  int           error_pass;  // LLR writes of a DFT-s-OFDM layer
  bit           fast;

  function automatic void check_owner(request_t request, longint addr);
    pack_job job;
    longint  offset;
    job = jobs[request.job];
    if (job.no_data && request.kind != KT_WR_STATUS) begin
      $fatal(1, "pack: job %0d without data wrote kind %0d", job.index, request.kind);
    end
    unique case (request.kind)
      KT_WR_LLR: begin
        int layer;
        offset = addr - job.llr_addr;
        layer  = int'(offset / job.llr_stride);
        if (offset < 0 || layer >= job.packed_layers() ||
            offset % job.llr_stride >= 144 * job.rb_count * job.qm(
                layer
            )) begin
          $fatal(1, "pack: job %0d LLR write to %h outside its buffers", job.index, addr);
        end
      end
      KT_WR_FAULT: begin
        offset = addr - job.fault_addr;
        if (offset < 0 || offset >= 48 * job.rb_count) begin
          $fatal(1, "pack: job %0d fault write to %h outside its map", job.index, addr);
        end
      end
      KT_WR_SCRATCH: begin
        int layer;
        offset = addr - (job.scratch_addr & ~longint'(63));
        layer  = int'(offset / (576 * job.rb_count));
        if (offset < 0 || layer >= job.packed_layers() || !job.dfts[layer]) begin
          $fatal(1, "pack: job %0d scratch write to %h outside its rows", job.index, addr);
        end
      end
      KT_WR_PRECODER: begin
        offset = addr - (job.precoder_addr & ~longint'(63));
        if (!job.precoder_en || offset < 0 || offset >= 64 * job.rb_count * job.block_lines()) begin
          $fatal(1, "pack: job %0d precoder write to %h outside its blocks", job.index, addr);
        end
      end
      KT_WR_STATUS: begin
        offset = addr - (job.status_addr & ~longint'(63));
        if (offset < 0 || offset >= 128) begin
          $fatal(1, "pack: job %0d status write to %h outside its record", job.index, addr);
        end
      end
      default: $fatal(1, "pack: write of unknown kind %0d", request.kind);
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_link.req_ready <= 1'b0;
      wr_link.w_ready   <= 1'b0;
      wr_link.b_valid   <= 1'b0;
      ready_percent   = 70;
      w_ready_percent = 70;
    end else begin
      if (cycle % 500 == 0) begin
        ready_percent   = ($urandom_range(3) == 0) ? 100 : $urandom_range(90, 10);
        w_ready_percent = ($urandom_range(3) == 0) ? 100 : $urandom_range(90, 10);
      end

      // The memory answers at once while a job of abort mode 4 is the oldest, so that
      // its status can be written before the SINR sums of its layers are formed.
      fast = (done_index < job_count) && (jobs[done_index].abort_mode == 4);

      // requests
      if (wr_link.req_valid && ctx_link.halted) $fatal(1, "pack: write request while halted");
      if (wr_link.req_valid && first_request_cycle < 0) first_request_cycle = cycle;
      if (wr_link.req_valid && wr_link.req_ready) begin
        request_t request;
        pack_job  job;
        int       kind_bit;
        request.addr = longint'(wr_link.req_addr);
        request.beats = int'(wr_link.req_beats);
        request.beat = 0;
        request.job = active_job[wr_link.req_tag];
        request.kind = wr_link.req_kind;
        job = jobs[request.job];
        if (request.job != done_index) begin
          $fatal(1, "pack: request of job %0d while job %0d is unfinished", request.job,
                 done_index);
        end
        request.detail = 0;
        kind_bit = (request.kind == KT_WR_LLR &&
                    job.dfts[int'((request.addr - job.llr_addr) / job.llr_stride)]) ? 7 : int'(request.kind);
        if (request.kind == KT_WR_STATUS) begin
          request.detail = job.status_error;
          job.status_request = cycle;
        end else if (job.write_error != 0 && (!job.first_data_write || !job.kinds_written[kind_bit] ||
                                              $urandom_range(4) == 0)) begin
          // Only the first data write carries the largest detail, so a record that kept
          // the latest error instead of the worst one shows.
          request.detail = job.write_error;
          if (job.first_data_write && job.write_error > 1) begin
            request.detail = $urandom_range(job.write_error - 1, 1);
          end
          if (request.detail > job.worst) job.worst = request.detail;
          error_total++;
          if (request.kind == KT_WR_SCRATCH) error_scratch++;
          if (request.kind == KT_WR_PRECODER) error_precoder++;
          if (request.kind == KT_WR_LLR && job.dfts[int'((request.addr - job.llr_addr) / job.llr_stride)]) begin
            error_pass++;
          end
        end
        // Precoder lines leave in bursts of 16 lines, only the last burst of a job being shorter,
        // so that the blocks of a full carrier take few of the write port's bursts.
        if (request.kind == KT_WR_PRECODER && request.beats != PrecBurstLines &&
            request.addr + 64 * request.beats !=
            (job.precoder_addr & ~longint'(63)) + 64 * job.rb_count * job.block_lines()) begin
          $fatal(1, "pack: job %0d precoder burst of %0d lines at %h ends before the job's last line",
                 job.index, request.beats, request.addr);
        end
        job.first_data_write = 1'b1;
        job.kinds_written[kind_bit] = 1'b1;
        requests.push_back(request);
        request_total++;
      end
      wr_link.req_ready <= fast || ($urandom_range(99) < ready_percent);

      // data
      if (wr_link.w_valid && wr_link.w_ready) begin
        if (requests.size() == 0) $fatal(1, "pack: write beat without a request");
        for (int byte_index = 0; byte_index < KtWrDataW / 8; byte_index++) begin
          if (wr_link.w_strb[byte_index]) begin
            longint addr;
            addr = requests[0].addr + 64 * requests[0].beat + byte_index;
            check_owner(requests[0], addr);
            memory[addr] = wr_link.w_data[8*byte_index+:8];
            if (write_count.exists(addr)) write_count[addr]++;
            else write_count[addr] = 1;
          end
        end
        requests[0].beat++;
        beat_total++;
        if (wr_link.w_last != (requests[0].beat == requests[0].beats)) begin
          $fatal(1, "pack: w_last %0b on beat %0d of %0d", wr_link.w_last, requests[0].beat,
                 requests[0].beats);
        end
        if (wr_link.w_last) begin
          completion_t completion;
          completion.tag = jobs[requests[0].job].tag;
          completion.kind = requests[0].kind;
          completion.detail = requests[0].detail;
          completion.due = cycle + (fast ? 1 : $urandom_range(80, 1));
          completions.push_back(completion);
          void'(requests.pop_front());
        end
      end
      wr_link.w_ready <= fast || ($urandom_range(99) < w_ready_percent);

      // completions, in any order
      wr_link.b_valid <= 1'b0;
      begin
        int due[$];
        due.delete();
        for (int index = 0; index < completions.size(); index++) begin
          if (completions[index].due <= cycle) due.push_back(index);
        end
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1)];
          wr_link.b_valid <= 1'b1;
          wr_link.b_tag <= KtTagW'(completions[pick].tag);
          wr_link.b_kind <= completions[pick].kind;
          wr_link.b_detail <= 8'(completions[pick].detail);
          completions.delete(pick);
        end
      end
    end
  end

  // RESULT CHECKS
  longint llr_bytes_checked;
  longint fault_bytes_checked;
  longint prec_bytes_checked;
  longint scratch_bytes_checked;

  function automatic int unsigned read_word(longint addr);
    int unsigned word;
    word = 0;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (!write_count.exists(addr + byte_index) || write_count[addr+byte_index] != 1) begin
        $fatal(1, "pack: status byte %h written %0d times", addr + byte_index, write_count.exists(
               addr + byte_index) ? write_count[addr+byte_index] : 0);
      end
      word |= int'(memory[addr+byte_index]) << (8 * byte_index);
    end
    return word;
  endfunction

  function automatic void check_byte(pack_job job, longint addr, byte unsigned expected,
                                     bit complete, string what);
    int count;
    count = write_count.exists(addr) ? write_count[addr] : 0;
    if (count > 1 || (complete && count != 1)) begin
      $fatal(1, "pack: job %0d %s byte %h written %0d times", job.index, what, addr, count);
    end
    if (count == 1 && memory[addr] != expected) begin
      $fatal(1, "pack: job %0d %s byte %h is %h, expected %h", job.index, what, addr, memory[addr],
             expected);
    end
    write_count.delete(addr);
    memory.delete(addr);
  endfunction

  // scratch byte of DFT-s-OFDM layer l at (t, k): SCRATCH_ADDR + 576 N l + 4 (12 N t + k)
  function automatic longint scratch_byte_addr(pack_job job, int layer, int symbol, int sc, int byte_index);
    return (job.scratch_addr & ~longint'(63)) + 576 * job.rb_count * layer + 4 * (12 * job.rb_count * symbol + sc) + byte_index;
  endfunction

  // At the fence every scratch byte of the job is written and no scratch write is owed.
  function automatic void check_scratch_written(pack_job job);
    foreach (requests[index]) begin
      if (requests[index].kind == KT_WR_SCRATCH) $fatal(1, "pack: fence with a scratch write in flight");
    end
    foreach (completions[index]) begin
      if (completions[index].kind == KT_WR_SCRATCH) begin
        $fatal(1, "pack: fence with a scratch completion still due");
      end
    end
    for (int layer = 0; layer < job.packed_layers(); layer++) begin
      if (!job.dfts[layer]) continue;
      for (int symbol = 0; symbol < KtSymbols; symbol++) begin
        for (int sc = 0; sc < job.sc_count(); sc++) begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            longint addr;
            addr = scratch_byte_addr(job, layer, symbol, sc, byte_index);
            if (!write_count.exists(addr) || write_count[addr] != 1) begin
              $fatal(1, "pack: job %0d fence with scratch byte %h written %0d times", job.index, addr,
                     write_count.exists(addr) ? write_count[addr] : 0);
            end
          end
        end
      end
    end
  endfunction

  function automatic void check_done();
    pack_job job;
    kt_code_e code;
    int detail;
    longint fail_addr;
    bit totals;
    longint status_base;
    int unsigned words[32];
    int unsigned flagged, clipped, loaded, failed, promoted;
    longint sinr[KtMaxLayers];
    int unsigned cycles;

    if (done_index >= job_count) $fatal(1, "pack: done beyond the last job");
    job = jobs[done_index];
    if (int'(done_link.tag) != job.tag) begin
      $fatal(1, "pack: done tag %0d, expected job %0d on tag %0d", done_link.tag, job.index,
             job.tag);
    end

    // expected outcome
    fail_addr = 0;
    if (job.no_data) begin
      code   = job.early_code;
      detail = job.early_detail;
    end else if (job.aborted) begin
      code = job.abort_code;
      detail = job.abort_detail;
      fail_addr = job.abort_addr;
    end else if (job.worst != 0) begin
      code   = KT_CODE_WRITE_ERROR;
      detail = job.worst;
    end else begin
      code   = KT_CODE_OK;
      detail = 0;
    end
    totals = (code == KT_CODE_OK) || (code == KT_CODE_WRITE_ERROR);
    if (done_link.code != code || int'(done_link.detail) != detail) begin
      $fatal(1, "pack: job %0d done code %0d detail %0d, expected %0d %0d", job.index,
             done_link.code, done_link.detail, code, detail);
    end
    if (done_link.status_failed != (job.status_error != 0) || int'(done_link.status_detail) != job.status_error) begin
      $fatal(1, "pack: job %0d status_failed %0b detail %0d, expected detail %0d", job.index,
             done_link.status_failed, done_link.status_detail, job.status_error);
    end

    // status record
    flagged  = 0;
    clipped  = 0;
    loaded   = 0;
    failed   = 0;
    promoted = 0;
    for (int layer = 0; layer < KtMaxLayers; layer++) sinr[layer] = 0;
    if (totals) begin
      for (int sc = 0; sc < job.sc_count(); sc++) begin
        flagged += (job.fault[sc][15:0] != 0);
        clipped += job.clipped[sc];
        loaded += job.fault[sc][KtFaultLoaded];
        failed += job.fault[sc][KtFaultFailed];
        promoted += job.fault[sc][KtFaultPromoted];
        for (int layer = 0; layer < job.packed_layers(); layer++) begin
          if (job.sinr_valid[sc][layer]) begin
            sinr[layer] += job.dfts[layer] ? job.rho_bar[layer] : job.rho[sc*KtMaxLayers+layer];
          end
        end
      end
      for (int layer = 0; layer < KtMaxLayers; layer++)
      if (sinr[layer] > 64'hFFFF_FFFF) sinr[layer] = 64'hFFFF_FFFF;
    end

    status_base = job.status_addr & ~longint'(63);
    for (int word = 0; word < 32; word++) words[word] = read_word(status_base + 4 * word);
    cycles = words[7];
    if (words[0] != job.job_id) $fatal(1, "pack: job %0d record job id %h", job.index, words[0]);
    if (words[1] != {16'(job.ring_index), 8'(detail), 8'(code)}) begin
      $fatal(1, "pack: job %0d record word 1 is %h", job.index, words[1]);
    end
    if (words[2] != fail_addr[31:0] || words[3] != 32'(fail_addr[39:32])) begin
      $fatal(1, "pack: job %0d record address %h %h, expected %h", job.index, words[3], words[2],
             fail_addr);
    end
    if (words[4] != {clipped[15:0], flagged[15:0]} || words[5] != {failed[15:0], loaded[15:0]} ||
        words[6] != promoted) begin
      $fatal(1, "pack: job %0d record counts %h %h %h, expected %h %h %h", job.index, words[4],
             words[5], words[6], {clipped[15:0], flagged[15:0]}, {failed[15:0], loaded[15:0]},
             promoted);
    end
    if (cycles != arrival_count(job, job.record_formed) || job.status_request <= job.record_formed) begin
      $fatal(1, "pack: job %0d record cycles %0d, formed %0d and requested %0d cycles after arrival",
             job.index, cycles, job.record_formed - job.arrival, job.status_request - job.arrival);
    end
    for (int word = 8; word < 16; word++) begin
      if (words[word] != 0)
        $fatal(1, "pack: job %0d record word %0d is %h", job.index, word, words[word]);
    end
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      if (words[16+layer] != sinr[layer][31:0]) begin
        $fatal(1, "pack: job %0d SINR sum of layer %0d is %h, expected %h", job.index, layer,
               words[16+layer], sinr[layer]);
      end
    end
    for (int byte_index = 0; byte_index < 128; byte_index++) begin
      write_count.delete(status_base + byte_index);
      memory.delete(status_base + byte_index);
    end

    // LLR buffers and fault map
    if (!job.no_data) begin
      for (int layer = 0; layer < job.packed_layers(); layer++) begin
        for (int symbol = 0; symbol < KtSymbols; symbol++) begin
          for (int sc = 0; sc < job.sc_count(); sc++) begin
            for (int bit_index = 0; bit_index < job.qm(layer); bit_index++) begin
              longint addr;
              addr = job.llr_addr + layer * job.llr_stride +
                  job.qm(layer) * (12 * job.rb_count * symbol + sc) + bit_index;
              check_byte(job, addr, llr_value(job.index, layer, symbol, sc, bit_index), totals,
                         "LLR");
              llr_bytes_checked++;
            end
          end
        end
      end
      for (int sc = 0; sc < job.sc_count(); sc++) begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          check_byte(job, job.fault_addr + 4 * sc + byte_index, job.fault[sc][8*byte_index+:8],
                     totals, "fault");
          fault_bytes_checked++;
        end
      end
      for (int layer = 0; layer < job.packed_layers(); layer++) begin
        if (!job.dfts[layer]) continue;
        for (int symbol = 0; symbol < KtSymbols; symbol++) begin
          for (int sc = 0; sc < job.sc_count(); sc++) begin
            for (int byte_index = 0; byte_index < 4; byte_index++) begin
              check_byte(job, scratch_byte_addr(job, layer, symbol, sc, byte_index),
                         raw_value(job.index, layer, symbol, sc, byte_index), totals, "scratch");
              scratch_bytes_checked++;
            end
          end
        end
      end
      // line n of RB r at P + r (64 + 4 B U) + 64 n
      if (job.precoder_en) begin
        for (int rb = 0; rb < job.rb_count; rb++) begin
          for (int line = 0; line < job.block_lines(); line++) begin
            for (int byte_index = 0; byte_index < 64; byte_index++) begin
              longint addr;
              addr = (job.precoder_addr & ~longint'(63)) + rb * (64 + 4 * job.antennas * job.layers) +
                  64 * line + byte_index;
              check_byte(job, addr, prec_byte(job.index, rb, line, byte_index), totals, "precoder");
              prec_bytes_checked++;
            end
          end
        end
      end
    end

    code_seen[int'(code)]++;
    $display("pack: job %0d tag %0d U %0d N %0d code %0d detail %0d status_failed %0b, %0d cycles",
             job.index, job.tag, job.layers, job.rb_count, code, detail, done_link.status_failed,
             cycles);
    done_index++;
  endfunction

  // GATHER AT 16 LAYERS
  // Full gathers of four RBs, LLR beats held while both banks are full, and
  // aborts that reach the fill side inside a gather.
  int full_gathers_16;
  int held_cycles_16;
  int aborts_in_gather_16;
  int split_groups;  // short groups ahead of a job's last group

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.group_push && (u_dut.group_new.layers == 5'd16) && (u_dut.group_new.rbs == 7'd4)) begin
        full_gathers_16++;
      end
      if (u_dut.group_push && (u_dut.group_new.rbs < u_dut.u_fill.geom_q.group_rbs) &&
          (int'(u_dut.group_new.rb_base) + int'(u_dut.group_new.rbs) <
           int'(ctx_link.ctx[u_dut.group_new.tag].rb_count))) begin
        split_groups++;
      end
      if (u_dut.u_fill.state_q == u_dut.u_fill.FillRun && u_dut.u_fill.layers_q == 5'd16) begin
        if (u_dut.u_fill.beat_valid && u_dut.u_fill.held_full) held_cycles_16++;
        if (ctx_link.abort[u_dut.u_fill.tag_q] && (u_dut.u_fill.rb_q != '0)) aborts_in_gather_16++;
      end
    end
  end

  // RUN
  int     main_jobs;
  int     phase_done;
  longint phase_cycle;

  task automatic wait_phase();
    phase_done = done_index;
    phase_cycle = cycle;
    while (done_index < job_count) begin
      @(posedge clk);
      if (done_index != phase_done) begin
        phase_done  = done_index;
        phase_cycle = cycle;
      end else if (cycle - phase_cycle > PhaseJobCycles) begin
        $fatal(1, "pack: watchdog, job %0d with %0d layers not done %0d cycles after the job before it",
               done_index, jobs[done_index].layers, PhaseJobCycles);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("jobs=%d", job_count)) job_count = DefaultJobs;
    if (job_count < 24) $fatal(1, "pack: +jobs below 24 leaves planned cases out");
    next_free = FirstAddr;
    for (int index = 0; index < job_count; index++) begin
      jobs.push_back(make_job(index));
      abort_request.push_back(1'b0);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (done_index < job_count && cycle < WatchdogCycles) @(posedge clk);
    if (done_index < job_count) begin
      $fatal(1, "pack: watchdog after %0d cycles, %0d of %0d jobs done", cycle, done_index,
             job_count);
    end

    // LAYER COUNTS OUTSIDE 1 TO 16
    // The packer writes the first 16 layers of a larger context and no LLRs
    // for a context of 0 layers. Every such job is followed by a legal one.
    main_jobs = job_count;
    for (int count = 17; count <= 32; count++) begin
      jobs.push_back(make_job(job_count, count % 32));
      abort_request.push_back(1'b0);
      job_count++;
      jobs.push_back(make_job(job_count));
      abort_request.push_back(1'b0);
      job_count++;
    end
    wait_phase();
    if (llr_high_beats == 0) $fatal(1, "pack: plan not exercised: no beat of layers 16 and up");
    $display("pack: %0d jobs with 0 or 17 to 31 layers and %0d legal jobs after them, %0d beats of layers 16 and up",
             (job_count - main_jobs) / 2, (job_count - main_jobs) / 2, llr_high_beats);

    // TAG REUSE AND LONG WAITS
    // Three jobs without data let the next job with data start on the tag of the one before
    // them, once after a job that completes and once after one aborted in its LLR stream.
    // Two descriptors arrived about 2^32 cycles before their start, so their counts saturate,
    // one while the job runs and one before it is offered.
    main_jobs = job_count;
    for (int group = 0; group < 2; group++) begin
      for (int position = 0; position < 5; position++) begin
        pack_job job;
        job = make_job(job_count);
        if (position >= 1 && position <= 3) begin
          job.no_data = 1'b1;
          job.early_code = (position == 2) ? KT_CODE_UNSUPPORTED : KT_CODE_BAD_DESCRIPTOR;
          job.early_detail = (position == 2) ? 0 : 1;
          job.dfts = 0;
        end
        if (group == 1 && position == 0) begin
          job.abort_mode = 1;
          job.abort_beat = job.sc_count() * KtSymbols * job.quads() / 2;
          job.abort_detail = 1;
          job.queued = 64'h1_0000_0000 + 5;
        end
        if (group == 0 && position == 4) job.queued = 64'hFFFF_FFFF - 100;
        jobs.push_back(job);
        abort_request.push_back(1'b0);
        job_count++;
      end
    end
    wait_phase();
    for (int group = 0; group < 2; group++) begin
      if (jobs[main_jobs+5*group+4].tag != jobs[main_jobs+5*group].tag) begin
        $fatal(1, "pack: plan not exercised: job %0d does not reuse the tag of job %0d",
               main_jobs + 5 * group + 4, main_jobs + 5 * group);
      end
    end
    if (!jobs[main_jobs+5].aborted) begin
      $fatal(1, "pack: plan not exercised: job %0d was not aborted", main_jobs + 5);
    end
    $display("pack: 2 jobs on a reused tag after jobs without data, 2 saturated counts");

    repeat (100) @(posedge clk);
    if (wr_link.b_valid || completions.size() != 0 || requests.size() != 0 || write_count.size() != 0) begin
      $fatal(1, "pack: %0d completions, %0d requests and %0d written bytes left after the last job",
             completions.size(), requests.size(), write_count.size());
    end
    if (first_request_cycle > ResetHaltCycles + 40) begin
      $fatal(1, "pack: first request at cycle %0d, so the halt after reset met no pending request",
             first_request_cycle);
    end
    $display("pack: first write request at cycle %0d, after %0d halted cycles from reset",
             first_request_cycle, ResetHaltCycles);
    if (fences == 0 || sinr_pulses == 0 || pass_beats_total == 0 || scratch_bytes_checked == 0 ||
        prec_bytes_checked == 0 || error_scratch == 0 || error_precoder == 0 || error_pass == 0) begin
      $fatal(1,
             "pack: plan not exercised: %0d fences, %0d transform beats, %0d precoder bytes, errors on %0d scratch, %0d precoder and %0d pass writes",
             fences, pass_beats_total, prec_bytes_checked, error_scratch, error_precoder, error_pass);
    end
    if (halts_seen == 0 || error_total == 0 || llr_dropped_sent == 0 || code_seen.size() < 6) begin
      $fatal(1,
             "pack: plan not exercised: %0d halts, %0d write errors, %0d dropped beats, %0d codes",
             halts_seen, error_total, llr_dropped_sent, code_seen.size());
    end
    if (full_gathers_16 == 0 || held_cycles_16 == 0 || aborts_in_gather_16 == 0 || split_groups == 0) begin
      $fatal(1,
             "pack: plan not exercised: %0d full gathers of 16 layers, %0d cycles held on full banks, %0d aborts inside a gather, %0d split groups",
             full_gathers_16, held_cycles_16, aborts_in_gather_16, split_groups);
    end
    foreach (jobs[index]) begin
      if (jobs[index].abort_mode == 4 && !jobs[index].aborted) begin
        $fatal(1, "pack: plan not exercised: job %0d was not aborted after its transform pass", index);
      end
    end
    $display(
        "pack: PASS, %0d jobs in order, %0d LLR and %0d fault bytes matched, %0d LLR beats, %0d stat records,",
        job_count, llr_bytes_checked, fault_bytes_checked, llr_beats, stat_records);
    $display(
        "pack: %0d write requests, %0d beats, %0d injected write errors, %0d halted cycles, %0d cycles",
        request_total, beat_total, error_total, halted_cycles, cycle);
    $display("pack: %0d precoder bytes matched, %0d precoder lines taken", prec_bytes_checked,
             prec_lines);
    $display("pack: %0d scratch bytes matched, %0d fences, %0d SINR pulses, %0d transform beats",
             scratch_bytes_checked, fences, sinr_pulses, pass_beats_total);
    $display("pack: write errors on %0d scratch, %0d precoder and %0d transform-pass LLR writes",
             error_scratch, error_precoder, error_pass);
    $display("pack: %0d full gathers of 16 layers, %0d cycles held on full banks, %0d aborts inside a gather, %0d split groups",
             full_gathers_16, held_cycles_16, aborts_in_gather_16, split_groups);
    $finish;
  end

endmodule
