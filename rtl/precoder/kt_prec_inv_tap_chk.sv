// Assertions and cover points for kt_prec_inv_tap, attached by bind.
module kt_prec_inv_tap_chk
  import kt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                up_valid,
    input logic                up_ready,
    input logic                up_is_mf,
    input logic [KtLayerW-1:0] up_row,
    input logic                up_last,
    input logic                sme_valid,
    input logic                sme_ready,
    input logic                prec_valid,
    input logic                prec_ready,
    input logic                prec_open,
    input logic                prec_taken,
    input logic                row0_held,
    input logic                want,
    input logic                start
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // FORK
  a_control_known :
  assert property (!$isunknown({up_valid, up_ready, sme_valid, prec_valid, start}));

  a_sme_held :
  assert property (sme_valid && !sme_ready |=> sme_valid && $stable({up_is_mf, up_row, up_last}));

  a_sme_after_up :
  assert property (sme_valid || prec_valid |-> up_valid);

  a_prec_matrix_rows :
  assert property (prec_valid |-> !up_is_mf);

  // Once row 0 is taken, the rest of the inverse follows on the link.
  a_open_matrix_rows :
  assert property (prec_open && up_valid && !prec_taken |-> !up_is_mf && up_row != '0);

  a_open_wanted :
  assert property (prec_open && up_valid |-> want);

  a_start_row_zero :
  assert property (start |-> up_row == '0 && prec_valid && !row0_held);

  // An offered row stays offered until the precoder takes it, abort or not.
  a_prec_held :
  assert property (prec_valid && !prec_ready |=> prec_valid && $stable({up_row, up_last}));

  a_one_start :
  assert property (start && !prec_ready |=> !start);

  // COVERAGE
  c_prec_stall :
  cover property (up_valid && want && sme_ready && !prec_ready);

  c_row0_held :
  cover property (row0_held && prec_valid);

  c_sme_stall :
  cover property (prec_valid && prec_ready && !sme_ready);

endmodule
