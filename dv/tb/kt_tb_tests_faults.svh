  // FAULT TESTS
  // Included in kt_tb_top after the other test files, whose helpers these tests reuse.

  // EDGE MONITOR
  // Handshakes are taken at the rising edge that completes them, numbered by the clock block's
  // count, which its own edge has not yet advanced. irq is taken at the falling edge, where cycle
  // is the rising edge that raised it.
  longint unsigned irq_rise = 0;  // last edge that raised irq
  bit              irq_level = 0;
  int unsigned     held_port = 0;  // read bursts of this port inside [held_lo, held_hi] are kept
  addr_t           held_lo = '1;
  addr_t           held_hi = '0;
  longint unsigned held_ar_edge[$];
  addr_t           held_ar_addr[$];
  addr_t           watch_line = '1;  // status line whose AW and B edges are kept
  longint unsigned watch_aw_edge = 0;
  longint unsigned watch_b_edge = 0;
  logic [33:0]     line_of_id[16];
  longint unsigned pop_edge = 0;  // last ERRLOG_POP write
  longint unsigned doorbell_edge = 0;  // last PROD_IDX write

  always @(negedge clk)
    if (!rst_n) irq_level = 0;
    else begin
      if (irq && !irq_level) irq_rise = cycle;
      irq_level = irq;
    end

  always @(posedge clk)
    if (rst_n) begin
      automatic longint unsigned now = u_clkrst.cycle + 1;
      if (held_port == 0 ? smp_arvalid && smp_arready && smp_araddr >= held_lo && smp_araddr <= held_hi :
                           chn_arvalid && chn_arready && chn_araddr >= held_lo && chn_araddr <= held_hi) begin
        held_ar_edge.push_back(now);
        held_ar_addr.push_back(held_port == 0 ? smp_araddr : chn_araddr);
      end
      if (wr_bvalid && wr_bready && line_of_id[wr_bid] == watch_line[39:6]) watch_b_edge = now;
      if (wr_awvalid && wr_awready) begin
        line_of_id[wr_awid] = wr_awaddr[39:6];
        if (wr_awaddr[39:6] == watch_line[39:6]) watch_aw_edge = now;
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite) begin
        if (apb_paddr[11:2] == RegErrlogPop[11:2]) pop_edge = now;
        if (apb_paddr[11:2] == RegProdIdx[11:2]) doorbell_edge = now;
      end
    end

  // An APB write that completes at the given rising edge, driven straight onto the bus, so that
  // no other access may be pending. The setup phase starts two edges earlier.
  task automatic write_at_edge(input logic [11:0] addr, input logic [31:0] data, input longint unsigned at);
    logic [31:0] unused;
    logic err;
    if (cycle + 3 > at) begin
      fail($sformatf("APB write at %03h planned for edge %0d, too late at %0d", addr, at, cycle));
      return;
    end
    while (cycle + 3 < at) @(negedge clk);
    u_apb.transfer(1'b1, addr, data, 4'hf, unused, err);
    if (err) fail($sformatf("PSLVERR on the APB write at %03h", addr));
    @(negedge clk);
  endtask

  // Checks and counters of jobs that finished outside close_batch, without their log entries,
  // which the tests below follow themselves in log_queue.
  function automatic void settle_jobs();
    foreach (jobs[i])
      if (!jobs[i].checked && !jobs[i].killed && jobs[i].finish != 0) begin
        if (jobs[i].has_status() && !jobs[i].status_failed) begin
          jobs_done++;
          irq_expect |= IrqDone;
          if (jobs[i].code != CodeOk) begin
            jobs_failed++;
            irq_expect |= IrqJobError;
          end
        end
        check_job(i);
      end
  endfunction

  function automatic logic [511:0] status_line(input kt_tb_job j);
    return u_mem.read_line(j.status_addr);
  endfunction

  // STRAY READ BEATS
  // The memory sends one beat with RLAST on an ID that has no burst outstanding, while a job reads
  // its tiles on that port: an ID never used since reset, or one whose last burst has ended, so
  // that the beat follows the last beat of that burst. Such a beat is dropped without an
  // error or an effect on any job, so both jobs must end OK and bit-exact with no error log entry.
  logic [15:0] ids_used[2];  // IDs with an address handshake on each read port since reset

  always @(negedge clk)
    if (!rst_n) ids_used = '{16'h0, 16'h0};
    else begin
      if (smp_arvalid && smp_arready) ids_used[0][smp_arid] = 1'b1;
      if (chn_arvalid && chn_arready) ids_used[1][chn_arid] = 1'b1;
    end

  task automatic stray_phase(input int unsigned port, input bit reused);
    kt_tb_job j = new_job(32, 4, 8);
    string name = port == 0 ? "sample" : "channel";
    longint unsigned start, taken_before = u_mem.stray_taken[port];
    logic [15:0] wanted;
    submit(j);
    submit(healthy_job());
    arm_watchdog(0);
    doorbell();

    // a used ID once 96 more read beats have come, a fresh one at once
    start = cycle;
    while (j.arrival == 0 && cycle - start < 100_000) @(posedge clk);
    if (reused) begin
      longint unsigned beats = u_mem.rd_beats;
      while (u_mem.rd_beats < beats + 4 * 24 && cycle - start < 100_000) @(posedge clk);
    end
    @(negedge clk);
    wanted = reused ? ids_used[port] : ~ids_used[port];
    if (wanted == 0) fail($sformatf("no %s ID to send a stray beat on", reused ? "used" : "unused"));
    u_mem.stray_prefer[port] = wanted;
    u_mem.stray_at[port] = u_mem.cycle;
    while (u_mem.stray_taken[port] == taken_before && cycle - start < 200_000) @(posedge clk);
    $display("[tb] stray beat on %s ID %0d at edge %0d, %0d bursts of the port outstanding, job %0h status %s",
             name, u_mem.stray_id[port], u_mem.stray_taken[port], u_mem.stray_open[port], j.job_id,
             j.finish == 0 ? "not yet written" : "already written");
    if (u_mem.stray_taken[port] == taken_before) fail("stray beat never sent");
    else if (!wanted[u_mem.stray_id[port]] || j.finish != 0 || (reused && u_mem.stray_open[port] == 0))
      fail("stray beat not sent as planned: wrong kind of ID, no burst outstanding or job already done");
    close_batch();
  endtask

  task automatic test_stray_beat();
    set_memory(50, 50, 5, 1);
    configure(40'h00_008C_0000, 8, 65536);
    u_axi_chk.u_smp.stray_beats_planted = 1;
    u_axi_chk.u_chn.stray_beats_planted = 1;
    stray_phase(0, 0);
    stray_phase(1, 0);
    stray_phase(0, 1);
    stray_phase(1, 1);
    stray_phase(1, 1);
    stray_phase(0, 1);
  endtask

  // ERROR LOG POP MEETING AN ENTRY
  // A rejected descriptor adds its entry a little after its status response while nothing else
  // runs, and irq, with only ERRLOG enabled, rises at the edge of the entry. Each doorbell is
  // written at a planned edge, with an ERRLOG_POP planned at the edge that the last entry's delay
  // from its doorbell predicts, plus an offset, first with a few entries in the log and then with
  // a full log. The entry's edge is measured where irq rose. The expected log follows each pop and
  // entry in the order of their edges, and both take effect when they meet, the pop freeing a
  // place in a full log. A full log drops an entry only when the pop comes after it, which raises
  // no irq, so a drop is allowed only where the pop came after the status response.
  bit          log_overflow = 0;  // expected overflow bit beside log_queue

  function automatic void log_push(input int index);
    if (log_queue.size() < 16) log_queue.push_back(index);
    else log_overflow = 1;
  endfunction

  function automatic void log_pop();
    if (log_queue.size() != 0) void'(log_queue.pop_front());
    log_overflow = 0;
  endfunction

  // met is the pop's edge less the entry's edge, or a large value without a pop.
  task automatic errlog_trial(input bit pop, input int offset, inout longint unsigned delay, output int met);
    kt_tb_job j = bad_descriptor($urandom_range(1, 13));
    int index;
    longint unsigned ring_at, entry, start;
    logic [31:0] data;
    submit(j);
    index = jobs.size() - 1;
    watch_line = j.status_addr;
    watch_b_edge = 0;
    reg_write(RegIrqStatus, IrqErrlog);
    u_clkrst.wait_cycles(4);
    if (irq !== 1'b0) fail("irq high before the trial");
    irq_rise = 0;
    @(negedge clk);
    ring_at = cycle + 8;
    write_at_edge(RegProdIdx, prod_idx, ring_at);
    if (doorbell_edge != ring_at) fail($sformatf("doorbell at edge %0d, planned %0d", doorbell_edge, ring_at));
    if (pop) begin
      write_at_edge(RegErrlogPop, 0, ring_at + delay + longint'(offset));
      if (pop_edge != ring_at + delay + longint'(offset))
        fail($sformatf("ERRLOG_POP at edge %0d, planned %0d", pop_edge, ring_at + delay + longint'(offset)));
    end
    start = cycle;
    while (j.finish == 0 && cycle - start < 10_000) @(posedge clk);
    u_clkrst.wait_cycles(50);
    if (j.finish == 0 || watch_b_edge == 0) fail($sformatf("no status record of job %0h", j.job_id));

    // the entry's edge, or a drop after the pop
    if (irq_rise != 0) begin
      entry = irq_rise;
      delay = entry - ring_at;
      met = pop ? int'(longint'(pop_edge) - longint'(entry)) : 1000;
    end else begin
      if (!pop || pop_edge <= watch_b_edge) fail("no irq for the new entry");
      entry = 0;
      met = 1000;
    end

    // expected log
    if (!pop) log_push(index);
    else if (met <= 0) begin
      log_pop();
      log_push(index);
    end else begin
      log_push(index);
      log_pop();
    end
    if (entry != 0)
      $display("[tb] job %0h: entry %0d cycles after its doorbell, pop %s, %0d entries expected%s", j.job_id,
               entry - ring_at, pop ? $sformatf("at %0d", met) : "none", log_queue.size(),
               log_overflow ? " with overflow" : "");
    else
      $display("[tb] job %0h: entry dropped, pop %0d cycles after its status response, %0d entries expected", j.job_id,
               pop_edge - watch_b_edge, log_queue.size());
    reg_read(RegErrlogStat, data);
    expect_eq("ERRLOG_STAT entries", data[4:0], log_queue.size());
    expect_eq("ERRLOG_STAT overflow", data[8], log_overflow);
    settle_jobs();
  endtask

  task automatic test_errlog_pop();
    longint unsigned delay = 0;
    int met;
    int offsets[3] = '{0, -1, 1};
    int unsigned met_some = 0, met_full = 0;
    set_memory(50, 50, 0, 0);
    configure(40'h00_0094_0000, 32, 65536);
    reg_write(RegIrqEnable, IrqErrlog);
    log_queue.delete();
    log_overflow = 0;

    // delays, then pops with entries in the log until one has met its entry
    for (int n = 0; n < 3; n++) errlog_trial(0, 0, delay, met);
    for (int n = 0; n < 8 && (n < 3 || met_some == 0); n++) begin
      errlog_trial(1, n < 3 ? offsets[n] : 0, delay, met);
      if (met == 0) met_some++;
    end

    // the same with a full log, refilled after every pop that lost its entry
    for (int n = 0; n < 8 && (n < 3 || met_full == 0); n++) begin
      while (log_queue.size() < 16) errlog_trial(0, 0, delay, met);
      errlog_trial(1, n < 3 ? offsets[n] : 0, delay, met);
      if (met == 0) met_full++;
    end
    if (met_some == 0 || met_full == 0)
      fail($sformatf("ERRLOG_POP met a new entry %0d times with entries and %0d times with a full log",
                     met_some, met_full));

    // the last entry enters, then every entry against its job
    reg_write(RegErrlogPop, 0);
    log_pop();
    errlog_trial(0, 0, delay, met);
    reg_write(RegIrqEnable, 32'hf);
    irq_expect = IrqDone | IrqJobError | IrqErrlog;
    drain_errlog();
    check_irq();
    submit(healthy_job());
    doorbell();
    close_batch();
  endtask

  // RESETS IN THE TRANSFORM PASS
  // One reset while the fence waits: every scratch byte of the job is written, the responses of
  // two scratch bursts are held and no scratch read has been issued. One while the pass writes the
  // LLRs of the last symbol of its last layer, before the job's status. Each is followed by a
  // register read in the first cycle after reset and by a DFT-s-OFDM job and a CP-OFDM job that
  // must be exact.
  longint unsigned last_row_aw = 0;  // first write into the last LLR row of the watched layer
  addr_t           last_row_lo = '1;
  addr_t           last_row_hi = '0;

  always @(posedge clk)
    if (rst_n && wr_awvalid && wr_awready && last_row_aw == 0 && wr_awaddr < last_row_hi &&
        wr_awaddr + addr_t'(64 * (int'(wr_awlen) + 1)) > last_row_lo)
      last_row_aw = u_clkrst.cycle + 1;

  task automatic dfts_reset_after(input string where, input addr_t base);
    reset_in_traffic(where);
    configure(base, 8, 65536);
    submit(new_dfts_job(32, 4, 8, 16'b1010));
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    dfts_report();
  endtask

  task automatic test_dfts_reset_points();
    kt_tb_job j;
    int index;
    longint unsigned start;
    addr_t middle, last;
    int unsigned layer;
    set_memory(50, 50, 10, 1);
    configure(40'h00_0096_0000, 8, 65536);
    if (!dfts_built()) return;

    // fence waiting on two held scratch responses
    j = new_dfts_job(32, 4, 12, 16'b0110);
    middle = scratch_byte(j, 1, 5);
    last = j.scratch_row(2) + addr_t'(j.scratch_bytes()) - 1;
    u_mem.withhold_write(2, middle, middle, 0);
    u_mem.withhold_write(2, last, last, 0);
    submit(j);
    submit(new_dfts_job(16, 2, 4, 16'b01));
    index = jobs.size() - 2;
    doorbell();
    arm_watchdog(0);
    start = cycle;
    while ((scratch_written(j) < 2 * j.scratch_bytes() || u_mem.write_hold_age(2) < 200) && cycle - start < 300_000)
      @(posedge clk);
    u_clkrst.wait_cycles($urandom_range(0, 300));
    if (scratch_written(j) < 2 * j.scratch_bytes() || u_mem.write_hold_age(2) == 0 ||
        scratch_first_read.exists(index) || j.finish != 0) begin
      fail("the fence was not waiting at the planned reset");
      return;
    end
    dfts_reset_after($sformatf("while the fence of job %0h waits %0d cycles on held scratch responses", j.job_id,
                               u_mem.write_hold_age(2)), 40'h00_0098_0000);

    // last LLRs of the pass: the last symbol of the last DFT-s-OFDM layer
    j = new_dfts_job(32, 3, 10, 16'b101);
    layer = 2;
    last_row_lo = j.llr_addr + addr_t'(layer * j.llr_stride + j.qm[layer] * 12 * j.rbs * 11);
    last_row_hi = last_row_lo + addr_t'(j.qm[layer] * 12 * j.rbs);
    last_row_aw = 0;
    submit(j);
    doorbell();
    arm_watchdog(0);
    start = cycle;
    while (last_row_aw == 0 && cycle - start < 300_000) @(posedge clk);
    u_clkrst.wait_cycles($urandom_range(0, 20));
    if (last_row_aw == 0 || j.finish != 0 || j.status_bursts != 0) begin
      fail($sformatf("the pass was not writing its last LLRs at the planned reset (row written from %0d, status %0d)",
                     last_row_aw, j.status_bursts));
      return;
    end
    dfts_reset_after($sformatf("%0d cycles after the pass of job %0h began its last LLR row", cycle - last_row_aw,
                               j.job_id), 40'h00_009A_0000);
  endtask

  // UNUSABLE PORT
  // Every read of one port of job J is withheld for good, so its bursts time out one by one, each
  // keeping its ID, until all 16 IDs of the port are held. J ends with ABORTED detail 3 at the
  // start address of its first burst. TIMEOUT cycles after the sixteenth burst has timed out the
  // block logs a fatal entry, sets FATAL and halts, and a reset is the only way out, because the
  // late responses never come. The first access after the reset and a job on the same port
  // follow.
  //
  // With aligned set, J's status record is held back so that its error log entry arrives in the
  // cycle of the fatal entry plus offset. fatal_after is the fatal entry's edge counted from the
  // sixteenth address handshake and log_after the edge of J's entry counted from its status
  // response, both measured by a run without offset.
  localparam int unsigned FatalTimeout = 2000;

  // The fatal entry of a read port belongs to no job: ABORTED, detail 3, job ID 0 and address 0.
  function automatic void expect_fatal_entry(input logic [31:0] code, input logic [31:0] job_id, input addr_t at);
    expect_eq("code of the fatal entry", code[7:0], CodeAborted);
    expect_eq("detail of the fatal entry", code[15:8], 3);
    expect_eq("job ID of the fatal entry", job_id, 0);
    expect_eq("address of the fatal entry", at, 0);
  endfunction


  task automatic port_fatal_phase(input int unsigned port, input bit aligned, input int offset,
                                  inout longint unsigned fatal_after, inout longint unsigned log_after);
    kt_tb_job j = port == 0 ? new_job(32, 4, 6) : new_job(32, 8, 6);
    kt_tb_job next;
    addr_t lo = j.get_addr(port == 0 ? 'h28 : 'h38);
    addr_t hi = lo + addr_t'(port == 0 ? 12 * longint'(j.word['h30/4]) : j.layers * longint'(j.word['h40/4])) - 1;
    longint unsigned start, last_ar, fatal_edge = 0, log_edge = 0, planned = 0, b_release = 0;
    logic [31:0] data, code, job_id, addr_lo, addr_hi;
    logic [511:0] record;
    int found_job = 0, found_other = 0;
    string name = port == 0 ? "sample" : "channel";

    set_memory(50, 50, 0, 1);
    configure(40'h00_0090_0000, 8, FatalTimeout);
    reg_write(RegIrqEnable, IrqErrlog);
    held_port = port;
    held_lo = lo;
    held_hi = hi;
    held_ar_edge.delete();
    held_ar_addr.delete();
    watch_line = j.status_addr;
    watch_aw_edge = 0;
    watch_b_edge = 0;
    u_mem.withhold(lo, hi, 0);
    kt_model_err_add(64'(lo), 64'(hi), 0, 3);
    if (aligned) begin
      u_mem.withhold_write(0, j.status_addr, j.status_addr + 127, 0);
      u_mem.withhold_write(2, j.status_addr, j.status_addr + 127, 0);
    end
    j.extra_cycles = 3 * FatalTimeout;
    submit(j);
    expect_eq("model code of the job on the unusable port", j.code, CodeAborted);
    $display("[tb] %s reads of job %0h withheld for good, TIMEOUT %0d", name, j.job_id, FatalTimeout);
    arm_watchdog(20 * FatalTimeout);
    doorbell();

    // sixteen bursts held, the last one issued before the first timed out
    start = cycle;
    while (held_ar_edge.size() < 16 && cycle - start < 4 * FatalTimeout) @(posedge clk);
    if (held_ar_edge.size() < 16) begin
      fail($sformatf("%0d %s bursts of job %0h held, expected 16", held_ar_edge.size(), name, j.job_id));
      return;
    end
    last_ar = held_ar_edge[15];
    if (last_ar >= held_ar_edge[0] + FatalTimeout)
      fail("the sixteenth burst was issued after the first had timed out");

    // the held status record goes out once every burst has timed out, and its response comes so
    // that the entry of J meets the fatal entry
    if (aligned) begin
      planned = last_ar + fatal_after + longint'(offset);
      while (cycle < last_ar + FatalTimeout + 1000) @(posedge clk);
      if (watch_aw_edge != 0) fail("status address of the aligned job taken while held");
      u_mem.release_writes(0, u_mem.cycle);
      b_release = planned - log_after - 1;
      u_mem.release_writes(2, b_release);
    end

    // the fatal entry raises irq after J's entry has been cleared
    irq_rise = 0;
    start = cycle;
    while (cycle - start < 4 * FatalTimeout && (aligned ? irq_rise == 0 : fatal_edge == 0)) begin
      @(negedge clk);
      if (!aligned && irq_rise != 0 && log_edge == 0) begin
        log_edge = irq_rise;
        irq_rise = 0;
        write_at_edge(RegIrqStatus, IrqErrlog, cycle + 3);
        if (irq_rise != 0) fail("a second entry arrived while the first was being cleared");
        irq_rise = 0;
      end else if (!aligned && irq_rise != 0) fatal_edge = irq_rise;
    end
    u_clkrst.wait_cycles(200);

    if (!aligned) begin
      if (log_edge == 0 || fatal_edge == 0) begin
        fail($sformatf("%s port: entry of job %0h at %0d, fatal entry at %0d", name, j.job_id, log_edge, fatal_edge));
        return;
      end
      $display("[tb] %s port: sixteenth burst at %0d, entry of job %0h at %0d, status response at %0d, fatal entry at %0d",
               name, last_ar, j.job_id, log_edge, watch_b_edge, fatal_edge);
      if (fatal_edge + 2 < last_ar + 2 * FatalTimeout || fatal_edge > last_ar + 2 * FatalTimeout + 64)
        fail($sformatf("fatal entry %0d cycles after the sixteenth burst, TIMEOUT %0d", fatal_edge - last_ar,
                       FatalTimeout));
      fatal_after = fatal_edge - last_ar;
      log_after = log_edge - watch_b_edge;
    end else begin
      $display("[tb] aligned entries, offset %0d: fatal entry planned at %0d, status response at %0d, first entry at %0d",
               offset, last_ar + fatal_after, watch_b_edge, irq_rise);
      if (watch_b_edge != b_release + 1)
        fail($sformatf("status response at %0d, planned for %0d", watch_b_edge, b_release + 1));
      // the entries may move by a cycle or two between runs, which the sweep of offsets covers
      begin
        longint first = longint'(last_ar + fatal_after) + (offset < 0 ? longint'(offset) : 0);
        if (longint'(irq_rise) < first - 2 || longint'(irq_rise) > first + 2)
          fail($sformatf("first entry at edge %0d, planned for %0d", irq_rise, first));
      end
    end

    // state after the fatal event
    reg_read(RegIrqStatus, data);
    expect_eq("IRQ_STATUS after the fatal port event", data, IrqDone | IrqJobError | IrqFatal | IrqErrlog);
    if (irq !== 1'b1) fail("irq low with ERRLOG set and enabled");
    reg_expect(RegStat, 32'h6, 32'h6);
    reg_expect(RegJobsDone, jobs_done + 1);
    reg_expect(RegJobsFailed, jobs_failed + 1);
    record = status_line(j);
    if (j.finish == 0) fail($sformatf("no status record of job %0h", j.job_id));
    else if ({record[103:96], record[95:64]} !== held_ar_addr[0])
      fail($sformatf("status of job %0h names address %h, first burst at %h", j.job_id,
                     {record[103:96], record[95:64]}, held_ar_addr[0]));
    settle_jobs();

    // halted: the next descriptor is not fetched
    next = healthy_job();
    submit(next);
    doorbell();
    u_clkrst.wait_cycles(3000);
    if (next.fetched != 0) fail("descriptor fetched after the fatal port event");
    reg_expect(RegConsIdx, 1);

    // J's entry and one fatal entry, in a free order when they met, and no second fatal entry
    // more than TIMEOUT cycles into the spell
    reg_read(RegErrlogStat, data);
    expect_eq("ERRLOG_STAT after the fatal port event", data, 2);
    for (int n = 0; n < 2; n++) begin
      reg_read(RegErrlogCode, code);
      reg_read(RegErrlogJob, job_id);
      reg_read(RegErrlogAddrLo, addr_lo);
      reg_read(RegErrlogAddrHi, addr_hi);
      $display("[tb] log entry %0d: code %0d detail %0d tag %0d job %0h address %h", n, code[7:0], code[15:8],
               code[17:16], job_id, {addr_hi[7:0], addr_lo});
      if (code[7:0] == CodeAborted && job_id == j.job_id) begin
        found_job++;
        expect_eq("detail of the entry of the job on the unusable port", code[15:8], 3);
        expect_eq("address of the entry of the job on the unusable port", {addr_hi[7:0], addr_lo}, held_ar_addr[0]);
        if (!aligned) expect_eq("order of the entries", n, 0);
      end else begin
        found_other++;
        expect_fatal_entry(code, job_id, {addr_hi[7:0], addr_lo});
      end
      reg_write(RegErrlogPop, 0);
    end
    if (found_job != 1 || found_other != 1)
      fail($sformatf("%0d entries of job %0h and %0d other entries, expected one each", found_job, j.job_id,
                     found_other));
    reg_expect(RegErrlogStat, 0);

    reset_in_traffic($sformatf("with every %s ID held", name));
    after_reset_job(40'h00_0092_0000);
  endtask

  // HALT BEHIND AN UNUSABLE PORT
  // Job K runs ahead of job J, whose sample reads are withheld for good, and the write port takes
  // most writes slowly, so that K is still writing when J's bursts make the port unusable. From
  // the halt K may finish only the writes already queued, and no status is written until
  // HALT_CLEAR, after which K ends OK and bit-exact and J ends ABORTED detail 3. The fatal entry is
  // logged once although the spell lasts many TIMEOUT periods.
  task automatic port_fatal_halt_phase();
    kt_tb_job k = new_job(64, 8, 16);
    kt_tb_job j = new_job(32, 4, 6);
    addr_t lo = j.get_addr('h28);
    addr_t hi = lo + addr_t'(12 * longint'(j.word['h30/4])) - 1;
    int unsigned wait_cycles = 1000;
    longint unsigned start, fatal_edge, last_k_write = 0;
    logic [31:0] data, code, job_id, addr_lo, addr_hi;
    logic [511:0] record;
    longint unsigned beats_held;
    int k_index;

    set_memory(50, 50, 0, 1);
    u_mem.set_write_port(50, 60, 60, 0, 1);
    configure(40'h00_009C_0000, 8, wait_cycles);
    reg_write(RegIrqEnable, IrqFatal);
    held_port = 0;
    held_lo = lo;
    held_hi = hi;
    held_ar_edge.delete();
    held_ar_addr.delete();
    u_mem.withhold(lo, hi, 0);
    kt_model_err_add(64'(lo), 64'(hi), 0, 3);
    k.extra_cycles = 40_000;
    j.extra_cycles = 40_000;
    submit(k);
    k_index = jobs.size() - 1;
    submit(j);
    $display("[tb] job %0h ahead of job %0h, whose sample reads are withheld for good, TIMEOUT %0d", k.job_id,
             j.job_id, wait_cycles);
    arm_watchdog(100_000);
    irq_rise = 0;
    doorbell();

    // the fatal event while K is still writing
    start = cycle;
    while (irq_rise == 0 && cycle - start < 100_000) @(negedge clk);
    fatal_edge = irq_rise;
    if (fatal_edge == 0 || held_ar_edge.size() != 16) begin
      fail($sformatf("no fatal event, %0d sample bursts of job %0h held", held_ar_edge.size(), j.job_id));
      return;
    end
    $display("[tb] fatal event at %0d, sixteenth held burst at %0d, job %0h status %s", fatal_edge, held_ar_edge[15],
             k.job_id, k.status_bursts == 0 ? "not yet written" : "written");
    if (k.status_bursts != 0) begin
      fail("the job ahead finished before the fatal event");
      return;
    end

    // halted for six TIMEOUT periods: queued writes may drain in the first 1,500 cycles
    while (cycle < fatal_edge + 6 * wait_cycles) begin
      @(posedge clk);
      if (wr_awvalid && wr_awready && cycle > fatal_edge + 1500) last_k_write = cycle;
    end
    if (last_k_write != 0) fail($sformatf("write taken at %0d while halted since %0d", last_k_write, fatal_edge));
    if (k.status_bursts != 0 || j.status_bursts != 0) fail("status record written while halted");
    reg_expect(RegStat, 32'h6, 32'h6);
    reg_expect(RegConsIdx, 0);
    reg_expect(RegIrqStatus, IrqFatal | IrqErrlog);
    reg_read(RegErrlogStat, data);
    expect_eq("ERRLOG_STAT while halted by the unusable port", data, 1);
    reg_read(RegErrlogCode, code);
    reg_read(RegErrlogJob, job_id);
    reg_read(RegErrlogAddrLo, addr_lo);
    reg_read(RegErrlogAddrHi, addr_hi);
    expect_fatal_entry(code, job_id, {addr_hi[7:0], addr_lo});
    reg_write(RegErrlogPop, 0);
    reg_write(RegIrqStatus, 32'hf);
    reg_write(RegIrqEnable, 32'hf);

    // HALT_CLEAR lets K write the rest and both statuses follow
    beats_held = u_mem.wr_beats;
    reg_write(RegCtrl, 3);
    wait_cons(2, 100_000);
    u_clkrst.wait_cycles(50);
    $display("[tb] %0d write beats after HALT_CLEAR", u_mem.wr_beats - beats_held);
    record = status_line(j);
    if ({record[103:96], record[95:64]} !== held_ar_addr[0])
      fail($sformatf("status of job %0h names address %h, first burst at %h", j.job_id,
                     {record[103:96], record[95:64]}, held_ar_addr[0]));
    settle_jobs();
    log_queue.delete();
    log_queue.push_back(jobs.size() - 1);
    irq_expect = IrqDone | IrqJobError | IrqErrlog;
    drain_errlog();
    check_irq();
    expect_eq("code of the job ahead", jobs[k_index].code, CodeOk);

    reset_in_traffic("with every sample ID held after HALT_CLEAR");
    after_reset_job(40'h00_009E_0000);
  endtask

  task automatic test_port_fatal();
    longint unsigned fatal_after = 0, log_after = 0, unused_after = 0, unused_log = 0;
    int offsets[5] = '{0, -1, 1, -2, 2};
    port_fatal_phase(1, 0, 0, unused_after, unused_log);
    port_fatal_phase(0, 0, 0, fatal_after, log_after);
    if (fatal_after == 0) return;
    foreach (offsets[n]) port_fatal_phase(0, 1, offsets[n], fatal_after, log_after);
    port_fatal_halt_phase();
  endtask

  initial begin
    enter_test_process();
    if (test_is("top_stray_beat")) test_stray_beat();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_errlog_pop")) test_errlog_pop();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_dfts_reset_points")) test_dfts_reset_points();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_port_fatal")) test_port_fatal();
    leave_test_process();
  end
