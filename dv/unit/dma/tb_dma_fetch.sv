// Unit test of tile fetch and the channel port arbiter at the request links.
module tb_dma_fetch;
  import kt_pkg::*;

  typedef logic [KtAddrW-1:0] addr_t;

  typedef struct {
    addr_t        addr;
    int           beats;
    kt_rd_route_t route;
  } read_t;

  typedef struct {
    int tag;
    int tile;
    bit last;
    bit upper;
  } tile_t;

  logic clk;
  logic rst_n;

  kt_tb_clkrst #(
      .WATCHDOG_CYCLES(200_000)
  ) u_clkrst (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kt_ctx_if ctx_link ();
  kt_job_if job_link ();
  kt_tile_if tile_link ();
  kt_rd_if #(.DataW(KtChnDataW)) desc_link ();
  kt_rd_if #(.DataW(KtChnDataW)) chn_tile_link ();
  kt_rd_if #(.DataW(KtChnDataW)) chn_link ();
  kt_rd_if #(.DataW(KtSmpDataW)) smp_link ();
  logic [KtTags-1:0] busy;

  kt_ctx_t ctx[KtTags];
  logic [KtTags-1:0] abort;

  always_comb begin
    for (int t = 0; t < KtTags; t++) ctx_link.ctx[t] = ctx[t];
  end
  assign ctx_link.valid = '1;
  assign ctx_link.err   = '0;
  assign ctx_link.abort = abort;

  kt_tile_fetch u_fetch (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .job     (job_link.dst),
      .tile    (tile_link.src),
      .chn_rd  (chn_tile_link.requester),
      .smp_rd  (smp_link.requester),
      .busy_tag(busy)
  );

  kt_rd_arb u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (desc_link.manager),
      .second(chn_tile_link.manager),
      .merged(chn_link.client)
  );

  // The DMA side returns nothing here, so the response links stay quiet.
  assign chn_link.rsp_valid = 1'b0;
  assign chn_link.rsp_data  = '0;
  assign chn_link.rsp_route = '0;

  // READY KNOBS
  int unsigned tile_ready_pct = 50;
  int unsigned chn_ready_pct = 60;
  int unsigned smp_ready_pct = 60;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_link.ready <= 1'b0;
      chn_link.req_ready <= 1'b0;
      smp_link.req_ready <= 1'b0;
    end else begin
      tile_link.ready <= $urandom_range(99) < tile_ready_pct;
      chn_link.req_ready <= $urandom_range(99) < chn_ready_pct;
      smp_link.req_ready <= $urandom_range(99) < smp_ready_pct;
    end
  end

  // JOB AND DESCRIPTOR DRIVERS
  int job_q[$];  // tags, with 4 added for a job without data
  int desc_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_link.valid <= 1'b0;
      desc_link.req_valid <= 1'b0;
    end else begin
      bit taken;
      taken = job_link.valid && job_link.ready;
      if (taken) void'(job_q.pop_front());
      if (!job_link.valid || taken) begin
        job_link.valid <= job_q.size() != 0;
        if (job_q.size() != 0) begin
          job_link.tag <= KtTagW'(job_q[0] % 4);
          job_link.no_data <= job_q[0] >= 4;
        end
      end

      taken = desc_link.req_valid && desc_link.req_ready;
      if (taken) desc_left--;
      if (!desc_link.req_valid || taken) begin
        desc_link.req_valid <= desc_left > 0;
        desc_link.req_addr  <= 40'h00_0040_0000 + addr_t'(256 * desc_left);
        desc_link.req_beats <= 9'd2;
        desc_link.req_route <= '{tag: 2'd0, dst: KT_DST_DESC, tile: '0, row: '0, beat: '0};
      end
    end
  end

  // MONITORS
  tile_t tiles[$];
  read_t chn_reads[$];
  read_t smp_reads[$];
  int desc_reads = 0;
  int tile_run = 0;  // channel tile grants in a row while a descriptor read waits
  int max_tile_run = 0;
  int open_tile[KtTags];  // announced tile whose reads may follow, -1 for none
  bit open_upper[KtTags];  // its second half announced
  longint unsigned abort_cycle = 64'hFFFF_FFFF;
  int late_chn = 0;  // tag 2 reads accepted after the abort
  int late_smp = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < KtTags; t++) open_tile[t] = -1;
    end else begin
      if (tile_link.valid && tile_link.ready) begin
        tiles.push_back('{tag: int'(tile_link.tag), tile: int'(tile_link.tile),
                        last: tile_link.last, upper: tile_link.upper});
        open_tile[tile_link.tag]  = int'(tile_link.tile);
        open_upper[tile_link.tag] = tile_link.upper;
      end
      if (chn_link.req_valid && chn_link.req_ready) begin
        if (chn_link.req_route.dst == KT_DST_DESC) begin
          desc_reads++;
          tile_run = 0;
        end else begin
          if (open_tile[chn_link.req_route.tag] != int'(chn_link.req_route.tile))
            $fatal(
                1, "[tb] channel read for tile %0d before its announcement", chn_link.req_route.tile
            );
          if ((chn_link.req_route.beat != 0) != open_upper[chn_link.req_route.tag])
            $fatal(
                1,
                "[tb] channel read from beat %0d of tile %0d outside the announced half",
                chn_link.req_route.beat,
                chn_link.req_route.tile
            );
          chn_reads.push_back('{addr: chn_link.req_addr, beats: int'(chn_link.req_beats),
                              route: chn_link.req_route});
          if (desc_link.req_valid) tile_run++;
          if (tile_run > max_tile_run) max_tile_run = tile_run;
        end
      end
      if (smp_link.req_valid && smp_link.req_ready) begin
        if (open_tile[smp_link.req_route.tag] != int'(smp_link.req_route.tile) ||
            open_upper[smp_link.req_route.tag])
          $fatal(
              1,
              "[tb] sample read for tile %0d outside the first announcement",
              smp_link.req_route.tile
          );
        smp_reads.push_back('{addr: smp_link.req_addr, beats: int'(smp_link.req_beats),
                            route: smp_link.req_route});
      end
      if (u_clkrst.cycle > abort_cycle + 1) begin
        if (chn_link.req_valid && chn_link.req_ready && chn_link.req_route.tag == 2 &&
            chn_link.req_route.dst == KT_DST_CHAN)
          late_chn++;
        if (smp_link.req_valid && smp_link.req_ready && smp_link.req_route.tag == 2) late_smp++;
      end
    end
  end

  a_merged_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    chn_link.req_valid && !chn_link.req_ready |=> chn_link.req_valid &&
      $stable(
      {chn_link.req_addr, chn_link.req_beats, chn_link.req_route}
  ))
  else $fatal(1, "[tb] merged request changed before it was accepted");

  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tile_link.valid && !tile_link.ready |=> tile_link.valid &&
      $stable(
      {tile_link.tag, tile_link.tile, tile_link.last, tile_link.upper}
  ))
  else $fatal(1, "[tb] tile announcement changed before it was accepted");

  a_smp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_link.req_valid && !smp_link.req_ready |=> smp_link.req_valid &&
      $stable(
      {smp_link.req_addr, smp_link.req_beats, smp_link.req_route}
  ))
  else $fatal(1, "[tb] sample request changed before it was accepted");

  // A read or announcement on a link is a token of its job.
  a_busy_tile :
  assert property (@(posedge clk) disable iff (!rst_n) tile_link.valid |-> busy[tile_link.tag])
  else $fatal(1, "[tb] tile announced while its tag is not busy");

  a_busy_chn :
  assert property (@(posedge clk) disable iff (!rst_n)
    chn_tile_link.req_valid |-> busy[chn_tile_link.req_route.tag])
  else $fatal(1, "[tb] channel read offered while its tag is not busy");

  a_busy_smp :
  assert property (@(posedge clk) disable iff (!rst_n) smp_link.req_valid |-> busy[smp_link.req_route.tag])
  else $fatal(1, "[tb] sample read offered while its tag is not busy");

  // EXPECTED SEQUENCE
  // A tile of 64 antennas above 8 layers is announced and read in two halves of 24 beats per
  // channel row, the sample rows with the first half.
  function automatic void check_announcement(input int tag, input int r, input bit upper);
    kt_ctx_t c = ctx[tag];
    tile_t   announced = tiles.pop_front();
    if (announced.tag != tag || announced.tile != r || announced.last != (r == int'(c.rb_count) - 1) ||
        announced.upper != upper)
      $fatal(
          1,
          "[tb] tile announcement tag %0d tile %0d last %0d upper %0d, expected tag %0d tile %0d upper %0d",
          announced.tag,
          announced.tile,
          announced.last,
          announced.upper,
          tag,
          r,
          upper
      );
  endfunction

  function automatic void check_channel_reads(input int tag, input int r, input int first_beat,
                                              input int beats);
    kt_ctx_t c = ctx[tag];
    int b = int'(c.antennas);
    for (int l = 0; l < int'(c.layers); l++) begin
      read_t read = chn_reads.pop_front();
      addr_t want = c.chn_addr + addr_t'(l) * addr_t'(c.chn_stride) + addr_t'(48 * b * r) +
          addr_t'(64 * first_beat);
      if (read.addr != want || read.beats != beats || read.route.tag != KtTagW'(tag) ||
          read.route.dst != KT_DST_CHAN || int'(read.route.tile) != r || int'(read.route.row) != l ||
          int'(read.route.beat) != first_beat)
        $fatal(
            1,
            "[tb] channel read %h beats %0d tile %0d row %0d beat %0d, expected %h beats %0d tile %0d row %0d beat %0d",
            read.addr,
            read.beats,
            read.route.tile,
            read.route.row,
            read.route.beat,
            want,
            beats,
            r,
            l,
            first_beat
        );
    end
  endfunction

  function automatic void check_job(input int tag, input int first_tile, input int tiles_seen);
    kt_ctx_t c = ctx[tag];
    int b = int'(c.antennas);
    bit split = b == 64 && int'(c.layers) > 8;
    for (int r = first_tile; r < first_tile + tiles_seen; r++) begin
      check_announcement(tag, r, 1'b0);
      check_channel_reads(tag, r, 0, split ? 3 * b / 8 : 3 * b / 4);
      for (int t = 0; t < KtSymbols; t++) begin
        read_t read = smp_reads.pop_front();
        addr_t want = c.smp_addr + addr_t'(t) * addr_t'(c.smp_stride) + addr_t'(48 * b * r);
        if (read.addr != want || read.beats != 3 * b / 8 || read.route.tag != KtTagW'(tag) ||
            read.route.dst != KT_DST_SMP || int'(read.route.tile) != r || int'(read.route.row) != t ||
            read.route.beat != 0)
          $fatal(
              1,
              "[tb] sample read %h beats %0d tile %0d row %0d, expected %h beats %0d tile %0d row %0d",
              read.addr,
              read.beats,
              read.route.tile,
              read.route.row,
              want,
              3 * b / 8,
              r,
              t
          );
      end
      if (split) begin
        check_announcement(tag, r, 1'b1);
        check_channel_reads(tag, r, 3 * b / 8, 3 * b / 8);
      end
    end
  endfunction

  function automatic kt_ctx_t job_ctx(input int antennas, input int layers, input int rbs,
                                      input addr_t base);
    kt_ctx_t c = '0;
    c.antennas = 7'(antennas);
    c.layers = 5'(layers);
    c.rb_count = KtRbW'(rbs);
    c.chn_addr = base;
    c.chn_stride = 32'(48 * antennas * 300 + 64 * $urandom_range(7));
    c.smp_addr = base + 40'h1_0000_0000;
    c.smp_stride = 32'(48 * antennas * 300 + 128 * $urandom_range(7));
    return c;
  endfunction

  task automatic wait_idle(input int limit = 50_000);
    int waited = 0;
    int settle = 0;
    while (settle < 20) begin
      @(posedge clk);
      if (job_q.size() == 0 && !job_link.valid && desc_left == 0 && !desc_link.req_valid && busy == '0)
        settle++;
      else settle = 0;
      if (++waited > limit) $fatal(1, "[tb] tile fetch did not finish within %0d cycles", limit);
    end
  endtask

  initial begin
    abort  = '0;
    ctx[0] = job_ctx(64, 8, 5, 40'h10_0000_0000);
    ctx[1] = job_ctx(16, 1, 3, 40'h20_0000_0000);
    ctx[2] = job_ctx(32, 16, 4, 40'h30_0000_0000);
    ctx[3] = job_ctx(64, 12, 3, 40'h40_0000_0000);
    u_clkrst.reset(16);

    // JOBS BACK TO BACK WITH DESCRIPTOR READS
    // The job with tag 1 and no data is skipped.
    desc_left = 40;
    job_q = {0, 5, 1, 2, 3};
    wait_idle();
    check_job(0, 0, 5);
    check_job(1, 0, 3);
    check_job(2, 0, 4);
    check_job(3, 0, 3);
    if (tiles.size() != 0 || chn_reads.size() != 0 || smp_reads.size() != 0)
      $fatal(
          1,
          "[tb] %0d tiles, %0d channel and %0d sample reads left over",
          tiles.size(),
          chn_reads.size(),
          smp_reads.size()
      );
    if (desc_reads != 40) $fatal(1, "[tb] %0d of 40 descriptor reads issued", desc_reads);
    if (max_tile_run > 1)
      $fatal(1, "[tb] %0d tile reads in a row while a descriptor read waited", max_tile_run);
    $display(
        "[tb] four jobs: tiles and reads in order, descriptor reads alternate with tile reads");

    // ABORT
    // The job with tag 2 is aborted after some tiles. The job behind it runs in full.
    ctx[2] = job_ctx(64, 16, 40, 40'h50_0000_0000);
    ctx[0] = job_ctx(32, 2, 2, 40'h60_0000_0000);
    job_q  = {2, 0};
    while (tiles.size() < 5) @(posedge clk);
    @(posedge clk);
    abort[2] <= 1'b1;
    abort_cycle = u_clkrst.cycle;
    while (busy[2]) @(posedge clk);
    begin
      automatic int cut = tiles.size();
      automatic int announced = 0;
      repeat (200) @(posedge clk);
      foreach (tiles[i]) if (tiles[i].tag == 2) announced++;
      if (announced >= 80) $fatal(1, "[tb] aborted job announced all its tiles");
      if (late_chn > 1 || late_smp > 1)
        $fatal(
            1, "[tb] %0d channel and %0d sample reads issued after the abort", late_chn, late_smp
        );
      // The reads of the last half announced may be cut short, so only the tiles before it are
      // checked in full.
      check_job(2, 0, (announced - 1) / 2);
      while (tiles.size() != 0 && tiles[0].tag == 2) void'(tiles.pop_front());
      while (chn_reads.size() != 0 && chn_reads[0].route.tag == 2) void'(chn_reads.pop_front());
      while (smp_reads.size() != 0 && smp_reads[0].route.tag == 2) void'(smp_reads.pop_front());
      wait_idle();
      check_job(0, 0, 2);
      $display(
          "[tb] abort: tag 2 stopped after %0d of 80 half tiles (%0d announced at the abort), next job complete",
          announced, cut);
    end
    abort[2] <= 1'b0;

    $display("[tb] PASS dma_fetch");
    $finish;
  end

endmodule
