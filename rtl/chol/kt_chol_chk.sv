// Assertions and cover points for kt_chol, attached by bind.
module kt_chol_chk
  import kt_pkg::*;
#(
    parameter  int Cores    = 5,
    parameter  int Contexts = 3,
    localparam int CoreW    = (Cores > 1) ? $clog2(Cores) : 1,
    localparam int Units    = Cores * Contexts,
    localparam int UnitW    = (Units > 1) ? $clog2(Units) : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       req_valid,
    input logic                       req_ready,
    input logic        [         5:0] req_slot,
    input logic        [KtLayerW-1:0] req_row,
    input logic                       req_last,
    input logic        [         4:0] req_layers,
    input logic        [KtLayerW-1:0] load_row,
    input logic                       loading,
    input logic        [   CoreW-1:0] last_core,
    input logic                       core_free    [Cores],
    input logic                       core_starving[Cores],
    input logic                       pick_valid,
    input logic        [   CoreW-1:0] pick_core,
    input logic        [   UnitW-1:0] last_accept,
    input logic                       accept_valid,
    input logic        [   UnitW-1:0] accept_unit,
    input logic                       rsp_valid,
    input logic                       rsp_ready,
    input logic        [         5:0] rsp_slot,
    input logic        [KtLayerW-1:0] rsp_row,
    input logic                       rsp_last,
    input logic                       rsp_loaded,
    input logic                       rsp_failed,
    input logic signed [KtShiftW-1:0] rsp_inv_exp
);

  localparam int Slots = 64;

  logic req_fire;
  logic [Slots-1:0] pending;  // slots with a request and no response yet

  assign req_fire = req_valid && req_ready;

  // SLOT MODEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (req_fire && req_last) begin
        pending[req_slot] <= 1'b1;
      end
      if (rsp_valid && rsp_last) begin
        pending[rsp_slot] <= 1'b0;
      end
    end
  end

  // CORE CHOICE MODEL
  // A new matrix goes to the first core after the last chosen one, in rotation order, that has an
  // idle context waiting, and otherwise to the first core with a free spare buffer.
  logic expect_valid;
  logic [CoreW-1:0] expect_core;

  always_comb begin
    int first_free;
    int first_starving;
    first_free = -1;
    first_starving = -1;
    for (int offset = Cores; offset >= 1; offset--) begin
      int core;
      core = (int'(last_core) + offset) % Cores;
      if (core_free[core]) begin
        first_free = core;
      end
      if (core_starving[core]) begin
        first_starving = core;
      end
    end
    expect_valid = first_free >= 0 || first_starving >= 0;
    expect_core = CoreW'((first_starving >= 0) ? first_starving : first_free);
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // RESPONSE LINK
  a_rsp_ready_high :
  assert property (rsp_ready);

  a_control_known :
  assert property (!$isunknown({req_ready, rsp_valid}));

  a_rsp_known :
  assert property (rsp_valid |-> !$isunknown(
      {rsp_slot, rsp_row, rsp_last, rsp_loaded, rsp_failed, rsp_inv_exp}
  ));

  a_rsp_for_pending_slot :
  assert property (rsp_valid && rsp_last |-> pending[rsp_slot]);

  a_rsp_rows_back_to_back :
  assert property (rsp_valid && !rsp_last |=> rsp_valid && $stable(
      rsp_slot
  ) && rsp_row == $past(
      rsp_row
  ) + 1'b1);

  a_rsp_first_row :
  assert property (rsp_valid && rsp_last |=> !rsp_valid || rsp_row == '0);

  a_failed_not_loaded :
  assert property (rsp_valid && rsp_failed |-> !rsp_loaded && rsp_inv_exp == '0);

  // the largest diagonal of P is at least 2^34 and below 2^56, so xe stays in [-16, 5]
  a_exponent_range :
  assert property (rsp_valid && !rsp_failed |-> rsp_inv_exp >= -16 && rsp_inv_exp <= 5);

  // REQUEST LINK
  a_req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_slot
  ) && $stable(
      req_row
  ) && $stable(
      req_last
  ));

  a_req_rows_in_order :
  assert property (req_fire |-> req_row == load_row);

  a_req_last_row :
  assert property (req_fire |-> req_last == (5'(req_row) == req_layers - 5'd1));

  a_core_choice :
  assert property (!loading |-> pick_valid == expect_valid
                   && (!expect_valid || pick_core == expect_core));

  a_req_slot_free :
  assert property (req_fire && req_last |-> !pending[req_slot]);

  // INDEX RANGES
  // Core flags and unit records read zero past their last entry.
  a_last_core_range :
  assert property (int'(last_core) < Cores);

  a_last_accept_range :
  assert property (int'(last_accept) < Units);

  a_accept_unit_range :
  assert property (accept_valid |-> int'(accept_unit) < Units);

  // COVERAGE
  c_loaded :
  cover property (rsp_valid && rsp_last && rsp_loaded);

  c_failed :
  cover property (rsp_valid && rsp_last && rsp_failed);

  c_req_stalled :
  cover property (req_valid && !req_ready);

endmodule
