// Transform pass of DFT-s-OFDM layers: averaged gain, scratch rows through the IDFT, transform beats.
module kt_dfts_pass
  import kt_pkg::*;
  import kt_dfts_tables_pkg::*;
#(
    parameter int Slots = 32,
    parameter int RowDepth = 16  // rows inside the IDFT
) (
    input  logic                        clk,
    input  logic                        rst_n,
           kt_ctx_if.user               ctx,
           kt_re_if.mon                 tap,
           kt_llr_if.mon                llr_tap,
           kt_dfts_if.pass              link,
           kt_rd_if.client              rd,
           kt_re_if.src                 out,
           kt_hold_if.pass              hold,
    output logic           [KtTags-1:0] busy_tag
);

  localparam int SumW = 28;
  localparam int QuotW = SumW - 2;
  localparam int RecipLowW = 14;
  localparam int RecipHighW = KtDftsRecipW - RecipLowW;
  localparam int QuotLowW = 13;
  localparam int QuotHighW = QuotW - QuotLowW;
  localparam int ProductW = QuotW + KtDftsRecipW;
  localparam int SixNW = 11;
  localparam int PendingW = $clog2(KtMaxLayers + 1);
  localparam int RowCountW = $clog2(RowDepth + 1);
  localparam int BeatDepth = 2;
  localparam int BeatCountW = $clog2(BeatDepth + 1);
  localparam int XShiftW = 7;

  typedef logic [KtMaxLayers-1:0] layer_mask_t;

  function automatic layer_mask_t dfts_layers(layer_mask_t dfts, logic [4:0] layers);
    return dfts & ~(layer_mask_t'('1) << layers);
  endfunction

  // COLLECTOR
  // Passive tap of the SME link: mu16 of symbol 0 summed per DFT-s-OFDM layer,
  // and the erased (layer, symbol) pairs. The scheduler hold keeps every other
  // job off the link from the job's first RE until its pass is done.
  logic tap_take;
  logic tap_v;
  logic [KtTagW-1:0] tap_tag;
  logic [KtSymbolW-1:0] tap_symbol;
  kt_re_lane_t [KtLanesPerBeat-1:0] tap_lane;
  layer_mask_t tap_mask;
  logic col_active;
  logic [KtTagW-1:0] col_tag;
  logic col_clear;
  logic fresh;
  logic [1:0] tap_group;
  logic [SumW-1:0] sums[KtMaxLayers];
  logic [KtSymbols-1:0] erased[KtMaxLayers];
  logic [SumW-1:0] lane_sum[KtLanesPerBeat];

  assign tap_take = tap.valid && tap.ready && !tap.transform && dfts_layers(
      ctx.ctx[tap.tag].dfts, ctx.ctx[tap.tag].layers
  ) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_v <= 1'b0;
    end else begin
      tap_v <= tap_take;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_take) begin
      tap_tag <= tap.tag;
      tap_symbol <= tap.symbol;
      tap_lane <= tap.lane;
      tap_mask <= dfts_layers(ctx.ctx[tap.tag].dfts, ctx.ctx[tap.tag].layers);
    end
  end

  assign fresh = !col_active || col_tag != tap_tag;
  assign tap_group = tap_lane[0].layer[KtLayerW-1:2];

  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_lane_sum
    assign lane_sum[k] = (fresh ? '0 : sums[{tap_group, 2'(k)}]) + SumW'(tap_lane[k].mu);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_active <= 1'b0;
      col_tag <= '0;
      for (int l = 0; l < KtMaxLayers; l++) begin
        sums[l]   <= '0;
        erased[l] <= '0;
      end
    end else if (tap_v) begin
      col_active <= 1'b1;
      col_tag <= tap_tag;
      for (int l = 0; l < KtMaxLayers; l++) begin
        logic hit;
        hit = tap_lane[l%4].valid && tap_group == 2'(l / 4) && tap_mask[l];
        if (hit) begin
          if (tap_symbol == '0) begin
            sums[l] <= lane_sum[l%4];
          end else if (fresh) begin
            sums[l] <= '0;
          end
          erased[l] <= (fresh ? '0 : erased[l]) | (KtSymbols'(tap_lane[l%4].erase) << tap_symbol);
        end else if (fresh) begin
          sums[l]   <= '0;
          erased[l] <= '0;
        end
      end
    end else if (col_clear) begin
      col_active <= 1'b0;
    end
  end

  // PASS CONTROL
  logic fence_pending;
  logic [KtTagW-1:0] fence_tag;
  logic active;
  logic [KtTagW-1:0] pass_tag;
  logic start;
  logic drop_fence;
  logic pass_abort;
  logic read_idle;
  logic done;
  layer_mask_t fence_mask;

  assign fence_mask = dfts_layers(ctx.ctx[fence_tag].dfts, ctx.ctx[fence_tag].layers);
  assign drop_fence = fence_pending && !active && (ctx.abort[fence_tag] || fence_mask == '0);
  assign start = fence_pending && !active && read_idle && !drop_fence;
  assign pass_abort = active && ctx.abort[pass_tag];
  assign done = llr_tap.valid && llr_tap.ready && llr_tap.transform && llr_tap.job_last &&
      active && llr_tap.tag == pass_tag;
  assign col_clear = (done && col_tag == pass_tag) || (col_active && ctx.abort[col_tag]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_pending <= 1'b0;
      fence_tag <= '0;
      active <= 1'b0;
      pass_tag <= '0;
    end else begin
      if (link.fence_valid) begin
        fence_pending <= 1'b1;
        fence_tag <= link.fence_tag;
      end else if (start || drop_fence) begin
        fence_pending <= 1'b0;
      end
      if (start) begin
        active   <= 1'b1;
        pass_tag <= fence_tag;
      end else if (done || (pass_abort && read_idle)) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold.done_valid <= 1'b0;
    end else begin
      hold.done_valid <= done;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      hold.done_tag <= pass_tag;
    end
  end

  // AVERAGED GAIN
  // mu_bar16 = floor((Sigma + 6 N) / 12 N), as floor(floor((Sigma + 6 N) / 4) m / 2^s)
  // with the length's constant reciprocal.
  layer_mask_t pass_mask;
  kt_mod_e param_modulation;
  kt_dfts_recip_t recip;
  logic [SixNW-1:0] six_n;
  logic [KtLayerW:0] param_index;
  logic param_issue;
  logic params_done;
  logic [PendingW-1:0] param_pending;
  logic v0;
  logic v1;
  logic v2;
  logic v3;
  logic v4;
  logic [KtLayerW-1:0] layer0;
  logic [KtLayerW-1:0] layer1;
  logic [KtLayerW-1:0] layer2;
  logic [KtLayerW-1:0] layer3;
  logic [KtLayerW-1:0] layer4;
  logic [QuotW-1:0] quotient0;
  logic [QuotLowW+RecipLowW-1:0] product_ll1;
  logic [QuotLowW+RecipHighW-1:0] product_lh1;
  logic [QuotHighW+RecipLowW-1:0] product_hl1;
  logic [QuotHighW+RecipHighW-1:0] product_hh1;
  logic [ProductW-1:0] partial_low2;
  logic [ProductW-1:0] partial_high2;
  logic [ProductW-1:0] product3;
  logic [KtMuW-1:0] nu4;
  logic [SumW-1:0] rounded_sum;

  assign pass_mask = dfts_layers(ctx.ctx[pass_tag].dfts, ctx.ctx[pass_tag].layers);
  assign param_issue = active && !param_index[KtLayerW] && pass_mask[param_index[KtLayerW-1:0]];
  assign param_modulation = kt_mod_e'(ctx.ctx[pass_tag].modulation[layer4]);
  assign rounded_sum = sums[param_index[KtLayerW-1:0]] + SumW'(six_n);

  always_ff @(posedge clk) begin
    if (start) begin
      recip <= kt_dfts_recip(ctx.ctx[fence_tag].rb_count);
      six_n <= (SixNW'(ctx.ctx[fence_tag].rb_count) << 2) + (SixNW'(ctx.ctx[fence_tag].rb_count) << 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_index <= '1;
      v0 <= 1'b0;
      v1 <= 1'b0;
      v2 <= 1'b0;
      v3 <= 1'b0;
      v4 <= 1'b0;
    end else begin
      if (start) begin
        param_index <= '0;
      end else if (!param_index[KtLayerW]) begin
        param_index <= param_index + 1'b1;
      end
      v0 <= param_issue;
      v1 <= v0;
      v2 <= v1;
      v3 <= v2;
      v4 <= v3;
    end
  end

  always_ff @(posedge clk) begin
    quotient0 <= rounded_sum[SumW-1:2];
    layer0 <= param_index[KtLayerW-1:0];
    product_ll1 <= (QuotLowW + RecipLowW)'(quotient0[QuotLowW-1:0]) *
        (QuotLowW + RecipLowW)'(recip.multiplier[RecipLowW-1:0]);
    product_lh1 <= (QuotLowW + RecipHighW)'(quotient0[QuotLowW-1:0]) *
        (QuotLowW + RecipHighW)'(recip.multiplier[KtDftsRecipW-1:RecipLowW]);
    product_hl1 <= (QuotHighW + RecipLowW)'(quotient0[QuotW-1:QuotLowW]) *
        (QuotHighW + RecipLowW)'(recip.multiplier[RecipLowW-1:0]);
    product_hh1 <= (QuotHighW + RecipHighW)'(quotient0[QuotW-1:QuotLowW]) *
        (QuotHighW + RecipHighW)'(recip.multiplier[KtDftsRecipW-1:RecipLowW]);
    layer1 <= layer0;
    partial_low2 <= ProductW'(product_ll1) + (ProductW'(product_lh1) << RecipLowW);
    partial_high2 <= (ProductW'(product_hl1) << QuotLowW) +
        (ProductW'(product_hh1) << (QuotLowW + RecipLowW));
    layer2 <= layer1;
    product3 <= partial_low2 + partial_high2;
    layer3 <= layer2;
    nu4 <= KtMuW'(1 << 16) - KtMuW'(product3 >> recip.shift);
    layer4 <= layer3;
  end

  // SINR AND LLR SCALE
  // The SME's gain unit forms them from nu_bar as a noise term with exponent
  // -16 on a unit diagonal, so the rule is the one of every CP-OFDM subcarrier.
  logic gain_valid;
  logic [KtLayerW-1:0] gain_layer;
  logic [KtMuW-1:0] gain_mu;
  logic [KtScaleW-1:0] gain_scale;
  logic signed [KtShiftW-1:0] gain_shift;
  logic [KtRhoW-1:0] gain_rho;
  logic [KtMuW-1:0] param_mu[KtMaxLayers];
  logic [KtScaleW-1:0] param_scale[KtMaxLayers];
  logic signed [KtShiftW-1:0] param_shift[KtMaxLayers];
  logic early_valid;
  logic early_sel;
  logic [KtLayerW-1:0] early_layer;
  logic [KtRhoW-1:0] early_rho;
  logic signed [XShiftW-1:0] early_x_shift;
  logic gain_sel;

  kt_sme_gain u_gain (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (v4),
      .in_sel       (1'b0),
      .in_layer     (layer4),
      .in_diag      (KtMantW'(1)),
      .in_noise     (KtNoiseW'(nu4)),
      .in_noise_exp (-KtShiftW'(16)),
      .in_loaded    (1'b0),
      .in_failed    (1'b0),
      .in_step_err  ('0),
      .in_inv_exp   ('0),
      .in_layer_exp ('0),
      .in_exp_h     ('0),
      .in_exp_y     ('0),
      .in_mf_exp    ('0),
      .in_modulation(param_modulation),
      .in_llr_scale (ctx.ctx[pass_tag].llr_scale),
      .early_valid  (early_valid),
      .early_sel    (early_sel),
      .early_layer  (early_layer),
      .early_rho    (early_rho),
      .early_x_shift(early_x_shift),
      .out_valid    (gain_valid),
      .out_sel      (gain_sel),
      .out_layer    (gain_layer),
      .out_mu       (gain_mu),
      .out_scale    (gain_scale),
      .out_shift    (gain_shift)
  );

  // rho leaves the gain unit a cycle ahead of the LLR scale
  always_ff @(posedge clk) begin
    gain_rho <= early_rho;
  end

  always_ff @(posedge clk) begin
    if (gain_valid) begin
      param_mu[gain_layer] <= gain_mu;
      param_scale[gain_layer] <= gain_scale;
      param_shift[gain_layer] <= gain_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_pending <= '0;
      params_done   <= 1'b0;
    end else begin
      param_pending <= param_pending + PendingW'(param_issue) - PendingW'(gain_valid);
      if (start) begin
        params_done <= 1'b0;
      end else if (param_index[KtLayerW] && param_pending == '0 && !param_issue) begin
        params_done <= active;
      end
    end
  end

  assign link.sinr_valid = gain_valid && !ctx.abort[pass_tag];
  assign link.sinr_tag   = pass_tag;
  assign link.sinr_layer = gain_layer;
  assign link.sinr_rho   = gain_rho;

  // SCRATCH READS
  kt_idft_if feed ();
  kt_idft_if result ();
  logic row_valid;
  logic row_ready;
  logic [KtTagW-1:0] row_tag;
  logic [KtLayerW-1:0] row_layer;
  logic [KtSymbolW-1:0] row_symbol;
  logic row_last;
  logic idft_busy;

  kt_dfts_read #(
      .Slots(Slots)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_tag     (fence_tag),
      .start_base    (ctx.ctx[fence_tag].scratch_addr),
      .start_rb_count(ctx.ctx[fence_tag].rb_count),
      .start_layers  (fence_mask),
      .abort         (pass_abort),
      .rd            (rd),
      .feed          (feed.src),
      .row_valid     (row_valid),
      .row_ready     (row_ready),
      .row_tag       (row_tag),
      .row_layer     (row_layer),
      .row_symbol    (row_symbol),
      .row_last      (row_last),
      .idle          (read_idle)
  );

  // IDFT
  kt_idft u_idft (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (feed.dst),
      .out  (result.src),
      .busy (idft_busy)
  );

  // ROWS IN THE IDFT
  typedef struct packed {
    logic [KtTagW-1:0]    tag;
    logic [KtLayerW-1:0]  layer;
    logic [KtSymbolW-1:0] symbol;
    logic                 last;
  } row_t;

  row_t row_in;
  row_t row_head;
  logic row_head_valid;
  logic row_pop;
  logic [RowCountW-1:0] row_count;
  logic [RowCountW-1:0] rows_of_tag[KtTags];

  assign row_in = '{tag: row_tag, layer: row_layer, symbol: row_symbol, last: row_last};

  kt_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(RowDepth)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_valid),
      .in_ready (row_ready),
      .in_data  (row_in),
      .out_valid(row_head_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (row_count)
  );

  // TRANSFORM BEATS
  typedef struct packed {
    logic [KtTagW-1:0]                tag;
    logic [KtScW-1:0]                 sc;
    logic [KtSymbolW-1:0]             symbol;
    logic                             job_last;
    kt_re_lane_t [KtLanesPerBeat-1:0] lane;
  } beat_t;

  logic discard;
  logic take;
  logic [KtScW-1:0] point;
  kt_iq16_t held_x[KtLanesPerBeat-1];
  logic beat_push;
  logic beat_push_ready;
  beat_t beat_in;
  beat_t beat_head;
  logic beat_valid;
  logic beat_pop;
  logic beat_discard;
  logic beat_offered;
  logic [BeatCountW-1:0] beat_count;
  logic [BeatCountW-1:0] beats_of_tag[KtTags];
  logic beat_full;

  assign discard = result.valid && ctx.abort[result.tag];
  assign beat_full = point[1:0] == 2'd3;
  assign result.ready = discard || (params_done && (!beat_full || beat_push_ready));
  assign take = result.valid && result.ready;
  assign beat_push = take && beat_full && !discard;
  assign row_pop = take && result.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point <= '0;
    end else if (take) begin
      point <= result.last ? '0 : point + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !beat_full) begin
      held_x[point[1:0]] <= '{q: result.im, i: result.re};
    end
  end

  always_comb begin
    kt_mod_e row_modulation;
    row_modulation = kt_mod_e'(ctx.ctx[row_head.tag].modulation[row_head.layer]);
    beat_in.tag = row_head.tag;
    beat_in.sc = {point[KtScW-1:2], 2'b00};
    beat_in.symbol = row_head.symbol;
    beat_in.job_last = row_head.last && result.last;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      beat_in.lane[k].valid = 1'b1;
      beat_in.lane[k].layer = row_head.layer;
      beat_in.lane[k].modulation = row_modulation;
      beat_in.lane[k].erase = 1'(erased[row_head.layer] >> row_head.symbol);
      beat_in.lane[k].x = (k == KtLanesPerBeat - 1) ? '{q: result.im, i: result.re} : held_x[k];
      beat_in.lane[k].mu = param_mu[row_head.layer];
      beat_in.lane[k].scale = param_scale[row_head.layer];
      beat_in.lane[k].shift = param_shift[row_head.layer];
    end
  end

  kt_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (beat_push_ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_head),
      .count    (beat_count)
  );

  // A head beat of an aborted job is dropped unless it is already offered.
  assign beat_discard = beat_valid && ctx.abort[beat_head.tag] && !beat_offered;
  assign out.valid = beat_valid && !beat_discard;
  assign beat_pop = (out.valid && out.ready) || beat_discard;
  assign out.tag = beat_head.tag;
  assign out.sc = beat_head.sc;
  assign out.symbol = beat_head.symbol;
  assign out.job_last = beat_head.job_last;
  assign out.transform = 1'b1;
  assign out.lane = beat_head.lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_offered <= 1'b0;
    end else begin
      beat_offered <= out.valid && !out.ready;
    end
  end

  // BUSY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < KtTags; t++) begin
        rows_of_tag[t]  <= '0;
        beats_of_tag[t] <= '0;
      end
    end else begin
      for (int t = 0; t < KtTags; t++) begin
        rows_of_tag[t] <= rows_of_tag[t] + RowCountW'(row_valid && row_ready && row_tag == KtTagW'(t))
            - RowCountW'(row_pop && row_head.tag == KtTagW'(t));
        beats_of_tag[t] <= beats_of_tag[t] + BeatCountW'(beat_push && beat_in.tag == KtTagW'(t))
            - BeatCountW'(beat_pop && beat_head.tag == KtTagW'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      busy_tag[t] = (col_active && col_tag == KtTagW'(t)) ||
          (fence_pending && fence_tag == KtTagW'(t)) || (active && pass_tag == KtTagW'(t)) ||
          rows_of_tag[t] != '0 || beats_of_tag[t] != '0;
    end
  end

  logic unused_pass;
  assign unused_pass = ^{gain_sel, early_valid, early_sel, early_layer, early_x_shift, idft_busy,
      row_count, row_head_valid, beat_count, rounded_sum[1:0], result.tag,
      result.rb_count, llr_tap.sc, llr_tap.symbol, llr_tap.lane, tap.sc, tap.job_last};

endmodule
