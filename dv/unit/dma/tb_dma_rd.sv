// Unit test of the DMA read manager on both data widths against the AXI memory model.
module tb_dma_rd;
  import kt_pkg::*;

  typedef logic [KtAddrW-1:0] addr_t;

  typedef struct {
    logic [KtTagW-1:0] tag;
    kt_code_e          code;
    logic [7:0]        detail;
    addr_t             addr;
    logic              fatal;
    longint unsigned   cycle;
  } event_t;

  localparam addr_t ChnBase = 40'h01_0000_0000;
  localparam addr_t SmpBase = 40'h02_0000_0000;
  localparam int RegionBytes = 1 << 20;

  logic clk;
  logic rst_n;
  logic [KtTimeoutW-1:0] timeout;

  kt_tb_clkrst #(
      .WATCHDOG_CYCLES(600_000)
  ) u_clkrst (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // LINKS
  kt_ctx_if ctx_link ();
  kt_rd_if #(.DataW(KtChnDataW)) chn_link ();
  kt_rd_if #(.DataW(KtSmpDataW)) smp_link ();
  kt_err_if chn_err ();
  kt_err_if smp_err ();
  logic [KtTags-1:0] chn_busy;
  logic [KtTags-1:0] smp_busy;
  logic [KtTags-1:0] abort;

  assign ctx_link.ctx   = '0;
  assign ctx_link.valid = '1;
  assign ctx_link.err   = '0;
  assign ctx_link.abort = abort;

  // AXI PORTS
  logic smp_arvalid, smp_arready, smp_rvalid, smp_rready, smp_rlast;
  logic [3:0] smp_arid, smp_rid, smp_arcache;
  logic [39:0] smp_araddr;
  logic [ 7:0] smp_arlen;
  logic [2:0] smp_arsize, smp_arprot;
  logic [1:0] smp_arburst, smp_rresp;
  logic [1023:0] smp_rdata;

  logic chn_arvalid, chn_arready, chn_rvalid, chn_rready, chn_rlast;
  logic [3:0] chn_arid, chn_rid, chn_arcache;
  logic [39:0] chn_araddr;
  logic [ 7:0] chn_arlen;
  logic [2:0] chn_arsize, chn_arprot;
  logic [1:0] chn_arburst, chn_rresp;
  logic [511:0] chn_rdata;

  // memory side of the channel port, where RLAST faults are injected
  logic [7:0] mem_chn_arlen;
  logic mem_chn_rlast;

  dma_rd_client #(
      .NAME ("chn"),
      .DataW(KtChnDataW)
  ) u_chn_client (
      .clk  (clk),
      .rst_n(rst_n),
      .link (chn_link.client),
      .abort(abort)
  );

  dma_rd_client #(
      .NAME ("smp"),
      .DataW(KtSmpDataW)
  ) u_smp_client (
      .clk  (clk),
      .rst_n(rst_n),
      .link (smp_link.client),
      .abort(abort)
  );

  kt_dma_rd #(
      .DataW(KtChnDataW)
  ) u_chn (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .timeout (timeout),
      .req     (chn_link.manager),
      .err     (chn_err.src),
      .busy_tag(chn_busy),
      .arvalid (chn_arvalid),
      .arready (chn_arready),
      .arid    (chn_arid),
      .araddr  (chn_araddr),
      .arlen   (chn_arlen),
      .arsize  (chn_arsize),
      .arburst (chn_arburst),
      .arcache (chn_arcache),
      .arprot  (chn_arprot),
      .rvalid  (chn_rvalid),
      .rready  (chn_rready),
      .rid     (chn_rid),
      .rdata   (chn_rdata),
      .rresp   (chn_rresp),
      .rlast   (chn_rlast)
  );

  kt_dma_rd #(
      .DataW(KtSmpDataW)
  ) u_smp (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .timeout (timeout),
      .req     (smp_link.manager),
      .err     (smp_err.src),
      .busy_tag(smp_busy),
      .arvalid (smp_arvalid),
      .arready (smp_arready),
      .arid    (smp_arid),
      .araddr  (smp_araddr),
      .arlen   (smp_arlen),
      .arsize  (smp_arsize),
      .arburst (smp_arburst),
      .arcache (smp_arcache),
      .arprot  (smp_arprot),
      .rvalid  (smp_rvalid),
      .rready  (smp_rready),
      .rid     (smp_rid),
      .rdata   (smp_rdata),
      .rresp   (smp_rresp),
      .rlast   (smp_rlast)
  );

  kt_tb_axi_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_arvalid(smp_arvalid),
      .smp_arready(smp_arready),
      .smp_arid   (smp_arid),
      .smp_araddr (smp_araddr),
      .smp_arlen  (smp_arlen),
      .smp_arsize (smp_arsize),
      .smp_arburst(smp_arburst),
      .smp_arcache(smp_arcache),
      .smp_arprot (smp_arprot),
      .smp_rvalid (smp_rvalid),
      .smp_rready (smp_rready),
      .smp_rid    (smp_rid),
      .smp_rdata  (smp_rdata),
      .smp_rresp  (smp_rresp),
      .smp_rlast  (smp_rlast),
      .chn_arvalid(chn_arvalid),
      .chn_arready(chn_arready),
      .chn_arid   (chn_arid),
      .chn_araddr (chn_araddr),
      .chn_arlen  (mem_chn_arlen),
      .chn_arsize (chn_arsize),
      .chn_arburst(chn_arburst),
      .chn_arcache(chn_arcache),
      .chn_arprot (chn_arprot),
      .chn_rvalid (chn_rvalid),
      .chn_rready (chn_rready),
      .chn_rid    (chn_rid),
      .chn_rdata  (chn_rdata),
      .chn_rresp  (chn_rresp),
      .chn_rlast  (mem_chn_rlast),
      .wr_awvalid (1'b0),
      .wr_awready (),
      .wr_awid    ('0),
      .wr_awaddr  ('0),
      .wr_awlen   ('0),
      .wr_awsize  ('0),
      .wr_awburst ('0),
      .wr_awcache ('0),
      .wr_awprot  ('0),
      .wr_wvalid  (1'b0),
      .wr_wready  (),
      .wr_wdata   ('0),
      .wr_wstrb   ('0),
      .wr_wlast   (1'b0),
      .wr_bvalid  (),
      .wr_bready  (1'b0),
      .wr_bid     (),
      .wr_bresp   ()
  );

  kt_tb_axi_rd_chk #(
      .NAME  ("smp"),
      .DATA_W(1024),
      .SIZE  (3'b111)
  ) u_smp_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(smp_arvalid),
      .arready(smp_arready),
      .arid   (smp_arid),
      .araddr (smp_araddr),
      .arlen  (smp_arlen),
      .arsize (smp_arsize),
      .arburst(smp_arburst),
      .arcache(smp_arcache),
      .arprot (smp_arprot),
      .rvalid (smp_rvalid),
      .rready (smp_rready),
      .rid    (smp_rid),
      .rdata  (smp_rdata),
      .rresp  (smp_rresp),
      .rlast  (smp_rlast)
  );

  kt_tb_axi_rd_chk #(
      .NAME  ("chn"),
      .DATA_W(512),
      .SIZE  (3'b110)
  ) u_chn_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(chn_arvalid),
      .arready(chn_arready),
      .arid   (chn_arid),
      .araddr (chn_araddr),
      .arlen  (mem_chn_arlen),
      .arsize (chn_arsize),
      .arburst(chn_arburst),
      .arcache(chn_arcache),
      .arprot (chn_arprot),
      .rvalid (chn_rvalid),
      .rready (chn_rready),
      .rid    (chn_rid),
      .rdata  (chn_rdata),
      .rresp  (chn_rresp),
      .rlast  (mem_chn_rlast)
  );

  // RLAST FAULTS
  // An early RLAST is made by asking the memory for fewer beats than the manager expects, and a
  // late one by asking for more. A missing RLAST is made by hiding the memory's RLAST from the
  // manager.
  addr_t early_addr = '1;
  addr_t missing_addr = '1;
  addr_t late_addr[2] = '{'1, '1};
  int unsigned early_cut = 3;
  int unsigned late_extra[2] = '{1, 4};
  logic missing_armed;
  logic [3:0] missing_id;

  always_comb begin
    mem_chn_arlen = chn_arlen;
    if (chn_araddr == early_addr) mem_chn_arlen = chn_arlen - 8'(early_cut);
    for (int i = 0; i < 2; i++)
    if (chn_araddr == late_addr[i]) mem_chn_arlen = chn_arlen + 8'(late_extra[i]);
  end
  assign chn_rlast = mem_chn_rlast && !(missing_armed && chn_rid == missing_id);

  always @(posedge clk) begin
    if (!rst_n) missing_armed <= 1'b0;
    else if (chn_arvalid && chn_arready && chn_araddr == missing_addr) begin
      missing_armed <= 1'b1;
      missing_id <= chn_arid;
    end else if (chn_rvalid && chn_rready && mem_chn_rlast && missing_armed && chn_rid == missing_id)
      missing_armed <= 1'b0;
  end

  // LATE RLAST MONITOR
  // After its final beat a late burst holds its ID until its RLAST. The cycles in between where
  // every ID is reserved and a request waits are those where a freed ID would be taken at once.
  logic [15:0] chn_reserved;  // from AR to the RLAST the manager sees
  bit late_open[2];
  logic [3:0] late_id[2];
  int unsigned late_len[2];
  int unsigned late_beats[2];
  longint unsigned late_held[2];
  longint unsigned late_blocked[2];
  int unsigned late_closed[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      chn_reserved <= '0;
      late_open   = '{default: 0};
      late_closed = '{default: 0};
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (late_open[i] && chn_arvalid && chn_arid == late_id[i])
          $fatal(1, "[tb] ARID %0d issued again before the RLAST of the late burst at %h",
                 late_id[i], late_addr[i]);
        if (late_open[i] && late_beats[i] > late_len[i]) begin
          late_held[i]++;
          if (&chn_reserved && chn_link.req_valid && !chn_link.req_ready) late_blocked[i]++;
        end
        if (late_open[i] && chn_rvalid && chn_rready && chn_rid == late_id[i]) begin
          late_beats[i]++;
          if (chn_rlast) begin
            if (late_beats[i] != late_len[i] + 1 + late_extra[i])
              $fatal(1, "[tb] late burst at %h ended after %0d beats, %0d sent", late_addr[i],
                     late_beats[i], late_len[i] + 1 + late_extra[i]);
            late_open[i] = 0;
            late_closed[i]++;
          end
        end
        if (chn_arvalid && chn_arready && chn_araddr == late_addr[i]) begin
          late_open[i] = 1;
          late_id[i] = chn_arid;
          late_len[i] = int'(chn_arlen);
          late_beats[i] = 0;
          late_held[i] = 0;
          late_blocked[i] = 0;
        end
      end
      for (int i = 0; i < 16; i++)
      if (chn_arvalid && chn_arready && chn_arid == 4'(i)) chn_reserved[i] <= 1'b1;
      else if (chn_rvalid && chn_rready && chn_rlast && chn_rid == 4'(i)) chn_reserved[i] <= 1'b0;
    end
  end

  // READ RATE AT THE PORTS
  // Index 0 is the sample port and index 1 the channel port, as in the memory model. The window
  // runs from a port's first beat to its last, so it holds neither the first latency nor a drain.
  // A cycle of the window that is neither a beat nor withheld by the memory is idle, and the
  // bursts outstanding then tell an exhausted ID pool from a late address.
  bit rate_on = 1'b0;
  longint unsigned port_beats[2];
  longint unsigned port_withheld[2];
  longint unsigned port_first[2];
  longint unsigned port_last[2];
  longint unsigned withheld_first[2];  // withheld cycles before the first beat
  longint unsigned withheld_last[2];  // withheld cycles up to the last beat
  longint unsigned idle_full[2];  // idle cycles with every ID outstanding
  longint unsigned idle_full_last[2];
  int unsigned port_open[2];  // bursts from AR to the beat with RLAST

  function automatic void rate_clear();
    port_beats = '{0, 0};
    port_withheld = '{0, 0};
    idle_full = '{0, 0};
    idle_full_last = '{0, 0};
  endfunction

  always @(posedge clk) begin
    logic [1:0] ar_taken, beat, last_beat, shown;
    ar_taken = {chn_arvalid && chn_arready, smp_arvalid && smp_arready};
    beat = {chn_rvalid && chn_rready, smp_rvalid && smp_rready};
    last_beat = beat & {chn_rlast, smp_rlast};
    shown = {chn_rvalid, smp_rvalid};
    if (!rst_n) port_open = '{0, 0};
    else begin
      for (int p = 0; p < 2; p++) begin
        if (rate_on) begin
          if (u_mem.rd_withheld_q[p] === 1'b1) port_withheld[p]++;
          else if (!shown[p] && port_open[p] == 16) idle_full[p]++;
          if (beat[p]) begin
            if (port_beats[p] == 0) begin
              port_first[p] = u_clkrst.cycle;
              withheld_first[p] = port_withheld[p];
              idle_full[p] = 0;
            end
            port_beats[p]++;
            port_last[p] = u_clkrst.cycle;
            withheld_last[p] = port_withheld[p];
            idle_full_last[p] = idle_full[p];
          end
        end
        port_open[p] = port_open[p] + int'(ar_taken[p]) - int'(last_beat[p]);
      end
    end
  end

  // ERROR EVENTS
  int unsigned err_ready_pct = 70;
  event_t chn_events[$];
  event_t smp_events[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      chn_err.ready <= 1'b0;
      smp_err.ready <= 1'b0;
    end else begin
      if (chn_err.valid && chn_err.ready)
        chn_events.push_back('{tag: chn_err.tag, code: chn_err.code, detail: chn_err.detail,
                             addr: chn_err.addr, fatal: chn_err.fatal, cycle: u_clkrst.cycle});
      if (smp_err.valid && smp_err.ready)
        smp_events.push_back('{tag: smp_err.tag, code: smp_err.code, detail: smp_err.detail,
                             addr: smp_err.addr, fatal: smp_err.fatal, cycle: u_clkrst.cycle});
      chn_err.ready <= $urandom_range(99) < err_ready_pct;
      smp_err.ready <= $urandom_range(99) < err_ready_pct;
    end
  end

  // ADDRESS MONITORS
  longint unsigned chn_ar_cycle[addr_t];  // AR handshake by address
  longint unsigned smp_ar_cycle[addr_t];
  logic smp_ar_open;  // an AR was offered and not yet accepted
  addr_t watch_lo = '1;
  addr_t watch_hi = '0;
  longint unsigned watch_after = '1;

  always @(posedge clk) begin
    if (!rst_n) smp_ar_open <= 1'b0;
    else begin
      if (chn_arvalid && chn_arready) chn_ar_cycle[chn_araddr] = u_clkrst.cycle;
      if (smp_arvalid && smp_arready) smp_ar_cycle[smp_araddr] = u_clkrst.cycle;
      if (smp_arvalid && !smp_ar_open && smp_araddr >= watch_lo && smp_araddr < watch_hi &&
          u_clkrst.cycle > watch_after)
        $fatal(1, "[tb] new burst at %h issued for an aborted job", smp_araddr);
      smp_ar_open <= smp_arvalid && !smp_arready;
    end
  end

  // BUSY FLAGS AGAINST OUTSTANDING BURSTS
  // While a burst is outstanding on a port, busy_tag must not be zero, and the bit of the burst's
  // tag must be set where one tag alone has posted a request covering the burst's address.
  bit busy_check = 1'b0;
  longint unsigned busy_checks = 0;
  bit chn_id_open[16];
  bit smp_id_open[16];
  int chn_id_tag[16];
  int smp_id_tag[16];

  function automatic int tag_of(input bit sample, input addr_t addr);
    int tag = -1;
    if (sample) begin
      foreach (u_smp_client.book[key])
        if (addr >= u_smp_client.book[key].addr &&
            addr < u_smp_client.book[key].addr + addr_t'(128 * u_smp_client.book[key].beats)) begin
          if (tag >= 0 && tag != int'(key.tag)) return -1;
          tag = int'(key.tag);
        end
    end else begin
      foreach (u_chn_client.book[key])
        if (addr >= u_chn_client.book[key].addr &&
            addr < u_chn_client.book[key].addr + addr_t'(64 * u_chn_client.book[key].beats)) begin
          if (tag >= 0 && tag != int'(key.tag)) return -1;
          tag = int'(key.tag);
        end
    end
    return tag;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      chn_id_open = '{default: 1'b0};
      smp_id_open = '{default: 1'b0};
    end else begin
      if (busy_check)
        for (int i = 0; i < 16; i++) begin
          if (chn_id_open[i]) begin
            busy_checks++;
            if (chn_busy == '0 || (chn_id_tag[i] >= 0 && !chn_busy[chn_id_tag[i]]))
              $fatal(1, "[tb] chn burst on ID %0d of tag %0d outstanding with busy_tag %b", i,
                     chn_id_tag[i], chn_busy);
          end
          if (smp_id_open[i]) begin
            busy_checks++;
            if (smp_busy == '0 || (smp_id_tag[i] >= 0 && !smp_busy[smp_id_tag[i]]))
              $fatal(1, "[tb] smp burst on ID %0d of tag %0d outstanding with busy_tag %b", i,
                     smp_id_tag[i], smp_busy);
          end
        end
      if (chn_rvalid && chn_rready && chn_rlast) chn_id_open[chn_rid] = 1'b0;
      if (smp_rvalid && smp_rready && smp_rlast) smp_id_open[smp_rid] = 1'b0;
      if (chn_arvalid && chn_arready) begin
        chn_id_open[chn_arid] = 1'b1;
        chn_id_tag[chn_arid]  = tag_of(1'b0, chn_araddr);
      end
      if (smp_arvalid && smp_arready) begin
        smp_id_open[smp_arid] = 1'b1;
        smp_id_tag[smp_arid]  = tag_of(1'b1, smp_araddr);
      end
    end
  end

  // HELPERS
  function automatic logic [511:0] line_at(input addr_t addr);
    logic [511:0] data;
    for (int w = 0; w < 8; w++) data[64*w+:64] = {24'h5A5A5A, addr + addr_t'(8 * w)};
    return data;
  endfunction

  function automatic void fill(input addr_t base, input int bytes);
    for (int offset = 0; offset < bytes; offset += 64)
    u_mem.write_line(base + addr_t'(offset), line_at(base + addr_t'(offset)));
  endfunction

  function automatic kt_rd_route_t route_of(input int key, input int tag, input kt_rd_dst_e dst);
    return
    '{
        tag: KtTagW'(tag),
        dst: dst,
        tile: KtRbW'(key / 16),
        row: 4'(key % 16),
        beat: 6'($urandom_range(63))
    }
    ;
  endfunction

  function automatic event_t ev(input int tag, input kt_code_e code, input int detail,
                                input addr_t addr, input bit fatal = 0);
    return
    '{tag: KtTagW'(tag), code: code, detail: 8'(detail), addr: addr, fatal: fatal, cycle: 0}
    ;
  endfunction

  function automatic void check_events(input string name, ref event_t got[$],
                                       input event_t want[$]);
    foreach (want[w]) begin
      int found = -1;
      foreach (got[g])
      if (found < 0 && got[g].fatal == want[w].fatal && got[g].code == want[w].code &&
            got[g].detail == want[w].detail && (want[w].fatal || (got[g].tag == want[w].tag &&
            got[g].addr == want[w].addr)))
        found = g;
      if (found < 0)
        $fatal(
            1,
            "[tb] %s: missing event code %0d detail %0d tag %0d addr %h fatal %0d",
            name,
            want[w].code,
            want[w].detail,
            want[w].tag,
            want[w].addr,
            want[w].fatal
        );
      got.delete(found);
    end
    if (got.size() != 0)
      $fatal(
          1,
          "[tb] %s: unexpected event code %0d detail %0d tag %0d addr %h fatal %0d",
          name,
          got[0].code,
          got[0].detail,
          got[0].tag,
          got[0].addr,
          got[0].fatal
      );
    $display("[tb] %s: %0d error events as expected", name, want.size());
  endfunction

  task automatic wait_done(input string name, input int limit = 100_000);
    int settle = 0;
    int waited = 0;
    while (settle < 40) begin
      @(posedge clk);
      if (u_chn_client.all_done() && u_smp_client.all_done() && chn_busy == '0 && smp_busy == '0)
        settle++;
      else settle = 0;
      if (++waited > limit)
        $fatal(
            1,
            "[tb] %s: not finished after %0d cycles (chn %0d beats, smp %0d beats so far)",
            name,
            limit,
            u_chn_client.beats_seen,
            u_smp_client.beats_seen
        );
    end
    u_chn_client.final_check();
    u_smp_client.final_check();
    $display("[tb] %s: chn %0d beats, smp %0d beats checked against memory", name,
             u_chn_client.beats_seen, u_smp_client.beats_seen);
  endtask

  // One beat per cycle less the withheld share, on the window of the port
  function automatic bit rate_met(input string name, input int p, output real rate);
    longint unsigned window = port_last[p] - port_first[p] + 1;
    longint unsigned withheld = withheld_last[p] - withheld_first[p];
    longint unsigned idle = window - port_beats[p] - withheld;
    rate = real'(port_beats[p]) / real'(window);
    $display("[tb] read rate %s: %0d beats in %0d cycles, %.3f beats/cycle, %0d withheld (%.3f), bound %.3f, %0d idle, %0d of them with 16 bursts outstanding",
             name, port_beats[p], window, rate, withheld, real'(withheld) / real'(window),
             1.0 - real'(withheld) / real'(window), idle, idle_full_last[p]);
    return port_beats[p] + withheld >= window;
  endfunction

  // SCENARIOS
  int key = 0;
  event_t want[$];
  event_t none[$];
  real chn_rate;
  real smp_rate;
  longint unsigned phase_start;

  initial begin
    timeout = 24'd4000;
    abort   = '0;
    fill(ChnBase, RegionBytes);
    fill(SmpBase, RegionBytes);
    u_clkrst.reset(16);

    busy_check = 1'b1;

    // THROUGHPUT
    // Tile-shaped rows, 48 beats of 64 bytes and 24 beats of 128 bytes, some across 4 KB.
    u_mem.set_read_port(0, 200, 10, 10, 1, 1);
    u_mem.set_read_port(1, 200, 10, 10, 1, 1);
    rate_clear();
    rate_on = 1'b1;
    for (int k = 0; k < 400; k++) begin
      u_chn_client.post(ChnBase + addr_t'((k * 3072 + (k % 5) * 64) % (RegionBytes - 8192)), 48,
                        route_of(key, k % 4, KT_DST_CHAN));
      u_smp_client.post(SmpBase + addr_t'((k * 3072 + (k % 3) * 128) % (RegionBytes - 8192)), 24,
                        route_of(key, k % 4, KT_DST_SMP));
      key++;
    end
    wait_done("throughput");
    rate_on = 1'b0;
    begin
      bit chn_met = rate_met("chn", 1, chn_rate);
      bit smp_met = rate_met("smp", 0, smp_rate);
      check_events("throughput", chn_events, none);
      check_events("throughput", smp_events, none);
      // the rate has a test of its own, so that a miss leaves the rest of dma_rd its verdict
      if ($test$plusargs("read_rate")) begin
        if (!chn_met || !smp_met)
          $fatal(1, "[tb] read rate below one beat per cycle less the withheld share: chn %.3f, smp %.3f",
                 chn_rate, smp_rate);
        $display("[tb] PASS dma_rd_rate: chn %.3f and smp %.3f beats/cycle", chn_rate, smp_rate);
        $finish;
      end
    end
    u_chn_client.clear();
    u_smp_client.clear();

    // LONG BURSTS UNDER A SHORT TIMEOUT
    // Sixteen interleaved 64-beat bursts each last longer than the timeout, but no burst
    // waits that long for a beat, so nothing times out.
    timeout = 24'd600;
    for (int k = 0; k < 48; k++) begin
      u_chn_client.post(ChnBase + addr_t'(k * 4096), 64, route_of(key, k % 4, KT_DST_CHAN));
      key++;
    end
    wait_done("long bursts");
    check_events("long bursts", chn_events, none);
    u_chn_client.clear();
    u_smp_client.clear();
    timeout = 24'd4000;

    // RANDOM LENGTHS
    u_mem.set_read_port(0, 40, 20, 20, 1, 1);
    u_mem.set_read_port(1, 25, 20, 20, 1, 1);
    u_chn_client.gap_pct = 30;
    u_smp_client.gap_pct = 30;
    for (int k = 0; k < 300; k++) begin
      automatic int beats = $urandom_range(256, 1);
      u_chn_client.post(ChnBase + addr_t'(64 * $urandom_range((RegionBytes - 256 * 64) / 64 - 1)),
                        beats, route_of(key, $urandom_range(3), kt_rd_dst_e'($urandom_range(3))));
      beats = $urandom_range(256, 1);
      u_smp_client.post(SmpBase + addr_t'(128 * $urandom_range((RegionBytes - 256 * 128) / 128 - 1
                        )), beats, route_of(key, $urandom_range(3), kt_rd_dst_e'($urandom_range(3))
                        ));
      key++;
    end
    wait_done("random lengths");
    busy_check = 1'b0;
    if (busy_checks == 0) $fatal(1, "[tb] busy_tag never checked against an outstanding burst");
    $display("[tb] busy_tag held for every outstanding burst, %0d ID-cycles checked", busy_checks);
    check_events("random lengths", chn_events, none);
    check_events("random lengths", smp_events, none);
    u_chn_client.clear();
    u_smp_client.clear();
    u_chn_client.gap_pct = 0;
    u_smp_client.gap_pct = 0;

    // SLVERR AND DECERR
    // The third request crosses 4 KB and only its second burst fails.
    u_mem.set_read_port(1, 60, 10, 10, 1, 1);
    u_mem.add_error_range(ChnBase + 40'hF_0000, ChnBase + 40'hF_03FF, 2'b10);
    u_mem.add_error_range(ChnBase + 40'hF_1000, ChnBase + 40'hF_13FF, 2'b11);
    u_mem.add_error_range(ChnBase + 40'hF_3000, ChnBase + 40'hF_33FF, 2'b10);
    for (int k = 0; k < 40; k++) begin
      u_chn_client.post(ChnBase + addr_t'(k * 3072), 48, route_of(key, k % 3, KT_DST_CHAN));
      key++;
      if (k == 10) begin
        u_chn_client.post(ChnBase + 40'hF_0000, 16, route_of(key++, 3, KT_DST_CHAN), 0);
        u_chn_client.post(ChnBase + 40'hF_1000, 16, route_of(key++, 2, KT_DST_DESC), 0);
        u_chn_client.post(ChnBase + 40'hF_2C00, 32, route_of(key++, 1, KT_DST_CHAN), 16);
      end
    end
    wait_done("slverr and decerr");
    want = {
      ev(3, KT_CODE_ABORTED, 1, ChnBase + 40'hF_0000),
      ev(2, KT_CODE_ABORTED, 2, ChnBase + 40'hF_1000),
      ev(1, KT_CODE_ABORTED, 1, ChnBase + 40'hF_3000)
    };
    check_events("slverr and decerr", chn_events, want);
    u_mem.clear_error_ranges();
    u_chn_client.clear();

    // RLAST LATE
    // Two bursts get RLAST one and four beats after their final beat, while 48-beat requests
    // keep every ID reserved.
    late_addr = '{ChnBase + 40'hF_7000, ChnBase + 40'hF_8000};
    phase_start = u_clkrst.cycle;
    for (int k = 0; k < 40; k++) begin
      u_chn_client.post(ChnBase + addr_t'(k * 3072), 48, route_of(key, k % 3, KT_DST_CHAN));
      key++;
      if (k == 12) u_chn_client.post(late_addr[0], 16, route_of(key++, 3, KT_DST_CHAN), 15);
      if (k == 20) u_chn_client.post(late_addr[1], 16, route_of(key++, 3, KT_DST_DESC), 15);
    end
    wait_done("rlast late");
    $display("[tb] rlast late: %0d cycles", u_clkrst.cycle - phase_start);
    for (int i = 0; i < 2; i++) begin
      if (late_closed[i] != 1 || late_open[i])
        $fatal(1, "[tb] late burst at %h not closed by its RLAST", late_addr[i]);
      if (late_blocked[i] == 0)
        $fatal(1, "[tb] late burst at %h: no cycle with every ID reserved and a request waiting",
               late_addr[i]);
      $display("[tb] rlast late: ID %0d held %0d cycles past the final beat until RLAST %0d beats later, %0d cycles with every ID reserved and a request waiting",
               late_id[i], late_held[i], late_extra[i], late_blocked[i]);
    end
    want = {
      ev(3, KT_CODE_SEQUENCE_ERROR, 2, late_addr[0]), ev(3, KT_CODE_SEQUENCE_ERROR, 2, late_addr[1])
    };
    check_events("rlast late", chn_events, want);
    late_addr = '{'1, '1};
    u_chn_client.clear();

    // RLAST EARLY AND MISSING
    early_addr   = ChnBase + 40'hF_4000;
    missing_addr = ChnBase + 40'hF_5000;
    for (int k = 0; k < 30; k++) begin
      u_chn_client.post(ChnBase + addr_t'(k * 3072), 48, route_of(key, k % 3, KT_DST_CHAN));
      key++;
      if (k == 7) begin
        u_chn_client.post(early_addr, 16, route_of(key++, 3, KT_DST_CHAN), 16 - early_cut - 1);
        u_chn_client.post(missing_addr, 16, route_of(key++, 3, KT_DST_SMP), 15);
      end
    end
    wait_done("rlast early and missing");
    want = {
      ev(3, KT_CODE_SEQUENCE_ERROR, 1, early_addr), ev(3, KT_CODE_SEQUENCE_ERROR, 2, missing_addr)
    };
    check_events("rlast early and missing", chn_events, want);
    early_addr   = '1;
    missing_addr = '1;
    u_chn_client.clear();

    // TIMEOUT AND LATE RESPONSE
    timeout = 24'd1500;
    begin
      automatic addr_t held = ChnBase + 40'hF_6000;
      automatic longint unsigned opens = u_clkrst.cycle + 6000;
      u_mem.withhold(held, held + 40'h3FF, opens);
      u_chn_client.post(held, 16, route_of(key++, 3, KT_DST_CHAN), 0);
      for (int k = 0; k < 60; k++) begin
        u_chn_client.post(ChnBase + addr_t'(k * 3072), 48, route_of(key, k % 3, KT_DST_CHAN));
        key++;
      end
      while (chn_events.size() == 0) @(posedge clk);
      if (!chn_ar_cycle.exists(held)) $fatal(1, "[tb] withheld burst never issued");
      if (chn_events[0].cycle < chn_ar_cycle[held] + 1500 || chn_events[0].cycle > chn_ar_cycle[held] + 1530)
        $fatal(
            1,
            "[tb] timeout event at cycle %0d for a burst accepted at %0d",
            chn_events[0].cycle,
            chn_ar_cycle[held]
        );
      repeat (4) @(posedge clk);
      if (chn_busy[3]) $fatal(1, "[tb] tag 3 still busy after its only burst timed out");
      if (u_clkrst.cycle >= opens) $fatal(1, "[tb] late response window missed");
      $display("[tb] timeout: event %0d cycles after AR, tag idle while the ID waits",
               chn_events[0].cycle - chn_ar_cycle[held]);
      while (u_clkrst.cycle <= opens + 400) @(posedge clk);
      for (int k = 0; k < 40; k++) begin
        u_chn_client.post(ChnBase + addr_t'(k * 3072 + 1024), 48, route_of(key, k % 4, KT_DST_CHAN
                          ));
        key++;
      end
      wait_done("timeout and late response");
      want = {ev(3, KT_CODE_ABORTED, 3, held)};
      check_events("timeout and late response", chn_events, want);
      u_mem.clear_withheld();
      u_chn_client.clear();
    end

    // ABORT
    // Tag 2 reads start, then the job is aborted. Its remaining beats and requests are dropped.
    timeout = 24'd4000;
    u_mem.set_read_port(0, 200, 10, 10, 1, 1);
    for (int k = 0; k < 60; k++) begin
      u_smp_client.post(SmpBase + 40'h8_0000 + addr_t'(k * 3072), 24, route_of(key++, 2, KT_DST_SMP
                        ), -2);
      u_smp_client.post(SmpBase + addr_t'(k * 3072), 24, route_of(key++, 1, KT_DST_SMP));
    end
    repeat (700) @(posedge clk);
    abort[2] <= 1'b1;
    watch_lo = SmpBase + 40'h8_0000;
    watch_hi = SmpBase + 40'h10_0000;
    watch_after = u_clkrst.cycle + 2;
    begin
      int early_beats;
      while (u_smp_client.post_q.size() != 0 || smp_busy[2]) @(posedge clk);
      early_beats = u_smp_client.delivered_for_tag(2);
      if (early_beats == 0 || early_beats >= 60 * 24)
        $fatal(1, "[tb] abort cut nothing: %0d of %0d tag 2 beats delivered", early_beats, 60 * 24);
      $display("[tb] abort: %0d of %0d tag 2 beats delivered before the abort", early_beats,
               60 * 24);
    end
    wait_done("abort");
    abort[2] <= 1'b0;
    watch_lo = '1;
    check_events("abort", smp_events, none);
    u_smp_client.clear();

    // ALL IDS TIMED OUT
    // Sixteen withheld bursts time out, then the port reports a fatal event.
    timeout = 24'd800;
    u_mem.set_read_port(0, 30, 10, 10, 1, 1);
    begin
      automatic addr_t held = SmpBase + 40'hE_0000;
      automatic longint unsigned opens = u_clkrst.cycle + 6000;
      u_mem.withhold(held, held + 40'h1_3FFF, opens);
      want = {};
      for (int k = 0; k < 20; k++) begin
        u_smp_client.post(held + addr_t'(k * 4096), 24, route_of(key++, 0, KT_DST_SMP),
                          (k < 16) ? 0 : -1);
        if (k < 16) want.push_back(ev(0, KT_CODE_ABORTED, 3, held + addr_t'(k * 4096)));
      end
      want.push_back(ev(0, KT_CODE_ABORTED, 3, '0, 1));
      while (smp_events.size() < 17) @(posedge clk);
      if (!smp_events[16].fatal) $fatal(1, "[tb] last event is not the fatal one");
      if (u_clkrst.cycle >= opens) $fatal(1, "[tb] fatal event only after the responses opened");
      $display("[tb] fatal event at cycle %0d, responses open at %0d", smp_events[16].cycle, opens);
      wait_done("all IDs timed out");
      check_events("all IDs timed out", smp_events, want);
      u_mem.clear_withheld();
      u_smp_client.clear();
    end

    $display("[tb] PASS dma_rd: chn %.3f and smp %.3f beats/cycle sustained, rate not checked", chn_rate, smp_rate);
    $finish;
  end

endmodule
