// Small-matrix engine: equalization and Neumann steps on one shared array of 64 complex MACs.
module kt_sme_top
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           kt_ctx_if.user              ctx,
           kt_mat_if.dst               mat,
           kt_re_if.src                re,
           kt_stat_if.src              stat,
           kt_step_if.dst              step_req,
           kt_mat_if.src               step_rsp,
    output logic          [KtTags-1:0] busy_tag
);

  localparam int Lanes = ArrayLanes;

  // EQUALIZATION AND STEP STREAMS
  logic eq_yield;
  logic eq_issue;
  kt_row_t [Lanes-1:0] eq_a;
  kt_row_t eq_b;
  logic eq_split;
  logic step_want;
  logic step_grant;
  kt_row_t [Lanes-1:0] step_a;
  kt_row_t [Lanes-1:0] step_b;
  logic step_split;
  kt_cdot_t [Lanes-1:0] lane_sum;
  kt_cdot_t [Lanes-1:0] lane_high;

  kt_sme u_sme (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx),
      .mat      (mat),
      .re       (re),
      .stat     (stat),
      .busy_tag (busy_tag),
      .mac_yield(eq_yield),
      .mac_issue(eq_issue),
      .mac_a    (eq_a),
      .mac_b    (eq_b),
      .mac_split(eq_split),
      .mac_sum  (lane_sum),
      .mac_high (lane_high)
  );

  kt_sme_step u_sme_step (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx),
      .req      (step_req),
      .rsp      (step_rsp),
      .mac_want (step_want),
      .mac_grant(step_grant),
      .mac_a    (step_a),
      .mac_b    (step_b),
      .mac_split(step_split),
      .mac_sum  (lane_sum),
      .mac_high (lane_high)
  );

  // ARBITRATION
  // An equalization issue holds the array in the next cycle, when its RAM
  // data arrive, and a step group issues straight into it. A step group
  // refused in one cycle makes the equalization yield in the same cycle,
  // so both streams progress when both want the array.
  logic eq_slot;  // the array takes equalization operands this cycle

  assign step_grant = !eq_slot;
  assign eq_yield   = step_want && eq_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_slot <= 1'b0;
    end else begin
      eq_slot <= eq_issue;
    end
  end

  // PRODUCT ARRAY
  kt_row_t [Lanes-1:0] lane_a;
  kt_row_t [Lanes-1:0] lane_b;
  logic lane_split;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_a[l] = eq_slot ? eq_a[l] : step_a[l];
      lane_b[l] = eq_slot ? eq_b : step_b[l];
    end
  end

  assign lane_split = eq_slot ? eq_split : step_split;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    kt_sme_dot u_dot (
        .clk   (clk),
        .a     (lane_a[l]),
        .b     (lane_b[l]),
        .split (lane_split),
        .sum_i (lane_sum[l].i),
        .sum_q (lane_sum[l].q),
        .high_i(lane_high[l].i),
        .high_q(lane_high[l].q)
    );
  end

endmodule
