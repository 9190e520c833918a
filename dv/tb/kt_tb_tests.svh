  // TESTS
  // Included in kt_tb_top, so every task here sees the bus models and the scoreboard.

  // Read and write error ranges go to the bus memory and to the model together.
  function automatic void add_error(input addr_t lo, input addr_t hi, input bit is_write,
                                    input int detail);
    u_mem.add_error_range(lo, hi, detail == 1 ? 2'b10 : 2'b11);
    kt_model_err_add(64'(lo), 64'(hi), is_write, detail);
  endfunction

  function automatic void clear_errors();
    u_mem.clear_error_ranges();
    u_mem.clear_withheld();
    kt_model_err_clear();
  endfunction

  // SMOKE
  task automatic test_smoke();
    kt_tb_job j;
    set_memory(8, 4, 0, 0);
    configure(40'h00_0040_0000, 8, 65536);
    j = new_job(16, 2, 2, 0);
    submit(j);
    doorbell();
    wait_irq(200_000);
    close_batch();
  endtask

  // RANDOM
  task automatic test_random();
    int unsigned count = 12;
    int unsigned max_rbs = 24;
    void'($value$plusargs("jobs=%d", count));
    void'($value$plusargs("max_rbs=%d", max_rbs));
    set_memory(200, 200, 10, 1);
    configure({8'($urandom_range(0, 255)), 16'($urandom), 16'd0}, 16, 65536);
    for (int n = 0; n < count; n++) begin
      submit(random_job(max_rbs));
      // doorbells at random points, some while descriptors are being fetched
      if ($urandom_range(0, 2) == 0 || n == count - 1) begin
        arm_watchdog(0);
        doorbell();
        u_clkrst.wait_cycles($urandom_range(0, 400));
      end
      if ((prod_idx + 1) % 16 == 0) begin
        doorbell();
        close_batch();
      end
    end
    close_batch();
  endtask

  // ERRORS
  // One bad descriptor per check of the table, each broken in exactly its own rule.
  function automatic kt_tb_job bad_descriptor(input int detail);
    kt_tb_job j = new_status_job();
    case (detail)
      1: j.set_field('h00, $urandom_range(18, 31), 1, 1);
      2: j.set_field('h00, 5, 2, 3);
      3: j.set_field('h00, 0, 5, $urandom_range(0, 1) ? 0 : $urandom_range(17, 31));
      4: j.set_field('h00, 8, 2, 3);
      5: begin
        int spacing[10] = '{0, 5, 7, 8, 9, 10, 11, 13, 14, 15};
        j.set_field('h00, 8, 2, 1);
        j.set_field('h00, 10, 4, spacing[$urandom_range(0, 9)]);
      end
      6: begin
        j.set_field('h00, 8, 2, 2);
        j.set_field('h00, 14, 2, 0);
      end
      7:
      case ($urandom_range(0, 2))
        0: j.set_field('h08, 16, 9, 0);
        1: j.set_field('h08, 16, 9, $urandom_range(274, 511));
        default: begin
          j.set_field('h08, 0, 9, 273 - 3);
          j.set_field('h08, 16, 9, 4);
        end
      endcase
      8: j.set_field('h18, 0, 4, $urandom_range(4, 15));
      9: begin
        j.set_field('h20, 0, 1, 1);
        j.set_field('h08, 0, 9, 0);
        j.set_field('h08, 16, 9, $urandom_range(0, 1) ? 7 : 271);
      end
      10: if ($urandom_range(0, 1)) j.set_field('h28, 0, 7, 64);
          else j.set_field('h30, 0, 7, 64);
      11: if ($urandom_range(0, 1)) j.set_field('h38, 0, 6, 4 * $urandom_range(1, 15));
          else j.set_field('h40, 0, 6, 32);
      12:
      case ($urandom_range(0, 2))
        0: j.set_field('h48, 0, 6, 16);
        1: j.set_field('h50, 0, 6, 32);
        default: j.word['h50/4] = 64;  // below 144 N Qmax = 288
      endcase
      13: j.set_field('h58, 0, 6, 4);
      default: ;
    endcase
    return j;
  endfunction

  function automatic kt_tb_job unsupported_job(input int kind);
    kt_tb_job j;
    case (kind)
      0: begin
        j = new_status_job();
        j.set_field('h00, 8, 2, 1);
        j.set_field('h00, 10, 4, 12);
      end
      1: begin
        j = new_status_job();
        j.set_field('h00, 8, 2, 2);
        j.set_field('h00, 14, 2, $urandom_range(1, 3));
      end
      2: begin
        j = new_job(16, 2, 4, 0);
        j.set_dfts(16'b10);
      end
      // a build with the export runs this job to OK, so it gets a block buffer of its own
      default: begin
        j = new_status_job();
        add_precoder(j);
      end
    endcase
    return j;
  endfunction

  function automatic kt_tb_job healthy_job();
    return new_job(16, $urandom_range(1, 2), $urandom_range(1, 2));
  endfunction

  task automatic read_error_phase(input int detail, input bit on_channel);
    kt_tb_job j = new_job(32, 4, 4);
    addr_t base = on_channel ? j.get_addr('h38) : j.get_addr('h28);
    longint unsigned stride = on_channel ? j.word['h40/4] : j.word['h30/4];
    addr_t at = base + addr_t'((on_channel ? 2 : 6) * stride + 48 * 32 * 2 + 64);
    $display("[tb] read error %0d on the %s port at %h", detail, on_channel ? "channel" : "sample", at);
    add_error(at, at, 0, detail);
    submit(j);
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    clear_errors();
  endtask

  task automatic timeout_phase();
    kt_tb_job j = new_job(32, 4, 4);
    addr_t at = j.get_addr('h28) + addr_t'(3 * j.word['h30/4] + 48 * 32 * 1);
    int unsigned wait_cycles = 3000;
    reg_write(RegTimeout, wait_cycles);
    timeout = wait_cycles;
    $display("[tb] sample burst at %h withheld past TIMEOUT %0d", at, wait_cycles);
    u_mem.withhold(at, at, u_mem.cycle + 6 * wait_cycles);
    kt_model_err_add(64'(at), 64'(at), 0, 3);
    j.extra_cycles = wait_cycles;
    submit(j);
    submit(healthy_job());
    doorbell();
    arm_watchdog(6 * wait_cycles);
    close_batch();
    // the late response must have come and gone before the ID is needed again
    u_clkrst.wait_cycles(6 * wait_cycles);
    clear_errors();
    reg_write(RegTimeout, 65536);
    timeout = 65536;
  endtask

  task automatic write_error_phase();
    kt_tb_job j = new_job(32, 4, 4);
    addr_t at = (j.llr_addr + addr_t'(j.llr_bytes(0) / 2)) & ~addr_t'(63);
    $display("[tb] write SLVERR at %h", at);
    add_error(at, at + 63, 1, 1);
    submit(j);
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    clear_errors();
  endtask

  // A failed descriptor fetch halts the queue without a status. After the range is repaired and
  // the halt cleared, the same descriptor is fetched again.
  task automatic desc_error_phase();
    kt_tb_job j = healthy_job();
    kt_tb_job again;
    addr_t at = ring_base + addr_t'(256 * prod_idx);
    logic [31:0] data;
    int unsigned index = prod_idx;
    $display("[tb] descriptor fetch error at ring index %0d", index);
    add_error(at + 16, at + 16, 0, 1);
    submit(j);
    doorbell();
    wait_irq(200_000);
    u_clkrst.wait_cycles(200);
    reg_expect(RegIrqStatus, IrqFatal | IrqErrlog);
    reg_expect(RegStat, 32'h6, 32'h6);
    reg_expect(RegConsIdx, index);
    log_queue.push_back(jobs.size() - 1);
    irq_expect = IrqFatal | IrqErrlog;
    j.checked = 1;
    drain_errlog();
    check_irq();

    // repair, then the model sees the same descriptor without the error
    clear_errors();
    again = new();
    again.word = j.word;
    again.decode();
    prod_idx = index;
    submit(again);
    reg_write(RegCtrl, 3);
    close_batch();
  endtask

  // An abort late in a 16-layer job, while many of its subcarriers are in the Cholesky engine,
  // followed by five more jobs, so the fifth reuses the aborted job's context tag.
  task automatic abort_reuse_phase();
    kt_tb_job j = new_job(32, 16, 6);
    addr_t at = j.get_addr('h38) + addr_t'(2 * j.word['h40/4] + 48 * 32 * 4 + 64);
    $display("[tb] read error on a late tile at %h, then five jobs across the aborted tag", at);
    add_error(at, at, 0, 1);
    submit(j);
    for (int n = 0; n < 5; n++) submit(new_job(32, 16, 2));
    doorbell();
    arm_watchdog(0);
    close_batch();
    clear_errors();
  endtask

  // A read error in the second half of a 64-antenna tile above 8 layers, which is announced and
  // read apart from the first, followed by a job of the same shape.
  task automatic split_tile_error_phase();
    kt_tb_job j = new_job(64, 12, 4);
    addr_t at = j.get_addr('h38) + addr_t'(5 * j.word['h40/4] + 48 * 64 * 2 + 24 * 64 + 64);
    $display("[tb] read error in the second half of a split tile at %h", at);
    add_error(at, at, 0, 1);
    submit(j);
    submit(new_job(64, 12, 2));
    doorbell();
    arm_watchdog(0);
    close_batch();
    clear_errors();
  endtask

  task automatic test_errors();
    set_memory(50, 50, 5, 1);
    configure(40'h00_0123_4500 & ~40'hff, 8, 65536);
    $display("[tb] CAPS %08h", caps);

    read_error_phase(1, 0);
    read_error_phase(2, 1);
    timeout_phase();
    write_error_phase();
    abort_reuse_phase();
    split_tile_error_phase();

    // every descriptor check, then the parts not built, each followed by a healthy job
    for (int detail = 1; detail <= 13; detail++) begin
      submit(bad_descriptor(detail));
      submit(healthy_job());
      if (detail % 3 == 0 || detail == 13) begin
        doorbell();
        close_batch();
      end
    end
    for (int kind = 0; kind < 4; kind++) begin
      submit(unsupported_job(kind));
      submit(healthy_job());
      if (kind % 2 == 1) begin
        doorbell();
        close_batch();
      end
    end

    // more descriptors than contexts, across the end of the ring
    for (int n = 0; n < 7; n++) submit(healthy_job());
    doorbell();
    close_batch();

    desc_error_phase();
  endtask

  // RESET
  task automatic test_reset();
    kt_tb_job j;
    int unsigned delay;
    set_memory(50, 50, 10, 1);
    configure(40'h00_0040_0000, 8, 65536);
    // where the modes are built, the reset meets steps and promotions in flight
    j = new_job(32, 8, 8, -1, 10.0, 25.0, caps[2] ? 16.0 : 0.0);
    if (caps[2]) j.set_mode(1, 4, 1, 0, 16'h0800, 0);
    submit(j);
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);

    // reset once the first job has written part of its outputs
    while (u_mem.wr_beats < 40) @(posedge clk);
    delay = $urandom_range(0, 300);
    u_clkrst.wait_cycles(delay);
    foreach (jobs[i]) jobs[i].killed = 1;
    $display("[tb] reset after %0d write beats", u_mem.wr_beats);
    u_clkrst.reset(4);

    // first cycle after reset: the doorbell of ring index 0 of a ring of two
    reg_write(RegProdIdx, 1);
    reg_expect(RegCtrl, 0);
    reg_expect(RegStat, 0);
    reg_expect(RegConsIdx, 0);
    reg_expect(RegProdIdx, 1);
    reg_expect(RegRingSize, 2);
    reg_expect(RegTimeout, 65536);
    reg_expect(RegIrqStatus, 0);
    reg_expect(RegErrlogStat, 0);
    reg_expect(RegJobsDone, 0);

    // outputs of the killed jobs stay inside their buffers
    void'(stray_sweep());

    // fresh memory, model and registry for the job after reset
    kt_model_reset();
    u_mem.clear();
    registry_clear();
    jobs_done = 0;
    jobs_failed = 0;
    irq_expect = 0;
    ring_base = 40'h00_0080_0000;
    ring_size = 2;
    prod_idx = 0;
    reg_write(RegRingBaseLo, ring_base[31:0]);
    reg_write(RegRingBaseHi, {24'd0, ring_base[39:32]});
    reg_write(RegIrqEnable, 32'hf);
    j = new_job(32, 4, 4, -1, 10.0, 25.0, 16.0);
    if (caps[3]) j.set_mode(2, 0, 2, 1, 16'h4000, 0);
    submit(j);
    reg_write(RegCtrl, 1);
    arm_watchdog(0);
    close_batch();
  endtask

  // REGISTERS
  task automatic expect_reset_values();
    reg_expect(RegId, 32'h4B54_4D44);
    reg_expect(RegVersion, 32'h0001_0000);
    reg_expect(RegCaps, {30'd0, KT_HAS_PRECODER, KT_HAS_IDFT}, 32'h3);
    reg_expect(RegCaps, {16'd256, 16'd0}, 32'hffff_0000);
    reg_expect(RegCaps, 32'h0, 32'h0000_fff0);
    reg_expect(RegCtrl, 0);
    reg_expect(RegStat, 0);
    reg_expect(RegRingBaseLo, 0);
    reg_expect(RegRingBaseHi, 0);
    reg_expect(RegRingSize, 2);
    reg_expect(RegProdIdx, 0);
    reg_expect(RegConsIdx, 0);
    reg_expect(RegTimeout, 65536);
    reg_expect(RegIrqStatus, 0);
    reg_expect(RegIrqEnable, 0);
    reg_expect(RegErrlogStat, 0);
    reg_expect(RegErrlogCode, 0);
    reg_expect(RegErrlogJob, 0);
    reg_expect(RegErrlogAddrLo, 0);
    reg_expect(RegErrlogAddrHi, 0);
    reg_expect(RegJobsDone, 0);
    reg_expect(RegJobsFailed, 0);
  endtask

  task automatic snapshot(output logic [31:0] values[22]);
    logic [11:0] map[22] = '{RegId, RegVersion, RegCaps, RegCtrl, RegStat, RegRingBaseLo, RegRingBaseHi,
                             RegRingSize, RegProdIdx, RegConsIdx, RegTimeout, RegIrqStatus, RegIrqEnable,
                             RegErrlogStat, RegErrlogCode, RegErrlogJob, RegErrlogAddrLo,
                             RegErrlogAddrHi, RegJobsDone, RegJobsFailed, RegErrlogStat, RegId};
    foreach (map[i]) reg_read(map[i], values[i]);
  endtask

  task automatic expect_unchanged(input logic [31:0] saved[22], input string what);
    logic [31:0] after[22];
    snapshot(after);
    foreach (after[i])
      if (after[i] !== saved[i])
        fail($sformatf("%s changed register %0d from %08h to %08h", what, i, saved[i], after[i]));
  endtask

  task automatic test_regs();
    logic [31:0] saved[22];
    logic [31:0] data;
    logic [11:0] unmapped[$] = '{12'h00C, 12'h018, 12'h01C, 12'h038, 12'h03C, 12'h048, 12'h04C,
                                 12'h068, 12'h06C, 12'h078, 12'h07C, 12'h080, 12'h100, 12'h800,
                                 12'hFFC};
    logic [11:0] read_only[$] = '{RegId, RegVersion, RegCaps, RegStat, RegConsIdx, RegErrlogStat,
                                  RegErrlogCode, RegErrlogJob, RegErrlogAddrLo, RegErrlogAddrHi,
                                  RegJobsDone, RegJobsFailed};
    bit seen_busy = 0;
    kt_tb_job j;

    expect_reset_values();
    reg_read(RegCaps, caps);
    lanes = caps[31:16];
    $display("[tb] CAPS %08h", caps);

    // address bits 1:0 are ignored
    for (int low = 1; low < 4; low++) reg_expect(RegId | 12'(low), 32'h4B54_4D44);

    // unmapped and read-only
    for (int n = 0; n < 8; n++) unmapped.push_back({6'($urandom_range(32, 63)), 4'($urandom), 2'b00});
    snapshot(saved);
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, 1);
      expect_eq($sformatf("unmapped read at %03h", unmapped[i]), data, 0);
      reg_write(unmapped[i], $urandom, 1);
    end
    foreach (read_only[i]) reg_write(read_only[i], $urandom, 1);
    expect_unchanged(saved, "write to an unmapped or read-only address");

    // field widths
    reg_write(RegRingBaseLo, 32'hffff_ffff);
    reg_expect(RegRingBaseLo, 32'hffff_ff00);
    reg_write(RegRingBaseHi, 32'hffff_ffff);
    reg_expect(RegRingBaseHi, 32'h0000_00ff);
    reg_write(RegRingSize, 4096);
    reg_expect(RegRingSize, 4096);
    reg_write(RegProdIdx, 32'h0000_0fff);
    reg_expect(RegProdIdx, 32'h0000_0fff);
    reg_write(RegProdIdx, 0);
    reg_write(RegTimeout, 32'hffff_ffff);
    reg_expect(RegTimeout, 32'h00ff_ffff);
    reg_write(RegIrqEnable, 32'hffff_ffff);
    reg_expect(RegIrqEnable, 32'h0000_000f);
    reg_write(RegIrqEnable, 0);
    reg_write(RegCtrl, 32'hffff_fffe);
    reg_expect(RegCtrl, 0);

    // byte strobes
    reg_write(RegTimeout, 32'h0012_3456);
    reg_write(RegTimeout, 32'hAABB_CCDD, 0, 4'b0010);
    reg_expect(RegTimeout, 32'h0012_CC56);
    reg_write(RegTimeout, 32'hAABB_CCDD, 0, 4'b1100);
    reg_expect(RegTimeout, 32'h00BB_CC56);
    reg_write(RegRingBaseLo, 32'h1234_5678, 0, 4'b0101);
    reg_expect(RegRingBaseLo, 32'hff34_ff00);
    reg_write(RegIrqEnable, 32'h0000_0005, 0, 4'b0000);
    reg_expect(RegIrqEnable, 0);

    // refused values
    reg_write(RegTimeout, 0, 1);
    reg_expect(RegTimeout, 32'h00BB_CC56);
    reg_write(RegRingSize, 8);
    reg_write(RegProdIdx, 8, 1);
    reg_write(RegProdIdx, 32'h0000_0fff, 1);
    reg_expect(RegProdIdx, 0);

    // RING_* while enabled and while busy
    configure(40'h00_0040_0000, 8, 65536);
    reg_write(RegRingBaseLo, 32'h0000_1000, 1);
    reg_write(RegRingBaseHi, 32'h0000_0001, 1);
    reg_write(RegRingSize, 4, 1);
    reg_expect(RegRingBaseLo, 32'h0040_0000);
    reg_expect(RegRingBaseHi, 0);
    reg_expect(RegRingSize, 8);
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
    else reg_write(RegRingSize, 4, 1);
    reg_expect(RegRingSize, 8);

    // W1C: a zero leaves the bits, a one clears its own bit only
    wait_cons(prod_idx, 1_000_000);
    reg_expect(RegIrqStatus, IrqDone);
    reg_write(RegIrqStatus, 0);
    reg_expect(RegIrqStatus, IrqDone);
    reg_write(RegIrqStatus, IrqJobError | IrqFatal | IrqErrlog);
    reg_expect(RegIrqStatus, IrqDone);
    reg_write(RegIrqEnable, 0);
    u_clkrst.wait_cycles(2);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE zero");
    reg_write(RegIrqEnable, IrqDone);
    u_clkrst.wait_cycles(2);
    if (irq !== 1'b1) fail("irq low with DONE set and enabled");
    reg_write(RegIrqEnable, 32'hf);
    reg_write(RegCtrl, 1);
    close_batch();

    // error log overflow and pop, with 17 rejected descriptors on a larger ring
    reg_write(RegCtrl, 0);
    wait_cons(prod_idx, 10_000);
    configure(40'h00_0050_0000, 32, 65536);
    for (int n = 0; n < 17; n++) submit(bad_descriptor($urandom_range(1, 13)));
    doorbell();
    finish_jobs();
    reg_read(RegErrlogStat, data);
    expect_eq("ERRLOG_STAT with 17 entries made", data, 32'h0000_0110);
    reg_expect(RegErrlogJob, jobs[log_queue[0]].job_id);
    reg_write(RegErrlogPop, $urandom);
    reg_expect(RegErrlogStat, 32'h0000_000f);
    void'(log_queue.pop_front());
    while (log_queue.size() > 15) void'(log_queue.pop_back());
    drain_errlog();
    check_irq();
  endtask

  // CASES FROM THE PYTHON GENERATOR
  // control.txt names the ring, the jobs and the regions to dump after the run.
  task automatic test_case();
    string dir, symbols, dump_path, text, key, name;
    int fd, count = 0, size = 0, out;
    addr_t base, at, length;
    addr_t dumps_lo[$], dumps_hi[$];
    logic [33:0] line;
    bit dumped[logic [33:0]];
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "[tb] +case=<folder> is required");
    if (!$value$plusargs("memdump=%s", dump_path)) dump_path = {dir, "/dump.hex"};
    fd = $fopen({dir, "/control.txt"}, "r");
    if (fd == 0) $fatal(1, "[tb] cannot open %s/control.txt", dir);
    while ($fgets(text, fd) != 0) begin
      if ($sscanf(text, "ring_base %h", base) == 1) continue;
      if ($sscanf(text, "ring_size %h", size) == 1) continue;
      if ($sscanf(text, "jobs %h", count) == 1) continue;
      if ($sscanf(text, "dump %h %h %s", at, length, name) == 3) begin
        dumps_lo.push_back(at);
        dumps_hi.push_back(at + length);
        continue;
      end
      if (text.len() > 1) $fatal(1, "[tb] control.txt line cannot be parsed: %s", text);
    end
    $fclose(fd);
    if (count == 0 || size == 0) $fatal(1, "[tb] control.txt names no ring or no jobs");

    // both memories hold the image
    u_mem.fill_byte = 8'h00;
    u_mem.load_lines({dir, "/memory.hex"});
    if (u_mem.store.first(line))
      do kt_model_mem_write_line(64'({line, 6'd0}), u_mem.store[line]); while (u_mem.store.next(line));

    set_memory(100, 100, 5, 1);
    configure(base, size, 65536);
    for (int n = 0; n < count; n++) begin
      kt_tb_job j = new();
      logic [511:0] data;
      for (int l = 0; l < 4; l++) begin
        data = u_mem.read_line(base + addr_t'(256 * n + 64 * l));
        for (int w = 0; w < 16; w++) j.word[16*l+w] = data[32*w+:32];
      end
      j.decode();
      submit(j);
    end
    arm_watchdog(0);
    doorbell();
    close_batch();

    out = $fopen(dump_path, "w");
    if (out == 0) $fatal(1, "[tb] cannot write %s", dump_path);
    foreach (dumps_lo[i])
      for (addr_t a = dumps_lo[i] & ~addr_t'(63); a < dumps_hi[i]; a += 64)
        if (!dumped.exists(a[39:6])) begin
          dumped[a[39:6]] = 1;
          $fdisplay(out, "%h %h", a, u_mem.read_line(a));
        end
    $fclose(out);
    $display("[tb] dumped %0d lines to %s", dumped.size(), dump_path);
  endtask

  // ADAPTIVE AND APPROXIMATE MODES
  // These modes are optional parts, so a build without them fails these tests rather than
  // passing them on UNSUPPORTED status records.
  function automatic bit modes_built();
    if (caps[3:2] == 2'b11) return 1;
    fail($sformatf("CAPS %08h: the adaptive and approximate modes are not both built", caps));
    return 0;
  endfunction

  // tau is often small, so that both outcomes of the test occur, and sometimes zero or the largest
  function automatic int unsigned random_tau();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return 16'hffff;
      2: return $urandom_range(0, 16'hffff);
      default: return $urandom_range(1, 16'h0800 << $urandom_range(0, 4));
    endcase
  endfunction

  function automatic kt_tb_job mode_job(input int unsigned max_rbs);
    int unsigned spacing[6] = '{1, 2, 3, 4, 6, 12};
    int unsigned antennas = 16 << $urandom_range(0, 2);
    int unsigned layers = $urandom_range(1, antennas < 16 ? antennas : 16);
    int unsigned alpha = $urandom_range(0, 1) ? 0 : $urandom_range(16'h1000, 16'h7fff);
    kt_tb_job j = new_job(antennas, layers, $urandom_range(1, max_rbs), -1, real'($urandom_range(0, 20)),
                          real'($urandom_range(10, 35)), real'($urandom_range(0, 3) * 16));
    case ($urandom_range(0, 2))
      1: j.set_mode(1, spacing[$urandom_range(0, 5)], $urandom_range(0, 3), 1'($urandom), random_tau(), alpha);
      2: j.set_mode(2, $urandom_range(0, 15), $urandom_range(1, 3), 1'($urandom), random_tau(), alpha);
      default: ;
    endcase
    return j;
  endfunction

  task automatic test_modes();
    int unsigned count = 16;
    int unsigned max_rbs = 6;
    void'($value$plusargs("jobs=%d", count));
    void'($value$plusargs("max_rbs=%d", max_rbs));
    set_memory(200, 200, 10, 1);
    configure({8'($urandom_range(0, 255)), 16'($urandom), 16'd0}, 16, 65536);
    if (!modes_built()) return;
    for (int n = 0; n < count; n++) begin
      submit(mode_job(max_rbs));
      if ($urandom_range(0, 2) == 0 || n == count - 1) begin
        arm_watchdog(0);
        doorbell();
        u_clkrst.wait_cycles($urandom_range(0, 400));
      end
      // the ring holds at most 15 descriptors
      if ((prod_idx + 1) % 16 == 0) begin
        arm_watchdog(0);
        doorbell();
        close_batch();
      end
    end
    close_batch();

    // an abort on a late tile of a 16-layer adaptive job while its steps and promotions are in
    // flight, then five mode jobs, so that the fifth reuses the aborted job's context tag
    begin
      kt_tb_job j = new_job(32, 16, 6, -1, 10.0, 30.0, 16.0);
      addr_t at = j.get_addr('h38) + addr_t'(2 * j.word['h40/4] + 48 * 32 * 4 + 64);
      j.set_mode(1, 4, 1, 0, 16'h0800, 0);
      $display("[tb] read error on a late tile of an adaptive job at %h, then five mode jobs", at);
      add_error(at, at, 0, 1);
      submit(j);
      for (int n = 0; n < 5; n++) begin
        kt_tb_job next = new_job(32, 16, 2, -1, 10.0, 30.0, 16.0);
        next.set_mode(n % 2 ? 2 : 1, 6, 1 + n % 3, 1'(n), 16'h2000, 0);
        submit(next);
      end
      arm_watchdog(0);
      doorbell();
      close_batch();
      clear_errors();
    end
  endtask

  // With tau = 0 every step fails, so every subcarrier but the base points is promoted. The same
  // job size in exact mode sets the pace, with no ready withheld so that both runs see one memory.
  task automatic test_promotion_rate();
    kt_tb_job exact, promoted;
    longint unsigned exact_cycles, promoted_cycles;
    logic [511:0] record;
    int unsigned stall_pct = 0;  // ready withheld, in percent
    void'($value$plusargs("stall_pct=%d", stall_pct));
    set_memory(200, 200, stall_pct, 0);
    configure(40'h00_0040_0000, 8, 65536);
    if (!modes_built()) return;

    exact = new_job(64, 8, 24, 3, 10.0, 30.0, 16.0);
    submit(exact);
    arm_watchdog(0);
    doorbell();
    close_batch();

    promoted = new_job(64, 8, 24, 3, 10.0, 30.0, 16.0);
    promoted.set_mode(1, 12, 1, 0, 0, 0);
    submit(promoted);
    arm_watchdog(0);
    doorbell();
    close_batch();

    record = u_mem.read_line(promoted.status_addr);
    expect_eq("promoted subcarriers with tau 0", record[8*'h18+:16], 24 * 11);
    exact_cycles = exact.finish - exact.arrival;
    promoted_cycles = promoted.finish - promoted.arrival;
    $display("[tb] B 64, U 8, N 24: exact %0d cycles, adaptive with every step promoted %0d cycles",
             exact_cycles, promoted_cycles);
    // 1% covers the different channel data and the reordering of the two runs
    if (promoted_cycles * 100 > exact_cycles * 101)
      fail($sformatf("full promotion took %0d cycles against %0d in exact mode", promoted_cycles,
                     exact_cycles));
  endtask

  // PERFORMANCE
  // Write bursts between address and response, to tell a write-bound batch from one bound
  // elsewhere. The port keeps at most 16 outstanding.
  localparam int WriteOutstanding = 16;
  longint unsigned write_bursts = 0;
  longint unsigned write_full_cycles = 0;
  int write_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_open = 0;
    end else begin
      if (write_open >= WriteOutstanding) write_full_cycles++;
      if (wr_awvalid && wr_awready) begin
        write_bursts++;
        write_open++;
      end
      if (wr_bvalid && wr_bready) write_open--;
    end
  end

  // Jobs of one size back to back, with cycles per job counted from the previous completion.
  task automatic perf_batch(input string name, input int unsigned mode, input int unsigned layers,
                            input int unsigned rbs, input int unsigned count,
                            output longint unsigned per_slot, input int unsigned tau = 16'h0800,
                            input int mod_code = -1, input int unsigned antennas = 64);
    kt_tb_job batch[$];
    longint unsigned bursts_before;
    longint unsigned full_before;
    longint unsigned span;
    for (int n = 0; n < count; n++) begin
      kt_tb_job j = new_job(antennas, layers, rbs, mod_code, 10.0, 30.0, 40.0);
      if (mode != 0) j.set_mode(mode, 12, 1, 0, tau, 0);
      submit(j);
      batch.push_back(j);
    end
    arm_watchdog(0);
    bursts_before = write_bursts;
    full_before = write_full_cycles;
    doorbell();
    close_batch(longint'(count) * 5_000_000);
    foreach (batch[n]) begin
      logic [511:0] record = u_mem.read_line(batch[n].status_addr);
      $display("[tb] perf: %s, job %0d: %0d cycles to its status response, %0d promoted subcarriers",
               name, n, batch[n].finish - (n == 0 ? batch[n].arrival : batch[n-1].finish),
               record[8*'h18+:16]);
    end
    span = batch[count-1].finish - batch[0].arrival;
    per_slot = span / count;
    $display("[tb] perf: %s: %0d cycles per job over %0d jobs", name, per_slot, count);
    $display("[tb] perf: %s: %0d write bursts, %0d outstanding on %0d%% of cycles", name,
             write_bursts - bursts_before, WriteOutstanding,
             (write_full_cycles - full_before) * 100 / span);
  endtask

  // Target 1 is the adaptive full slot. The exact and 16-layer runs are design figures.
  // Full promotion must run no slower than exact mode, alone and in two slots back to back.
  task automatic check_no_slower(input string what, input longint unsigned promoted,
                                 input longint unsigned exact);
    $display("[tb] perf: every step promoted, %s: %0d cycles per slot, exact mode %0d, %s", what, promoted,
             exact, promoted <= exact ? "no slower" : "slower");
    if (promoted > exact)
      fail($sformatf("full promotion, %s, takes %0d cycles per slot against %0d in exact mode", what,
                     promoted, exact));
  endtask

  // 16 layers on half the carrier, every layer 256QAM, the write port's worst case, and the
  // 32-antenna exact job as a design figure
  task automatic perf_half_carrier();
    longint unsigned per_slot;
    perf_batch("exact, two slots, B 64, U 16, N 136, 256QAM", 0, 16, 136, 2, per_slot, 16'h0800, 3);
    $display("[tb] perf: 16 layers on half the carrier: %0d cycles per slot, target 160000 %s", per_slot,
             per_slot <= 160_000 ? "met" : "missed");
    if (per_slot > 160_000) fail($sformatf("16 layers on half the carrier take %0d cycles per slot", per_slot));
    perf_batch("exact, B 32, U 16, N 136", 0, 16, 136, 1, per_slot, 16'h0800, -1, 32);
  endtask

  task automatic perf_full_carrier();
    longint unsigned per_slot;
    longint unsigned exact_slot;
    longint unsigned exact_pair;
    longint unsigned promoted_slot;
    perf_batch("exact, B 64, U 8, N 273", 0, 8, 273, 1, exact_slot);
    perf_batch("exact, two slots, B 64, U 8, N 273", 0, 8, 273, 2, exact_pair);
    perf_batch("exact, B 64, U 16, N 136", 0, 16, 136, 1, per_slot);
    if (!modes_built()) return;
    perf_batch("adaptive S 12, B 64, U 16, N 136", 1, 16, 136, 1, per_slot);
    perf_batch("adaptive S 12 with every step promoted, B 64, U 8, N 273", 1, 8, 273, 1, promoted_slot, 0);
    check_no_slower("one slot", promoted_slot, exact_slot);
    perf_batch("adaptive S 12 with every step promoted, two slots, B 64, U 8, N 273", 1, 8, 273, 2,
               promoted_slot, 0);
    check_no_slower("two slots", promoted_slot, exact_pair);

    perf_batch("adaptive S 12, B 64, U 8, N 273", 1, 8, 273, 2, per_slot);
    perf_dfts();
    $display("[tb] perf: target 1: %0d cycles per slot, target 150000 %s", per_slot,
             per_slot <= 150_000 ? "met" : "missed");
    if (per_slot > 150_000) fail($sformatf("adaptive full slot takes %0d cycles", per_slot));
    if (precoder_built()) perf_precoder(per_slot);
  endtask

  // Full promotion against exact mode alone, on channels of its own, to sweep the seed
  task automatic perf_promotion();
    longint unsigned exact_slot;
    longint unsigned exact_pair;
    longint unsigned promoted_slot;
    if (!modes_built()) return;
    perf_batch("exact, B 64, U 8, N 273", 0, 8, 273, 1, exact_slot);
    perf_batch("exact, two slots, B 64, U 8, N 273", 0, 8, 273, 2, exact_pair);
    perf_batch("adaptive S 12 with every step promoted, B 64, U 8, N 273", 1, 8, 273, 1, promoted_slot, 0);
    check_no_slower("one slot", promoted_slot, exact_slot);
    perf_batch("adaptive S 12 with every step promoted, two slots, B 64, U 8, N 273", 1, 8, 273, 2,
               promoted_slot, 0);
    check_no_slower("two slots", promoted_slot, exact_pair);
  endtask

  // The half-carrier line runs last, so that the jobs before it draw the inputs they drew
  // without it. +perf_half_carrier runs that line alone, and +perf_promotion runs only the
  // comparison of full promotion with exact mode.
  task automatic test_perf();
    set_memory(200, 200, 10, 1);
    configure(40'h00_0040_0000, 8, 65536);
    if ($test$plusargs("perf_promotion")) begin
      perf_promotion();
      return;
    end
    if (!$test$plusargs("perf_half_carrier")) perf_full_carrier();
    perf_half_carrier();
  endtask

  // TEST PROCESSES
  initial begin
    enter_test_process();
    if (test_is("top_smoke")) test_smoke();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_random")) test_random();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_errors")) test_errors();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_reset")) test_reset();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_regs")) test_regs();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_case")) test_case();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_modes")) test_modes();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_promotion_rate")) test_promotion_rate();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("perf")) test_perf();
    leave_test_process();
  end
