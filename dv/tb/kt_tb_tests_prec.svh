  // PRECODER EXPORT TESTS
  // Included in kt_tb_top after kt_tb_tests_jobpath.svh, whose helpers these tests reuse.

  // A build without the export would pass these tests on UNSUPPORTED records, so it fails them.
  function automatic bit precoder_built();
    if (caps[1]) return 1;
    fail($sformatf("CAPS %08h: the precoder export is not built", caps));
    return 0;
  endfunction

  // Export bit and a block buffer of the job's own. Bits 5:0 of PRECODER_ADDR are ignored.
  function automatic void add_precoder(input kt_tb_job j);
    addr_t at = kt_tb_heap::take(j.precoder_bytes(), 64);
    j.precoder = 1;
    j.precoder_addr = at;
    j.set_field('h00, 17, 1, 1);
    j.set_addr('h78, at | addr_t'($urandom_range(0, 63)));
  endfunction

  function automatic longint unsigned block_bytes(input kt_tb_job j);
    return 64 + 4 * longint'(j.antennas) * j.layers;
  endfunction

  // INPUT EDITS
  // Applied after new_job() and before submit(), to both memories. Channel rows and the channel
  // values of one subcarrier are whole lines, because B is a multiple of 16.
  function automatic addr_t channel_at(input kt_tb_job j, input int unsigned layer,
                                       input int unsigned subcarrier, input int unsigned antenna);
    return j.get_addr('h38) + addr_t'(layer * longint'(j.word['h40/4]) +
                                      4 * (longint'(subcarrier) * j.antennas + antenna));
  endfunction

  // Layer 'copy' gets the channel of layer 'source' on every subcarrier, and N0 is zero, so the
  // Gram matrix is singular and every factorization is loaded.
  function automatic void identical_users(input kt_tb_job j, input int unsigned source,
                                          input int unsigned copy);
    longint unsigned row = 48 * longint'(j.antennas) * j.rbs;
    for (longint unsigned n = 0; n < row; n += 64)
      put_line(channel_at(j, copy, 0, 0) + addr_t'(n),
               u_mem.read_line(channel_at(j, source, 0, 0) + addr_t'(n)));
    j.word['h0C/4] = 0;
  endfunction

  function automatic void zero_column(input kt_tb_job j, input int unsigned layer, input int unsigned rb);
    addr_t at = channel_at(j, layer, 12 * rb + 6, 0);
    for (int unsigned n = 0; n < 4 * j.antennas; n += 64) put_line(at + addr_t'(n), '0);
  endfunction

  function automatic void clip_channel(input kt_tb_job j, input int unsigned layer, input int unsigned rb);
    addr_t at = channel_at(j, layer, 12 * rb + 6, $urandom_range(0, j.antennas - 1));
    logic [511:0] data = u_mem.read_line({at[39:6], 6'd0});
    data[8*at[5:0]+:16] = $urandom_range(0, 1) ? 16'h7fff : 16'h8000;
    put_line({at[39:6], 6'd0}, data);
  endfunction

  // TALLY
  // What the RB headers and fault entries of subcarrier 6 show over a run, so that a test can
  // require that its corners were reached.
  int unsigned precoder_blocks = 0;
  int unsigned precoder_loaded = 0;
  int unsigned precoder_zero = 0;
  int unsigned precoder_no_layer = 0;  // every layer a zero column, EW 0
  int unsigned precoder_clip = 0;
  int unsigned precoder_stepped = 0;  // inverse from a passing step
  int unsigned precoder_promoted = 0;

  function automatic logic [31:0] word_at(input addr_t a);
    logic [511:0] data = u_mem.read_line({a[39:6], 6'd0});
    return data[8*a[5:0]+:32];
  endfunction

  function automatic void tally_precoder(input kt_tb_job j);
    if (!j.precoder || !j.writes_once()) return;
    for (int unsigned r = 0; r < j.rbs; r++) begin
      logic [31:0] header = word_at(j.precoder_addr + addr_t'(r * block_bytes(j)));
      logic [31:0] fault = word_at(j.fault_addr + addr_t'(4 * (12 * r + 6)));
      logic [15:0] used = 16'((32'd1 << j.layers) - 1);
      int stepped;
      real bound;
      precoder_blocks++;
      if (header[8]) precoder_loaded++;
      if (header[10]) precoder_clip++;
      if (header[31:16] != 0) precoder_zero++;
      if (header[31:16] == used) begin
        precoder_no_layer++;
        expect_eq("EW of a block without a valid layer", header[7:0], 0);
      end
      if (fault[21]) precoder_promoted++;
      if (kt_model_job_bound(j.handle, int'(12 * r + 6), stepped, bound) != 0 && stepped != 0)
        precoder_stepped++;
    end
  endfunction

  task automatic close_precoder_batch(input longint unsigned limit = 2_000_000);
    kt_tb_job batch[$];
    foreach (jobs[i]) if (!jobs[i].checked) batch.push_back(jobs[i]);
    close_batch(limit);
    foreach (batch[i]) tally_precoder(batch[i]);
  endtask

  // Jobs that must run to OK, so that none passes on an UNSUPPORTED record.
  function automatic void expect_ok(input kt_tb_job j, input string what);
    if (j.code != CodeOk) fail($sformatf("%s: model code %s, expected OK", what, code_name(j.code)));
  endfunction

  // RANDOM JOBS WITH AND WITHOUT THE EXPORT
  function automatic kt_tb_job precoder_job(input int unsigned max_rbs, input bit with_export);
    int unsigned spacing[6] = '{1, 2, 3, 4, 6, 12};
    int unsigned antennas = 16 << $urandom_range(0, 2);
    int unsigned layers = $urandom_range(1, antennas < 16 ? antennas : 16);
    kt_tb_job j = new_job(antennas, layers, $urandom_range(1, max_rbs), -1, real'($urandom_range(0, 20)),
                          real'($urandom_range(10, 35)), real'($urandom_range(0, 3) * 16));
    case ($urandom_range(0, 4))
      1, 2: j.set_mode(1, spacing[$urandom_range(0, 5)], 1, 0, random_tau(), 0);
      3: j.set_mode(2, 0, $urandom_range(1, 3), 1'($urandom), random_tau(), 0);
      default: ;
    endcase
    if (with_export) add_precoder(j);
    return j;
  endfunction

  task automatic precoder_random_phase(input int unsigned count, input int unsigned max_rbs,
                                       input longint unsigned allowance);
    for (int n = 0; n < count; n++) begin
      kt_tb_job j = precoder_job(max_rbs, $urandom_range(0, 2) != 0);
      j.extra_cycles = allowance;
      submit(j);
      if (j.precoder) expect_ok(j, job_text(j));
      if ($urandom_range(0, 2) == 0 || n == count - 1) begin
        arm_watchdog(allowance * count);
        doorbell();
        u_clkrst.wait_cycles($urandom_range(0, 400));
      end
      if ((prod_idx + 1) % 16 == 0) begin
        arm_watchdog(allowance * count);
        doorbell();
        close_precoder_batch();
      end
    end
    close_precoder_batch();
  endtask

  // CORNERS OF SUBCARRIER 6
  // In adaptive mode subcarrier 6 is a base point at S = 1, 4 and 12 and a step at S = 2, 3 and 6.
  task automatic precoder_corner_phase();
    kt_tb_job j;
    kt_tb_job corner[$];
    int unsigned spacing[4] = '{12, 3, 6, 2};

    // identical users with N0 = 0: loaded bases, steps from them promoted and loaded
    j = new_job(64, 8, 2, -1, 6.0, 30.0);
    identical_users(j, 0, 5);
    corner.push_back(j);
    foreach (spacing[i]) begin
      j = new_job(32, 4, 2, -1, 6.0, 30.0, 16.0);
      identical_users(j, 1, 2);
      j.set_mode(1, spacing[i], 1, 0, 16'h0800, 0);
      corner.push_back(j);
    end

    // zero columns at subcarrier 6, one layer or every layer
    j = new_job(32, 6, 3, -1, 10.0, 25.0, 16.0);
    zero_column(j, 2, 0);
    zero_column(j, 5, 2);
    zero_column(j, 0, 2);
    corner.push_back(j);
    j = new_job(16, 4, 2, -1, 10.0, 25.0, 16.0);
    zero_column(j, 3, 1);
    j.set_mode(1, 6, 1, 0, 16'h0800, 0);
    corner.push_back(j);
    j = new_job(16, 1, 2);
    zero_column(j, 0, 1);
    corner.push_back(j);

    // a clipped channel value at subcarrier 6
    j = new_job(32, 4, 2, -1, 10.0, 25.0, 16.0);
    clip_channel(j, 1, 0);
    j.set_mode(1, 3, 1, 0, 16'h0800, 0);
    corner.push_back(j);

    foreach (corner[i]) begin
      add_precoder(corner[i]);
      submit(corner[i]);
      expect_ok(corner[i], job_text(corner[i]));
      if (i % 5 == 4 || i == corner.size() - 1) begin
        arm_watchdog(0);
        doorbell();
        close_precoder_batch();
      end
    end
  endtask

  // ABORTS
  // A read error on a later channel tile aborts an export job while some of its RBs are in the
  // precoder. Five export jobs follow, so that the fifth reuses the aborted job's context tag.
  task automatic precoder_abort_phase(input int unsigned mode_code);
    kt_tb_job j = new_job(32, 8, 6, -1, 10.0, 30.0, 16.0);
    int unsigned rb = $urandom_range(1, 5);
    addr_t at = j.get_addr('h38) + addr_t'(2 * j.word['h40/4] + 48 * 32 * rb + 64);
    if (mode_code == 1) j.set_mode(1, 3, 1, 0, 16'h0800, 0);
    add_precoder(j);
    $display("[tb] read error on RB %0d of an export job at %h, then five export jobs", rb, at);
    add_error(at, at, 0, 1);
    submit(j);
    for (int n = 0; n < 5; n++) begin
      kt_tb_job next = new_job(32, 8, 2, -1, 10.0, 30.0, 16.0);
      if (n % 2 == 1) next.set_mode(1, 6, 1, 0, 16'h0800, 0);
      add_precoder(next);
      submit(next);
      expect_ok(next, job_text(next));
    end
    arm_watchdog(0);
    doorbell();
    close_precoder_batch();
    expect_eq("model code of the aborted export job", j.code, CodeAborted);
    clear_errors();
  endtask

  // RESET
  // A reset lands while export jobs are in flight, at a random point after their first writes.
  // Jobs after it must see nothing of the channel or inverse halves that the taps held.
  task automatic precoder_reset_phase();
    kt_tb_job j = new_job(64, 8, 6, -1, 10.0, 30.0, 16.0);
    longint unsigned start = u_mem.wr_beats;
    int unsigned beats = $urandom_range(5, 150);
    j.set_mode(1, 3, 1, 0, 16'h0800, 0);
    add_precoder(j);
    submit(j);
    j = new_job(32, 4, 2);
    add_precoder(j);
    submit(j);
    doorbell();
    arm_watchdog(0);
    while (u_mem.wr_beats < start + beats) @(posedge clk);
    foreach (jobs[i]) if (!jobs[i].checked) jobs[i].killed = 1;
    $display("[tb] reset after %0d write beats of two export jobs", u_mem.wr_beats - start);
    u_clkrst.reset(4);
    void'(stray_sweep());

    // fresh memory, model and registry
    kt_model_reset();
    u_mem.clear();
    clear_errors();
    registry_clear();
    log_queue.delete();
    jobs_done = 0;
    jobs_failed = 0;
    irq_expect = 0;
    timeout = 65536;
    configure(40'h00_004C_0000, 8, 65536);
    for (int n = 0; n < 4; n++) begin
      j = new_job(32, 8, $urandom_range(1, 3), -1, 10.0, 30.0, 16.0);
      if (n % 2 == 0) j.set_mode(1, 3, 1, 0, 16'h0800, 0);
      add_precoder(j);
      submit(j);
      expect_ok(j, job_text(j));
    end
    doorbell();
    arm_watchdog(0);
    close_precoder_batch();
  endtask

  task automatic test_precoder();
    int unsigned count = 16;
    int unsigned max_rbs = 4;
    void'($value$plusargs("jobs=%d", count));
    void'($value$plusargs("max_rbs=%d", max_rbs));
    set_memory(200, 200, 10, 1);
    configure({8'($urandom_range(0, 255)), 16'($urandom), 16'd0}, 16, 65536);
    if (!precoder_built() || !modes_built()) return;

    precoder_random_phase(count, max_rbs, 0);
    precoder_corner_phase();
    precoder_abort_phase(0);
    precoder_abort_phase(1);

    // the write port withholds most ready cycles, which the cycle bound does not assume
    $display("[tb] precoder jobs under write backpressure");
    u_mem.set_write_port(200, 60, 60, 20, 1);
    precoder_random_phase(count / 2, max_rbs, 60_000);
    set_memory(200, 200, 10, 1);
    precoder_reset_phase();

    $display("[tb] precoder blocks: %0d, LOADED %0d, zero columns %0d (%0d without a valid layer), CLIP_CHANNEL %0d, stepped %0d, promoted %0d",
             precoder_blocks, precoder_loaded, precoder_zero, precoder_no_layer, precoder_clip,
             precoder_stepped, precoder_promoted);
    if (precoder_loaded == 0 || precoder_zero == 0 || precoder_no_layer == 0 || precoder_clip == 0 ||
        precoder_stepped == 0 || precoder_promoted == 0)
      fail("a corner of subcarrier 6 was not reached");
  endtask

  // WRITE ERRORS ON PRECODER BLOCKS
  // The failing line is the header line or a weight line of RB 2. The job still writes every
  // other byte, and the next jobs, one of them with the export, run normally.
  task automatic precoder_write_error_phase(input int detail, input bit header_line);
    kt_tb_job j = new_job(32, 4, 4);
    kt_tb_job next;
    addr_t at;
    add_precoder(j);
    at = j.precoder_addr + addr_t'(2 * block_bytes(j) + (header_line ? 0 : 64 * $urandom_range(1, 8)));
    $display("[tb] write %s on the precoder %s line at %h", detail == 1 ? "SLVERR" : "DECERR",
             header_line ? "header" : "weight", at);
    add_error(at, at + 63, 1, detail);
    submit(j);
    next = new_job(32, 4, 4);
    add_precoder(next);
    submit(next);
    submit(new_job(16, 2, 2));
    doorbell();
    arm_watchdog(0);
    close_precoder_batch();
    expect_eq("model code of the job with a failed precoder write", j.code, CodeWriteError);
    expect_ok(next, "job after the failed precoder write");
    clear_errors();
  endtask

  // The write response of one precoder line held past TIMEOUT, then released.
  task automatic precoder_write_timeout_phase();
    kt_tb_job j = new_job(32, 4, 4);
    kt_tb_job next;
    addr_t at;
    int unsigned wait_cycles = 2000;
    longint unsigned start;
    add_precoder(j);
    at = j.precoder_addr + addr_t'(block_bytes(j) + 64 * $urandom_range(0, 8));
    $display("[tb] write response of the precoder line at %h held past TIMEOUT %0d", at, wait_cycles);
    reg_write(RegTimeout, wait_cycles);
    timeout = wait_cycles;
    u_mem.withhold_write(2, at, at + 63, 0);
    kt_model_err_add(64'(at), 64'(at + 63), 1, 3);
    j.extra_cycles = 4 * wait_cycles;
    submit(j);
    next = new_job(16, 2, 2);
    add_precoder(next);
    submit(next);
    doorbell();
    arm_watchdog(8 * wait_cycles);

    start = cycle;
    while (u_mem.write_hold_age(2) < 2 * wait_cycles && cycle - start < 400_000) @(posedge clk);
    if (u_mem.write_hold_age(2) < 2 * wait_cycles) fail("precoder response hold never engaged");
    u_mem.release_writes(2, u_mem.cycle);
    close_precoder_batch();
    expect_eq("model code of the job with a timed-out precoder write", j.code, CodeWriteError);
    expect_ok(next, "job after the timed-out precoder write");
    clear_errors();
    reg_write(RegTimeout, 65536);
    timeout = 65536;
  endtask

  task automatic test_precoder_write_error();
    set_memory(50, 50, 5, 1);
    configure(40'h00_0046_0000, 8, 65536);
    if (!precoder_built()) return;
    precoder_write_error_phase(1, 0);
    precoder_write_error_phase(2, 1);
    precoder_write_timeout_phase();
    submit(healthy_job());
    doorbell();
    close_batch();
  endtask

  // PERFORMANCE
  // The adaptive slot of target 1 with the export on, two jobs back to back. without_export is
  // the figure of the same slot without it from the same run, or 0 when not measured.
  task automatic perf_precoder(input longint unsigned without_export);
    kt_tb_job batch[2];
    longint unsigned per_slot;
    foreach (batch[n]) begin
      batch[n] = new_job(64, 8, 273, -1, 10.0, 30.0, 40.0);
      batch[n].set_mode(1, 12, 1, 0, 16'h0800, 0);
      add_precoder(batch[n]);
      submit(batch[n]);
      expect_ok(batch[n], "precoder perf job");
    end
    arm_watchdog(0);
    doorbell();
    close_batch(10_000_000);
    foreach (batch[n]) begin
      logic [511:0] record = u_mem.read_line(batch[n].status_addr);
      $display("[tb] perf: adaptive S 12 with the precoder export, B 64, U 8, N 273, job %0d: %0d cycles to its status response, %0d promoted subcarriers",
               n, batch[n].finish - (n == 0 ? batch[n].arrival : batch[n-1].finish), record[8*'h18+:16]);
    end
    per_slot = (batch[1].finish - batch[0].arrival) / 2;
    if (without_export != 0)
      $display("[tb] perf: target 1 with the precoder export: %0d cycles per slot, %0d without it, target 150000 %s",
               per_slot, without_export, per_slot <= 150_000 ? "met" : "missed");
    else
      $display("[tb] perf: target 1 with the precoder export: %0d cycles per slot, target 150000 %s",
               per_slot, per_slot <= 150_000 ? "met" : "missed");
    if (per_slot > 150_000) fail($sformatf("adaptive full slot with the export takes %0d cycles", per_slot));
  endtask

  task automatic test_perf_precoder();
    set_memory(200, 200, 10, 1);
    configure(40'h00_0040_0000, 8, 65536);
    if (!precoder_built() || !modes_built()) return;
    perf_precoder(0);
  endtask

  // MINIMAL BUILD
  // An export job completes with UNSUPPORTED after its descriptor fetch of two beats, and a
  // healthy job follows it.
  task automatic test_precoder_unsupported();
    set_memory(50, 50, 5, 1);
    configure(40'h00_0048_0000, 8, 65536);
    if (KT_HAS_PRECODER || caps[1]) begin
      fail($sformatf("CAPS %08h: this test runs on a build without the precoder export", caps));
      return;
    end
    for (int n = 0; n < 3; n++) begin
      kt_tb_job j = precoder_job(4, 1);
      longint unsigned reads_before = u_mem.rd_beats;
      submit(j);
      expect_eq("model code of an export job in the minimal build", j.code, CodeUnsupported);
      doorbell();
      close_batch();
      if (u_mem.rd_beats - reads_before != 2)
        fail($sformatf("%s: %0d read beats, expected the descriptor fetch of 2", job_text(j),
                       u_mem.rd_beats - reads_before));
      if (u_mem.bytes_written(j.precoder_addr, j.precoder_addr + addr_t'(j.precoder_bytes())) != 0)
        fail($sformatf("%s: precoder bytes written", job_text(j)));
      submit(healthy_job());
      doorbell();
      close_batch();
    end
  endtask

  task automatic run_precoder_test(input string name, output bit found);
    found = 1;
    case (name)
      "top_precoder": test_precoder();
      "top_precoder_write_error": test_precoder_write_error();
      "perf_precoder": test_perf_precoder();
      "top_precoder_unsupported": test_precoder_unsupported();
      "top_precoder_backpressure": test_precoder_backpressure();
      "top_precoder_abort": test_precoder_abort();
      default: found = 0;
    endcase
  endtask

  // EXPORT UNDER WRITE BACKPRESSURE
  // Export jobs run while the write port stops for stretches of hundreds to thousands of cycles,
  // so that the precoder's output, its two RB slots, the channel tap and the links behind them
  // back up. Most jobs have 64 antennas, where one channel takes 32 beats of the tap buffer. Every
  // job must see at least two stretches between the start of its count and its status.
  function automatic kt_tb_job backpressure_job();
    int unsigned spacing[6] = '{1, 2, 3, 4, 6, 12};
    int unsigned antennas = $urandom_range(0, 3) == 0 ? 32 : 64;
    kt_tb_job j = new_job(antennas, $urandom_range(2, 8), $urandom_range(12, 24), -1,
                          real'($urandom_range(0, 20)), real'($urandom_range(10, 35)),
                          real'($urandom_range(0, 3) * 16));
    case ($urandom_range(0, 3))
      1, 2: j.set_mode(1, spacing[$urandom_range(0, 5)], 1, 0, random_tau(), 0);
      3: j.set_mode(2, 0, $urandom_range(1, 3), 1'($urandom), random_tau(), 0);
      default: ;
    endcase
    add_precoder(j);
    return j;
  endfunction

  task automatic test_precoder_backpressure();
    int unsigned count = 6;
    int first;
    kt_tb_job j;
    void'($value$plusargs("jobs=%d", count));
    set_memory(200, 200, 10, 1);
    configure(40'h00_0076_0000, 16, 65536);
    if (!precoder_built() || !modes_built()) return;

    first = jobs.size();
    for (int n = 0; n < count; n++) begin
      j = backpressure_job();
      submit(j);
      expect_ok(j, job_text(j));
    end
    j = new_job(32, 16, 6, -1, 10.0, 25.0, 16.0);
    add_precoder(j);
    submit(j);
    expect_ok(j, job_text(j));

    start_stretches(200, 1200, 300, 3000);
    arm_watchdog(1_000_000);
    doorbell();
    close_precoder_batch(6_000_000);
    stop_stretches();

    $display("[tb] %0d write port stretches, %0d cycles in all", stretch_to.size(), stretch_cycles());
    for (int i = first; i < jobs.size(); i++) begin
      int unsigned seen = stretches_within(count_start(i), jobs[i].finish);
      $display("[tb] %s: %0d stretches while it ran", job_text(jobs[i]), seen);
      if (jobs[i].finish == 0 || seen < 2)
        fail($sformatf("%s: %0d stretches while it ran", job_text(jobs[i]), seen));
    end
  endtask

  // ABORT BEHIND A STOPPED WRITE PORT
  // Job A (two RBs at 64 antennas and 8 layers) writes its first precoder line, and the write
  // port then stops for 12,000 cycles, so that A's blocks hold both RB slots of the precoder and
  // the links behind it back up. Meanwhile a read of RB rb of export job B fails, and B is aborted
  // while the channels of its earlier RBs wait in the tap buffer, with export job C right behind
  // it. Kind 0 gives the channel burst SLVERR, kind 1 withholds it past TIMEOUT and kind 2 gives a
  // sample burst SLVERR. B's status must name the error, and A, C and a fourth export job must be
  // exact.
  //
  // The abort is placed from the ports. With kinds 0 and 2 the failing burst is withheld until the
  // write port has stopped, its address has been taken and every channel beat of B's earlier RBs
  // has arrived, and it is then released. With kind 1 it times out TIMEOUT cycles after its
  // address, and the same conditions are checked at that time. The phase fails when the abort
  // does not fall inside the stopped time with those conditions met and no precoder line of B
  // written.
  task automatic wait_precoder_write(input kt_tb_job j, input longint unsigned limit, output bit seen);
    longint unsigned start = cycle;
    addr_t hi = j.precoder_addr + addr_t'(j.precoder_bytes());
    seen = 0;
    while (!seen && cycle - start < limit) begin
      @(negedge clk);
      seen = wr_awvalid && wr_awready && wr_awaddr >= j.precoder_addr && wr_awaddr < hi;
    end
  endtask

  // The read burst that holds watch_at, the first error response on either read port, the channel
  // beats of job B's RBs below watch_rb and B's first precoder write.
  addr_t           watch_at = '1;
  longint unsigned watch_ar = 0;
  longint unsigned watch_error = 0;
  addr_t           watch_chn = '1;  // B's channel base, layer stride and layers
  longint unsigned watch_stride = 1;
  int unsigned     watch_layers = 0;
  int unsigned     watch_rb = 0;
  int unsigned     watch_beats = 0;
  addr_t           watch_prec_lo = '1;
  addr_t           watch_prec_hi = '0;
  longint unsigned watch_prec = 0;
  addr_t           chn_addr_of[16];

  always @(posedge clk)
    if (rst_n) begin
      if (chn_arvalid && chn_arready && watch_ar == 0 && chn_araddr <= watch_at &&
          watch_at < chn_araddr + addr_t'(64 * (int'(chn_arlen) + 1)))
        watch_ar = cycle;
      if (smp_arvalid && smp_arready && watch_ar == 0 && smp_araddr <= watch_at &&
          watch_at < smp_araddr + addr_t'(128 * (int'(smp_arlen) + 1)))
        watch_ar = cycle;
      if (watch_error == 0 && ((chn_rvalid && chn_rready && chn_rresp != 2'b00) ||
                               (smp_rvalid && smp_rready && smp_rresp != 2'b00)))
        watch_error = cycle;
      if (chn_rvalid && chn_rready && chn_addr_of[chn_rid] >= watch_chn &&
          chn_addr_of[chn_rid] < watch_chn + addr_t'(watch_layers * watch_stride) &&
          (chn_addr_of[chn_rid] - watch_chn) % watch_stride < addr_t'(48 * 64 * watch_rb))
        watch_beats++;
      if (chn_arvalid && chn_arready) chn_addr_of[chn_arid] = chn_araddr;
      if (wr_awvalid && wr_awready && watch_prec == 0 && wr_awaddr >= watch_prec_lo && wr_awaddr < watch_prec_hi)
        watch_prec = cycle;
    end

  // A piece of the write port stop that starts now, with gap open cycles behind it. Once the
  // failing burst's address is taken, a piece whose gap would come within StopMargin cycles of
  // the timeout ends early instead, so that the next piece starts StopMargin cycles before it.
  // The next piece then keeps its full length, because the timeout lies well inside it.
  localparam int unsigned StopMargin = 100;

  function automatic int unsigned stop_piece(input longint unsigned abort_at, input int unsigned length,
                                             input int unsigned gap);
    longint unsigned gap_from = cycle + length;
    if (abort_at == 0 || abort_at + StopMargin < gap_from || abort_at > gap_from + gap + StopMargin)
      return length;
    if (abort_at < cycle + gap + 2 * StopMargin) return length;
    return int'(abort_at - cycle) - gap - StopMargin;
  endfunction

  // mode_c 0 is exact, 1 adaptive at S = 12 and 2 approximate with one term.
  task automatic precoder_abort_stall_phase(input int unsigned kind, input int unsigned rb,
                                            input int unsigned layers_b, input int unsigned antennas_c,
                                            input int unsigned layers_c, input int unsigned mode_c);
    kt_tb_job a = new_job(64, 8, 2, -1, 10.0, 30.0, 16.0);
    kt_tb_job b = new_job(64, layers_b, 10, -1, 10.0, 30.0, 16.0);
    kt_tb_job c = new_job(antennas_c, layers_c, 8, -1, 10.0, 30.0, 16.0);
    kt_tb_job d = new_job(32, 4, 2, -1, 10.0, 30.0, 16.0);
    addr_t line = addr_t'(48 * 64 * rb + 64 * $urandom_range(0, 47));
    addr_t at = kind == 2 ? b.get_addr('h28) + addr_t'($urandom_range(0, 11) * b.word['h30/4]) + line :
                            b.get_addr('h38) + line;
    int unsigned wait_cycles = 4000;
    int unsigned length = 12_000;
    int unsigned earlier_beats = layers_b * 48 * rb;
    longint unsigned open_at = u_mem.cycle + 60_000;
    longint unsigned abort_at, from, placed = 0;
    int unsigned beats_at_abort = 0;
    bit seen, watched = 0;

    if (mode_c == 1) c.set_mode(1, 12, 1, 0, 16'h0800, 0);
    if (mode_c == 2) c.set_mode(2, 0, 1, 0, 16'h0800, 0);
    add_precoder(a);
    add_precoder(b);
    add_precoder(c);
    add_precoder(d);
    if (kind != 1) begin
      $display("[tb] SLVERR on %s RB %0d of export job %0h at %h, held until the write port stops",
               kind == 2 ? "sample" : "channel", rb, b.job_id, at);
      add_error(at, at, 0, 1);
      u_mem.withhold(at, at, 0);
    end else begin
      $display("[tb] channel read of RB %0d of export job %0h at %h withheld past TIMEOUT %0d", rb, b.job_id,
               at, wait_cycles);
      reg_write(RegTimeout, wait_cycles);
      timeout = wait_cycles;
      u_mem.withhold(at, at, open_at);
      kt_model_err_add(64'(at), 64'(at), 0, 3);
      b.extra_cycles = wait_cycles;
    end
    submit(a);
    submit(b);
    submit(c);
    submit(d);
    expect_ok(a, "export job ahead of the abort");
    expect_eq("model code of the aborted export job", b.code, CodeAborted);
    expect_ok(c, "export job behind the abort");
    expect_ok(d, "second export job behind the abort");

    watch_at = at;
    watch_ar = 0;
    watch_error = 0;
    watch_chn = b.get_addr('h38);
    watch_stride = b.word['h40/4];
    watch_layers = b.layers;
    watch_rb = rb;
    watch_beats = 0;
    watch_prec_lo = b.precoder_addr;
    watch_prec_hi = b.precoder_addr + addr_t'(b.precoder_bytes());
    watch_prec = 0;
    arm_watchdog(length + 200_000);
    doorbell();
    wait_precoder_write(a, 200_000, seen);
    if (!seen) fail("no precoder write of the first job");

    // The failing burst is let go from a process of its own while the port is stopped. A write
    // wait of TIMEOUT cycles would end job A with WRITE_ERROR, so under the short TIMEOUT of kind
    // 1 the port stops in pieces of 3,000 cycles with 16 open cycles between them, planned by
    // stop_piece so that no open cycle comes near the timeout.
    from = cycle;
    fork
      begin
        if (kind != 1) begin
          while (cycle < from + length - 2000 && (watch_ar == 0 || watch_beats < earlier_beats)) @(posedge clk);
          placed = cycle;
          u_mem.release_reads(at, at, u_mem.cycle);
          while (watch_error == 0 && cycle < from + 4 * length) @(posedge clk);
        end else
          while ((watch_ar == 0 || cycle < watch_ar + wait_cycles) && cycle < from + 4 * length) @(posedge clk);
        beats_at_abort = watch_beats;
        watched = 1;
      end
    join_none
    if (kind != 1) write_stretch(length, 0);
    else
      do begin
        int unsigned piece = stop_piece(watch_ar == 0 ? 0 : watch_ar + wait_cycles, wait_cycles - 1000, 16);
        if (piece != wait_cycles - 1000)
          $display("[tb] write port stop piece cut to %0d cycles, so that the next one holds the timeout at %0d",
                   piece, watch_ar + wait_cycles);
        write_stretch(piece, 0);
        u_clkrst.wait_cycles(16);
      end while (cycle < from + length || watch_ar == 0 || cycle < watch_ar + wait_cycles + 2000);
    close_precoder_batch(2_000_000);
    if (!watched) fail("the failing burst was never answered");

    // a withheld burst times out TIMEOUT cycles after its address
    abort_at = kind != 1 ? watch_error : (watch_ar == 0 ? 0 : watch_ar + wait_cycles);
    $display("[tb] write port stopped from cycle %0d to %0d, failing burst taken at %0d, released at %0d, abort of job %0h at %0d, %0d of %0d earlier channel beats by then, first precoder write of the job at %0d",
             from, stretch_to[$], watch_ar, placed, b.job_id, abort_at, beats_at_abort, earlier_beats, watch_prec);
    if (abort_at == 0 || stretches_within(abort_at, abort_at) == 0)
      fail($sformatf("the abort of job %0h fell outside the stopped time", b.job_id));
    if (kind != 1 && (watch_ar == 0 || placed == 0 || watch_ar > placed))
      fail($sformatf("the failing burst of job %0h was let go before its address was taken", b.job_id));
    if (beats_at_abort < earlier_beats)
      fail($sformatf("%0d of %0d channel beats of job %0h's earlier RBs had arrived at the abort",
                     beats_at_abort, earlier_beats, b.job_id));
    if (watch_prec != 0 && watch_prec < abort_at)
      fail($sformatf("job %0h wrote a precoder line before its abort", b.job_id));
    if (kind == 1) while (u_mem.cycle < open_at + 1000) @(posedge clk);
    clear_errors();
    if (kind == 1) begin
      reg_write(RegTimeout, 65536);
      timeout = 65536;
    end
  endtask

  task automatic test_precoder_abort();
    set_memory(200, 200, 10, 1);
    configure(40'h00_0078_0000, 16, 65536);
    if (!precoder_built()) return;
    precoder_abort_stall_phase(0, 8, 1, 16, 1, 0);
    precoder_abort_stall_phase(2, 7, 1, 16, 1, 0);
    precoder_abort_stall_phase(1, 8, 1, 16, 1, 0);
    precoder_abort_stall_phase(0, 7, 8, 64, 2, 1);
    precoder_abort_stall_phase(1, 7, 4, 32, 4, 2);
    precoder_abort_stall_phase(2, 8, 4, 16, 2, 0);
  endtask
