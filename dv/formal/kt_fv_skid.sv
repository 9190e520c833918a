// Formal harness that follows one freely chosen word through a kt_skid.
module kt_fv_skid #(
    parameter int WIDTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track  // follow the word pushed in this cycle
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;

  kt_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // TRACKED WORD
  logic push;
  logic pop;
  logic [2:0] expected;  // pushes minus pops
  logic tracking;
  logic [WIDTH-1:0] tracked;
  logic [1:0] ahead;  // words in front of the tracked one

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      expected <= expected + 3'(push) - 3'(pop);
      if (!tracking && push && track) begin
        tracking <= 1'b1;
        ahead <= expected[1:0] - 2'(pop);
      end else if (tracking && pop) begin
        if (ahead == '0) tracking <= 1'b0;
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && push && track) tracked <= in_data;
  end

  // OUTPUT HOLDS A REFUSED WORD
  logic out_stalled;
  logic [WIDTH-1:0] out_stalled_data;

  always_ff @(posedge clk) begin
    out_stalled <= rst_n && out_valid && !out_ready;
    out_stalled_data <= out_data;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_count_range : assert (expected <= 3'd2);
      a_ready_below_two : assert (in_ready == (expected < 3'd2));
      a_valid_when_held : assert (out_valid == (expected != '0));
      a_tracked_inside : assert (!tracking || {1'b0, ahead} < expected);
      a_tracked_in_order : assert (!(tracking && pop && ahead == '0) || out_data == tracked);
      a_out_held : assert (!out_stalled || (out_valid && out_data == out_stalled_data));
    end
  end

endmodule
