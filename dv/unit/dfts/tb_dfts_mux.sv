// Testbench of kt_dfts_mux with random sources, output stalls and a reset while a beat is held.
module tb_dfts_mux;
  import kt_pkg::*;

  localparam int WatchdogCycles = 200_000;
  localparam int PhaseBeats = 1500;

  typedef struct packed {
    logic [KtTagW-1:0]                tag;
    logic [KtScW-1:0]                 sc;
    logic [KtSymbolW-1:0]             symbol;
    logic                             job_last;
    logic                             transform;
    kt_re_lane_t [KtLanesPerBeat-1:0] lane;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) $fatal(1, "dfts_mux: cycle watchdog at %0d cycles", cycle);
  end

  kt_re_if pass_link ();
  kt_re_if sme_link ();
  kt_re_if out_link ();

  kt_dfts_mux u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .pass (pass_link.dst),
      .sme  (sme_link.dst),
      .out  (out_link.src)
  );

  task automatic error(string text);
    errors++;
    $display("[tb] ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "dfts_mux: too many errors");
  endtask

  function automatic beat_t random_beat(bit transform);
    beat_t beat;
    beat = '0;
    beat.tag = KtTagW'($urandom());
    beat.sc = KtScW'($urandom());
    beat.symbol = KtSymbolW'($urandom_range(0, KtSymbols - 1));
    beat.job_last = ($urandom_range(0, 49) == 0);
    beat.transform = transform;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      beat.lane[k].valid = 1'b1;
      beat.lane[k].layer = KtLayerW'($urandom());
      beat.lane[k].modulation = kt_mod_e'($urandom_range(0, 3));
      beat.lane[k].erase = 1'($urandom());
      beat.lane[k].x = $urandom();
      beat.lane[k].mu = KtMuW'($urandom());
      beat.lane[k].scale = KtScaleW'($urandom());
      beat.lane[k].shift = KtShiftW'($urandom());
    end
    return beat;
  endfunction

  function automatic beat_t out_beat();
    return '{
        tag: out_link.tag,
        sc: out_link.sc,
        symbol: out_link.symbol,
        job_last: out_link.job_last,
        transform: out_link.transform,
        lane: out_link.lane
    };
  endfunction

  // SOURCES
  // A source shows the head of its queue and holds it until taken. A reset takes the
  // shown beat away, as the real sources lose it in their own reset.
  beat_t pass_queue[$];
  beat_t sme_queue[$];
  beat_t pass_shown[$];
  beat_t sme_shown[$];
  int pass_percent = 0;
  int sme_percent = 0;
  int ready_percent = 100;

  task automatic drive_source(virtual kt_re_if link, ref beat_t queue[$], ref beat_t shown[$],
                              input int percent);
    logic  valid_next;
    beat_t beat_next;
    valid_next = link.valid;
    beat_next  = '{
        tag: link.tag,
        sc: link.sc,
        symbol: link.symbol,
        job_last: link.job_last,
        transform: link.transform,
        lane: link.lane
    };
    if (!rst_n) begin
      valid_next = 1'b0;
      shown.delete();
    end else begin
      if (link.valid && link.ready) valid_next = 1'b0;
      if (!valid_next && queue.size() != 0 && $urandom_range(0, 99) < percent) begin
        beat_next  = queue.pop_front();
        valid_next = 1'b1;
        shown.push_back(beat_next);
      end
    end
    link.valid <= valid_next;
    link.tag <= beat_next.tag;
    link.sc <= beat_next.sc;
    link.symbol <= beat_next.symbol;
    link.job_last <= beat_next.job_last;
    link.transform <= beat_next.transform;
    link.lane <= beat_next.lane;
  endtask

  always @(posedge clk) drive_source(pass_link, pass_queue, pass_shown, pass_percent);
  always @(posedge clk) drive_source(sme_link, sme_queue, sme_shown, sme_percent);

  always @(posedge clk) begin
    out_link.ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // OUTPUT MONITOR
  // Every output beat is the shown beat of the source its transform bit names, and a
  // transform beat waits for the SME only behind an SME beat that was already on the output.
  int pass_out = 0;
  int sme_out = 0;
  bit sme_on_output = 1'b0;
  bit out_waiting = 1'b0;  // the output beat of the last edge was not taken
  beat_t out_last;
  bit first_after_reset = 1'b0;
  bit first_is_pass = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sme_on_output <= 1'b0;
      out_waiting <= 1'b0;
    end else begin
      if (out_waiting && (!out_link.valid || out_beat() !== out_last)) begin
        error("output beat dropped or changed before it was taken");
      end
      if ($isunknown({out_link.valid, pass_link.ready, sme_link.ready})) begin
        error("handshake unknown");
      end
      if (out_link.valid && !pass_link.valid && !sme_link.valid) error("output beat without a source");
      if (pass_link.valid && out_link.ready && !pass_link.ready && !sme_on_output) begin
        error("transform beat passed over by an SME beat that was not on the output");
      end
      if (out_link.valid && out_link.ready) begin
        beat_t got;
        beat_t want;
        got = out_beat();
        if (got.transform) begin
          if (pass_shown.size() == 0) begin
            error("transform beat that the pass did not show");
          end else begin
            want = pass_shown.pop_front();
            if (got !== want) error($sformatf("transform beat %h, want %h", got, want));
            if (!pass_link.ready) error("transform beat taken without its ready");
            pass_out++;
          end
        end else begin
          if (sme_shown.size() == 0) begin
            error("SME beat that the SME did not show");
          end else begin
            want = sme_shown.pop_front();
            if (got !== want) error($sformatf("SME beat %h, want %h", got, want));
            if (!sme_link.ready) error("SME beat taken without its ready");
            sme_out++;
          end
        end
        if (first_after_reset) begin
          first_after_reset <= 1'b0;
          first_is_pass <= got.transform;
        end
      end
      sme_on_output <= out_link.valid && !out_link.ready && !out_link.transform;
      out_waiting <= out_link.valid && !out_link.ready;
      out_last <= out_beat();
    end
  end

  // SEQUENCE
  task automatic fill(int count);
    for (int n = 0; n < count; n++) begin
      pass_queue.push_back(random_beat(1'b1));
      sme_queue.push_back(random_beat(1'b0));
    end
  endtask

  task automatic drain();
    pass_percent  = 100;
    sme_percent   = 100;
    ready_percent = 100;
    while (pass_queue.size() != 0 || sme_queue.size() != 0 || pass_shown.size() != 0 ||
           sme_shown.size() != 0) begin
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic phase(string name, int pass_rate, int sme_rate, int ready_rate);
    int pass_start;
    int sme_start;
    pass_start = pass_out;
    sme_start = sme_out;
    fill(PhaseBeats);
    pass_percent  = pass_rate;
    sme_percent   = sme_rate;
    ready_percent = ready_rate;
    while (pass_queue.size() != 0 && sme_queue.size() != 0) @(posedge clk);
    drain();
    $display("[tb] %s: %0d transform and %0d SME beats", name, pass_out - pass_start, sme_out - sme_start);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    out_link.ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    phase("balanced", 50, 50, 70);
    phase("output mostly stalled", 60, 60, 25);
    phase("SME ahead", 15, 90, 50);
    phase("transform ahead", 90, 15, 50);
    phase("both always offered", 100, 100, 90);

    // An SME beat is held on the stalled output while a transform beat waits behind it.
    // Reset then drops the hold, so that the transform beat goes first when both return.
    ready_percent = 0;
    pass_percent = 0;
    sme_percent = 100;
    repeat (2) @(posedge clk);
    sme_queue.push_back(random_beat(1'b0));
    wait (sme_link.valid);
    @(posedge clk);
    pass_queue.push_back(random_beat(1'b1));
    pass_percent = 100;
    wait (pass_link.valid);
    repeat (3) @(posedge clk);
    if (pass_link.ready || !sme_link.valid) error("SME beat not held ahead of the transform beat");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    first_after_reset <= 1'b1;
    @(posedge clk);
    pass_queue.push_back(random_beat(1'b1));
    sme_queue.push_back(random_beat(1'b0));
    ready_percent = 100;
    drain();
    if (first_after_reset) error("no beat after the reset");
    else if (!first_is_pass) error("SME beat served first after the reset, the hold outlived it");

    phase("after reset", 50, 50, 70);

    if (errors != 0) $fatal(1, "tb_dfts_mux: FAIL with %0d errors", errors);
    $display("tb_dfts_mux: PASS, %0d transform and %0d SME beats", pass_out, sme_out);
    $finish;
  end

endmodule
