// Assertions and cover points for kt_sme, attached by bind.
module kt_sme_chk
  import kt_pkg::*;
#(
    parameter  int RE_DEPTH     = 10,
    parameter  int LANE_LATENCY = 6,
    localparam int ReCountW     = $clog2(RE_DEPTH + 1),
    localparam int HeldW        = $clog2(2 * RE_DEPTH + 1),
    localparam int Stages       = LANE_LATENCY + 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             mat_valid,
    input logic                             mat_ready,
    input logic                             mat_is_mf,
    input logic        [      KtLayerW-1:0] mat_row,
    input logic                             mat_last,
    input logic                             write,
    input logic        [        KtTagW-1:0] row_tag,
    input logic        [         KtScW-1:0] row_sc,
    input logic        [               4:0] row_layers,
    input logic                             load_sel,
    input logic        [               1:0] load_state,
    input logic        [        KtTagW-1:0] load_tag,
    input logic        [         KtScW-1:0] load_sc,
    input logic                             re_valid,
    input logic                             re_ready,
    input logic        [        KtTagW-1:0] re_tag,
    input logic        [         KtScW-1:0] re_sc,
    input logic        [     KtSymbolW-1:0] re_symbol,
    input logic                             re_job_last,
    input kt_re_lane_t [KtLanesPerBeat-1:0] re_lane,
    input logic                             stat_valid,
    input logic                             stat_ready,
    input kt_sc_stat_t                      stat_stat,
    input logic        [      ReCountW-1:0] occupancy_even,
    input logic        [      ReCountW-1:0] occupancy_odd,
    input logic                             push,
    input logic                             push_odd,
    input logic        [               1:0] fifo_ready,
    input logic        [      ReCountW-1:0] fifo_count_even,
    input logic        [      ReCountW-1:0] fifo_count_odd,
    input logic                             stat_push,
    input logic                             stat_room,
    input logic                             gain_valid,
    input logic                             gain_sel,
    input logic        [        Stages-1:0] pipe_valid,
    input logic        [        Stages-1:0] pipe_packed,
    input logic        [        Stages-1:0] pipe_sel,
    input logic                             re_discard,
    input logic        [        KtTags-1:0] abort,
    input logic                             read_side,
    input logic                             re_offered,
    input logic        [        KtTagW-1:0] link_tag,
    input logic        [               1:0] fifo_valid,
    input logic        [        KtTagW-1:0] head_tag_even,
    input logic        [        KtTagW-1:0] head_tag_odd,
    input logic        [               1:0] discard_side,
    input logic        [               1:0] pop_side,
    input logic        [         HeldW-1:0] beats_held     [KtTags],
    input logic                             stat_discard,
    input logic        [        KtTags-1:0] busy_tag
);

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateLoading = 2'd1;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // ROW ORDER FROM THE SCHEDULER
  // X rows 0 to U-1, then Y rows 0 to 11, last on Y row 11.
  logic next_is_mf;
  logic [KtLayerW-1:0] next_row;

  always_ff @(posedge clk) begin
    if (write) begin
      if (mat_is_mf) begin
        next_is_mf <= 1'b1;
        next_row   <= mat_row + 1'b1;
      end else if (5'(mat_row) + 5'd1 == row_layers) begin
        next_is_mf <= 1'b1;
        next_row   <= '0;
      end else begin
        next_is_mf <= 1'b0;
        next_row   <= mat_row + 1'b1;
      end
    end
  end

  a_first_row :
  assert property (write && load_state == StateFree |-> !mat_is_mf && mat_row == '0);

  a_row_order :
  assert property (write && load_state == StateLoading
                   |-> mat_is_mf == next_is_mf && mat_row == next_row);

  a_same_subcarrier :
  assert property (write && load_state == StateLoading
                   |-> row_tag == load_tag && row_sc == load_sc);

  a_last_row :
  assert property (write |-> mat_last == (mat_is_mf && mat_row == KtLayerW'(KtSymbols - 1)));

  a_layers_range :
  assert property (write |-> row_layers >= 5'd1 && row_layers <= 5'(KtMaxLayers));

  a_matrix_row_range :
  assert property (write && !mat_is_mf |-> 5'(mat_row) < row_layers);

  // HANDSHAKES
  a_control_known :
  assert property (!$isunknown({mat_ready, re_valid, stat_valid, busy_tag}));

  a_re_known :
  assert property (re_valid |-> !$isunknown({re_tag, re_sc, re_symbol, re_job_last, re_lane}));

  a_stat_known :
  assert property (stat_valid |-> !$isunknown(stat_stat));

  a_re_held :
  assert property (re_valid && !re_ready |=> re_valid && $stable(
      {re_tag, re_sc, re_symbol, re_job_last, re_lane}
  ));

  a_stat_held :
  assert property (stat_valid && !stat_ready |=> stat_valid && $stable(stat_stat));

  // CREDIT AND FIFOS
  a_occupancy_range :
  assert property (occupancy_even <= ReCountW'(RE_DEPTH) && occupancy_odd <= ReCountW'(RE_DEPTH));

  // Every issued beat is counted from issue until it is dropped or leaves the FIFO, so the count
  // must equal the beats in the lanes plus those in the FIFO. The range check alone misses a count
  // that drifts upwards, which only lowers the issue rate. A packed issue carries a beat of each
  // side.
  a_occupancy_exact :
  assert property (int'(occupancy_even) == $countones(pipe_valid) + int'(fifo_count_even));

  a_occupancy_odd_exact :
  assert property (int'(occupancy_odd) == $countones(pipe_packed) + int'(fifo_count_odd));

  a_packed_valid :
  assert property ((pipe_packed & ~pipe_valid) == '0);

  a_push_has_room :
  assert property (push |-> fifo_ready[0]);

  a_push_odd_has_room :
  assert property (push_odd |-> push && fifo_ready[1]);

  a_stat_has_room :
  assert property (stat_push |-> stat_room);

  // A beat in flight reads the per-layer values of its buffer, which must
  // not change before it leaves the lanes.
  a_no_gain_write_under_beat :
  assert property (gain_valid |-> (pipe_valid & (gain_sel ? pipe_sel : ~pipe_sel)) == '0);

  a_load_sel_known :
  assert property (!$isunknown(load_sel));

  // ABORT DISCARDS
  // A head of an aborted job leaves at once on either side, unless the link
  // offers it. Side 1 holds only odd symbols, so a subcarrier's first beat
  // is read from side 0.
  logic [1:0] head_aborted;

  assign head_aborted = {abort[head_tag_odd], abort[head_tag_even]};

  for (genvar p = 0; p < 2; p++) begin : g_side
    a_aborted_head_leaves :
    assert property (fifo_valid[p] && head_aborted[p] && !(re_offered && read_side == 1'(p))
                     |-> discard_side[p] && pop_side[p]);

    a_discard_aborted :
    assert property (discard_side[p] |-> fifo_valid[p] && head_aborted[p]);
  end

  a_offered_not_discarded :
  assert property (re_offered |-> !discard_side[read_side]);

  a_side_one_odd :
  assert property (re_valid && read_side |-> re_symbol[0]);

  // A link left on side 1 by an aborted job returns to side 0 before
  // anything else is offered.
  a_realign :
  assert property (abort[link_tag] && !re_offered && read_side |-> !re_valid ##1 !read_side);

  // TOKENS
  // Every beat from issue to its drop or pop is held by its tag.
  int held_total;
  int beats_inside;

  always_comb begin
    held_total = 0;
    for (int t = 0; t < KtTags; t++) begin
      held_total = held_total + int'(beats_held[t]);
    end
    beats_inside = $countones(pipe_valid) + $countones(pipe_packed) + int'(fifo_count_even) +
        int'(fifo_count_odd);
  end

  a_beats_held_exact :
  assert property (held_total == beats_inside);

  a_busy_on_beat :
  assert property (re_valid |-> busy_tag[re_tag]);

  a_busy_on_record :
  assert property (stat_valid |-> busy_tag[stat_stat.tag]);

  // BEAT CONTENT
  a_job_last_symbol :
  assert property (re_valid && re_job_last |-> re_symbol == KtSymbolW'(KtSymbols - 1));

  a_symbol_range :
  assert property (re_valid |-> re_symbol < KtSymbolW'(KtSymbols));

  a_first_lane_valid :
  assert property (re_valid |-> re_lane[0].valid);

  for (genvar k = 0; k < KtLanesPerBeat; k++) begin : g_lane
    a_lane_layer :
    assert property (re_valid && re_lane[k].valid |-> re_lane[k].layer[1:0] == 2'(k));

    a_lane_mu_range :
    assert property (re_valid && re_lane[k].valid |-> re_lane[k].mu <= KtMuW'(1 << 16));

    if (k > 0) begin : g_after_first
      a_lanes_contiguous :
      assert property (re_valid && re_lane[k].valid |-> re_lane[k-1].valid);
    end
  end

  a_fault_reserved_zero :
  assert property (stat_valid |-> stat_stat.fault[KtFaultW-1:KtFaultPromoted+1] == '0);

  a_clipped_range :
  assert property (stat_valid |-> stat_stat.clipped_res <= 4'(KtSymbols));

  // COVERAGE
  c_beat_backpressure :
  cover property (re_valid && !re_ready);

  c_record_backpressure :
  cover property (stat_valid && !stat_ready);

  c_credit_full :
  cover property (occupancy_even == ReCountW'(RE_DEPTH));

  c_packed_credit_full :
  cover property (occupancy_odd == ReCountW'(RE_DEPTH));

  c_input_stalled :
  cover property (mat_valid && !mat_ready);

  c_beat_discarded :
  cover property (re_discard);

  c_discard_both_sides :
  cover property (discard_side == 2'b11);

  c_realign_from_side_1 :
  cover property (abort[link_tag] && !re_offered && read_side);

  c_record_discarded :
  cover property (stat_discard);

  c_loaded_record :
  cover property (stat_valid && stat_stat.fault[KtFaultLoaded]);

  c_failed_record :
  cover property (stat_valid && stat_stat.fault[KtFaultFailed]);

  c_sixteen_layers :
  cover property (re_valid && re_lane[3].valid && re_lane[3].layer == 4'd15);

endmodule
