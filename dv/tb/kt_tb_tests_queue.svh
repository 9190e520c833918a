  // QUEUED JOB TESTS
  // Included in kt_tb_top after kt_tb_tests.svh, whose helpers these tests reuse.

  // DESCRIPTOR AND STATUS EDGES
  // Edges are counted as u_clkrst.cycle + 1 in both places, so that the span between them does not
  // depend on the order of the processes that wake at one clock edge.
  bit              queue_watch = 0;
  int              queue_desc_seq[16];  // descriptor read on each channel read ID, -1 for none
  longint unsigned queue_arrival[int unsigned];  // descriptor RLAST edge of each job, by seq
  longint unsigned queue_status_aw[int unsigned];  // AW edge of the first line of each status record

  initial foreach (queue_desc_seq[i]) queue_desc_seq[i] = -1;

  function automatic int queue_job_at_ring(input int unsigned index);
    foreach (jobs[i])
      if (jobs[i].ring_index == index && !jobs[i].checked && !queue_arrival.exists(jobs[i].seq)) return i;
    return -1;
  endfunction

  always @(posedge clk)
    if (!rst_n) foreach (queue_desc_seq[i]) queue_desc_seq[i] = -1;
    else if (queue_watch) begin
      automatic longint unsigned now = u_clkrst.cycle + 1;

      if (chn_arvalid && chn_arready && chn_araddr >= ring_base &&
          chn_araddr < ring_base + addr_t'(256 * ring_size)) begin
        automatic int at = queue_job_at_ring(32'((chn_araddr - ring_base) / 256));
        queue_desc_seq[chn_arid] = at >= 0 ? int'(jobs[at].seq) : -1;
      end
      if (chn_rvalid && chn_rready && chn_rlast && queue_desc_seq[chn_rid] >= 0) begin
        queue_arrival[queue_desc_seq[chn_rid]] = now;
        queue_desc_seq[chn_rid] = -1;
      end

      if (wr_awvalid && wr_awready) begin
        int kind;
        automatic int index = owner_of(wr_awaddr, kind);
        if (index >= 0 && kind == KindStatus && wr_awaddr[39:6] == jobs[index].status_addr[39:6] &&
            !queue_status_aw.exists(jobs[index].seq))
          queue_status_aw[jobs[index].seq] = now;
      end
    end

  // STATUS CYCLE COUNT
  // The count stops where the record is formed, and AWVALID of the status write comes at the third
  // edge after that at the earliest, so the count falls short of the span from the descriptor's
  // RLAST to the record's AW by at least 3. A write port busy with the job's own bursts can delay
  // the address by a few more cycles.
  localparam int unsigned QueueCountLead = 3;
  localparam int unsigned QueueCountWindow = 24;

  function automatic void check_status_cycles(input int first, input string round);
    for (int i = first; i < jobs.size(); i++) begin
      kt_tb_job j = jobs[i];
      logic [511:0] record;
      longint unsigned count, span;
      if (!j.has_status()) continue;
      if (!queue_arrival.exists(j.seq) || !queue_status_aw.exists(j.seq)) begin
        fail($sformatf("%s: job %0h has no descriptor arrival or status address on the ports", round, j.job_id));
        continue;
      end
      // the scoreboard's own arrival, taken from the same RLAST in a process that may wake first
      if (queue_arrival[j.seq] > j.arrival + 1 || queue_arrival[j.seq] + 1 < j.arrival)
        fail($sformatf("%s: job %0h arrived at edge %0d, the scoreboard saw %0d", round, j.job_id,
                       queue_arrival[j.seq], j.arrival));
      record = u_mem.read_line(j.status_addr);
      count = record[8*'h1C+:32];
      span = queue_status_aw[j.seq] - queue_arrival[j.seq];
      $display("[tb] %s: job %0h (seq %0d, %s, U %0d): arrival edge %0d, status AW edge %0d, span %0d, count %0d, short by %0d",
               round, j.job_id, j.seq, code_name(j.code), j.layers, queue_arrival[j.seq], queue_status_aw[j.seq], span,
               count, longint'(span) - longint'(count));
      if (count + QueueCountLead > span)
        fail($sformatf("%s: job %0h counts %0d cycles, more than %0d less than the %0d from its descriptor's RLAST at edge %0d to its status AW at edge %0d",
                       round, j.job_id, count, QueueCountLead, span, queue_arrival[j.seq], queue_status_aw[j.seq]));
      else if (span - count > QueueCountWindow)
        fail($sformatf("%s: job %0h counts %0d cycles, %0d short of the %0d from its descriptor's RLAST at edge %0d to its status AW at edge %0d",
                       round, j.job_id, count, span - count, span, queue_arrival[j.seq], queue_status_aw[j.seq]));
    end
  endfunction

  function automatic kt_tb_job queue_job();
    return new_job(32, $urandom_range(1, 4), 2);
  endfunction

  // CFG bit 20 set, which fails check 1
  function automatic kt_tb_job rejected_job();
    kt_tb_job j = new_status_job();
    j.set_field('h00, 20, 1, 1);
    return j;
  endfunction

  task automatic test_status_cycles();
    int first, rejected;
    set_memory(8, 4, 0, 0);
    configure(40'h00_0080_0000, 8, 65536);
    queue_watch = 1;

    // one doorbell
    first = jobs.size();
    repeat (5) submit(queue_job());
    arm_watchdog(0);
    doorbell();
    close_batch();
    check_status_cycles(first, "one doorbell");

    // posted one by one while earlier jobs run
    first = jobs.size();
    repeat (5) begin
      submit(queue_job());
      arm_watchdog(0);
      doorbell();
      u_clkrst.wait_cycles($urandom_range(20, 400));
    end
    close_batch();
    check_status_cycles(first, "one by one");

    // a rejected descriptor among them, three posted together and two one by one
    first = jobs.size();
    rejected = $urandom_range(1, 3);
    for (int n = 0; n < 5; n++) begin
      kt_tb_job j = n == rejected ? rejected_job() : queue_job();
      submit(j);
      if (n == rejected) expect_eq("model code of the rejected descriptor", j.code, CodeBadDescriptor);
      if (n >= 2) begin
        arm_watchdog(0);
        doorbell();
        u_clkrst.wait_cycles($urandom_range(20, 400));
      end
    end
    close_batch();
    check_status_cycles(first, "with a rejected descriptor");
    queue_watch = 0;
  endtask

  // TAG REUSE
  // Jobs that end without data between two good jobs, so that the second good job takes a context
  // tag last used by the first. Every record is checked against the model by the batch, and the
  // bound checkers must stay quiet.
  function automatic kt_tb_job reuse_job();
    return new_job(16, $urandom_range(1, 4), 1);
  endfunction

  // A read error on the first channel line of the job, which its first tile burst holds
  function automatic kt_tb_job aborted_job();
    kt_tb_job j = reuse_job();
    addr_t at = j.get_addr('h38);
    add_error(at, at, 0, 1);
    return j;
  endfunction

  task automatic tag_reuse_phase(input string what, input kt_tb_job first, input kt_tb_job between[$]);
    kt_tb_job last;
    $display("[tb] tag reuse: good job, %s, good job", what);
    submit(first);
    foreach (between[i]) begin
      submit(between[i]);
      $display("[tb] tag reuse: job %0h between, model code %s detail %0d", between[i].job_id,
               code_name(between[i].code), between[i].detail);
    end
    last = reuse_job();
    submit(last);
    expect_eq("model code of the first good job", first.code, CodeOk);
    expect_eq("model code of the second good job", last.code, CodeOk);
    arm_watchdog(0);
    doorbell();
    close_batch();
    clear_errors();
  endtask

  task automatic test_tag_reuse();
    kt_tb_job first, between[$];
    set_memory(8, 4, 0, 0);
    configure(40'h00_00C0_0000, 8, 65536);

    // rejected descriptors
    first = reuse_job();
    repeat (3) between.push_back(rejected_job());
    tag_reuse_phase("three rejected descriptors", first, between);
    foreach (between[i]) begin
      expect_eq("model code of a rejected descriptor", between[i].code, CodeBadDescriptor);
      expect_eq("model detail of a rejected descriptor", between[i].detail, 1);
    end

    // descriptors asking for parts not built
    between.delete();
    if (caps[1:0] == 2'b11) $display("[tb] tag reuse: IDFT and precoder export built, no descriptor gives UNSUPPORTED");
    else begin
      first = reuse_job();
      for (int i = 0; i < 3; i++) between.push_back(unsupported_job(caps[0] ? 3 : caps[1] ? 2 : 2 + i % 2));
      tag_reuse_phase("three unsupported descriptors", first, between);
      foreach (between[i]) expect_eq("model code of an unsupported descriptor", between[i].code, CodeUnsupported);
    end

    // an aborted job, alone and with two rejected descriptors behind it
    between.delete();
    first = reuse_job();
    between.push_back(aborted_job());
    tag_reuse_phase("an aborted job", first, between);
    expect_eq("model code of the aborted job", between[0].code, CodeAborted);
    between.delete();
    first = reuse_job();
    between.push_back(aborted_job());
    repeat (2) between.push_back(rejected_job());
    tag_reuse_phase("an aborted job and two rejected descriptors", first, between);
    expect_eq("model code of the aborted job", between[0].code, CodeAborted);
  endtask

  // TEST PROCESSES
  initial begin
    enter_test_process();
    if (test_is("top_status_cycles")) test_status_cycles();
    leave_test_process();
  end

  initial begin
    enter_test_process();
    if (test_is("top_tag_reuse")) test_tag_reuse();
    leave_test_process();
  end
