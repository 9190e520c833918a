  // LATE ERROR AND HALT TESTS
  // Included in kt_tb_top after the other test files, whose helpers these tests reuse.

  // LATE READ ERROR
  // One read burst of a job alone in the ring answers its beats delay cycles later than the port
  // latency, and one of its beats carries an error response. The job must end ABORTED at that
  // burst within its cycle bound plus the delay. In the last points a second job is posted while
  // the first waits, and it must end OK and bit-exact. A job that hangs fails at its bound plus
  // the delay and 2,000 cycles, and the block and memory are reset before the next point.
  localparam int unsigned LateTimeout = 4000;
  localparam int unsigned LateRing = 4;

  addr_t           late_fail_lo = '1;  // byte range of the failing burst
  addr_t           late_fail_hi = '0;
  bit              late_on_channel = 1;
  kt_tb_job        late_job;  // followed job, null for none
  addr_t           late_id_addr[2][16];
  bit              late_id_failing[2][16];
  addr_t           late_fail_addr = '0;  // start address of the failing burst
  longint unsigned late_fail_ar = 0;
  longint unsigned late_error_edge = 0;  // first beat with an error response
  addr_t           late_last_chn = '0;  // last channel address of the followed job taken
  int unsigned     late_reads_after = 0;  // address handshakes after the error beat
  int unsigned     late_writes_after = 0;

  function automatic bit late_chn_of_job(input addr_t a);
    addr_t lo = late_job.get_addr('h38);
    return a >= lo && a < lo + addr_t'(late_job.layers * longint'(late_job.word['h40/4]));
  endfunction

  always @(posedge clk)
    if (rst_n && late_job != null) begin
      automatic longint unsigned now = u_clkrst.cycle + 1;
      for (int port = 0; port < 2; port++) begin
        automatic bit ar = port == 0 ? smp_arvalid && smp_arready : chn_arvalid && chn_arready;
        automatic bit r = port == 0 ? smp_rvalid && smp_rready : chn_rvalid && chn_rready;
        automatic logic [3:0] arid = port == 0 ? smp_arid : chn_arid;
        automatic logic [3:0] rid = port == 0 ? smp_rid : chn_rid;
        automatic addr_t a = port == 0 ? smp_araddr : chn_araddr;
        automatic int unsigned len = port == 0 ? smp_arlen : chn_arlen;
        automatic addr_t last = a + addr_t'((len + 1) * (port == 0 ? 128 : 64)) - 1;
        automatic logic [1:0] resp = port == 0 ? smp_rresp : chn_rresp;
        if (r && late_id_failing[port][rid] && resp != 2'b00 && late_error_edge == 0) late_error_edge = now;
        if (ar) begin
          late_id_addr[port][arid] = a;
          late_id_failing[port][arid] = (port == 1) == late_on_channel && !(last < late_fail_lo || late_fail_hi < a);
          if (late_id_failing[port][arid]) begin
            late_fail_addr = a;
            late_fail_ar = now;
          end
          if (port == 1 && late_chn_of_job(a)) late_last_chn = a;
          if (late_error_edge != 0 && now > late_error_edge) late_reads_after++;
        end
      end
      if (wr_awvalid && wr_awready && late_error_edge != 0 && now > late_error_edge) late_writes_after++;
    end

  // Completion of every job given, or the limit in cycles.
  task automatic late_wait(input kt_tb_job list[$], input longint unsigned limit, output bit done);
    longint unsigned start = cycle;
    do begin
      u_clkrst.wait_cycles(50);
      done = 1;
      foreach (list[i]) if (list[i].finish == 0) done = 0;
    end while (!done && cycle - start < limit);
  endtask

  function automatic longint unsigned late_bound(input kt_tb_job j);
    return cycle_bound(j.antennas, j.layers, j.subcarriers(), lanes, read_latency, write_latency, 0);
  endfunction

  task automatic late_setup(input addr_t base);
    set_memory(8, 4, 0, 0);
    configure(base, LateRing, LateTimeout);
  endtask

  // Block and memory reset after a hang, so that the next point starts clean.
  task automatic late_recover(input string where, input addr_t base);
    late_job = null;
    reset_in_traffic(where);
    late_setup(base);
  endtask

  // One point. shape 0 is 64 antennas and 7 layers in exact mode, 1 the same in adaptive mode and
  // 2 is 32 antennas and 8 layers, each over 6 RBs. The failing burst is the one that holds the
  // last line of the last RB of the last layer's channel run, or of symbol 11's sample run. The
  // error is on the beat with RLAST when last is set and on the first beat otherwise, SLVERR for
  // detail 1 and DECERR for detail 2. With second set, a job of 64 antennas, 16 layers and 2 RBs
  // is posted 9,000 cycles after the first.
  task automatic late_point(input string name, input int unsigned delay, input bit on_channel, input bit last,
                            input int unsigned detail, input int unsigned shape, input bit second, inout addr_t base);
    kt_tb_job j, behind;
    kt_tb_job list[$];
    addr_t end_byte;
    longint unsigned limit, arrival_wait;
    logic [31:0] cons, stat;
    bit done;

    j = shape == 2 ? new_job(32, 8, 6) : new_job(64, 7, 6, -1, 10.0, 25.0, shape == 1 ? 16.0 : 0.0);
    if (shape == 1) j.set_mode(1, 4, 1, 0, 16'h0800, 0);
    end_byte = on_channel ?
        j.get_addr('h38) + addr_t'((j.layers - 1) * longint'(j.word['h40/4]) + 48 * j.antennas * j.rbs) - 1 :
        j.get_addr('h28) + addr_t'(11 * longint'(j.word['h30/4]) + 48 * j.antennas * j.rbs) - 1;
    late_on_channel = on_channel;
    late_fail_hi = end_byte;
    late_fail_lo = end_byte - addr_t'(on_channel ? 63 : 127);
    u_mem.add_beat_error_range(late_fail_lo, late_fail_hi, detail == 1 ? 2'b10 : 2'b11, last);
    u_mem.add_read_delay(late_fail_lo, late_fail_hi, delay);
    kt_model_err_add(64'(late_fail_lo), 64'(late_fail_hi), 0, detail);
    j.extra_cycles = delay;

    foreach (late_id_failing[port, id]) late_id_failing[port][id] = 0;
    late_fail_addr = '0;
    late_fail_ar = 0;
    late_error_edge = 0;
    late_last_chn = '0;
    late_reads_after = 0;
    late_writes_after = 0;
    late_job = j;
    submit(j);
    expect_eq($sformatf("%s: model code", name), j.code, CodeAborted);
    list.push_back(j);
    $display("[tb] %s: %s on the %s beat of the %s burst at %h of job %0h, %0d cycles late", name,
             detail == 1 ? "SLVERR" : "DECERR", last ? "last" : "first", on_channel ? "channel" : "sample",
             late_fail_lo, j.job_id, delay);
    limit = late_bound(j) + delay + 2000;
    if (second) begin
      behind = new_job(64, 16, 2);
      limit += late_bound(behind) + 9000;
    end
    arm_watchdog(2 * limit);
    doorbell();

    // the job behind the failing one, posted later in the second phase
    if (second) begin
      u_clkrst.wait_cycles(9000);
      submit(behind);
      list.push_back(behind);
      doorbell();
    end

    arrival_wait = cycle;
    while (j.arrival == 0 && cycle - arrival_wait < 2000) @(posedge clk);
    late_wait(list, limit, done);
    if (late_fail_ar != 0 && late_last_chn != late_fail_addr && on_channel)
      $display("[tb] %s: the failing burst at %h was not the job's last channel burst, which started at %h", name,
               late_fail_addr, late_last_chn);
    if (!done) begin
      reg_read(RegConsIdx, cons);
      reg_read(RegStat, stat);
      foreach (list[i])
        if (list[i].finish == 0)
          fail($sformatf("%s: no status record of job %0h after %0d cycles (bound %0d plus %0d)", name,
                         list[i].job_id, cycle - (list[i].arrival != 0 ? list[i].arrival : arrival_wait),
                         late_bound(list[i]), i == 0 ? delay : 0));
      fail($sformatf("%s: error beat at edge %0d, %0d cycles after the burst's address at %0d; since then %0d read and %0d write addresses taken, CONS_IDX %0d, STAT %0h",
                     name, late_error_edge, late_error_edge - late_fail_ar, late_fail_ar, late_reads_after,
                     late_writes_after, cons, stat));
      base += 40'h00_0002_0000;
      late_recover({name, " after the hang"}, base);
      return;
    end
    close_batch(20_000);
    $display("[tb] %s: error beat %0d cycles after the burst's address, status at edge %0d", name,
             late_error_edge - late_fail_ar, j.finish);
    if (late_error_edge == 0) fail($sformatf("%s: no beat with an error response", name));
    late_job = null;
    clear_errors();
  endtask

  task automatic test_abort_late();
    addr_t base = 40'h00_00C0_0000;
    late_setup(base);

    // DECERR on the last beat over about two periods of the delay, then the other errors, bursts
    // and shapes at four delays 12 cycles apart
    for (int unsigned delay = 500; delay <= 600; delay += 4)
      late_point($sformatf("delay %0d", delay), delay, 1, 1, 2, 0, 0, base);
    for (int unsigned delay = 528; delay < 576; delay += 12) begin
      late_point($sformatf("SLVERR on the first beat, delay %0d", delay), delay, 1, 0, 1, 0, 0, base);
      late_point($sformatf("last sample burst, delay %0d", delay), delay, 0, 1, 2, 0, 0, base);
      late_point($sformatf("adaptive mode, delay %0d", delay), delay, 1, 1, 2, 1, 0, base);
      late_point($sformatf("32 antennas and 8 layers, delay %0d", delay), delay, 1, 1, 2, 2, 0, base);
    end

    // a second job posted while the first waits for its late burst
    for (int unsigned delay = 528; delay < 576; delay += 4)
      late_point($sformatf("second job posted late, delay %0d", delay), delay, 1, 1, 2, 0, 1, base);
  endtask

  // HALT WITH JOBS RUNNING
  // Two exact jobs run when the fetch of a third descriptor returns SLVERR. The queue halts with
  // FATAL and one DESC_READ_ERROR entry at the descriptor's address, and writes no status record
  // until HALT_CLEAR. CONS_IDX counts only the jobs whose status came before the halt. Writes
  // already queued may drain, so the port is watched from 1,500 cycles after the halt. After the
  // ring is repaired and the halt cleared, the descriptor is fetched again and every job ends OK
  // and bit-exact.
  localparam int unsigned HaltTimeout = 1500;

  int unsigned     halt_desc_fetches = 0;  // fetches of the failing descriptor
  addr_t           halt_desc_addr = '1;
  longint unsigned halt_edge = 0;
  longint unsigned halt_last_aw = 0;

  always @(posedge clk)
    if (rst_n) begin
      if (chn_arvalid && chn_arready && chn_araddr == halt_desc_addr) halt_desc_fetches++;
      if (wr_awvalid && wr_awready) halt_last_aw = u_clkrst.cycle + 1;
    end

  task automatic halt_point(input int unsigned offset);
    kt_tb_job first = new_job(64, 8, 3);
    kt_tb_job second = new_job(64, 8, 3);
    kt_tb_job third = healthy_job();
    kt_tb_job again;
    int unsigned index, finished = 0, cons_before;
    longint unsigned posted, start, held;
    logic [31:0] data;

    reg_read(RegConsIdx, data);
    cons_before = data;
    reg_write(RegIrqEnable, IrqFatal);
    submit(first);
    submit(second);
    arm_watchdog(100_000);
    irq_rise = 0;
    doorbell();
    posted = cycle;

    // the failing descriptor
    u_clkrst.wait_cycles(offset);
    index = prod_idx;
    halt_desc_addr = ring_base + addr_t'(256 * index);
    halt_desc_fetches = 0;
    add_error(halt_desc_addr, halt_desc_addr + 127, 0, 1);
    submit(third);
    expect_eq("model code of the failing descriptor", third.code, CodeDescReadError);
    doorbell();
    $display("[tb] halt point %0d: descriptor %0d posted %0d cycles after jobs %0h and %0h, %0s and %0s", offset,
             index, cycle - posted, first.job_id, second.job_id,
             first.finish != 0 ? "done" : first.arrival != 0 ? "running" : "not arrived",
             second.finish != 0 ? "done" : second.arrival != 0 ? "running" : "not arrived");

    // halt
    start = cycle;
    while (irq_rise == 0 && cycle - start < 20_000) @(negedge clk);
    if (irq_rise == 0) begin
      fail($sformatf("halt point %0d: no FATAL interrupt after the failed descriptor fetch", offset));
      return;
    end
    halt_edge = irq_rise;
    $display("[tb] halt point %0d: halted at edge %0d, job %0h %s, job %0h %s", offset, halt_edge, first.job_id,
             first.finish != 0 ? "done" : "running", second.job_id, second.finish != 0 ? "done" : "running");
    if (first.arrival == 0 || second.arrival == 0) fail($sformatf("halt point %0d: a job had not started", offset));

    // halted for three TIMEOUT periods and the drain of queued writes
    held = 3 * HaltTimeout + 1500;
    while (cycle < halt_edge + held) @(posedge clk);
    if (halt_last_aw > halt_edge + 1500)
      fail($sformatf("halt point %0d: write address taken at edge %0d, halted since %0d", offset, halt_last_aw,
                     halt_edge));
    if (halt_desc_fetches != 1)
      fail($sformatf("halt point %0d: the failing descriptor was fetched %0d times", offset, halt_desc_fetches));
    if ((first.finish > halt_edge + 1500) || (second.finish > halt_edge + 1500))
      fail($sformatf("halt point %0d: status written while halted", offset));
    finished = 0;
    if (first.finish != 0) finished++;
    if (second.finish != 0) finished++;
    reg_expect(RegStat, 32'h6, 32'h6);
    reg_expect(RegConsIdx, (cons_before + finished) % ring_size);

    // the fetch's entry and the interrupts
    settle_jobs();
    third.checked = 1;
    log_queue.delete();
    log_queue.push_back(jobs.size() - 1);
    irq_expect |= IrqFatal | IrqErrlog;
    reg_write(RegIrqEnable, 32'hf);
    drain_errlog();
    check_irq();

    // repair and clear the halt
    clear_errors();
    again = new();
    again.word = third.word;
    again.decode();
    prod_idx = index;
    first.extra_cycles = cycle - halt_edge;
    second.extra_cycles = cycle - halt_edge;
    submit(again);
    reg_write(RegCtrl, 3);
    close_batch(100_000);
    if (halt_desc_fetches != 2)
      fail($sformatf("halt point %0d: the repaired descriptor was fetched %0d times in all", offset,
                     halt_desc_fetches));
    halt_desc_addr = '1;
  endtask

  task automatic test_halt_offer();
    int unsigned offsets[5] = '{100, 400, 700, 950, 1150};
    set_memory(8, 4, 0, 0);
    configure(40'h00_00D0_0000, 8, HaltTimeout);
    foreach (offsets[n]) halt_point(offsets[n]);

    // the fatal event of a read port with every ID held, while a job runs ahead
    port_fatal_halt_phase();
  endtask

  initial begin
    enter_test_process();
    if (test_is("top_abort_late")) test_abort_late();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_halt_offer")) test_halt_offer();
    leave_test_process();
  end
