  // ABORT SWEEP TESTS
  // Included in kt_tb_top after the other test files, whose helpers these tests reuse.

  // ABORTS ACROSS A SPLIT-TILE JOB
  // A job of 64 antennas and 16 layers reads every RB as two halves: the first with channel lines
  // 0 to 23 of each layer and every sample row, the second with channel lines 24 to 47. One read
  // of the job fails at a point of the sweep, and the failing burst may be held for a while past
  // its address handshake, so that the abort falls later in the job's run. The jobs behind it, and
  // in some points the job ahead, must end OK and bit-exact within their cycle bounds.
  // The aborted job must end with the status record of its read error, and no read of the job
  // may be issued after that record.
  //
  // The state of the job's reads at the abort is taken from the ports: per RB, the channel lines
  // of each half and the sample beats that have landed, and whether the second half has had an
  // address handshake. An RB whose first half has landed while its second half has not been
  // requested waits for a free page of the channel tile buffer. An abort meets that state only
  // while a read of an earlier half is outstanding, so the last points hold a burst of an earlier
  // half until a later RB shows the state at the ports. The memory returns bursts out of order in
  // these points, because a held burst would otherwise stop every later burst of its port.
  localparam int unsigned WideRbs = 6;
  localparam int unsigned WideHalfLines = 16 * 24;  // channel lines of one half at 16 layers
  localparam int unsigned WideSampleBeats = 12 * 24;  // sample beats of one RB at 64 antennas
  localparam int unsigned WideTimeout = 3000;

  kt_tb_job        wide_job;  // job whose reads are followed, null for none
  int unsigned     wide_chn_lines[2*WideRbs];  // landed channel lines, index 2 RB + half
  longint unsigned wide_chn_ar[2*WideRbs];  // first address handshake of each half
  int unsigned     wide_smp_beats[WideRbs];
  longint unsigned wide_llr_lines = 0;  // LLR lines of the job in accepted write bursts
  addr_t           wide_fail_lo = '1;  // byte range of the failing read
  addr_t           wide_fail_hi = '0;
  longint unsigned wide_fail_ar = 0;  // address handshake of the failing burst
  longint unsigned wide_abort = 0;  // edge of the failing beat, or the timeout of the burst
  string           wide_state = "";
  int unsigned     wide_late_reads = 0;  // address handshakes of the job's inputs after the abort
  longint unsigned wide_last_late = 0;
  addr_t           wide_id_addr[2][16];
  int unsigned     wide_id_beat[2][16];
  int unsigned     wide_id_len[2][16];
  bit              wide_id_failing[2][16];
  bit              wide_between_now = 0;  // some RB has its first half landed and no second-half address

  // sweep tallies of the states met at the aborts
  int unsigned     wide_none_landed = 0;
  int unsigned     wide_first_only = 0;
  int unsigned     wide_between_halves = 0;
  int unsigned     wide_upper_open = 0;
  int unsigned     wide_llr_started = 0;
  int unsigned     wide_last_rb = 0;

  // RB and half of a channel byte of the followed job, or -1
  function automatic int wide_chn_half(input addr_t a);
    longint unsigned offset, in_row;
    if (a < wide_job.get_addr('h38)) return -1;
    offset = a - wide_job.get_addr('h38);
    in_row = offset % wide_job.word['h40/4];
    if (offset >= longint'(wide_job.layers) * wide_job.word['h40/4] || in_row >= 3072 * wide_job.rbs) return -1;
    return int'(in_row / 3072) * 2 + int'((in_row % 3072) / 1536);
  endfunction

  function automatic int wide_smp_rb(input addr_t a);
    longint unsigned offset, in_row;
    if (a < wide_job.get_addr('h28)) return -1;
    offset = a - wide_job.get_addr('h28);
    in_row = offset % wide_job.word['h30/4];
    if (offset >= 12 * longint'(wide_job.word['h30/4]) || in_row >= 3072 * wide_job.rbs) return -1;
    return int'(in_row / 3072);
  endfunction

  function automatic longint unsigned wide_llr_total();
    longint unsigned total = 0;
    for (int unsigned l = 0; l < wide_job.layers; l++) total += (wide_job.llr_bytes(l) + 63) / 64;
    return total;
  endfunction

  // Read state of every RB of the followed job, with the tallies of the sweep.
  function automatic void wide_snapshot(input longint unsigned edge_at);
    bit none = 1, first_only = 0, between = 0, open = 0, last;
    string text = "", met = "";
    for (int unsigned r = 0; r < wide_job.rbs; r++) begin
      bit first_landed = wide_chn_lines[2*r] == WideHalfLines && wide_smp_beats[r] == WideSampleBeats;
      if (wide_chn_lines[2*r] != 0 || wide_chn_lines[2*r+1] != 0) none = 0;
      if (wide_chn_ar[2*r] != 0 && wide_chn_ar[2*r+1] == 0) first_only = 1;
      if (first_landed && wide_chn_ar[2*r+1] == 0) between = 1;
      if (first_landed && wide_chn_ar[2*r+1] != 0 && wide_chn_lines[2*r+1] < WideHalfLines) open = 1;
      if (wide_chn_ar[2*r] == 0 && wide_smp_beats[r] == 0) text = {text, $sformatf(" RB%0d -,", r)};
      else
        text = {text, $sformatf(" RB%0d %0d/%0d", r, wide_chn_lines[2*r], wide_smp_beats[r]),
                wide_chn_ar[2*r+1] == 0 ? " upper -," : $sformatf(" upper %0d,", wide_chn_lines[2*r+1])};
    end
    last = wide_chn_lines[2*(wide_job.rbs-1)] == WideHalfLines;
    wide_abort = edge_at;
    wide_state = $sformatf("%s %0d of %0d LLR lines issued", text, wide_llr_lines, wide_llr_total());

    // states met
    if (none) met = {met, " none landed,"};
    if (first_only) met = {met, " first half only,"};
    if (between) met = {met, " between halves,"};
    if (open) met = {met, " second half open,"};
    if (wide_llr_lines != 0) met = {met, " LLRs started,"};
    if (last) met = {met, " last RB landed,"};
    wide_state = {wide_state, ", met:", met == "" ? " none of the tallied states" : met.substr(0, met.len() - 2)};
    if (none) wide_none_landed++;
    if (first_only) wide_first_only++;
    if (between) wide_between_halves++;
    if (open) wide_upper_open++;
    if (wide_llr_lines != 0) wide_llr_started++;
    if (last) wide_last_rb++;
  endfunction

  // PORT MONITOR
  always @(posedge clk)
    if (rst_n && wide_job != null) begin
      automatic longint unsigned now = u_clkrst.cycle + 1;

      // address handshakes
      for (int port = 0; port < 2; port++) begin
        automatic bit hs = port == 0 ? smp_arvalid && smp_arready : chn_arvalid && chn_arready;
        automatic logic [3:0] id = port == 0 ? smp_arid : chn_arid;
        automatic addr_t a = port == 0 ? smp_araddr : chn_araddr;
        automatic int unsigned len = port == 0 ? smp_arlen : chn_arlen;
        automatic addr_t last = a + addr_t'((len + 1) * (port == 0 ? 128 : 64)) - 1;
        if (hs) begin
          wide_id_addr[port][id] = a;
          wide_id_beat[port][id] = 0;
          wide_id_len[port][id] = len;
          wide_id_failing[port][id] = !(last < wide_fail_lo || wide_fail_hi < a);
          if (wide_id_failing[port][id]) wide_fail_ar = now;
          if (port == 1 && wide_chn_half(a) >= 0 && wide_chn_ar[wide_chn_half(a)] == 0)
            wide_chn_ar[wide_chn_half(a)] = now;
          if (wide_abort != 0 && now > wide_abort && (port == 0 ? wide_smp_rb(a) : wide_chn_half(a)) >= 0) begin
            wide_late_reads++;
            wide_last_late = now;
          end
        end
      end

      // read beats, counted until the abort
      for (int port = 0; port < 2; port++) begin
        automatic bit hs = port == 0 ? smp_rvalid && smp_rready : chn_rvalid && chn_rready;
        automatic logic [3:0] id = port == 0 ? smp_rid : chn_rid;
        automatic logic [1:0] resp = port == 0 ? smp_rresp : chn_rresp;
        automatic logic rlast = port == 0 ? smp_rlast : chn_rlast;
        if (hs) begin
          automatic addr_t a = wide_id_addr[port][id] + addr_t'(wide_id_beat[port][id] * (port == 0 ? 128 : 64));
          automatic bit fails = wide_id_failing[port][id] &&
              (resp != 2'b00 || (rlast && wide_id_beat[port][id] < wide_id_len[port][id]));
          if (wide_abort == 0 && fails) wide_snapshot(now);
          else if (wide_abort == 0 && port == 1 && wide_chn_half(a) >= 0) wide_chn_lines[wide_chn_half(a)]++;
          else if (wide_abort == 0 && port == 0 && wide_smp_rb(a) >= 0) wide_smp_beats[wide_smp_rb(a)]++;
          wide_id_beat[port][id]++;
        end
      end

      wide_between_now = 0;
      for (int unsigned r = 0; r < wide_job.rbs; r++)
        if (wide_chn_lines[2*r] == WideHalfLines && wide_smp_beats[r] == WideSampleBeats && wide_chn_ar[2*r+1] == 0)
          wide_between_now = 1;

      // LLR write bursts
      if (wr_awvalid && wr_awready && wide_abort == 0 && wr_awaddr >= wide_job.llr_addr &&
          wr_awaddr < wide_job.llr_addr + addr_t'(wide_job.layers * wide_job.llr_stride))
        wide_llr_lines += wr_awlen + 1;
    end

  // One point of the sweep. The read fails at line (beat on the sample port) of channel layer or
  // sample symbol row of RB rb. kind is the model's read error code: 1 SLVERR, 2 DECERR, 3 no
  // response for TIMEOUT cycles, 4 RLAST early. A failing burst with hold above 0 is released that
  // many cycles after its address handshake, with hold -1 once the write port has taken no beat for
  // 2,000 cycles, and with hold -2 once an RB waits between its halves, or after 4,000 cycles.
  // memory picks the read ports of the point: 0 latency 50 with stalls and bursts returned out of
  // order, 1 latency 8 without stalls and out of order, 2 latency 50 with stalls and in order.
  // leading submits a job of 64 antennas, 16 layers and 2 RBs ahead of the followed job.
  task automatic abort_wide_phase(input int unsigned point, input bit on_channel, input int unsigned rb,
                                  input bit upper, input int unsigned row, input int unsigned line,
                                  input int unsigned kind, input int hold, input bit leading, input int unsigned memory = 0);
    string kinds[5] = '{"", "SLVERR", "DECERR", "timeout", "RLAST early"};
    string where, how;
    kt_tb_job ahead, j, behind[2];
    addr_t at;
    longint unsigned start, extra;
    int jitter = hold > 0 ? $urandom_range(0, 40) : 0;

    if (leading) begin
      ahead = new_job(64, 16, 2);
      submit(ahead);
    end
    j = new_job(64, 16, WideRbs);
    at = on_channel ? j.get_addr('h38) + addr_t'(row * j.word['h40/4] + 3072 * rb + 1536 * upper + 64 * line) :
                      j.get_addr('h28) + addr_t'(row * j.word['h30/4] + 3072 * rb + 128 * line);
    wide_fail_lo = at;
    wide_fail_hi = at + (on_channel ? 63 : 127);

    // failing read, held where the point asks
    case (kind)
      1, 2: add_error(wide_fail_lo, wide_fail_hi, 0, kind);
      3: kt_model_err_add(64'(wide_fail_lo), 64'(wide_fail_hi), 0, 3);
      default: begin
        u_mem.add_rlast_fault(wide_fail_lo, wide_fail_hi, 1'b1);
        kt_model_err_add(64'(wide_fail_lo), 64'(wide_fail_hi), 0, 4);
        u_axi_chk.u_chn.rlast_faults_planted = 1;
        u_axi_chk.u_smp.rlast_faults_planted = 1;
      end
    endcase
    if (kind == 3 || hold != 0) u_mem.withhold(wide_fail_lo, wide_fail_hi, 0);
    if (kind == 3) begin
      reg_write(RegTimeout, WideTimeout);
      timeout = WideTimeout;
    end
    extra = kind == 3 ? 3 * WideTimeout : 0;
    extra += hold > 0 ? longint'(hold + jitter) : hold < 0 ? 40_000 : 0;
    if (memory == 1) set_memory(8, 8, 0, 1);
    if (memory == 2) set_memory(50, 50, 5, 0);
    j.extra_cycles = extra;

    // the followed job, then the healthy jobs behind it
    wide_job = j;
    foreach (wide_chn_lines[i]) begin
      wide_chn_lines[i] = 0;
      wide_chn_ar[i] = 0;
    end
    foreach (wide_smp_beats[i]) wide_smp_beats[i] = 0;
    foreach (wide_id_failing[port, id]) wide_id_failing[port][id] = 0;
    wide_llr_lines = 0;
    wide_late_reads = 0;
    wide_last_late = 0;
    wide_fail_ar = 0;
    wide_abort = 0;
    submit(j);
    behind[0] = new_job(64, 16, 2);
    case ($urandom_range(0, 3))
      0: behind[1] = new_job(64, $urandom_range(9, 16), 1);
      1: behind[1] = new_job(64, 8, 2);
      2: behind[1] = new_job(32, 16, 1);
      default: behind[1] = new_job(16, $urandom_range(1, 16), 2);
    endcase
    foreach (behind[i]) submit(behind[i]);
    where = on_channel ? $sformatf("channel RB %0d %s layer %0d", rb, upper ? "upper" : "lower", row) :
                         $sformatf("sample RB %0d symbol %0d", rb, row);
    if (hold == 0) how = "not held";
    else if (hold > 0) how = $sformatf("held %0d cycles", hold + jitter);
    else if (hold == -1) how = "held until the writes stall";
    else how = "held until an RB waits between its halves";
    if (leading) how = {how, ", behind a 16-layer job"};
    if (memory == 1) how = {how, ", fast memory"};
    if (memory == 2) how = {how, ", bursts returned in order"};
    $display("[tb] abort point %0d: %s on %s line %0d of job %0h at %h, %s", point, kinds[kind], where, line,
             j.job_id, at, how);
    arm_watchdog(extra);
    doorbell();

    // release of the held burst
    start = cycle;
    if (kind == 3 || hold != 0) begin
      while (wide_fail_ar == 0 && cycle - start < 200_000) @(posedge clk);
      if (wide_fail_ar == 0) fail($sformatf("point %0d: the failing burst was never issued", point));
    end
    if (kind == 3) begin
      while (cycle < wide_fail_ar + WideTimeout && wide_abort == 0) @(posedge clk);
      if (wide_abort == 0) wide_snapshot(wide_fail_ar + WideTimeout);
      while (j.finish == 0 && cycle - start < 200_000) @(posedge clk);
      u_mem.release_reads(wide_fail_lo, wide_fail_hi, u_mem.cycle + 1);
    end else if (hold > 0) begin
      while (cycle < wide_fail_ar + longint'(hold + jitter)) @(posedge clk);
      u_mem.release_reads(wide_fail_lo, wide_fail_hi, u_mem.cycle + 1);
    end else if (hold == -2) begin
      while (!wide_between_now && cycle - wide_fail_ar < 4000) @(posedge clk);
      if (!wide_between_now) $display("[tb] abort point %0d: no RB waited between its halves in 4000 cycles", point);
      u_mem.release_reads(wide_fail_lo, wide_fail_hi, u_mem.cycle + 1);
    end else if (hold < 0) begin
      longint unsigned beats = u_mem.wr_beats, quiet = cycle;
      while (cycle - quiet < 2000 && cycle - start < 200_000) begin
        u_clkrst.wait_cycles(100);
        if (u_mem.wr_beats != beats) begin
          beats = u_mem.wr_beats;
          quiet = cycle;
        end
      end
      u_mem.release_reads(wide_fail_lo, wide_fail_hi, u_mem.cycle + 1);
    end

    close_batch();
    if (memory != 0) set_memory(50, 50, 5, 1);
    if (wide_abort == 0) fail($sformatf("point %0d: no read of job %0h failed", point, j.job_id));
    else
      $display("[tb] abort point %0d at edge %0d, %0d cycles after the failing address:%s", point, wide_abort,
               wide_abort - wide_fail_ar, wide_state);
    if (wide_late_reads != 0)
      $display("[tb] abort point %0d: %0d reads of the job issued after the abort, the last %0d cycles after it",
               point, wide_late_reads, wide_last_late - wide_abort);
    if (wide_last_late != 0 && wide_last_late >= j.finish)
      fail($sformatf("point %0d: a read of job %0h was issued at edge %0d, after its status record at %0d",
                     point, j.job_id, wide_last_late, j.finish));
    expect_eq($sformatf("model code of the job aborted at point %0d", point), j.code,
              kind == 4 ? CodeSequenceError : CodeAborted);

    // the late response of a timed-out burst must have come before its ID is needed again
    if (kind == 3) begin
      u_clkrst.wait_cycles(2000);
      reg_write(RegTimeout, 65536);
      timeout = 65536;
    end
    wide_job = null;
    wide_fail_lo = '1;
    wide_fail_hi = '0;
    u_axi_chk.u_chn.rlast_faults_planted = 0;
    u_axi_chk.u_smp.rlast_faults_planted = 0;
    clear_errors();
  endtask

  task automatic test_abort_wide();
    string missed;
    set_memory(50, 50, 5, 1);
    configure(40'h00_00A0_0000, 8, 65536);

    // the first reads of the job, with a job ahead on the first
    // Point 0 returns bursts in order, so that no other channel beat of the job lands ahead of the
    // failing one.
    abort_wide_phase(0, 1, 0, 0, 0, 0, 1, 0, 1, 2);
    abort_wide_phase(1, 0, 0, 0, 0, 0, 2, 0, 0);
    abort_wide_phase(2, 1, 0, 0, 15, 23, 2, 400, 0);
    abort_wide_phase(3, 1, 0, 1, 0, 0, 1, 0, 1);

    // RB 1, first half, then its second half held ever longer
    abort_wide_phase(4, 1, 1, 0, 3, 10, 1, 0, 0);
    abort_wide_phase(5, 1, 1, 0, 8, 12, 2, 800, 0);
    abort_wide_phase(6, 1, 1, 1, 9, 5, 1, 0, 0);
    abort_wide_phase(7, 1, 1, 1, 9, 5, 1, 200, 0);
    abort_wide_phase(8, 1, 1, 1, 9, 5, 2, 400, 0);
    abort_wide_phase(9, 1, 1, 1, 9, 5, 1, 700, 0);
    abort_wide_phase(10, 1, 1, 1, 9, 5, 1, 1000, 1);
    abort_wide_phase(11, 1, 1, 1, 9, 5, 2, 1500, 0);

    // RB 2 by every cause
    abort_wide_phase(12, 0, 2, 0, 6, 11, 2, 0, 0);
    abort_wide_phase(13, 1, 2, 1, 12, 20, 3, 0, 0);
    abort_wide_phase(14, 1, 2, 0, 5, 7, 4, 0, 0);

    // the last RB, up to its last LLR lines
    abort_wide_phase(15, 1, WideRbs - 1, 0, 0, 0, 1, 600, 0);
    abort_wide_phase(16, 1, WideRbs - 1, 1, 15, 23, 1, -1, 0);
    abort_wide_phase(17, 1, WideRbs - 1, 1, 7, 23, 3, 0, 1);

    // an earlier read held until a later RB waits between its halves, then a timeout and an early
    // RLAST in the same state
    abort_wide_phase(18, 1, 0, 0, 15, 23, 1, -2, 0);
    abort_wide_phase(19, 1, 1, 0, 8, 12, 2, -2, 0, 1);
    abort_wide_phase(20, 1, 2, 0, 15, 0, 1, -2, 1, 1);
    abort_wide_phase(21, 0, 1, 0, 11, 23, 1, -2, 0);
    abort_wide_phase(22, 1, 1, 1, 9, 5, 1, -2, 0, 1);
    abort_wide_phase(23, 1, 1, 0, 15, 23, 3, 0, 0);
    abort_wide_phase(24, 1, 2, 0, 14, 20, 4, -2, 0);

    $display("[tb] abort sweep: %0d points before any channel line landed, %0d before the second half of a requested RB was requested, %0d between the landed first half of an RB and its second half, %0d with a second half partly landed, %0d after LLR writes began, %0d with the last RB's first half landed",
             wide_none_landed, wide_first_only, wide_between_halves, wide_upper_open, wide_llr_started, wide_last_rb);
    missed = "";
    if (wide_none_landed == 0) missed = {missed, " none landed,"};
    if (wide_first_only == 0) missed = {missed, " first half only,"};
    if (wide_between_halves == 0) missed = {missed, " between halves,"};
    if (wide_upper_open == 0) missed = {missed, " second half open,"};
    if (wide_llr_started == 0) missed = {missed, " LLRs started,"};
    if (wide_last_rb == 0) missed = {missed, " last RB landed,"};
    if (missed != "") fail({"the sweep met no abort in the states", missed.substr(0, missed.len() - 2)});
  endtask

  initial begin
    enter_test_process();
    if (test_is("top_abort_wide")) test_abort_wide();
    leave_test_process();
  end
