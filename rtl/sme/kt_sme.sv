// Equalization stream of the small-matrix engine, with the per-layer gain and fault entries.
module kt_sme
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           kt_ctx_if.user              ctx,
           kt_mat_if.dst               mat,
           kt_re_if.src                re,
           kt_stat_if.src              stat,
    output logic          [KtTags-1:0] busy_tag,

    // shared product array, operands a cycle after mac_issue
    input  logic                          mac_yield,
    output logic                          mac_issue,
    output kt_row_t  [KtLanesPerBeat-1:0] mac_a,
    output kt_row_t                       mac_b,
    output logic                          mac_split,
    input  kt_cdot_t [KtLanesPerBeat-1:0] mac_sum,
    input  kt_cdot_t [KtLanesPerBeat-1:0] mac_high
);

  localparam int Buffers = 2;
  localparam int Groups = KtMaxLayers / KtLanesPerBeat;
  localparam int GroupW = $clog2(Groups);
  localparam int LayersW = KtLayerW + 1;  // U, 1 to 16
  localparam int RowW = $bits(kt_cm18_t) * KtMaxLayers;
  localparam int XDepth = Buffers * Groups;
  localparam int YDepth = Buffers << (KtSymbolW - 1);  // buffer and symbol pair form the address
  localparam int XShiftW = 7;
  localparam int PendingW = $clog2(KtMaxLayers + 1);
  localparam int LaneLatency = 7;
  localparam int HalfTerms = KtMaxLayers / 2;
  localparam int PackedLayers = HalfTerms;  // two symbols per issue up to here
  localparam int Sides = 2;
  // Beats are issued only against free FIFO space, so the datapath never
  // stalls. The depth covers the RAM read, the lanes and the credit loop,
  // and lets a packed issue run ahead of the demapper while the step
  // engine takes the array.
  localparam int ReDepth = LaneLatency + 9;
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
    logic                   packed_pair;    // second beat at symbol + 1
    logic                   switch_side;    // last group of its symbol
    logic                   job_last;
    logic [LayersW-1:0]     layers;
    logic                   erase_all;
    logic                   erase_all_odd;
    logic [KtMaxLayers-1:0] zero_column;
  } beat_meta_t;

  typedef struct packed {
    logic [KtTagW-1:0]                tag;
    logic [KtScW-1:0]                 sc;
    logic [KtSymbolW-1:0]             symbol;
    logic                             job_last;
    logic                             switch_side;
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
  kt_cm18_t [Sides-1:0][KtMaxLayers-1:0] y_rows;
  kt_cm18_t [KtMaxLayers-1:0] row_masked;
  logic comp_packed;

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

  // The Y rows of even and odd symbols sit in two RAMs, so that a packed
  // issue reads the two symbols of a pair at once.
  for (genvar p = 0; p < Sides; p++) begin : g_y_bank
    logic read_here;

    assign read_here = issue && (comp_packed || symbol[0] == 1'(p));

    kt_ram_1r1w #(
        .WIDTH(RowW),
        .DEPTH(YDepth)
    ) u_y_ram (
        .clk    (clk),
        .rd_en  (read_here),
        .rd_addr({comp_sel, symbol[KtSymbolW-1:1]}),
        .rd_data(y_rows[p]),
        .wr_en  (y_write && mat.row[0] == 1'(p)),
        .wr_addr({load_sel, mat.row[KtSymbolW-1:1]}),
        .wr_data(row_masked)
    );
  end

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
  logic [ReCountW-1:0] occupancy[Sides];
  logic stat_room;
  logic [GroupW-1:0] last_group;

  assign comp_info = info_q[comp_sel];
  assign comp_abort = ctx.abort[comp_info.tag];
  assign comp_ready = state[comp_sel] == BufFull && pending[comp_sel] == '0;
  assign last_group = GroupW'((comp_info.layers - LayersW'(1)) >> GroupW);
  assign comp_packed = comp_info.layers <= LayersW'(PackedLayers);
  assign first_beat = symbol == '0 && group == '0;
  assign last_beat = symbol == KtSymbolW'(comp_packed ? KtSymbols - 2 : KtSymbols - 1)
      && group == last_group;
  assign issue = comp_ready && !comp_abort && !mac_yield && occupancy[0] < ReCountW'(ReDepth)
      && (!comp_packed || occupancy[1] < ReCountW'(ReDepth)) && (!first_beat || stat_room);
  assign mac_issue = issue;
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
          symbol <= symbol + (comp_packed ? KtSymbolW'(2) : KtSymbolW'(1));
        end else begin
          group <= group + 1'b1;
        end
      end
    end
  end

  // BEAT PIPELINE
  // A packed issue carries layers 4g to 4g+3 of symbols s and s+1, one
  // symbol in each half of every lane.
  localparam int SumStage = LaneLatency - 2;  // exact sums in this stage

  logic [LaneLatency:0] pipe_valid;
  logic [LaneLatency:0] pipe_packed;
  logic [LaneLatency:0] pipe_sel;  // buffer of each beat
  beat_meta_t pipe_meta[LaneLatency+1];
  logic signed [XShiftW-1:0] lane_x_shift[SumStage+1][KtLanesPerBeat];
  kt_iq16_t lane_x[Sides][KtLanesPerBeat];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid  <= '0;
      pipe_packed <= '0;
    end else begin
      pipe_valid  <= {pipe_valid[LaneLatency-1:0], issue};
      pipe_packed <= {pipe_packed[LaneLatency-1:0], issue && comp_packed};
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
    pipe_meta[0].packed_pair <= comp_packed;
    pipe_meta[0].switch_side <= comp_packed && group == last_group;
    pipe_meta[0].job_last <= comp_info.job_last && last_beat;
    pipe_meta[0].layers <= comp_info.layers;
    pipe_meta[0].erase_all <= comp_info.clip_channel || comp_info.failed
        || 1'(comp_info.clip_sample >> symbol);
    pipe_meta[0].erase_all_odd <= comp_info.clip_channel || comp_info.failed
        || 1'(comp_info.clip_sample >> (symbol + 1'b1));
    pipe_meta[0].zero_column <= comp_info.zero_column;
    for (int s = 1; s <= LaneLatency; s++) begin
      pipe_meta[s] <= pipe_meta[s-1];
    end
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      lane_x_shift[0][k] <= param_x_shift[comp_sel][{group, GroupW'(k)}];
      for (int s = 1; s <= SumStage; s++) begin
        lane_x_shift[s][k] <= lane_x_shift[s-1][k];
      end
    end
  end

  // ARRAY OPERANDS
  always_comb begin
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      mac_a[k] = pipe_packed[0] ? {x_rows[k][HalfTerms-1:0], x_rows[k][HalfTerms-1:0]} : x_rows[k];
    end
    if (pipe_packed[0]) begin
      mac_b = {y_rows[1][HalfTerms-1:0], y_rows[0][HalfTerms-1:0]};
    end else begin
      mac_b = y_rows[pipe_meta[0].symbol[0]];
    end
    mac_split = pipe_packed[0];
  end

  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_lane
    kt_sme_round u_round_even (
        .clk    (clk),
        .sum_i  (mac_sum[k].i),
        .sum_q  (mac_sum[k].q),
        .x_shift(lane_x_shift[SumStage][k]),
        .x      (lane_x[0][k])
    );

    kt_sme_round u_round_odd (
        .clk    (clk),
        .sum_i  (mac_high[k].i),
        .sum_q  (mac_high[k].q),
        .x_shift(lane_x_shift[SumStage][k]),
        .x      (lane_x[1][k])
    );
  end

  // BEAT OUTPUT
  // The per-layer values are read as the beat leaves the lanes. A new
  // subcarrier in the same buffer writes them no earlier than the gain
  // latency after its first row, which is later than the last beat of the
  // previous one leaves. Side 0 takes every beat of an unpacked issue and
  // the even symbol of a packed one, side 1 the odd symbol.
  beat_meta_t out_meta;
  re_beat_t push_beat[Sides];
  re_beat_t fifo_head[Sides];
  re_beat_t head_beat;
  logic push_valid;
  logic drop;
  logic [Sides-1:0] push_side;
  logic [Sides-1:0] drop_side;
  logic [Sides-1:0] pop_side;
  logic [Sides-1:0] fifo_ready;
  logic [Sides-1:0] fifo_valid;
  logic [ReCountW-1:0] fifo_count[Sides];
  logic read_side;  // side of the next beat on the link
  logic head_valid;
  logic push;

  assign out_meta = pipe_meta[LaneLatency];
  assign push_valid = pipe_valid[LaneLatency];
  assign drop = push_valid && ctx.abort[out_meta.tag];
  assign push = push_valid && !drop;
  assign push_side = {push && pipe_packed[LaneLatency], push};
  assign drop_side = {drop && pipe_packed[LaneLatency], drop};

  always_comb begin
    for (int p = 0; p < Sides; p++) begin
      push_beat[p].tag = out_meta.tag;
      push_beat[p].sc = out_meta.sc;
      push_beat[p].symbol = out_meta.symbol + KtSymbolW'(p);
      push_beat[p].job_last = out_meta.job_last && (p == 1 || !out_meta.packed_pair);
      push_beat[p].switch_side = out_meta.switch_side;
      for (int k = 0; k < KtLanesPerBeat; k++) begin
        logic [KtLayerW-1:0] layer;
        layer = {out_meta.group, GroupW'(k)};
        push_beat[p].lane[k] = '0;
        if (LayersW'(layer) < out_meta.layers) begin
          push_beat[p].lane[k].valid = 1'b1;
          push_beat[p].lane[k].layer = layer;
          push_beat[p].lane[k].modulation = kt_mod_e'(ctx.ctx[out_meta.tag].modulation[layer]);
          push_beat[p].lane[k].erase = (p == 1 ? out_meta.erase_all_odd : out_meta.erase_all)
              || out_meta.zero_column[layer];
          push_beat[p].lane[k].x = lane_x[p][k];
          push_beat[p].lane[k].mu = param_mu[pipe_sel[LaneLatency]][layer];
          push_beat[p].lane[k].scale = param_scale[pipe_sel[LaneLatency]][layer];
          push_beat[p].lane[k].shift = param_shift[pipe_sel[LaneLatency]][layer];
        end
      end
    end
  end

  for (genvar p = 0; p < Sides; p++) begin : g_side
    kt_fifo #(
        .WIDTH($bits(re_beat_t)),
        .DEPTH(ReDepth)
    ) u_re_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push_side[p]),
        .in_ready (fifo_ready[p]),
        .in_data  (push_beat[p]),
        .out_valid(fifo_valid[p]),
        .out_ready(pop_side[p]),
        .out_data (fifo_head[p]),
        .count    (fifo_count[p])
    );
  end

  // A head beat of an aborted job is discarded on either side unless it is
  // already on the link, because a beat once offered stays until it is
  // taken. The link reads side 0 until a taken beat that ends a symbol of a
  // packed issue, then side 1 for the same groups of the next symbol.
  //
  // An abort can drop the rest of a pair in the lanes, so the link may wait
  // on a side that gets no more beats of the job. Every job starts on side
  // 0, so read_side returns to 0 while the job of the last taken beat is
  // aborted and no beat is offered. A side 1 beat is held off in that
  // cycle, because it can be the next job's.
  logic [KtTagW-1:0] link_tag;  // tag of the last taken beat
  logic [Sides-1:0] discard_side;
  logic re_offered;
  logic re_discard;
  logic realign;
  logic take;

  assign head_beat = fifo_head[read_side];
  assign head_valid = fifo_valid[read_side];
  assign realign = ctx.abort[link_tag] && !re_offered;

  always_comb begin
    for (int p = 0; p < Sides; p++) begin
      discard_side[p] = fifo_valid[p] && ctx.abort[fifo_head[p].tag]
          && !(re_offered && read_side == 1'(p));
    end
  end

  assign re_discard = |discard_side;
  assign re.valid = head_valid && !discard_side[read_side] && !(realign && read_side);
  assign take = re.valid && re.ready;
  assign pop_side[0] = (take && !read_side) || discard_side[0];
  assign pop_side[1] = (take && read_side) || discard_side[1];
  assign re.tag = head_beat.tag;
  assign re.sc = head_beat.sc;
  assign re.symbol = head_beat.symbol;
  assign re.job_last = head_beat.job_last;
  assign re.transform = 1'b0;
  assign re.lane = head_beat.lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_offered <= 1'b0;
      read_side  <= 1'b0;
      link_tag   <= '0;
      for (int p = 0; p < Sides; p++) begin
        occupancy[p] <= '0;
      end
    end else begin
      re_offered <= re.valid && !re.ready;
      if (take) begin
        link_tag <= head_beat.tag;
      end
      if (take && head_beat.switch_side) begin
        read_side <= !read_side;
      end else if (realign) begin
        read_side <= 1'b0;
      end
      occupancy[0] <= occupancy[0] + ReCountW'(issue) - ReCountW'(drop_side[0])
          - ReCountW'(pop_side[0]);
      occupancy[1] <= occupancy[1] + ReCountW'(issue && comp_packed) - ReCountW'(drop_side[1])
          - ReCountW'(pop_side[1]);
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
  localparam int HeldW = $clog2(Sides * ReDepth + 1);

  logic [     HeldW-1:0] beats_held[KtTags];
  logic [StatCountW-1:0] stats_held[KtTags];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < KtTags; t++) begin
        beats_held[t] <= '0;
        stats_held[t] <= '0;
      end
    end else begin
      for (int t = 0; t < KtTags; t++) begin
        beats_held[t] <= beats_held[t]
            + (issue && comp_info.tag == KtTagW'(t) ? HeldW'(comp_packed) + HeldW'(1) : '0)
            - (drop && out_meta.tag == KtTagW'(t) ? HeldW'(drop_side[1]) + HeldW'(1) : '0)
            - HeldW'(pop_side[0] && fifo_head[0].tag == KtTagW'(t))
            - HeldW'(pop_side[1] && fifo_head[1].tag == KtTagW'(t));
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
  assign unused_inputs = ^{mat.slot, fifo_ready, fifo_count[0], fifo_count[1], stat_fifo_count};

endmodule
