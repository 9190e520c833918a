// Assertions and cover points for kt_dfts_mux, attached by bind.
module kt_dfts_mux_chk
  import kt_pkg::*;
#(
    localparam int PayloadW = KtTagW + KtScW + KtSymbolW + 2 + KtLanesPerBeat * $bits(kt_re_lane_t)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pass_valid,
    input logic                pass_ready,
    input logic                pass_transform,
    input logic [PayloadW-1:0] pass_payload,
    input logic                sme_valid,
    input logic                sme_ready,
    input logic                sme_transform,
    input logic [PayloadW-1:0] sme_payload,
    input logic                out_valid,
    input logic                out_ready,
    input logic                out_transform,
    input logic [PayloadW-1:0] out_payload
);

  logic pass_taken;
  logic sme_taken;
  logic sme_shown_q;  // an SME beat was on the output and not taken

  assign pass_taken = pass_valid && pass_ready;
  assign sme_taken  = sme_valid && sme_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) sme_shown_q <= 1'b0;
    else sme_shown_q <= out_valid && !out_ready && !out_transform;
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // SOURCES
  a_control_known :
  assert property (!$isunknown({out_valid, pass_ready, sme_ready}));

  a_pass_held :
  assert property (pass_valid && !pass_ready |=> pass_valid && $stable(pass_payload));

  a_sme_held :
  assert property (sme_valid && !sme_ready |=> sme_valid && $stable(sme_payload));

  // The priority rule below tells the two sources apart by this bit.
  a_pass_marked :
  assert property (pass_valid |-> pass_transform);

  a_sme_unmarked :
  assert property (sme_valid |-> !sme_transform);

  // ROUTING
  a_one_ready :
  assert property (!(pass_ready && sme_ready));

  a_ready_from_out :
  assert property ((pass_ready || sme_ready) == out_ready);

  a_valid_from_sources :
  assert property (out_valid |-> pass_valid || sme_valid);

  a_pass_routed :
  assert property (pass_taken |-> out_valid && (out_payload == pass_payload));

  a_sme_routed :
  assert property (sme_taken |-> out_valid && (out_payload == sme_payload));

  a_taken_once :
  assert property (out_valid && out_ready |-> pass_taken != sme_taken);

  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_payload));

  // PRIORITY
  // An SME beat goes ahead of a waiting transform beat only when it was already on the output.
  a_pass_first :
  assert property (pass_valid && sme_ready |-> sme_shown_q);

  c_pass_over_sme :
  cover property (pass_taken && sme_valid);

  c_sme_held_over_pass :
  cover property (sme_taken && pass_valid);

endmodule
