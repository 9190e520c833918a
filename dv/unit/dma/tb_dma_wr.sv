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
      check_events("write errors", want);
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
      check_events("response timeout", want);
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
      check_events("held W beat", want);
      u_mem.clear_withheld();
      err_ready_pct = 70;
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
    check_events("all IDs timed out", want);

    $display("[tb] PASS dma_wr: %.3f W beats/cycle sustained", w_rate);
    $finish;
  end

endmodule
