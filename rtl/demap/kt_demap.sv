// LLR demapper, four layer-REs per cycle through a free-running pipeline.
module kt_demap
  import kt_pkg::*;
#(
    parameter bit HasIdft = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
           kt_ctx_if.user              ctx,
           kt_re_if.dst                re,
           kt_llr_if.src               llr,
    output logic          [KtTags-1:0] busy_tag
);

  localparam int LaneLatency = 9;
  localparam int Latency = LaneLatency + 1;  // input register, lane stages
  // Beats are accepted only against free FIFO space, so the pipeline never
  // stalls. The depth covers the pipeline and the round trip of the credit.
  localparam int Depth = Latency + 2;
  localparam int OccupancyW = $clog2(Depth + 1);

  // A lane of a DFT-s-OFDM layer on a retirement beat carries its raw x~ in
  // place of LLRs, for the scratch rows of the transform pass.
  typedef struct packed {
    logic                valid;
    logic [KtLayerW-1:0] layer;
    kt_mod_e             modulation;
    logic                raw;
    kt_iq16_t            raw_x;       // zero where erased
  } lane_head_t;

  typedef struct packed {
    logic [KtTagW-1:0]               tag;
    logic [KtScW-1:0]                sc;
    logic [KtSymbolW-1:0]            symbol;
    logic                            job_last;
    logic                            transform;
    lane_head_t [KtLanesPerBeat-1:0] lane;
  } beat_head_t;

  typedef struct packed {
    logic [KtTagW-1:0]                 tag;
    logic [KtScW-1:0]                  sc;
    logic [KtSymbolW-1:0]              symbol;
    logic                              job_last;
    logic                              transform;
    kt_llr_lane_t [KtLanesPerBeat-1:0] lane;
  } llr_beat_t;

  // CREDIT
  logic [OccupancyW-1:0] occupancy;
  logic accept;
  logic keep_in;
  logic push;
  logic drop;
  logic pop;

  assign re.ready = occupancy < OccupancyW'(Depth);
  assign accept   = re.valid && re.ready;
  assign keep_in  = accept && !ctx.abort[re.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OccupancyW'(keep_in) - OccupancyW'(drop) - OccupancyW'(pop);
    end
  end

  // RAW LANES
  logic [KtLanesPerBeat-1:0] lane_raw;

  always_comb begin
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      lane_raw[k] = HasIdft && !re.transform && re.lane[k].valid &&
          ctx.ctx[re.tag].dfts[re.lane[k].layer];
    end
  end

  // INPUT REGISTER
  logic in_valid;
  beat_head_t in_head;
  kt_re_lane_t [KtLanesPerBeat-1:0] in_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= keep_in;
    end
  end

  // The register takes the link on every cycle, because a load enable on
  // the accept would put the handshake in front of every bit. Only beats
  // counted in in_valid are used downstream.
  always_ff @(posedge clk) begin
    in_head.tag <= re.tag;
    in_head.sc <= re.sc;
    in_head.symbol <= re.symbol;
    in_head.job_last <= re.job_last;
    in_head.transform <= re.transform;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      in_head.lane[k].valid <= re.lane[k].valid;
      in_head.lane[k].layer <= re.lane[k].layer;
      in_head.lane[k].modulation <= re.lane[k].modulation;
      in_head.lane[k].raw <= lane_raw[k];
      in_head.lane[k].raw_x <= (lane_raw[k] && !re.lane[k].erase) ? re.lane[k].x : '0;
    end
    in_lane <= re.lane;
  end

  // LANES
  logic [KtLanesPerBeat-1:0][KtMaxQm-1:0][KtLlrW-1:0] lane_llr;

  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_lane
    kt_demap_lane u_lane (
        .clk       (clk),
        .x         (in_lane[k].x),
        .mu        (in_lane[k].mu),
        .scale     (in_lane[k].scale),
        .shift     (in_lane[k].shift),
        .modulation(in_lane[k].modulation),
        .erase     (in_lane[k].erase || !in_lane[k].valid),
        .llr       (lane_llr[k])
    );
  end

  // HEADER DELAY
  logic [LaneLatency-1:0] stage_valid;
  beat_head_t stage_head[LaneLatency];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LaneLatency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_head[0] <= in_head;
    for (int s = 1; s < LaneLatency; s++) begin
      stage_head[s] <= stage_head[s-1];
    end
  end

  // OUTPUT FIFO
  beat_head_t out_head;
  llr_beat_t push_beat;
  llr_beat_t head_beat;
  logic fifo_ready;
  logic fifo_valid;
  logic [$clog2(Depth+1)-1:0] fifo_count;

  assign out_head = stage_head[LaneLatency-1];
  assign drop = stage_valid[LaneLatency-1] && ctx.abort[out_head.tag];
  assign push = stage_valid[LaneLatency-1] && !drop;

  always_comb begin
    push_beat.tag = out_head.tag;
    push_beat.sc = out_head.sc;
    push_beat.symbol = out_head.symbol;
    push_beat.job_last = out_head.job_last;
    push_beat.transform = out_head.transform;
    for (int k = 0; k < KtLanesPerBeat; k++) begin
      push_beat.lane[k].valid = out_head.lane[k].valid;
      push_beat.lane[k].layer = out_head.lane[k].layer;
      push_beat.lane[k].modulation = out_head.lane[k].modulation;
      push_beat.lane[k].llr = out_head.lane[k].raw ? (KtMaxQm * KtLlrW)'(out_head.lane[k].raw_x) :
          lane_llr[k];
    end
  end

  kt_fifo #(
      .WIDTH($bits(llr_beat_t)),
      .DEPTH(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (push_beat),
      .out_valid(fifo_valid),
      .out_ready(pop),
      .out_data (head_beat),
      .count    (fifo_count)
  );

  // OUTPUT
  // A head beat of an aborted job is discarded unless it is already on the
  // link, because a beat once offered stays until it is taken.
  logic offered;
  logic discard;

  assign discard = fifo_valid && ctx.abort[head_beat.tag] && !offered;
  assign llr.valid = fifo_valid && !discard;
  assign pop = (llr.valid && llr.ready) || discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
    end else begin
      offered <= llr.valid && !llr.ready;
    end
  end

  assign llr.tag = head_beat.tag;
  assign llr.sc = head_beat.sc;
  assign llr.symbol = head_beat.symbol;
  assign llr.job_last = head_beat.job_last;
  assign llr.transform = head_beat.transform;
  assign llr.lane = head_beat.lane;

  // TOKENS PER TAG
  logic [OccupancyW-1:0] held[KtTags];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < KtTags; t++) begin
        held[t] <= '0;
      end
    end else begin
      for (int t = 0; t < KtTags; t++) begin
        held[t] <= held[t] + OccupancyW'(keep_in && re.tag == KtTagW'(t))
            - OccupancyW'(drop && out_head.tag == KtTagW'(t))
            - OccupancyW'(pop && head_beat.tag == KtTagW'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      busy_tag[t] = held[t] != '0;
    end
  end

  logic unused_fifo;
  assign unused_fifo = fifo_ready ^ (^fifo_count);

endmodule
