// Unit test of the DMA write manager against the AXI memory model.
module tb_dma_wr;
  import kt_pkg::*;

  typedef logic [KtAddrW-1:0] addr_t;

  typedef struct {
    addr_t       addr;
    int          beats;
    int          tag;
    kt_wr_kind_e kind;
  } request_t;

  typedef struct {
    logic [KtWrDataW-1:0]   data;
    logic [KtWrDataW/8-1:0] strb;
    logic                   last;
  } beat_t;

  typedef struct {
    int          tag;
    kt_wr_kind_e kind;
    int          detail;
    addr_t       addr;
    int          beats;
  } done_t;

  typedef struct {
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
  } range_t;

  typedef struct {
    logic [KtTagW-1:0] tag;
    kt_code_e          code;
    logic [7:0]        detail;
    addr_t             addr;
    logic              fatal;
    longint unsigned   cycle;
  } event_t;

  localparam addr_t Base = 40'h03_0000_0000;

  logic clk;
  logic rst_n;
  logic [KtTimeoutW-1:0] timeout;

  kt_tb_clkrst #(
      .WATCHDOG_CYCLES(300_000)
  ) u_clkrst (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kt_wr_if wr_link ();
  kt_err_if wr_err ();

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic [3:0] awid, bid, awcache;
  logic [39:0] awaddr;
  logic [ 7:0] awlen;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst, bresp;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;

  kt_dma_wr u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .timeout(timeout),
      .req    (wr_link.manager),
      .err    (wr_err.src),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

  kt_tb_axi_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_arvalid(1'b0),
      .smp_arready(),
      .smp_arid   ('0),
      .smp_araddr ('0),
      .smp_arlen  ('0),
      .smp_arsize ('0),
      .smp_arburst('0),
      .smp_arcache('0),
      .smp_arprot ('0),
      .smp_rvalid (),
      .smp_rready (1'b0),
      .smp_rid    (),
      .smp_rdata  (),
      .smp_rresp  (),
      .smp_rlast  (),
      .chn_arvalid(1'b0),
      .chn_arready(),
      .chn_arid   ('0),
      .chn_araddr ('0),
      .chn_arlen  ('0),
      .chn_arsize ('0),
      .chn_arburst('0),
      .chn_arcache('0),
      .chn_arprot ('0),
      .chn_rvalid (),
      .chn_rready (1'b0),
      .chn_rid    (),
      .chn_rdata  (),
      .chn_rresp  (),
      .chn_rlast  (),
      .wr_awvalid (awvalid),
      .wr_awready (awready),
      .wr_awid    (awid),
      .wr_awaddr  (awaddr),
      .wr_awlen   (awlen),
      .wr_awsize  (awsize),
      .wr_awburst (awburst),
      .wr_awcache (awcache),
      .wr_awprot  (awprot),
      .wr_wvalid  (wvalid),
      .wr_wready  (wready),
      .wr_wdata   (wdata),
      .wr_wstrb   (wstrb),
      .wr_wlast   (wlast),
      .wr_bvalid  (bvalid),
      .wr_bready  (bready),
      .wr_bid     (bid),
      .wr_bresp   (bresp)
  );

  kt_tb_axi_wr_chk #(
      .NAME  ("wr"),
      .DATA_W(512),
      .SIZE  (3'b110)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

  // CLIENT
  int unsigned req_gap_pct = 0;
  int unsigned w_gap_pct = 0;
  request_t req_q[$];
  beat_t w_q[$];
  request_t posted[$];  // every request of the phase, for the memory check
  done_t want_done[$];
  range_t errors[$];
  logic [7:0] expect_byte[addr_t];
  longint unsigned w_beats = 0;
  longint unsigned first_w_cycle = 0;
  longint unsigned last_w_cycle = 0;
  longint unsigned last_done_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_link.req_valid <= 1'b0;
      wr_link.w_valid   <= 1'b0;
    end else begin
      bit taken;
      taken = wr_link.req_valid && wr_link.req_ready;
      if (taken) void'(req_q.pop_front());
      if (!wr_link.req_valid || taken) begin
        if (req_q.size() != 0 && $urandom_range(99) >= req_gap_pct) begin
          wr_link.req_valid <= 1'b1;
          wr_link.req_addr  <= req_q[0].addr;
          wr_link.req_beats <= KtBeatsW'(req_q[0].beats);
          wr_link.req_tag   <= KtTagW'(req_q[0].tag);
          wr_link.req_kind  <= req_q[0].kind;
        end else wr_link.req_valid <= 1'b0;
      end

      taken = wr_link.w_valid && wr_link.w_ready;
      if (taken) void'(w_q.pop_front());
      if (!wr_link.w_valid || taken) begin
        if (w_q.size() != 0 && $urandom_range(99) >= w_gap_pct) begin
          wr_link.w_valid <= 1'b1;
          wr_link.w_data  <= w_q[0].data;
          wr_link.w_strb  <= w_q[0].strb;
          wr_link.w_last  <= w_q[0].last;
        end else wr_link.w_valid <= 1'b0;
      end
    end
  end

  // AXI W RATE
  always @(posedge clk) begin
    if (rst_n && wvalid && wready) begin
      if (w_beats == 0) first_w_cycle = u_clkrst.cycle;
      last_w_cycle = u_clkrst.cycle;
      w_beats++;
    end
  end

  // COMPLETIONS
  // Failed requests of one tag and kind complete in the order their events are taken, so a
  // request whose event has been seen is matched first.
  always @(posedge clk) begin
    if (rst_n && wr_link.b_valid) begin
      automatic int found = -1;
      foreach (want_done[i])
      if (found < 0 && want_done[i].tag == int'(wr_link.b_tag) && want_done[i].kind == wr_link.b_kind &&
            want_done[i].detail == int'(wr_link.b_detail) && (want_done[i].detail == 0 ||
            want_done[i].kind == KT_WR_STATUS ||
            event_seen(want_done[i].tag, want_done[i].addr, want_done[i].beats)))
        found = i;
      foreach (want_done[i])
      if (found < 0 && want_done[i].tag == int'(wr_link.b_tag) && want_done[i].kind == wr_link.b_kind &&
            want_done[i].detail == int'(wr_link.b_detail))
        found = i;
      if (found < 0)
        $fatal(
            1,
            "[tb] unexpected completion tag %0d kind %0d detail %0d",
            wr_link.b_tag,
            wr_link.b_kind,
            wr_link.b_detail
        );
      // The job queue must hold the error before the request completes.
      if (want_done[found].detail != 0 && want_done[found].kind != KT_WR_STATUS && !event_seen(
              want_done[found].tag, want_done[found].addr, want_done[found].beats
          ))
        $fatal(
            1,
            "[tb] request at %h completed with detail %0d before its error event was accepted",
            want_done[found].addr,
            want_done[found].detail
        );
      want_done.delete(found);
      last_done_cycle = u_clkrst.cycle;
    end
  end

  // ERROR EVENTS
  int unsigned err_ready_pct = 70;
  event_t events[$];

  always @(posedge clk) begin
    if (!rst_n) wr_err.ready <= 1'b0;
    else begin
      if (wr_err.valid && wr_err.ready)
        events.push_back('{tag: wr_err.tag, code: wr_err.code, detail: wr_err.detail,
                         addr: wr_err.addr, fatal: wr_err.fatal, cycle: u_clkrst.cycle});
      wr_err.ready <= $urandom_range(99) < err_ready_pct;
    end
  end

  // BURST FAILURE TIMES
  // Each burst's wait is counted here from the AXI ports as doc/interface.rst defines it, so the
  // first failed burst of every tag is known without looking into the write manager. An error
  // response counts one cycle after its handshake, where the response enters the manager.
  typedef struct {
    addr_t       addr;
    int          beats;
    int          tag;
    kt_wr_kind_e kind;
  } split_t;

  typedef struct {
    longint unsigned seq;
    int              phase;
    addr_t           addr;
    int              tag;
    kt_wr_kind_e     kind;
    logic [3:0]      id;
    bit              aw_done;
    bit              w_done;
    bit              responded;
    longint unsigned resp_cycle;
    logic [1:0]      resp;
    int              wait_cycles;
    bit              failed;
    longint unsigned fail_cycle;
    int              detail;
  } burst_rec_t;

  split_t split_q[$];
  burst_rec_t bursts[$];
  longint unsigned burst_seq = 0;
  int phase_no = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      split_q.delete();
      bursts.delete();
    end else begin
      automatic longint unsigned now = u_clkrst.cycle;
      automatic int aw_at = -1;
      automatic int w_at = -1;
      foreach (bursts[i]) begin
        if (aw_at < 0 && !bursts[i].aw_done) aw_at = i;
        if (w_at < 0 && !bursts[i].w_done) w_at = i;
      end

      // new address
      if (awvalid && aw_at < 0) begin
        burst_rec_t b;
        if (split_q.size() == 0) $fatal(1, "[tb] AW %h with no request left to split", awaddr);
        b = '{seq: burst_seq++, phase: phase_no, addr: split_q[0].addr, tag: split_q[0].tag,
              kind: split_q[0].kind, id: awid, aw_done: 0, w_done: 0, responded: 0,
              resp_cycle: 0, resp: 2'b00, wait_cycles: 0, failed: 0, fail_cycle: 0, detail: 0};
        void'(split_q.pop_front());
        bursts.push_back(b);
        aw_at = bursts.size() - 1;
        if (w_at < 0) w_at = aw_at;
      end

      // waits and failures
      foreach (bursts[i]) begin
        automatic bit aw_taken = (i == aw_at) && awvalid && awready;
        automatic bit waiting;
        if (bursts[i].failed) continue;
        if (bursts[i].responded) begin
          if (now == bursts[i].resp_cycle + 1 && bursts[i].resp[1]) begin
            bursts[i].failed = 1;
            bursts[i].fail_cycle = now;
            bursts[i].detail = (bursts[i].resp == 2'b11) ? 2 : 1;
          end
          continue;
        end
        waiting = !aw_taken && (((i == aw_at) && awvalid && !awready) ||
                                (!bursts[i].w_done && wvalid && !wready) ||
                                (bursts[i].aw_done && bursts[i].w_done));
        bursts[i].wait_cycles = waiting ? bursts[i].wait_cycles + 1 : 0;
        if (bursts[i].wait_cycles == int'(timeout)) begin
          bursts[i].failed = 1;
          bursts[i].fail_cycle = now;
          bursts[i].detail = 3;
        end
      end

      // handshakes
      if (aw_at >= 0 && awvalid && awready) bursts[aw_at].aw_done = 1;
      if (w_at >= 0 && wvalid && wready && wlast) bursts[w_at].w_done = 1;
      if (bvalid && bready) begin
        automatic int found = -1;
        foreach (bursts[i])
        if (found < 0 && bursts[i].aw_done && !bursts[i].responded && bursts[i].id == bid)
          found = i;
        if (found >= 0) begin
          bursts[found].responded = 1;
          bursts[found].resp_cycle = now;
          bursts[found].resp = bresp;
        end
      end

      if (wr_link.req_valid && wr_link.req_ready) begin
        automatic addr_t addr = wr_link.req_addr;
        automatic int left = int'(wr_link.req_beats);
        while (left != 0) begin
          automatic int room = 64 - int'(addr[11:6]);
          automatic int beats = (left < room) ? left : room;
          split_q.push_back('{addr: addr, beats: beats, tag: int'(wr_link.req_tag),
                              kind: wr_link.req_kind});
          addr += addr_t'(64 * beats);
          left -= beats;
        end
      end
    end
  end

  // The first event of every tag must name the tag's first failed burst, the one that failed
  // first and of those failing in one cycle the one issued first. Status writes post no event.
  function automatic void check_first_failed(input string name);
    int tags[int];
    foreach (bursts[i])
    if (bursts[i].phase == phase_no && bursts[i].failed && bursts[i].kind != KT_WR_STATUS)
      tags[bursts[i].tag] = 1;
    foreach (tags[t]) begin
      int first = -1;
      int worst = 0;
      int reported = -1;
      int reported_worst = 0;
      foreach (bursts[i])
      if (bursts[i].phase == phase_no && bursts[i].failed && bursts[i].kind != KT_WR_STATUS &&
          bursts[i].tag == t) begin
        if (first < 0 || bursts[i].fail_cycle < bursts[first].fail_cycle ||
            (bursts[i].fail_cycle == bursts[first].fail_cycle && bursts[i].seq < bursts[first].seq))
          first = i;
        if (bursts[i].detail > worst) worst = bursts[i].detail;
      end
      foreach (events[g])
      if (!events[g].fatal && int'(events[g].tag) == t) begin
        if (reported < 0) reported = g;
        if (int'(events[g].detail) > reported_worst) reported_worst = int'(events[g].detail);
      end
      if (reported < 0)
        $fatal(1, "[tb] %s: tag %0d has failed bursts and no event", name, t);
      if (events[reported].addr != bursts[first].addr)
        $fatal(
            1,
            "[tb] %s: tag %0d first event names %h, the first failed burst is %h (burst %0d, cycle %0d)",
            name,
            t,
            events[reported].addr,
            bursts[first].addr,
            bursts[first].seq,
            bursts[first].fail_cycle
        );
      if (reported_worst != worst)
        $fatal(1, "[tb] %s: tag %0d largest event detail %0d, largest failure %0d", name, t,
               reported_worst, worst);
      $display("[tb] %s: tag %0d first failed burst %h at cycle %0d, largest detail %0d", name, t,
               bursts[first].addr, bursts[first].fail_cycle, worst);
    end
  endfunction

  function automatic burst_rec_t burst_at(input addr_t addr);
    burst_rec_t missing;
    foreach (bursts[i]) if (bursts[i].phase == phase_no && bursts[i].addr == addr) return bursts[i];
    $fatal(1, "[tb] no burst at %h in this phase", addr);
    return missing;
  endfunction

  // HELPERS
  function automatic bit event_seen(input int tag, input addr_t addr, input int beats);
    foreach (events[i])
    if (!events[i].fatal && int'(events[i].tag) == tag && events[i].addr >= addr &&
          events[i].addr < addr + addr_t'(64 * beats))
      return 1;
    return 0;
  endfunction

  function automatic bit burst_fails(input request_t request, input addr_t beat_addr);
    addr_t page = beat_addr & ~addr_t'(4095);
    addr_t lo = (request.addr > page) ? request.addr : page;
    addr_t end_addr = request.addr + addr_t'(request.beats * 64);
    addr_t hi = ((end_addr < page + 4096) ? end_addr : page + 4096) - 1;
    foreach (errors[i]) if (!(hi < errors[i].lo || errors[i].hi < lo)) return 1;
    return 0;
  endfunction

  function automatic int resp_detail(input request_t request, input addr_t beat_addr);
    addr_t page = beat_addr & ~addr_t'(4095);
    addr_t lo = (request.addr > page) ? request.addr : page;
    addr_t end_addr = request.addr + addr_t'(request.beats * 64);
    addr_t hi = ((end_addr < page + 4096) ? end_addr : page + 4096) - 1;
    foreach (errors[i])
    if (!(hi < errors[i].lo || errors[i].hi < lo)) return (errors[i].resp == 2'b11) ? 2 : 1;
    return 0;
  endfunction

  // Post one request with random data and strobes. detail -1 takes the worst response of its bursts.
  function automatic void post(input addr_t addr, input int beats, input int tag,
                               input kt_wr_kind_e kind, input int detail = -1);
    request_t request = '{addr: addr, beats: beats, tag: tag, kind: kind};
    int worst = 0;
    for (int b = 0; b < beats; b++) begin
      beat_t beat;
      addr_t beat_addr = addr + addr_t'(64 * b);
      for (int w = 0; w < 16; w++) beat.data[32*w+:32] = $urandom();
      beat.strb = ($urandom_range(99) < 60) ? '1 : {$urandom(), $urandom()};
      beat.last = b == beats - 1;
      w_q.push_back(beat);
      if (resp_detail(request, beat_addr) > worst) worst = resp_detail(request, beat_addr);
      if (!burst_fails(request, beat_addr))
        for (int j = 0; j < 64; j++)
        if (beat.strb[j]) expect_byte[beat_addr+addr_t'(j)] = beat.data[8*j+:8];
    end
    req_q.push_back(request);
    posted.push_back(request);
    want_done.push_back('{tag: tag, kind: kind, detail: (detail < 0) ? worst : detail,
                        addr: addr, beats: beats});
  endfunction

  // Every strobed byte of a healthy burst is written once with its data, and no other byte is.
  function automatic void check_memory(input string name);
    longint unsigned checked = 0;
    foreach (posted[r])
    for (int b = 0; b < posted[r].beats; b++) begin
      addr_t beat_addr = posted[r].addr + addr_t'(64 * b);
      if (burst_fails(posted[r], beat_addr)) continue;
      for (int j = 0; j < 64; j++) begin
        addr_t a = beat_addr + addr_t'(j);
        if (expect_byte.exists(a)) begin
          if (u_mem.read_byte(a) !== expect_byte[a] || u_mem.write_count(a) != 1)
            $fatal(
                1,
                "[tb] %s: byte %h holds %h written %0d times, expected %h once",
                name,
                a,
                u_mem.read_byte(
                    a
                ),
                u_mem.write_count(
                    a
                ),
                expect_byte[a]
            );
          checked++;
        end else if (u_mem.write_count(a) != 0)
          $fatal(1, "[tb] %s: byte %h outside the strobes was written", name, a);
      end
    end
    $display("[tb] %s: %0d requests, %0d strobed bytes checked in memory", name, posted.size(),
             checked);
  endfunction

  function automatic void add_error(input addr_t lo, input addr_t hi, input logic [1:0] resp);
    errors.push_back('{lo: lo, hi: hi, resp: resp});
    u_mem.add_error_range(lo, hi, resp);
  endfunction

  function automatic event_t ev(input int tag, input int detail, input addr_t addr,
                                input bit fatal = 0);
    return
    '{
        tag: KtTagW'(tag),
        code: KT_CODE_WRITE_ERROR,
        detail: 8'(detail),
        addr: addr,
        fatal: fatal,
        cycle: 0
    }
    ;
  endfunction

  function automatic void check_events(input string name, input event_t want[$]);
    foreach (want[w]) begin
      int found = -1;
      foreach (events[g])
      if (found < 0 && events[g].fatal == want[w].fatal && events[g].code == want[w].code &&
            events[g].detail == want[w].detail && (want[w].fatal || (events[g].tag == want[w].tag &&
            events[g].addr == want[w].addr)))
        found = g;
      if (found < 0)
        $fatal(
            1,
            "[tb] %s: missing event detail %0d tag %0d addr %h fatal %0d",
            name,
            want[w].detail,
            want[w].tag,
            want[w].addr,
            want[w].fatal
        );
      events.delete(found);
    end
    if (events.size() != 0)
      $fatal(
          1,
          "[tb] %s: unexpected event detail %0d tag %0d addr %h fatal %0d",
          name,
          events[0].detail,
          events[0].tag,
          events[0].addr,
          events[0].fatal
      );
    $display("[tb] %s: %0d error events as expected", name, want.size());
  endfunction

  function automatic void check_failures(input string name, input event_t want[$]);
    check_first_failed(name);
    check_events(name, want);
  endfunction

  // planted faults off, error link back to its default pace
  function automatic void clear_faults();
    u_mem.clear_withheld();
    u_mem.clear_error_ranges();
    errors.delete();
    err_ready_pct = 70;
  endfunction

  task automatic wait_done(input string name, input int limit = 100_000);
    int settle = 0;
    int waited = 0;
    while (settle < 40) begin
      @(posedge clk);
      if (req_q.size() == 0 && w_q.size() == 0 && want_done.size() == 0) settle++;
      else settle = 0;
      if (++waited > limit)
        $fatal(
            1,
            "[tb] %s: not finished after %0d cycles, %0d completions missing",
            name,
            limit,
            want_done.size()
        );
    end
    check_memory(name);
  endtask

  function automatic void new_phase();
    posted.delete();
    w_beats = 0;
    phase_no++;
    for (int i = bursts.size() - 1; i >= 0; i--) if (bursts[i].responded) bursts.delete(i);
  endfunction

  // SCENARIOS
  addr_t next_addr = Base;
  event_t want[$];
  event_t none[$];
  real w_rate;

  function automatic addr_t take(input int beats, input int skip = 0);
    addr_t addr = next_addr + addr_t'(64 * skip);
    next_addr = addr + addr_t'(64 * beats + 64 * $urandom_range(3));
    return addr;
  endfunction

  initial begin
    timeout = 24'd4000;
    u_clkrst.reset(16);

    // THROUGHPUT
    // LLR-sized runs with write responses 200 cycles after the last beat.
    new_phase();
    u_mem.set_write_port(200, 10, 10, 0, 1);
    for (int k = 0; k < 200; k++) post(take(16), 16, k % 4, KT_WR_LLR);
    wait_done("throughput");
    w_rate = real'(w_beats) / real'(last_w_cycle - first_w_cycle + 1);
    $display(
        "[tb] throughput at 200-cycle response latency, 10%% AW and W withheld: %.3f W beats/cycle",
        w_rate);
    check_events("throughput", none);

    // RANDOM LENGTHS AND 4 KB SPLITS
    new_phase();
    u_mem.set_write_port(30, 20, 20, 20, 1);
    req_gap_pct = 20;
    w_gap_pct   = 20;
    for (int k = 0; k < 300; k++) begin
      automatic int beats = $urandom_range(256, 1);
      post(take(beats), beats, $urandom_range(3), kt_wr_kind_e'($urandom_range(3)));
    end
    post(take(256, 64 - 5), 256, 1, KT_WR_SCRATCH);
    wait_done("random lengths");
    check_events("random lengths", none);
    req_gap_pct = 0;
    w_gap_pct   = 0;

    // W AHEAD OF AW
    // The memory takes the data of a burst before its address and withholds AWREADY on most
    // cycles. Requests are sparse, so the memory holds no earlier burst whose data is still due,
    // and W beats are taken while their AW waits.
    new_phase();
    u_mem.w_early = 1;
    u_mem.set_write_port(30, 90, 0, 10, 1);
    req_gap_pct = 95;
    begin
      automatic longint unsigned early_before = u_mem.early_beats;
      for (int k = 0; k < 100; k++) begin
        automatic int beats = $urandom_range(16, 2);
        post(take(beats), beats, k % 4, KT_WR_LLR);
      end
      wait_done("W ahead of AW");
      check_events("W ahead of AW", none);
      if (u_mem.early_beats == early_before)
        $fatal(1, "[tb] W ahead of AW: no W beat was taken before its address");
      $display("[tb] W ahead of AW: %0d beats taken before their address",
               u_mem.early_beats - early_before);
    end
    u_mem.w_early = 0;
    req_gap_pct = 0;

    // WRITE ERRORS
    // Responses return in order, and the two four-burst requests fail in opposite orders, so
    // the worst detail is kept whichever comes first. The error link is mostly stalled.
    new_phase();
    u_mem.set_write_port(20, 10, 10, 10, 0);
    err_ready_pct = 15;
    begin
      automatic addr_t first;
      automatic addr_t second;
      automatic addr_t single;
      automatic addr_t status;
      for (int k = 0; k < 20; k++) post(take(24), 24, 0, KT_WR_LLR);
      next_addr = (next_addr | addr_t'(4095)) + 1;
      first = take(160, 64 - 16);
      next_addr = (next_addr | addr_t'(4095)) + 1;
      second = take(160, 64 - 16);
      single = take(8);
      status = take(2);
      add_error(first + 40'h400, first + 40'h440, 2'b11);
      add_error(first + 40'h1400, first + 40'h1400, 2'b10);
      add_error(second + 40'h400, second + 40'h400, 2'b10);
      add_error(second + 40'h1400, second + 40'h1400, 2'b11);
      add_error(single, single, 2'b11);
      add_error(status, status, 2'b10);
      post(first, 160, 1, KT_WR_LLR);
      post(second, 160, 1, KT_WR_SCRATCH);
      post(single, 8, 2, KT_WR_FAULT);
      post(status, 2, 3, KT_WR_STATUS);
      for (int k = 0; k < 20; k++) post(take(24), 24, 0, KT_WR_LLR);
      wait_done("write errors");
      want = {
        ev(1, 2, first + 40'h400),
        ev(1, 1, first + 40'h1400),
        ev(1, 1, second + 40'h400),
        ev(1, 2, second + 40'h1400),
        ev(2, 2, single)
      };
      check_failures("write errors", want);
      u_mem.clear_error_ranges();
      errors.delete();
      err_ready_pct = 70;
    end

    // RESPONSE TIMEOUT AND LATE RESPONSES
    new_phase();
    timeout = 24'd1000;
    u_mem.set_write_port(3000, 0, 0, 0, 1);
    begin
      automatic addr_t multi;
      automatic addr_t status;
      next_addr = (next_addr | addr_t'(4095)) + 1;
      multi = take(80, 64 - 16);
      status = take(2);
      post(multi, 80, 2, KT_WR_LLR, 3);
      post(status, 2, 2, KT_WR_STATUS, 3);
      while (want_done.size() != 0) @(posedge clk);
      if (u_mem.bq.size() != 3)
        $fatal(1, "[tb] completions did not come before the late responses");
      $display("[tb] timeout: both requests completed at cycle %0d with the responses still held",
               last_done_cycle);
      want = {ev(2, 3, multi), ev(2, 3, (multi | addr_t'(4095)) + 1)};
      check_failures("response timeout", want);
      while (u_mem.bq.size() != 0 || u_mem.awq.size() != 0) @(posedge clk);
      u_mem.set_write_port(10, 10, 10, 10, 1);
      for (int k = 0; k < 60; k++) post(take(20), 20, k % 4, KT_WR_LLR);
      wait_done("response timeout and late responses");
      check_events("response timeout and late responses", none);
    end

    // HELD W BEAT
    // WREADY is held on the first beat of one burst while the addresses of the bursts behind it
    // are taken. Long bursts ahead free IDs 0 to 3 before the held data comes up, so bursts
    // behind the held one take lower IDs and time out in the same cycle. The first event must
    // name the held burst, because the job keeps the address of its first event.
    new_phase();
    timeout = 24'd600;
    u_mem.set_write_port(4, 0, 0, 0, 0);
    err_ready_pct = 100;
    want = {};
    begin
      automatic addr_t held;
      for (int k = 0; k < 20; k++) begin
        automatic int beats = (k < 6) ? 16 : 4;
        automatic addr_t addr;
        next_addr = (next_addr | addr_t'(4095)) + 1;
        addr = take(beats);
        if (k == 14) held = addr;
        post(addr, beats, 1, KT_WR_LLR, (k >= 14) ? 3 : 0);
        if (k >= 14) want.push_back(ev(1, 3, addr));
      end
      u_mem.withhold_write(1, held, held + 63, 0);
      while (u_mem.write_hold_age(1) < 2 * 600) @(posedge clk);
      u_mem.release_writes(1, u_mem.cycle);
      while (u_mem.bq.size() != 0 || u_mem.awq.size() != 0) @(posedge clk);
      wait_done("held W beat");
      if (events.size() == 0 || events[0].addr != held)
        $fatal(1, "[tb] held W beat: first event names %h, not the held burst %h",
               (events.size() == 0) ? addr_t'(0) : events[0].addr, held);
      check_failures("held W beat", want);
      u_mem.clear_withheld();
      err_ready_pct = 70;
    end

    // FIRST FAILURE ORDER
    // The error link is stalled, so the events of tag 0 wait while the bursts of tag 1 fail out
    // of issue order: the third burst gets DECERR, the second SLVERR one cycle later, and the
    // first times out long after. Tag 1 must report the third. Tag 2 then holds the first beat
    // of a burst behind nine long ones, so it and the two bursts behind it expire in one cycle,
    // and the held one is reported. The IDs run out before the two behind it are issued, so
    // these take lower IDs freed by the long bursts.
    new_phase();
    timeout = 24'd300;
    u_mem.set_write_port(4, 0, 0, 0, 1);
    err_ready_pct = 0;
    want = {};
    begin
      automatic addr_t older[3];
      automatic addr_t late_first;
      automatic addr_t second;
      automatic addr_t third;
      automatic addr_t tie[3];
      automatic burst_rec_t b[3];
      automatic longint unsigned start = u_mem.cycle;
      for (int k = 0; k < 3; k++) begin
        next_addr = (next_addr | addr_t'(4095)) + 1;
        older[k] = take(2);
        add_error(older[k], older[k], 2'b10);
        post(older[k], 2, 0, KT_WR_LLR);
        want.push_back(ev(0, 1, older[k]));
      end
      next_addr = (next_addr | addr_t'(4095)) + 1;
      late_first = take(4);
      next_addr = (next_addr | addr_t'(4095)) + 1;
      second = take(4);
      next_addr = (next_addr | addr_t'(4095)) + 1;
      third = take(4);
      add_error(late_first, late_first, 2'b10);
      add_error(second, second, 2'b10);
      add_error(third, third, 2'b11);
      u_mem.withhold_write(2, late_first, late_first + 255, 0);
      u_mem.withhold_write(2, second, second + 255, start + 151);
      u_mem.withhold_write(2, third, third + 255, start + 150);
      post(late_first, 4, 1, KT_WR_LLR, 3);
      post(second, 4, 1, KT_WR_LLR);
      post(third, 4, 1, KT_WR_LLR);
      next_addr = (next_addr | addr_t'(4095)) + 1;
      post(take(4), 4, 1, KT_WR_LLR);
      want.push_back(ev(1, 3, late_first));
      want.push_back(ev(1, 1, second));
      want.push_back(ev(1, 2, third));
      for (int k = 0; k < 9; k++) begin
        next_addr = (next_addr | addr_t'(4095)) + 1;
        post(take(16), 16, 2, KT_WR_SCRATCH);
      end
      for (int k = 0; k < 3; k++) begin
        next_addr = (next_addr | addr_t'(4095)) + 1;
        tie[k] = take(4);
        post(tie[k], 4, 2, KT_WR_SCRATCH, 3);
        want.push_back(ev(2, 3, tie[k]));
      end
      u_mem.withhold_write(1, tie[0], tie[0] + 63, 0);
      while (u_mem.write_hold_age(1) < 2 * 300) @(posedge clk);

      b[0] = burst_at(late_first);
      b[1] = burst_at(second);
      b[2] = burst_at(third);
      if (!(b[0].failed && b[1].failed && b[2].failed && b[2].fail_cycle < b[1].fail_cycle &&
            b[1].fail_cycle < b[0].fail_cycle))
        $fatal(1, "[tb] first failure order: tag 1 did not fail third, second, first");
      $display("[tb] first failure order: tag 1 bursts %h %h %h failed at cycles %0d %0d %0d",
               late_first, second, third, b[0].fail_cycle, b[1].fail_cycle, b[2].fail_cycle);
      for (int k = 0; k < 3; k++) b[k] = burst_at(tie[k]);
      if (!(b[0].failed && b[0].fail_cycle == b[1].fail_cycle &&
            b[0].fail_cycle == b[2].fail_cycle && b[1].id < b[0].id && b[2].id < b[0].id))
        $fatal(1, "[tb] first failure order: the bursts of tag 2 did not expire in one cycle %s",
               "with lower IDs behind the held one");
      $display("[tb] first failure order: tag 2 bursts %h %h %h (IDs %0d %0d %0d) failed at cycle %0d",
               tie[0], tie[1], tie[2], b[0].id, b[1].id, b[2].id, b[0].fail_cycle);
      if (events.size() != 0)
        $fatal(1, "[tb] first failure order: an event was taken while the link was stalled");

      err_ready_pct = 100;
      u_mem.release_writes(1, u_mem.cycle);
      u_mem.release_writes(2, u_mem.cycle);
      while (u_mem.bq.size() != 0 || u_mem.awq.size() != 0) @(posedge clk);
      wait_done("first failure order");
      check_failures("first failure order", want);
      clear_faults();
    end

    // RANDOM FAILURES
    // Responses are held for random times, so they return out of order, with errors on random
    // bursts. Up to four single-burst requests have their responses held until they time out,
    // and the error link is mostly stalled. The expected events come from the burst failure times
    // above.
    new_phase();
    timeout = 24'd400;
    u_mem.set_write_port(100, 10, 10, 30, 1);
    err_ready_pct = 3;
    want = {};
    begin
      automatic int held = 0;
      for (int k = 0; k < 80; k++) begin
        automatic int beats = $urandom_range(40, 1);
        automatic addr_t addr;
        automatic kt_wr_kind_e kind = kt_wr_kind_e'($urandom_range(4));
        if (held < 4 && $urandom_range(99) < 8) begin
          next_addr = (next_addr | addr_t'(4095)) + 1;
          addr = take(4);
          u_mem.withhold_write(2, addr, addr + 255, 0);
          post(addr, 4, $urandom_range(3), kind, 3);
          held++;
          continue;
        end
        addr = take(beats);
        if ($urandom_range(99) < 50) begin
          automatic addr_t beat = addr + addr_t'(64 * $urandom_range(beats - 1));
          add_error(beat, beat, ($urandom_range(1) != 0) ? 2'b11 : 2'b10);
        end
        if ($urandom_range(1) != 0)
          u_mem.withhold_write(2, addr, addr + addr_t'(64 * beats - 1),
                               u_mem.cycle + $urandom_range(150, 1));
        post(addr, beats, $urandom_range(3), kind);
        repeat ($urandom_range(12)) @(posedge clk);
      end
      wait_done("random failures");
      u_mem.release_writes(2, u_mem.cycle);
      while (u_mem.bq.size() != 0 || u_mem.awq.size() != 0) @(posedge clk);
      foreach (bursts[i])
      if (bursts[i].phase == phase_no && bursts[i].failed && bursts[i].kind != KT_WR_STATUS)
        want.push_back(ev(bursts[i].tag, bursts[i].detail, bursts[i].addr));
      check_failures("random failures", want);
      clear_faults();
    end

    // ALL IDS TIMED OUT
    new_phase();
    timeout = 24'd500;
    u_mem.set_write_port(5000, 0, 0, 0, 1);
    want = {};
    // Each request is one burst, so the first sixteen hold every ID.
    for (int k = 0; k < 20; k++) begin
      automatic addr_t addr;
      next_addr = (next_addr | addr_t'(4095)) + 1;
      addr = take(4);
      post(addr, 4, 1, KT_WR_LLR, (k < 16) ? 3 : 0);
      if (k < 16) want.push_back(ev(1, 3, addr));
    end
    want.push_back(ev(0, 3, '0, 1));
    while (events.size() < 17) @(posedge clk);
    if (!events[16].fatal) $fatal(1, "[tb] last event is not the fatal one");
    $display("[tb] fatal event at cycle %0d", events[16].cycle);
    u_mem.set_write_port(4, 0, 0, 0, 1);
    wait_done("all IDs timed out");
    check_failures("all IDs timed out", want);

    $display("[tb] PASS dma_wr: %.3f W beats/cycle sustained", w_rate);
    $finish;
  end

endmodule
