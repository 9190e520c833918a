// Assertions and cover points for kt_demap, attached by bind.
module kt_demap_chk
  import kt_pkg::*;
#(
    parameter  int DEPTH      = 12,
    localparam int OccupancyW = $clog2(DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              re_valid,
    input logic                              re_ready,
    input logic                              llr_valid,
    input logic                              llr_ready,
    input logic         [        KtTagW-1:0] llr_tag,
    input logic         [         KtScW-1:0] llr_sc,
    input logic         [     KtSymbolW-1:0] llr_symbol,
    input logic                              llr_job_last,
    input logic                              llr_transform,
    input logic         [   KtMaxLayers-1:0] llr_dfts,       // DFT-s-OFDM layers of the beat's job
    input kt_llr_lane_t [KtLanesPerBeat-1:0] llr_lane,
    input logic         [    OccupancyW-1:0] occupancy,
    input logic                              push,
    input logic                              fifo_ready,
    input logic                              discard,
    input logic         [        KtTags-1:0] busy_tag
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // HANDSHAKES
  a_control_known :
  assert property (!$isunknown({re_ready, llr_valid, busy_tag}));

  a_llr_known :
  assert property (llr_valid |-> !$isunknown(
      {llr_tag, llr_sc, llr_symbol, llr_job_last, llr_transform, llr_lane}
  ));

  a_llr_held :
  assert property (llr_valid && !llr_ready |=> llr_valid && $stable(
      {llr_tag, llr_sc, llr_symbol, llr_job_last, llr_transform, llr_lane}
  ));

  // CREDIT
  a_occupancy_range :
  assert property (occupancy <= OccupancyW'(DEPTH));

  a_push_has_room :
  assert property (push |-> fifo_ready);

  a_ready_from_credit :
  assert property (re_ready == (occupancy < OccupancyW'(DEPTH)));

  // TOKENS
  a_busy_on_output :
  assert property (llr_valid |-> busy_tag[llr_tag]);

  a_idle_when_empty :
  assert property (occupancy == '0 |-> busy_tag == '0);

  // LANES
  // A raw lane holds x~ in bytes 3:0, so -128 may appear there.
  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_lane
    logic               raw;
    logic [KtMaxQm-1:0] unused_nonzero;
    logic [KtMaxQm-1:0] below_range;

    assign raw = !llr_transform && llr_lane[k].valid && llr_dfts[llr_lane[k].layer];

    always_comb begin
      for (int j = 0; j < KtMaxQm; j++) begin
        unused_nonzero[j] = (j >= (raw ? 4 : 2 * (int'(llr_lane[k].modulation) + 1)) ||
            !llr_lane[k].valid) && llr_lane[k].llr[j] != '0;
        below_range[j] = !raw && (llr_lane[k].llr[j] == KtLlrW'(8'h80));
      end
    end

    a_unused_bytes_zero :
    assert property (llr_valid |-> unused_nonzero == '0);

    a_llr_symmetric :
    assert property (llr_valid |-> below_range == '0);

    c_raw_lane :
    cover property (llr_valid && raw);

    c_qam256 :
    cover property (llr_valid && llr_lane[k].valid && llr_lane[k].modulation == KT_MOD_QAM256);
  end

  // COVERAGE
  c_backpressure :
  cover property (llr_valid && !llr_ready);

  c_full_credit :
  cover property (re_valid && !re_ready);

  c_abort_discard :
  cover property (discard);

endmodule
