// Assertions and cover points for kt_precoder, attached by bind.
module kt_precoder_chk
  import kt_pkg::*;
  import kt_precoder_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       chan_valid,
    input logic                                       chan_ready,
    input logic          [           KtAntPairW-1:0]  chan_pair,
    input logic                                       chan_last,
    input logic          [               KtTagW-1:0]  chan_tag,
    input logic          [                KtScW-1:0]  chan_sc,
    input logic                                       inv_valid,
    input logic                                       inv_ready,
    input logic          [             KtLayerW-1:0]  inv_row,
    input logic                                       inv_last,
    input logic                                       inv_is_mf,
    input logic          [               KtTagW-1:0]  inv_tag,
    input logic          [                KtScW-1:0]  inv_sc,
    input logic          [        KtPrecLayersW-1:0]  inv_layers,
    input logic                                       inv_loaded,
    input logic                                       inv_failed,
    input logic                                       out_valid,
    input logic                                       out_ready,
    input logic          [               KtTagW-1:0]  out_tag,
    input logic          [                KtRbW-1:0]  out_rb,
    input logic          [          KtPrecLineW-1:0]  out_line,
    input logic                                       out_last,
    input logic          [            KtWrDataW-1:0]  out_data,
    input logic          [               KtTags-1:0]  busy_tag,
    input logic          [               KtTags-1:0]  drop_tag,
    input logic          [          KtPrecSlotW-1:0]  h_ptr,
    input logic          [          KtPrecSlotW-1:0]  x_ptr,
    input logic          [          KtPrecSlots-1:0]  h_have,
    input logic          [          KtPrecSlots-1:0]  x_full,
    input logic          [          KtPrecSlots-1:0]  issued,
    input logic          [        KtPrecCreditW-1:0]  credit,
    input logic                                       release_valid,
    input logic          [          KtPrecSlotW-1:0]  release_slot
);

  localparam int Queue = 4;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  logic chan_accept;
  logic inv_accept;
  logic out_accept;

  assign chan_accept = chan_valid && chan_ready;
  assign inv_accept = inv_valid && inv_ready;
  assign out_accept = out_valid && out_ready;

  // LINK ORDER
  logic [KtAntPairW:0] next_pair;
  logic [KtLayerW:0]   next_row;
  logic [KtTagW-1:0]   h_tag[KtPrecSlots];
  logic [KtScW-1:0]    h_sc[KtPrecSlots];
  logic [KtTagW-1:0]   x_tag[KtPrecSlots];
  logic [KtScW-1:0]    x_sc[KtPrecSlots];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pair <= '0;
      next_row  <= '0;
    end else begin
      if (chan_accept) begin
        next_pair <= chan_last ? '0 : next_pair + 1'b1;
      end
      if (inv_accept) begin
        next_row <= inv_last ? '0 : next_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chan_accept && next_pair == '0) begin
      h_tag[h_ptr] <= chan_tag;
      h_sc[h_ptr]  <= chan_sc;
    end
    if (inv_accept && next_row == '0) begin
      x_tag[x_ptr] <= inv_tag;
      x_sc[x_ptr]  <= inv_sc;
    end
  end

  a_chan_known :
  assert property (!$isunknown({chan_valid, chan_ready}));

  a_chan_payload_known :
  assert property (chan_valid |-> !$isunknown({chan_pair, chan_last, chan_tag, chan_sc}));

  a_chan_pair_order :
  assert property (chan_valid |-> {1'b0, chan_pair} == next_pair);

  a_chan_antennas :
  assert property (chan_valid && chan_last |-> chan_pair == 5'd7 || chan_pair == 5'd15
                   || chan_pair == 5'd31);

  a_inv_known :
  assert property (!$isunknown({inv_valid, inv_ready}));

  a_inv_payload_known :
  assert property (inv_valid |-> !$isunknown(
      {inv_row, inv_last, inv_is_mf, inv_tag, inv_sc, inv_layers, inv_loaded, inv_failed}
  ));

  a_inv_matrix_rows :
  assert property (inv_valid |-> !inv_is_mf);

  a_inv_row_order :
  assert property (inv_valid |-> {1'b0, inv_row} == next_row);

  a_inv_last_row :
  assert property (inv_valid |-> inv_last == (KtPrecLayersW'(inv_row) == inv_layers - 1'b1));

  a_inv_layers :
  assert property (inv_valid |-> inv_layers != '0 && 32'(inv_layers) <= KtMaxLayers);

  a_inv_subcarrier_six :
  assert property (inv_valid |-> 32'(inv_sc) % KtScPerRb == 6);

  a_inv_flags :
  assert property (inv_valid |-> !(inv_loaded && inv_failed));

  // Both links must describe the same subcarrier before a slot is computed.
  for (genvar s = 0; s < KtPrecSlots; s++) begin : g_slot
    a_same_subcarrier :
    assert property (h_have[s] && x_full[s] |-> h_tag[s] == x_tag[s] && h_sc[s] == x_sc[s]);

    a_issued_full :
    assert property (issued[s] |-> h_have[s] && x_full[s]);
  end

  // OUTPUT
  a_out_known :
  assert property (!$isunknown({out_valid, busy_tag}));

  a_out_payload_known :
  assert property (out_valid |-> !$isunknown({out_tag, out_rb, out_line, out_last, out_data}));

  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      {out_tag, out_rb, out_line, out_last, out_data}
  ));

  a_out_busy :
  assert property (out_valid |-> busy_tag[out_tag]);

  // line order per block, against the sizes of the RBs in fill order
  // Dropped lines break the order, so these checks pause from the first drop
  // until the unit is idle again, and the queues are then realigned.
  logic [KtPrecLineW-1:0] block_lines[Queue];
  logic [1:0] queue_wr;
  logic [1:0] queue_rd;
  logic [KtPrecLineW-1:0] expected_line;
  logic drop_seen;
  logic idle;

  assign idle = busy_tag == '0 && !chan_valid && !inv_valid && drop_tag == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
      expected_line <= '0;
      drop_seen <= 1'b0;
    end else begin
      if (inv_accept && inv_last) begin
        queue_wr <= queue_wr + 1'b1;
      end
      if (out_accept) begin
        expected_line <= out_last ? '0 : expected_line + 1'b1;
        if (out_last) begin
          queue_rd <= queue_rd + 1'b1;
        end
      end
      if (drop_tag != '0) begin
        drop_seen <= 1'b1;
      end else if (idle && drop_seen) begin
        drop_seen <= 1'b0;
        queue_rd <= queue_wr;
        expected_line <= '0;
      end
    end
  end

  // The link order makes the channel of RB n meet the inverse of RB n, and the
  // block of RB n has 1 + B U / 16 lines.
  logic [KtAntPairW:0] pairs_of[Queue];
  logic [1:0] pairs_wr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_wr <= '0;
    end else if (chan_accept && chan_last) begin
      pairs_wr <= pairs_wr + 1'b1;
    end else if (drop_tag == '0 && idle && drop_seen) begin
      pairs_wr <= queue_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (chan_accept && chan_last) begin
      pairs_of[pairs_wr] <= {1'b0, chan_pair} + 1'b1;
    end
    if (inv_accept && inv_last) begin
      block_lines[queue_wr] <= KtPrecLineW'(inv_layers);
    end
  end

  a_out_line_order :
  assert property (out_valid && !drop_seen |-> out_line == expected_line);

  a_out_block_length :
  assert property (out_valid && out_last && !drop_seen |->
                   32'(out_line) == 32'(block_lines[queue_rd]) * 32'(pairs_of[queue_rd]) / 8);

  a_header_zero_tail :
  assert property (out_valid && out_line == '0 |-> out_data[KtWrDataW-1:32] == '0
                   && out_data[15:11] == '0);

  // CREDITS AND SLOTS
  a_credit_range :
  assert property (credit <= KtPrecCreditW'(KtPrecFifoDepth));

  a_release_issued :
  assert property (release_valid |-> issued[release_slot]);

  // COVERAGE
  c_chan_stall :
  cover property (chan_valid && !chan_ready);

  c_inv_stall :
  cover property (inv_valid && !inv_ready);

  c_out_backpressure :
  cover property (out_valid && !out_ready);

  c_one_layer :
  cover property (inv_accept && inv_last && inv_layers == 1);

  c_sixteen_layers :
  cover property (inv_accept && inv_last && 32'(inv_layers) == KtMaxLayers);

  c_loaded :
  cover property (inv_accept && inv_loaded);

  c_failed :
  cover property (inv_accept && inv_failed);

  c_both_slots_full :
  cover property (h_have == '1 && x_full == '1);

  c_drop :
  cover property (drop_tag != '0 && busy_tag != '0);

  c_fill_slot_one :
  cover property (chan_accept && h_ptr == 1'b1);

endmodule
