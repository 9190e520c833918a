// Descriptor fetch, context table, job order and completion.
module kt_job_queue
  import kt_pkg::*;
#(
    parameter bit HasIdft     = 1'b0,
    parameter bit HasPrecoder = 1'b0
) (
    input logic clk,
    input logic rst_n,

          kt_regs_if.queue              regs,
          kt_rd_if.client               desc_rd,
          kt_ctx_if.owner               ctx,
          kt_job_if.src                 fetch_job,
          kt_job_if.src                 pack_job,
          kt_err_if.dst                 err_chn,
          kt_err_if.dst                 err_smp,
          kt_err_if.dst                 err_wr,
          kt_err_if.dst                 err_ingress,
          kt_done_if.dst                done,
    input logic            [KtTags-1:0] pipe_busy
);

  localparam int DescWords = 32;
  localparam int DescBeats = 2;
  localparam int Sources = 4;
  localparam int LogDepth = 4;
  // The read manager delivers the last descriptor beat two edges after it takes RLAST, and the
  // count leads by one more edge, so that the packer takes it over without an adder.
  localparam logic [31:0] ArrivalCycles = 32'd4;

  typedef enum logic [1:0] {
    CtxFree,
    CtxFetch,  // descriptor read or checks in progress
    CtxReady,  // checked, waiting for its start
    CtxRun
  } ctx_state_e;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchIssue,
    FetchWait,
    FetchCheck
  } fetch_state_e;

  typedef struct packed {
    kt_code_e           code;
    logic [7:0]         detail;
    logic [KtTagW-1:0]  tag;
    logic [31:0]        job_id;
    logic [KtAddrW-1:0] addr;
  } log_entry_t;

  // STATE
  ctx_state_e   [    KtTags-1:0]       state_q;
  kt_ctx_t      [    KtTags-1:0]       ctx_q;
  kt_job_err_t  [    KtTags-1:0]       err_q;
  logic         [    KtTags-1:0]       abort_q;
  logic         [    KtTags-1:0][31:0] cycles_q;  // since the descriptor's arrival, saturating
  logic         [    KtTagW-1:0]       alloc_ptr_q;  // next context to fill
  logic         [    KtTagW-1:0]       start_ptr_q;  // next context to start
  logic         [    KtTagW-1:0]       free_ptr_q;  // oldest context
  logic         [KtRingIdxW-1:0]       fetch_idx_q;
  logic         [KtRingIdxW-1:0]       cons_idx_q;
  logic                                halted_q;
  fetch_state_e                        fetch_state_q;
  logic         [ DescWords-1:0][31:0] desc_words_q;
  logic         [ DescBeats-1:0]       desc_beats_q;
  logic                                pack_sent_q;
  logic                                fetch_sent_q;

  // RING INDEX ARITHMETIC
  function automatic logic [KtRingIdxW-1:0] ring_next(input logic [KtRingIdxW-1:0] index);
    logic [12:0] bumped;
    bumped = {1'b0, index} + 13'd1;
    return (bumped == regs.ring_size) ? '0 : bumped[KtRingIdxW-1:0];
  endfunction

  // DESCRIPTOR FETCH
  logic desc_err;  // fetch error reported for the context being filled
  logic check_done;
  kt_ctx_t checked_ctx;
  logic fetch_can_start;

  assign fetch_can_start = regs.enable && !halted_q && (fetch_idx_q != regs.prod_idx) &&
      (state_q[alloc_ptr_q] == CtxFree);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_q <= FetchIdle;
      desc_beats_q  <= '0;
    end else begin
      unique case (fetch_state_q)
        FetchIdle: if (fetch_can_start) fetch_state_q <= FetchIssue;
        FetchIssue: if (desc_rd.req_ready) fetch_state_q <= FetchWait;
        FetchWait: begin
          if (desc_err) begin
            fetch_state_q <= FetchIdle;
          end else if (&desc_beats_q) begin
            fetch_state_q <= FetchCheck;
          end
        end
        FetchCheck: if (check_done) fetch_state_q <= FetchIdle;
        default: fetch_state_q <= FetchIdle;
      endcase

      if (fetch_state_q == FetchIssue) begin
        desc_beats_q <= '0;
      end else if (desc_rd.rsp_valid && (desc_rd.rsp_route.dst == KT_DST_DESC)) begin
        desc_beats_q[desc_rd.rsp_route.beat[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_rd.rsp_valid && (desc_rd.rsp_route.dst == KT_DST_DESC)) begin
      desc_words_q[16*desc_rd.rsp_route.beat[0]+:16] <= desc_rd.rsp_data;
    end
  end

  assign desc_rd.req_valid = (fetch_state_q == FetchIssue);
  assign desc_rd.req_addr = {
    regs.ring_base + {{(KtAddrW - 8 - KtRingIdxW) {1'b0}}, fetch_idx_q}, 8'h00
  };
  assign desc_rd.req_beats = KtBeatsW'(DescBeats);
  assign desc_rd.req_route = '{
          tag: alloc_ptr_q,
          dst: KT_DST_DESC,
          tile: '0,
          row: '0,
          beat: '0
      };

  kt_desc_check #(
      .DescWords  (DescWords),
      .HasIdft    (HasIdft),
      .HasPrecoder(HasPrecoder),
      .HasAdaptive(1'b1),
      .HasApprox  (1'b1)
  ) u_desc_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     ((fetch_state_q == FetchWait) && (&desc_beats_q) && !desc_err),
      .in_words     (desc_words_q),
      .in_ring_index(fetch_idx_q),
      .out_valid    (check_done),
      .out_ctx      (checked_ctx)
  );

  // ERROR EVENTS
  logic     [Sources-1:0]              src_valid;
  logic     [Sources-1:0][ KtTagW-1:0] src_tag;
  kt_code_e [Sources-1:0]              src_code;
  logic     [Sources-1:0][        7:0] src_detail;
  logic     [Sources-1:0][KtAddrW-1:0] src_addr;
  logic     [Sources-1:0]              src_fatal;
  logic     [Sources-1:0]              src_logs;  // event needs an error log entry
  logic     [Sources-1:0]              src_take;

  assign src_valid = {err_ingress.valid, err_wr.valid, err_smp.valid, err_chn.valid};
  assign src_tag = {err_ingress.tag, err_wr.tag, err_smp.tag, err_chn.tag};
  assign src_code = {err_ingress.code, err_wr.code, err_smp.code, err_chn.code};
  assign src_detail = {err_ingress.detail, err_wr.detail, err_smp.detail, err_chn.detail};
  assign src_addr = {err_ingress.addr, err_wr.addr, err_smp.addr, err_chn.addr};
  assign src_fatal = {err_ingress.fatal, err_wr.fatal, err_smp.fatal, err_chn.fatal};

  logic [Sources-1:0] src_aborts;
  always_comb begin
    for (int src = 0; src < Sources; src++) begin
      src_aborts[src] = !src_fatal[src] &&
          ((src_code[src] == KT_CODE_ABORTED) || (src_code[src] == KT_CODE_SEQUENCE_ERROR));
    end
  end

  // a fatal event or a failed descriptor fetch adds a log entry, at most one per cycle
  logic log_slot_free;
  logic done_logs;

  always_comb begin
    logic granted;
    granted = !log_slot_free;
    for (int src = 0; src < Sources; src++) begin
      src_logs[src] = src_fatal[src] || (state_q[src_tag[src]] == CtxFetch);
      src_take[src] = src_valid[src] && (!src_logs[src] || !granted);
      if (src_valid[src] && src_logs[src] && !granted) granted = 1'b1;
    end
  end

  assign err_chn.ready = src_take[0];
  assign err_smp.ready = src_take[1];
  assign err_wr.ready = src_take[2];
  assign err_ingress.ready = src_take[3];

  // ARRIVAL COUNT
  logic desc_arrival;

  assign desc_arrival = desc_rd.rsp_valid && (desc_rd.rsp_route.dst == KT_DST_DESC) &&
      (&(desc_beats_q | (DescBeats'(1) << desc_rd.rsp_route.beat[0])));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else begin
      for (int tag = 0; tag < KtTags; tag++) begin
        if (desc_arrival && (alloc_ptr_q == KtTagW'(tag))) begin
          cycles_q[tag] <= ArrivalCycles;
        end else if (!(&cycles_q[tag])) begin
          cycles_q[tag] <= cycles_q[tag] + 1'b1;
        end
      end
    end
  end

  assign desc_err = src_take[0] && !src_fatal[0] && (src_tag[0] == alloc_ptr_q) &&
      (state_q[alloc_ptr_q] == CtxFetch);

  // JOB STARTS
  logic start_pending;
  logic start_no_data;

  assign start_pending = (state_q[start_ptr_q] == CtxReady) && !halted_q;
  assign start_no_data = (ctx_q[start_ptr_q].early_code != KT_CODE_OK);

  assign pack_job.valid = start_pending && !pack_sent_q;
  assign pack_job.tag = start_ptr_q;
  assign pack_job.no_data = start_no_data;
  assign pack_job.cycles = cycles_q[start_ptr_q];
  assign fetch_job.valid = start_pending && !start_no_data && !fetch_sent_q;
  assign fetch_job.tag = start_ptr_q;
  assign fetch_job.no_data = 1'b0;
  assign fetch_job.cycles = '0;

  logic pack_done_now;
  logic fetch_done_now;
  logic start_complete;

  assign pack_done_now  = pack_sent_q || pack_job.ready;
  assign fetch_done_now = start_no_data || fetch_sent_q || fetch_job.ready;
  assign start_complete = start_pending && pack_done_now && fetch_done_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_sent_q  <= 1'b0;
      fetch_sent_q <= 1'b0;
    end else if (start_complete) begin
      pack_sent_q  <= 1'b0;
      fetch_sent_q <= 1'b0;
    end else begin
      if (pack_job.valid && pack_job.ready) pack_sent_q <= 1'b1;
      if (fetch_job.valid && fetch_job.ready) fetch_sent_q <= 1'b1;
    end
  end

  // CONTEXT TABLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {KtTags{CtxFree}};
      err_q <= '0;
      abort_q <= '0;
      alloc_ptr_q <= '0;
      start_ptr_q <= '0;
      free_ptr_q <= '0;
      fetch_idx_q <= '0;
      cons_idx_q <= '0;
    end else begin
      if ((fetch_state_q == FetchIdle) && fetch_can_start) begin
        state_q[alloc_ptr_q] <= CtxFetch;
      end
      if (desc_err) begin
        state_q[alloc_ptr_q] <= CtxFree;
      end
      if (check_done) begin
        state_q[alloc_ptr_q] <= CtxReady;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        fetch_idx_q <= ring_next(fetch_idx_q);
      end
      if (start_complete) begin
        state_q[start_ptr_q] <= CtxRun;
        start_ptr_q <= start_ptr_q + 1'b1;
      end

      // the first aborting error of a running job wins over any write error before it
      for (int src = 0; src < Sources; src++) begin
        if (src_take[src] && !src_fatal[src] && (state_q[src_tag[src]] == CtxRun) &&
            (!err_q[src_tag[src]].valid || (src_aborts[src] && !abort_q[src_tag[src]]))) begin
          err_q[src_tag[src]] <= '{
              valid: 1'b1,
              code: src_code[src],
              detail: src_detail[src],
              addr: src_addr[src]
          };
          if (src_aborts[src]) abort_q[src_tag[src]] <= 1'b1;
        end
      end

      // a resized ring starts at index 0, and the block is idle whenever the size changes
      if (regs.ring_reset) begin
        fetch_idx_q <= '0;
        cons_idx_q  <= '0;
      end

      if (done.valid) begin
        state_q[done.tag] <= CtxFree;
        err_q[done.tag] <= '0;
        abort_q[done.tag] <= 1'b0;
        free_ptr_q <= free_ptr_q + 1'b1;
        cons_idx_q <= ring_next(cons_idx_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_done) ctx_q[alloc_ptr_q] <= checked_ctx;
  end

  // HALT
  logic any_fatal;
  assign any_fatal = |(src_take & src_fatal) || desc_err || (done.valid && done.status_failed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (any_fatal) begin
      halted_q <= 1'b1;
    end else if (regs.halt_clear) begin
      halted_q <= 1'b0;
    end
  end

  // ERROR LOG ENTRIES
  // A job end and a fatal event can meet in one cycle, so entries wait in a short queue.
  log_entry_t                          done_entry;
  log_entry_t                          event_entry;
  log_entry_t                          log_in;
  logic                                log_in_valid;
  logic                                event_logs;
  logic                                log_in_ready;
  log_entry_t                          log_out;
  logic                                log_out_valid;
  logic       [$clog2(LogDepth+1)-1:0] log_count;

  always_comb begin
    done_entry = '{
        code: done.code,
        detail: done.detail,
        tag: done.tag,
        job_id: ctx_q[done.tag].job_id,
        addr: err_q[done.tag].valid ? err_q[done.tag].addr : '0
    };
    if (done.status_failed) begin
      done_entry.code   = KT_CODE_WRITE_ERROR;
      done_entry.detail = done.status_detail;
      done_entry.addr   = ctx_q[done.tag].status_addr;
    end
  end

  always_comb begin
    event_logs  = 1'b0;
    event_entry = '0;
    for (int src = Sources - 1; src >= 0; src--) begin
      if (src_take[src] && src_logs[src]) begin
        event_logs = 1'b1;
        event_entry = '{
            code: src_fatal[src] ? src_code[src] : KT_CODE_DESC_READ_ERROR,
            detail: src_detail[src],
            tag: src_tag[src],
            job_id: '0,
            addr: src_addr[src]
        };
      end
    end
  end

  assign done_logs = done.valid && ((done.code != KT_CODE_OK) || done.status_failed);
  assign log_in_valid = done_logs || event_logs;
  assign log_in = done_logs ? done_entry : event_entry;

  // room for a job end is kept in reserve, because done has no ready
  assign log_slot_free = !done_logs && (int'(log_count) < LogDepth - 1);

  kt_fifo #(
      .WIDTH($bits(log_entry_t)),
      .DEPTH(LogDepth)
  ) u_log_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_ready (log_in_ready),
      .in_data  (log_in),
      .out_valid(log_out_valid),
      .out_ready(1'b1),
      .out_data (log_out),
      .count    (log_count)
  );

  assign regs.log_valid = log_out_valid;
  assign regs.log_code = log_out.code;
  assign regs.log_detail = log_out.detail;
  assign regs.log_tag = log_out.tag;
  assign regs.log_job_id = log_out.job_id;
  assign regs.log_addr = log_out.addr;

  // REGISTER STATE AND EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ev_done <= 1'b0;
      regs.ev_job_error <= 1'b0;
      regs.ev_fatal <= 1'b0;
    end else begin
      regs.ev_done <= done.valid && !done.status_failed;
      regs.ev_job_error <= done.valid && !done.status_failed && (done.code != KT_CODE_OK);
      regs.ev_fatal <= any_fatal;
    end
  end

  assign regs.cons_idx = cons_idx_q;
  assign regs.busy = (state_q != {KtTags{CtxFree}});
  assign regs.halted = halted_q;

  // CONTEXT OUTPUTS
  always_comb begin
    for (int tag = 0; tag < KtTags; tag++) begin
      ctx.valid[tag] = (state_q[tag] == CtxReady) || (state_q[tag] == CtxRun);
    end
  end

  assign ctx.ctx = ctx_q;
  assign ctx.abort = abort_q;
  assign ctx.err = err_q;
  assign ctx.halted = halted_q;

  // the packer's done order is the ring order, kept by the free pointer
  logic unused_order;
  assign unused_order = ^{free_ptr_q, log_in_ready, pipe_busy, desc_rd.rsp_route.tile, desc_rd.rsp_route.row,
      desc_rd.rsp_route.beat[5:1], desc_rd.rsp_route.tag};

endmodule
