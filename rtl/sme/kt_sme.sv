// Small-matrix engine: equalization, per-layer gain, SINR and LLR scale, fault entries.
module kt_sme
  import kt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           kt_ctx_if.user              ctx,
           kt_mat_if.dst               mat,
           kt_re_if.src                re,
           kt_stat_if.src              stat,
    output logic          [KtTags-1:0] busy_tag
);

  localparam int Buffers = 2;
  localparam int Groups = KtMaxLayers / KtLanesPerBeat;
  localparam int GroupW = $clog2(Groups);
  localparam int LayersW = KtLayerW + 1;  // U, 1 to 16
  localparam int RowW = $bits(kt_cm18_t) * KtMaxLayers;
  localparam int XDepth = Buffers * Groups;
  localparam int YDepth = Buffers << KtSymbolW;  // buffer and symbol form the address
  localparam int XShiftW = 7;
  localparam int PendingW = $clog2(KtMaxLayers + 1);
  localparam int LaneLatency = 7;
  // Beats are issued only against free FIFO space, so the datapath never
  // stalls. The depth covers the RAM read, the lanes and the credit loop.
  localparam int ReDepth = LaneLatency + 4;
  localparam int ReCountW = $clog2(ReDepth + 1);
  localparam int StatDepth = 2;
  localparam int StatCountW = $clog2(StatDepth + 1);

  typedef enum logic [1:0] {
    BufFree,
    BufLoading,
    BufFull
  } buf_state_e;

  typedef struct packed {
    logic [KtTagW-1:0]      tag;
    logic [KtScW-1:0]       sc;
    logic                   job_last;
    logic [LayersW-1:0]     layers;
    logic [KtMaxLayers-1:0] zero_column;
    logic                   clip_channel;
    logic [KtSymbols-1:0]   clip_sample;
    logic                   loaded;
    logic                   failed;
    logic                   promoted;
  } sc_info_t;

  typedef struct packed {
    logic [GroupW-1:0]      group;
    logic [KtTagW-1:0]      tag;
    logic [KtScW-1:0]       sc;
    logic [KtSymbolW-1:0]   symbol;
    logic                   job_last;
    logic [LayersW-1:0]     layers;
    logic                   erase_all;
    logic [KtMaxLayers-1:0] zero_column;
  } beat_meta_t;

  typedef struct packed {
    logic [KtTagW-1:0]                tag;
    logic [KtScW-1:0]                 sc;
    logic [KtSymbolW-1:0]             symbol;
    logic                             job_last;
    kt_re_lane_t [KtLanesPerBeat-1:0] lane;
  } re_beat_t;

  // ROW INPUT
  kt_eq_info_t row_info;
  sc_info_t row_flags;
  logic [KtTagW-1:0] row_tag;
  buf_state_e state[Buffers];
  sc_info_t info_q[Buffers];
  logic [PendingW-1:0] pending[Buffers];
  logic load_sel;
  logic load_abort;
  logic accept;
  logic write;
  logic x_write;
  logic y_write;

  assign row_info = mat.info;
  assign row_tag  = row_info.gram.flags.tag;

  always_comb begin
    row_flags.tag = row_tag;
    row_flags.sc = row_info.gram.flags.sc;
    row_flags.job_last = row_info.gram.flags.job_last;
    row_flags.layers = row_info.gram.flags.layers;
    row_flags.zero_column = row_info.gram.flags.zero_column;
    row_flags.clip_channel = row_info.gram.flags.clip_channel;
    row_flags.clip_sample = row_info.gram.flags.clip_sample;
    row_flags.loaded = row_info.loaded;
    row_flags.failed = row_info.failed;
    row_flags.promoted = row_info.promoted;
  end

  // A partly loaded buffer of an aborted job is abandoned, and a free buffer
  // takes a new subcarrier only once the gain pipeline holds none of its
  // layers, so a late result never lands in the next subcarrier.
  assign load_abort = ctx.abort[info_q[load_sel].tag];
  assign mat.ready = (state[load_sel] == BufFree && pending[load_sel] == '0)
      || (state[load_sel] == BufLoading && !load_abort);
  assign accept = mat.valid && mat.ready;
  assign write = accept && !ctx.abort[row_tag];
  assign x_write = write && !mat.is_mf;
  assign y_write = write && mat.is_mf;

  always_ff @(posedge clk) begin
    if (write) begin
      info_q[load_sel] <= row_flags;
    end
  end

  // MATRIX BUFFERS
  // Bank k holds the X rows 4g + k of both buffers, so that one read gives
  // the four rows of a beat. The banks are too shallow for a macro.
  logic issue;
  logic comp_sel;
  logic [GroupW-1:0] group;
  logic [KtSymbolW-1:0] symbol;
  kt_cm18_t [KtLanesPerBeat-1:0][KtMaxLayers-1:0] x_rows;
  kt_cm18_t [KtMaxLayers-1:0] y_row;
  kt_cm18_t [KtMaxLayers-1:0] row_masked;

  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_x_bank
    kt_ram_1r1w #(
        .WIDTH        (RowW),
        .DEPTH        (XDepth),
        .FLOP_MAX_BITS(RowW * XDepth)
    ) u_x_ram (
        .clk    (clk),
        .rd_en  (issue),
        .rd_addr({comp_sel, group}),
        .rd_data(x_rows[k]),
        .wr_en  (x_write && mat.row[GroupW-1:0] == GroupW'(k)),
        .wr_addr({load_sel, mat.row[KtLayerW-1:GroupW]}),
        .wr_data(row_masked)
    );
  end

  // Entries at and above U carry no defined value on the link.
  always_comb begin
    for (int j = 0; j < KtMaxLayers; j++) begin
      row_masked[j] = (j < int'(row_info.gram.flags.layers)) ? mat.data[j] : '0;
    end
  end

  kt_ram_1r1w #(
      .WIDTH(RowW),
      .DEPTH(YDepth)
  ) u_y_ram (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr({comp_sel, symbol}),
      .rd_data(y_row),
      .wr_en  (y_write),
      .wr_addr({load_sel, KtSymbolW'(mat.row)}),
      .wr_data(row_masked)
  );

  // LAYER GAINS
  logic early_valid;
  logic early_sel;
  logic [KtLayerW-1:0] early_layer;
  logic gain_valid;
  logic gain_sel;
  logic [KtLayerW-1:0] gain_layer;
  logic [KtMuW-1:0] gain_mu;
  logic [KtScaleW-1:0] gain_scale;
  logic signed [KtShiftW-1:0] gain_shift;
  logic [KtRhoW-1:0] gain_rho;
  logic signed [XShiftW-1:0] gain_x_shift;

  // The gain operands are registered first, because the link comes straight
  // from the read side of the scheduler's FIFO. To keep the rate at U = 1,
  // rho and x_shift are written one cycle ahead of the other values and
  // release the buffer. The beat reads mu, scale and shift LaneLatency cycles
  // after its issue, long after the last of them lands.
  logic gain_in_valid;
  logic gain_in_sel;
  logic [KtLayerW-1:0] gain_in_layer;
  logic signed [KtMantW-1:0] gain_in_diag;
  logic [KtNoiseW-1:0] gain_in_noise;
  logic signed [KtShiftW-1:0] gain_in_noise_exp;
  logic gain_in_loaded;
  logic gain_in_failed;
  logic [KtStepErrW-1:0] gain_in_step_err;
  logic signed [KtShiftW-1:0] gain_in_inv_exp;
  logic [KtLayerExpW-1:0] gain_in_layer_exp;
  logic [KtBfpExpW-1:0] gain_in_exp_h;
  logic [KtBfpExpW-1:0] gain_in_exp_y;
  logic signed [KtShiftW-1:0] gain_in_mf_exp;
  kt_mod_e gain_in_modulation;
  logic [15:0] gain_in_llr_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_in_valid <= 1'b0;
    end else begin
      gain_in_valid <= x_write;
    end
  end

  // The operands load on every cycle, so the handshake is not their
  // enable. gain_in_valid marks the cycles the gain takes.
  always_ff @(posedge clk) begin
    gain_in_sel <= load_sel;
    gain_in_layer <= mat.row;
    gain_in_diag <= mat.data[mat.row].i;
    gain_in_noise <= row_info.gram.noise[mat.row];
    gain_in_noise_exp <= row_info.gram.noise_exp[mat.row];
    gain_in_loaded <= row_info.loaded;
    gain_in_failed <= row_info.failed;
    gain_in_step_err <= row_info.step_err;
    gain_in_inv_exp <= row_info.inv_exp;
    gain_in_layer_exp <= row_info.gram.layer_exp[mat.row];
    gain_in_exp_h <= row_info.gram.flags.exp_h;
    gain_in_exp_y <= row_info.gram.flags.exp_y;
    gain_in_mf_exp <= row_info.gram.mf_exp;
    gain_in_modulation <= kt_mod_e'(ctx.ctx[row_tag].modulation[mat.row]);
    gain_in_llr_scale <= ctx.ctx[row_tag].llr_scale;
  end

  kt_sme_gain u_gain (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (gain_in_valid),
      .in_sel       (gain_in_sel),
      .in_layer     (gain_in_layer),
      .in_diag      (gain_in_diag),
      .in_noise     (gain_in_noise),
      .in_noise_exp (gain_in_noise_exp),
      .in_loaded    (gain_in_loaded),
      .in_failed    (gain_in_failed),
      .in_step_err  (gain_in_step_err),
      .in_inv_exp   (gain_in_inv_exp),
      .in_layer_exp (gain_in_layer_exp),
      .in_exp_h     (gain_in_exp_h),
      .in_exp_y     (gain_in_exp_y),
      .in_mf_exp    (gain_in_mf_exp),
      .in_modulation(gain_in_modulation),
      .in_llr_scale (gain_in_llr_scale),
      .early_valid  (early_valid),
      .early_sel    (early_sel),
      .early_layer  (early_layer),
      .early_rho    (gain_rho),
      .early_x_shift(gain_x_shift),
      .out_valid    (gain_valid),
      .out_sel      (gain_sel),
      .out_layer    (gain_layer),
      .out_mu       (gain_mu),
      .out_scale    (gain_scale),
      .out_shift    (gain_shift)
  );

  logic [KtMuW-1:0] param_mu[Buffers][KtMaxLayers];
  logic [KtScaleW-1:0] param_scale[Buffers][KtMaxLayers];
  logic signed [KtShiftW-1:0] param_shift[Buffers][KtMaxLayers];
  logic [KtRhoW-1:0] param_rho[Buffers][KtMaxLayers];
  logic signed [XShiftW-1:0] param_x_shift[Buffers][KtMaxLayers];

  always_ff @(posedge clk) begin
    if (gain_valid) begin
      param_mu[gain_sel][gain_layer] <= gain_mu;
      param_scale[gain_sel][gain_layer] <= gain_scale;
      param_shift[gain_sel][gain_layer] <= gain_shift;
    end
    if (early_valid) begin
      param_rho[early_sel][early_layer] <= gain_rho;
      param_x_shift[early_sel][early_layer] <= gain_x_shift;
    end
  end

  // BUFFER STATE
  sc_info_t comp_info;
  logic comp_abort;
  logic comp_ready;
  logic first_beat;
  logic last_beat;
  logic comp_done;
  logic comp_drop;
  logic [ReCountW-1:0] occupancy;
  logic stat_room;
  logic [GroupW-1:0] last_group;

  assign comp_info = info_q[comp_sel];
  assign comp_abort = ctx.abort[comp_info.tag];
  assign comp_ready = state[comp_sel] == BufFull && pending[comp_sel] == '0;
  assign last_group = GroupW'((comp_info.layers - LayersW'(1)) >> GroupW);
  assign first_beat = symbol == '0 && group == '0;
  assign last_beat = symbol == KtSymbolW'(KtSymbols - 1) && group == last_group;
  assign issue = comp_ready && !comp_abort && occupancy < ReCountW'(ReDepth)
      && (!first_beat || stat_room);
  assign comp_done = issue && last_beat;
  assign comp_drop = state[comp_sel] == BufFull && comp_abort;

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    logic load_here;
    logic comp_here;

    assign load_here = load_sel == 1'(b);
    assign comp_here = comp_sel == 1'(b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[b]   <= BufFree;
        pending[b] <= '0;
      end else begin
        if (comp_here && (comp_done || comp_drop)) begin
          state[b] <= BufFree;
        end else if (load_here && state[b] == BufLoading && load_abort) begin
          state[b] <= BufFree;
        end else if (load_here && write && mat.last) begin
          state[b] <= BufFull;
        end else if (load_here && write) begin
          state[b] <= BufLoading;
        end
        pending[b] <= pending[b] + PendingW'(load_here && x_write)
            - PendingW'(early_valid && early_sel == 1'(b));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_sel <= 1'b0;
      comp_sel <= 1'b0;
      symbol <= '0;
      group <= '0;
    end else begin
      if (write && mat.last) begin
        load_sel <= !load_sel;
      end
      if (comp_done || comp_drop) begin
        comp_sel <= !comp_sel;
        symbol <= '0;
        group <= '0;
      end else if (issue) begin
        if (group == last_group) begin
          group  <= '0;
          symbol <= symbol + 1'b1;
        end else begin
          group <= group + 1'b1;
        end
      end
    end
  end

  // BEAT PIPELINE
  logic [LaneLatency:0] pipe_valid;
  logic [LaneLatency:0] pipe_sel;  // buffer of each beat
  beat_meta_t pipe_meta[LaneLatency+1];
  logic signed [XShiftW-1:0] lane_x_shift[KtLanesPerBeat];
  kt_iq16_t lane_x[KtLanesPerBeat];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LaneLatency-1:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_sel <= {pipe_sel[LaneLatency-1:0], comp_sel};
  end

  always_ff @(posedge clk) begin
    pipe_meta[0].group <= group;
    pipe_meta[0].tag <= comp_info.tag;
    pipe_meta[0].sc <= comp_info.sc;
    pipe_meta[0].symbol <= symbol;
    pipe_meta[0].job_last <= comp_info.job_last && last_beat;
    pipe_meta[0].layers <= comp_info.layers;
    pipe_meta[0].erase_all <= comp_info.clip_channel || comp_info.failed
        || comp_info.clip_sample[symbol];
    pipe_meta[0].zero_column <= comp_info.zero_column;
    for (int s = 1; s <= LaneLatency; s++) begin
      pipe_meta[s] <= pipe_meta[s-1];
    end
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      lane_x_shift[k] <= param_x_shift[comp_sel][{group, GroupW'(k)}];
    end
  end

  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_lane
    kt_sme_lane u_lane (
        .clk    (clk),
        .row    (x_rows[k]),
        .column (y_row),
        .x_shift(lane_x_shift[k]),
        .x      (lane_x[k])
    );
  end

  // BEAT OUTPUT
  // The per-layer values are read as the beat leaves the lanes. A new
  // subcarrier in the same buffer writes them no earlier than the gain
  // latency after its first row, which is later than the last beat of the
  // previous one leaves.
  beat_meta_t out_meta;
  re_beat_t push_beat;
  re_beat_t head_beat;
  logic push_valid;
  logic drop;
  logic push;
  logic pop;
  logic re_fifo_ready;
  logic re_fifo_valid;
  logic [$clog2(ReDepth+1)-1:0] re_fifo_count;

  assign out_meta = pipe_meta[LaneLatency];
  assign push_valid = pipe_valid[LaneLatency];
  assign drop = push_valid && ctx.abort[out_meta.tag];
  assign push = push_valid && !drop;

  always_comb begin
    push_beat.tag = out_meta.tag;
    push_beat.sc = out_meta.sc;
    push_beat.symbol = out_meta.symbol;
    push_beat.job_last = out_meta.job_last;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      logic [KtLayerW-1:0] layer;
      layer = {out_meta.group, GroupW'(k)};
      push_beat.lane[k] = '0;
      if (LayersW'(layer) < out_meta.layers) begin
        push_beat.lane[k].valid = 1'b1;
        push_beat.lane[k].layer = layer;
        push_beat.lane[k].modulation = kt_mod_e'(ctx.ctx[out_meta.tag].modulation[layer]);
        push_beat.lane[k].erase = out_meta.erase_all || out_meta.zero_column[layer];
        push_beat.lane[k].x = lane_x[k];
        push_beat.lane[k].mu = param_mu[pipe_sel[LaneLatency]][layer];
        push_beat.lane[k].scale = param_scale[pipe_sel[LaneLatency]][layer];
        push_beat.lane[k].shift = param_shift[pipe_sel[LaneLatency]][layer];
      end
    end
  end

  kt_fifo #(
      .WIDTH($bits(re_beat_t)),
      .DEPTH(ReDepth)
  ) u_re_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (re_fifo_ready),
      .in_data  (push_beat),
      .out_valid(re_fifo_valid),
      .out_ready(pop),
      .out_data (head_beat),
      .count    (re_fifo_count)
  );

  // A head beat of an aborted job is discarded unless it is already on the
  // link, because a beat once offered stays until it is taken.
  logic re_offered;
  logic re_discard;

  assign re_discard = re_fifo_valid && ctx.abort[head_beat.tag] && !re_offered;
  assign re.valid = re_fifo_valid && !re_discard;
  assign pop = (re.valid && re.ready) || re_discard;
  assign re.tag = head_beat.tag;
  assign re.sc = head_beat.sc;
  assign re.symbol = head_beat.symbol;
  assign re.job_last = head_beat.job_last;
  assign re.transform = 1'b0;
  assign re.lane = head_beat.lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_offered <= 1'b0;
      occupancy  <= '0;
    end else begin
      re_offered <= re.valid && !re.ready;
      occupancy  <= occupancy + ReCountW'(issue) - ReCountW'(drop) - ReCountW'(pop);
    end
  end

  // SUBCARRIER RECORD
  // LAYERS has every layer for a clipped channel, a loaded or failed
  // factorization and a subcarrier whose every symbol clipped.
  kt_sc_stat_t stat_record;
  kt_sc_stat_t stat_head;
  logic stat_push;
  logic stat_fifo_valid;
  logic stat_pop;
  logic stat_offered;
  logic stat_discard;
  logic [StatCountW-1:0] stat_fifo_count;
  logic [KtMaxLayers-1:0] layer_mask;
  logic [KtMaxLayers-1:0] zero_layers;
  logic every_layer;

  always_comb begin
    for (int l = 0; l < KtMaxLayers; l++) begin
      layer_mask[l] = LayersW'(l) < comp_info.layers;
    end
  end

  assign zero_layers = comp_info.zero_column & layer_mask;
  assign every_layer = comp_info.clip_channel || comp_info.loaded || comp_info.failed
      || (&comp_info.clip_sample);

  always_comb begin
    stat_record = '0;
    stat_record.tag = comp_info.tag;
    stat_record.sc = comp_info.sc;
    stat_record.job_last = comp_info.job_last;
    stat_record.fault[KtMaxLayers-1:0] = every_layer ? layer_mask : zero_layers;
    stat_record.fault[KtFaultClipSample] = |comp_info.clip_sample;
    stat_record.fault[KtFaultClipChannel] = comp_info.clip_channel;
    stat_record.fault[KtFaultZeroColumn] = |zero_layers;
    stat_record.fault[KtFaultLoaded] = comp_info.loaded;
    stat_record.fault[KtFaultFailed] = comp_info.failed;
    stat_record.fault[KtFaultPromoted] = comp_info.promoted;
    for (int l = 0; l < KtMaxLayers; l++) begin
      stat_record.sinr_valid[l] = layer_mask[l] && !comp_info.clip_channel && !comp_info.failed
          && !comp_info.zero_column[l];
      stat_record.rho[l] = layer_mask[l] ? param_rho[comp_sel][l] : '0;
    end
    for (int t = 0; t < KtSymbols; t++) begin
      stat_record.clipped_res = stat_record.clipped_res + 4'(comp_info.clip_sample[t]);
    end
  end

  assign stat_push = issue && first_beat;

  kt_fifo #(
      .WIDTH($bits(kt_sc_stat_t)),
      .DEPTH(StatDepth)
  ) u_stat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stat_push),
      .in_ready (stat_room),
      .in_data  (stat_record),
      .out_valid(stat_fifo_valid),
      .out_ready(stat_pop),
      .out_data (stat_head),
      .count    (stat_fifo_count)
  );

  assign stat_discard = stat_fifo_valid && ctx.abort[stat_head.tag] && !stat_offered;
  assign stat.valid = stat_fifo_valid && !stat_discard;
  assign stat.stat = stat_head;
  assign stat_pop = (stat.valid && stat.ready) || stat_discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_offered <= 1'b0;
    end else begin
      stat_offered <= stat.valid && !stat.ready;
    end
  end

  // TOKENS PER TAG
  logic [  ReCountW-1:0] beats_held[KtTags];
  logic [StatCountW-1:0] stats_held[KtTags];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < KtTags; t++) begin
        beats_held[t] <= '0;
        stats_held[t] <= '0;
      end
    end else begin
      for (int t = 0; t < KtTags; t++) begin
        beats_held[t] <= beats_held[t] + ReCountW'(issue && comp_info.tag == KtTagW'(t))
            - ReCountW'(drop && out_meta.tag == KtTagW'(t))
            - ReCountW'(pop && head_beat.tag == KtTagW'(t));
        stats_held[t] <= stats_held[t] + StatCountW'(stat_push && comp_info.tag == KtTagW'(t))
            - StatCountW'(stat_pop && stat_head.tag == KtTagW'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      busy_tag[t] = beats_held[t] != '0 || stats_held[t] != '0;
      for (int b = 0; b < Buffers; b++) begin
        if (state[b] != BufFree && info_q[b].tag == KtTagW'(t)) begin
          busy_tag[t] = 1'b1;
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{mat.slot, re_fifo_ready, re_fifo_count, stat_fifo_count};

endmodule
