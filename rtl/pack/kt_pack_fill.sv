// Fill side of the LLR gather: places every layer-RE in the filling bank and closes groups.
module kt_pack_fill
  import kt_pkg::*;
  import kt_pack_pkg::*;
#(
    parameter bit HasIdft = 1'b1
) (
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,
    kt_llr_if.dst  llr,

    // JOB OF THE FILL SIDE
    input  logic              job_valid,
    input  logic [KtTagW-1:0] job_tag,
    input  logic              job_no_data,
    output logic              job_next,

    // BANK WRITES
    output logic                                         bank_half,
    output logic [KtLanesPerBeat-1:0]                    bank_we,
    output logic [KtLanesPerBeat-1:0][PackBankAddrW-1:0] bank_addr,
    output logic [KtLanesPerBeat-1:0][    PackWordW-1:0] bank_data,

    // FULL GROUPS
    input  logic           [1:0] groups_held,
    output logic                 group_valid,
    output kt_pack_group_t       group,

    // TRANSFORM BEATS
    output logic               pass_valid,
    input  logic               pass_ready,
    output kt_pack_pass_beat_t pass_beat
);

  localparam int Lanes = KtLanesPerBeat;

  // Positions of retirement beats come from the fill side's own counters, and
  // only transform beats keep theirs.
  typedef struct packed {
    logic [KtTagW-1:0]               tag;
    logic                            transform;
    logic [KtSymbolW-1:0]            symbol;
    logic [KtScW-1:0]                sc;
    logic                            job_last;
    logic [KtLayerW-1:0]             layer;
    kt_mod_e                         modulation;
    logic [Lanes-1:0][PackWordW-1:0] llr;
  } beat_t;

  typedef enum logic [1:0] {
    FillIdle,
    FillRun,
    FillNext
  } fill_state_e;

  // INPUT REGISTER
  beat_t beat_in;
  beat_t beat;
  logic  beat_valid;
  logic  beat_ready;

  always_comb begin
    beat_in.tag = llr.tag;
    beat_in.transform = HasIdft && llr.transform;
    beat_in.symbol = HasIdft ? llr.symbol : '0;
    beat_in.sc = HasIdft ? llr.sc : '0;
    beat_in.job_last = HasIdft && llr.job_last;
    beat_in.layer = HasIdft ? llr.lane[0].layer : '0;
    beat_in.modulation = HasIdft ? llr.lane[0].modulation : KT_MOD_QPSK;
    for (int lane = 0; lane < Lanes; lane++) beat_in.llr[lane] = llr.lane[lane].llr;
  end

  // position fields of the link, compared with the counters by the checker only
  logic unused_position;
  always_comb begin
    unused_position = ^{llr.sc, llr.symbol, llr.job_last, llr.transform};
    for (int lane = 0; lane < Lanes; lane++) begin
      unused_position ^= ^{llr.lane[lane].valid, llr.lane[lane].layer, llr.lane[lane].modulation};
    end
  end

  kt_skid #(
      .WIDTH($bits(beat_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (llr.valid),
      .in_ready (llr.ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  // JOB STATE
  fill_state_e state_q;
  logic [KtTagW-1:0] tag_q;
  logic [4:0] layers_q;
  kt_pack_geom_t geom_q;
  logic [Lanes-1:0][PackBankAddrW-1:0] lane_words_q;  // i x 3G

  // position of the next beat
  logic [2:0] quad_q;  // layers 4 quad to 4 quad + 3
  logic [KtSymbolW-1:0] symbol_q;
  logic [3:0] sc_q;  // subcarrier within the RB
  logic [PackGroupRbW-1:0] rb_q;  // RB within the group
  logic [KtRbW-1:0] rb_left_q;  // RBs of the job not yet closed, this one included
  logic [PackGroupRbW-1:0] group_last_q;  // last RB of the current group
  logic [KtRbW-1:0] rb_base_q;
  logic [PackRunWordsW-1:0] sc_word_q;  // subcarrier within the group over 4
  logic [PackBankAddrW-1:0] symbol_base_q;
  logic [PackBankAddrW-1:0] quad_base_q;
  logic half_q;

  logic held_full;
  logic close_pending;
  logic drop;
  logic accept;
  logic quad_end;
  logic symbol_end;
  logic rb_end;
  logic job_end;
  logic group_end;
  logic job_empty;

  assign close_pending = group_valid;
  assign held_full = (3'(groups_held) + 3'(close_pending)) >= 3'd2;

  // Tokens of an aborted job are taken and dropped wherever the fill side is.
  // Transform beats pass by the gather, whatever job the fill side is on.
  assign drop = beat_valid && ctx.abort[beat.tag];
  assign accept = beat_valid && !drop && !beat.transform && (state_q == FillRun) &&
      (beat.tag == tag_q) && !ctx.abort[tag_q] && !held_full;
  assign pass_valid = beat_valid && !drop && beat.transform;
  assign beat_ready = drop || accept || (pass_valid && pass_ready);

  assign pass_beat = '{
          tag: beat.tag,
          symbol: beat.symbol,
          sc: beat.sc,
          job_last: beat.job_last,
          layer: beat.layer,
          modulation: beat.modulation,
          llr: beat.llr
      };

  assign quad_end = (quad_q == geom_q.beats - 3'd1);
  assign symbol_end = quad_end && (symbol_q == 4'(KtSymbols - 1));
  assign rb_end = symbol_end && (sc_q == 4'(KtScPerRb - 1));
  assign job_end = rb_end && (rb_left_q == KtRbW'(1));
  assign group_end = rb_end && ((rb_q == group_last_q) || job_end);

  assign job_next = (state_q == FillNext);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FillIdle;
    end else begin
      unique case (state_q)
        FillIdle: begin
          if (job_valid) state_q <= (job_no_data || job_empty) ? FillNext : FillRun;
        end
        FillRun: begin
          if (ctx.abort[tag_q] || (accept && job_end)) state_q <= FillNext;
        end
        default: state_q <= FillIdle;
      endcase
    end
  end

  // JOB SETUP AND POSITION
  // A context of 17 to 31 layers is gathered as 16 layers. Its beats still
  // come ceil(U / 4) to a subcarrier and symbol, and the lanes of layers 16
  // and up are taken and dropped. At 29 to 31 layers the beat count of the
  // geometry wraps to 0, so quad_end still falls on the eighth beat. A context
  // of 0 layers has no LLR beats.
  kt_pack_geom_t job_geom;
  logic [4:0] job_layers;

  // GROUP SIZE
  // A group takes G RBs, but G + 1 to 2 G - 1 RBs left are split into two
  // groups, the larger first. The last group then fills while the one before it
  // drains, which shortens the job's tail behind its last beat.
  function automatic logic [PackGroupRbW-1:0] group_last(input logic [KtRbW-1:0] left,
                                                         input logic [PackGroupRbW-1:0] rbs);
    logic [KtRbW:0] wide_left;
    logic [KtRbW:0] wide_rbs;
    wide_left = (KtRbW + 1)'(left);
    wide_rbs  = (KtRbW + 1)'(rbs);
    if ((wide_left > wide_rbs) && (wide_left < {wide_rbs[KtRbW-1:0], 1'b0})) begin
      return PackGroupRbW'((left - 1'b1) >> 1);
    end
    return rbs - 1'b1;
  endfunction

  assign job_geom = kt_pack_geom(ctx.ctx[job_tag].layers);
  assign job_layers = ctx.ctx[job_tag].layers[4] ? 5'(KtMaxLayers) : ctx.ctx[job_tag].layers;
  assign job_empty = (ctx.ctx[job_tag].layers == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_q <= 1'b0;
      tag_q <= '0;
      layers_q <= '0;
      geom_q <= '0;
      lane_words_q <= '0;
      quad_q <= '0;
      symbol_q <= '0;
      sc_q <= '0;
      rb_q <= '0;
      rb_left_q <= '0;
      group_last_q <= '0;
      rb_base_q <= '0;
      sc_word_q <= '0;
      symbol_base_q <= '0;
      quad_base_q <= '0;
    end else if ((state_q == FillIdle) && job_valid) begin
      tag_q <= job_tag;
      layers_q <= job_layers;
      geom_q <= job_geom;
      lane_words_q[0] <= '0;
      lane_words_q[1] <= PackBankAddrW'(job_geom.run_words);
      lane_words_q[2] <= PackBankAddrW'({job_geom.run_words, 1'b0});
      lane_words_q[3] <= PackBankAddrW'({job_geom.run_words, 1'b0}) + PackBankAddrW'(job_geom.run_words);
      quad_q <= '0;
      symbol_q <= '0;
      sc_q <= '0;
      rb_q <= '0;
      rb_left_q <= ctx.ctx[job_tag].rb_count;
      group_last_q <= group_last(ctx.ctx[job_tag].rb_count, job_geom.group_rbs);
      rb_base_q <= '0;
      sc_word_q <= '0;
      symbol_base_q <= '0;
      quad_base_q <= '0;
    end else if (accept) begin
      if (!quad_end) begin
        quad_q <= quad_q + 3'd1;
        quad_base_q <= quad_base_q + geom_q.quad_words;
      end else begin
        quad_q <= '0;
        quad_base_q <= '0;
        if (!symbol_end) begin
          symbol_q <= symbol_q + 1'b1;
          symbol_base_q <= symbol_base_q + PackBankAddrW'(geom_q.symbol_words);
        end else begin
          symbol_q <= '0;
          symbol_base_q <= '0;
          sc_q <= rb_end ? '0 : sc_q + 4'd1;
          if (sc_q[1:0] == 2'd3) sc_word_q <= sc_word_q + 1'b1;
          if (rb_end) begin
            rb_left_q <= rb_left_q - 1'b1;
            rb_q <= rb_q + 1'b1;
          end
          if (group_end) begin
            rb_q <= '0;
            group_last_q <= group_last(rb_left_q - 1'b1, geom_q.group_rbs);
            sc_word_q <= '0;
            rb_base_q <= rb_base_q + KtRbW'(rb_q) + KtRbW'(1);
            half_q <= !half_q;
          end
        end
      end
    end
  end

  // BANK WRITE STAGE
  // Layer l of subcarrier k sits in lane bank (k + l) mod 4, so the four lanes of
  // a beat hit four banks and a run reads four subcarriers per word address.
  logic [Lanes-1:0] lane_live;
  logic [Lanes-1:0][PackBankAddrW-1:0] lane_addr;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_live[lane] = ({quad_q, 2'(lane)} < 5'(layers_q));
      lane_addr[lane] = symbol_base_q + quad_base_q + lane_words_q[lane] + PackBankAddrW'(sc_word_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_we <= '0;
      group_valid <= 1'b0;
    end else begin
      for (int bank = 0; bank < Lanes; bank++) begin
        bank_we[bank] <= accept && lane_live[2'(bank)-sc_q[1:0]];
      end
      group_valid <= accept && group_end;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      bank_half <= half_q;
      for (int bank = 0; bank < Lanes; bank++) begin
        bank_addr[bank] <= lane_live[2'(bank)-sc_q[1:0]] ? lane_addr[2'(bank)-sc_q[1:0]] : '0;
        bank_data[bank] <= beat.llr[2'(bank)-sc_q[1:0]];
      end
      group <= '{
          half: half_q,
          tag: tag_q,
          rb_base: rb_base_q,
          rbs: rb_q + 1'b1,
          layers: layers_q,
          run_words: geom_q.run_words
      };
    end
  end

endmodule
