// Testbench of kt_prec_chan_tap with a stalled precoder side, aborts behind an offered inverse and a reset in traffic.
module tb_prec_tap;
  import kt_pkg::*;

  localparam int WatchdogCycles = 600_000;
  localparam int Beats = 256;
  localparam int KeyLimit = 4;  // inverses offered and not yet matched
  localparam int Held = -1;  // inverse latency of a subcarrier held back by the test

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "prec_tap: cycle watchdog at %0d cycles", cycle);
    end
  end

  kt_ctx_if ctx ();
  kt_sc_if up ();
  kt_sc_if gram ();
  kt_sc_if prec ();
  logic inv_start;
  logic [KtTagW-1:0] inv_start_tag;
  logic [KtScW-1:0] inv_start_sc;
  logic [KtTags-1:0] busy_tag;

  kt_prec_chan_tap #(
      .Beats(Beats)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx.user),
      .up           (up.dst),
      .gram         (gram.src),
      .prec         (prec.src),
      .inv_start    (inv_start),
      .inv_start_tag(inv_start_tag),
      .inv_start_sc (inv_start_sc),
      .busy_tag     (busy_tag)
  );

  task automatic error(string text);
    errors++;
    $display("[tb] ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "prec_tap: too many errors");
  endtask

  // SCOREBOARD
  // A channel is wanted when its job has the export on and it is subcarrier 6
  // of an RB. Its inverse is offered once the channel has crossed the link,
  // unless the job is aborted by then, and the precoder side must then get it
  // whole and in link order. A wanted channel without an inverse belongs to an
  // aborted job and must leave the tap without reaching the precoder side.
  typedef struct {
    kt_sc_flags_t                    flags;
    logic [KtAntPairW-1:0]           pair;
    logic                            last;
    kt_iq16_t [1:0][KtMaxLayers-1:0] h;
    kt_iq16_t [1:0][KtSymbols-1:0]   y;
    int                              wanted;  // index of its wanted channel, or -1
  } beat_t;

  typedef struct {
    int     job;
    int     tag;
    int     sc;
    int     first;  // first beat in wanted_beats
    int     count;
    int     beats_crossed;
    longint crossed;  // cycle its last beat crossed the link, -1 before
    int     latency;  // cycles from crossing to the inverse, or Held
    bit     keyed;  // inverse offered
    bit     received;
  } wanted_t;

  typedef struct {
    int tag;
    int pairs;
    bit precoder_en;
    bit aborted;
  } job_t;

  typedef struct {
    int tag;
    int sc;
    int wanted;
  } key_t;

  job_t    jobs[$];
  wanted_t wanted[$];
  beat_t   wanted_beats[$];
  beat_t   tx[$];  // beats waiting for the link
  beat_t   gram_expect[$];
  key_t    keys[$];  // offered inverses, oldest first
  int      key_next = 0;  // next wanted channel for the inverse side
  int      rx_next = 0;  // next wanted channel for the precoder side
  int      rx_current = -1;
  int      rx_beat = 0;
  int      received_channels = 0;
  int      dropped_channels = 0;
  int      gram_beats = 0;

  // SEQUENCER REQUESTS
  // The sequencer runs on the rising edge and touches no port. Every port is
  // driven at the falling edge by one block, which applies these requests first.
  typedef enum {
    REQ_OPEN,
    REQ_ABORT,
    REQ_CLOSE,
    REQ_RESET
  } request_e;

  typedef struct {
    request_e kind;
    int       job;
  } request_t;

  request_t requests[$];
  int up_gap_percent = 10;
  int gram_ready_percent = 85;
  int prec_ready_percent = 80;
  longint prec_stall_until = 0;  // precoder side not ready before this cycle
  int reset_cycles = 0;
  bit up_shown = 1'b0;

  always @(negedge clk) begin
    while (requests.size() != 0) begin
      request_t r;
      int tag;
      kt_ctx_t c;
      r = requests.pop_front();
      tag = jobs[r.job].tag;
      unique case (r.kind)
        REQ_OPEN: begin
          c = '0;
          c.precoder_en = jobs[r.job].precoder_en;
          c.antennas = 7'(2 * jobs[r.job].pairs);
          ctx.ctx[tag] = c;
          ctx.valid[tag] = 1'b1;
          ctx.abort[tag] = 1'b0;
        end
        REQ_ABORT: begin
          ctx.abort[tag] = 1'b1;
          jobs[r.job].aborted = 1'b1;
        end
        REQ_CLOSE: begin
          ctx.valid[tag] = 1'b0;
          ctx.abort[tag] = 1'b0;
        end
        default: begin
          reset_cycles = 5;
          tx.delete();
          gram_expect.delete();
          keys.delete();
          wanted.delete();
          wanted_beats.delete();
          key_next = 0;
          rx_next = 0;
          rx_current = -1;
          up_shown = 1'b0;
          ctx.abort = '0;
          ctx.valid = '0;
        end
      endcase
    end

    if (reset_cycles != 0) begin
      reset_cycles--;
      rst_n = 1'b0;
    end else begin
      rst_n = 1'b1;
    end

    // inverse side
    inv_start = 1'b0;
    while (rst_n && key_next < wanted.size() && wanted[key_next].crossed >= 0 &&
           wanted[key_next].latency != Held &&
           cycle >= wanted[key_next].crossed + longint'(wanted[key_next].latency)) begin
      if (jobs[wanted[key_next].job].aborted) begin
        key_next++;
      end else begin
        if (keys.size() < KeyLimit) begin
          inv_start = 1'b1;
          inv_start_tag = KtTagW'(wanted[key_next].tag);
          inv_start_sc = KtScW'(wanted[key_next].sc);
          keys.push_back('{tag: wanted[key_next].tag, sc: wanted[key_next].sc, wanted: key_next});
          wanted[key_next].keyed = 1'b1;
          key_next++;
        end
        break;
      end
    end

    // ingress side, holding a shown beat until it is taken
    if (!rst_n) begin
      up.valid = 1'b0;
    end else if (!up_shown && tx.size() != 0 && $urandom_range(0, 99) >= up_gap_percent) begin
      up.valid = 1'b1;
      up.flags = tx[0].flags;
      up.pair = tx[0].pair;
      up.last = tx[0].last;
      up.h = tx[0].h;
      up.y = tx[0].y;
      gram_expect.push_back(tx[0]);
      up_shown = 1'b1;
    end else if (!up_shown) begin
      up.valid = 1'b0;
      up.flags = kt_sc_flags_t'({$urandom, $urandom, $urandom});
    end

    gram.ready = ($urandom_range(0, 99) < gram_ready_percent);
    prec.ready = cycle >= prec_stall_until && ($urandom_range(0, 99) < prec_ready_percent);
  end

  // LINK MONITOR
  int reset_run = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_run++;
      if (up.ready !== 1'b0) error("ingress link ready in reset");
      if (reset_run > 1 && (busy_tag !== '0 || prec.valid !== 1'b0)) begin
        error("busy or precoder valid in reset");
      end
    end else begin
      reset_run = 0;
      if ($isunknown({up.ready, gram.valid, prec.valid, busy_tag})) begin
        error($sformatf("unknown control output: up ready %b gram %b prec %b busy %b", up.ready,
                        gram.valid, prec.valid, busy_tag));
      end
      if (u_dut.hold_take && !u_dut.hold_open && ctx.abort[up.flags.tag]) begin
        error($sformatf("channel tag %0d sc %0d copied after its job was aborted", up.flags.tag,
                        up.flags.sc));
      end
      if (up.valid && up.ready === 1'b1) begin
        beat_t b;
        b = tx.pop_front();
        up_shown = 1'b0;
        if (b.wanted >= 0) wanted[b.wanted].beats_crossed++;
        if (b.last && b.wanted >= 0) wanted[b.wanted].crossed = cycle;
      end
    end
  end

  // GRAM SIDE
  // Every beat of the link reaches the Gram array once, unchanged and in order.
  always @(posedge clk) begin
    if (rst_n && gram.valid === 1'b1 && gram.ready) begin
      if (gram_expect.size() == 0) begin
        error("Gram beat that the link did not carry");
      end else begin
        beat_t b;
        b = gram_expect.pop_front();
        gram_beats++;
        if (gram.flags !== b.flags || gram.pair !== b.pair || gram.last !== b.last ||
            gram.h !== b.h || gram.y !== b.y) begin
          error($sformatf("Gram beat tag %0d sc %0d pair %0d differs from the link beat", b.flags.tag,
                          b.flags.sc, b.pair));
        end
      end
    end
  end

  // PRECODER SIDE
  always @(posedge clk) begin
    if (rst_n && prec.valid === 1'b1 && prec.ready) begin
      int tag;
      int sc;
      tag = int'(prec.flags.tag);
      sc = int'(prec.flags.sc);
      if ($isunknown({prec.flags.tag, prec.flags.sc, prec.pair, prec.last})) begin
        error("precoder beat with unknown fields");
      end
      if (rx_current < 0) begin
        if (keys.size() == 0 || keys[0].tag != tag || keys[0].sc != sc) begin
          error($sformatf("channel tag %0d sc %0d released without its own inverse at the head", tag, sc));
        end
        while (rx_next < wanted.size() && (wanted[rx_next].tag != tag || wanted[rx_next].sc != sc)) begin
          if (wanted[rx_next].keyed || !jobs[wanted[rx_next].job].aborted) begin
            error($sformatf("channel tag %0d sc %0d skipped", wanted[rx_next].tag, wanted[rx_next].sc));
          end else begin
            dropped_channels++;
          end
          rx_next++;
        end
        if (rx_next == wanted.size()) begin
          error($sformatf("channel tag %0d sc %0d was not wanted", tag, sc));
        end else begin
          rx_current = rx_next;
          rx_beat = 0;
        end
      end
      if (rx_current >= 0) begin
        beat_t b;
        b = wanted_beats[wanted[rx_current].first+rx_beat];
        if (prec.flags.tag !== b.flags.tag || prec.flags.sc !== b.flags.sc || prec.pair !== b.pair ||
            prec.last !== b.last || prec.h !== b.h) begin
          error($sformatf("precoder beat tag %0d sc %0d pair %0d differs from the link beat", tag, sc,
                          b.pair));
        end
        rx_beat++;
        if (prec.last) begin
          if (rx_beat != wanted[rx_current].count) error("precoder channel of the wrong length");
          if (keys.size() != 0) void'(keys.pop_front());
          wanted[rx_current].received = 1'b1;
          received_channels++;
          rx_next = rx_current + 1;
          rx_current = -1;
        end
      end
    end
  end

  // SCENARIO COUNTS
  // The test fails unless the buffer filled, the tap held the link for a
  // wanted beat that Gram was ready for, and a channel reached the head
  // behind the inverse of a later one.
  int full_cycles = 0;
  int held_cycles = 0;
  int behind_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (32'(u_dut.fifo_count) + 32'(u_dut.stage_valid) == Beats) full_cycles++;
      if (up.valid && tx.size() != 0 && tx[0].wanted >= 0 && !jobs[wanted[tx[0].wanted].job].aborted
          && gram.ready && up.ready === 1'b0) begin
        held_cycles++;
      end
      if (u_dut.fifo_valid && u_dut.release_state == u_dut.RELEASE_IDLE && u_dut.key_count != '0 &&
          (u_dut.fifo_beat.key.tag != u_dut.key_front.tag ||
           u_dut.fifo_beat.key.sc != u_dut.key_front.sc)) begin
        behind_cycles++;
      end
    end
  end

  // SEQUENCER
  function automatic bit is_center(int sc);
    return sc % 12 == 6;
  endfunction

  function automatic int open_job(int tag, int pairs, bit precoder_en);
    job_t j;
    j.tag = tag;
    j.pairs = pairs;
    j.precoder_en = precoder_en;
    j.aborted = 1'b0;
    jobs.push_back(j);
    requests.push_back('{kind: REQ_OPEN, job: jobs.size() - 1});
    return jobs.size() - 1;
  endfunction

  // Queues one subcarrier for the link. latency is the inverse delay after
  // the crossing, or Held.
  task automatic send_sc(int job, int sc, bit sc_last, int latency);
    kt_sc_flags_t flags;
    int w = -1;
    flags = kt_sc_flags_t'({$urandom, $urandom, $urandom});
    flags.tag = KtTagW'(jobs[job].tag);
    flags.sc = KtScW'(sc);
    flags.job_last = sc_last;
    if (jobs[job].precoder_en && is_center(sc)) begin
      wanted.push_back('{job: job, tag: jobs[job].tag, sc: sc, first: wanted_beats.size(),
                         count: jobs[job].pairs, beats_crossed: 0, crossed: -1, latency: latency, keyed: 1'b0,
                         received: 1'b0});
      w = wanted.size() - 1;
    end
    for (int p = 0; p < jobs[job].pairs; p++) begin
      beat_t b;
      b.flags = flags;
      b.pair = KtAntPairW'(p);
      b.last = (p == jobs[job].pairs - 1);
      for (int a = 0; a < 2; a++) begin
        for (int l = 0; l < KtMaxLayers; l++) b.h[a][l] = kt_iq16_t'($urandom);
        for (int s = 0; s < KtSymbols; s++) b.y[a][s] = kt_iq16_t'($urandom);
      end
      b.wanted = w;
      tx.push_back(b);
      if (w >= 0) wanted_beats.push_back(b);
    end
  endtask

  task automatic send_job(int job, int first_sc, int count, bit ends, int latency_max);
    for (int k = first_sc; k < first_sc + count; k++) begin
      send_sc(job, k, ends && k == first_sc + count - 1,
              (latency_max == Held) ? Held : $urandom_range(1, latency_max));
      while (tx.size() > 2 * jobs[job].pairs) @(posedge clk);
    end
  endtask

  task automatic wait_link_idle();
    while (tx.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic release_held();
    foreach (wanted[i]) begin
      if (wanted[i].latency == Held) wanted[i].latency = 0;
    end
  endtask

  // Waits until every wanted channel of the job is received or, for an
  // aborted job, has left the tap, then frees its tag.
  task automatic close_job(int job);
    int tag = jobs[job].tag;
    longint start = cycle;
    bit open = 1'b1;
    while (open) begin
      open = 1'b0;
      foreach (wanted[i]) begin
        if (wanted[i].job == job && !wanted[i].received &&
            (!jobs[job].aborted || wanted[i].keyed || wanted[i].crossed < 0 || i >= key_next)) begin
          open = 1'b1;
        end
      end
      open |= busy_tag[tag] !== 1'b0 && jobs[job].aborted;
      if (cycle - start > 100_000) begin
        error($sformatf("job %0d on tag %0d not finished, busy %b", job, tag, busy_tag));
        open = 1'b0;
      end
      if (open) @(posedge clk);
    end
    repeat (3) @(posedge clk);
    if (busy_tag[tag] !== 1'b0) error($sformatf("tag %0d still busy after its last channel", tag));
    requests.push_back('{kind: REQ_CLOSE, job: job});
    repeat (2) @(posedge clk);
  endtask

  task automatic abort_job(int job);
    requests.push_back('{kind: REQ_ABORT, job: job});
    repeat (2) @(posedge clk);
  endtask

  // An RB's channel waits at the precoder side while its job is aborted. The
  // next job's inverse is offered meanwhile, so the aborted job's later
  // channels reach the head behind an offered inverse and are dropped.
  task automatic drop_behind_inverse(int tag_a, int tag_b);
    int a;
    int b;
    prec_stall_until = longint'(WatchdogCycles);
    a = open_job(tag_a, 32, 1'b1);
    repeat (2) @(posedge clk);
    send_job(a, 0, 12, 1'b0, 20);
    send_job(a, 12, 36, 1'b1, Held);
    wait_link_idle();
    while (keys.size() == 0) @(posedge clk);
    repeat (50) @(posedge clk);
    abort_job(a);
    release_held();
    b = open_job(tag_b, 32, 1'b1);
    repeat (2) @(posedge clk);
    send_job(b, 0, 24, 1'b1, 20);
    wait_link_idle();
    while (keys.size() < 2) @(posedge clk);
    repeat (100) @(posedge clk);
    prec_stall_until = cycle;
    prec_ready_percent = 70;
    close_job(a);
    close_job(b);
  endtask

  // A job is aborted while a wanted channel is half across the link. The tap
  // must take the rest of that channel and drop it whole, so that the next
  // job's channel reaches the precoder side intact.
  task automatic abort_mid_channel(int tag_a, int tag_b);
    int a;
    int b;
    int w;
    gram_ready_percent = 30;
    a = open_job(tag_a, 32, 1'b1);
    repeat (2) @(posedge clk);
    w = wanted.size();
    for (int k = 0; k < 12; k++) send_sc(a, k, 1'b0, 50);
    while (wanted[w].beats_crossed < 12) @(posedge clk);
    abort_job(a);
    if (wanted[w].beats_crossed >= jobs[a].pairs) error("abort came after the whole channel");
    wait_link_idle();
    b = open_job(tag_b, 32, 1'b1);
    repeat (2) @(posedge clk);
    send_job(b, 0, 12, 1'b1, 50);
    wait_link_idle();
    close_job(a);
    close_job(b);
    gram_ready_percent = 85;
  endtask

  // The precoder side stops while channels keep coming, so the buffer fills
  // and the tap holds the link. Each release of the stall lets it drain.
  task automatic fill_buffer(int tag, int stall_cycles);
    int j;
    prec_stall_until = cycle + longint'(stall_cycles);
    prec_ready_percent = 5;
    up_gap_percent = 0;
    j = open_job(tag, 32, 1'b1);
    repeat (2) @(posedge clk);
    send_job(j, 0, 12 * 14, 1'b1, 200);
    wait_link_idle();
    prec_ready_percent = 80;
    up_gap_percent = 10;
    close_job(j);
  endtask

  // Jobs of random shape one after another on rotating tags, some aborted
  // while their channels are sent or wait in the tap, under random stalls.
  task automatic random_jobs(int count, inout int tag);
    int job_on_tag[KtTags] = '{default: -1};
    for (int n = 0; n < count; n++) begin
      int pairs = 8 << $urandom_range(0, 2);
      int rb_count = $urandom_range(1, 20);
      bit precoder_en = ($urandom_range(0, 5) != 0);
      int abort_at = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 12 * rb_count) : -1;
      int j;
      if (job_on_tag[tag] >= 0) close_job(job_on_tag[tag]);
      prec_ready_percent = (n % 4 == 3) ? 15 : 80;
      if (n % 4 == 1) prec_stall_until = cycle + longint'($urandom_range(500, 4000));
      gram_ready_percent = (n % 3 == 2) ? 40 : 90;
      j = open_job(tag, pairs, precoder_en);
      job_on_tag[tag] = j;
      repeat (2) @(posedge clk);
      for (int k = 0; k < 12 * rb_count; k++) begin
        if (k == abort_at) begin
          abort_job(j);
          if ($urandom_range(0, 1) == 0) break;
        end
        send_sc(j, k, k == 12 * rb_count - 1, $urandom_range(1, 400));
        while (tx.size() > 2 * pairs) @(posedge clk);
      end
      wait_link_idle();
      if (abort_at == 12 * rb_count) begin
        repeat ($urandom_range(0, 300)) @(posedge clk);
        abort_job(j);
      end
      tag = (tag + 1) % KtTags;
    end
    foreach (job_on_tag[t]) begin
      if (job_on_tag[t] >= 0) close_job(job_on_tag[t]);
    end
  endtask

  // Subcarrier numbers up to 3,275, to hold the RB-centre test of the tap
  // against sc mod 12 over the whole range.
  task automatic full_carrier(int tag);
    int j;
    prec_ready_percent = 90;
    gram_ready_percent = 95;
    up_gap_percent = 0;
    j = open_job(tag, 8, 1'b1);
    repeat (2) @(posedge clk);
    send_job(j, 0, 12 * 273, 1'b1, 100);
    wait_link_idle();
    close_job(j);
    up_gap_percent = 10;
  endtask

  // Reset while the buffer holds channels and inverses wait. A beat is shown
  // in the first cycle after the reset, and only the new job's channels may
  // come out.
  task automatic reset_in_traffic();
    int j;
    prec_stall_until = longint'(WatchdogCycles);
    j = open_job(0, 16, 1'b1);
    repeat (2) @(posedge clk);
    send_job(j, 0, 60, 1'b0, 10);
    while (keys.size() < 2) @(posedge clk);
    requests.push_back('{kind: REQ_RESET, job: j});
    @(posedge clk);
    jobs.delete();
    while (!rst_n) @(posedge clk);
    prec_stall_until = cycle;
    prec_ready_percent = 80;
    up_gap_percent = 0;
    j = open_job(1, 16, 1'b1);
    send_job(j, 0, 36, 1'b1, 50);
    wait_link_idle();
    close_job(j);
    up_gap_percent = 10;
  endtask

  initial begin
    int seed;
    int tag;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    up.valid = 1'b0;
    up.flags = '0;
    up.pair = '0;
    up.last = 1'b0;
    up.h = '0;
    up.y = '0;
    gram.ready = 1'b0;
    prec.ready = 1'b0;
    inv_start = 1'b0;
    inv_start_tag = '0;
    inv_start_sc = '0;
    ctx.ctx = '0;
    ctx.valid = '0;
    ctx.abort = '0;
    ctx.err = '0;
    ctx.halted = 1'b0;
    requests.push_back('{kind: REQ_RESET, job: 0});
    jobs.push_back('{tag: 0, pairs: 8, precoder_en: 1'b0, aborted: 1'b0});
    while (!rst_n) @(posedge clk);
    jobs.delete();
    repeat (5) @(posedge clk);

    drop_behind_inverse(0, 1);
    $display("[tb] abort behind an offered inverse: %0d channels received, %0d dropped",
             received_channels, dropped_channels);
    abort_mid_channel(2, 3);
    fill_buffer(2, 6000);
    $display("[tb] buffer fill: %0d channels received", received_channels);
    tag = 3;
    prec_ready_percent = 80;
    random_jobs(24, tag);
    $display("[tb] random jobs: %0d channels received, %0d dropped", received_channels,
             dropped_channels);
    full_carrier(tag);
    reset_in_traffic();

    repeat (200) @(posedge clk);
    if (busy_tag !== '0) error($sformatf("busy_tag %b at the end", busy_tag));
    if (tx.size() != 0 || gram_expect.size() != 0) error("link beats left at the end");
    if (keys.size() != 0) error("offered inverses without their channel at the end");
    if (u_dut.fifo_valid !== 1'b0) error("channel beats left in the tap at the end");
    $display("[tb] buffer full %0d cycles, link held %0d cycles, channel behind a later inverse %0d cycles",
             full_cycles, held_cycles, behind_cycles);
    if (full_cycles == 0 || held_cycles == 0 || behind_cycles == 0) error("a scenario was not reached");
    if (errors != 0) $fatal(1, "prec_tap: FAIL with %0d errors", errors);
    $display("prec_tap: PASS, %0d Gram beats, %0d channels to the precoder, %0d dropped", gram_beats,
             received_channels, dropped_channels);
    $finish;
  end

endmodule
