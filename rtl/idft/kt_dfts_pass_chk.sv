// Assertions and cover points for kt_dfts_pass, attached by bind.
module kt_dfts_pass_chk
  import kt_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic         [        KtTags-1:0] abort,
    input logic                              fence_valid,
    input logic         [        KtTagW-1:0] fence_tag,
    input logic                              fence_pending,
    input logic                              active,
    input logic         [        KtTagW-1:0] pass_tag,
    input logic         [   KtMaxLayers-1:0] pass_mask,
    input logic                              start,
    input logic                              sinr_valid,
    input logic         [      KtLayerW-1:0] sinr_layer,
    input logic         [        KtTagW-1:0] sinr_tag,
    input logic                              req_valid,
    input logic                              req_ready,
    input logic         [       KtAddrW-1:0] req_addr,
    input logic         [      KtBeatsW-1:0] req_beats,
    input kt_rd_route_t                      req_route,
    input logic                              out_valid,
    input logic                              out_ready,
    input logic         [        KtTagW-1:0] out_tag,
    input logic         [         KtScW-1:0] out_sc,
    input logic         [     KtSymbolW-1:0] out_symbol,
    input logic                              out_job_last,
    input logic                              out_transform,
    input kt_re_lane_t  [KtLanesPerBeat-1:0] out_lane,
    input logic                              result_valid,
    input logic         [        KtTagW-1:0] result_tag,
    input logic                              row_head_valid,
    input logic         [        KtTagW-1:0] row_head_tag,
    input logic                              beat_push,
    input logic                              beat_push_ready,
    input logic                              tap_v,
    input logic         [        KtTagW-1:0] tap_tag,
    input logic                              col_active,
    input logic         [        KtTagW-1:0] col_tag,
    input logic                              done_valid,
    input logic         [        KtTagW-1:0] done_tag
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  logic [KtTags-1:0] fenced;  // fence seen, pass not yet over
  logic [KtMaxLayers-1:0] sinr_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced <= '0;
      sinr_seen <= '0;
    end else begin
      for (int t = 0; t < KtTags; t++) begin
        if (fence_valid && fence_tag == KtTagW'(t)) begin
          fenced[t] <= 1'b1;
        end else if ((done_valid && done_tag == KtTagW'(t)) || (!active && !fence_pending)) begin
          fenced[t] <= 1'b0;
        end
      end
      if (start) begin
        sinr_seen <= '0;
      end else if (sinr_valid) begin
        sinr_seen[sinr_layer] <= 1'b1;
      end
    end
  end

  // FENCE AND READS
  a_fence_single :
  assert property (fence_valid |-> !fence_pending);

  a_read_after_fence :
  assert property (req_valid |-> fenced[req_route.tag] && req_route.dst == KT_DST_SCRATCH);

  a_read_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_beats, req_route}
  ));

  a_read_aligned :
  assert property (req_valid |-> req_addr[6:0] == '0 && req_beats != '0);

  // AVERAGED SINR
  a_sinr_once :
  assert property (sinr_valid |-> !sinr_seen[sinr_layer] && pass_mask[sinr_layer]);

  a_sinr_of_pass :
  assert property (sinr_valid |-> active && sinr_tag == pass_tag);

  a_sinr_before_beat :
  assert property (out_valid && !abort[out_tag] |-> sinr_seen[out_lane[0].layer]);

  // TRANSFORM BEATS
  a_beat_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      {out_tag, out_sc, out_symbol, out_job_last, out_lane}
  ));

  a_beat_format :
  assert property (out_valid |-> out_transform && out_sc[1:0] == 2'b00 &&
      out_symbol < KtSymbolW'(KtSymbols));

  a_beat_one_layer :
  assert property (out_valid |-> out_lane[0].valid && out_lane[1].valid && out_lane[2].valid &&
      out_lane[3].valid && out_lane[1].layer == out_lane[0].layer &&
      out_lane[2].layer == out_lane[0].layer && out_lane[3].layer == out_lane[0].layer &&
      out_lane[1].mu == out_lane[0].mu && out_lane[3].erase == out_lane[0].erase);

  a_beat_of_pass :
  assert property (out_valid && !abort[out_tag] |-> active && out_tag == pass_tag &&
      pass_mask[out_lane[0].layer]);

  a_beat_space :
  assert property (beat_push |-> beat_push_ready);

  a_row_known :
  assert property (result_valid |-> row_head_valid && row_head_tag == result_tag);

  // COLLECTOR AND HOLD
  a_collector_alone :
  assert property (tap_v && col_active && tap_tag != col_tag |-> abort[col_tag]);

  a_done_of_pass :
  assert property (done_valid |-> !active || done_tag != pass_tag);

  c_pass_done :
  cover property (done_valid);

  c_pass_aborted :
  cover property (active && abort[pass_tag]);

  c_read_stalled :
  cover property (req_valid && !req_ready);

  c_beat_stalled :
  cover property (out_valid && !out_ready);

endmodule
