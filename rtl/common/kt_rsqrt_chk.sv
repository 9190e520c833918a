// Assertions and cover points for kt_rsqrt, attached by bind.
module kt_rsqrt_chk #(
    parameter  int TAG_WIDTH  = 8,
    localparam int DATA_WIDTH = 18
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  en,
    input logic                  in_valid,
    input logic [ TAG_WIDTH-1:0] in_tag,
    input logic [DATA_WIDTH-1:0] in_data,
    input logic                  out_valid,
    input logic [ TAG_WIDTH-1:0] out_tag,
    input logic [DATA_WIDTH-1:0] out_data
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge); a_control_known :
  assert property (!$isunknown({en, in_valid, out_valid}));

  // Inputs below 1/4 have no seed entry and fall outside the error bound.
  a_input_range :
  assert property (en && in_valid |-> in_data[DATA_WIDTH-1-:2] != 2'b00);

  a_input_known :
  assert property (en && in_valid |-> !$isunknown({in_tag, in_data}));

  a_output_known :
  assert property (out_valid |-> !$isunknown({out_tag, out_data}));

  a_hold_when_stalled :
  assert property (!en |=> $stable(out_valid) && $stable(out_data) && $stable(out_tag));

  c_stall_with_output :
  cover property (out_valid && !en);

  c_lowest_input :
  cover property (en && in_valid && in_data == DATA_WIDTH'(1 << (DATA_WIDTH - 2)));

endmodule
