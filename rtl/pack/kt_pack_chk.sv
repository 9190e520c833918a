// Assertions and cover points for kt_pack, attached by bind.
module kt_pack_chk
  import kt_pkg::*;
  import kt_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTEXT
    input kt_ctx_t [KtTags-1:0] ctx,
    input logic    [KtTags-1:0] abort,
    input logic                 halted,
    input logic    [KtTags-1:0] pipe_busy,

    // JOBS
    input logic              job_valid,
    input logic              job_ready,
    input logic [KtTagW-1:0] job_tag,

    // LLR AND STAT INPUTS
    input logic                              llr_valid,
    input logic                              llr_ready,
    input logic         [        KtTagW-1:0] llr_tag,
    input logic         [         KtScW-1:0] llr_sc,
    input logic         [     KtSymbolW-1:0] llr_symbol,
    input logic                              llr_job_last,
    input logic                              llr_transform,
    input kt_llr_lane_t [KtLanesPerBeat-1:0] llr_lane,
    input logic                              stat_valid,
    input logic                              stat_ready,
    input logic         [        KtTagW-1:0] stat_tag,
    input logic         [         KtScW-1:0] stat_sc,
    input logic                              stat_job_last,

    // PRECODER LINES
    input logic                   prec_valid,
    input logic                   prec_ready,
    input logic [     KtTagW-1:0] prec_tag,
    input logic [      KtRbW-1:0] prec_rb,
    input logic [KtPrecLineW-1:0] prec_line,
    input logic                   prec_last,

    // WRITE PORT
    input logic                          req_valid,
    input logic                          req_ready,
    input logic        [    KtAddrW-1:0] req_addr,
    input logic        [   KtBeatsW-1:0] req_beats,
    input logic        [     KtTagW-1:0] req_tag,
    input kt_wr_kind_e                   req_kind,
    input logic                          w_valid,
    input logic                          w_ready,
    input logic        [  KtWrDataW-1:0] w_data,
    input logic        [KtWrDataW/8-1:0] w_strb,
    input logic                          w_last,
    input logic                          b_valid,
    input logic        [     KtTagW-1:0] b_tag,
    input kt_wr_kind_e                   b_kind,
    input logic        [            7:0] b_detail,

    // TRANSFORM PASS LINK
    input logic                fence_valid,
    input logic [  KtTagW-1:0] fence_tag,
    input logic                sinr_valid,
    input logic [  KtTagW-1:0] sinr_tag,
    input logic [KtLayerW-1:0] sinr_layer,

    // DONE
    input logic                  done_valid,
    input kt_code_e              done_code,
    input logic     [KtTagW-1:0] done_tag,
    input logic                  done_status_failed,
    input logic     [       7:0] done_status_detail,

    // INTERNALS
    input logic                                         drain_re,
    input logic                                         drain_half,
    input logic [KtLanesPerBeat-1:0]                    fill_we,
    input logic                                         fill_half,
    input logic [KtLanesPerBeat-1:0][PackBankAddrW-1:0] fill_addr,
    input logic [ PackBankAddrW-1:0]                    drain_addr,
    input logic                                         group_push,
    input logic                                         group_push_ready,
    input logic [               4:0]                    group_layers,
    input logic                                         order_push,
    input logic                                         order_push_ready
);

  localparam int Pending = 8;
  localparam int BeatBytes = KtWrDataW / 8;
  localparam longint LineBytes = 64'(KtWrDataW) / 8;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  logic req_fire;
  logic w_fire;
  logic llr_fire;
  logic stat_fire;

  assign req_fire = req_valid && req_ready;
  assign w_fire = w_valid && w_ready;
  assign llr_fire = llr_valid && llr_ready;
  assign stat_fire = stat_valid && stat_ready;

  // JOB ORDER MODEL
  logic [KtTags-1:0][KtTagW-1:0] order_q;
  logic [  KtTagW:0]             order_wr_q;
  logic [  KtTagW:0]             order_rd_q;
  logic [KtTagW-1:0]             oldest_tag;
  logic                          any_job;
  logic [       7:0]             outstanding_q;
  logic                          status_sent_q;  // status requested, done not yet seen
  logic                          status_back_q;  // status completion seen, done not yet seen
  logic [       7:0]             status_detail_q;

  assign oldest_tag = order_q[order_rd_q[KtTagW-1:0]];
  assign any_job = (order_wr_q != order_rd_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      outstanding_q <= '0;
      status_sent_q <= 1'b0;
      status_back_q <= 1'b0;
      status_detail_q <= '0;
    end else begin
      if (job_valid && job_ready) begin
        order_q[order_wr_q[KtTagW-1:0]] <= job_tag;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (done_valid) order_rd_q <= order_rd_q + 1'b1;
      outstanding_q <= outstanding_q + 8'(req_fire) - 8'(b_valid);
      if (req_fire && (req_kind == KT_WR_STATUS)) status_sent_q <= 1'b1;
      if (b_valid && (b_kind == KT_WR_STATUS)) begin
        status_back_q   <= 1'b1;
        status_detail_q <= b_detail;
      end
      if (done_valid) begin
        status_sent_q <= 1'b0;
        status_back_q <= 1'b0;
      end
    end
  end

  // REQUESTS
  a_control_known :
  assert property (!$isunknown({req_valid, w_valid, done_valid, job_ready, llr_ready, stat_ready}));

  a_no_new_request_while_halted :
  assert property (req_valid && !$past(req_valid && !req_ready) |-> !halted);

  a_request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_beats, req_tag, req_kind}
  ));

  a_request_shape :
  assert property (req_valid |-> (req_addr[5:0] == '0) && (req_beats != '0) && (req_beats <= 9'd256));

  a_request_of_oldest_job :
  assert property (req_valid |-> any_job && (req_tag == oldest_tag));

  a_status_after_completions :
  assert property (req_valid && (req_kind == KT_WR_STATUS) |-> (outstanding_q == '0));

  a_nothing_after_status :
  assert property (status_sent_q |-> !req_valid);

  a_aborted_status_waits :
  assert property (req_valid && (req_kind == KT_WR_STATUS) && abort[req_tag] |-> !pipe_busy[req_tag]);

  a_status_address :
  assert property (req_valid && (req_kind == KT_WR_STATUS) |->
      (req_addr == {ctx[req_tag].status_addr[KtAddrW-1:6], 6'd0}) && (req_beats == 9'd2));

  // LLR requests stay inside the buffers of the layers that the packer writes,
  // at most 16 whatever the context holds, and none for a context of 0 layers.
  function automatic logic [4:0] packed_layers(input logic [4:0] layers);
    return (layers > 5'(KtMaxLayers)) ? 5'(KtMaxLayers) : layers;
  endfunction

  logic [KtAddrW-1:0] llr_end;

  always_comb begin
    logic [3:0] qm_max;
    qm_max = '0;
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      if (5'(layer) < ctx[req_tag].layers) begin
        if (4'(kt_qm(kt_mod_e'(ctx[req_tag].modulation[layer]))) > qm_max) begin
          qm_max = 4'(kt_qm(kt_mod_e'(ctx[req_tag].modulation[layer])));
        end
      end
    end
    llr_end = ctx[req_tag].llr_addr +
        KtAddrW'(ctx[req_tag].llr_stride) * KtAddrW'(packed_layers(ctx[req_tag].layers) - 5'd1) +
        KtAddrW'(144) * KtAddrW'(ctx[req_tag].rb_count) * KtAddrW'(qm_max);
  end

  a_llr_in_buffer :
  assert property (req_valid && (req_kind == KT_WR_LLR) |-> (ctx[req_tag].layers != '0) &&
      (req_addr >= ctx[req_tag].llr_addr) &&
      (req_addr + KtAddrW'(BeatBytes) * KtAddrW'(req_beats) <= llr_end + KtAddrW'(BeatBytes - 1)));

  // Fault lines of a job go out in address order.
  logic [KtAddrW-1:0] fault_next_q;
  logic [ KtTagW-1:0] fault_tag_q;
  logic               fault_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_seen_q <= 1'b0;
    end else begin
      if (done_valid) fault_seen_q <= 1'b0;
      if (req_fire && (req_kind == KT_WR_FAULT)) begin
        fault_seen_q <= 1'b1;
        fault_tag_q  <= req_tag;
        fault_next_q <= req_addr + KtAddrW'(BeatBytes);
      end
    end
  end

  a_fault_line_order :
  assert property (req_valid && (req_kind == KT_WR_FAULT) |-> (req_beats == 9'd1) &&
      (fault_seen_q ? (req_addr == fault_next_q) && (req_tag == fault_tag_q) :
                      (req_addr == ctx[req_tag].fault_addr)));

  // WRITE DATA
  logic        [      Pending-1:0][KtBeatsW-1:0] pend_beats_q;
  kt_wr_kind_e [      Pending-1:0]               pend_kind_q;
  logic        [      Pending-1:0][ KtAddrW-1:0] pend_addr_q;
  logic        [$clog2(Pending):0]               pend_wr_q;
  logic        [$clog2(Pending):0]               pend_rd_q;
  logic        [     KtBeatsW-1:0]               beat_q;
  logic                                          pend_any;
  logic        [$clog2(Pending):0]               pend_count;
  logic        [     KtBeatsW-1:0]               cur_beats;
  kt_wr_kind_e                                   cur_kind;
  logic                                          first_beat;
  logic                                          final_beat;

  assign pend_any   = (pend_wr_q != pend_rd_q);
  assign pend_count = pend_wr_q - pend_rd_q;
  assign cur_beats  = pend_beats_q[pend_rd_q[$clog2(Pending)-1:0]];
  assign cur_kind   = pend_kind_q[pend_rd_q[$clog2(Pending)-1:0]];
  assign first_beat = (beat_q == '0);
  assign final_beat = (beat_q == cur_beats - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_wr_q <= '0;
      pend_rd_q <= '0;
      beat_q <= '0;
    end else begin
      if (req_fire) begin
        pend_beats_q[pend_wr_q[$clog2(Pending)-1:0]] <= req_beats;
        pend_kind_q[pend_wr_q[$clog2(Pending)-1:0]] <= req_kind;
        pend_addr_q[pend_wr_q[$clog2(Pending)-1:0]] <= req_addr;
        pend_wr_q <= pend_wr_q + 1'b1;
      end
      if (w_fire) begin
        beat_q <= final_beat ? '0 : beat_q + 1'b1;
        if (final_beat) pend_rd_q <= pend_rd_q + 1'b1;
      end
    end
  end

  function automatic logic contiguous(input logic [BeatBytes-1:0] strb);
    logic [BeatBytes-1:0] lowest;
    lowest = strb & (~strb + 1'b1);
    return (strb != '0) && (((strb + lowest) & strb) == '0);
  endfunction

  a_pending_room :
  assert property (req_fire |-> 32'(pend_count) < Pending);

  a_data_after_request :
  assert property (w_valid |-> pend_any);

  a_data_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}));

  a_last_beat :
  assert property (w_valid && pend_any |-> (w_last == final_beat));

  a_strobe_runs :
  assert property (w_valid && pend_any |-> contiguous(
      w_strb
  ) && (first_beat || w_strb[0]) && (final_beat || w_strb[BeatBytes-1]));

  a_fault_strobes :
  assert property (w_valid && pend_any && (cur_kind == KT_WR_FAULT) |-> w_strb[0] && ($countones(
      w_strb
  ) % 4 == 0));

  a_status_strobes :
  assert property (w_valid && pend_any && (cur_kind == KT_WR_STATUS) |-> (&w_strb));

  // PRECODER BLOCKS
  // The N blocks of a job are one stream of lines from P, so its requests must
  // follow each other from P and end at N (64 + 4 B U) bytes.
  function automatic longint block_bytes(input logic [6:0] antennas, input logic [4:0] layers);
    return 64 + 4 * longint'(antennas) * longint'(layers);
  endfunction

  logic   [KtAddrW-1:0] prec_next_q;
  logic                 prec_seen_q;
  longint               prec_beats_q;  // precoder beats of the oldest job

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prec_seen_q  <= 1'b0;
      prec_beats_q <= 0;
    end else begin
      if (req_fire && (req_kind == KT_WR_PRECODER)) begin
        prec_seen_q <= 1'b1;
        prec_next_q <= req_addr + KtAddrW'(BeatBytes) * KtAddrW'(req_beats);
      end
      if (w_fire && pend_any && (cur_kind == KT_WR_PRECODER)) prec_beats_q <= prec_beats_q + 1;
      if (done_valid) begin
        prec_seen_q  <= 1'b0;
        prec_beats_q <= 0;
      end
    end
  end

  a_precoder_of_oldest :
  assert property (req_valid && (req_kind == KT_WR_PRECODER) |-> any_job && (req_tag == oldest_tag));

  a_precoder_contiguous :
  assert property (req_valid && (req_kind == KT_WR_PRECODER) |-> ctx[req_tag].precoder_en &&
      (req_addr == (prec_seen_q ? prec_next_q : {ctx[req_tag].precoder_addr[KtAddrW-1:6], 6'd0})));

  a_precoder_in_buffer :
  assert property (req_valid && (req_kind == KT_WR_PRECODER) |->
      longint'(req_addr) + longint'(BeatBytes) * longint'(req_beats) <=
      longint'({ctx[req_tag].precoder_addr[KtAddrW-1:6], 6'd0}) +
      longint'(ctx[req_tag].rb_count) * block_bytes(
      ctx[req_tag].antennas, ctx[req_tag].layers
  ));

  a_status_after_precoder :
  assert property (req_valid && (req_kind == KT_WR_STATUS) && ctx[req_tag].precoder_en &&
      (ctx[req_tag].early_code == KT_CODE_OK) && !abort[req_tag] |->
      prec_beats_q == longint'(ctx[req_tag].rb_count) * block_bytes(
      ctx[req_tag].antennas, ctx[req_tag].layers
  ) / 64);

  // Lines of a job come RB by RB, each block from its header line to its last line.
  logic [     KtTagW-1:0] prec_in_tag_q;
  logic                   prec_in_seen_q;
  logic [      KtRbW-1:0] prec_in_rb_q;
  logic [KtPrecLineW-1:0] prec_in_line_q;
  logic                   prec_in_last_q;
  logic                   prec_in_new;

  assign prec_in_new = !prec_in_seen_q || (prec_tag != prec_in_tag_q) ||
      (prec_in_last_q && (prec_in_rb_q == ctx[prec_tag].rb_count - 1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n || (job_valid && job_ready && (job_tag == prec_in_tag_q))) begin
      prec_in_seen_q <= 1'b0;
    end else if (prec_valid && prec_ready && !abort[prec_tag]) begin
      prec_in_seen_q <= 1'b1;
      prec_in_tag_q  <= prec_tag;
      prec_in_rb_q   <= prec_rb;
      prec_in_line_q <= prec_line;
      prec_in_last_q <= prec_last;
    end
  end

  a_precoder_line_order :
  assert property (prec_valid && prec_ready && !abort[prec_tag] |-> ctx[prec_tag].precoder_en && (prec_in_new ?
      (prec_rb == '0) && (prec_line == '0) : prec_in_last_q ?
      (prec_rb == prec_in_rb_q + 1'b1) && (prec_line == '0) :
      (prec_rb == prec_in_rb_q) && (prec_line == prec_in_line_q + 1'b1)));

  a_precoder_block_length :
  assert property (prec_valid && prec_ready && !abort[prec_tag] |->
      (longint'(prec_line) < block_bytes(
      ctx[prec_tag].antennas, ctx[prec_tag].layers
  ) / 64) && (prec_last == (longint'(prec_line) == block_bytes(
      ctx[prec_tag].antennas, ctx[prec_tag].layers
  ) / 64 - 1)));

  // LLR AND SCRATCH RUNS
  // Every segment of the oldest job is written as runs that each start where
  // the previous one ended, so no byte is written twice or skipped. A segment
  // is the (layer, symbol) row of a CP-OFDM layer or of a scratch row, and the
  // whole LLR buffer of a DFT-s-OFDM layer, which the transform pass writes in order.
  kt_ctx_t job_ctx;
  logic [KtMaxLayers-1:0] job_dfts;
  longint row_bytes[KtMaxLayers];  // 12 N Qm
  longint scratch_row;  // 48 N
  logic [1:0][KtMaxLayers-1:0][KtSymbols-1:0][31:0] seg_next_q;  // LLR, scratch
  logic [KtLayerW-1:0] run_layer_q;
  logic [KtSymbolW-1:0] run_symbol_q;
  logic [KtAddrW-1:0] beat_addr;
  longint strobe_low;
  longint strobe_high;
  logic beat_scratch;
  logic [KtLayerW-1:0] start_layer;
  logic [KtSymbolW-1:0] start_symbol;
  longint start_within;  // start byte within its segment
  longint end_within;  // byte after the run within its segment
  longint seg_bytes;  // length of the run's segment
  logic run_beat;
  logic segments_full;
  logic scratch_full;
  logic fault_full;

  assign job_ctx = ctx[oldest_tag];
  assign job_dfts = job_ctx.dfts & 16'((17'd1 << job_ctx.layers) - 17'd1);
  assign beat_addr = pend_addr_q[pend_rd_q[$clog2(
      Pending
  )-1:0]] + KtAddrW'(BeatBytes) * KtAddrW'(beat_q);
  assign beat_scratch = (cur_kind == KT_WR_SCRATCH);
  assign run_beat = w_fire && pend_any && ((cur_kind == KT_WR_LLR) || beat_scratch);

  function automatic longint segment_length(input logic scratch, input logic [KtLayerW-1:0] layer);
    if (scratch) return scratch_row;
    if (job_dfts[layer]) return KtSymbols * row_bytes[layer];
    return row_bytes[layer];
  endfunction

  always_comb begin
    longint offset;
    longint run_base;
    longint base;
    longint stride;
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      row_bytes[layer] = 12 * longint'(job_ctx.rb_count) *
          longint'(kt_qm(kt_mod_e'(job_ctx.modulation[layer])));
    end
    scratch_row = 48 * longint'(job_ctx.rb_count);
    base = beat_scratch ? longint'({job_ctx.scratch_addr[KtAddrW-1:6], 6'd0}) :
        longint'(job_ctx.llr_addr);
    stride = beat_scratch ? KtSymbols * scratch_row : longint'(job_ctx.llr_stride);

    strobe_low = 0;
    strobe_high = 0;
    for (int index = BeatBytes - 1; index >= 0; index--) begin
      if (w_strb[index]) strobe_low = longint'(index);
    end
    for (int index = 0; index < BeatBytes; index++) begin
      if (w_strb[index]) strobe_high = longint'(index);
    end

    offset = longint'(beat_addr) + strobe_low - base;
    start_layer = '0;
    start_symbol = '0;
    for (int layer = 1; layer < KtMaxLayers; layer++) begin
      if (offset >= stride * layer) start_layer = KtLayerW'(layer);
    end
    offset = offset - stride * start_layer;
    if (beat_scratch || !job_dfts[start_layer]) begin
      for (int symbol = 1; symbol < KtSymbols; symbol++) begin
        if (offset >= segment_length(beat_scratch, start_layer) * symbol)
          start_symbol = KtSymbolW'(symbol);
      end
    end
    start_within = offset - segment_length(beat_scratch, start_layer) * start_symbol;

    if (first_beat) begin
      run_base  = stride * start_layer + segment_length(beat_scratch, start_layer) * start_symbol;
      seg_bytes = segment_length(beat_scratch, start_layer);
    end else begin
      run_base  = stride * run_layer_q + segment_length(beat_scratch, run_layer_q) * run_symbol_q;
      seg_bytes = segment_length(beat_scratch, run_layer_q);
    end
    end_within = longint'(beat_addr) + strobe_high + 1 - base - run_base;

    segments_full = 1'b1;
    scratch_full = 1'b1;
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      for (int symbol = 0; symbol < KtSymbols; symbol++) begin
        if ((5'(layer) < job_ctx.layers) && (!job_dfts[layer] || (symbol == 0)) &&
            (longint'(seg_next_q[0][layer][symbol]) != segment_length(
                1'b0, KtLayerW'(layer)
            ))) begin
          segments_full = 1'b0;
        end
        if (job_dfts[layer] && (longint'(seg_next_q[1][layer][symbol]) != scratch_row)) begin
          scratch_full = 1'b0;
        end
      end
    end
    fault_full = fault_seen_q && (longint'(fault_next_q) == longint'(job_ctx.fault_addr) +
        (48 * longint'(job_ctx.rb_count) + LineBytes - 1) / LineBytes * LineBytes);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || done_valid) begin
      for (int kind = 0; kind < 2; kind++) seg_next_q[kind] <= '0;
    end else if (run_beat) begin
      if (first_beat) begin
        run_layer_q  <= start_layer;
        run_symbol_q <= start_symbol;
      end
      if (final_beat) begin
        if (first_beat) seg_next_q[beat_scratch][start_layer][start_symbol] <= 32'(end_within);
        else seg_next_q[beat_scratch][run_layer_q][run_symbol_q] <= 32'(end_within);
      end
    end
  end

  a_llr_run_continues :
  assert property (run_beat && first_beat |-> (5'(start_layer) < job_ctx.layers) &&
      (!beat_scratch || job_dfts[start_layer]) &&
      (start_within == longint'(seg_next_q[beat_scratch][start_layer][start_symbol])));

  a_llr_run_in_segment :
  assert property (run_beat && final_beat |-> end_within <= seg_bytes);

  a_job_complete :
  assert property (done_valid && ((done_code == KT_CODE_OK) || (done_code == KT_CODE_WRITE_ERROR)) &&
      (job_ctx.early_code == KT_CODE_OK) |-> segments_full && scratch_full && fault_full);

  // SCRATCH FENCE
  // One fence per job with DFT-s-OFDM layers, once every scratch row of the
  // job is written and every scratch write has its completion.
  logic [7:0] scratch_out_q;
  logic       fenced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch_out_q <= '0;
      fenced_q <= 1'b0;
    end else begin
      scratch_out_q <= scratch_out_q + 8'(req_fire && (req_kind == KT_WR_SCRATCH)) -
          8'(b_valid && (b_kind == KT_WR_SCRATCH));
      if (done_valid) fenced_q <= 1'b0;
      else if (fence_valid) fenced_q <= 1'b1;
    end
  end

  a_fence_after_scratch :
  assert property (fence_valid |-> any_job && (fence_tag == oldest_tag) && !fenced_q && (job_dfts != '0) &&
      !abort[fence_tag] && scratch_full && (scratch_out_q == '0) &&
      !(req_valid && (req_kind == KT_WR_SCRATCH)));

  a_fence_pulse :
  assert property (fence_valid |=> !fence_valid);

  a_scratch_before_fence :
  assert property (req_valid && (req_kind == KT_WR_SCRATCH) |-> !fenced_q);

  // TRANSFORM PASS
  // SINR pulses come after the fence and name a DFT-s-OFDM layer of the oldest
  // job. Transform beats follow layer by layer, symbol by symbol, four time points each.
  logic [     KtTagW-1:0] pass_tag_q;
  logic                   pass_seen_q;
  logic [   KtLayerW-1:0] pass_layer_q;
  logic [  KtSymbolW-1:0] pass_symbol_q;
  logic [      KtScW-1:0] pass_sc_q;
  logic                   pass_last_q;  // last beat of the oldest job's pass taken
  logic [  KtSymbolW-1:0] exp_pass_symbol;
  logic [      KtScW-1:0] exp_pass_sc;
  logic                   pass_first;
  logic                   pass_fire;
  logic [KtMaxLayers-1:0] beat_dfts;
  logic                   layer_later;
  logic                   pass_final;

  assign pass_fire  = llr_fire && llr_transform && !abort[llr_tag];
  assign beat_dfts  = ctx[llr_tag].dfts & 16'((17'd1 << ctx[llr_tag].layers) - 17'd1);
  assign pass_first = !pass_seen_q || (llr_tag != pass_tag_q);

  always_comb begin
    exp_pass_symbol = pass_symbol_q;
    exp_pass_sc = pass_sc_q + KtScW'(KtLanesPerBeat);
    if (32'(exp_pass_sc) == 12 * 32'(ctx[llr_tag].rb_count)) begin
      exp_pass_sc = '0;
      exp_pass_symbol = pass_symbol_q + 1'b1;
    end
    // the next layer is any later DFT-s-OFDM layer with none in between
    layer_later = (llr_lane[0].layer > pass_layer_q);
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      if ((KtLayerW'(layer) > pass_layer_q) && (KtLayerW'(layer) < llr_lane[0].layer) && beat_dfts[layer]) begin
        layer_later = 1'b0;
      end
    end
    pass_final = 1'b1;
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      if ((KtLayerW'(layer) > llr_lane[0].layer) && beat_dfts[layer]) pass_final = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_seen_q <= 1'b0;
      pass_last_q <= 1'b0;
    end else begin
      if (pass_fire) begin
        pass_seen_q   <= 1'b1;
        pass_tag_q    <= llr_tag;
        pass_layer_q  <= llr_lane[0].layer;
        pass_symbol_q <= llr_symbol;
        pass_sc_q     <= llr_sc;
        if (llr_job_last) pass_last_q <= 1'b1;
      end
      if (job_valid && job_ready && (job_tag == pass_tag_q)) pass_seen_q <= 1'b0;
      if (done_valid) pass_last_q <= 1'b0;
    end
  end

  a_sinr_after_fence :
  assert property (sinr_valid |-> any_job && (sinr_tag == oldest_tag) && fenced_q && job_dfts[sinr_layer]);

  a_pass_after_fence :
  assert property (pass_fire |-> any_job && (llr_tag == oldest_tag) && fenced_q);

  a_pass_lanes :
  assert property (pass_fire |-> (llr_sc[1:0] == 2'd0) && beat_dfts[llr_lane[0].layer] &&
      llr_lane[0].valid && (llr_lane[1].valid && llr_lane[1].layer == llr_lane[0].layer) &&
      (llr_lane[2].valid && llr_lane[2].layer == llr_lane[0].layer) &&
      (llr_lane[3].valid && llr_lane[3].layer == llr_lane[0].layer) &&
      (llr_lane[0].modulation == kt_mod_e'(ctx[llr_tag].modulation[llr_lane[0].layer])) &&
      (llr_lane[1].modulation == llr_lane[0].modulation) &&
      (llr_lane[2].modulation == llr_lane[0].modulation) &&
      (llr_lane[3].modulation == llr_lane[0].modulation));

  a_pass_order :
  assert property (pass_fire |-> (llr_symbol < 4'(KtSymbols)) && (pass_first ?
      (llr_sc == '0) && (llr_symbol == '0) && (beat_dfts & kt_pack_pkg::kt_layer_mask(
      5'(llr_lane[0].layer)
  )) == '0 : (exp_pass_symbol == 4'(KtSymbols)) ?
      (llr_sc == '0) && (llr_symbol == '0) && layer_later : (llr_lane[0].layer == pass_layer_q) &&
      (llr_symbol == exp_pass_symbol) && (llr_sc == exp_pass_sc)));

  a_pass_job_last :
  assert property (pass_fire |-> llr_job_last == (pass_final && (llr_symbol == 4'(KtSymbols - 1)) &&
      (32'(llr_sc) + KtLanesPerBeat == 12 * 32'(ctx[llr_tag].rb_count))));

  a_status_after_pass :
  assert property (req_valid && (req_kind == KT_WR_STATUS) && (ctx[req_tag].early_code == KT_CODE_OK) &&
      !abort[req_tag] && (job_dfts != '0) |-> pass_last_q);

  // COMPLETIONS AND DONE
  a_completion_expected :
  assert property (b_valid |-> (outstanding_q != '0) && (b_tag == oldest_tag));

  a_status_completion_alone :
  assert property (b_valid && (b_kind == KT_WR_STATUS) |-> status_sent_q && (outstanding_q == 8'd1));

  a_done_after_status :
  assert property (done_valid |-> status_back_q && any_job && (done_tag == oldest_tag) &&
      (done_status_failed == (status_detail_q != '0)) && (done_status_detail == status_detail_q));

  a_done_pulse :
  assert property (done_valid |=> !done_valid);

  a_done_follows_completion :
  assert property (b_valid && (b_kind == KT_WR_STATUS) |=> done_valid);

  // INPUT ORDER
  // Beats of a job that is not aborted come in subcarrier, symbol, layer-group order.
  logic [   KtTagW-1:0] llr_tag_q;
  logic                 llr_seen_q;
  logic [    KtScW-1:0] llr_sc_q;
  logic [KtSymbolW-1:0] llr_symbol_q;
  logic [          2:0] llr_quad_q;
  logic [    KtScW-1:0] exp_sc;
  logic [KtSymbolW-1:0] exp_symbol;
  logic [          2:0] exp_quad;
  logic [          2:0] quads;
  logic                 llr_new_job;

  assign quads = 3'((ctx[llr_tag].layers + 5'd3) >> 2);
  assign llr_new_job = !llr_seen_q || (llr_tag != llr_tag_q);

  always_comb begin
    exp_sc = llr_sc_q;
    exp_symbol = llr_symbol_q;
    exp_quad = llr_quad_q + 3'd1;
    if (exp_quad == quads) begin
      exp_quad   = '0;
      exp_symbol = llr_symbol_q + 1'b1;
      if (exp_symbol == 4'(KtSymbols)) begin
        exp_symbol = '0;
        exp_sc = llr_sc_q + 1'b1;
      end
    end
    if (llr_new_job) begin
      exp_sc = '0;
      exp_symbol = '0;
      exp_quad = '0;
    end
  end

  // A start on the last tag seen clears the record, because a job may reuse the tag of the job
  // before it. That job's last beat cannot clear it, as an aborted job may never send it.
  always_ff @(posedge clk) begin
    if (!rst_n || (job_valid && job_ready && (job_tag == llr_tag_q))) begin
      llr_seen_q <= 1'b0;
    end else if (llr_fire && !llr_transform && !abort[llr_tag]) begin
      llr_seen_q <= 1'b1;
      llr_tag_q <= llr_tag;
      llr_sc_q <= llr_sc;
      llr_symbol_q <= llr_symbol;
      llr_quad_q <= exp_quad;
    end
  end

  a_llr_order :
  assert property (llr_fire && !llr_transform && !abort[llr_tag] |-> (llr_sc == exp_sc) && (llr_symbol == exp_symbol));

  a_llr_job_last :
  assert property (llr_fire && !llr_transform && !abort[llr_tag] |-> llr_job_last == ((exp_quad == quads - 3'd1) &&
      (llr_symbol == 4'(KtSymbols - 1)) &&
      (32'(llr_sc) == 12 * 32'(ctx[llr_tag].rb_count) - 1)));

  for (genvar lane = 0; lane < KtLanesPerBeat; lane++) begin : g_lane
    logic [4:0] layer;
    assign layer = {exp_quad, 2'(lane)};

    a_lane_layer :
    assert property (llr_fire && !llr_transform && !abort[llr_tag] |-> (llr_lane[lane].valid == (layer < ctx[llr_tag].layers)) &&
        (!llr_lane[lane].valid || ((llr_lane[lane].layer == layer[3:0]) &&
        (llr_lane[lane].modulation == kt_mod_e'(ctx[llr_tag].modulation[layer[3:0]])))));
  end

  logic [KtTagW-1:0] stat_tag_q;
  logic              stat_seen_q;
  logic [ KtScW-1:0] stat_sc_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (job_valid && job_ready && (job_tag == stat_tag_q))) begin
      stat_seen_q <= 1'b0;
    end else if (stat_fire && !abort[stat_tag]) begin
      stat_seen_q <= 1'b1;
      stat_tag_q  <= stat_tag;
      stat_sc_q   <= stat_sc;
    end
  end

  a_stat_order :
  assert property (stat_fire && !abort[stat_tag] |-> (stat_sc == ((!stat_seen_q || (stat_tag != stat_tag_q)) ?
      '0 : stat_sc_q + 1'b1)) && (stat_job_last == (32'(stat_sc) == 12 * 32'(ctx[stat_tag].rb_count) - 1)));

  // INTERNALS
  a_bank_one_side :
  assert property (!(drain_re && (|fill_we) && (drain_half == fill_half)));

  // The upper RAM of a lane bank aliases addresses past the bank's end.
  for (genvar lane = 0; lane < KtLanesPerBeat; lane++) begin : g_fill_inside
    a_fill_inside :
    assert property (fill_we[lane] |-> (32'(fill_addr[lane]) < PackBankWords));
  end

  a_drain_inside :
  assert property (drain_re |-> (32'(drain_addr) < PackBankWords));

  a_group_room :
  assert property (group_push |-> group_push_ready);

  a_group_layers :
  assert property (group_push |-> (group_layers != '0) && (group_layers <= 5'(KtMaxLayers)));

  a_order_room :
  assert property (order_push |-> order_push_ready);

  // COVERAGE
  c_llr_dropped :
  cover property (llr_fire && abort[llr_tag]);

  c_stat_dropped :
  cover property (stat_fire && abort[stat_tag]);

  c_halted_request :
  cover property (halted ##1 !halted ##[1:8] req_fire);

  c_write_error :
  cover property (b_valid && (b_kind != KT_WR_STATUS) && (b_detail != '0));

  c_status_failed :
  cover property (done_valid && done_status_failed);

  c_precoder_error :
  cover property (b_valid && (b_kind == KT_WR_PRECODER) && (b_detail != '0));

  c_precoder_burst :
  cover property (req_fire && (req_kind == KT_WR_PRECODER) && (req_beats == 9'd4));

  c_precoder_held :
  cover property (prec_valid && !prec_ready);

  c_fence :
  cover property (fence_valid);

  c_scratch_error :
  cover property (b_valid && (b_kind == KT_WR_SCRATCH) && (b_detail != '0));

  // an LLR completion with an error after the fence, nearly always of a transform-pass write
  c_pass_error :
  cover property (b_valid && (b_kind == KT_WR_LLR) && (b_detail != '0) && fenced_q);

  c_pass_held :
  cover property (llr_valid && llr_transform && !llr_ready);

  c_both_banks :
  cover property (drain_re && (|fill_we));

  // context fields the checks above do not read
  logic unused_data;
  assign unused_data = ^{w_data, job_ctx};

endmodule
