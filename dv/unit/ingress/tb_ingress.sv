// Testbench of kt_ingress: tiles landing out of order and interleaved, in halves, bad beats, aborts.
// Testbench code drives inputs with blocking assignments at the falling edge,
// and its integer helpers use only their low bits.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

module tb_ingress;
  import kt_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KtTags-1:0] busy;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(
          1,
          "ingress: watchdog after %0d cycles, %0d beats expected, %0d and %0d beats unsent, busy %b",
          cycle, expected.size(), chan_pool.size(), smp_pool.size(), busy);
    end
  end

  kt_ctx_if ctx_link ();
  kt_tile_if tile_link ();
  kt_rd_if #(.DataW(KtChnDataW)) chn_link ();
  kt_rd_if #(.DataW(KtSmpDataW)) smp_link ();
  kt_sc_if sc_link ();
  kt_err_if err_link ();

  kt_ingress u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .tile    (tile_link.dst),
      .chn_rsp (chn_link.sink),
      .smp_rsp (smp_link.sink),
      .sc      (sc_link.src),
      .err     (err_link.src),
      .busy_tag(busy)
  );

  // TILE CONTENT
  typedef struct {
    int tag;
    int tile;
    bit last;
    int antennas;
    int layers;
    logic [15:0] h_i[16][12][64];
    logic [15:0] h_q[16][12][64];
    logic [15:0] y_i[12][12][64];
    logic [15:0] y_q[12][12][64];
  } tile_t;

  typedef struct {
    kt_rd_route_t route;
    logic [KtSmpDataW-1:0] data;
  } beat_t;

  typedef struct {
    kt_sc_flags_t flags;
    int pair;
    bit last;
    kt_iq16_t [1:0][KtMaxLayers-1:0] h;
    kt_iq16_t [1:0][KtSymbols-1:0] y;
  } sc_beat_t;

  beat_t chan_pool[$];
  beat_t smp_pool[$];
  sc_beat_t expected[$];
  int beats_checked = 0;
  int subcarriers_checked = 0;
  int errors_seen[KtTags];
  int ready_percent = 70;
  int gap_percent = 30;

  function automatic logic [15:0] pick_value(int profile);
    case (profile)
      0: return 16'($urandom());
      1: return 16'($urandom_range(63)) - 16'd32;
      2: begin
        case ($urandom_range(
            9
        ))
          0: return 16'h8000;
          1: return 16'h7fff;
          default: return 16'($urandom_range(2047)) - 16'd1024;
        endcase
      end
      default: return ($urandom_range(7) == 0) ? 16'($urandom_range(7)) : 16'd0;
    endcase
  endfunction

  task automatic make_tile(output tile_t t, input int tag, input int index, input bit last,
                           input int antennas, input int layers);
    int zero_layer = (layers > 1 && $urandom_range(1) == 0) ? $urandom_range(layers - 1) : -1;
    t.tag = tag;
    t.tile = index;
    t.last = last;
    t.antennas = antennas;
    t.layers = layers;
    for (int k = 0; k < 12; k++) begin
      int profile_h = $urandom_range(3);
      int profile_y = $urandom_range(3);
      for (int b = 0; b < 64; b++) begin
        for (int l = 0; l < 16; l++) begin
          t.h_i[l][k][b] = (l == zero_layer) ? 16'd0 : pick_value(profile_h);
          t.h_q[l][k][b] = (l == zero_layer) ? 16'd0 : pick_value(profile_h);
        end
        for (int s = 0; s < 12; s++) begin
          t.y_i[s][k][b] = pick_value(profile_y);
          t.y_q[s][k][b] = pick_value(profile_y);
        end
      end
    end
  endtask

  // beats of a tile in random order, each kept with the given chance. Part 1 is the first half
  // of the channel beats with every sample beat, part 2 the second half of the channel beats.
  task automatic queue_beats(input tile_t t, input int percent, input int part = 0);
    int per_sc_chan = t.antennas / 16;
    for (int l = 0; l < t.layers; l++) begin
      for (int beat = 0; beat < 12 * per_sc_chan; beat++) begin
        beat_t entry;
        if ((part == 1 && beat >= 6 * per_sc_chan) || (part == 2 && beat < 6 * per_sc_chan)) begin
          continue;
        end
        entry.route.tag = KtTagW'(t.tag);
        entry.route.dst = KT_DST_CHAN;
        entry.route.tile = KtRbW'(t.tile);
        entry.route.row = 4'(l);
        entry.route.beat = 6'(beat);
        entry.data = '0;
        for (int lane = 0; lane < 16; lane++) begin
          int k = beat / per_sc_chan;
          int b = (beat % per_sc_chan) * 16 + lane;
          entry.data[32*lane+:32] = {t.h_q[l][k][b], t.h_i[l][k][b]};
        end
        if ($urandom_range(99) < percent) begin
          chan_pool.insert($urandom_range(chan_pool.size()), entry);
        end
      end
    end
    for (int s = 0; s < 12 && part != 2; s++) begin
      for (int beat = 0; beat < 12 * t.antennas / 32; beat++) begin
        beat_t entry;
        entry.route.tag  = KtTagW'(t.tag);
        entry.route.dst  = KT_DST_SMP;
        entry.route.tile = KtRbW'(t.tile);
        entry.route.row  = 4'(s);
        entry.route.beat = 6'(beat);
        for (int lane = 0; lane < 32; lane++) begin
          int flat = beat * 32 + lane;
          int k = flat / t.antennas;
          int b = flat % t.antennas;
          entry.data[32*lane+:32] = {t.y_q[s][k][b], t.y_i[s][k][b]};
        end
        if ($urandom_range(99) < percent) begin
          smp_pool.insert($urandom_range(smp_pool.size()), entry);
        end
      end
    end
  endtask

  function automatic int nbits(int x);
    int count = 0;
    while (x > 0) begin
      x = x >> 1;
      count++;
    end
    return count;
  endfunction

  function automatic int fold16(logic [15:0] value);
    int v = int'($signed(value));
    return (v >= 0) ? v : -v - 1;
  endfunction

  function automatic bit clipped16(logic [15:0] value);
    return value == 16'h8000 || value == 16'h7fff;
  endfunction

  // expected beats straight from the ingress rules of the arithmetic note
  task automatic expect_tile(input tile_t t);
    for (int k = 0; k < 12; k++) begin
      int mag_h = 0;
      int mag_y = 0;
      int exp_h;
      int exp_y;
      kt_sc_flags_t flags;
      flags = '0;
      for (int l = 0; l < t.layers; l++) begin
        bit any = 1'b0;
        for (int b = 0; b < t.antennas; b++) begin
          mag_h |= fold16(t.h_i[l][k][b]) | fold16(t.h_q[l][k][b]);
          flags.clip_channel |= clipped16(t.h_i[l][k][b]) || clipped16(t.h_q[l][k][b]);
          any |= (t.h_i[l][k][b] != 0) || (t.h_q[l][k][b] != 0);
        end
        flags.zero_column[l] = !any;
      end
      for (int s = 0; s < 12; s++) begin
        for (int b = 0; b < t.antennas; b++) begin
          mag_y |= fold16(t.y_i[s][k][b]) | fold16(t.y_q[s][k][b]);
          flags.clip_sample[s] |= clipped16(t.y_i[s][k][b]) || clipped16(t.y_q[s][k][b]);
        end
      end
      exp_h = (mag_h == 0) ? 0 : 15 - nbits(mag_h);
      exp_y = (mag_y == 0) ? 0 : 15 - nbits(mag_y);
      flags.tag = KtTagW'(t.tag);
      flags.sc = KtScW'(12 * t.tile + k);
      flags.job_last = t.last && k == 11;
      flags.layers = 5'(t.layers);
      flags.exp_h = KtBfpExpW'(exp_h);
      flags.exp_y = KtBfpExpW'(exp_y);
      for (int p = 0; p < t.antennas / 2; p++) begin
        sc_beat_t beat;
        beat.flags = flags;
        beat.pair = p;
        beat.last = (p == t.antennas / 2 - 1);
        beat.h = '0;
        for (int a = 0; a < 2; a++) begin
          for (int l = 0; l < t.layers; l++) begin
            beat.h[a][l].i = t.h_i[l][k][2*p+a] << exp_h;
            beat.h[a][l].q = t.h_q[l][k][2*p+a] << exp_h;
          end
          for (int s = 0; s < 12; s++) begin
            beat.y[a][s].i = t.y_i[s][k][2*p+a] << exp_y;
            beat.y[a][s].q = t.y_q[s][k][2*p+a] << exp_y;
          end
        end
        expected.push_back(beat);
      end
    end
  endtask

  // DRIVERS
  // Every ready output of the ingress but the tile ready comes from
  // registers. Inputs change at the falling edge; the tile ready is read one
  // time step later, once it has settled on the new tag.
  always @(negedge clk) begin
    if (!rst_n) begin
      chn_link.rsp_valid = 1'b0;
      smp_link.rsp_valid = 1'b0;
      chn_link.rsp_route = '0;
      smp_link.rsp_route = '0;
      chn_link.rsp_data  = '0;
      smp_link.rsp_data  = '0;
    end else begin
      chn_link.rsp_valid = 1'b0;
      smp_link.rsp_valid = 1'b0;
      if (chan_pool.size() != 0 && $urandom_range(99) >= gap_percent) begin
        int index;
        index = $urandom_range(chan_pool.size() - 1);
        chn_link.rsp_valid = 1'b1;
        chn_link.rsp_route = chan_pool[index].route;
        chn_link.rsp_data = chan_pool[index].data[KtChnDataW-1:0];
        chan_pool.delete(index);
      end
      if (smp_pool.size() != 0 && $urandom_range(99) >= gap_percent) begin
        int index;
        index = $urandom_range(smp_pool.size() - 1);
        smp_link.rsp_valid = 1'b1;
        smp_link.rsp_route = smp_pool[index].route;
        smp_link.rsp_data = smp_pool[index].data;
        smp_pool.delete(index);
      end
    end
  end

  // beats with nowhere to land, each followed by the tag it must be reported for
  task automatic send_bad_chan(input kt_rd_route_t route);
    beat_t entry;
    entry.route = route;
    entry.data  = '0;
    chan_pool.push_front(entry);
  endtask



  task automatic announce(input int tag, input int index, input bit last, input bit upper = 1'b0);
    @(negedge clk);
    tile_link.valid = 1'b1;
    tile_link.tag   = KtTagW'(tag);
    tile_link.tile  = KtRbW'(index);
    tile_link.last  = last;
    tile_link.upper = upper;
    #1;
    while (!tile_link.ready) begin
      @(negedge clk);
      #1;
    end

    @(negedge clk);
    tile_link.valid = 1'b0;
  endtask

  // OUTPUT MONITORS
  longint first_beat_cycle[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      sc_link.ready  = 1'b0;
      err_link.ready = 1'b0;
    end else begin
      sc_link.ready  = $urandom_range(99) < ready_percent;
      err_link.ready = 1'($urandom_range(1));
      if (sc_link.valid && sc_link.ready) begin
        sc_beat_t want;
        if (expected.size() == 0) begin
          $fatal(1, "ingress: beat of tag %0d sc %0d with nothing expected", sc_link.flags.tag,
                 sc_link.flags.sc);
        end
        want = expected.pop_front();
        if (sc_link.flags !== want.flags) begin
          $fatal(1, "ingress: tag %0d sc %0d flags %h, expected %h", want.flags.tag, want.flags.sc,
                 sc_link.flags, want.flags);
        end
        if (int'(sc_link.pair) != want.pair || sc_link.last !== want.last) begin
          $fatal(1, "ingress: sc %0d pair %0d last %0b, expected pair %0d last %0b", want.flags.sc,
                 sc_link.pair, sc_link.last, want.pair, want.last);
        end
        if (sc_link.h !== want.h || sc_link.y !== want.y) begin
          $fatal(1, "ingress: tag %0d sc %0d pair %0d values differ", want.flags.tag,
                 want.flags.sc, want.pair);
        end
        beats_checked++;
        if (want.pair == 0) begin
          first_beat_cycle.push_back(cycle);
        end
        if (want.last) begin
          subcarriers_checked++;
        end
      end
      if (err_link.valid && err_link.ready) begin
        if (err_link.code !== KT_CODE_SEQUENCE_ERROR || err_link.detail !== KtDetailBadTile ||
            err_link.fatal !== 1'b0) begin
          $fatal(1, "ingress: error event code %0d detail %0d fatal %0b", err_link.code,
                 err_link.detail, err_link.fatal);
        end
        errors_seen[err_link.tag]++;
      end
    end
  end

  // TEST PROGRAM
  task automatic configure(input int tag, input int antennas, input int layers);
    ctx_link.ctx[tag] = '0;
    ctx_link.ctx[tag].antennas = 7'(antennas);
    ctx_link.ctx[tag].layers = 5'(layers);
    ctx_link.valid[tag] = 1'b1;
  endtask

  task automatic wait_drained();
    while (expected.size() != 0 || chan_pool.size() != 0 || smp_pool.size() != 0 || busy != '0 ||
           err_link.valid) begin
      @(negedge clk);
    end
  endtask

  tile_t tiles[6];

  initial begin
    ctx_link.ctx = '0;
    ctx_link.valid = '0;
    ctx_link.abort = '0;
    ctx_link.err = '0;
    tile_link.valid = 1'b0;
    tile_link.tag = '0;
    tile_link.tile = '0;
    tile_link.last = 1'b0;
    tile_link.upper = 1'b0;
    for (int tag = 0; tag < KtTags; tag++) begin
      errors_seen[tag] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // PHASE 1: three small tiles of two jobs interleaved, with bad beats
    configure(0, 32, 3);
    configure(1, 16, 2);
    make_tile(tiles[0], 0, 0, 1'b0, 32, 3);
    make_tile(tiles[1], 1, 0, 1'b1, 16, 2);
    make_tile(tiles[2], 0, 1, 1'b1, 32, 3);
    for (int index = 0; index < 3; index++) begin
      announce(tiles[index].tag, tiles[index].tile, tiles[index].last);
      expect_tile(tiles[index]);
      queue_beats(tiles[index], 100);
    end
    send_bad_chan('{tag: 2'd2, dst: KT_DST_CHAN, tile: 9'd7, row: 4'd0, beat: 6'd0});
    send_bad_chan('{tag: 2'd0, dst: KT_DST_CHAN, tile: 9'd0, row: 4'd5, beat: 6'd0});
    send_bad_chan('{tag: 2'd0, dst: KT_DST_CHAN, tile: 9'd1, row: 4'd0, beat: 6'd30});
    wait_drained();
    if (errors_seen[0] != 1 || errors_seen[1] != 0 || errors_seen[2] != 1 || errors_seen[3] != 0) begin
      $fatal(1, "ingress: error events per tag %0d %0d %0d %0d, expected 1 0 1 0", errors_seen[0],
             errors_seen[1], errors_seen[2], errors_seen[3]);
    end
    $display("ingress: phase 1 done, %0d subcarriers, bad beats reported once per tag",
             subcarriers_checked);

    // PHASE 2: tiles of 64 antennas above 8 layers, announced in halves of one channel bank each.
    // The first half must leave before the second half has landed, and a beat of the second half
    // ahead of its announcement is reported.
    configure(2, 64, 16);
    configure(3, 64, 11);
    make_tile(tiles[0], 2, 0, 1'b0, 64, 16);
    make_tile(tiles[1], 2, 1, 1'b1, 64, 16);
    make_tile(tiles[2], 3, 0, 1'b1, 64, 11);
    first_beat_cycle.delete();
    announce(2, 0, 1'b0);
    expect_tile(tiles[0]);
    queue_beats(tiles[0], 100, 1);
    while (first_beat_cycle.size() == 0 || chan_pool.size() != 0) begin
      @(negedge clk);
    end
    send_bad_chan('{tag: 2'd2, dst: KT_DST_CHAN, tile: 9'd0, row: 4'd3, beat: 6'd30});
    while (chan_pool.size() != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    announce(2, 0, 1'b0, 1'b1);
    queue_beats(tiles[0], 100, 2);
    announce(2, 1, 1'b1);
    if (first_beat_cycle.size() >= 6) begin
      $fatal(1, "ingress: first half of the next 16-layer tile waited for %0d subcarriers",
             first_beat_cycle.size());
    end
    expect_tile(tiles[1]);
    queue_beats(tiles[1], 100, 1);
    begin
      int sent_before;
      announce(2, 1, 1'b1, 1'b1);
      sent_before = first_beat_cycle.size();
      $display(
          "ingress: second half of the second 16-layer tile accepted after %0d of 12 subcarriers of the first were sent",
          sent_before);
      if (sent_before < 6 || sent_before == 12) begin
        $fatal(1, "ingress: second half accepted after %0d subcarriers, expected 6 to 11",
               sent_before);
      end
    end
    queue_beats(tiles[1], 100, 2);
    announce(3, 0, 1'b1);
    expect_tile(tiles[2]);
    queue_beats(tiles[2], 100, 1);
    announce(3, 0, 1'b1, 1'b1);
    queue_beats(tiles[2], 100, 2);
    wait_drained();
    if (errors_seen[2] != 2 || errors_seen[3] != 0) begin
      $fatal(1, "ingress: error events for tags 2 and 3 %0d %0d, expected 2 0", errors_seen[2],
             errors_seen[3]);
    end
    $display("ingress: phase 2 done, %0d subcarriers, early second-half beat reported",
             subcarriers_checked);

    // PHASE 3: an aborted tile among live ones
    configure(0, 32, 16);
    configure(1, 16, 1);
    make_tile(tiles[0], 1, 0, 1'b0, 16, 1);
    make_tile(tiles[1], 0, 0, 1'b1, 32, 16);
    announce(0, 0, 1'b1);
    expect_tile(tiles[1]);
    announce(1, 0, 1'b0);
    queue_beats(tiles[0], 50);
    queue_beats(tiles[1], 100);
    while (chan_pool.size() != 0 || smp_pool.size() != 0) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);
    ctx_link.abort[1] = 1'b1;
    wait_drained();
    ctx_link.abort[1] = 1'b0;

    // a two-bank tile aborted before its second half is announced, and one aborted after
    configure(1, 64, 12);
    make_tile(tiles[0], 1, 0, 1'b0, 64, 12);
    make_tile(tiles[1], 1, 1, 1'b1, 64, 12);
    announce(1, 0, 1'b0);
    queue_beats(tiles[0], 60, 1);
    while (chan_pool.size() != 0 || smp_pool.size() != 0) begin
      @(negedge clk);
    end
    ctx_link.abort[1] = 1'b1;
    announce(1, 0, 1'b0, 1'b1);
    wait_drained();
    ctx_link.abort[1] = 1'b0;
    announce(1, 1, 1'b1);
    queue_beats(tiles[1], 60, 1);
    announce(1, 1, 1'b1, 1'b1);
    queue_beats(tiles[1], 60, 2);
    while (chan_pool.size() != 0 || smp_pool.size() != 0) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);
    ctx_link.abort[1] = 1'b1;
    wait_drained();
    ctx_link.abort[1] = 1'b0;
    $display("ingress: phase 3 done, aborted tiles dropped and their space returned");

    // PHASE 4: stream rate at (64, 8) with three tiles in flight
    ready_percent = 100;
    gap_percent   = 0;
    configure(3, 64, 8);
    for (int index = 0; index < 3; index++) begin
      make_tile(tiles[index], 3, index, index == 2, 64, 8);
      announce(3, index, index == 2);
      expect_tile(tiles[index]);
      queue_beats(tiles[index], 100);
    end
    first_beat_cycle.delete();
    wait_drained();
    begin
      real interval;
      interval = real'(first_beat_cycle[35] - first_beat_cycle[12]) / 23.0;
      $display("ingress: (64, 8) stream, %0.2f cycles per subcarrier once the tiles have landed",
               interval);
      if (interval > 33.0) begin
        $fatal(1, "ingress: %0.2f cycles per subcarrier at (64, 8) is slower than the Gram array",
               interval);
      end
    end

    repeat (20) @(negedge clk);
    if (busy != '0) begin
      $fatal(1, "ingress: busy %b after the last tile", busy);
    end
    $display("ingress: PASS, %0d subcarriers and %0d beats matched", subcarriers_checked,
             beats_checked);
    $finish;
  end

endmodule
