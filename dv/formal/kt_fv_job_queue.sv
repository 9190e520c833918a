// Formal harness for kt_job_queue with a DMA, register block and packer that keep their rules.
module kt_fv_job_queue
  import kt_pkg::*;
#(
    parameter bit RingFixed = 1'b1,  // RING_SIZE never changes after reset
    parameter int Reach = 0,  // state that a reach run shows to be reachable, 0 for none
    parameter bit Inductive = 1'b0  // only the properties that the unbounded run proves
) (
    input logic clk,
    input logic rst_n,

    // software
    input logic        enable,
    input logic        halt_clear,
    input logic [12:0] ring_size_in,
    input logic        prod_bump,  // software adds one descriptor
    input logic [KtRingIdxW-1:0] prod_write,  // PROD_IDX written with RING_SIZE

    // descriptor reads
    input logic                  desc_req_ready,
    input logic                  rsp_valid,
    input kt_rd_route_t          rsp_route,

    // error sources, channel, samples, writes and ingress
    input logic     [3:0]             err_valid,
    input logic     [3:0][KtTagW-1:0] err_tag,
    input kt_code_e [3:0]             err_code,
    input logic     [3:0]             err_fatal,

    // packer and pipeline
    input logic                    fetch_ready,
    input logic                    pack_ready,
    input logic                    done_valid,
    input logic       [KtTagW-1:0] done_tag,
    input kt_code_e                done_code,
    input logic                    done_status_failed,
    input logic       [KtTags-1:0] pipe_busy
);

  localparam logic [1:0] StateReady = 2'd2;
  localparam logic [1:0] StateRun = 2'd3;

  // INTERFACES
  kt_regs_if regs ();
  kt_rd_if #(.DataW(KtChnDataW)) desc_rd ();
  kt_ctx_if ctx ();
  kt_job_if fetch_job ();
  kt_job_if pack_job ();
  kt_err_if err_chn ();
  kt_err_if err_smp ();
  kt_err_if err_wr ();
  kt_err_if err_ingress ();
  kt_done_if done ();

  logic [12:0] ring_size;
  logic [KtRingIdxW-1:0] prod_idx;
  logic [3:0] err_ready;

  assign regs.enable = enable;
  assign regs.halt_clear = halt_clear;
  assign regs.ring_base = '0;
  assign regs.ring_size = ring_size;
  assign regs.prod_idx = prod_idx;
  assign regs.timeout = 24'd1;

  assign desc_rd.req_ready = desc_req_ready;
  assign desc_rd.rsp_valid = rsp_valid;
  assign desc_rd.rsp_data = '0;
  assign desc_rd.rsp_route = rsp_route;

  assign fetch_job.ready = fetch_ready;
  assign pack_job.ready = pack_ready;

  assign err_chn.valid = err_valid[0];
  assign err_chn.tag = err_tag[0];
  assign err_chn.code = err_code[0];
  assign err_chn.detail = '0;
  assign err_chn.addr = '0;
  assign err_chn.fatal = err_fatal[0];
  assign err_smp.valid = err_valid[1];
  assign err_smp.tag = err_tag[1];
  assign err_smp.code = err_code[1];
  assign err_smp.detail = '0;
  assign err_smp.addr = '0;
  assign err_smp.fatal = err_fatal[1];
  assign err_wr.valid = err_valid[2];
  assign err_wr.tag = err_tag[2];
  assign err_wr.code = err_code[2];
  assign err_wr.detail = '0;
  assign err_wr.addr = '0;
  assign err_wr.fatal = err_fatal[2];
  assign err_ingress.valid = err_valid[3];
  assign err_ingress.tag = err_tag[3];
  assign err_ingress.code = err_code[3];
  assign err_ingress.detail = '0;
  assign err_ingress.addr = '0;
  assign err_ingress.fatal = err_fatal[3];
  assign err_ready = {err_ingress.ready, err_wr.ready, err_smp.ready, err_chn.ready};

  assign done.valid = done_valid;
  assign done.tag = done_tag;
  assign done.code = done_code;
  assign done.detail = '0;
  assign done.status_failed = done_status_failed;
  assign done.status_detail = '0;

  kt_job_queue u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (regs),
      .desc_rd    (desc_rd),
      .ctx        (ctx),
      .fetch_job  (fetch_job),
      .pack_job   (pack_job),
      .err_chn    (err_chn),
      .err_smp    (err_smp),
      .err_wr     (err_wr),
      .err_ingress(err_ingress),
      .done       (done),
      .pipe_busy  (pipe_busy)
  );

  // INTERNAL STATE
  logic [KtTags-1:0][1:0] state;
  logic [KtTagW-1:0] free_ptr;
  logic [KtTagW-1:0] alloc_ptr;
  logic [KtRingIdxW-1:0] fetch_idx;
  logic [KtRingIdxW-1:0] cons_idx;
  logic check_done;
  logic desc_err;

  assign state = u_dut.state_q;
  assign free_ptr = u_dut.free_ptr_q;
  assign alloc_ptr = u_dut.alloc_ptr_q;
  assign fetch_idx = u_dut.fetch_idx_q;
  assign cons_idx = regs.cons_idx;
  assign check_done = u_dut.check_done;
  assign desc_err = u_dut.desc_err;

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  function automatic logic [KtRingIdxW-1:0] ring_next(input logic [KtRingIdxW-1:0] index);
    return ({1'b0, index} + 13'd1 == ring_size) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [12:0] ring_distance(input logic [KtRingIdxW-1:0] from,
                                                input logic [KtRingIdxW-1:0] to);
    return (to >= from) ? {1'b0, to} - {1'b0, from} : {1'b0, to} + ring_size - {1'b0, from};
  endfunction

  // DESCRIPTOR CHECK
  // The runs replace the check pipeline by a cut point, so its result is free and may come one
  // to three cycles after its input, one result per input. The real pipeline takes exactly three
  // cycles and lies inside this, and a free early code covers every descriptor, so beats carry
  // zero data and error events carry no detail or address.
  logic check_pending;
  logic [1:0] check_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
      check_age <= '0;
    end else if (u_dut.u_desc_check.in_valid) begin
      check_pending <= 1'b1;
      check_age <= 2'd1;
    end else if (check_done) begin
      check_pending <= 1'b0;
    end else if (check_pending) begin
      check_age <= check_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (check_done) assume (check_pending);
      if (check_pending && check_age == 2'd3) assume (check_done);
    end
  end

  // RING SIZE
  // Changes follow the register block, which takes a write only while disabled and idle.
  // Sizes are limited to 2 to 8 and 4096. Within the depth of the bounded runs at most five
  // descriptors are fetched, so there a ring of 9 to 4095 entries behaves as one of 8. The
  // unbounded run does not converge in ten minutes with every size, so its proof holds for
  // these sizes only.
  logic size_writable;

  assign size_writable = !enable && !regs.busy;

  always_ff @(posedge clk) ring_size <= ring_size_in;

  always_comb begin
    assume ((ring_size_in >= 13'd2 && ring_size_in <= 13'd8) || ring_size_in == 13'd4096);
    if (started && (RingFixed || !size_writable)) assume (ring_size_in == ring_size);
  end

  // PRODUCER INDEX
  // Software adds descriptors one at a time and keeps at most RING_SIZE - 1 in the ring.
  logic size_change;

  assign size_change = started && ring_size_in != ring_size;
  assign regs.ring_reset = size_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_idx <= '0;
    end else if (size_change) begin
      prod_idx <= '0;
    end else if (prod_bump && ring_next(prod_idx) != cons_idx) begin
      prod_idx <= ring_next(prod_idx);
    end
  end

  always_comb begin
    if (size_change) assume ({1'b0, prod_write} < ring_size_in);
  end

  // DESCRIPTOR READ
  // The DMA returns beats 0 and 1 of the accepted request once each, and none after reporting its error.
  logic desc_pending;
  logic [KtTagW-1:0] desc_tag;
  logic [1:0] desc_beats;
  logic desc_beat;
  logic desc_err_raised;

  assign desc_beat = rsp_valid && rsp_route.dst == KT_DST_DESC;
  assign desc_err_raised = err_valid[0] && !err_fatal[0] && desc_pending && err_tag[0] == desc_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_pending <= 1'b0;
      desc_beats <= '0;
    end else if (desc_rd.req_valid && desc_req_ready) begin
      desc_pending <= 1'b1;
      desc_beats <= '0;
      desc_tag <= desc_rd.req_route.tag;
    end else if (desc_err) begin
      desc_pending <= 1'b0;
    end else if (desc_beat) begin
      desc_beats[rsp_route.beat[0]] <= 1'b1;
      if (desc_beats[!rsp_route.beat[0]]) desc_pending <= 1'b0;
    end
  end

  always_comb begin
    if (desc_beat) begin
      assume (desc_pending && !desc_err_raised && rsp_route.tag == desc_tag);
      assume (rsp_route.beat[5:1] == '0 && !desc_beats[rsp_route.beat[0]]);
    end
  end

  // STARTED JOBS AS THE PACKER SEES THEM
  logic [KtTags-1:0][KtTagW-1:0] started_tags;
  logic [KtTagW-1:0] started_head;
  logic [2:0] started_count;
  logic [KtTags-1:0] running;
  logic [KtTags-1:0] fetch_started;  // tile fetch took the start, or the job has no data
  logic pack_start;
  logic fetch_start;

  assign pack_start  = pack_job.valid && pack_ready;
  assign fetch_start = fetch_job.valid && fetch_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_head <= '0;
      started_count <= '0;
      running <= '0;
      fetch_started <= '0;
    end else begin
      if (pack_start) begin
        started_tags[started_head+started_count[1:0]] <= pack_job.tag;
        running[pack_job.tag] <= 1'b1;
        if (pack_job.no_data) fetch_started[pack_job.tag] <= 1'b1;
      end
      if (fetch_start) fetch_started[fetch_job.tag] <= 1'b1;
      if (done_valid) begin
        started_head <= started_head + 1'b1;
        running[done_tag] <= 1'b0;
        fetch_started[done_tag] <= 1'b0;
      end
      started_count <= started_count + 3'(pack_start) - 3'(done_valid);
    end
  end

  // The packer completes its jobs in start order, after tile fetch has taken a job with data
  // and once the pipeline holds no token of the job.
  always_comb begin
    if (done_valid) begin
      assume (started_count != '0 && done_tag == started_tags[started_head]);
      assume (fetch_started[done_tag] && !pipe_busy[done_tag]);
    end
    assume ((pipe_busy & ~running) == '0);
  end

  // ERROR SOURCES
  // A refused event is held, and an event other than a fatal one names a running job
  // or, on the channel port, the descriptor read still in progress.
  logic [3:0] err_stalled;
  logic [3:0][KtTagW+8:0] err_held;

  always_ff @(posedge clk) begin
    for (int src = 0; src < 4; src++) begin
      err_stalled[src] <= rst_n && err_valid[src] && !err_ready[src];
      err_held[src] <= {err_tag[src], err_code[src], err_fatal[src]};
    end
  end

  always_comb begin
    for (int src = 0; src < 4; src++) begin
      if (err_stalled[src]) begin
        assume (err_valid[src] && {err_tag[src], err_code[src], err_fatal[src]} == err_held[src]);
      end
      if (err_valid[src] && !err_fatal[src]) begin
        assume (running[err_tag[src]] || (src == 0 && desc_pending && err_tag[src] == desc_tag));
      end
    end
  end

  // CONTEXTS IN USE
  logic [2:0] checked_count;

  always_comb begin
    checked_count = '0;
    for (int tag = 0; tag < KtTags; tag++) begin
      checked_count += 3'(state[tag] == StateReady || state[tag] == StateRun);
    end
  end

  // OFFERED STARTS
  // An offer that is not taken stays for the next cycle, unless the queue halts and withdraws it.
  logic              pack_offered;
  logic              fetch_offered;
  logic [KtTagW-1:0] pack_offered_tag;
  logic [KtTagW-1:0] fetch_offered_tag;

  always_ff @(posedge clk) begin
    pack_offered <= rst_n && pack_job.valid && !pack_ready;
    fetch_offered <= rst_n && fetch_job.valid && !fetch_ready;
    pack_offered_tag <= pack_job.tag;
    fetch_offered_tag <= fetch_job.tag;
  end

  // PROPERTIES
  // A reach run checks its reach assertion alone, so its counterexample shows that state.
  always_comb begin
    if (rst_n && Reach == 0) begin
      a_fetch_not_running : assert (!desc_rd.req_valid || !running[desc_rd.req_route.tag]);
      a_fill_not_running : assert (!check_done || !running[alloc_ptr]);
      a_start_not_running : assert (!pack_job.valid || !running[pack_job.tag]);
      a_cons_in_ring : assert ({1'b0, cons_idx} < ring_size);
      a_pack_held : assert (!pack_offered || (pack_job.valid && pack_job.tag == pack_offered_tag) ||
                            (ctx.halted && !pack_job.valid));
      a_fetch_held : assert (!fetch_offered || (fetch_job.valid && fetch_job.tag == fetch_offered_tag) ||
                             (ctx.halted && !fetch_job.valid));
    end
    if (rst_n && RingFixed && Reach == 0) begin
      a_fetch_in_ring : assert ({1'b0, fetch_idx} < ring_size);
    end
  end

  // These need more than the unbounded run finds on its own, so they are checked to the depth only.
  always_comb begin
    if (rst_n && !Inductive && Reach == 0) begin
      a_done_in_ring_order : assert (!done_valid || done_tag == free_ptr);
      a_done_of_running_job : assert (!done_valid || state[done_tag] == StateRun);
      a_started_at_most_four : assert (started_count <= 3'd4);
    end
    if (rst_n && RingFixed && !Inductive && Reach == 0) begin
      a_fetched_ahead : assert (ring_distance(cons_idx, fetch_idx) == 13'(checked_count));
    end
  end

  // REACH
  logic [3:0] fills;

  always_ff @(posedge clk) begin
    if (!rst_n) fills <= '0;
    else if (check_done && fills != '1) fills <= fills + 1'b1;
  end

  // A reach run asserts that its state never occurs and is expected to fail.
  always_comb begin
    if (rst_n) begin
      if (Reach == 1) r_context_reused : assert (!(check_done && fills == 4'd4));
      if (Reach == 2) r_four_contexts : assert (checked_count != 3'd4);
      if (Reach == 3) r_done_wraps : assert (!(done_valid && done_tag == 2'd3));
      if (Reach == 4) r_desc_error : assert (!desc_err);
      if (Reach == 5) r_abort : assert (ctx.abort == '0);
    end
  end

endmodule
