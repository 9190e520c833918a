  // DFT-S-OFDM TESTS
  // Included in kt_tb_top after the other test files, whose helpers these tests reuse.

  // The 53 supported allocation lengths, N = 2^a 3^b 5^c up to 270
  localparam int unsigned DftsLengths[53] = '{
      1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 15, 16, 18, 20, 24, 25, 27, 30, 32, 36, 40, 45, 48, 50, 54, 60,
      64, 72, 75, 80, 81, 90, 96, 100, 108, 120, 125, 128, 135, 144, 150, 160, 162, 180, 192, 200,
      216, 225, 240, 243, 250, 256, 270};

  // The IDFT is an optional part, so a build without it fails these tests rather than passing
  // them on UNSUPPORTED status records.
  function automatic bit dfts_built();
    if (caps[0]) return 1;
    fail($sformatf("CAPS %08h: the IDFT is not built", caps));
    return 0;
  endfunction

  function automatic int unsigned dfts_length(input int unsigned max_rbs);
    int unsigned choices[$];
    foreach (DftsLengths[i]) if (DftsLengths[i] <= max_rbs) choices.push_back(DftsLengths[i]);
    return choices[$urandom_range(0, choices.size() - 1)];
  endfunction

  // A job with DFT-s-OFDM layers where mask is set, half of them with random bits 5:0 in
  // SCRATCH_ADDR, which the block ignores.
  function automatic kt_tb_job new_dfts_job(input int unsigned antennas, input int unsigned layers,
                                            input int unsigned rbs, input logic [15:0] mask,
                                            input int mod_code = -1, input real spread_db = 10.0,
                                            input real snr_db = 25.0, input real delay = 0.0);
    kt_tb_job j = new_job(antennas, layers, rbs, mod_code, spread_db, snr_db, delay);
    j.set_dfts(mask, 1'($urandom));
    return j;
  endfunction

  // One input word changed in both memories.
  function automatic void poke_word(input addr_t at, input logic [31:0] value);
    addr_t line = {at[39:6], 6'd0};
    logic [511:0] data = u_mem.read_line(line);
    data[8*at[5:0]+:32] = value;
    put_line(line, data);
  endfunction

  // A clipped sample erases every layer of its RE, so the (layer, symbol) row of each DFT-s-OFDM
  // layer is erased. A zero channel column erases one layer at one subcarrier, so every row of that
  // layer is erased and the layer's SINR sum loses one term.
  function automatic void plant_erasures(input kt_tb_job j);
    int unsigned k = $urandom_range(0, j.subcarriers() - 1);
    int unsigned t = $urandom_range(0, 11);
    int unsigned b = $urandom_range(0, j.antennas - 1);
    addr_t smp = j.get_addr('h28) + addr_t'(t * j.word['h30/4] + 4 * (k * j.antennas + b));
    poke_word(smp, {16'(16'sd100), 16'h7fff});
    if ($urandom_range(0, 1)) begin
      int unsigned layer = $urandom_range(0, j.layers - 1);
      int unsigned zero_k = $urandom_range(0, j.subcarriers() - 1);
      addr_t chn = j.get_addr('h38) + addr_t'(layer * j.word['h40/4] + 4 * zero_k * j.antennas);
      for (int unsigned a = 0; a < j.antennas; a++) poke_word(chn + addr_t'(4 * a), 32'd0);
      $display("[tb] job %0h: clipped sample at (t %0d, k %0d), layer %0d zero at k %0d", j.job_id, t, k,
               layer, zero_k);
    end else $display("[tb] job %0h: clipped sample at (t %0d, k %0d)", j.job_id, t, k);
  endfunction

  // SCRATCH FENCE MONITOR
  // Scratch write bursts are followed per job from AW to B. A scratch read on the sample port must
  // find none of its job's bursts open and every scratch byte of the job written. The first and
  // last scratch reads and the channel tile reads of each job are kept for the tests. A reset
  // clears the records, because the registry starts again after it.
  int              fence_aw_job[16];
  longint unsigned fence_aw_cycle[16];
  longint unsigned fence_last_b[int];
  longint unsigned scratch_first_read[int];
  longint unsigned scratch_last_read[int];
  longint unsigned scratch_reads[int];
  longint unsigned tile_first_read[int];
  longint unsigned tile_reads[int][$];  // cycles of every channel tile read of a job
  longint unsigned fence_errors = 0;

  initial foreach (fence_aw_job[i]) fence_aw_job[i] = -1;

  // SCRATCH READ PLAN
  // The pass reads each row as the 128-byte beats that hold it, in requests that end at the row's
  // last beat, after 16 beats or where the beats requested since the pass began reach a multiple
  // of 32, and the read manager splits each request at 4 KB. Every scratch burst on the port must
  // be the next one of this plan.
  addr_t       plan_addr[int][$];
  int unsigned plan_beats[int][$];
  longint unsigned plan_errors = 0;

  function automatic void scratch_plan(input int index);
    kt_tb_job j = jobs[index];
    longint unsigned requested = 0;
    plan_addr[index] = {};
    plan_beats[index] = {};
    for (int unsigned l = 0; l < j.layers; l++)
      if (j.dfts[l])
        for (int unsigned t = 0; t < 12; t++) begin
          addr_t lo = j.scratch_row(l) + addr_t'(48 * longint'(j.rbs) * t);
          longint unsigned first = lo / 128, last = (lo + addr_t'(48 * j.rbs) - 1) / 128;
          while (first <= last) begin
            longint unsigned count = last - first + 1;
            addr_t at = addr_t'(128 * first);
            longint unsigned left;
            if (count > 16) count = 16;
            if (count > 32 - requested % 32) count = 32 - requested % 32;
            left = count;
            while (left != 0) begin
              longint unsigned piece = (4096 - at % 4096) / 128;
              if (piece > left) piece = left;
              plan_addr[index].push_back(at);
              plan_beats[index].push_back(int'(piece));
              at += addr_t'(128 * piece);
              left -= piece;
            end
            requested += count;
            first += count;
          end
        end
  endfunction

  function automatic int scratch_job_of(input addr_t lo, input addr_t hi);
    for (int i = jobs.size() - 1; i >= 0; i--)
      if (jobs[i].dfts != 0 && !jobs[i].killed)
        for (int unsigned l = 0; l < jobs[i].layers; l++)
          if (jobs[i].dfts[l] && lo < jobs[i].scratch_row(l) + addr_t'(jobs[i].scratch_bytes()) &&
              hi >= jobs[i].scratch_row(l))
            return i;
    return -1;
  endfunction

  function automatic int tile_job_of(input addr_t at);
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      addr_t chn = jobs[i].get_addr('h38);
      if (at >= chn && at < chn + addr_t'(longint'(jobs[i].word['h40/4]) * jobs[i].layers)) return i;
    end
    return -1;
  endfunction

  function automatic longint unsigned scratch_written(input kt_tb_job j);
    longint unsigned total = 0;
    for (int unsigned l = 0; l < j.layers; l++)
      if (j.dfts[l]) total += u_mem.bytes_written(j.scratch_row(l), j.scratch_row(l) + addr_t'(j.scratch_bytes()));
    return total;
  endfunction

  // A burst whose address is older than TIMEOUT counts as answered, because the fence ends a wait
  // that times out. The block times a response from its last data beat, so this is the looser
  // reading.
  function automatic int unsigned fence_open(input int index);
    int unsigned count = 0;
    foreach (fence_aw_job[id])
      if (fence_aw_job[id] == index && cycle - fence_aw_cycle[id] < longint'(axi_timeout)) count++;
    return count;
  endfunction

  function automatic void fence_error(input string text);
    fence_errors++;
    fail(text);
  endfunction

  always @(posedge clk)
    if (!rst_n) begin
      foreach (fence_aw_job[i]) fence_aw_job[i] = -1;
      fence_last_b.delete();
      scratch_first_read.delete();
      scratch_last_read.delete();
      scratch_reads.delete();
      tile_first_read.delete();
      tile_reads.delete();
      plan_addr.delete();
      plan_beats.delete();
    end else begin
      if (wr_awvalid && wr_awready) begin
        automatic addr_t lo = {wr_awaddr[39:6], 6'd0};
        automatic int i = scratch_job_of(lo, lo + addr_t'(64 * (int'(wr_awlen) + 1)) - 1);
        fence_aw_job[wr_awid] = i;
        fence_aw_cycle[wr_awid] = cycle;
      end
      if (wr_bvalid && wr_bready && fence_aw_job[wr_bid] >= 0) begin
        automatic int i = fence_aw_job[wr_bid];
        fence_last_b[i] = cycle;
        fence_aw_job[wr_bid] = -1;
      end
      if (smp_arvalid && smp_arready) begin
        automatic int i = scratch_job_of(smp_araddr, smp_araddr + addr_t'(128 * (int'(smp_arlen) + 1)) - 1);
        if (i >= 0) begin
          if (!scratch_first_read.exists(i)) begin
            automatic longint unsigned written = scratch_written(jobs[i]);
            automatic longint unsigned owned = jobs[i].scratch_bytes() * $countones(jobs[i].dfts);
            scratch_first_read[i] = cycle;
            scratch_reads[i] = 0;
            if (written != owned)
              fence_error($sformatf("job %0h: scratch read at %h with %0d of %0d scratch bytes written",
                                    jobs[i].job_id, smp_araddr, written, owned));
          end
          if (fence_open(i) != 0)
            fence_error($sformatf("job %0h: scratch read at %h with %0d scratch write bursts unanswered",
                                  jobs[i].job_id, smp_araddr, fence_open(i)));
          scratch_last_read[i] = cycle;
          scratch_reads[i]++;
          if (!plan_addr.exists(i)) scratch_plan(i);
          if (plan_addr[i].size() == 0 || plan_addr[i][0] != smp_araddr || plan_beats[i][0] != int'(smp_arlen) + 1) begin
            plan_errors++;
            fail($sformatf("job %0h: scratch burst at %h of %0d beats, planned %h of %0d", jobs[i].job_id,
                           smp_araddr, int'(smp_arlen) + 1, plan_addr[i].size() != 0 ? plan_addr[i][0] : '0,
                           plan_beats[i].size() != 0 ? plan_beats[i][0] : 0));
          end
          if (plan_addr[i].size() != 0) begin
            void'(plan_addr[i].pop_front());
            void'(plan_beats[i].pop_front());
          end
        end
      end
      if (chn_arvalid && chn_arready) begin
        automatic int i = tile_job_of(chn_araddr);
        if (i >= 0 && !tile_first_read.exists(i)) tile_first_read[i] = cycle;
        if (i >= 0) tile_reads[i].push_back(cycle);
      end
    end

  // The averaged gain and the scratch reads of every DFT-s-OFDM job with outputs, for the log.
  // Such a job that wrote its LLRs without a single scratch read is an error, because the pass
  // then cannot have run on what the job wrote.
  function automatic void dfts_report();
    foreach (jobs[i]) begin
      kt_tb_job j = jobs[i];
      if (j.dfts == 0 || !j.writes_once()) continue;
      for (int unsigned l = 0; l < j.layers; l++) begin
        int mu_bar, rho_bar;
        if (j.dfts[l] && kt_model_job_dfts_gain(j.handle, l, mu_bar, rho_bar) != 0)
          $display("[tb] job %0h layer %0d: mu_bar %0.5f, rho_bar %0.2f", j.job_id, l, real'(mu_bar) / 65536.0,
                   real'(rho_bar) / 16.0);
      end
      if (!scratch_first_read.exists(i)) fail($sformatf("job %0h: no scratch read seen", j.job_id));
      else
        $display("[tb] job %0h: %0d scratch reads from cycle %0d to %0d, last scratch response at %0d",
                 j.job_id, scratch_reads[i], scratch_first_read[i], scratch_last_read[i],
                 fence_last_b.exists(i) ? fence_last_b[i] : 0);
    end
  endfunction

  // NOISE from the job's own channel at subcarrier 0, so that the SINR of a layer after
  // equalization is near snr_db and its averaged gain lies well inside (0, 1). Without this many
  // jobs see no noise after alignment, so that every gain is one and every LLR saturates.
  function automatic void set_noise_for(input kt_tb_job j, input real snr_db);
    real power = 0.0;
    real n0;
    int exponent = 0;
    addr_t chn = j.get_addr('h38);
    for (int unsigned l = 0; l < j.layers; l++)
      for (int unsigned b = 0; b < j.antennas; b++) begin
        addr_t at = chn + addr_t'(l * j.word['h40/4] + 4 * b);
        logic [511:0] line = u_mem.read_line({at[39:6], 6'd0});
        logic [31:0] value = line[8*at[5:0]+:32];
        power += real'($signed(value[15:0])) ** 2 + real'($signed(value[31:16])) ** 2;
      end
    n0 = power / j.layers * 10.0 ** (-snr_db / 10.0) + 1.0;
    while (n0 >= 65535.0) begin
      n0 /= 2.0;
      exponent++;
    end
    while (n0 < 32768.0) begin
      n0 *= 2.0;
      exponent--;
    end
    j.word['h0C/4] = {8'd0, 8'(exponent), 16'($rtoi(n0))};
  endfunction

  // RANDOM JOBS
  // Lengths, layers, modulations and modes are drawn, and so is the share of DFT-s-OFDM layers:
  // every layer, some of them, or none.
  function automatic kt_tb_job random_dfts_job(input int unsigned max_rbs, input int unsigned max_layers);
    int unsigned spacing[6] = '{1, 2, 3, 4, 6, 12};
    int unsigned antennas = 16 << $urandom_range(0, 2);
    int unsigned layers = $urandom_range(1, antennas < max_layers ? antennas : max_layers);
    int unsigned rbs = dfts_length(max_rbs);
    logic [15:0] mask;
    kt_tb_job j;
    case ($urandom_range(0, 3))
      0: mask = 16'hffff;
      1: mask = 16'h0;
      default: mask = 16'($urandom) | 16'(1 << $urandom_range(0, layers - 1));
    endcase
    j = new_dfts_job(antennas, layers, rbs, mask, -1, real'($urandom_range(0, 20)),
                     real'($urandom_range(10, 35)), real'($urandom_range(0, 2) * 16));
    if (caps[3:2] == 2'b11)
      case ($urandom_range(0, 2))
        1: j.set_mode(1, spacing[$urandom_range(0, 5)], 1, 1'($urandom), random_tau(), 0);
        2: j.set_mode(2, 0, $urandom_range(1, 3), 1'($urandom), random_tau(), 0);
        default: ;
      endcase
    if (j.dfts != 0 && $urandom_range(0, 3) != 0) begin
      set_noise_for(j, real'($urandom_range(0, 25)));
      j.word['h14/4] = {16'd0, 16'($urandom_range(16'h0100, 16'h1000))};
    end
    if (j.dfts != 0 && $urandom_range(0, 2) == 0) plant_erasures(j);
    return j;
  endfunction

  task automatic test_dfts();
    int unsigned count = 12;
    int unsigned max_rbs = 16;
    int unsigned max_layers = 8;
    void'($value$plusargs("jobs=%d", count));
    void'($value$plusargs("max_rbs=%d", max_rbs));
    void'($value$plusargs("max_layers=%d", max_layers));
    set_memory(200, 200, 10, 1);
    configure({8'($urandom_range(0, 255)), 16'($urandom), 16'd0}, 16, 65536);
    if (!dfts_built()) return;

    // one long row first, then random jobs with doorbells at random points
    submit(new_dfts_job(16, 2, 270, 16'b01, 3));
    for (int n = 1; n < count; n++) begin
      submit(random_dfts_job(max_rbs, max_layers));
      if ($urandom_range(0, 2) == 0 || n == count - 1) begin
        arm_watchdog(0);
        doorbell();
        u_clkrst.wait_cycles($urandom_range(0, 400));
      end
      if ((prod_idx + 1) % 16 == 0) begin
        arm_watchdog(0);
        doorbell();
        close_batch();
      end
    end
    arm_watchdog(0);
    close_batch();
    dfts_report();
  endtask

  // ERRORS
  // The failing scratch byte sits in the middle of a row, away from the rows around it.
  function automatic addr_t scratch_byte(input kt_tb_job j, input int unsigned layer, input int unsigned symbol);
    return j.scratch_row(layer) + addr_t'(48 * j.rbs * symbol + 24 * j.rbs);
  endfunction

  task automatic scratch_read_error_phase(input int detail);
    kt_tb_job j = new_dfts_job(32, 4, 8, 16'b0110);
    addr_t at = scratch_byte(j, 2, 5);
    logic [511:0] record;
    $display("[tb] scratch read error %0d at %h", detail, at);
    u_mem.add_directed_error_range(at, at, detail == 1 ? 2'b10 : 2'b11, 1'b0);
    kt_model_err_add(64'(at), 64'(at), 0, detail);
    submit(j);
    submit(new_dfts_job(16, 2, 4, 16'b10));
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    expect_eq("model code of a scratch read error", j.code, CodeAborted);
    record = u_mem.read_line(j.status_addr);
    if (kt_model_job_accepts(j.handle, 64'({record[103:96], record[95:64]}), int'(record[47:40])) == 0)
      fail($sformatf("status of the scratch read error gives detail %0d address %h", record[47:40],
                     {record[103:96], record[95:64]}));
    clear_errors();
  endtask

  task automatic scratch_write_error_phase();
    kt_tb_job j = new_dfts_job(32, 4, 8, 16'b1001);
    addr_t at = {scratch_byte(j, 3, 7)[39:6], 6'd0};
    $display("[tb] scratch write SLVERR at %h", at);
    u_mem.add_directed_error_range(at, at + 63, 2'b10, 1'b1);
    kt_model_err_add(64'(at), 64'(at + 63), 1, 1);
    submit(j);
    submit(new_dfts_job(16, 2, 4, 16'b11));
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    expect_eq("model code of a scratch write error", j.code, CodeWriteError);
    clear_errors();
  endtask

  // A tile read error aborts a DFT-s-OFDM job before its pass.
  task automatic dfts_tile_error_phase();
    kt_tb_job j = new_dfts_job(32, 4, 6, 16'b0011);
    addr_t at = j.get_addr('h38) + addr_t'(1 * j.word['h40/4] + 48 * 32 * 4 + 64);
    $display("[tb] channel read error of a DFT-s-OFDM job at %h", at);
    add_error(at, at, 0, 1);
    submit(j);
    submit(new_dfts_job(16, 2, 4, 16'b01));
    doorbell();
    arm_watchdog(0);
    close_batch();
    clear_errors();
  endtask

  // A scratch read withheld past TIMEOUT aborts the job. The late response comes before the phase
  // ends, so that its ID is free again.
  task automatic scratch_read_timeout_phase();
    kt_tb_job j = new_dfts_job(32, 4, 8, 16'b0100);
    addr_t at = scratch_byte(j, 2, 3);
    int unsigned wait_cycles = 3000;
    longint unsigned open_at;
    reg_write(RegTimeout, wait_cycles);
    timeout = wait_cycles;
    open_at = u_mem.cycle + 60_000;
    $display("[tb] scratch read at %h withheld past TIMEOUT %0d", at, wait_cycles);
    u_mem.withhold(at, at, open_at);
    kt_model_err_add(64'(at), 64'(at), 0, 3);
    j.extra_cycles = wait_cycles;
    submit(j);
    submit(new_dfts_job(16, 2, 4, 16'b01));
    submit(healthy_job());
    doorbell();
    arm_watchdog(80_000);
    close_batch();
    expect_eq("model code of a scratch read timeout", j.code, CodeAborted);
    while (u_mem.cycle < open_at + 2000) @(posedge clk);
    clear_errors();
    reg_write(RegTimeout, 65536);
    timeout = 65536;
  endtask

  // A scratch write response held past TIMEOUT: the fence counts it as answered, the pass runs,
  // and the job ends with WRITE_ERROR detail 3.
  task automatic scratch_b_timeout_phase();
    kt_tb_job j = new_dfts_job(32, 4, 8, 16'b1000);
    addr_t at = {scratch_byte(j, 3, 4)[39:6], 6'd0};
    int unsigned wait_cycles = 2000;
    longint unsigned start;
    reg_write(RegTimeout, wait_cycles);
    timeout = wait_cycles;
    $display("[tb] scratch write response at %h held past TIMEOUT %0d", at, wait_cycles);
    u_mem.withhold_write(2, at, at + 63, 0);
    kt_model_err_add(64'(at), 64'(at + 63), 1, 3);
    j.extra_cycles = 4 * wait_cycles;
    submit(j);
    submit(new_dfts_job(16, 2, 4, 16'b10));
    submit(healthy_job());
    doorbell();
    arm_watchdog(8 * wait_cycles);
    start = cycle;
    while (u_mem.write_hold_age(2) < 2 * wait_cycles && cycle - start < 400_000) @(posedge clk);
    if (u_mem.write_hold_age(2) < 2 * wait_cycles) fail("scratch response hold never engaged");
    u_mem.release_writes(2, u_mem.cycle);
    close_batch();
    expect_eq("model code of a scratch write timeout", j.code, CodeWriteError);
    clear_errors();
    reg_write(RegTimeout, 65536);
    timeout = 65536;
  endtask

  task automatic test_dfts_errors();
    set_memory(50, 50, 5, 1);
    configure(40'h00_0062_0000, 8, 65536);
    if (!dfts_built()) return;
    scratch_read_error_phase(1);
    scratch_read_error_phase(2);
    scratch_write_error_phase();
    scratch_read_timeout_phase();
    scratch_b_timeout_phase();
    dfts_tile_error_phase();
    dfts_report();
  endtask

  // RESET DURING A PASS
  // The block is reset a little after the first scratch read of a job, then a DFT-s-OFDM job and
  // a CP-OFDM job run exact. Bytes of the killed jobs must stay inside their own buffers.
  task automatic test_dfts_reset();
    longint unsigned start;
    set_memory(50, 50, 10, 1);
    configure(40'h00_006E_0000, 8, 65536);
    if (!dfts_built()) return;
    submit(new_dfts_job(32, 4, 16, 16'b0110));
    submit(new_dfts_job(16, 2, 4, 16'b01));
    doorbell();
    arm_watchdog(0);
    start = cycle;
    while (!scratch_first_read.exists(0) && cycle - start < 300_000) @(posedge clk);
    if (!scratch_first_read.exists(0)) begin
      fail("no scratch read to reset in");
      return;
    end
    u_clkrst.wait_cycles($urandom_range(50, 600));
    foreach (jobs[i]) if (!jobs[i].checked) jobs[i].killed = 1;
    $display("[tb] reset during the transform pass of job %0h at cycle %0d", jobs[0].job_id, cycle);
    u_clkrst.reset(4);

    // first access after reset, then fresh memory, model and registry
    reg_expect(RegStat, 0);
    reg_expect(RegConsIdx, 0);
    if (irq !== 1'b0) fail("irq high after reset");
    void'(stray_sweep());
    kt_model_reset();
    u_mem.clear();
    clear_errors();
    registry_clear();
    log_queue.delete();
    jobs_done = 0;
    jobs_failed = 0;
    irq_expect = 0;

    configure(40'h00_0070_0000, 8, 65536);
    submit(new_dfts_job(32, 4, 8, 16'b1010));
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    dfts_report();
  endtask

  // DEADLOCK
  // Two DFT-s-OFDM layers on 270 RBs and at once a full-carrier job of 8 CP-OFDM layers at 256QAM,
  // whose LLRs fill both gather banks many times over, under the memory of the throughput target.
  task automatic test_dfts_deadlock();
    kt_tb_job first, second;
    set_memory(200, 200, 10, 1);
    configure(40'h00_0064_0000, 8, 65536);
    if (!dfts_built()) return;
    first = new_dfts_job(16, 8, 270, 16'b1000_0001, 3);
    second = new_job(16, 8, 273, 3);
    submit(first);
    submit(second);
    arm_watchdog(0);
    doorbell();
    close_batch(4_000_000);
    if (tile_first_read.exists(1) && second.finish != 0 && first.finish != 0)
      $display("[tb] deadlock case: second job's first tile read at %0d, first job done at %0d, second at %0d",
               tile_first_read[1], first.finish, second.finish);
    dfts_report();
  endtask

  // FENCE
  // The write responses of two scratch bursts are held well past the job's last scratch write,
  // one in the middle of a row and one at the end of the last row. In a second job every write
  // response comes 1,000 cycles after its data and read data after 50. No scratch read may come before them. Only
  // two bursts are held, because holding 16 would stop every write of the port.
  task automatic test_dfts_fence();
    kt_tb_job j;
    int index;
    longint unsigned start;
    addr_t middle, last;
    set_memory(50, 50, 5, 1);
    configure(40'h00_0066_0000, 8, 65536);
    if (!dfts_built()) return;

    // held responses
    j = new_dfts_job(32, 4, 24, 16'b0101);
    middle = scratch_byte(j, 0, 5);
    last = j.scratch_row(2) + addr_t'(j.scratch_bytes()) - 1;
    u_mem.withhold_write(2, middle, middle, 0);
    u_mem.withhold_write(2, last, last, 0);
    submit(j);
    submit(new_dfts_job(16, 2, 8, 16'b11));
    index = jobs.size() - 2;
    doorbell();
    arm_watchdog(40_000);
    start = cycle;
    while ((scratch_written(j) < 2 * j.scratch_bytes() || u_mem.write_hold_age(2) == 0) &&
           cycle - start < 500_000)
      @(posedge clk);
    if (scratch_written(j) < 2 * j.scratch_bytes() || u_mem.write_hold_age(2) == 0)
      fail("the held job never wrote its scratch rows");
    $display("[tb] every scratch byte written at cycle %0d, two responses held for 8000 cycles more", cycle);
    u_clkrst.wait_cycles(8000);
    if (scratch_first_read.exists(index)) fail("scratch read while scratch write responses were held");
    u_mem.release_writes(2, u_mem.cycle);
    close_batch();
    clear_errors();
    if (!scratch_first_read.exists(index) || !fence_last_b.exists(index)) fail("fence case not reached");
    else if (scratch_first_read[index] <= fence_last_b[index])
      fail($sformatf("first scratch read at %0d, last scratch response at %0d", scratch_first_read[index],
                     fence_last_b[index]));

    // write responses 1000 cycles after the data, reads after 50
    u_mem.set_write_port(1000, 5, 5, 5, 1);
    write_latency = 1000;
    j = new_dfts_job(16, 3, 12, 16'b111);
    submit(j);
    index = jobs.size() - 1;
    doorbell();
    arm_watchdog(40_000);
    close_batch();
    if (!scratch_first_read.exists(index) || !fence_last_b.exists(index)) fail("latency skew case not reached");
    else
      $display("[tb] latency skew: last scratch response at %0d, first scratch read at %0d",
               fence_last_b[index], scratch_first_read[index]);
    dfts_report();
  endtask

  // BACKED-UP NEXT JOB
  // While the pass of a DFT-s-OFDM job runs, the next job's tiles are read and its subcarriers
  // wait in the window behind the retirement hold.
  task automatic test_dfts_backup();
    kt_tb_job first, second, third;
    int pass, next;
    int unsigned ahead = 0, meanwhile = 0, behind = 0;
    set_memory(100, 100, 10, 1);
    configure(40'h00_006A_0000, 8, 65536);
    if (!dfts_built()) return;
    first = new_dfts_job(16, 4, 48, 16'b1111, 3);
    second = new_job(32, 8, 24, 3);
    third = new_dfts_job(16, 2, 12, 16'b10);
    submit(first);
    submit(second);
    submit(third);
    pass = jobs.size() - 3;
    next = jobs.size() - 2;
    arm_watchdog(0);
    doorbell();
    close_batch();
    dfts_report();
    if (!tile_reads.exists(next) || !scratch_first_read.exists(pass)) begin
      fail("backup case not reached");
      return;
    end
    foreach (tile_reads[next][n])
      if (tile_reads[next][n] < scratch_first_read[pass]) ahead++;
      else if (tile_reads[next][n] <= scratch_last_read[pass]) meanwhile++;
      else behind++;
    $display("[tb] next job's channel tile reads: %0d before the pass, %0d during it, %0d after it", ahead,
             meanwhile, behind);
    if (ahead + meanwhile == 0) fail("the next job read no tile before the pass ended");
    if (behind == 0) fail("the next job read every tile before the pass ended, so it never waited for it");
  endtask

  // MINIMAL BUILD
  // DFT-s-OFDM and precoder descriptors complete with UNSUPPORTED and move no data, between
  // CP-OFDM jobs that must stay exact.
  task automatic test_min_unsupported();
    kt_tb_job quiet[$];
    set_memory(50, 50, 5, 1);
    configure(40'h00_006C_0000, 16, 65536);
    expect_eq("CAPS bits 1:0 of the minimal build", caps[1:0], 0);
    for (int n = 0; n < 3; n++) begin
      kt_tb_job dfts = new_dfts_job(16, 2, 4, n == 0 ? 16'b01 : 16'b11);
      kt_tb_job precoder = new_job(16, 2, 2, 0);
      precoder.set_field('h00, 17, 1, 1);
      precoder.set_addr('h78, kt_tb_heap::take(2 * (64 + 4 * 16 * 2), 64));
      submit(healthy_job());
      submit(dfts);
      submit(precoder);
      quiet.push_back(dfts);
      quiet.push_back(precoder);
    end
    submit(healthy_job());
    doorbell();
    arm_watchdog(0);
    close_batch();
    foreach (quiet[i]) begin
      kt_tb_job j = quiet[i];
      longint unsigned moved = job_bytes_written(j) - u_mem.bytes_written(j.status_addr, j.status_addr + 128);
      expect_eq($sformatf("code of unsupported job %0h", j.job_id), j.code, CodeUnsupported);
      if (moved != 0) fail($sformatf("unsupported job %0h wrote %0d output bytes", j.job_id, moved));
      if (j.dfts != 0 && scratch_written(j) != 0)
        fail($sformatf("unsupported job %0h wrote %0d scratch bytes", j.job_id, scratch_written(j)));
      if (u_mem.bytes_written(j.get_addr('h78), j.get_addr('h78) + 2 * (64 + 4 * 16 * 2)) != 0 &&
          j.word[0][17])
        fail($sformatf("unsupported job %0h wrote precoder blocks", j.job_id));
    end
    foreach (jobs[i])
      if (jobs[i].code == CodeUnsupported && tile_first_read.exists(i))
        fail($sformatf("unsupported job %0h read its channel tiles", jobs[i].job_id));
  endtask

  // PERFORMANCE
  // Full-carrier DFT-s-OFDM jobs are design figures, measured like target 1 but not held to it.
  task automatic perf_dfts();
    kt_tb_job j;
    longint unsigned figure[2];
    if (!dfts_built()) return;
    for (int n = 0; n < 2; n++) begin
      j = new_dfts_job(64, 8, 270, n == 0 ? 16'b1 : 16'b11, -1, 10.0, 30.0, 40.0);
      if (caps[3:2] == 2'b11) j.set_mode(1, 12, 1, 0, 16'h0800, 0);
      submit(j);
      arm_watchdog(100_000);
      doorbell();
      close_batch(5_000_000);
      figure[n] = j.finish - j.arrival;
    end
    foreach (figure[n])
      $display("[tb] perf: design figure: %s, B 64, U 8, N 270, %s: %0d cycles",
               caps[2] ? "adaptive S 12" : "exact", n == 0 ? "one DFT-s-OFDM layer" : "two DFT-s-OFDM layers",
               figure[n]);
  endtask

  task automatic run_dfts_test(input string name, output bit found);
    found = 1;
    case (name)
      "top_dfts": test_dfts();
      "top_dfts_errors": test_dfts_errors();
      "top_dfts_deadlock": test_dfts_deadlock();
      "top_dfts_fence": test_dfts_fence();
      "top_dfts_backup": test_dfts_backup();
      "top_dfts_reset": test_dfts_reset();
      "top_min_unsupported": test_min_unsupported();
      "top_dfts_backpressure": test_dfts_backpressure();
      default: found = 0;
    endcase
  endtask

  // WRITE PORT STRETCHES
  // A background process stops the write port for stretches of hundreds to thousands of cycles.
  // A stretch holds AWREADY and WREADY, WREADY alone or BVALID. The cycle bound assumes ready
  // withheld on at most 10% of cycles, so every cycle of a stretch is added to the bound of each
  // job whose count has started, which is the job's own arrival after every earlier job's status.
  bit              stretches_on = 0;
  bit              stretch_running = 0;
  longint unsigned stretch_from[$];
  longint unsigned stretch_to[$];

  function automatic void credit_stretch_cycle();
    bit waiting = 0;
    foreach (jobs[i]) begin
      kt_tb_job j = jobs[i];
      if (j.checked || j.killed) continue;
      if (!waiting && j.arrival != 0 && j.finish == 0) j.extra_cycles++;
      if (j.has_status() && j.finish == 0) waiting = 1;
    end
  endfunction

  // Kinds 0 and 1 hold AWREADY and WREADY, so that half of the random stretches stop both, kind 2
  // holds WREADY alone and kind 3 BVALID.
  task automatic write_stretch(input int unsigned length, input int unsigned kind);
    longint unsigned open_at = u_mem.cycle + length;
    if (kind <= 1) u_mem.withhold_write(0, '0, '1, open_at);
    if (kind <= 2) u_mem.withhold_write(1, '0, '1, open_at);
    else u_mem.withhold_write(2, '0, '1, open_at);
    stretch_from.push_back(cycle);
    repeat (length) begin
      @(posedge clk);
      credit_stretch_cycle();
    end
    stretch_to.push_back(cycle);
  endtask

  task automatic run_stretches(input int unsigned min_gap, input int unsigned max_gap,
                               input int unsigned min_len, input int unsigned max_len);
    stretch_running = 1;
    while (stretches_on) begin
      u_clkrst.wait_cycles($urandom_range(min_gap, max_gap));
      if (!stretches_on) break;
      write_stretch($urandom_range(min_len, max_len), $urandom_range(0, 3));
    end
    stretch_running = 0;
  endtask

  task automatic start_stretches(input int unsigned min_gap, input int unsigned max_gap,
                                 input int unsigned min_len, input int unsigned max_len);
    stretches_on = 1;
    fork
      run_stretches(min_gap, max_gap, min_len, max_len);
    join_none
  endtask

  task automatic stop_stretches();
    stretches_on = 0;
    while (stretch_running) @(posedge clk);
    u_mem.clear_withheld();
  endtask

  // Stretches that overlap [from, to].
  function automatic int unsigned stretches_within(input longint unsigned from, input longint unsigned to);
    int unsigned count = 0;
    foreach (stretch_to[n]) if (stretch_from[n] <= to && stretch_to[n] >= from) count++;
    return count;
  endfunction

  // Start of a job's count for the cycle bound, its arrival or the previous status if later.
  function automatic longint unsigned count_start(input int index);
    longint unsigned start = jobs[index].arrival;
    for (int i = index - 1; i >= 0; i--)
      if (jobs[i].finish != 0) begin
        if (jobs[i].finish > start) start = jobs[i].finish;
        break;
      end
    return start;
  endfunction

  function automatic longint unsigned stretch_cycles();
    longint unsigned total = 0;
    foreach (stretch_to[n]) total += stretch_to[n] - stretch_from[n];
    return total;
  endfunction

  // TRANSFORM PASS UNDER WRITE BACKPRESSURE
  // The write port stops again and again while DFT-s-OFDM jobs run, so that the LLRs of the pass
  // back up into the demapper and the pass output. A CP-OFDM job follows them. Every pass must see
  // at least two stretches between its first scratch read and its status.
  task automatic test_dfts_backpressure();
    kt_tb_job pass[$];
    kt_tb_job j;
    int first;
    set_memory(200, 200, 10, 1);
    configure(40'h00_0074_0000, 16, 65536);
    if (!dfts_built()) return;

    first = jobs.size();
    pass.push_back(new_dfts_job(16, 2, 48, 16'b11, 3));
    pass.push_back(new_dfts_job(32, 4, 24, 16'b0101));
    pass.push_back(new_dfts_job(16, 1, 60, 16'b1, 2));
    j = new_dfts_job(64, 8, 12, 16'b1000_0010);
    j.set_mode(1, 6, 1, 0, 16'h0800, 0);
    pass.push_back(j);
    pass.push_back(new_dfts_job(32, 3, 40, 16'b101, 1));
    foreach (pass[n]) submit(pass[n]);
    submit(new_job(32, 4, 8, 3));

    start_stretches(200, 1200, 200, 2500);
    arm_watchdog(400_000);
    doorbell();
    close_batch(4_000_000);
    stop_stretches();
    dfts_report();

    $display("[tb] %0d write port stretches, %0d cycles in all", stretch_to.size(), stretch_cycles());
    for (int i = first; i < first + pass.size(); i++) begin
      int unsigned seen;
      if (jobs[i].dfts == 0 || !jobs[i].writes_once()) continue;
      if (!scratch_first_read.exists(i) || jobs[i].finish == 0) begin
        fail($sformatf("job %0h: no transform pass seen", jobs[i].job_id));
        continue;
      end
      seen = stretches_within(scratch_first_read[i], jobs[i].finish);
      $display("[tb] job %0h: %0d stretches from its first scratch read at %0d to its status at %0d",
               jobs[i].job_id, seen, scratch_first_read[i], jobs[i].finish);
      if (seen < 2) fail($sformatf("job %0h: %0d stretches during its transform pass", jobs[i].job_id, seen));
    end
  endtask
