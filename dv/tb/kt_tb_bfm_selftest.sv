// Self-test of the testbench memory, clock, APB tasks and protocol checkers.
package kt_tb_selftest_pkg;
  typedef logic [39:0] addr_t;

  typedef struct {
    addr_t           lo;
    addr_t           hi;
    logic [1:0]      resp;
    longint unsigned open_at;
  } range_t;

  function automatic logic [7:0] ref_byte(input addr_t addr);
    return addr[7:0] ^ (addr[15:8] * 8'd37) ^ addr[23:16] ^ {addr[35:32], addr[39:36]};
  endfunction

  function automatic logic [511:0] ref_line(input addr_t addr);
    logic [511:0] data;
    for (int b = 0; b < 64; b++) data[8*b+:8] = ref_byte(addr + addr_t'(b));
    return data;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit overlaps(input addr_t lo, input addr_t hi, input range_t r);
    return !(hi < r.lo || r.hi < lo);
  endfunction
endpackage

// Random read manager that checks every beat against ref_byte.
module kt_tb_selftest_rd_mgr
  import kt_tb_selftest_pkg::*;
#(
    parameter string NAME = "rd",
    parameter int unsigned DATA_W = 512,
    parameter logic [2:0] SIZE = 3'b110
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              arvalid,
    input  logic              arready,
    output logic [       3:0] arid,
    output logic [      39:0] araddr,
    output logic [       7:0] arlen,
    output logic [       2:0] arsize,
    output logic [       1:0] arburst,
    output logic [       3:0] arcache,
    output logic [       2:0] arprot,
    input  logic              rvalid,
    output logic              rready,
    input  logic [       3:0] rid,
    input  logic [DATA_W-1:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rlast
);

  localparam int unsigned BYTES = DATA_W / 8;

  // KNOBS
  bit enable = 0;
  longint unsigned limit = 0;  // bursts to issue in all
  addr_t region_lo, region_hi;
  int unsigned           max_len = 15;
  int unsigned           max_out = 16;
  int unsigned           ar_gap_pct = 0;
  int unsigned           rready_stall_pct = 0;
  int unsigned           unaligned_pct = 20;
  int unsigned           max_held = 4;
  string                 violate = "";
  range_t                err_q                                                    [ $];
  range_t                hold_q                                                   [ $];

  // STATUS
  longint unsigned       now = 0;
  longint unsigned       issued = 0;
  longint unsigned       completed = 0;
  longint unsigned       beats = 0;
  longint unsigned       error_beats = 0;
  longint unsigned       held_done = 0;
  int unsigned           busy_count = 0;
  int unsigned           held_waiting = 0;  // outstanding bursts withheld forever

  bit                    busy                                                     [16];
  addr_t                 base                                                     [16];
  int unsigned           len                                                      [16];
  int unsigned           beat                                                     [16];
  logic            [1:0] exp_resp                                                 [16];
  longint unsigned       held                                                     [16];
  bit                    presented;
  bit                    violated = 0;

  initial begin
    arvalid = 0;
    rready  = 0;
    void'($value$plusargs("violate=%s", violate));
  end

  function automatic void add_error_range(input addr_t lo, input addr_t hi, input logic [1:0] resp);
    err_q.push_back('{lo: lo, hi: hi, resp: resp, open_at: 0});
  endfunction

  function automatic void withhold(input addr_t lo, input addr_t hi,
                                   input longint unsigned open_at);
    hold_q.push_back('{lo: lo, hi: hi, resp: 2'b00, open_at: (open_at == 0) ? '1 : open_at});
  endfunction

  function automatic bit idle();
    return issued >= limit && busy_count == held_waiting;
  endfunction

  function automatic void check_beat(input int id);
    addr_t addr = (base[id] & ~addr_t'(BYTES - 1)) + addr_t'(beat[id] * BYTES);
    if (rresp != exp_resp[id])
      $fatal(
          1, "[%s] RID %0d beat %0d RRESP %b expected %b", NAME, id, beat[id], rresp, exp_resp[id]
      );
    if (rlast != (beat[id] == len[id]))
      $fatal(
          1, "[%s] RID %0d RLAST %b on beat %0d of %0d", NAME, id, rlast, beat[id] + 1, len[id] + 1
      );
    for (int b = 0; b < BYTES; b++)
    if (rdata[8*b+:8] !== ref_byte(addr + addr_t'(b)))
      $fatal(
          1,
          "[%s] RID %0d address %h read %h expected %h",
          NAME,
          id,
          addr + addr_t'(b),
          rdata[8*b+:8],
          ref_byte(
              addr + addr_t'(b)
          )
      );
    if (beat[id] == 0 && held[id] != 0 && now <= held[id])
      $fatal(
          1,
          "[%s] withheld burst at %h returned at cycle %0d, before %0d",
          NAME,
          base[id],
          now,
          held[id]
      );
  endfunction

  task automatic issue();
    int free[$];
    int id;
    addr_t addr, last;
    int unsigned n, room;
    for (int i = 0; i < 16; i++) if (!busy[i]) free.push_back(i);
    id = free[$urandom_range(free.size()-1)];

    // Bursts held for good are capped, because each one keeps its ID.
    do begin
      n = $urandom_range(max_len);
      addr = region_lo + addr_t'($urandom_range(32'(region_hi - region_lo) - 1));
      addr &= ~addr_t'(BYTES - 1);
      room = (4096 - 32'(addr[11:0])) / BYTES;
      if (n + 1 > room) n = room - 1;
      if (addr + addr_t'((n + 1) * BYTES) > region_hi) n = 0;
      if (chance(unaligned_pct)) addr += addr_t'($urandom_range(BYTES - 1));
      last = (addr & ~addr_t'(BYTES - 1)) + addr_t'((n + 1) * BYTES) - 1;
      held[id] = 0;
      foreach (hold_q[i])
      if (overlaps(addr, last, hold_q[i]) && hold_q[i].open_at > held[id])
        held[id] = hold_q[i].open_at;
    end while (held[id] == '1 && held_waiting >= max_held);

    // planted protocol violations for the checker tests
    if (violate == "ar_4k" && issued == 20) begin
      addr = {addr[39:12], 12'h0} + 40'h1000 - BYTES;
      n = 1;
      violated = 1;
    end
    if (violate == "ar_id" && issued >= 20 && busy_count != 0 && !violated) begin
      for (int i = 0; i < 16; i++) if (busy[i]) id = i;
      violated = 1;
    end

    busy[id] = 1;
    base[id] = addr;
    len[id] = n;
    beat[id] = 0;
    exp_resp[id] = 2'b00;
    foreach (err_q[i]) if (overlaps(addr, last, err_q[i])) exp_resp[id] = err_q[i].resp;
    if (held[id] == '1) held_waiting++;
    busy_count++;
    issued++;
    presented = 1;
    arvalid <= 1'b1;
    arid <= 4'(id);
    araddr <= addr;
    arlen <= 8'(n);
    arsize <= (violate == "ar_size" && issued == 20) ? 3'b101 : SIZE;
    arburst <= 2'b01;
    arcache <= 4'b0011;
    arprot <= 3'b000;
  endtask

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) busy[i] = 0;
      busy_count = 0;
      held_waiting = 0;
      presented = 0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
    end else begin
      // read data
      if (rvalid && rready) begin
        automatic int id = rid;
        if (!busy[id]) $fatal(1, "[%s] beat for RID %0d with no burst outstanding", NAME, id);
        check_beat(id);
        beats++;
        if (rresp != 2'b00) error_beats++;
        if (rlast) begin
          busy[id] = 0;
          busy_count--;
          completed++;
          if (held[id] != 0) held_done++;
        end else beat[id]++;
      end

      // address
      if (arvalid && arready) presented = 0;
      if (violate == "ar_hold" && presented && issued >= 20 && !arready && !violated) begin
        arvalid <= 1'b0;
        presented = 0;
        violated  = 1;
      end else if (!presented) begin
        if (enable && issued < limit && busy_count < max_out && !chance(ar_gap_pct)) issue();
        else arvalid <= 1'b0;
      end
      rready <= !chance(rready_stall_pct);
    end
  end
endmodule

// Random write manager that keeps its own image of memory and its own beat log.
module kt_tb_selftest_wr_mgr
  import kt_tb_selftest_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         awvalid,
    input  logic         awready,
    output logic [  3:0] awid,
    output logic [ 39:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic [  3:0] awcache,
    output logic [  2:0] awprot,
    output logic         wvalid,
    input  logic         wready,
    output logic [511:0] wdata,
    output logic [ 63:0] wstrb,
    output logic         wlast,
    input  logic         bvalid,
    output logic         bready,
    input  logic [  3:0] bid,
    input  logic [  1:0] bresp
);

  typedef struct {
    int unsigned id;
    addr_t       addr;
    int unsigned len;
  } burst_t;

  typedef struct {
    longint unsigned cycle;
    addr_t           addr;
    logic [63:0]     strb;
    logic [3:0]      id;
    longint unsigned b_cycle;
  } beat_t;

  // KNOBS
  bit enable = 0;
  longint unsigned limit = 0;
  addr_t region_lo, region_hi;
  int unsigned max_len = 15;
  int unsigned max_out = 16;
  int unsigned aw_gap_pct = 0;
  int unsigned w_gap_pct = 0;
  int unsigned bready_stall_pct = 0;
  int unsigned w_first_pct = 0;  // bursts whose AWVALID waits behind their data
  string violate = "";
  range_t err_q[$];

  // STATUS
  longint unsigned now = 0;
  longint unsigned issued = 0;
  longint unsigned completed = 0;
  longint unsigned error_bursts = 0;
  longint unsigned partial_beats = 0;
  int unsigned busy_count = 0;
  logic [7:0] image[addr_t];  // bytes of bursts answered OKAY
  int unsigned count[addr_t];  // strobed writes per byte
  beat_t log_q[$];

  bit busy[16];
  bit data_done[16];
  logic [1:0] exp_resp[16];
  int unsigned log_first[16];
  int unsigned log_len[16];
  burst_t wq[$];  // issued AWs still owing data
  int unsigned beat;
  bit aw_presented, w_presented;
  int unsigned aw_delay;
  logic [3:0] held_id;
  logic [39:0] held_addr;
  logic [7:0] held_len;
  int unsigned fake_beats = 0;
  bit fake_presented = 0;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    void'($value$plusargs("violate=%s", violate));
  end

  function automatic void add_error_range(input addr_t lo, input addr_t hi, input logic [1:0] resp);
    err_q.push_back('{lo: lo, hi: hi, resp: resp, open_at: 0});
  endfunction

  function automatic bit idle();
    return issued >= limit && busy_count == 0;
  endfunction

  task automatic issue();
    int free[$];
    int id;
    addr_t addr, last;
    int unsigned n, room;
    for (int i = 0; i < 16; i++) if (!busy[i]) free.push_back(i);
    id = free[$urandom_range(free.size()-1)];
    n = $urandom_range(max_len);
    addr = (region_lo + addr_t'($urandom_range(32'(region_hi - region_lo) - 1))) & ~addr_t'(63);
    room = (4096 - 32'(addr[11:0])) / 64;
    if (n + 1 > room) n = room - 1;
    if (addr + addr_t'((n + 1) * 64) > region_hi) n = 0;
    last = addr + addr_t'((n + 1) * 64) - 1;

    busy[id] = 1;
    data_done[id] = 0;
    exp_resp[id] = 2'b00;
    foreach (err_q[i]) if (overlaps(addr, last, err_q[i])) exp_resp[id] = err_q[i].resp;
    wq.push_back('{id: id, addr: addr, len: n});
    busy_count++;
    issued++;
    aw_presented = 1;
    aw_delay = 0;
    if (chance(w_first_pct)) begin
      aw_delay  = $urandom_range(1, 8);
      held_id   = 4'(id);
      held_addr = addr;
      held_len  = 8'(n);
      awvalid <= 1'b0;
      return;
    end
    awvalid <= 1'b1;
    awid <= 4'(id);
    awaddr <= addr;
    awlen <= 8'(n);
    awsize <= 3'b110;
    awburst <= 2'b01;
    awcache <= 4'b0011;
    awprot <= 3'b000;
  endtask

  function automatic logic [63:0] draw_strobe();
    int unsigned kind = $urandom_range(9);
    int unsigned lo = $urandom_range(63);
    int unsigned hi = $urandom_range(63, lo);
    logic [63:0] strb = '0;
    if (kind < 5) return '1;
    if (kind == 5) return '0;
    if (kind < 8) return {$urandom, $urandom};
    for (int b = lo; b <= hi; b++) strb[b] = 1'b1;
    return strb;
  endfunction

  task automatic present_beat();
    burst_t head = wq[0];
    logic [511:0] data;
    for (int k = 0; k < 16; k++) data[32*k+:32] = $urandom;
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= draw_strobe();
    wlast  <= (beat == head.len) ^ (violate == "w_last" && issued > 20);
    w_presented = 1;
  endtask

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) busy[i] = 0;
      busy_count = 0;
      wq.delete();
      beat = 0;
      aw_presented = 0;
      w_presented = 0;
      aw_delay = 0;
      fake_presented = 0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
    end else begin
      // response
      if (bvalid && bready) begin
        automatic int id = bid;
        if (!busy[id] || !data_done[id]) $fatal(1, "[wr] B for BID %0d not awaiting one", id);
        if (bresp != exp_resp[id])
          $fatal(1, "[wr] BID %0d BRESP %b expected %b", id, bresp, exp_resp[id]);
        for (int k = 0; k < log_len[id]; k++) log_q[log_first[id]+k].b_cycle = now;
        if (bresp != 2'b00) error_bursts++;
        busy[id] = 0;
        busy_count--;
        completed++;
      end

      // data beat
      if (wvalid && wready && fake_presented) begin
        fake_presented = 0;
        w_presented = 0;
        fake_beats++;
      end else if (wvalid && wready) begin
        automatic burst_t head = wq[0];
        automatic addr_t  addr = head.addr + addr_t'(beat * 64);
        if (beat == 0) begin
          log_first[head.id] = log_q.size();
          log_len[head.id]   = head.len + 1;
        end
        for (int b = 0; b < 64; b++)
        if (wstrb[b]) begin
          automatic addr_t a = addr + addr_t'(b);
          if (exp_resp[head.id] == 2'b00) image[a] = wdata[8*b+:8];
          count[a] = count.exists(a) ? count[a] + 1 : 1;
        end
        if (wstrb != '1) partial_beats++;
        log_q.push_back('{cycle: now, addr: addr, strb: wstrb, id: 4'(head.id), b_cycle: 0});
        w_presented = 0;
        if (beat == head.len) begin
          data_done[head.id] = 1;
          void'(wq.pop_front());
          beat = 0;
        end else beat++;
      end

      // address
      if (awvalid && awready) aw_presented = 0;
      if (aw_delay != 0) begin
        if (--aw_delay == 0) begin
          awvalid <= 1'b1;
          awid <= held_id;
          awaddr <= held_addr;
          awlen <= held_len;
          awsize <= 3'b110;
          awburst <= 2'b01;
          awcache <= 4'b0011;
          awprot <= 3'b000;
        end
      end else if (!aw_presented) begin
        if (enable && issued < limit && busy_count < max_out && !chance(aw_gap_pct)) issue();
        else awvalid <= 1'b0;
      end

      // A burst is issued only once the previous AW is accepted, so data runs
      // ahead of its address by one burst at most.
      if (!w_presented) begin
        if (violate == "w_ahead" && issued > 200 && wq.size() == 0 && fake_beats < 2) begin
          wvalid <= 1'b1;
          wstrb  <= '1;
          wlast  <= 1'b1;
          w_presented = 1;
          fake_presented = 1;
        end else if (wq.size() != 0 && !chance(w_gap_pct)) present_beat();
        else wvalid <= 1'b0;
      end
      bready <= !chance(bready_stall_pct);
    end
  end
endmodule

// Register file with random wait states behind APB.
module kt_tb_selftest_apb_sub (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr
);
  logic [31:0] regs[64];
  int unsigned wait_left;

  task automatic respond();
    logic error = apb_paddr[11];
    apb_pready  <= 1'b1;
    apb_pslverr <= error;
    apb_prdata  <= error ? 32'h0 : regs[apb_paddr[7:2]];
    if (apb_pwrite && !error)
      for (int b = 0; b < 4; b++)
        if (apb_pstrb[b]) regs[apb_paddr[7:2]][8*b+:8] <= apb_pwdata[8*b+:8];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      for (int i = 0; i < 64; i++) regs[i] <= '0;
    end else if (apb_pready) apb_pready <= 1'b0;
    else if (apb_psel && !apb_penable) begin
      wait_left = $urandom_range(3);
      if (wait_left == 0) respond();
    end else if (apb_psel && apb_penable) begin
      if (--wait_left == 0) respond();
    end
  end
endmodule

module kt_tb_bfm_selftest;
  import kt_tb_selftest_pkg::*;

  localparam addr_t SMP_LO = 40'h10_0000_0000, SMP_HI = SMP_LO + 40'h1_0000;
  localparam addr_t CHN_LO = 40'h20_0000_0000, CHN_HI = CHN_LO + 40'h1_0000;
  localparam addr_t WR_LO = 40'h30_0000_0000, WR_HI = WR_LO + 40'h8000;

  logic clk, rst_n;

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

  logic wr_awvalid, wr_awready, wr_wvalid, wr_wready, wr_wlast, wr_bvalid, wr_bready;
  logic [3:0] wr_awid, wr_bid, wr_awcache;
  logic [39:0] wr_awaddr;
  logic [ 7:0] wr_awlen;
  logic [2:0] wr_awsize, wr_awprot;
  logic [1:0] wr_awburst, wr_bresp;
  logic [511:0] wr_wdata;
  logic [ 63:0] wr_wstrb;

  logic apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata, apb_prdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;

  // BFMS AND CHECKERS
  kt_tb_clkrst u_clk (.*);
  kt_tb_axi_mem u_mem (.*);
  kt_tb_axi_chk #(.RREADY_ALWAYS(0)) u_chk (.*);
  kt_tb_apb u_apb (.*);
  kt_tb_apb_chk #(.NO_WAIT(0)) u_apb_chk (.*);
  kt_tb_selftest_apb_sub u_apb_sub (.*);

  // SYNTHETIC MANAGERS
  kt_tb_selftest_rd_mgr #(
      .NAME  ("smp"),
      .DATA_W(1024),
      .SIZE  (3'b111)
  ) u_smp (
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

  kt_tb_selftest_rd_mgr #(
      .NAME  ("chn"),
      .DATA_W(512),
      .SIZE  (3'b110)
  ) u_chn (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(chn_arvalid),
      .arready(chn_arready),
      .arid   (chn_arid),
      .araddr (chn_araddr),
      .arlen  (chn_arlen),
      .arsize (chn_arsize),
      .arburst(chn_arburst),
      .arcache(chn_arcache),
      .arprot (chn_arprot),
      .rvalid (chn_rvalid),
      .rready (chn_rready),
      .rid    (chn_rid),
      .rdata  (chn_rdata),
      .rresp  (chn_rresp),
      .rlast  (chn_rlast)
  );

  kt_tb_selftest_wr_mgr u_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(wr_awvalid),
      .awready(wr_awready),
      .awid   (wr_awid),
      .awaddr (wr_awaddr),
      .awlen  (wr_awlen),
      .awsize (wr_awsize),
      .awburst(wr_awburst),
      .awcache(wr_awcache),
      .awprot (wr_awprot),
      .wvalid (wr_wvalid),
      .wready (wr_wready),
      .wdata  (wr_wdata),
      .wstrb  (wr_wstrb),
      .wlast  (wr_wlast),
      .bvalid (wr_bvalid),
      .bready (wr_bready),
      .bid    (wr_bid),
      .bresp  (wr_bresp)
  );

  // TEST STEPS
  task automatic expect_true(input bit ok, input string what);
    if (!ok) $fatal(1, "[selftest] %s", what);
  endtask

  task automatic run_traffic(input longint unsigned bursts);
    u_smp.limit += bursts;
    u_chn.limit += bursts;
    u_wr.limit += bursts;
    u_smp.enable = 1;
    u_chn.enable = 1;
    u_wr.enable  = 1;
    do @(posedge clk); while (!(u_smp.idle() && u_chn.idle() && u_wr.idle()));
    repeat (4) @(posedge clk);
  endtask

  task automatic set_pressure(input int unsigned pct);
    u_smp.ar_gap_pct = pct;
    u_smp.rready_stall_pct = pct;
    u_chn.ar_gap_pct = pct;
    u_chn.rready_stall_pct = pct;
    u_wr.aw_gap_pct = pct;
    u_wr.w_gap_pct = pct;
    u_wr.bready_stall_pct = pct;
    for (int p = 0; p < 2; p++) begin
      u_mem.ar_stall_pct[p] = pct;
      u_mem.r_gap_pct[p] = pct;
    end
    u_mem.aw_stall_pct = pct;
    u_mem.w_stall_pct = pct;
    u_mem.b_gap_pct = pct;
  endtask

  task automatic preload(input string path);
    int fd;
    for (addr_t a = SMP_LO; a < SMP_HI; a += 64) u_mem.write_line(a, ref_line(a));
    fd = $fopen(path, "w");
    expect_true(fd != 0, "cannot write the line file");
    $fdisplay(fd, "# channel region");
    for (addr_t a = CHN_LO; a < CHN_HI; a += 64) $fdisplay(fd, "%h %h", a, ref_line(a));
    $fdisplay(fd, "");
    $fclose(fd);
    u_mem.load_lines(path);
  endtask

  task automatic test_memory_tasks(input string path);
    logic [7:0] bytes[$], back[$];
    int fd;
    string text;
    addr_t addr;
    logic [511:0] data;
    int lines = 0;

    for (int i = 0; i < 200; i++) bytes.push_back(8'($urandom));
    u_mem.write_bytes(40'h40_0000_0013, bytes);
    u_mem.read_bytes(40'h40_0000_0013, 200, back);
    expect_true(back.size() == 200, "read_bytes returned the wrong count");
    foreach (back[i]) expect_true(back[i] == bytes[i], "read_bytes differs from write_bytes");
    expect_true(u_mem.read_byte(40'h40_0000_0012) == u_mem.fill_byte,
                "byte before the run was changed");
    data = u_mem.read_line(40'h40_0000_0000);
    expect_true(data[8*19+:8] == bytes[0], "line and byte views disagree");

    u_mem.dump_lines(path, 40'h40_0000_0000, 40'h40_0000_1000);
    fd = $fopen(path, "r");
    while ($fgets(
        text, fd
    ) != 0) begin
      expect_true($sscanf(text, "%h %h", addr, data) == 2, "dump line not parsed");
      expect_true(data == u_mem.read_line(addr), "dump line differs from memory");
      lines++;
    end
    $fclose(fd);
    expect_true(lines == 4, $sformatf("dump holds %0d lines, expected 4", lines));
  endtask

  task automatic test_apb();
    logic [31:0] model[64];
    logic [31:0] data;
    logic error;
    for (int i = 0; i < 64; i++) model[i] = '0;
    for (int n = 0; n < 400; n++) begin
      logic [11:0] addr = {chance(10), 3'b000, 6'($urandom), 2'b00};
      if (chance(50)) begin
        logic [31:0] value = $urandom;
        logic [ 3:0] strb = chance(60) ? 4'hf : 4'($urandom);
        u_apb.apb_write(addr, value, strb, error);
        if (!addr[11])
          for (int b = 0; b < 4; b++) if (strb[b]) model[addr[7:2]][8*b+:8] = value[8*b+:8];
      end else begin
        u_apb.apb_read(addr, data, error);
        expect_true(addr[11] || data == model[addr[7:2]], $sformatf(
                    "APB read %h returned %h, expected %h", addr, data, model[addr[7:2]]));
      end
      expect_true(error == addr[11], $sformatf("APB PSLVERR %b at %h", error, addr));
    end
  endtask

  task automatic check_write_log();
    expect_true(u_mem.wlog.size() == u_wr.log_q.size(), $sformatf(
                "memory logged %0d beats, manager sent %0d", u_mem.wlog.size(), u_wr.log_q.size()));
    foreach (u_wr.log_q[i])
      expect_true(
          u_mem.wlog[i].cycle == u_wr.log_q[i].cycle && u_mem.wlog[i].addr == u_wr.log_q[i].addr &&
                  u_mem.wlog[i].strb == u_wr.log_q[i].strb && u_mem.wlog[i].id == u_wr.log_q[i].id &&
                  u_mem.wlog[i].b_cycle == u_wr.log_q[i].b_cycle,
          $sformatf(
          "write log entry %0d differs: memory %0d %h %h %0d %0d, manager %0d %h %h %0d %0d",
          i,
          u_mem.wlog[i].cycle,
          u_mem.wlog[i].addr,
          u_mem.wlog[i].strb,
          u_mem.wlog[i].id,
          u_mem.wlog[i].b_cycle,
          u_wr.log_q[i].cycle,
          u_wr.log_q[i].addr,
          u_wr.log_q[i].strb,
          u_wr.log_q[i].id,
          u_wr.log_q[i].b_cycle
          ));
  endtask

  task automatic check_write_image();
    longint unsigned written = 0, rewritten = 0;
    addr_t a;
    if (u_wr.image.first(a))
      do
        expect_true(u_mem.read_byte(a) == u_wr.image[a], $sformatf(
                    "memory %h holds %h, expected %h", a, u_mem.read_byte(a), u_wr.image[a]));
      while (u_wr.image.next(
          a
      ));
    if (u_wr.count.first(a))
      do begin
        int unsigned n = (u_wr.count[a] > 255) ? 255 : u_wr.count[a];
        expect_true(u_mem.write_count(a) == n, $sformatf(
                    "write count at %h is %0d, expected %0d", a, u_mem.write_count(a), n));
        written++;
        if (n > 1) rewritten++;
      end while (u_wr.count.next(
          a
      ));
    expect_true(u_mem.bytes_written(WR_LO, WR_HI) == written, "bytes_written disagrees");
    expect_true(u_mem.bytes_rewritten(WR_LO, WR_HI) == rewritten, "bytes_rewritten disagrees");
    expect_true(rewritten != 0 && written != 0, "write traffic too thin to check counts");
  endtask

  task automatic check_cycle_queries();
    for (int n = 0; n < 20; n++) begin
      addr_t lo = WR_LO + addr_t'($urandom_range(32'h7f00));
      addr_t hi = lo + addr_t'($urandom_range(1, 256));
      longint unsigned first = 0, last = 0, last_b = 0;
      foreach (u_wr.log_q[i])
      for (int b = 0; b < 64; b++)
      if (u_wr.log_q[i].strb[b] && u_wr.log_q[i].addr + addr_t'(b) >= lo && u_wr.log_q[i].addr + addr_t'(b) < hi) begin
        if (first == 0 || u_wr.log_q[i].cycle < first) first = u_wr.log_q[i].cycle;
        if (u_wr.log_q[i].cycle > last) last = u_wr.log_q[i].cycle;
        if (last_b != '1)
          last_b = (u_wr.log_q[i].b_cycle == 0) ? '1 :
                                        (u_wr.log_q[i].b_cycle > last_b) ? u_wr.log_q[i].b_cycle : last_b;
        break;
      end
      expect_true(u_mem.first_w_cycle(lo, hi) == first && u_mem.last_w_cycle(lo, hi
                  ) == last && u_mem.last_b_cycle(lo, hi) == last_b, $sformatf(
                  "cycle queries differ on %h..%h", lo, hi));
    end
  endtask

  initial begin
    string path;
    longint unsigned open_at;
    if (!$value$plusargs("lines=%s", path)) path = "bfm_selftest_lines.txt";

    u_smp.region_lo = SMP_LO;
    u_smp.region_hi = SMP_HI;
    u_chn.region_lo = CHN_LO;
    u_chn.region_hi = CHN_HI;
    u_wr.region_lo  = WR_LO;
    u_wr.region_hi  = WR_HI;
    preload(path);
    test_memory_tasks(path);
    u_clk.reset(16);

    // registers
    test_apb();
    expect_true(u_apb_chk.wait_states != 0 && u_apb_chk.errors != 0,
                "APB traffic lacks wait states or errors");

    // in order, no backpressure
    u_mem.set_read_port(0, 8, 0, 0, 0, 0);
    u_mem.set_read_port(1, 1, 0, 0, 0, 0);
    u_mem.set_write_port(1, 0, 0, 0, 0);
    run_traffic(150);
    $display("[selftest] in-order traffic done at cycle %0d", u_mem.cycle);

    // out of order, interleaved, with backpressure
    u_mem.set_read_port(0, 24, 0, 0, 1, 1);
    u_mem.set_read_port(1, 40, 0, 0, 1, 1);
    u_mem.set_write_port(20, 0, 0, 0, 1);
    u_mem.w_early = 1;
    u_wr.w_first_pct = 30;
    set_pressure(30);
    run_traffic(300);
    u_mem.set_read_port(1, 3, 30, 30, 1, 0);
    run_traffic(100);
    $display("[selftest] out-of-order traffic done at cycle %0d", u_mem.cycle);

    // error responses
    u_mem.add_error_range(SMP_LO + 40'h2000, SMP_LO + 40'h2fff, 2'b10);
    u_smp.add_error_range(SMP_LO + 40'h2000, SMP_LO + 40'h2fff, 2'b10);
    u_mem.add_error_range(CHN_LO + 40'h5000, CHN_LO + 40'h5fff, 2'b11);
    u_chn.add_error_range(CHN_LO + 40'h5000, CHN_LO + 40'h5fff, 2'b11);
    u_mem.add_error_range(WR_LO + 40'h1000, WR_LO + 40'h1fff, 2'b10);
    u_wr.add_error_range(WR_LO + 40'h1000, WR_LO + 40'h1fff, 2'b10);
    u_mem.add_error_range(WR_LO + 40'h6040, WR_LO + 40'h6040, 2'b11);
    u_wr.add_error_range(WR_LO + 40'h6040, WR_LO + 40'h6040, 2'b11);
    run_traffic(300);
    expect_true(u_smp.error_beats != 0 && u_chn.error_beats != 0 && u_wr.error_bursts != 0,
                $sformatf(
                "error responses missing: smp %0d beats, chn %0d beats, wr %0d bursts",
                u_smp.error_beats,
                u_chn.error_beats,
                u_wr.error_bursts
                ));

    // withheld range released later
    open_at = u_mem.cycle + 3000;
    u_mem.withhold(SMP_LO + 40'h8000, SMP_LO + 40'h8fff, open_at);
    u_smp.withhold(SMP_LO + 40'h8000, SMP_LO + 40'h8fff, open_at);
    run_traffic(200);
    expect_true(u_smp.held_done != 0, "no withheld burst was issued");
    expect_true(u_mem.cycle > open_at, "traffic ended before the withheld range was released");

    // reset in mid-traffic
    fork
      run_traffic(200);
      u_clk.reset_after(300, 5);
    join
    run_traffic(100);
    $display("[selftest] traffic after reset done at cycle %0d", u_mem.cycle);

    // withheld for good
    u_mem.withhold(CHN_LO + 40'hc000, CHN_LO + 40'hcfff, 0);
    u_chn.withhold(CHN_LO + 40'hc000, CHN_LO + 40'hcfff, 0);
    run_traffic(200);
    expect_true(u_chn.held_waiting != 0, "no burst to the range withheld for good");
    repeat (5000) @(posedge clk);
    expect_true(u_chn.busy_count == u_chn.held_waiting, "a burst withheld for good returned");

    // final checks
    check_write_log();
    check_write_image();
    check_cycle_queries();
    expect_true(
        u_chk.u_smp.seen_out_of_order != 0 && u_chk.u_chn.seen_out_of_order != 0 &&
                u_chk.u_wr.seen_out_of_order != 0,
        "no out-of-order completion was seen");
    expect_true(u_chk.u_smp.seen_interleave != 0 && u_chk.u_chn.seen_interleave != 0,
                "no interleaving was seen");
    expect_true(u_chk.u_smp.seen_backpressure != 0 && u_chk.u_wr.seen_backpressure != 0,
                "no backpressure was seen");
    expect_true(u_wr.partial_beats != 0, "no partial strobe was sent");
    expect_true(u_mem.early_beats != 0, "no write data was accepted ahead of its address");
    expect_true(u_mem.unwritten_reads == 0, "a read touched a line never written");
    $display(
        "[selftest] PASS at cycle %0d: smp %0d bursts, chn %0d bursts, wr %0d bursts, %0d write beats",
        u_mem.cycle, u_smp.completed, u_chn.completed, u_wr.completed, u_mem.wlog.size());
    $finish;
  end
endmodule
