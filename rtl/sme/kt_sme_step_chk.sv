// Assertions and cover points for kt_sme_step, attached by bind.
module kt_sme_step_chk
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             req_valid,
    input logic                             req_ready,
    input kt_step_req_t                     req_info,
    input logic         [              5:0] req_slot,
    input logic                             req_base,
    input logic         [     KtLayerW-1:0] req_row,
    input logic                             req_last,
    input kt_cm18_t     [  KtMaxLayers-1:0] req_data,
    input logic                             rsp_valid,
    input logic                             rsp_ready,
    input kt_step_rsp_t                     rsp_info,
    input logic         [              5:0] rsp_slot,
    input logic                             rsp_is_mf,
    input logic         [     KtLayerW-1:0] rsp_row,
    input logic                             rsp_last,
    input kt_cm18_t     [  KtMaxLayers-1:0] rsp_data,
    input logic         [              1:0] slot_full,
    input logic         [              1:0] buf_busy,
    input logic                             compute_active,  // sequencer out of idle
    input logic                             z_write_to_compute,  // pass write into the compute slot
    input logic                             norm_in_valid,
    input logic                             norm_sum_valid,  // group sum of the norm
    input logic                             norm_valid,
    input logic                             norm_buffer,
    input logic                             test_valid,
    input logic                             test_buffer,
    input logic                             pass_read,  // intake pass reads a row
    input logic                             pass_write,  // and writes it two cycles later
    input logic                             start,  // compute takes a request
    input logic                             start_buf,
    input logic                             out_ready,  // a row of P leaves
    input logic                             out_buf,
    input logic                             free_event,  // with the last row of its buffer
    input logic                             r_write,
    input logic         [    StepLanes-1:0] r_write_ok,
    input logic         [    StepLanes-1:0][KtLayerW-1:0] r_write_row,
    input logic         [   StepCountW-1:0] rows_done,
    input logic                             p_write,
    input logic                             p_write_first,
    input logic         [    StepLanes-1:0] p_write_ok,
    input logic         [    StepLanes-1:0][KtLayerW-1:0] p_write_row,
    input logic         [   StepCountW-1:0] p_rows_written,
    input logic         [   StepCountW-1:0] p_rows_finished,
    input logic                             p_pass_read,  // copy of P into W
    input logic         [     KtLayerW-1:0] p_pass_row
);

  localparam int Pending = 8;
  localparam int NormSumLatency = 5;  // group in to group sum
  localparam int PendingW = $clog2(Pending);
  localparam int CountW = KtLayerW + 1;

  typedef struct packed {
    logic [5:0]        slot;
    logic [KtTagW-1:0] tag;
    logic [KtScW-1:0]  sc;
    logic [4:0]        layers;
  } pending_t;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // REQUEST ROWS
  // Rows 0 to U-1 of A', then in adaptive mode rows 0 to U-1 of the base.
  logic req_accept;
  logic in_request;
  logic expect_base;
  logic [CountW-1:0] expect_row;
  kt_step_req_t first_info;
  logic [4:0] req_layers;

  assign req_accept = req_valid && req_ready;
  assign req_layers = req_info.gram.flags.layers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_request <= 1'b0;
      expect_base <= 1'b0;
      expect_row <= '0;
    end else if (req_accept) begin
      in_request <= !req_last;
      if (req_last) begin
        expect_base <= 1'b0;
        expect_row <= '0;
      end else if (CountW'(req_row) + 1'b1 == CountW'(req_layers)) begin
        expect_base <= 1'b1;
        expect_row <= '0;
      end else begin
        expect_row <= CountW'(req_row) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept && !in_request) begin
      first_info <= req_info;
    end
  end

  a_req_row_order :
  assert property (req_accept |-> req_base == expect_base && CountW'(req_row) == expect_row);

  a_req_last :
  assert property (req_accept |-> req_last == (CountW'(req_row) + 1'b1 == CountW'(req_layers)
                                               && (req_base || req_info.approx)));

  a_req_layers :
  assert property (req_accept |-> req_layers >= 5'd1 && req_layers <= 5'(KtMaxLayers));

  a_req_terms :
  assert property (req_accept && req_info.approx |-> req_info.terms != '0);

  a_req_info_stable :
  assert property (req_accept && in_request |-> req_info == first_info);

  a_req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_info, req_slot, req_base, req_row, req_last, req_data}
  ));

  a_req_known :
  assert property (req_valid |-> !$isunknown({req_info, req_slot, req_base, req_row, req_last}));

  // RESPONSES
  // One response per request, in request order: U rows of a passing step or
  // a single row of a failing one. The link has no back-pressure.
  pending_t pending[Pending];
  logic [PendingW-1:0] push_index;
  logic [PendingW-1:0] pop_index;
  logic [PendingW:0] pending_count;
  logic rsp_first;
  logic rsp_pop;
  pending_t head;

  assign head = pending[pop_index];
  assign rsp_pop = rsp_valid && rsp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_index <= '0;
      pop_index <= '0;
      pending_count <= '0;
      rsp_first <= 1'b1;
    end else begin
      if (req_accept && req_last) begin
        pending[push_index] <= '{req_slot, req_info.gram.flags.tag, req_info.gram.flags.sc,
                                 req_layers};
        push_index <= push_index + 1'b1;
      end
      pop_index <= pop_index + PendingW'(rsp_pop);
      pending_count <= pending_count + (PendingW + 1)'(req_accept && req_last)
          - (PendingW + 1)'(rsp_pop);
      if (rsp_valid) begin
        rsp_first <= rsp_last;
      end
    end
  end

  // RESIDUAL NORM AND TEST
  // A norm or a test result belongs to a request in compute, and every
  // group sum to a group issued into the norm.
  a_norm_sum_from_group :
  assert property (norm_sum_valid |-> $past(norm_in_valid, NormSumLatency));

  a_norm_for_busy_buffer :
  assert property (norm_valid |-> buf_busy[norm_buffer]);

  a_test_for_busy_buffer :
  assert property (test_valid |-> buf_busy[test_buffer]);

  a_pass_write_from_read :
  assert property (pass_write |-> $past(pass_read, 2));

  a_rsp_ready :
  assert property (rsp_valid |-> rsp_ready);

  a_rsp_valid_known :
  assert property (!$isunknown(rsp_valid));

  a_rsp_known :
  assert property (rsp_valid |-> !$isunknown(
      {rsp_info, rsp_slot, rsp_is_mf, rsp_row, rsp_last, rsp_data}
  ));

  a_rsp_requested :
  assert property (rsp_valid |-> pending_count != '0);

  a_rsp_order :
  assert property (rsp_valid |-> rsp_slot == head.slot && rsp_info.tag == head.tag
                   && rsp_info.sc == head.sc);

  a_rsp_rows :
  assert property (rsp_valid |-> !rsp_is_mf && (rsp_first ? rsp_row == '0
                   : rsp_row == $past(rsp_row) + 1'b1));

  a_rsp_last :
  assert property (rsp_valid |-> rsp_last == (!rsp_info.pass
                   || CountW'(rsp_row) + 1'b1 == CountW'(head.layers)));

  a_rsp_fail_empty :
  assert property (rsp_valid && !rsp_info.pass |-> rsp_data == '0 && rsp_info.step_err == '0);

  a_rsp_rows_back_to_back :
  assert property (rsp_valid && !rsp_last |=> rsp_valid);

  a_pending_bound :
  assert property (pending_count <= (PendingW + 1)'(4));

  for (genvar j = 0; j < KtMaxLayers; j++) begin : g_column
    a_rsp_outside_zero :
    assert property (rsp_valid && 5'(j) >= head.layers |-> rsp_data[j] == '0);

    a_rsp_diagonal_real :
    assert property (rsp_valid && rsp_row == KtLayerW'(j) |-> rsp_data[j].q == '0);
  end

  a_state_known :
  assert property (!$isunknown({slot_full, buf_busy}));

  // A slot is marked full a cycle before its last row of Z is written, so
  // that write must land while the sequencer still idles.
  a_z_written_before_compute :
  assert property (compute_active |-> !z_write_to_compute);

  // RESULT SPACE
  // Compute takes a request only into a free P buffer, and a finished
  // result leaves row by row without a gap, because the response link has
  // no back-pressure. So no step waits on the scheduler, the Cholesky
  // engine, the SME, the demapper or the packer once it is taken.
  a_start_result_reserved :
  assert property (start |-> !buf_busy[start_buf]);

  a_start_reserves :
  assert property (start |=> buf_busy[$past(start_buf)]);

  a_result_leaves :
  assert property (out_ready && !free_event |=> out_ready && out_buf == $past(out_buf));

  a_result_freed :
  assert property (free_event |=> !buf_busy[$past(out_buf)]);

  // STORAGE
  // Rows of R' and P gather in four line registers, so an entry may not
  // reach a line whose earlier row has not reached the banks, though it may
  // in the cycle that row is written. P rows reach the banks in order, and
  // the copy into W reads written rows only.
  for (genvar l = 0; l < StepLanes; l++) begin : g_lane
    a_r_line_free :
    assert property (r_write && r_write_ok[l] |-> StepCountW'(r_write_row[l]) < rows_done + StepCountW'(4));

    a_p_line_free :
    assert property (p_write && p_write_ok[l] |-> StepCountW'(p_write_row[l]) < p_rows_written
                     + ((p_rows_written < p_rows_finished) ? StepCountW'(5) : StepCountW'(4)));
  end

  a_p_term_drained :
  assert property (p_write && p_write_first |-> p_rows_written == p_rows_finished);

  a_p_pass_written :
  assert property (p_pass_read |-> StepCountW'(p_pass_row) < p_rows_written);

  // HERMITIAN INPUTS
  // Compute reads conj(Z) for the columns of Z and a row of A' for a column,
  // so A' must have a real diagonal and a base must be Hermitian entry for
  // entry, its diagonal real.
  kt_cm18_t [KtMaxLayers-1:0] base_rows[KtMaxLayers];

  always_ff @(posedge clk) begin
    if (req_accept && req_base) begin
      base_rows[req_row] <= req_data;
    end
  end

  a_req_diagonal_real :
  assert property (req_accept |-> req_data[req_row].q == '0);

  logic base_matches;

  always_comb begin
    base_matches = 1'b1;
    for (int j = 0; j < KtMaxLayers; j++) begin
      if (j < int'(req_row) && (req_data[j].i != base_rows[j][req_row].i
                                || req_data[j].q != -base_rows[j][req_row].q)) begin
        base_matches = 1'b0;
      end
    end
  end

  a_base_hermitian :
  assert property (req_accept && req_base |-> base_matches);

  // COVERAGE
  c_pass :
  cover property (rsp_valid && rsp_last && rsp_info.pass);

  c_fail :
  cover property (rsp_valid && !rsp_info.pass);

  c_approx_request :
  cover property (req_accept && req_last && req_info.approx && req_info.terms == 2'd3);

  c_failed_base :
  cover property (req_accept && req_last && req_info.base_failed);

  c_input_stalled :
  cover property (req_valid && !req_ready);

  c_both_buffers :
  cover property (buf_busy == 2'b11 && slot_full != '0);

  c_chained_start :
  cover property (start && compute_active);

  c_rows_finished_together :
  cover property (p_write && p_rows_finished > p_rows_written + StepCountW'(2));

  c_sixteen_layers :
  cover property (rsp_valid && rsp_info.pass && rsp_row == 4'd15);

endmodule
