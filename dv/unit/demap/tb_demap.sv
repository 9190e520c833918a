// Testbench of kt_demap against a reference written from the arithmetic note.
module tb_demap;
  import kt_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int StallCycles = 2000;
  localparam int RandomBeats = 30000;
  localparam int AbortRounds = 40;
  localparam int BigW = 256;

  typedef logic signed [BigW-1:0] big_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KtTags-1:0] busy_tag;
  int cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "demap: cycle watchdog at %0d cycles", cycle);
    end
  end

  kt_ctx_if ctx ();
  kt_re_if re ();
  kt_llr_if llr ();

  kt_demap u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.user),
      .re      (re.dst),
      .llr     (llr.src),
      .busy_tag(busy_tag)
  );

  // REFERENCE
  // Level of bits c0 to c3 of one dimension, as written in the note.
  function automatic int doc_level(int m, int c0, int c1, int c2, int c3);
    case (m)
      1: return 1 - 2 * c0;
      2: return (1 - 2 * c0) * (2 - (1 - 2 * c1));
      3: return (1 - 2 * c0) * (4 - (1 - 2 * c1) * (2 - (1 - 2 * c2)));
      default: return (1 - 2 * c0) * (8 - (1 - 2 * c1) * (4 - (1 - 2 * c2) * (2 - (1 - 2 * c3))));
    endcase
  endfunction

  function automatic int pattern_level(int m, int pattern);
    return doc_level(m, pattern & 1, (pattern >> 1) & 1, (pattern >> 2) & 1, (pattern >> 3) & 1);
  endfunction

  function automatic int k_squared(int m);
    case (m)
      1: return 2;
      2: return 10;
      3: return 42;
      default: return 170;
    endcase
  endfunction

  function automatic longint k_scaled(int m);
    return longint'($rtoi(4096.0 * $sqrt(real'(k_squared(m))) + 0.5));
  endfunction

  function automatic int sat8(big_t value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return int'(value);
  endfunction

  function automatic big_t rnd(big_t value, int shift);
    if (shift > 0) begin
      return (value + (big_t'(1) <<< (shift - 1))) >>> shift;
    end
    return value <<< (-shift);
  endfunction

  // LLR of dimension bit c for one component, by exhaustive search of the levels.
  function automatic int ref_llr(int component, int mu16, int cm, int csh, int m, int c);
    longint kx = k_scaled(m) * longint'(component);
    longint u = 256 * longint'(mu16);
    int best[2];
    longint best_distance[2];
    longint v;
    big_t product;
    best_distance[0] = -1;
    best_distance[1] = -1;
    best[0] = 0;
    best[1] = 0;
    for (int pattern = 0; pattern < (1 << m); pattern++) begin
      int a = pattern_level(m, pattern);
      int b = (pattern >> c) & 1;
      longint distance = kx - u * longint'(a);
      if (distance < 0) distance = -distance;
      if (best_distance[b] < 0 || distance < best_distance[b] ||
          (distance == best_distance[b] && a < best[b])) begin
        best[b] = a;
        best_distance[b] = distance;
      end
    end
    v = 2 * kx - u * longint'(best[0] + best[1]);
    product = big_t'(best[0] - best[1]) * big_t'(v) * big_t'(cm);
    return sat8(rnd(product, csh));
  endfunction

  typedef struct {
    logic [KtTagW-1:0] tag;
    logic [KtScW-1:0] sc;
    logic [KtSymbolW-1:0] symbol;
    logic job_last;
    logic transform;
    kt_llr_lane_t [KtLanesPerBeat-1:0] lane;
    bit droppable;
    bit sign_check;
    logic [KtLanesPerBeat-1:0][KtMaxQm-1:0] bits;  // transmitted bits for the sign check
  } expect_t;

  typedef struct {
    logic [KtTagW-1:0] tag;
    logic [KtScW-1:0] sc;
    logic [KtSymbolW-1:0] symbol;
    logic job_last;
    logic transform;
    kt_re_lane_t [KtLanesPerBeat-1:0] lane;
    bit sign_check;
    logic [KtLanesPerBeat-1:0][KtMaxQm-1:0] bits;
  } stimulus_t;

  // DFT-s-OFDM layers per tag, zero outside the raw phase
  logic [KtTags-1:0][KtMaxLayers-1:0] dfts_layers = '0;
  int raw_lanes = 0;

  function automatic expect_t reference(stimulus_t beat);
    expect_t result;
    result.tag = beat.tag;
    result.sc = beat.sc;
    result.symbol = beat.symbol;
    result.job_last = beat.job_last;
    result.transform = beat.transform;
    result.droppable = 1'b0;
    result.sign_check = beat.sign_check;
    result.bits = beat.bits;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      kt_re_lane_t lane = beat.lane[k];
      int m = int'(lane.modulation) + 1;
      result.lane[k].valid = lane.valid;
      result.lane[k].layer = lane.layer;
      result.lane[k].modulation = lane.modulation;
      // a DFT-s-OFDM lane of a retirement beat: x~ as it lies in scratch, I low and Q high
      if (lane.valid && !beat.transform && dfts_layers[beat.tag][lane.layer]) begin
        logic [31:0] word;
        word = lane.erase ? 32'd0 : {16'(lane.x.q), 16'(lane.x.i)};
        for (int j = 0; j < KtMaxQm; j++) result.lane[k].llr[j] = (j < 4) ? word[8*j+:8] : 8'd0;
        raw_lanes++;
        continue;
      end
      for (int j = 0; j < KtMaxQm; j++) begin
        int value = 0;
        if (lane.valid && !lane.erase && j < 2 * m) begin
          int component = (j % 2 == 0) ? int'(lane.x.i) : int'(lane.x.q);
          value = ref_llr(component, int'(lane.mu), int'(lane.scale), int'(lane.shift), m, j / 2);
        end
        result.lane[k].llr[j] = KtLlrW'(value);
      end
    end
    return result;
  endfunction

  // STIMULUS
  function automatic logic signed [15:0] pick_component();
    case ($urandom_range(
        19
    ))
      0: return 16'sd32767;
      1: return -16'sd32768;
      2: return -16'sd32767;
      3: return 16'sd0;
      4: return 16'($urandom_range(64)) - 16'sd32;
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic logic [KtMuW-1:0] pick_mu();
    case ($urandom_range(
        19
    ))
      0, 1: return '0;
      2, 3: return KtMuW'(65536);
      4: return KtMuW'(1);
      5: return KtMuW'($urandom_range(65535, 60000));
      default: return KtMuW'($urandom_range(65536));
    endcase
  endfunction

  function automatic logic [KtScaleW-1:0] pick_scale();
    case ($urandom_range(
        19
    ))
      0: return '0;
      1: return '1;
      2: return KtScaleW'($urandom_range(255));
      default: return KtScaleW'($urandom_range(65535, 32768));
    endcase
  endfunction

  function automatic logic signed [KtShiftW-1:0] pick_shift();
    case ($urandom_range(
        19
    ))
      0: return -8'sd128;
      1: return 8'sd127;
      2, 3: return KtShiftW'($urandom);
      4: return KtShiftW'($urandom_range(10)) - 8'sd5;
      default: return KtShiftW'($urandom_range(58, 24));
    endcase
  endfunction

  function automatic stimulus_t random_beat();
    stimulus_t beat;
    beat.tag = KtTagW'($urandom);
    beat.sc = KtScW'($urandom);
    beat.symbol = KtSymbolW'($urandom_range(11));
    beat.job_last = ($urandom_range(15) == 0);
    beat.transform = ($urandom_range(3) == 0);
    beat.sign_check = 1'b0;
    beat.bits = '0;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      beat.lane[k].valid = ($urandom_range(9) != 0);
      beat.lane[k].layer = KtLayerW'($urandom);
      beat.lane[k].modulation = kt_mod_e'($urandom_range(3));
      beat.lane[k].erase = ($urandom_range(9) == 0);
      beat.lane[k].x.i = pick_component();
      beat.lane[k].x.q = pick_component();
      beat.lane[k].mu = pick_mu();
      beat.lane[k].scale = pick_scale();
      beat.lane[k].shift = pick_shift();
    end
    return beat;
  endfunction

  // Noiseless symbol x = mu a / K at 2^12, with random bits.
  function automatic stimulus_t noiseless_beat(kt_mod_e modulation);
    stimulus_t beat;
    int m = int'(modulation) + 1;
    beat = random_beat();
    beat.sign_check = 1'b1;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      int  pattern_i = $urandom_range((1 << m) - 1);
      int  pattern_q = $urandom_range((1 << m) - 1);
      int  mu16 = (k == 0) ? 65536 : $urandom_range(65536, 16384);
      real unit = 4096.0 * real'(mu16) / 65536.0 / $sqrt(real'(k_squared(m)));
      beat.lane[k].valid = 1'b1;
      beat.lane[k].erase = 1'b0;
      beat.lane[k].modulation = modulation;
      beat.lane[k].mu = KtMuW'(mu16);
      beat.lane[k].scale = KtScaleW'($urandom_range(65535, 30000));
      beat.lane[k].shift = KtShiftW'(34 + int'(modulation));
      beat.lane[k].x.i = 16'($rtoi(unit * real'(pattern_level(m, pattern_i)) + 65536.5) - 65536);
      beat.lane[k].x.q = 16'($rtoi(unit * real'(pattern_level(m, pattern_q)) + 65536.5) - 65536);
      for (int c = 0; c < m; c++) begin
        beat.bits[k][2*c]   = 1'((pattern_i >> c) & 1);
        beat.bits[k][2*c+1] = 1'((pattern_q >> c) & 1);
      end
    end
    return beat;
  endfunction

  // DRIVER AND SCOREBOARD
  stimulus_t send_queue[$];
  expect_t expect_queue[$];
  int valid_percent = 100;
  int ready_percent = 100;
  int droppable_tag = -1;
  int accepted = 0;
  int delivered = 0;
  int dropped_on_input = 0;
  int skipped = 0;
  int sign_checks = 0;
  int last_progress = 0;
  int inflight[KtTags];
  bit exact_busy = 1'b1;
  logic [KtTags-1:0] abort_now = '0;

  initial begin
    for (int t = 0; t < KtTags; t++) inflight[t] = 0;
  end

  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      ctx.ctx[t] = '0;
      ctx.ctx[t].dfts = dfts_layers[t];
    end
  end

  assign ctx.abort = abort_now;
  assign ctx.valid = '1;
  assign ctx.err = '0;
  assign ctx.halted = 1'b0;

  // the beat on the link, with its sign check data
  stimulus_t current;

  always @(posedge clk) begin
    if (!rst_n) begin
      re.valid <= 1'b0;
    end else begin
      if (re.valid && re.ready) begin
        accepted++;
        last_progress = cycle;
        if (abort_now[current.tag]) begin
          dropped_on_input++;
        end else begin
          expect_t entry;
          entry = reference(current);
          entry.droppable = (int'(current.tag) == droppable_tag);
          expect_queue.push_back(entry);
          inflight[current.tag]++;
        end
        re.valid <= 1'b0;
      end
      if ((!re.valid || re.ready) && send_queue.size() > 0 && $urandom_range(
              99
          ) < valid_percent) begin
        current = send_queue.pop_front();
        re.valid <= 1'b1;
        re.tag <= current.tag;
        re.sc <= current.sc;
        re.symbol <= current.symbol;
        re.job_last <= current.job_last;
        re.transform <= current.transform;
        re.lane <= current.lane;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      llr.ready <= 1'b0;
    end else begin
      llr.ready <= ($urandom_range(99) < ready_percent);
    end
  end

  function automatic bit same_beat(expect_t entry);
    return entry.tag == llr.tag && entry.sc == llr.sc && entry.symbol == llr.symbol &&
        entry.job_last == llr.job_last && entry.transform == llr.transform && entry.lane == llr.lane;
  endfunction

  always @(posedge clk) begin
    if (rst_n && llr.valid && llr.ready) begin
      expect_t entry;
      bit found;
      found = 1'b0;
      last_progress = cycle;
      while (!found) begin
        if (expect_queue.size() == 0) begin
          $fatal(1, "demap: beat tag %0d sc %0d symbol %0d with nothing expected", llr.tag, llr.sc,
                 llr.symbol);
        end
        entry = expect_queue.pop_front();
        if (same_beat(entry)) begin
          found = 1'b1;
        end else if (entry.droppable) begin
          skipped++;
          inflight[entry.tag]--;
        end else begin
          for (int k = 0; k < KtLanesPerBeat; k++) begin
            $display(
                "demap: lane %0d got valid %0d layer %0d mod %0d llr %h, expected %0d %0d %0d %h",
                k, llr.lane[k].valid, llr.lane[k].layer, llr.lane[k].modulation, llr.lane[k].llr,
                entry.lane[k].valid, entry.lane[k].layer, entry.lane[k].modulation,
                entry.lane[k].llr);
          end
          $fatal(1,
                 "demap: mismatch at beat %0d, tag %0d/%0d sc %0d/%0d symbol %0d/%0d last %0d/%0d",
                 delivered, llr.tag, entry.tag, llr.sc, entry.sc, llr.symbol, entry.symbol,
                 llr.job_last, entry.job_last);
        end
      end
      inflight[entry.tag]--;
      delivered++;
      if (entry.sign_check) begin
        for (int k = 0; k < KtLanesPerBeat; k++) begin
          for (int j = 0; j < kt_qm(llr.lane[k].modulation); j++) begin
            logic signed [KtLlrW-1:0] value;
            value = llr.lane[k].llr[j];
            if (entry.bits[k][j] ? value >= 0 : value <= 0) begin
              $fatal(1, "demap: noiseless %s lane %0d bit %0d is %0d for bit value %0d",
                     llr.lane[k].modulation.name(), k, j, value, entry.bits[k][j]);
            end
            sign_checks++;
          end
        end
      end
    end
  end

  // Outside abort rounds the busy flags follow the beats held exactly.
  always @(negedge clk) begin
    if (rst_n && exact_busy) begin
      for (int t = 0; t < KtTags; t++) begin
        if (busy_tag[t] != (inflight[t] != 0)) begin
          $fatal(1, "demap: busy_tag[%0d] is %0d with %0d beats held", t, busy_tag[t], inflight[t]);
        end
      end
    end
    if (rst_n && cycle - last_progress > StallCycles && work_left()) begin
      $fatal(1, "demap: no progress for %0d cycles, %0d to send, %0d expected", StallCycles,
             send_queue.size(), expect_queue.size());
    end
  end

  function automatic bit work_left();
    return send_queue.size() > 0 || expect_queue.size() > 0;
  endfunction

  task automatic drain();
    while (send_queue.size() > 0 || expect_queue.size() > 0 || re.valid) begin
      @(posedge clk);
      if (send_queue.size() == 0 && !re.valid && expect_queue.size() > 0 && busy_tag == '0) begin
        // only beats dropped by an abort can remain
        while (expect_queue.size() > 0) begin
          expect_t entry = expect_queue.pop_front();
          if (!entry.droppable) begin
            $fatal(1, "demap: idle with a beat of tag %0d sc %0d still expected", entry.tag,
                   entry.sc);
          end
          skipped++;
          inflight[entry.tag]--;
        end
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // THROUGHPUT
  task automatic measure_rate();
    int start_accepted;
    int start_delivered;
    ready_percent = 100;
    valid_percent = 100;
    for (int n = 0; n < 1200; n++) send_queue.push_back(random_beat());
    repeat (100) @(posedge clk);
    start_accepted  = accepted;
    start_delivered = delivered;
    repeat (1000) @(posedge clk);
    if (accepted - start_accepted < 1000 || delivered - start_delivered < 1000) begin
      $fatal(1, "demap: %0d beats in and %0d out in 1000 cycles, one per cycle expected",
             accepted - start_accepted, delivered - start_delivered);
    end
    $display("demap: %0d beats in and %0d out in 1000 cycles with the output always ready",
             accepted - start_accepted, delivered - start_delivered);
    drain();
  endtask

  // MAIN
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    measure_rate();

    for (int phase = 0; phase < 6; phase++) begin
      valid_percent = (phase % 3 == 0) ? 100 : 40 + 20 * phase;
      ready_percent = (phase < 2) ? 100 : 30 + 10 * phase;
      for (int n = 0; n < RandomBeats / 6; n++) send_queue.push_back(random_beat());
      drain();
    end
    $display("demap: %0d random beats matched the reference", delivered);

    // raw x~ on retirement beats of DFT-s-OFDM layers, LLRs on transform beats
    dfts_layers = {16'h0000, 16'hFFFF, 16'h8421, 16'h5A0F};
    for (int phase = 0; phase < 2; phase++) begin
      valid_percent = 100;
      ready_percent = (phase == 0) ? 100 : 40;
      for (int n = 0; n < 3000; n++) send_queue.push_back(random_beat());
      drain();
    end
    dfts_layers = '0;
    if (raw_lanes < 1000) $fatal(1, "demap: only %0d raw lanes checked", raw_lanes);
    $display("demap: %0d raw lanes of DFT-s-OFDM layers matched", raw_lanes);

    for (int round = 0; round < 8; round++) begin
      valid_percent = 100;
      ready_percent = (round < 4) ? 100 : 50;
      for (int n = 0; n < 200; n++) send_queue.push_back(noiseless_beat(kt_mod_e'(round % 4)));
      drain();
    end
    $display("demap: %0d noiseless LLR signs matched their bits", sign_checks);

    // A tag aborted at a random time may lose any of its beats, and no other beat.
    exact_busy = 1'b0;
    for (int round = 0; round < AbortRounds; round++) begin
      int wait_cycles;
      droppable_tag = $urandom_range(KtTags - 1);
      valid_percent = 100;
      ready_percent = 20 + 20 * (round % 5);
      for (int n = 0; n < 80; n++) send_queue.push_back(random_beat());
      repeat ($urandom_range(60, 1)) @(posedge clk);
      abort_now[droppable_tag] <= 1'b1;
      repeat ($urandom_range(40, 1)) @(posedge clk);
      // the upstream unit stops sending beats of the aborted job
      send_queue  = send_queue.find(beat) with (int'(beat.tag) != droppable_tag);
      wait_cycles = 0;
      while (busy_tag[droppable_tag] || re.valid && int'(re.tag) == droppable_tag) begin
        @(posedge clk);
        wait_cycles++;
        if (wait_cycles > 1000) begin
          $fatal(1, "demap: aborted tag %0d still busy after %0d cycles", droppable_tag,
                 wait_cycles);
        end
      end
      drain();
      abort_now[droppable_tag] <= 1'b0;
      droppable_tag = -1;
      @(posedge clk);
    end
    exact_busy = 1'b1;
    if (busy_tag != '0) $fatal(1, "demap: busy after the abort rounds, %b", busy_tag);
    $display("demap: %0d abort rounds, %0d beats dropped at the input, %0d dropped inside",
             AbortRounds, dropped_on_input, skipped);

    $display("demap: PASS, %0d beats delivered in %0d cycles", delivered, cycle);
    $finish;
  end

endmodule
