  // JOB PATH TESTS
  // Included in kt_tb_top after kt_tb_tests.svh, whose helpers these tests reuse.

  // Bytes a job has written anywhere in its output buffers and status record.
  function automatic longint unsigned job_bytes_written(input kt_tb_job j);
    longint unsigned total = u_mem.bytes_written(j.status_addr, j.status_addr + 128);
    total += u_mem.bytes_written(j.fault_addr, j.fault_addr + addr_t'(48 * j.rbs));
    for (int unsigned l = 0; l < j.layers; l++) begin
      addr_t lo = j.llr_addr + addr_t'(l * j.llr_stride);
      total += u_mem.bytes_written(lo, lo + addr_t'(j.llr_bytes(l)));
    end
    return total;
  endfunction

  task automatic wait_irq_bit(input logic [31:0] bits, input longint unsigned limit);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      u_clkrst.wait_cycles(50);
      reg_read(RegIrqStatus, status);
      if (cycle - start > limit) begin
        fail($sformatf("IRQ_STATUS %h never showed %h within %0d cycles", status, bits, limit));
        return;
      end
    end while ((status & bits) != bits);
  endtask

  // Record the status of a job whose status write was refused, outside the normal batch flow.
  task automatic settle_job(input kt_tb_job j);
    foreach (jobs[i])
      if (jobs[i] == j) begin
        check_job(i);
        return;
      end
    fail("job to settle is not in the registry");
  endtask

  // RLAST FAULTS
  // The planted burst sits in the middle of one run, so the part of the run around it has at least
  // half the run's beats even when the run is split at a 4 KB boundary.
  task automatic rlast_phase(input bit early, input bit on_channel);
    kt_tb_job j = new_job(32, 4, 4);
    addr_t base = on_channel ? j.get_addr('h38) : j.get_addr('h28);
    longint unsigned stride = on_channel ? j.word['h40/4] : j.word['h30/4];
    addr_t at = base + addr_t'((on_channel ? 1 : 5) * stride + 48 * 32 * 2 + 768);
    longint unsigned planted_before = early ? u_mem.rlast_early_bursts : u_mem.rlast_late_bursts;
    logic [511:0] record;
    addr_t reported;

    $display("[tb] RLAST %s on the %s port at %h", early ? "early" : "late",
             on_channel ? "channel" : "sample", at);
    u_mem.add_rlast_fault(at, at, early);
    kt_model_err_add(64'(at), 64'(at), 0, early ? 4 : 5);
    submit(j);
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();

    if ((early ? u_mem.rlast_early_bursts : u_mem.rlast_late_bursts) == planted_before)
      fail("the planted RLAST fault never reached the port");
    expect_eq("model code for a broken RLAST", j.code, CodeSequenceError);
    expect_eq("model detail for a broken RLAST", j.detail, early ? 1 : 2);
    record = u_mem.read_line(j.status_addr);
    reported = {record[103:96], record[95:64]};
    if (kt_model_job_accepts(j.handle, 64'(reported), int'(record[47:40])) == 0)
      fail($sformatf("status of the RLAST job gives detail %0d address %h", record[47:40], reported));
    clear_errors();
  endtask

  task automatic test_rlast();
    set_memory(50, 50, 5, 1);
    configure(40'h00_0042_0000, 8, 65536);
    u_axi_chk.u_smp.rlast_faults_planted = 1;
    u_axi_chk.u_chn.rlast_faults_planted = 1;
    rlast_phase(1, 0);
    rlast_phase(0, 0);
    rlast_phase(1, 1);
    rlast_phase(0, 1);
  endtask

  // FAILED STATUS WRITE
  // The status record of one job gets SLVERR or no response within TIMEOUT. The queue must halt
  // before the next job writes, fetch nothing while halted, and resume on HALT_CLEAR. The job adds
  // one error log entry, WRITE_ERROR with the detail of the status write at the status record's
  // address, also when its own code is ABORTED, and it counts neither for DONE nor for JOBS_DONE.
  task automatic status_fail_phase(input bit timed_out, input bit aborted);
    kt_tb_job failing, queued, late;
    logic [31:0] data, code, job_id, lo, hi, done_before, failed_before;
    addr_t logged;
    int unsigned wait_cycles = 2000;

    reg_read(RegJobsDone, done_before);
    reg_read(RegJobsFailed, failed_before);
    failing = new_job(16, 2, 2);
    $display("[tb] status write of %s job %0h %s", aborted ? "aborted" : "healthy", failing.job_id,
             timed_out ? "unanswered" : "refused");
    if (aborted) begin
      addr_t at = failing.get_addr('h38) + addr_t'(failing.word['h40/4] + 48 * 16 + 64);
      add_error(at, at, 0, 1);
    end
    if (timed_out) begin
      reg_write(RegTimeout, wait_cycles);
      timeout = wait_cycles;
      u_mem.withhold_write(2, failing.status_addr, failing.status_addr + 127, 0);
      kt_model_err_add(64'(failing.status_addr), 64'(failing.status_addr + 127), 1, 3);
      failing.extra_cycles = 20 * wait_cycles;
    end else add_error(failing.status_addr, failing.status_addr + 127, 1, 1);
    submit(failing);
    expect_eq("model code of the job with the failed status write", failing.code, aborted ? CodeAborted : CodeOk);
    expect_eq("model log entries of the job with the failed status write", failing.error_log, 1);
    queued = new_job(16, 2, 2);
    submit(queued);
    doorbell();
    arm_watchdog(40 * wait_cycles);
    if (failing.halts == 0) fail("model does not halt after the failed status write");

    wait_irq_bit(IrqFatal, 400_000);
    u_clkrst.wait_cycles(3000);

    // halted, past the failed job, nothing written by the next job
    reg_expect(RegStat, 32'h6, 32'h6);
    reg_expect(RegConsIdx, (failing.ring_index + 1) % ring_size);
    if (job_bytes_written(queued) != 0)
      fail($sformatf("job %0h wrote %0d bytes while the queue was halted", queued.job_id,
                     job_bytes_written(queued)));

    // no descriptor fetch while halted
    late = new_job(16, 1, 1);
    submit(late);
    doorbell();
    u_clkrst.wait_cycles(2000);
    if (late.fetched != 0) fail("descriptor fetched while the queue was halted");

    // one error log entry for the failed status write
    reg_read(RegErrlogStat, data);
    expect_eq("ERRLOG_STAT after a failed status write", data, 1);
    reg_read(RegErrlogCode, code);
    reg_read(RegErrlogJob, job_id);
    reg_read(RegErrlogAddrLo, lo);
    reg_read(RegErrlogAddrHi, hi);
    logged = {hi[7:0], lo};
    $display("[tb] failed status write logged with code %0d detail %0d address %h", code[7:0],
             code[15:8], logged);
    expect_eq("error log job ID of the failed status write", job_id, failing.job_id);
    expect_eq("error log code of the failed status write", code[7:0], CodeWriteError);
    expect_eq("error log detail of the failed status write", code[15:8], timed_out ? 3 : 1);
    expect_eq("error log address of the failed status write", logged, failing.status_addr);
    if (kt_model_job_accepts(failing.handle, 64'(logged), int'(code[15:8])) == 0)
      fail("model refuses the entry of the failed status write");
    reg_write(RegErrlogPop, 0);
    reg_expect(RegErrlogStat, 0);

    // FATAL and ERRLOG are set, DONE and JOB_ERROR are not, and the counters stand still
    reg_read(RegIrqStatus, data);
    expect_eq("IRQ_STATUS after a failed status write", data, IrqFatal | IrqErrlog);
    if (irq !== 1'b1) fail("irq low with FATAL set and enabled");
    reg_expect(RegJobsDone, done_before);
    reg_expect(RegJobsFailed, failed_before);

    // the late response arrives and is discarded
    if (timed_out) begin
      u_mem.release_writes(2, u_mem.cycle);
      u_clkrst.wait_cycles(500);
      reg_write(RegTimeout, 65536);
      timeout = 65536;
    end
    reg_write(RegIrqStatus, 32'hf);
    u_clkrst.wait_cycles(2);
    reg_expect(RegIrqStatus, 0);
    reg_expect(RegStat, 32'h2, 32'h2);
    settle_job(failing);

    // HALT_CLEAR resumes the queue and reads back zero
    reg_write(RegCtrl, 3);
    reg_expect(RegCtrl, 1);
    reg_expect(RegStat, 0, 32'h2);
    close_batch();
    clear_errors();
  endtask

  task automatic test_status_fail();
    set_memory(50, 50, 5, 1);
    configure(40'h00_0044_0000, 8, 65536);
    submit(healthy_job());
    doorbell();
    close_batch();
    status_fail_phase(0, 0);
    status_fail_phase(1, 0);
    status_fail_phase(0, 1);
    status_fail_phase(1, 1);
    submit(healthy_job());
    submit(healthy_job());
    doorbell();
    close_batch();
  endtask

  // WRITE TIMEOUTS
  // One LLR line has its AWREADY, WREADY or BVALID held for twice TIMEOUT, then released.
  task automatic write_hold_phase(input int unsigned kind);
    string names[3] = '{"AWREADY", "WREADY", "BVALID"};
    kt_tb_job j = new_job(32, 4, 4);
    addr_t at = (j.llr_addr + addr_t'(j.llr_bytes(0) / 2)) & ~addr_t'(63);
    int unsigned wait_cycles = 2000;
    longint unsigned start;

    $display("[tb] %s held at %h past TIMEOUT %0d", names[kind], at, wait_cycles);
    u_mem.withhold_write(kind, at, at + 63, 0);
    kt_model_err_add(64'(at), 64'(at + 63), 1, 3);
    j.extra_cycles = 4 * wait_cycles;
    submit(j);
    submit(healthy_job());
    doorbell();
    arm_watchdog(8 * wait_cycles);

    start = cycle;
    while (u_mem.write_hold_age(kind) < 2 * wait_cycles && cycle - start < 400_000) @(posedge clk);
    if (u_mem.write_hold_age(kind) < 2 * wait_cycles) fail($sformatf("%s hold never engaged", names[kind]));
    u_mem.release_writes(kind, u_mem.cycle);
    close_batch();
    expect_eq("model code for a write timeout", j.code, CodeWriteError);
    clear_errors();
  endtask

  // Address and data waits, kinds 0 and 1, or the response wait, kind 2.
  task automatic test_write_timeout(input int unsigned first_kind, input int unsigned last_kind);
    set_memory(50, 50, 5, 1);
    configure(40'h00_0048_0000, 8, 65536);
    reg_write(RegTimeout, 2000);
    timeout = 2000;
    for (int unsigned kind = first_kind; kind <= last_kind; kind++) write_hold_phase(kind);
    reg_write(RegTimeout, 65536);
    timeout = 65536;
    submit(healthy_job());
    doorbell();
    close_batch();
  endtask

  // W1C MEETING AN EVENT
  // The B response of a status record is released at a known edge. irq follows IRQ_STATUS in the
  // same cycle, so the first falling edge with irq high marks the edge that set DONE. The W1C
  // write is then placed one edge before, on, and one edge after that edge in later jobs.
  task automatic race_job(input int offset, input int unsigned event_edge, output int unsigned seen,
                          output bit done_after);
    kt_tb_job j = new_job(16, 1, 1, 0);
    logic [31:0] rdata, status;
    logic err;
    longint unsigned start;

    u_mem.withhold_write(2, j.status_addr, j.status_addr + 127, 0);
    submit(j);
    doorbell();
    start = cycle;
    while (u_mem.write_hold_age(2) < 20 && cycle - start < 200_000) @(posedge clk);
    if (u_mem.write_hold_age(2) < 20) fail("status response hold never engaged");

    @(negedge clk);
    u_mem.release_writes(2, u_mem.cycle + 8);
    seen = 0;
    if (offset == 0 && event_edge == 0) begin
      for (int unsigned n = 1; n < 200 && seen == 0; n++) begin
        @(posedge clk);
        @(negedge clk);
        if (irq) seen = n;
      end
      if (seen == 0) fail("DONE never set after the status response");
    end else begin
      repeat (int'(event_edge) + offset - 3) @(posedge clk);
      u_apb.transfer(1'b1, RegIrqStatus, IrqDone, 4'hf, rdata, err);
      if (err) fail("PSLVERR on the IRQ_STATUS write");
    end

    wait_cons(prod_idx, 200_000);
    u_clkrst.wait_cycles(20);
    reg_read(RegIrqStatus, status);
    done_after = status[0];
    jobs_done++;
    settle_job(j);
    clear_errors();
    reg_write(RegIrqStatus, 32'hf);
  endtask

  task automatic test_irq_race();
    int unsigned event_edge, seen;
    bit done_after[3];
    set_memory(20, 20, 0, 0);
    configure(40'h00_004A_0000, 8, 65536);
    reg_write(RegIrqEnable, IrqDone);

    race_job(0, 0, event_edge, done_after[0]);
    $display("[tb] DONE set %0d edges after the release", event_edge);
    if (event_edge < 4) fail("DONE set too soon after the release to place the write");
    else begin
      for (int offset = -1; offset <= 1; offset++) begin
        race_job(offset, event_edge, seen, done_after[offset+1]);
        $display("[tb] W1C of DONE %0d edges from the event: DONE reads %0d", offset,
                 done_after[offset+1]);
      end
      if (done_after[0] !== 1'b1) fail("W1C one edge before the event left DONE clear");
      if (done_after[1] !== 1'b1) fail("W1C in the cycle of the event cleared DONE");
      if (done_after[2] !== 1'b0) fail("W1C one edge after the event left DONE set");
    end
    reg_write(RegIrqEnable, 32'hf);
    irq_expect = 0;
    check_irq();
  endtask

  // REGISTER FIELDS
  task automatic test_regs_fields();
    logic [31:0] data;
    kt_tb_job j;
    bit seen_busy = 0;
    int unsigned bad_sizes[4] = '{0, 1, 4097, 8191};

    expect_reset_values();
    reg_read(RegCaps, caps);
    lanes = caps[31:16];

    // adaptive and approximate modes built in both builds, the IDFT and the precoder export as
    // the build parameters say
    expect_eq("CAPS bits 3:0", caps[3:0], {2'b11, KT_HAS_PRECODER, KT_HAS_IDFT});

    // RING_SIZE outside 2 to 4096 is refused
    reg_write(RegRingSize, 8);
    reg_write(RegProdIdx, 5);
    foreach (bad_sizes[i]) reg_write(RegRingSize, bad_sizes[i], 1);
    reg_expect(RegRingSize, 8);
    reg_expect(RegProdIdx, 5);

    // an accepted RING_SIZE write empties the ring, bits above the field are ignored
    reg_write(RegRingSize, 32'hffff_0010);
    reg_expect(RegRingSize, 16);
    reg_expect(RegProdIdx, 0);
    reg_expect(RegConsIdx, 0);
    reg_write(RegRingSize, 2);
    reg_write(RegProdIdx, 1);
    reg_write(RegProdIdx, 2, 1);
    reg_expect(RegProdIdx, 1);
    reg_write(RegRingSize, 4096);
    reg_write(RegProdIdx, 4095);
    reg_expect(RegProdIdx, 4095);
    reg_write(RegRingSize, 8);

    // writes ignore address bits 1:0 and PPROT
    reg_write(RegIrqEnable | 12'h3, 32'h5);
    reg_expect(RegIrqEnable, 32'h5);
    u_apb.prot = 3'b111;
    reg_write(RegIrqEnable, 32'ha);
    reg_expect(RegIrqEnable, 32'ha);
    reg_read(12'h00C, data, 1);
    u_apb.prot = 3'b000;
    reg_write(RegIrqEnable, 0);

    // ENABLE reads back, HALT_CLEAR reads zero
    configure(40'h00_0052_0000, 8, 65536);
    reg_expect(RegCtrl, 1);
    reg_write(RegCtrl, 3);
    reg_expect(RegCtrl, 1);

    // RING_BASE refused while a job is in a context with ENABLE low
    j = new_job(32, 4, 4);
    submit(j);
    doorbell();
    while (j.fetched == 0) @(posedge clk);
    reg_write(RegCtrl, 0);
    for (int n = 0; n < 2000 && !seen_busy; n++) begin
      reg_read(RegStat, data);
      seen_busy = data[0];
    end
    if (!seen_busy) fail("STAT.BUSY never seen during a job");
    else begin
      reg_write(RegRingBaseLo, 32'h0000_1000, 1);
      reg_write(RegRingBaseHi, 32'h0000_0001, 1);
      reg_write(RegRingSize, 4, 1);
    end
    reg_expect(RegRingBaseLo, 32'h0052_0000);
    reg_expect(RegRingBaseHi, 0);
    reg_expect(RegRingSize, 8);
    wait_cons(prod_idx, 1_000_000);
    reg_write(RegCtrl, 1);
    close_batch();

    // a rejected descriptor sets DONE, JOB_ERROR and ERRLOG and fills STAT bit 2
    submit(bad_descriptor(7));
    doorbell();
    wait_cons(prod_idx, 200_000);
    u_clkrst.wait_cycles(20);
    reg_expect(RegStat, 32'h4, 32'h4);
    reg_expect(RegIrqStatus, IrqDone | IrqJobError | IrqErrlog);

    // each enable bit alone, then each W1C bit alone
    for (int b = 0; b < 4; b++) begin
      reg_write(RegIrqEnable, 32'(1) << b);
      u_clkrst.wait_cycles(2);
      if (irq !== (b != 2)) fail($sformatf("irq %b with only enable bit %0d set", irq, b));
    end
    reg_write(RegIrqEnable, 32'hf);
    reg_write(RegIrqStatus, IrqJobError);
    reg_expect(RegIrqStatus, IrqDone | IrqErrlog);
    reg_write(RegIrqStatus, IrqDone);
    reg_expect(RegIrqStatus, IrqErrlog);
    reg_write(RegIrqStatus, IrqFatal);
    reg_expect(RegIrqStatus, IrqErrlog);
    reg_write(RegIrqStatus, IrqErrlog);
    reg_expect(RegIrqStatus, 0);
    u_clkrst.wait_cycles(2);
    if (irq !== 1'b0) fail("irq high with IRQ_STATUS clear");

    // the rejected job's record, counters and log entry, then a pop of the empty log
    foreach (jobs[i])
      if (!jobs[i].checked) begin
        jobs_done++;
        jobs_failed++;
        log_queue.push_back(i);
        check_job(i);
      end
    reg_expect(RegJobsDone, jobs_done);
    reg_expect(RegJobsFailed, jobs_failed);
    drain_errlog();
    reg_expect(RegStat, 0, 32'h4);
    reg_write(RegErrlogPop, 0);
    reg_expect(RegErrlogStat, 0);
    reg_expect(RegErrlogCode, 0);

    submit(healthy_job());
    doorbell();
    close_batch();
  endtask

  // RESETS AT MORE POINTS
  task automatic reset_in_traffic(input string where, input int unsigned edges = 4);
    foreach (jobs[i]) if (!jobs[i].checked) jobs[i].killed = 1;
    $display("[tb] reset %s, %0d read beats and %0d write beats so far", where, u_mem.rd_beats,
             u_mem.wr_beats);
    u_clkrst.reset(edges);

    // first access right after reset
    reg_expect(RegStat, 0);
    if (irq !== 1'b0) fail("irq high after reset");
    expect_reset_values();

    void'(stray_sweep());
    kt_model_reset();
    u_mem.clear();
    clear_errors();
    registry_clear();
    log_queue.delete();
    jobs_done = 0;
    jobs_failed = 0;
    irq_expect = 0;
    timeout = 65536;
  endtask

  task automatic after_reset_job(input addr_t base);
    configure(base, 8, 65536);
    submit(new_job(32, 4, 4));
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
  endtask

  task automatic test_reset_points();
    kt_tb_job j;
    longint unsigned start;
    set_memory(50, 50, 10, 1);

    // reads in flight, nothing written yet
    configure(40'h00_0054_0000, 8, 65536);
    j = new_job(32, 8, 8);
    submit(j);
    doorbell();
    arm_watchdog(0);
    while (u_mem.rd_beats < 60) @(posedge clk);
    if (u_mem.wr_beats != 0) fail("writes before the planned reset point");
    reset_in_traffic("with tile reads in flight");
    after_reset_job(40'h00_0056_0000);

    // a status response held back
    j = new_job(16, 2, 2);
    u_mem.withhold_write(2, j.status_addr, j.status_addr + 127, 0);
    submit(j);
    doorbell();
    start = cycle;
    while (u_mem.write_hold_age(2) < 100 && cycle - start < 200_000) @(posedge clk);
    if (u_mem.write_hold_age(2) < 100) fail("status response hold never engaged");
    reset_in_traffic("with a status response outstanding");
    after_reset_job(40'h00_0058_0000);

    // halted after a failed status write, with log entries and irq high
    j = new_job(16, 2, 2);
    add_error(j.status_addr, j.status_addr + 127, 1, 1);
    submit(bad_descriptor(3));
    submit(j);
    submit(healthy_job());
    doorbell();
    wait_irq_bit(IrqFatal, 300_000);
    reg_expect(RegStat, 32'h6, 32'h6);
    if (irq !== 1'b1) fail("irq low while halted with FATAL enabled");
    reset_in_traffic("while halted with error log entries");
    after_reset_job(40'h00_005A_0000);
  endtask

  // ABORT UNDER WRITE BACKPRESSURE
  // The write port withholds most ready cycles and every layer carries 256QAM, so results back up
  // into the small-matrix engine's output while a read error on a later channel tile aborts the
  // job. The cycle bound assumes 10% withheld, so these jobs get an allowance.
  task automatic abort_backpressure_phase(input int unsigned rbs, input int unsigned rb);
    kt_tb_job j = new_job(32, 16, rbs, 3);
    kt_tb_job later[2];
    addr_t at = j.get_addr('h38) + addr_t'(3 * j.word['h40/4] + 48 * 32 * rb + 64);

    $display("[tb] read error on RB %0d of %0d at %h under write backpressure", rb, rbs, at);
    add_error(at, at, 0, 1);
    j.extra_cycles = 40_000;
    submit(j);
    later[0] = new_job(32, 16, 2);
    later[1] = new_job(16, 8, 3);
    foreach (later[i]) begin
      later[i].extra_cycles = 40_000;
      submit(later[i]);
    end
    doorbell();
    arm_watchdog(120_000);
    close_batch();
    expect_eq("model code of the aborted job", j.code, CodeAborted);
    clear_errors();
  endtask

  // The memory also takes write data ahead of its address here, so that the order checker sees
  // bursts whose data leads their address handshake.
  task automatic test_abort_backpressure();
    longint unsigned ahead = u_dut.u_tb_order_chk.bursts_ahead;
    set_memory(50, 50, 0, 1);
    u_mem.set_write_port(50, 75, 75, 20, 1);
    u_mem.w_early = 1;
    configure(40'h00_005C_0000, 8, 65536);
    abort_backpressure_phase(6, 5);
    abort_backpressure_phase(24, 20);
    $display("[tb] %0d write bursts with data ahead of their address", u_dut.u_tb_order_chk.bursts_ahead - ahead);
    if (u_dut.u_tb_order_chk.bursts_ahead == ahead) fail("no write data ahead of its address");
  endtask

  // TEST PROCESSES
  initial begin
    enter_test_process();
    if (test_is("top_rlast")) test_rlast();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_status_fail")) test_status_fail();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_write_timeout")) test_write_timeout(0, 1);
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_write_b_timeout")) test_write_timeout(2, 2);
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_irq_race")) test_irq_race();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_regs_fields")) test_regs_fields();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_reset_points")) test_reset_points();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_abort_backpressure")) test_abort_backpressure();
    leave_test_process();
  end
