// Output packer: LLR gather and write, fault map, status record and write ordering.
module kt_pack
  import kt_pkg::*;
  import kt_pack_pkg::*;
#(
    parameter bit HasIdft     = 1'b1,
    parameter bit HasPrecoder = 1'b1
) (
    input logic clk,
    input logic rst_n,

          kt_ctx_if.user                 ctx,
          kt_job_if.dst                  job,
          kt_llr_if.dst                  llr,
          kt_stat_if.dst                 stat,
          kt_prec_if.dst                 prec,
          kt_dfts_if.packer              dfts,
          kt_wr_if.client                wr,
          kt_done_if.src                 done,
    input logic             [KtTags-1:0] pipe_busy
);

  localparam int Jobs = KtTags;
  localparam int JobPtrW = KtTagW + 1;
  localparam int Halves = 2;
  localparam int Lanes = KtLanesPerBeat;
  localparam int OrderDepth = 4;
  localparam int OutstandingW = 8;
  localparam int StatusBeats = KtStatusBytes / (KtWrDataW / 8);
  localparam int WordsPerBeat = KtWrDataW / 32;

  // the job's DFT-s-OFDM and precoder flags are registered as it arrives
  typedef struct packed {
    logic [KtTagW-1:0] tag;
    logic              no_data;
    logic              dfts;
    logic              precoder;
  } job_t;

  typedef enum logic [1:0] {
    StCollect,
    StWait,
    StDone
  } status_state_e;

  // where the data beats of a request come from
  typedef enum logic [2:0] {
    SrcDrain,
    SrcFault,
    SrcStatus,
    SrcPrec,
    SrcPass
  } source_e;

  // JOB RING
  // Every side of the packer walks the jobs in ring order with its own pointer.
  job_t [       Jobs-1:0]       jobs_q;
  logic [       Jobs-1:0][31:0] cycles_q;  // since the job's arrival, saturating
  logic [    JobPtrW-1:0]       job_wr_q;
  logic [    JobPtrW-1:0]       fill_rd_q;
  logic [    JobPtrW-1:0]       stat_rd_q;
  logic [    JobPtrW-1:0]       done_rd_q;
  logic                         fill_next;
  logic                         stat_next;
  logic                         done_next;
  logic                         job_take;

  logic [KtMaxLayers-1:0]       job_dfts_layers;
  logic                         job_dfts;
  logic                         job_precoder;

  assign job.ready = (job_wr_q != {~done_rd_q[KtTagW], done_rd_q[KtTagW-1:0]});
  assign job_dfts_layers = ctx.ctx[job.tag].dfts & kt_layer_mask(ctx.ctx[job.tag].layers);
  assign job_dfts = HasIdft && !job.no_data && (job_dfts_layers != '0);
  assign job_precoder = HasPrecoder && !job.no_data && ctx.ctx[job.tag].precoder_en;
  assign job_take = job.valid && job.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr_q  <= '0;
      fill_rd_q <= '0;
      stat_rd_q <= '0;
      done_rd_q <= '0;
      cycles_q  <= '0;
      jobs_q    <= '0;
    end else begin
      for (int slot = 0; slot < Jobs; slot++) begin
        if (job_take && (job_wr_q[KtTagW-1:0] == KtTagW'(slot))) begin
          cycles_q[slot] <= job.cycles;
        end else if (!(&cycles_q[slot])) begin
          cycles_q[slot] <= cycles_q[slot] + 1'b1;
        end
      end
      if (job_take) begin
        jobs_q[job_wr_q[KtTagW-1:0]] <= '{
            tag: job.tag,
            no_data: job.no_data,
            dfts: job_dfts,
            precoder: job_precoder
        };
        job_wr_q <= job_wr_q + 1'b1;
      end
      if (fill_next) fill_rd_q <= fill_rd_q + 1'b1;
      if (stat_next) stat_rd_q <= stat_rd_q + 1'b1;
      if (done_next) done_rd_q <= done_rd_q + 1'b1;
    end
  end

  job_t fill_job;
  job_t stat_job;
  job_t cur_job;
  logic cur_valid;

  assign fill_job  = jobs_q[fill_rd_q[KtTagW-1:0]];
  assign stat_job  = jobs_q[stat_rd_q[KtTagW-1:0]];
  assign cur_job   = jobs_q[done_rd_q[KtTagW-1:0]];
  assign cur_valid = (done_rd_q != job_wr_q);

  // GATHER FILL
  logic                                              fill_half;
  logic               [Lanes-1:0]                    fill_we;
  logic               [Lanes-1:0][PackBankAddrW-1:0] fill_addr;
  logic               [Lanes-1:0][    PackWordW-1:0] fill_data;
  logic                                              group_push;
  kt_pack_group_t                                    group_new;
  logic                                              group_valid;
  kt_pack_group_t                                    group_head;
  logic                                              group_release;
  logic               [      1:0]                    groups_held;
  logic                                              group_push_ready;

  logic                                              pass_in_valid;
  logic                                              pass_in_ready;
  kt_pack_pass_beat_t                                pass_in_beat;

  kt_pack_fill #(
      .HasIdft(HasIdft)
  ) u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx),
      .llr        (llr),
      .job_valid  (fill_rd_q != job_wr_q),
      .job_tag    (fill_job.tag),
      .job_no_data(fill_job.no_data),
      .job_next   (fill_next),
      .bank_half  (fill_half),
      .bank_we    (fill_we),
      .bank_addr  (fill_addr),
      .bank_data  (fill_data),
      .groups_held(groups_held),
      .group_valid(group_push),
      .group      (group_new),
      .pass_valid (pass_in_valid),
      .pass_ready (pass_in_ready),
      .pass_beat  (pass_in_beat)
  );

  kt_fifo #(
      .WIDTH($bits(kt_pack_group_t)),
      .DEPTH(Halves)
  ) u_group_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_push),
      .in_ready (group_push_ready),
      .in_data  (group_new),
      .out_valid(group_valid),
      .out_ready(group_release),
      .out_data (group_head),
      .count    (groups_held)
  );

  // GATHER BANKS
  // The fill side writes one half while the drain reads the other, so every
  // single-port bank is only written or only read in a cycle.
  logic                                               drain_re;
  logic                                               drain_half;
  logic [PackBankAddrW-1:0]                           drain_addr;
  logic [       Halves-1:0][Lanes-1:0][PackWordW-1:0] bank_rdata;

  for (genvar half = 0; half < Halves; half++) begin : g_half
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      logic bank_write;
      logic bank_read;

      assign bank_write = fill_we[lane] && (fill_half == 1'(half));
      assign bank_read  = drain_re && (drain_half == 1'(half));

      kt_pack_bank u_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? fill_addr[lane] : drain_addr),
          .wdata(fill_data[lane]),
          .rdata(bank_rdata[half][lane])
      );
    end
  end

  // GATHER DRAIN
  logic                    run_valid;
  logic [      KtTagW-1:0] run_tag;
  logic [     KtAddrW-1:0] run_addr;
  logic [    KtBeatsW-1:0] run_beats;
  logic                    run_scratch;
  logic                    run_take;
  logic                    llr_data_valid;
  logic [   KtWrDataW-1:0] llr_data;
  logic [PackGranules-1:0] llr_granules;
  logic                    llr_last;
  logic                    llr_pop;

  kt_pack_drain #(
      .HasIdft(HasIdft)
  ) u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .group_valid  (group_valid),
      .group        (group_head),
      .group_release(group_release),
      .bank_re      (drain_re),
      .bank_half    (drain_half),
      .bank_addr    (drain_addr),
      .bank_rdata   (bank_rdata),
      .run_valid    (run_valid),
      .run_tag      (run_tag),
      .run_addr     (run_addr),
      .run_beats    (run_beats),
      .run_scratch  (run_scratch),
      .run_take     (run_take),
      .data_valid   (llr_data_valid),
      .data         (llr_data),
      .data_granules(llr_granules),
      .data_last    (llr_last),
      .data_pop     (llr_pop)
  );

  // FAULT MAP AND TOTALS
  logic                             line_valid;
  logic [         KtTagW-1:0]       line_tag;
  logic [        KtAddrW-1:0]       line_addr;
  logic [      KtWrDataW-1:0]       line_data;
  logic [PackLineEntries-1:0]       line_entries;
  logic                             line_pop;
  logic                             snap_valid;
  logic [         KtTagW-1:0]       snap_tag;
  logic [               15:0]       snap_flagged;
  logic [               15:0]       snap_clipped;
  logic [               15:0]       snap_loaded;
  logic [               15:0]       snap_failed;
  logic [               15:0]       snap_promoted;
  logic [    KtMaxLayers-1:0][31:0] snap_sinr;
  logic                             snap_final;
  logic                             snap_release;
  logic                             scale_start;

  kt_pack_stat #(
      .HasIdft(HasIdft)
  ) u_stat (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .stat         (stat),
      .job_valid    (stat_rd_q != job_wr_q),
      .job_tag      (stat_job.tag),
      .job_no_data  (stat_job.no_data),
      .job_next     (stat_next),
      .line_valid   (line_valid),
      .line_tag     (line_tag),
      .line_addr    (line_addr),
      .line_data    (line_data),
      .line_entries (line_entries),
      .line_pop     (line_pop),
      .snap_valid   (snap_valid),
      .snap_tag     (snap_tag),
      .snap_flagged (snap_flagged),
      .snap_clipped (snap_clipped),
      .snap_loaded  (snap_loaded),
      .snap_failed  (snap_failed),
      .snap_promoted(snap_promoted),
      .snap_sinr    (snap_sinr),
      .snap_final   (snap_final),
      .snap_release (snap_release),
      .rho_valid    (dfts.sinr_valid),
      .rho_layer    (dfts.sinr_layer),
      .rho_bar      (dfts.sinr_rho),
      .scale_start  (scale_start)
  );

  // TRANSFORM PASS LLRS
  logic                    pass_run_valid;
  logic [      KtTagW-1:0] pass_run_tag;
  logic [     KtAddrW-1:0] pass_run_addr;
  logic [    KtBeatsW-1:0] pass_run_beats;
  logic                    pass_run_take;
  logic                    pass_data_valid;
  logic [   KtWrDataW-1:0] pass_data;
  logic [PackGranules-1:0] pass_granules;
  logic                    pass_data_last;
  logic                    pass_pop;
  logic                    pass_held_valid;
  logic [      KtTagW-1:0] pass_held_tag;
  logic                    pass_last_valid;
  logic [      KtTagW-1:0] pass_last_tag;

  if (HasIdft) begin : g_pass
    kt_pack_pass u_pass (
        .clk          (clk),
        .rst_n        (rst_n),
        .ctx          (ctx),
        .beat_valid   (pass_in_valid),
        .beat_ready   (pass_in_ready),
        .beat         (pass_in_beat),
        .run_valid    (pass_run_valid),
        .run_tag      (pass_run_tag),
        .run_addr     (pass_run_addr),
        .run_beats    (pass_run_beats),
        .run_take     (pass_run_take),
        .data_valid   (pass_data_valid),
        .data         (pass_data),
        .data_granules(pass_granules),
        .data_last    (pass_data_last),
        .data_pop     (pass_pop),
        .held_valid   (pass_held_valid),
        .held_tag     (pass_held_tag),
        .last_valid   (pass_last_valid),
        .last_tag     (pass_last_tag)
    );
  end else begin : g_no_pass
    logic unused_pass;

    assign pass_in_ready = 1'b0;
    assign pass_run_valid = 1'b0;
    assign pass_run_tag = '0;
    assign pass_run_addr = '0;
    assign pass_run_beats = '0;
    assign pass_data_valid = 1'b0;
    assign pass_data = '0;
    assign pass_granules = '0;
    assign pass_data_last = 1'b0;
    assign pass_held_valid = 1'b0;
    assign pass_held_tag = '0;
    assign pass_last_valid = 1'b0;
    assign pass_last_tag = '0;
    assign unused_pass = ^{pass_in_valid, pass_in_beat, pass_run_take, pass_pop};
  end

  // PRECODER LINES
  // The blocks of a job lie back to back from PRECODER_ADDR, so line n of RB r
  // follows the line before it, and RB 0 line 0 restarts the address.
  logic                 prec_run_valid;
  logic [   KtTagW-1:0] prec_run_tag;
  logic [  KtAddrW-1:0] prec_run_addr;
  logic [ KtBeatsW-1:0] prec_run_beats;
  logic                 prec_run_take;
  logic                 prec_data_valid;
  logic [KtWrDataW-1:0] prec_data;
  logic                 prec_data_last;
  logic                 prec_block_end;
  logic                 prec_pop;
  logic                 prec_held_valid;
  logic [   KtTagW-1:0] prec_held_tag;

  if (HasPrecoder) begin : g_prec
    logic [     KtAddrW-1:0] next_q;
    logic [     KtAddrW-1:0] prec_addr;
    logic                    job_first;
    logic                    job_final;
    logic [PackGranules-1:0] unused_granules;

    assign job_first = (prec.rb == '0) && (prec.line == '0);
    assign prec_addr = job_first ? {ctx.ctx[prec.tag].precoder_addr[KtAddrW-1:6], 6'd0} : next_q;
    assign job_final = prec.last && (prec.rb == ctx.ctx[prec.tag].rb_count - 1'b1);

    // Lines of an aborted job are queued like any other and dropped at the head.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_q <= '0;
      end else if (prec.valid && prec.ready) begin
        next_q <= prec_addr + KtAddrW'(KtWrDataW / 8);
      end
    end

    // Blocks are written in bursts of 16 lines. With bursts of 4 the blocks of a
    // full carrier outrun the write port's burst rate and hold up the LLR runs.
    kt_pack_lines #(
        .DEPTH    (16),
        .MAX_BURST(16)
    ) u_prec_lines (
        .clk          (clk),
        .rst_n        (rst_n),
        .abort        (ctx.abort),
        .in_valid     (prec.valid),
        .in_ready     (prec.ready),
        .in_tag       (prec.tag),
        .in_addr      (prec_addr),
        .in_data      (prec.data),
        .in_granules  ('1),
        .in_first     (job_first),
        .in_final     (job_final),
        .in_mark      (prec.last),
        .run_valid    (prec_run_valid),
        .run_tag      (prec_run_tag),
        .run_addr     (prec_run_addr),
        .run_beats    (prec_run_beats),
        .run_take     (prec_run_take),
        .data_valid   (prec_data_valid),
        .data         (prec_data),
        .data_granules(unused_granules),
        .data_last    (prec_data_last),
        .data_mark    (prec_block_end),
        .data_pop     (prec_pop),
        .held_valid   (prec_held_valid),
        .held_tag     (prec_held_tag)
    );
  end else begin : g_no_prec
    logic unused_prec;

    assign prec.ready = 1'b0;
    assign prec_run_valid = 1'b0;
    assign prec_run_tag = '0;
    assign prec_run_addr = '0;
    assign prec_run_beats = '0;
    assign prec_data_valid = 1'b0;
    assign prec_data = '0;
    assign prec_data_last = 1'b0;
    assign prec_block_end = 1'b0;
    assign prec_held_valid = 1'b0;
    assign prec_held_tag = '0;
    assign unused_prec = ^{prec.valid, prec.tag, prec.rb, prec.line, prec.last, prec.data, prec_run_take,
        prec_pop};
  end

  // JOB COMPLETION
  status_state_e                    st_q;
  logic          [OutstandingW-1:0] outstanding_q;
  logic          [             7:0] worst_q;  // worst completion detail of the job's data writes
  kt_job_err_t                      cur_err;
  logic                             req_q_valid;
  logic                             cur_drained;
  logic                             status_ready;
  logic          [       KtRbW-1:0] blocks_q;  // precoder blocks of the job written
  logic                             blocks_wait;
  logic                             pass_done_q;  // last beat of the job's transform pass packed
  logic                             pass_wait;
  logic                             cur_dfts;

  assign cur_err = ctx.err[cur_job.tag];

  // An aborted job may still have tokens upstream, so its status waits for pipe_busy to fall.
  assign cur_drained = (fill_rd_q != done_rd_q) && (stat_rd_q != done_rd_q) &&
      !(group_valid && (group_head.tag == cur_job.tag)) && !(line_valid && (line_tag == cur_job.tag)) &&
      !(prec_held_valid && (prec_held_tag == cur_job.tag)) &&
      !(pass_held_valid && (pass_held_tag == cur_job.tag)) && !req_q_valid && (outstanding_q == '0);
  assign blocks_wait = cur_job.precoder && !ctx.abort[cur_job.tag] &&
      (blocks_q != ctx.ctx[cur_job.tag].rb_count);
  // A job with DFT-s-OFDM layers reports once its transform pass has ended and
  // the SINR sums of those layers are formed.
  assign pass_wait = cur_dfts && !ctx.abort[cur_job.tag] && (!pass_done_q || !snap_final);
  assign scale_start = pass_done_q && snap_valid && (snap_tag == cur_job.tag);
  assign status_ready = (st_q == StCollect) && cur_valid && cur_drained && !blocks_wait && !pass_wait &&
      (cur_job.no_data || !ctx.abort[cur_job.tag] || !pipe_busy[cur_job.tag]);

  kt_code_e    code_new;
  logic [7:0]  detail_new;
  logic [KtAddrW-1:0] addr_new;

  always_comb begin
    code_new   = KT_CODE_OK;
    detail_new = '0;
    addr_new   = '0;
    if (ctx.ctx[cur_job.tag].early_code != KT_CODE_OK) begin
      code_new   = ctx.ctx[cur_job.tag].early_code;
      detail_new = ctx.ctx[cur_job.tag].early_detail;
    end else if (cur_err.valid &&
                 ((cur_err.code == KT_CODE_ABORTED) || (cur_err.code == KT_CODE_SEQUENCE_ERROR))) begin
      code_new   = cur_err.code;
      detail_new = cur_err.detail;
      addr_new   = cur_err.addr;
    end else if (worst_q != '0) begin
      code_new   = KT_CODE_WRITE_ERROR;
      detail_new = worst_q;
      if (cur_err.valid && (cur_err.code == KT_CODE_WRITE_ERROR)) addr_new = cur_err.addr;
    end
  end

  // status record fields, latched when the record is requested
  logic     [          31:0] rec_job_id;
  kt_code_e                  rec_code;
  logic     [           7:0] rec_detail;
  logic     [KtRingIdxW-1:0] rec_ring_index;
  logic     [   KtAddrW-1:0] rec_addr;
  logic     [          31:0] rec_cycles;
  logic                      rec_totals;  // counts and sums are reported
  logic     [           4:0] rec_layers;
  logic                      status_load;

  always_ff @(posedge clk) begin
    if (status_load) begin
      rec_job_id <= ctx.ctx[cur_job.tag].job_id;
      rec_code <= code_new;
      rec_detail <= detail_new;
      rec_ring_index <= ctx.ctx[cur_job.tag].ring_index;
      rec_addr <= addr_new;
      rec_cycles <= cycles_q[done_rd_q[KtTagW-1:0]];
      rec_totals <= ((code_new == KT_CODE_OK) || (code_new == KT_CODE_WRITE_ERROR)) && snap_valid &&
          (snap_tag == cur_job.tag);
      rec_layers <= ctx.ctx[cur_job.tag].layers;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_q <= StCollect;
      done.valid <= 1'b0;
    end else begin
      done.valid <= 1'b0;
      unique case (st_q)
        StCollect: if (status_load) st_q <= StWait;
        StWait: begin
          if (wr.b_valid && (wr.b_kind == KT_WR_STATUS)) begin
            st_q <= StDone;
            done.valid <= 1'b1;
          end
        end
        default:   st_q <= StCollect;
      endcase
    end
  end

  // The ring moves on one cycle after done, when a halt caused by a failed status
  // write is already visible, so the next job issues nothing while halted.
  assign done_next = (st_q == StDone);
  assign snap_release = done_next && snap_valid && (snap_tag == cur_job.tag);

  always_ff @(posedge clk) begin
    if ((st_q == StWait) && wr.b_valid && (wr.b_kind == KT_WR_STATUS)) begin
      done.tag <= cur_job.tag;
      done.code <= rec_code;
      done.detail <= rec_detail;
      done.status_failed <= (wr.b_detail != '0);
      done.status_detail <= wr.b_detail;
    end
  end

  // WRITE REQUESTS
  // Requests are taken only for the oldest unfinished job, which holds every other
  // job's writes back until its status has its completion.
  logic                                   req_load;
  logic                                   fault_committed_q;
  logic                                   fault_ok;
  logic                                   prec_ok;
  logic                                   pass_ok;
  logic                                   llr_ok;
  logic                                   req_fire;
  logic        [             KtAddrW-1:0] req_addr_q;
  logic        [            KtBeatsW-1:0] req_beats_q;
  logic        [              KtTagW-1:0] req_tag_q;
  kt_wr_kind_e                            req_kind_q;
  source_e                                req_source_q;
  logic        [$clog2(OrderDepth+1)-1:0] order_count;
  logic                                   order_push_ready;

  assign req_load = !req_q_valid && (st_q == StCollect) && cur_valid && (32'(order_count) < OrderDepth);
  assign status_load = req_load && status_ready;
  assign fault_ok = line_valid && (line_tag == cur_job.tag) && !fault_committed_q && !ctx.abort[line_tag];
  assign prec_ok = prec_run_valid && (prec_run_tag == cur_job.tag);
  assign pass_ok = pass_run_valid && (pass_run_tag == cur_job.tag);
  assign llr_ok = run_valid && (run_tag == cur_job.tag);
  assign prec_run_take = req_load && !status_ready && !fault_ok && prec_ok;
  assign pass_run_take = req_load && !status_ready && !fault_ok && !prec_ok && pass_ok;
  assign run_take = req_load && !status_ready && !fault_ok && !prec_ok && !pass_ok && llr_ok;

  // a request already shown stays up through a halt, as the handshake requires
  logic req_shown_q;
  assign wr.req_valid = req_q_valid && (!ctx.halted || req_shown_q);
  assign wr.req_addr = req_addr_q;
  assign wr.req_beats = req_beats_q;
  assign wr.req_tag = req_tag_q;
  assign wr.req_kind = req_kind_q;
  assign req_fire = wr.req_valid && wr.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_shown_q <= 1'b0;
    end else begin
      req_shown_q <= wr.req_valid && !wr.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q_valid <= 1'b0;
      req_addr_q <= '0;
      req_beats_q <= '0;
      req_tag_q <= '0;
      req_kind_q <= KT_WR_LLR;
      req_source_q <= SrcDrain;
    end else if (req_fire) begin
      req_q_valid <= 1'b0;
    end else if (req_load && (status_ready || fault_ok || prec_ok || pass_ok || llr_ok)) begin
      req_q_valid <= 1'b1;
      req_tag_q   <= cur_job.tag;
      if (status_ready) begin
        req_addr_q   <= {ctx.ctx[cur_job.tag].status_addr[KtAddrW-1:6], 6'd0};
        req_beats_q  <= KtBeatsW'(StatusBeats);
        req_kind_q   <= KT_WR_STATUS;
        req_source_q <= SrcStatus;
      end else if (fault_ok) begin
        req_addr_q   <= line_addr;
        req_beats_q  <= KtBeatsW'(1);
        req_kind_q   <= KT_WR_FAULT;
        req_source_q <= SrcFault;
      end else if (prec_ok) begin
        req_addr_q   <= prec_run_addr;
        req_beats_q  <= prec_run_beats;
        req_kind_q   <= KT_WR_PRECODER;
        req_source_q <= SrcPrec;
      end else if (pass_ok) begin
        req_addr_q   <= pass_run_addr;
        req_beats_q  <= pass_run_beats;
        req_kind_q   <= KT_WR_LLR;
        req_source_q <= SrcPass;
      end else begin
        req_addr_q   <= run_addr;
        req_beats_q  <= run_beats;
        req_kind_q   <= run_scratch ? KT_WR_SCRATCH : KT_WR_LLR;
        req_source_q <= SrcDrain;
      end
    end
  end

  // WRITE DATA
  logic                          order_valid;
  source_e                       order_source;
  logic                          w_fire;
  logic                          status_beat_q;
  logic                          fault_drop;
  logic    [      KtWrDataW-1:0] status_data;
  logic    [$bits(source_e)-1:0] order_bits;

  kt_fifo #(
      .WIDTH($bits(source_e)),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fire),
      .in_ready (order_push_ready),
      .in_data  (req_source_q),
      .out_valid(order_valid),
      .out_ready(w_fire && wr.w_last),
      .out_data (order_bits),
      .count    (order_count)
  );

  assign order_source = source_e'(order_bits);

  always_comb begin
    wr.w_valid = 1'b0;
    wr.w_data  = '0;
    wr.w_strb  = '0;
    wr.w_last  = 1'b0;
    if (order_valid) begin
      unique case (order_source)
        SrcDrain: begin
          wr.w_valid = llr_data_valid;
          wr.w_data  = llr_data;
          for (int granule = 0; granule < PackGranules; granule++) begin
            wr.w_strb[8*granule+:8] = {8{llr_granules[granule]}};
          end
          wr.w_last = llr_last;
        end
        SrcFault: begin
          wr.w_valid = 1'b1;
          wr.w_data  = line_data;
          for (int entry = 0; entry < PackLineEntries; entry++) begin
            wr.w_strb[4*entry+:4] = {4{line_entries[entry]}};
          end
          wr.w_last = 1'b1;
        end
        SrcPrec: begin
          wr.w_valid = prec_data_valid;
          wr.w_data  = prec_data;
          wr.w_strb  = '1;
          wr.w_last  = prec_data_last;
        end
        SrcPass: begin
          wr.w_valid = pass_data_valid;
          wr.w_data  = pass_data;
          for (int granule = 0; granule < PackGranules; granule++) begin
            wr.w_strb[8*granule+:8] = {8{pass_granules[granule]}};
          end
          wr.w_last = pass_data_last;
        end
        default: begin
          wr.w_valid = 1'b1;
          wr.w_data  = status_data;
          wr.w_strb  = '1;
          wr.w_last  = (status_beat_q == 1'(StatusBeats - 1));
        end
      endcase
    end
  end

  assign w_fire = wr.w_valid && wr.w_ready;
  assign llr_pop = w_fire && (order_source == SrcDrain);
  assign prec_pop = w_fire && (order_source == SrcPrec);
  assign pass_pop = w_fire && (order_source == SrcPass);
  assign fault_drop = line_valid && !fault_committed_q && ctx.abort[line_tag];
  assign line_pop = (w_fire && (order_source == SrcFault)) || fault_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_committed_q <= 1'b0;
      status_beat_q <= 1'b0;
    end else begin
      if (req_load && !status_ready && fault_ok) begin
        fault_committed_q <= 1'b1;
      end else if (w_fire && (order_source == SrcFault)) begin
        fault_committed_q <= 1'b0;
      end
      if (w_fire && (order_source == SrcStatus)) status_beat_q <= !status_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_done_q <= 1'b0;
    end else if (done_next) begin
      pass_done_q <= 1'b0;
    end else if (pass_last_valid && (pass_last_tag == cur_job.tag)) begin
      pass_done_q <= 1'b1;
    end
  end

  // Blocks are counted as their last line leaves, and only the oldest job sends lines.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_q <= '0;
    end else if (done_next) begin
      blocks_q <= '0;
    end else if (prec_pop && prec_block_end) begin
      blocks_q <= blocks_q + 1'b1;
    end
  end

  // STATUS RECORD
  logic [StatusBeats-1:0][WordsPerBeat-1:0][31:0] record;

  always_comb begin
    record = '0;
    record[0][0] = rec_job_id;
    record[0][1] = {4'd0, rec_ring_index, rec_detail, rec_code};
    record[0][2] = rec_addr[31:0];
    record[0][3] = 32'(rec_addr[KtAddrW-1:32]);
    record[0][7] = rec_cycles;
    if (rec_totals) begin
      record[0][4] = {snap_clipped, snap_flagged};
      record[0][5] = {snap_failed, snap_loaded};
      record[0][6] = {16'd0, snap_promoted};
      for (int layer = 0; layer < KtMaxLayers; layer++) begin
        if (5'(layer) < rec_layers) record[1][layer] = snap_sinr[layer];
      end
    end
  end

  assign status_data = record[status_beat_q];

  // COMPLETIONS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      worst_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(req_fire) - OutstandingW'(wr.b_valid);
      if (done_next) begin
        worst_q <= '0;
      end else if (wr.b_valid && (wr.b_kind != KT_WR_STATUS) && (wr.b_detail > worst_q)) begin
        worst_q <= wr.b_detail;
      end
    end
  end

  // SCRATCH FENCE
  // Only the oldest job writes, so once its retirement beats have left the
  // gather and no scratch write is pending, every scratch row of the job is in
  // memory. The transform pass may then read it back.
  logic [OutstandingW-1:0] scratch_out_q;  // scratch writes without completion
  logic                    fenced_q;
  logic                    fence_ready;

  assign cur_dfts = cur_job.dfts;
  assign fence_ready = cur_valid && cur_dfts && !fenced_q && !ctx.abort[cur_job.tag] &&
      (fill_rd_q != done_rd_q) && !(group_valid && (group_head.tag == cur_job.tag)) &&
      !(req_q_valid && (req_kind_q == KT_WR_SCRATCH)) && (scratch_out_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch_out_q <= '0;
      fenced_q <= 1'b0;
      dfts.fence_valid <= 1'b0;
      dfts.fence_tag <= '0;
    end else begin
      scratch_out_q <= scratch_out_q + OutstandingW'(req_fire && (req_kind_q == KT_WR_SCRATCH)) -
          OutstandingW'(wr.b_valid && (wr.b_kind == KT_WR_SCRATCH));
      dfts.fence_valid <= fence_ready;
      if (fence_ready) dfts.fence_tag <= cur_job.tag;
      if (done_next) fenced_q <= 1'b0;
      else if (fence_ready) fenced_q <= 1'b1;
    end
  end

  // outputs of the queues that the checker reads, and job flags that only the oldest job needs
  logic unused_ready;
  assign unused_ready = ^{group_push_ready, order_push_ready, wr.b_tag, fill_job.dfts, fill_job.precoder,
      stat_job.dfts, stat_job.precoder};

endmodule
