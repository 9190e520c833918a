// Sparse AXI4 memory serving the sample, channel and write ports of kt_mud.
module kt_tb_axi_mem (
    input logic clk,
    input logic rst_n,

    // SAMPLE READ PORT
    input  logic          smp_arvalid,
    output logic          smp_arready,
    input  logic [   3:0] smp_arid,
    input  logic [  39:0] smp_araddr,
    input  logic [   7:0] smp_arlen,
    input  logic [   2:0] smp_arsize,
    input  logic [   1:0] smp_arburst,
    input  logic [   3:0] smp_arcache,
    input  logic [   2:0] smp_arprot,
    output logic          smp_rvalid,
    input  logic          smp_rready,
    output logic [   3:0] smp_rid,
    output logic [1023:0] smp_rdata,
    output logic [   1:0] smp_rresp,
    output logic          smp_rlast,

    // CHANNEL READ PORT
    input  logic         chn_arvalid,
    output logic         chn_arready,
    input  logic [  3:0] chn_arid,
    input  logic [ 39:0] chn_araddr,
    input  logic [  7:0] chn_arlen,
    input  logic [  2:0] chn_arsize,
    input  logic [  1:0] chn_arburst,
    input  logic [  3:0] chn_arcache,
    input  logic [  2:0] chn_arprot,
    output logic         chn_rvalid,
    input  logic         chn_rready,
    output logic [  3:0] chn_rid,
    output logic [511:0] chn_rdata,
    output logic [  1:0] chn_rresp,
    output logic         chn_rlast,

    // WRITE PORT
    input  logic         wr_awvalid,
    output logic         wr_awready,
    input  logic [  3:0] wr_awid,
    input  logic [ 39:0] wr_awaddr,
    input  logic [  7:0] wr_awlen,
    input  logic [  2:0] wr_awsize,
    input  logic [  1:0] wr_awburst,
    input  logic [  3:0] wr_awcache,
    input  logic [  2:0] wr_awprot,
    input  logic         wr_wvalid,
    output logic         wr_wready,
    input  logic [511:0] wr_wdata,
    input  logic [ 63:0] wr_wstrb,
    input  logic         wr_wlast,
    output logic         wr_bvalid,
    input  logic         wr_bready,
    output logic [  3:0] wr_bid,
    output logic [  1:0] wr_bresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int EveryBeat = -1;  // error range answers every beat of a burst
  localparam int EndBeat = -2;  // error range answers the beat that carries RLAST

  typedef logic [39:0] addr_t;
  typedef logic [33:0] line_t;

  typedef struct {
    int unsigned     port;
    logic [3:0]      id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_at;
    longint unsigned release_at;
    logic [1:0]      resp;
    longint unsigned serial;
    int unsigned     end_beat;  // beat that carries RLAST, len unless a fault is planted
    int              resp_beat;  // beat that carries resp, or EveryBeat or EndBeat
  } rd_burst_t;

  typedef struct {
    logic [3:0]      id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    longint unsigned serial;
    int unsigned     log_first;
    longint unsigned ready_at;
  } wr_burst_t;

  typedef struct {
    longint unsigned cycle;
    logic [511:0]    data;
    logic [63:0]     strb;
    bit              last;
  } wbeat_t;

  typedef struct {
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
    bit         reads;
    bit         writes;
    int         beat;
  } err_range_t;

  typedef struct {
    addr_t           lo;
    addr_t           hi;
    longint unsigned cycles;
  } delay_range_t;

  typedef struct {
    addr_t           lo;
    addr_t           hi;
    longint unsigned open_at;
  } hold_range_t;

  typedef struct {
    addr_t           lo;
    addr_t           hi;
    bit              early;
  } rlast_range_t;

  // AW, W or B of write bursts touching [lo, hi] is held back until edge open_at.
  typedef struct {
    addr_t           lo;
    addr_t           hi;
    longint unsigned open_at;
    longint unsigned first_held;  // first edge it held a burst, 0 before
  } write_hold_t;

  typedef struct {
    longint unsigned cycle;    // edge that accepted the beat
    addr_t           addr;     // 64-byte aligned beat address
    logic [63:0]     strb;
    logic [3:0]      id;
    longint unsigned serial;   // burst number, counted from 0 over the run
    logic [1:0]      resp;
    longint unsigned b_cycle;  // edge that accepted the B response, 0 while none
  } wlog_t;

  // KNOBS
  // Index 0 is the sample port, index 1 the channel port. A latency of L means
  // VALID is first seen at the L-th rising edge after the accepting edge.
  int unsigned rd_latency[2] = '{8, 8};
  int unsigned ar_stall_pct[2] = '{0, 0};
  int unsigned r_gap_pct[2] = '{0, 0};
  bit rd_out_of_order[2] = '{0, 0};
  bit rd_interleave[2] = '{0, 0};
  int unsigned rd_depth = 32;  // bursts accepted per read port
  int unsigned b_latency = 4;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_gap_pct = 0;
  bit wr_out_of_order = 0;
  bit w_early = 0;  // accept the data of one burst ahead of its address
  int unsigned wr_depth = 32;  // write bursts accepted and not yet answered
  logic [7:0] fill_byte = 8'h00;  // value of bytes never written

  // STATE
  logic [511:0] store[line_t];
  logic [511:0] wcount[line_t];  // saturating 8-bit write count per byte
  wlog_t wlog[$];
  rd_burst_t rdq[$];
  wr_burst_t awq[$];  // accepted, data not complete
  wr_burst_t bq[$];  // data complete, B not accepted
  wbeat_t wbuf[$];  // beats accepted ahead of their address
  err_range_t err_q[$];
  delay_range_t delay_q[$];
  hold_range_t hold_q[$];
  rlast_range_t rlast_faults[$];
  write_hold_t write_hold_q[3][$];  // index 0 AW, 1 W, 2 B

  longint unsigned cycle = 0;
  longint unsigned rd_serial = 0;
  longint unsigned wr_serial = 0;
  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;
  longint unsigned unwritten_reads = 0;  // read beats touching a line never written
  longint unsigned early_beats = 0;  // write beats accepted ahead of their address
  longint unsigned cur_rd[2];  // serial of the beat on R, valid while RVALID
  longint unsigned cur_b;
  longint unsigned open_rd[2];  // burst in progress when interleaving is off
  bit open_rd_valid[2];
  longint unsigned rlast_early_bursts = 0;  // planted faults that reached the R channel
  longint unsigned rlast_late_bursts = 0;
  longint unsigned write_held_cycles[3] = '{0, 0, 0};

  // STRAY READ BEATS
  // One beat with RLAST and an ID that has no burst outstanding on its port, sent once the port is
  // free at or after edge stray_at. ARREADY is low while it is shown, so no burst can take the ID.
  localparam longint unsigned StraySerial = '1;
  longint unsigned stray_at[2] = '{0, 0};  // 0 for none
  logic [15:0] stray_prefer[2] = '{16'hffff, 16'hffff};  // IDs to take first when free
  logic [3:0] stray_id[2];  // ID of the last stray beat
  int unsigned stray_open[2];  // bursts outstanding on the port when it was sent
  longint unsigned stray_taken[2] = '{0, 0};  // edge that accepted the last stray beat
  longint unsigned stray_beats = 0;
  logic aw_blocked = 1'b0;  // AW on the bus is held back, set at the falling edge

  // PORT REGISTERS
  logic [1:0] arready_q, rvalid_q, rlast_q;
  logic [1:0] rd_withheld_q;  // RVALID low while a beat was eligible, by r_gap_pct
  logic [3:0] rid_q[2];
  logic [1:0] rresp_q[2];
  logic [1023:0] rdata_q[2];
  logic awready_q, wready_q, bvalid_q;
  logic [3:0] bid_q;
  logic [1:0] bresp_q;

  logic [1:0] arvalid_in, rready_in;
  logic [3:0] arid_in[2];
  addr_t araddr_in[2];
  logic [7:0] arlen_in[2];

  assign arvalid_in = {chn_arvalid, smp_arvalid};
  assign rready_in = {chn_rready, smp_rready};
  assign arid_in[0] = smp_arid;
  assign arid_in[1] = chn_arid;
  assign araddr_in[0] = smp_araddr;
  assign araddr_in[1] = chn_araddr;
  assign arlen_in[0] = smp_arlen;
  assign arlen_in[1] = chn_arlen;

  assign smp_arready = arready_q[0];
  assign smp_rvalid = rvalid_q[0];
  assign smp_rid = rid_q[0];
  assign smp_rdata = rdata_q[0];
  assign smp_rresp = rresp_q[0];
  assign smp_rlast = rlast_q[0];
  assign chn_arready = arready_q[1];
  assign chn_rvalid = rvalid_q[1];
  assign chn_rid = rid_q[1];
  assign chn_rdata = rdata_q[1][511:0];
  assign chn_rresp = rresp_q[1];
  assign chn_rlast = rlast_q[1];
  assign wr_awready = awready_q && !aw_blocked;
  assign wr_wready = wready_q;
  assign wr_bvalid = bvalid_q;
  assign wr_bid = bid_q;
  assign wr_bresp = bresp_q;

  // BYTE AND LINE ACCESS
  function automatic logic [7:0] read_byte(input addr_t addr);
    line_t line = addr[39:6];
    if (!store.exists(line)) return fill_byte;
    return store[line][addr[5:0]*8+:8];
  endfunction

  function automatic void write_byte(input addr_t addr, input logic [7:0] data);
    line_t line = addr[39:6];
    if (!store.exists(line)) store[line] = {64{fill_byte}};
    store[line][addr[5:0]*8+:8] = data;
  endfunction

  function automatic logic [511:0] read_line(input addr_t addr);
    if (addr[5:0] != 0) $fatal(1, "[axi_mem] read_line at unaligned address %h", addr);
    if (!store.exists(addr[39:6])) return {64{fill_byte}};
    return store[addr[39:6]];
  endfunction

  function automatic void write_line(input addr_t addr, input logic [511:0] data);
    if (addr[5:0] != 0) $fatal(1, "[axi_mem] write_line at unaligned address %h", addr);
    store[addr[39:6]] = data;
  endfunction

  function automatic void write_bytes(input addr_t addr, input logic [7:0] data[$]);
    foreach (data[i]) write_byte(addr + addr_t'(i), data[i]);
  endfunction

  function automatic void read_bytes(input addr_t addr, input int unsigned count,
                                     output logic [7:0] data[$]);
    data.delete();
    for (int unsigned i = 0; i < count; i++) data.push_back(read_byte(addr + addr_t'(i)));
  endfunction

  function automatic void clear();
    store.delete();
    wcount.delete();
    wlog.delete();
  endfunction

  // LINE FILES
  // One line per row, "<address> <data>" in hex, byte 0 in the low bits of the data.
  task automatic load_lines(input string path);
    int fd;
    int count = 0;
    int row = 0;
    string text;
    addr_t addr;
    logic [511:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[axi_mem] cannot open %s", path);
    while ($fgets(
        text, fd
    ) != 0) begin
      bit blank = 1;
      row++;
      for (int i = 0; i < text.len(); i++) begin
        byte c = text.getc(i);
        if (c != 8'h20 && c != 8'h09 && c != 8'h0a && c != 8'h0d) begin
          blank = (c == 8'h23);
          break;
        end
      end
      if (blank) continue;
      if ($sscanf(text, "%h %h", addr, data) != 2)
        $fatal(1, "[axi_mem] %s:%0d cannot be parsed", path, row);
      if (addr[5:0] != 0)
        $fatal(1, "[axi_mem] %s:%0d address %h is not 64-byte aligned", path, row, addr);
      store[addr[39:6]] = data;
      count++;
    end
    $fclose(fd);
    $display("[axi_mem] loaded %0d lines from %s", count, path);
  endtask

  // Lines never written are left out of the dump.
  task automatic dump_lines(input string path, input addr_t lo, input addr_t hi);
    int fd;
    line_t line;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "[axi_mem] cannot write %s", path);
    if (store.first(line))
      do begin
        addr_t addr = {line, 6'd0};
        if (addr >= lo && addr < hi) $fdisplay(fd, "%h %h", addr, store[line]);
      end while (store.next(
          line
      ));
    $fclose(fd);
  endtask

  // RUN-TIME SETTINGS
  task automatic set_read_port(input int unsigned port, input int unsigned latency,
                               input int unsigned ar_stall, input int unsigned r_gap,
                               input bit out_of_order, input bit interleave);
    rd_latency[port] = latency;
    ar_stall_pct[port] = ar_stall;
    r_gap_pct[port] = r_gap;
    rd_out_of_order[port] = out_of_order;
    rd_interleave[port] = interleave;
  endtask

  task automatic set_write_port(input int unsigned latency, input int unsigned aw_stall,
                                input int unsigned w_stall, input int unsigned b_gap,
                                input bit out_of_order);
    b_latency = latency;
    aw_stall_pct = aw_stall;
    w_stall_pct = w_stall;
    b_gap_pct = b_gap;
    wr_out_of_order = out_of_order;
  endtask

  // Bursts touching [lo, hi] get resp (2'b10 SLVERR, 2'b11 DECERR).
  function automatic void add_error_range(input addr_t lo, input addr_t hi, input logic [1:0] resp);
    err_q.push_back('{lo: lo, hi: hi, resp: resp, reads: 1, writes: 1, beat: EveryBeat});
  endfunction

  // The same for bursts of one direction only, for buffers that the block writes and reads back.
  function automatic void add_directed_error_range(input addr_t lo, input addr_t hi,
                                                   input logic [1:0] resp, input bit is_write);
    err_q.push_back('{lo: lo, hi: hi, resp: resp, reads: !is_write, writes: is_write, beat: EveryBeat});
  endfunction

  // Read bursts touching [lo, hi] get resp on their first beat, or with last set on the beat that
  // carries RLAST, which a planted RLAST fault moves, and OKAY on the others.
  function automatic void add_beat_error_range(input addr_t lo, input addr_t hi, input logic [1:0] resp,
                                               input bit last);
    err_q.push_back('{lo: lo, hi: hi, resp: resp, reads: 1, writes: 0, beat: last ? EndBeat : 0});
  endfunction

  function automatic void clear_error_ranges();
    err_q.delete();
  endfunction

  // Read bursts touching [lo, hi] return no beat before edge open_at. Zero holds them forever.
  function automatic void withhold(input addr_t lo, input addr_t hi,
                                   input longint unsigned open_at);
    hold_q.push_back('{lo: lo, hi: hi, open_at: (open_at == 0) ? '1 : open_at});
  endfunction

  // Read bursts touching [lo, hi], accepted or not, return their beats from edge open_at on.
  function automatic void release_reads(input addr_t lo, input addr_t hi, input longint unsigned open_at);
    foreach (hold_q[i]) if (!(hi < hold_q[i].lo || hold_q[i].hi < lo)) hold_q[i].open_at = open_at;
    foreach (rdq[i])
      if (!(hi < rdq[i].addr || burst_last_byte(rdq[i].addr, rdq[i].len, rdq[i].port == 0 ? 128 : 64) < lo))
        rdq[i].release_at = open_at;
  endfunction

  // Read bursts touching [lo, hi] return their first beat cycles later than the port latency.
  function automatic void add_read_delay(input addr_t lo, input addr_t hi, input longint unsigned cycles);
    delay_q.push_back('{lo: lo, hi: hi, cycles: cycles});
  endfunction

  function automatic void clear_withheld();
    hold_q.delete();
    delay_q.delete();
    rlast_faults.delete();
    foreach (write_hold_q[kind]) write_hold_q[kind].delete();
  endfunction

  // Read bursts touching [lo, hi] end early (RLAST on the middle beat, the rest never sent) or
  // late (no RLAST on the last beat, then one more beat that carries it).
  function automatic void add_rlast_fault(input addr_t lo, input addr_t hi, input bit early);
    rlast_faults.push_back('{lo: lo, hi: hi, early: early});
  endfunction

  // kind 0 holds AWREADY, 1 WREADY and 2 BVALID. Zero holds until release_writes().
  function automatic void withhold_write(input int unsigned kind, input addr_t lo, input addr_t hi,
                                         input longint unsigned open_at);
    write_hold_q[kind].push_back('{lo: lo, hi: hi, open_at: (open_at == 0) ? '1 : open_at,
                                   first_held: 0});
  endfunction

  function automatic void release_writes(input int unsigned kind, input longint unsigned at);
    foreach (write_hold_q[kind][i]) if (write_hold_q[kind][i].open_at > at) write_hold_q[kind][i].open_at = at;
  endfunction

  // Edges since the hold of this kind first held a burst, 0 while it has held none.
  function automatic longint unsigned write_hold_age(input int unsigned kind);
    longint unsigned age = 0;
    foreach (write_hold_q[kind][i])
      if (write_hold_q[kind][i].first_held != 0 && cycle - write_hold_q[kind][i].first_held > age)
        age = cycle - write_hold_q[kind][i].first_held;
    return age;
  endfunction

  function automatic bit write_held(input int unsigned kind, input addr_t addr,
                                    input int unsigned len);
    addr_t last = burst_last_byte(addr, len, 64);
    bit held = 0;
    foreach (write_hold_q[kind][i])
      if (!(last < write_hold_q[kind][i].lo || write_hold_q[kind][i].hi < addr) &&
          write_hold_q[kind][i].open_at > cycle) begin
        held = 1;
        if (write_hold_q[kind][i].first_held == 0) write_hold_q[kind][i].first_held = cycle;
      end
    return held;
  endfunction

  // WRITE LOG QUERIES
  function automatic int unsigned write_count(input addr_t addr);
    if (!wcount.exists(addr[39:6])) return 0;
    return wcount[addr[39:6]][addr[5:0]*8+:8];
  endfunction

  function automatic longint unsigned bytes_written(input addr_t lo, input addr_t hi);
    longint unsigned n = 0;
    for (addr_t a = lo; a < hi; a++) if (write_count(a) != 0) n++;
    return n;
  endfunction

  function automatic longint unsigned bytes_rewritten(input addr_t lo, input addr_t hi);
    longint unsigned n = 0;
    for (addr_t a = lo; a < hi; a++) if (write_count(a) > 1) n++;
    return n;
  endfunction

  function automatic bit beat_touches(input wlog_t entry, input addr_t lo, input addr_t hi);
    for (int b = 0; b < 64; b++)
    if (entry.strb[b] && entry.addr + addr_t'(b) >= lo && entry.addr + addr_t'(b) < hi) return 1;
    return 0;
  endfunction

  // Over beats with a strobed byte in [lo, hi). Zero means no such beat.
  function automatic longint unsigned first_w_cycle(input addr_t lo, input addr_t hi);
    longint unsigned c = 0;
    foreach (wlog[i])
    if (beat_touches(wlog[i], lo, hi) && (c == 0 || wlog[i].cycle < c)) c = wlog[i].cycle;
    return c;
  endfunction

  function automatic longint unsigned last_w_cycle(input addr_t lo, input addr_t hi);
    longint unsigned c = 0;
    foreach (wlog[i]) if (beat_touches(wlog[i], lo, hi) && wlog[i].cycle > c) c = wlog[i].cycle;
    return c;
  endfunction

  // Latest B acceptance, or all ones if a matching beat has no B yet.
  function automatic longint unsigned last_b_cycle(input addr_t lo, input addr_t hi);
    longint unsigned c = 0;
    foreach (wlog[i])
    if (beat_touches(wlog[i], lo, hi)) begin
      if (wlog[i].b_cycle == 0) return '1;
      if (wlog[i].b_cycle > c) c = wlog[i].b_cycle;
    end
    return c;
  endfunction

  // RANGE LOOKUP
  function automatic logic [1:0] error_resp(input addr_t lo, input addr_t hi, input bit is_write);
    foreach (err_q[i])
      if ((is_write ? err_q[i].writes : err_q[i].reads) && !(hi < err_q[i].lo || err_q[i].hi < lo))
        return err_q[i].resp;
    return RESP_OKAY;
  endfunction

  function automatic int error_beat(input addr_t lo, input addr_t hi);
    foreach (err_q[i]) if (err_q[i].reads && !(hi < err_q[i].lo || err_q[i].hi < lo)) return err_q[i].beat;
    return EveryBeat;
  endfunction

  function automatic longint unsigned read_delay(input addr_t lo, input addr_t hi);
    longint unsigned c = 0;
    foreach (delay_q[i]) if (!(hi < delay_q[i].lo || delay_q[i].hi < lo)) c += delay_q[i].cycles;
    return c;
  endfunction

  function automatic longint unsigned release_cycle(input addr_t lo, input addr_t hi);
    longint unsigned c = 0;
    foreach (hold_q[i])
    if (!(hi < hold_q[i].lo || hold_q[i].hi < lo) && hold_q[i].open_at > c) c = hold_q[i].open_at;
    return c;
  endfunction

  function automatic addr_t burst_last_byte(input addr_t addr, input int unsigned len,
                                            input int unsigned bytes);
    return (addr & ~addr_t'(bytes - 1)) + addr_t'((len + 1) * bytes) - 1;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // READ PORT
  function automatic int find_rd(input longint unsigned serial);
    foreach (rdq[i]) if (rdq[i].serial == serial) return i;
    return -1;
  endfunction

  function automatic bit rd_eligible(input int i, input int unsigned port);
    if (rdq[i].port != port || rdq[i].ready_at > cycle || rdq[i].release_at > cycle) return 0;
    for (int j = 0; j < i; j++)
    if (rdq[j].port == port && (!rd_out_of_order[port] || rdq[j].id == rdq[i].id)) return 0;
    return 1;
  endfunction

  task automatic read_step(input int unsigned port);
    int unsigned bytes = (port == 0) ? 128 : 64;
    bit presenting = rvalid_q[port];
    int count = 0;
    int pick[$];

    // beat accepted
    if (rvalid_q[port] && rready_in[port] && cur_rd[port] == StraySerial) begin
      presenting = 0;
      stray_taken[port] = cycle;
      stray_beats++;
    end else if (rvalid_q[port] && rready_in[port]) begin
      int i = find_rd(cur_rd[port]);
      presenting = 0;
      rd_beats++;
      if (rdq[i].beat == rdq[i].end_beat) begin
        rdq.delete(i);
        open_rd_valid[port] = 0;
      end else begin
        rdq[i].beat++;
        open_rd[port] = rdq[i].serial;
        open_rd_valid[port] = 1;
      end
    end

    // address accepted
    if (arvalid_in[port] && arready_q[port]) begin
      rd_burst_t b;
      addr_t last = burst_last_byte(araddr_in[port], arlen_in[port], bytes);
      b.port = port;
      b.id = arid_in[port];
      b.addr = araddr_in[port];
      b.len = arlen_in[port];
      b.beat = 0;
      b.ready_at = cycle + ((rd_latency[port] == 0) ? 0 : rd_latency[port] - 1) +
          read_delay(araddr_in[port], last);
      b.release_at = release_cycle(araddr_in[port], last);
      b.resp = error_resp(araddr_in[port], last, 1'b0);
      b.resp_beat = error_beat(araddr_in[port], last);
      b.serial = rd_serial++;
      b.end_beat = b.len;
      foreach (rlast_faults[r])
        if (!(last < rlast_faults[r].lo || rlast_faults[r].hi < araddr_in[port])) begin
          if (!rlast_faults[r].early) b.end_beat = b.len + 1;
          else if (b.len != 0) b.end_beat = b.len / 2;
        end
      rdq.push_back(b);
    end

    // stray beat
    if (!presenting && stray_at[port] != 0 && cycle >= stray_at[port]) begin
      bit used[16] = '{default: 0};
      int free[$];
      foreach (rdq[i]) if (rdq[i].port == port) used[rdq[i].id] = 1;
      foreach (used[id]) if (!used[id] && stray_prefer[port][id]) free.push_back(id);
      if (free.size() == 0) foreach (used[id]) if (!used[id]) free.push_back(id);
      if (free.size() != 0) begin
        stray_open[port] = 0;
        foreach (rdq[i]) if (rdq[i].port == port) stray_open[port]++;
        stray_id[port] = 4'(free[$urandom_range(free.size() - 1)]);
        stray_at[port] = 0;
        presenting = 1;
        rvalid_q[port] <= 1'b1;
        rid_q[port] <= stray_id[port];
        rdata_q[port] <= {32{32'h5a5a_0f0f}};
        rresp_q[port] <= RESP_OKAY;
        rlast_q[port] <= 1'b1;
        cur_rd[port] = StraySerial;
      end
    end

    // next beat
    rd_withheld_q[port] <= 1'b0;
    if (!presenting) begin
      if (open_rd_valid[port] && !rd_interleave[port]) pick.push_back(find_rd(open_rd[port]));
      else foreach (rdq[i]) if (rd_eligible(i, port)) pick.push_back(i);
      if (pick.size() != 0 && !chance(r_gap_pct[port])) begin
        int i = pick[$urandom_range(pick.size()-1)];
        addr_t base = (rdq[i].addr & ~addr_t'(bytes - 1)) + addr_t'(rdq[i].beat * bytes);
        logic [1023:0] data = '0;
        for (int k = 0; k < bytes / 64; k++) begin
          addr_t line_addr = base + addr_t'(64 * k);
          if (!store.exists(line_addr[39:6])) unwritten_reads++;
          data[512*k+:512] = read_line(line_addr);
        end
        rvalid_q[port] <= 1'b1;
        rid_q[port] <= rdq[i].id;
        rdata_q[port] <= data;
        rresp_q[port] <= (rdq[i].resp_beat == EveryBeat || rdq[i].resp_beat == int'(rdq[i].beat) ||
                          (rdq[i].resp_beat == EndBeat && rdq[i].beat == rdq[i].end_beat)) ?
            rdq[i].resp : RESP_OKAY;
        rlast_q[port] <= (rdq[i].beat == rdq[i].end_beat);
        if (rdq[i].beat == rdq[i].end_beat && rdq[i].end_beat < rdq[i].len) rlast_early_bursts++;
        if (rdq[i].beat == rdq[i].end_beat && rdq[i].end_beat > rdq[i].len) rlast_late_bursts++;
        cur_rd[port] = rdq[i].serial;
      end else begin
        rvalid_q[port] <= 1'b0;
        rlast_q[port]  <= 1'b0;
        rd_withheld_q[port] <= pick.size() != 0;
      end
    end

    // address ready
    foreach (rdq[i]) if (rdq[i].port == port) count++;
    arready_q[port] <= (count < rd_depth) && !chance(ar_stall_pct[port]) &&
        !(presenting && cur_rd[port] == StraySerial);
  endtask

  // WRITE PORT
  function automatic bit b_eligible(input int i);
    if (bq[i].ready_at > cycle) return 0;
    if (write_held(2, bq[i].addr, bq[i].len)) begin
      write_held_cycles[2]++;
      return 0;
    end
    for (int j = 0; j < i; j++) if (!wr_out_of_order || bq[j].id == bq[i].id) return 0;
    return 1;
  endfunction

  // The beat belongs to the oldest accepted burst still short of data.
  task automatic take_beat(input longint unsigned accepted, input logic [511:0] data,
                           input logic [63:0] strb);
    addr_t base = (awq[0].addr & ~addr_t'(63)) + addr_t'(awq[0].beat * 64);
    logic [511:0] count = wcount.exists(base[39:6]) ? wcount[base[39:6]] : '0;
    for (int b = 0; b < 64; b++)
      if (strb[b]) begin
        if (awq[0].resp == RESP_OKAY) write_byte(base + addr_t'(b), data[8*b+:8]);
        if (count[8*b+:8] != 8'hff) count[8*b+:8]++;
      end
    wcount[base[39:6]] = count;
    if (awq[0].beat == 0) awq[0].log_first = wlog.size();
    wlog.push_back('{cycle: accepted, addr: base, strb: strb, id: awq[0].id,
                   serial: awq[0].serial, resp: awq[0].resp, b_cycle: 0});
    wr_beats++;
    if (awq[0].beat == awq[0].len) begin
      wr_burst_t done = awq.pop_front();
      done.ready_at = cycle + ((b_latency == 0) ? 0 : b_latency - 1);
      bq.push_back(done);
    end else awq[0].beat++;
  endtask

  function automatic bit early_burst_complete();
    foreach (wbuf[i]) if (wbuf[i].last) return 1;
    return 0;
  endfunction

  task automatic write_step();
    bit presenting = bvalid_q;
    int pick[$];

    // data beat
    if (wr_wvalid && wready_q) begin
      if (awq.size() != 0) take_beat(cycle, wr_wdata, wr_wstrb);
      else begin
        wbuf.push_back('{cycle: cycle, data: wr_wdata, strb: wr_wstrb, last: wr_wlast});
        early_beats++;
      end
    end

    // address
    if (wr_awvalid && wr_awready) begin
      wr_burst_t b;
      b.id = wr_awid;
      b.addr = wr_awaddr;
      b.len = wr_awlen;
      b.beat = 0;
      b.resp = error_resp(wr_awaddr, burst_last_byte(wr_awaddr, wr_awlen, 64), 1'b1);
      b.serial = wr_serial++;
      b.log_first = 0;
      b.ready_at = '1;
      awq.push_back(b);
      while (wbuf.size() != 0 && awq.size() != 0) begin
        wbeat_t early = wbuf.pop_front();
        take_beat(early.cycle, early.data, early.strb);
      end
    end

    // response
    if (bvalid_q && wr_bready) begin
      presenting = 0;
      foreach (bq[i])
      if (bq[i].serial == cur_b) begin
        for (int k = 0; k <= bq[i].len; k++) wlog[bq[i].log_first+k].b_cycle = cycle;
        bq.delete(i);
        break;
      end
    end
    if (!presenting) begin
      foreach (bq[i]) if (b_eligible(i)) pick.push_back(i);
      if (pick.size() != 0 && !chance(b_gap_pct)) begin
        int i = pick[$urandom_range(pick.size()-1)];
        bvalid_q <= 1'b1;
        bid_q <= bq[i].id;
        bresp_q <= bq[i].resp;
        cur_b = bq[i].serial;
      end else bvalid_q <= 1'b0;
    end

    // ready
    awready_q <= (awq.size() + bq.size() < wr_depth) && !chance(aw_stall_pct);
    wready_q  <= (awq.size() != 0 || (w_early && !early_burst_complete() && wbuf.size() < 256))
        && !chance(
        w_stall_pct
    ) && !(awq.size() != 0 && write_held(1, awq[0].addr, awq[0].len));
    if (awq.size() != 0 && write_held(1, awq[0].addr, awq[0].len)) write_held_cycles[1]++;
  endtask

  // The address on AW is checked between edges, so that AWREADY can be refused for that burst.
  always @(negedge clk) begin
    aw_blocked <= rst_n && wr_awvalid && write_held(0, wr_awaddr, wr_awlen);
    if (rst_n && wr_awvalid && write_held(0, wr_awaddr, wr_awlen)) write_held_cycles[0]++;
  end

  // Outstanding bursts are dropped in reset, because AXI resets both sides together.
  task automatic drop_all();
    rdq.delete();
    awq.delete();
    bq.delete();
    wbuf.delete();
    open_rd_valid = '{0, 0};
    stray_at = '{0, 0};
    arready_q <= '0;
    rvalid_q  <= '0;
    rlast_q   <= '0;
    rd_withheld_q <= '0;
    awready_q <= 1'b0;
    wready_q  <= 1'b0;
    bvalid_q  <= 1'b0;
  endtask

  // MAIN LOOP
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) drop_all();
    else begin
      read_step(0);
      read_step(1);
      write_step();
    end
  end
endmodule
