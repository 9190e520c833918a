// Context reuse and ring assertions for the job queue, attached by bind.
module kt_job_queue_ring_chk
  import kt_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [    KtTags-1:0][1:0] state,
    input logic [    KtTagW-1:0]      alloc_ptr,
    input logic                       check_done,
    input logic [KtRingIdxW-1:0]      fetch_idx,
    input logic [KtRingIdxW-1:0]      cons_idx,
    input logic [          12:0]      ring_size,
    input logic                       desc_req_valid,
    input logic [    KtTagW-1:0]      desc_req_tag,
    input logic                       pack_valid,
    input logic                       pack_ready,
    input logic [    KtTagW-1:0]      pack_tag,
    input logic                       done_valid,
    input logic [    KtTagW-1:0]      done_tag
);

  localparam logic [1:0] StateReady = 2'd2;
  localparam logic [1:0] StateRun = 2'd3;

  // JOBS BETWEEN START AND DONE
  logic [KtTags-1:0] running;
  logic [2:0] started_count;
  logic [2:0] checked_count;
  logic [12:0] fetched_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      started_count <= '0;
    end else begin
      if (pack_valid && pack_ready) running[pack_tag] <= 1'b1;
      if (done_valid) running[done_tag] <= 1'b0;
      started_count <= started_count + 3'(pack_valid && pack_ready) - 3'(done_valid);
    end
  end

  always_comb begin
    checked_count = '0;
    for (int tag = 0; tag < KtTags; tag++) begin
      checked_count += 3'(state[tag] == StateReady || state[tag] == StateRun);
    end
  end

  assign fetched_ahead = (fetch_idx >= cons_idx) ? {1'b0, fetch_idx} - {1'b0, cons_idx} :
      {1'b0, fetch_idx} + ring_size - {1'b0, cons_idx};

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // CONTEXT REUSE
  a_fetch_not_running :
  assert property (desc_req_valid |-> !running[desc_req_tag]);

  a_fill_not_running :
  assert property (check_done |-> !running[alloc_ptr]);

  a_start_not_running :
  assert property (pack_valid |-> !running[pack_tag]);

  a_started_at_most_four :
  assert property (started_count <= 3'd4);

  // RING
  a_fetch_in_ring :
  assert property ({1'b0, fetch_idx} < ring_size);

  a_fetched_ahead :
  assert property (fetched_ahead == 13'(checked_count));

  c_fetched_four_ahead :
  cover property (fetched_ahead == 13'd4);

endmodule
