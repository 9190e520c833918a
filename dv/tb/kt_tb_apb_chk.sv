// APB4 protocol checker for the register port of kt_mud.
module kt_tb_apb_chk #(
    parameter bit NO_WAIT = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  logic setup, access, done;

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;
  assign done   = access && apb_pready;

  longint unsigned wait_states = 0;  // event counts, kept over reset
  longint unsigned errors = 0;

  always @(posedge clk)
    if (rst_n) begin
      if (access && !apb_pready) wait_states <= wait_states + 1;
      if (done && apb_pslverr) errors <= errors + 1;
    end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !apb_psel && !apb_penable && !apb_pready)
  else $fatal(1, "[apb] PSEL, PENABLE or PREADY high during reset");

  // MANAGER
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !$isunknown(
      {apb_psel, apb_penable}
  ) && (!apb_psel || !$isunknown(
      {apb_pwrite, apb_paddr, apb_pstrb}
  )))
  else $fatal(1, "[apb] unknown value on PSEL, PENABLE or the address phase");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) apb_penable |-> apb_psel)
  else $fatal(1, "[apb] PENABLE without PSEL");

  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) $rose(
      apb_penable
  ) |-> $past(
      setup
  ))
  else $fatal(1, "[apb] access phase without a setup phase");

  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) setup |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}
  ))
  else $fatal(1, "[apb] setup phase not followed by its access phase");

  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) access && !apb_pready |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}
  ))
  else $fatal(1, "[apb] transfer dropped or changed during wait states");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) done |=> !apb_penable)
  else $fatal(1, "[apb] PENABLE still high after the transfer ended");

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) apb_psel && !apb_pwrite |-> apb_pstrb == 4'h0)
  else $fatal(1, "[apb] PSTRB not zero on a read");

  // SUBORDINATE
  // This is stricter than APB4, which leaves PREADY free outside the access phase.
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) apb_pready |-> access)
  else $fatal(1, "[apb] PREADY outside the access phase");

  if (NO_WAIT) begin : g_no_wait
    a_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_edge) access |-> apb_pready)
    else $fatal(1, "[apb] wait state at %h", apb_paddr);
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !$isunknown(apb_pready))
  else $fatal(1, "[apb] PREADY unknown");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) done |-> !$isunknown(
      apb_pslverr
  ) && (apb_pwrite || !$isunknown(
      apb_prdata
  )))
  else $fatal(1, "[apb] PSLVERR or PRDATA unknown at the end of a transfer");

  // COVERAGE
  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) access && !apb_pready);
  c_no_wait :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) setup ##1 done);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) done && apb_pslverr);
  c_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) done && apb_pwrite && apb_pstrb != 4'hf);
endmodule
