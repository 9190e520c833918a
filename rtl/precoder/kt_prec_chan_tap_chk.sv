// Assertions and cover points for kt_prec_chan_tap, attached by bind.
module kt_prec_chan_tap_chk
  import kt_pkg::*;
#(
    parameter int Beats = 256,
    localparam int CountW = $clog2(Beats + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [    KtTags-1:0] abort,
    input logic                  up_valid,
    input logic                  up_ready,
    input logic                  gram_valid,
    input logic                  gram_ready,
    input kt_sc_flags_t          gram_flags,
    input logic [KtAntPairW-1:0] gram_pair,
    input logic                  gram_last,
    input logic                  want,
    input logic                  hold_take,
    input logic                  hold_taken,
    input logic                  hold_ready,
    input logic                  stage_valid,
    input logic                  fifo_in_ready,
    input logic [    CountW-1:0] fifo_count,
    input logic                  fifo_valid,
    input logic [    KtTagW-1:0] head_tag,
    input logic [     KtScW-1:0] head_sc,
    input logic [KtAntPairW-1:0] head_pair,
    input logic                  head_match,
    input logic [           1:0] release_state,
    input logic [           2:0] key_count,
    input logic                  inv_start,
    input logic                  prec_valid,
    input logic                  prec_ready,
    input logic [KtAntPairW-1:0] prec_pair,
    input logic                  prec_last,
    input logic [    KtTags-1:0] busy_tag
);

  localparam logic [1:0] ReleaseIdle = 2'd0;
  localparam logic [1:0] ReleaseSend = 2'd1;
  localparam logic [1:0] ReleaseDrop = 2'd2;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // FORK
  a_control_known :
  assert property (!$isunknown({up_valid, up_ready, gram_valid, prec_valid, busy_tag}));

  a_gram_held :
  assert property (gram_valid && !gram_ready |=> gram_valid && $stable(
      {gram_flags, gram_pair, gram_last}
  ));

  a_gram_after_up :
  assert property (gram_valid |-> up_valid);

  a_wanted_beat_kept :
  assert property (up_valid && up_ready && want |-> hold_take || $past(hold_take) || $past(
      up_valid && !up_ready
  ));

  // BUFFER AND KEYS
  a_buffer_reserved :
  assert property (stage_valid |-> fifo_in_ready);

  a_buffer_range :
  assert property (32'(fifo_count) + 32'(stage_valid) <= Beats);

  a_key_room :
  assert property (inv_start |-> key_count < 3'd4);

  a_key_pop_held :
  assert property (release_state == ReleaseSend |-> key_count != '0);

  // RELEASE
  a_release_state :
  assert property (release_state != 2'd3);

  a_head_first_beat :
  assert property (fifo_valid && release_state == ReleaseIdle |-> head_pair == '0);

  a_send_own_inverse :
  assert property (release_state == ReleaseIdle ##1 release_state == ReleaseSend
                   |-> $past(head_match));

  // A channel is dropped only when its inverse can no longer come.
  logic orphan;

  assign orphan = !head_match && (key_count != '0 || abort[head_tag]);

  a_drop_orphan :
  assert property (release_state == ReleaseIdle ##1 release_state == ReleaseDrop |-> $past(orphan));

  a_prec_held :
  assert property (prec_valid && !prec_ready |=> prec_valid && $stable({prec_pair, prec_last}));

  a_busy_head :
  assert property (fifo_valid |-> busy_tag[head_tag]);

  a_busy_stage :
  assert property (stage_valid |-> busy_tag != '0);

  // COVERAGE
  c_buffer_full :
  cover property (32'(fifo_count) + 32'(stage_valid) == Beats);

  c_link_held_by_tap :
  cover property (up_valid && want && gram_ready && !up_ready);

  c_drop_behind_inverse :
  cover property (release_state == ReleaseIdle && fifo_valid && !head_match && key_count != '0);

  c_drop_aborted :
  cover property (release_state == ReleaseIdle && fifo_valid && key_count == '0 && abort[head_tag]);

  c_send_stall :
  cover property (prec_valid && !prec_ready);

  // BUFFER USE
  // The peak fill and the cycles in which the tap held the link are printed at
  // the end of the run, so that the buffer depth can be checked against a slot.
  int unsigned     peak_fill;
  longint unsigned held_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_fill   <= 0;
      held_cycles <= 0;
    end else begin
      if (32'(fifo_count) + 32'(stage_valid) > peak_fill) begin
        peak_fill <= 32'(fifo_count) + 32'(stage_valid);
      end
      if (up_valid && want && !hold_taken && !hold_ready) begin
        held_cycles <= held_cycles + 1;
      end
    end
  end

  final begin
    $display("[prec] channel tap: buffer peak %0d of %0d beats, link held %0d cycles", peak_fill, Beats,
             held_cycles);
  end

  logic unused_sc;
  assign unused_sc = ^head_sc;

endmodule
