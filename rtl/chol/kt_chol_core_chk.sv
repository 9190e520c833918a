// Assertions on the step timing and context bookkeeping of kt_chol_core, attached by bind.
module kt_chol_core_chk
  import kt_chol_pkg::*;
#(
    parameter int Contexts = 2,
    parameter int ADepth   = 32
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     adopt_valid,
    input logic          [CtxIdW-1:0]               adopt_ctx,
    input logic                                     grant_valid,
    // checks read parts of the tag, the context and the address
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [CtxIdW-1:0]               grant_ctx,
    input kt_chol_step_e                            grant_step,
    input logic          [  IdxW-1:0]               grant_index,
    input logic                                     seq_busy,
    input logic                                     seq_mac,
    input logic                                     seq_ending,
    input kt_chol_tag_t                             seq_tag,
    input logic          [  IdxW-1:0]               seq_k,
    input logic                                     a_rd_en,
    input logic          [      31:0]               a_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     load_valid,
    input logic                                     load_first,
    input logic          [      31:0]               load_addr,
    input logic                                     issue_valid,
    input logic                                     issue_last,
    input logic                                     acc_valid,
    input logic                                     factor_in,
    input logic                                     factor_done,
    input logic          [CtxIdW-1:0]               factor_ctx,
    input logic          [  IdxW-1:0]               factor_index,
    input logic                                     subst_in,
    input logic          [   RkW-1:0]               subst_rk,
    input logic          [ Lanes-1:0][3:0][RkW-1:0] subst_rk_copy,
    input logic                                     subst_done,
    input logic          [CtxIdW-1:0]               subst_ctx,
    input logic          [  IdxW-1:0]               subst_index,
    input logic                                     accept_valid,
    input logic          [CtxIdW-1:0]               accept_ctx,
    input logic                                     release_valid,
    input logic          [CtxIdW-1:0]               release_ctx,
    input logic                                     x_full       [Contexts],
    input logic                                     flush        [Contexts],
    input logic          [       2:0]               in_flight    [Contexts]
);

  localparam int Words = 1 << IdxW;
  localparam int SelW = (Contexts > 1) ? $clog2(Contexts) : 1;

  // WORDS IN FLIGHT
  // A word of L or M is pending from the issue of the step that writes it until that step's
  // event, and the rows of an A' buffer from the start of its load until each is written.
  logic [ Words-1:0] l_pending [Contexts];
  logic [ Words-1:0] m_pending [Contexts];
  logic [ADepth-1:0] a_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        l_pending[c] <= '0;
        m_pending[c] <= '0;
      end
      a_pending <= '0;
    end else begin
      if (factor_done) begin
        l_pending[factor_ctx[SelW-1:0]][factor_index] <= 1'b0;
      end
      if (subst_done) begin
        m_pending[subst_ctx[SelW-1:0]][subst_index] <= 1'b0;
      end
      if (grant_valid && grant_step == KT_STEP_FACTOR) begin
        l_pending[grant_ctx[SelW-1:0]][grant_index] <= 1'b1;
      end
      if (grant_valid && grant_step == KT_STEP_SUBST) begin
        m_pending[grant_ctx[SelW-1:0]][grant_index] <= 1'b1;
      end
      if (load_valid && load_first) begin
        for (int row = 0; row < Words; row++) begin
          a_pending[((load_addr>>IdxW)<<IdxW)+32'(row)] <= 1'b1;
        end
      end
      if (load_valid) begin
        a_pending[load_addr] <= 1'b0;
      end
    end
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // READ AFTER WRITE
  a_l_word_written :
  assert property (seq_busy && seq_mac &&
                   (seq_tag.step == KT_STEP_FACTOR || seq_tag.step == KT_STEP_SUBST)
                   |-> !l_pending[seq_tag.ctx[SelW-1:0]][seq_k]);

  a_m_word_written :
  assert property (seq_busy && seq_mac && seq_tag.step != KT_STEP_FACTOR
                   |-> !m_pending[seq_tag.ctx[SelW-1:0]][seq_k]);

  a_a_row_written :
  assert property (a_rd_en |-> !a_pending[a_rd_addr]);

  // PIPELINE DEPTHS
  a_mac_latency :
  assert property (issue_valid && issue_last |-> ##MacLatency acc_valid);

  a_factor_latency :
  assert property (factor_in |-> ##FactorLatency factor_done);

  a_subst_latency :
  assert property (subst_in |-> ##SubstLatency subst_done);

  // REGISTER COPIES
  a_subst_rk_copies :
  assert property (subst_in |-> subst_rk_copy == {(4 * Lanes) {subst_rk}});

  // SEQUENCER
  a_grant_when_free :
  assert property (grant_valid |-> !seq_busy || seq_ending);

  // CONTEXT INDICES
  // Fields selected by a context index, and the columns waiting in the factorization tail, read
  // zero past the last context.
  a_adopt_ctx_range :
  assert property (adopt_valid |-> int'(adopt_ctx) < Contexts);

  a_grant_ctx_range :
  assert property (grant_valid |-> int'(grant_ctx) < Contexts);

  a_factor_ctx_range :
  assert property (factor_done |-> int'(factor_ctx) < Contexts);

  // CONTEXT BOOKKEEPING
  for (genvar c = 0; c < Contexts; c++) begin : g_context
    a_flight_bound :
    assert property (in_flight[c] != '1);

    a_event_in_flight :
    assert property ((factor_done && factor_ctx == CtxIdW'(c)) ||
                     (subst_done && subst_ctx == CtxIdW'(c)) |-> in_flight[c] != '0);

    a_flush_drains :
    assert property (flush[c] |-> in_flight[c] != '0);

    a_accept_empty :
    assert property (accept_valid && accept_ctx == CtxIdW'(c) |-> !x_full[c]);

    a_release_full :
    assert property (release_valid && release_ctx == CtxIdW'(c) |-> x_full[c]);

    c_flush :
    cover property (flush[c]);
  end

endmodule
