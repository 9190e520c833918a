// Order and occupancy assertions for a valid/ready buffer, following one word at a time.
module kt_order_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             track,  // follow the next word pushed while this is high
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam logic [COUNT_WIDTH:0] Full = DEPTH[COUNT_WIDTH:0];
  localparam logic [COUNT_WIDTH:0] Last = Full - 1'b1;

  logic push;
  logic pop;
  logic [COUNT_WIDTH:0] occupancy;
  logic tracking;
  logic [WIDTH-1:0] tracked;
  logic [COUNT_WIDTH:0] ahead;  // words in front of the tracked one

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // TRACKED WORD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      occupancy <= occupancy + (COUNT_WIDTH + 1)'(push) - (COUNT_WIDTH + 1)'(pop);
      if (!tracking && push && track) begin
        tracking <= 1'b1;
        ahead <= occupancy - (COUNT_WIDTH + 1)'(pop);
      end else if (tracking && pop) begin
        if (ahead == '0) tracking <= 1'b0;
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && push && track) tracked <= in_data;
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // OCCUPANCY
  a_occupancy_range :
  assert property (occupancy <= Full);

  a_ready_below_depth :
  assert property (in_ready == (occupancy < Full));

  a_valid_when_held :
  assert property (out_valid == (occupancy != '0));

  // ORDER
  a_tracked_inside :
  assert property (tracking |-> ahead < occupancy);

  a_tracked_in_order :
  assert property (tracking && pop && ahead == '0 |-> out_data == tracked);

  c_tracked_behind_full :
  cover property (tracking && ahead == Last);

endmodule
