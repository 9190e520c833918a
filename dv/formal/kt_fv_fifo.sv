// Formal harness that follows one freely chosen word through a kt_fifo.
module kt_fv_fifo #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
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
  logic [COUNT_WIDTH-1:0] count;

  kt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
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
  logic [COUNT_WIDTH:0] expected;  // pushes minus pops
  logic tracking;
  logic [WIDTH-1:0] tracked;
  logic [COUNT_WIDTH-1:0] ahead;  // words in front of the tracked one

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      expected <= expected + (COUNT_WIDTH + 1)'(push) - (COUNT_WIDTH + 1)'(pop);
      if (!tracking && push && track) begin
        tracking <= 1'b1;
        ahead <= count - COUNT_WIDTH'(pop);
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
      a_count_matches : assert ({1'b0, count} == expected);
      a_count_range : assert (count <= COUNT_WIDTH'(DEPTH));
      a_ready_below_depth : assert (in_ready == (count < COUNT_WIDTH'(DEPTH)));
      a_valid_when_held : assert (out_valid == (count != '0));
      a_tracked_inside : assert (!tracking || ahead < count);
      a_tracked_in_order : assert (!(tracking && pop && ahead == '0) || out_data == tracked);
      a_out_held : assert (!out_stalled || (out_valid && out_data == out_stalled_data));
    end
  end

endmodule
