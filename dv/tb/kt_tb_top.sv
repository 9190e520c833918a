// Top-level testbench of kt_mud with the AXI memory, APB tasks, model scoreboard and tests.
module kt_tb_top #(
    parameter bit KT_HAS_IDFT     = 1'b1,
    parameter bit KT_HAS_PRECODER = 1'b1
);
  import kt_pkg::*;
  import kt_tb_pkg::*;

  // PORTS
`include "kt_tb_ports.svh"

  // DESIGN AND BUS MODELS
  kt_tb_clkrst u_clkrst (.*);
  kt_tb_apb u_apb (.*);
  kt_tb_apb_chk u_apb_chk (.*);
  kt_tb_axi_mem u_mem (.*);
  kt_tb_axi_chk u_axi_chk (.*);
`ifdef KT_TB_NETLIST
  // A netlist has its parameters built in.
  kt_mud u_dut (.*);
`else
  kt_mud #(
      .KT_HAS_IDFT    (KT_HAS_IDFT),
      .KT_HAS_PRECODER(KT_HAS_PRECODER)
  ) u_dut (
      .*
  );
`endif

  // RUN STATE
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  int unsigned     lanes = 1;  // CAPS Gram array lanes
  logic [31:0]     caps;
  addr_t           ring_base = 40'h00_0040_0000;
  int unsigned     ring_size = 2;
  int unsigned     prod_idx = 0;
  int unsigned     timeout = 65536;
  int unsigned     read_latency = 8;
  int unsigned     write_latency = 4;
  int unsigned     next_job_id = 32'h1000;
  int unsigned     jobs_done = 0;  // status records since reset
  int unsigned     jobs_failed = 0;
  int unsigned     log_queue[$];  // registry indices with error log entries, oldest first
  logic [31:0]     irq_expect = 0;
  string           test_name = "top_smoke";

  always @(posedge clk) cycle++;

  // PROGRESS
  // +progress=N prints the cycle every N cycles, which times a slow run such as one on a netlist.
  int unsigned progress = 0;

  initial void'($value$plusargs("progress=%d", progress));

  always @(posedge clk) if (progress != 0 && cycle % progress == 0) $display("[tb] cycle %0d", cycle);

  // REPORTING
  function automatic void fail(input string text);
    errors++;
    if (errors <= 40) $display("[tb] ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_eq(input string what, input longint unsigned got,
                                    input longint unsigned want);
    if (got != want) fail($sformatf("%s is %0h, expected %0h", what, got, want));
  endfunction

  // APB
  // One process drives every register access, so the transfer is expanded once in the build.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_req_t;

  apb_req_t        apb_queue[$];
  longint unsigned apb_issued = 0;
  longint unsigned apb_served = 0;
  logic [31:0]     apb_rdata;
  logic            apb_err;
  event            apb_kick;
  event            apb_done;

  initial
    forever begin
      apb_req_t r;
      while (apb_queue.size() == 0) @(apb_kick);
      r = apb_queue.pop_front();
      u_apb.transfer(r.write, r.addr, r.data, r.strb, apb_rdata, apb_err);
      apb_served++;
      ->apb_done;
    end

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    longint unsigned ticket = ++apb_issued;
    apb_queue.push_back('{write: write, addr: addr, data: data, strb: strb});
    ->apb_kick;
    while (apb_served < ticket) @(apb_done);
    rdata = apb_rdata;
    err   = apb_err;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit want_err = 0, input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    logic err;
    reg_access(1'b1, addr, data, strb, unused, err);
    if (addr == RegTimeout && err === 1'b0 && strb == 4'hf) axi_timeout = data[23:0];
    if (err !== want_err)
      fail($sformatf("APB write %03h = %08h: PSLVERR %b, expected %b", addr, data, err, want_err));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit want_err = 0);
    logic err;
    reg_access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err !== want_err)
      fail($sformatf("APB read %03h: PSLVERR %b, expected %b", addr, err, want_err));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] want,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (want & mask))
      fail($sformatf("register %03h reads %08h, expected %08h (mask %08h)", addr, data, want, mask));
  endtask

  // MEMORY
  // Inputs go to the bus memory and the model memory alike.
  function automatic void put_line(input addr_t addr, input logic [511:0] data);
    u_mem.write_line(addr, data);
    kt_model_mem_write_line(64'(addr), data);
  endfunction

  function automatic void place_inputs(input kt_tb_job j);
    foreach (j.line_addr[i]) put_line(j.line_addr[i], j.line_data[i]);
    j.line_addr.delete();
    j.line_data.delete();
  endfunction

  // JOBS
  // A valid exact-mode job with its inputs in memory. mod_code below 0 draws one per layer.
  function automatic kt_tb_job new_job(input int unsigned antennas, input int unsigned layers,
                                       input int unsigned rbs, input int mod_code = -1,
                                       input real spread_db = 10.0, input real snr_db = 25.0,
                                       input real delay = 0.0);
    kt_tb_job j = new();
    j.build(next_job_id++, antennas, layers, rbs, mod_code, spread_db, snr_db, delay);
    place_inputs(j);
    return j;
  endfunction

  // A job whose descriptor is rejected or unsupported, so its inputs are never read.
  function automatic kt_tb_job new_status_job();
    return new_job(16, 1, 1, 0);
  endfunction

  // RING
  // The descriptor goes to both memories and the model predicts the job with the error ranges
  // in force at this call.
  function automatic void submit(input kt_tb_job j);
    int job_id, code, detail, detail_known, addr_known, status_written, status_failed, halts;
    int error_log;
    longint unsigned addr;
    addr_t at = ring_base + addr_t'(256 * prod_idx);
    for (int line = 0; line < 4; line++) begin
      logic [511:0] data;
      for (int w = 0; w < 16; w++) data[32*w+:32] = j.word[16*line+w];
      put_line(at + addr_t'(64 * line), data);
    end
    j.ring_index = prod_idx;
    j.seq = next_seq++;
    j.handle = kt_model_run_job(64'(ring_base), prod_idx);
    void'(kt_model_job_result(j.handle, job_id, code, detail, addr, detail_known, addr_known,
                              status_written, status_failed, halts, error_log));
    j.code = code;
    j.detail = detail;
    j.addr = addr;
    j.detail_known = detail_known;
    j.addr_known = addr_known;
    j.status_written = status_written;
    j.status_failed = status_failed;
    j.halts = halts;
    j.error_log = error_log;
    if (code != CodeDescReadError && job_id != int'(j.word[1]))
      fail("model job ID differs from the descriptor");
    handle_of_id[j.word[1]] = j.handle;
    jobs.push_back(j);
    prod_idx = (prod_idx + 1) % ring_size;
  endfunction

  task automatic doorbell();
    reg_write(RegProdIdx, prod_idx);
  endtask

  task automatic configure(input addr_t base, input int unsigned size, input int unsigned cycles);
    logic [31:0] cons;
    ring_base = base;
    ring_size = size;
    timeout = cycles;
    reg_write(RegCtrl, 0);
    reg_write(RegRingBaseLo, base[31:0]);
    reg_write(RegRingBaseHi, {24'd0, base[39:32]});
    reg_write(RegRingSize, size);
    reg_write(RegTimeout, cycles);
    reg_write(RegIrqEnable, 32'hf);
    reg_write(RegCtrl, 1);
    reg_read(RegConsIdx, cons);
    prod_idx = cons;
    reg_read(RegCaps, caps);
    lanes = caps[31:16];
    kt_model_set_caps(int'(caps[3:0]));
  endtask

  task automatic set_memory(input int unsigned latency, input int unsigned b_latency,
                            input int unsigned stall_pct, input bit reorder);
    read_latency = latency;
    write_latency = b_latency;
    u_mem.set_read_port(0, latency, stall_pct, stall_pct, reorder, reorder);
    u_mem.set_read_port(1, latency, stall_pct, stall_pct, reorder, reorder);
    u_mem.set_write_port(b_latency, stall_pct, stall_pct, stall_pct, reorder);
  endtask

  // DESCRIPTOR AND STATUS MONITOR
  // Tracks descriptor fetches and status write responses on the ports, for the cycle bound and
  // the limit of four jobs in contexts.
  int    desc_of_id[16];
  addr_t aw_addr_of[16];

  function automatic int job_at_ring(input int unsigned index);
    foreach (jobs[i]) if (jobs[i].ring_index == index && jobs[i].finish == 0 && !jobs[i].checked &&
                          !jobs[i].killed && (jobs[i].arrival == 0 || jobs[i].code == CodeDescReadError))
      return i;
    return -1;
  endfunction

  initial foreach (desc_of_id[i]) desc_of_id[i] = -1;

  always @(posedge clk)
    if (!rst_n) foreach (desc_of_id[i]) desc_of_id[i] = -1;
    else begin
      // status write response
      if (wr_awvalid && wr_awready) aw_addr_of[wr_awid] = wr_awaddr;
      if (wr_bvalid && wr_bready) begin
        int kind;
        automatic int index = owner_of(aw_addr_of[wr_bid], kind);
        if (index >= 0 && kind == KindStatus) jobs[index].finish = cycle;
      end

      // descriptor fetch
      if (chn_arvalid && chn_arready && chn_araddr >= ring_base &&
          chn_araddr < ring_base + addr_t'(256 * ring_size)) begin
        automatic int unsigned index = 32'((chn_araddr - ring_base) / 256);
        automatic int at = job_at_ring(index);
        automatic int in_context = 0;
        desc_of_id[chn_arid] = at;
        foreach (jobs[i])
          if (jobs[i].fetched != 0 && jobs[i].finish == 0 && !jobs[i].killed &&
              jobs[i].code != CodeDescReadError)
            in_context++;
        if (at < 0) fail($sformatf("descriptor fetch at ring index %0d, which holds no job", index));
        else begin
          if (in_context >= 4)
            fail($sformatf("descriptor %0d fetched with %0d jobs in contexts", index, in_context));
          jobs[at].fetched = cycle;
        end
      end
      if (chn_rvalid && chn_rready && chn_rlast && desc_of_id[chn_rid] >= 0) begin
        jobs[desc_of_id[chn_rid]].arrival = cycle;
        desc_of_id[chn_rid] = -1;
      end
    end

  // SCOREBOARD
  // Every byte the model claims is compared, and the write counts show bytes written twice.
  function automatic int compare_lines(input addr_t lo, input addr_t hi, input string what);
    int mismatches = 0;
    for (addr_t line = lo & ~addr_t'(63); line < hi; line += 64) begin
      bit [511:0] want;
      bit [63:0] mask;
      logic [511:0] got;
      if (kt_model_expect_line(64'(line), want, mask) == 0) continue;
      got = u_mem.read_line(line);
      // The loop stays rolled in Verilator builds, because the function is inlined into every
      // test process and the unrolled copies made 24 MB of their 61 MB of C++.
      /*verilator unroll_disable*/
      for (int b = 0; b < 64; b++)
        if (mask[b] && got[8*b+:8] !== want[8*b+:8]) begin
          if (mismatches == 0)
            fail($sformatf("%s: first wrong byte at %h, expected %02h, got %02h", what,
                           line + addr_t'(b), want[8*b+:8], got[8*b+:8]));
          mismatches++;
        end
    end
    if (mismatches > 1) fail($sformatf("%s: %0d wrong bytes", what, mismatches));
    return mismatches;
  endfunction

  function automatic void check_once(input addr_t lo, input addr_t hi, input string what);
    int bad = 0;
    addr_t first = 0;
    int first_count = 0;
    for (addr_t a = lo; a < hi; a++) begin
      int count = u_mem.write_count(a);
      if (count != 1) begin
        if (bad == 0) begin
          first = a;
          first_count = count;
        end
        bad++;
      end
    end
    if (bad != 0)
      fail($sformatf("%s: %0d bytes not written exactly once, first at %h written %0d times", what,
                     bad, first, first_count));
  endfunction

  function automatic string job_text(input kt_tb_job j);
    return $sformatf("job %0h (seq %0d, ring %0d, B %0d U %0d N %0d, %s)", j.job_id, j.seq,
                     j.ring_index, j.antennas, j.layers, j.rbs, code_name(j.code));
  endfunction

  function automatic void check_job(input int index);
    kt_tb_job j = jobs[index];
    string name = job_text(j);
    if (j.checked) return;
    j.checked = 1;
    if (j.killed) return;

    // status record
    if (j.has_status() && j.code != CodeOk) begin
      logic [511:0] first = u_mem.read_line(j.status_addr);
      $display("[tb] %s: status code %0d detail %0d address %h", name, first[39:32], first[47:40],
               {first[103:96], first[95:64]});
    end
    if (j.has_status()) begin
      if (j.status_bursts != 1) fail($sformatf("%s: %0d status records", name, j.status_bursts));
      void'(compare_lines(j.status_addr, j.status_addr + 128, {name, " status"}));
      check_once(j.status_addr, j.status_addr + 128, {name, " status"});
    end else if (j.status_bursts != 0) fail($sformatf("%s: status record written", name));

    // outputs
    if (j.moves_data()) begin
      void'(compare_lines(j.fault_addr, j.fault_addr + addr_t'(48 * j.rbs), {name, " fault map"}));
      for (int unsigned l = 0; l < j.layers; l++) begin
        addr_t lo = j.llr_addr + addr_t'(l * j.llr_stride);
        void'(compare_lines(lo, lo + addr_t'(j.llr_bytes(l)), $sformatf("%s LLR layer %0d", name, l)));
        if (j.writes_once()) check_once(lo, lo + addr_t'(j.llr_bytes(l)),
                                        $sformatf("%s LLR layer %0d", name, l));
      end
      if (j.writes_once()) check_once(j.fault_addr, j.fault_addr + addr_t'(48 * j.rbs),
                                      {name, " fault map"});
      for (int unsigned l = 0; l < j.layers; l++)
        if (j.dfts[l]) begin
          addr_t lo = j.scratch_row(l);
          string what = $sformatf("%s scratch layer %0d", name, l);
          void'(compare_lines(lo, lo + addr_t'(j.scratch_bytes()), what));
          if (j.writes_once()) check_once(lo, lo + addr_t'(j.scratch_bytes()), what);
        end
      if (j.precoder) begin
        addr_t hi = j.precoder_addr + addr_t'(j.precoder_bytes());
        void'(compare_lines(j.precoder_addr, hi, {name, " precoder"}));
        if (j.writes_once()) check_once(j.precoder_addr, hi, {name, " precoder"});
      end
    end
`ifndef KT_TB_NETLIST
    if (j.code == CodeOk) begin
      longint unsigned want = 12 * longint'(j.subcarriers()) * j.layers;
      longint unsigned got = re_seen.exists(j.job_id) ? re_seen[j.job_id] : 0;
      if (got != want) fail($sformatf("%s: %0d equalized REs on the monitor, expected %0d", name, got, want));
    end
`endif

    // cycle bound, counted from the later of the arrival and the previous job's completion
    if (j.has_status()) begin
      longint unsigned start = j.arrival;
      longint unsigned bound = cycle_bound(j.antennas, j.layers, j.moves_data() ? j.subcarriers() : 0,
                                           lanes, read_latency, write_latency,
                                           j.moves_data() ? $countones(j.dfts) : 0, j.mode,
                                           j.word[0][15:14]) + j.extra_cycles;
      for (int i = index - 1; i >= 0; i--)
        if (jobs[i].finish != 0) begin
          if (jobs[i].finish > start) start = jobs[i].finish;
          break;
        end
      if (j.arrival == 0 || j.finish == 0) fail($sformatf("%s: arrival or completion not seen", name));
      else if (j.finish - start > bound)
        fail($sformatf("%s: %0d cycles from arrival, bound %0d", name, j.finish - start, bound));
      else
        $display("[tb] %s done in %0d cycles, bound %0d", name, j.finish - start, bound);
    end
  endfunction

  // Bytes written outside every job's buffers.
  function automatic int stray_sweep();
    logic [33:0] line;
    int stray = 0;
    if (u_mem.wcount.first(line))
      do begin
        logic [511:0] count = u_mem.wcount[line];
        for (int b = 0; b < 64; b++)
          if (count[8*b+:8] != 0) begin
            int kind;
            addr_t a = {line, 6'(b)};
            if (owner_of(a, kind) < 0) begin
              if (stray == 0) fail($sformatf("byte %h written outside every output buffer", a));
              stray++;
            end
          end
      end while (u_mem.wcount.next(line));
    if (stray > 1) fail($sformatf("%0d bytes written outside every output buffer", stray));
    return stray;
  endfunction

  // Claimed bytes anywhere in memory, after the stray bytes.
  function automatic void final_sweep();
    int lines = kt_model_expect_lines();
    int wrong = 0;
    int stray = stray_sweep();
    for (int n = 0; n < lines; n++) begin
      addr_t a = addr_t'(kt_model_expect_line_addr(n));
      wrong += compare_lines(a, a + 64, "final sweep");
    end
    $display("[tb] final sweep: %0d claimed lines, %0d wrong bytes, %0d stray bytes", lines, wrong,
             stray);
  endfunction

  // WAITING
  task automatic wait_cons(input int unsigned target, input longint unsigned limit);
    logic [31:0] cons;
    longint unsigned start = cycle;
    do begin
      u_clkrst.wait_cycles(100);
      reg_read(RegConsIdx, cons);
      if (cycle - start > limit) begin
        fail($sformatf("CONS_IDX %0d, expected %0d after %0d cycles", cons, target, limit));
        return;
      end
    end while (cons != target);
  endtask

  task automatic wait_irq(input longint unsigned limit);
    longint unsigned start = cycle;
    while (!irq && cycle - start < limit) @(posedge clk);
    if (!irq) fail("no interrupt");
  endtask

  // Completion of every submitted job, then the per-job checks and the counters they add.
  task automatic finish_jobs(input longint unsigned limit = 2_000_000);
    wait_cons(prod_idx, limit);
    u_clkrst.wait_cycles(20);
    foreach (jobs[i])
      if (!jobs[i].checked && !jobs[i].killed) begin
        // a failed status write counts as no record
        if (jobs[i].has_status() && !jobs[i].status_failed) begin
          jobs_done++;
          irq_expect |= IrqDone;
          if (jobs[i].code != CodeOk) begin
            jobs_failed++;
            irq_expect |= IrqJobError;
          end
        end
        if (jobs[i].error_log != 0) begin
          log_queue.push_back(i);
          irq_expect |= IrqErrlog;
        end
        if (jobs[i].halts) irq_expect |= IrqFatal;
        check_job(i);
      end
  endtask

  // Error log entries against the jobs that should have made them, oldest first.
  task automatic drain_errlog();
    logic [31:0] stat, code, job, lo, hi;
    reg_read(RegErrlogStat, stat);
    expect_eq("ERRLOG_STAT entries", stat[4:0], log_queue.size() > 16 ? 16 : log_queue.size());
    expect_eq("ERRLOG_STAT overflow", stat[8], log_queue.size() > 16);
    while (log_queue.size() > 16) void'(log_queue.pop_back());  // the newest entries were dropped
    while (stat[4:0] != 0) begin
      int index = log_queue.size() != 0 ? log_queue.pop_front() : -1;
      reg_read(RegErrlogCode, code);
      reg_read(RegErrlogJob, job);
      reg_read(RegErrlogAddrLo, lo);
      reg_read(RegErrlogAddrHi, hi);
      if (index < 0) fail($sformatf("unexpected error log entry %08h for job %0h", code, job));
      else begin
        kt_tb_job j = jobs[index];
        addr_t a = {hi[7:0], lo};
        // a failed descriptor fetch knows no job ID, and a failed status write logs WRITE_ERROR
        if (j.code != CodeDescReadError)
          expect_eq($sformatf("error log job ID (seq %0d)", j.seq), job, j.job_id);
        expect_eq($sformatf("error log code of job %0h", j.job_id), code[7:0],
                  j.status_failed ? CodeWriteError : j.code);
        if (kt_model_job_accepts(j.handle, 64'(a), int'(code[15:8])) == 0)
          fail($sformatf("error log of job %0h: detail %0d address %h, model %0d %h", j.job_id,
                         code[15:8], a, j.detail, j.addr));
        expect_eq("error log reserved bits", {code[31:18], hi[31:8]}, 0);
      end
      reg_write(RegErrlogPop, 0);
      reg_read(RegErrlogStat, stat);
    end
    if (log_queue.size() != 0) fail($sformatf("%0d error log entries missing", log_queue.size()));
    log_queue.delete();
    reg_expect(RegErrlogCode, 0);
    reg_expect(RegErrlogJob, 0);
    reg_expect(RegErrlogAddrLo, 0);
    reg_expect(RegErrlogAddrHi, 0);
  endtask

  task automatic check_irq();
    reg_expect(RegIrqStatus, irq_expect);
    reg_expect(RegJobsDone, jobs_done);
    reg_expect(RegJobsFailed, jobs_failed);
    if (irq !== (irq_expect != 0)) fail($sformatf("irq %b with IRQ_STATUS %h", irq, irq_expect));
    reg_write(RegIrqStatus, 32'hf);
    irq_expect = 0;
    u_clkrst.wait_cycles(2);
    reg_expect(RegIrqStatus, 0);
    if (irq !== 1'b0) fail("irq high after IRQ_STATUS was cleared");
  endtask

  // A batch ends with every check of its jobs, the error log and the interrupt bits. One process
  // runs these checks for every caller.
  bit              batch_pending = 0;
  longint unsigned batch_limit;
  event            batch_kick;
  event            batch_done;

  initial
    forever begin
      while (!batch_pending) @(batch_kick);
      finish_jobs(batch_limit);
      drain_errlog();
      check_irq();
      reg_expect(RegStat, 0, 32'h3);
      batch_pending = 0;
      ->batch_done;
    end

  task automatic close_batch(input longint unsigned limit = 2_000_000);
    batch_limit = limit;
    batch_pending = 1;
    ->batch_kick;
    while (batch_pending) @(batch_done);
  endtask

  // Healthy random job of moderate size.
  function automatic kt_tb_job random_job(input int unsigned max_rbs);
    int unsigned antennas = 16 << $urandom_range(0, 2);
    int unsigned layers = $urandom_range(1, antennas < 16 ? antennas : 16);
    return new_job(antennas, layers, $urandom_range(1, max_rbs), -1, real'($urandom_range(0, 20)));
  endfunction

  // Long jobs set the watchdog from the sum of their bounds.
  task automatic arm_watchdog(input longint unsigned extra);
    longint unsigned total = cycle + 200_000 + extra;
    foreach (jobs[i])
      if (!jobs[i].checked)
        total += cycle_bound(jobs[i].antennas, jobs[i].layers, jobs[i].subcarriers(), lanes > 0 ? lanes : 1,
                             read_latency, write_latency, $countones(jobs[i].dfts), jobs[i].mode,
                             jobs[i].word[0][15:14]) + jobs[i].extra_cycles;
    u_clkrst.set_watchdog(total);
  endtask

`include "kt_tb_tests.svh"
`include "kt_tb_tests_jobpath.svh"
`include "kt_tb_tests_dfts.svh"
`include "kt_tb_tests_prec.svh"
`include "kt_tb_tests_faults.svh"
`include "kt_tb_tests_abort.svh"
`include "kt_tb_tests_late.svh"
`include "kt_tb_tests_reset.svh"
`include "kt_tb_tests_queue.svh"

  // TEST PROCESSES
  // Tests run in processes of their own, one per test or per group, because Verilator compiles
  // every process into one C++ function and a single process holding all tests took most of the
  // build time. A process registers at time zero, waits for the start and ends whether or not
  // it ran the test.
  //
  // Every process seeds its own random generator from +seed, since the four-state simulator
  // gives each process a generator of its own. All of them have seeded before the test draws its
  // first number, so that a simulator with one shared generator gives the same stream.
  int unsigned test_seed = 1;
  bit          test_go = 0;
  bit          test_found = 0;
  int unsigned test_processes = 0;
  int unsigned processes_seeded = 0;
  int unsigned processes_ended = 0;

  task automatic enter_test_process();
    test_processes++;
    wait (test_go);
    void'($urandom(test_seed));
    processes_seeded++;
    wait (processes_seeded == test_processes);
  endtask

  function automatic bit test_is(input string name);
    if (test_name == name) test_found = 1;
    return test_name == name;
  endfunction

  function automatic void leave_test_process(input bit found = 0);
    test_found |= found;
    processes_ended++;
  endfunction

  initial begin
    bit found;
    enter_test_process();
    run_dfts_test(test_name, found);
    leave_test_process(found);
  end

  initial begin
    bit found;
    enter_test_process();
    run_precoder_test(test_name, found);
    leave_test_process(found);
  end

  // MAIN
  initial begin
    if ($value$plusargs("seed=%d", test_seed)) void'($urandom(test_seed));
    void'($value$plusargs("test=%s", test_name));
    $display("[tb] test %s seed %0d", test_name, test_seed);
`ifdef KT_TB_NETLIST
    $display("[tb] netlist build: ports only, without the RE monitor and the bound checkers");
`endif
    if ($test$plusargs("minimal_build") && (KT_HAS_IDFT || KT_HAS_PRECODER))
      fail("+minimal_build given to a testbench of the default build");
    kt_model_reset();
    registry_clear();
    u_clkrst.reset(16);
    @(posedge clk);
    test_go = 1;
    wait (processes_ended == test_processes);
    if (!test_found) $fatal(1, "[tb] unknown test %s", test_name);
    u_clkrst.wait_cycles(50);
    final_sweep();
    if (re_errors != 0) fail($sformatf("%0d equalized-symbol mismatches on the monitor", re_errors));
    if (bound_checked != 0 || bound_errors != 0) begin
      $display("[tb] bound monitor: %0d REs of stepped subcarriers, %0d outside the bound, worst %0.3f of it",
               bound_checked, bound_errors, bound_worst);
      $display("[tb] bound monitor: %0.3f of a fixed term 2^-11 U ||x|| + 2^-12 sqrt(U) in its place",
               bound_worst_fixed);
    end
    if (bound_errors != 0) fail($sformatf("%0d REs outside the error bound of their step", bound_errors));
    if (steps_checked != 0 || step_errors != 0)
      $display("[tb] step monitor: %0d step responses, %0d decisions unlike the model", steps_checked, step_errors);
    if (step_errors != 0) fail($sformatf("%0d step decisions unlike the model", step_errors));
    if (errors != 0) $fatal(1, "[tb] %s FAILED with %0d errors", test_name, errors);
    $display("[tb] %s PASSED at cycle %0d", test_name, cycle);
    $finish;
  end
endmodule
