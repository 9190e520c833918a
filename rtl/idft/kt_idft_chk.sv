// Assertions and cover points for kt_idft, attached by bind.
module kt_idft_chk
  import kt_pkg::*;
  import kt_idft_pkg::*;
  import kt_idft_tables_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic                          in_ready,
    input logic        [     KtTagW-1:0] in_tag,
    input logic        [      KtRbW-1:0] in_rb_count,
    input logic                          in_last,
    input logic signed [       KtXW-1:0] in_re,
    input logic signed [       KtXW-1:0] in_im,
    input logic        [KtIdftAddrW-1:0] in_addr,
    input logic                          out_valid,
    input logic                          out_ready,
    input logic        [     KtTagW-1:0] out_tag,
    input logic        [      KtRbW-1:0] out_rb_count,
    input logic                          out_last,
    input logic signed [       KtXW-1:0] out_re,
    input logic signed [       KtXW-1:0] out_im,
    input logic                          busy
);

  localparam int FrameCountW = 16;
  localparam logic signed [KtXW-1:0] ResultMax = (1 << (KtXW - 1)) - 1;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  logic                         in_accept;
  logic                         out_accept;
  logic [KtIdftIndexW-1:0]      in_index;
  logic [KtIdftAddrW-1:0]       in_length;
  logic [KtIdftAddrW-1:0]       out_length;
  logic [KtIdftAddrW-1:0]       out_addr;
  logic                         in_open;
  logic [KtRbW-1:0]             in_frame_rb;
  logic [KtTagW-1:0]            in_frame_tag;
  logic [KtRbW-1:0]             last_in_rb;
  logic [FrameCountW-1:0]       frames_in;
  logic [FrameCountW-1:0]       frames_out;

  assign in_accept = in_valid && in_ready;
  assign out_accept = out_valid && out_ready;
  assign in_index = kt_idft_index(in_rb_count);
  assign in_length = kt_idft_length(in_index).length;
  assign out_length = kt_idft_length(kt_idft_index(out_rb_count)).length;

  // FRAME TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open <= 1'b0;
      out_addr <= '0;
      frames_in <= '0;
      frames_out <= '0;
      last_in_rb <= '0;
    end else begin
      if (in_accept) begin
        in_open <= !in_last;
        if (in_last) begin
          frames_in <= frames_in + 1'b1;
          last_in_rb <= in_rb_count;
        end
      end
      if (out_accept) begin
        out_addr <= out_last ? '0 : out_addr + 1'b1;
        if (out_last) begin
          frames_out <= frames_out + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept && !in_open) begin
      in_frame_rb <= in_rb_count;
      in_frame_tag <= in_tag;
    end
  end

  // INPUT CONTRACT
  a_in_known :
  assert property (!$isunknown({in_valid, in_ready}));

  a_in_payload_known :
  assert property (in_valid |-> !$isunknown({in_tag, in_rb_count, in_last, in_re, in_im}));

  a_in_supported :
  assert property (in_valid |-> int'(in_index) < KtIdftLengths);

  a_in_last_at_length :
  assert property (in_valid |-> in_last == (in_addr == in_length - 1'b1));

  a_in_frame_stable :
  assert property (in_valid && in_open |-> in_rb_count == in_frame_rb && in_tag == in_frame_tag);

  // OUTPUT
  a_out_known :
  assert property (!$isunknown({out_valid, busy}));

  a_out_payload_known :
  assert property (out_valid |-> !$isunknown({out_tag, out_rb_count, out_last, out_re, out_im}));

  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      {out_tag, out_rb_count, out_last, out_re, out_im}
  ));

  a_out_last_at_length :
  assert property (out_valid |-> out_last == (out_addr == out_length - 1'b1));

  a_out_symmetric :
  assert property (out_valid |-> out_re >= -ResultMax && out_im >= -ResultMax);

  // TOKENS
  a_no_frame_created :
  assert property (out_valid |-> frames_out != frames_in || in_open);

  a_valid_means_busy :
  assert property (out_valid |-> busy);

  // COVERAGE
  c_in_stall :
  cover property (in_valid && !in_ready);

  c_out_backpressure :
  cover property (out_valid && !out_ready);

  c_length_change :
  cover property (in_accept && !in_open && in_rb_count != last_in_rb);

  c_longest :
  cover property (out_accept && out_last && out_rb_count == KtRbW'(270));

  c_shortest :
  cover property (out_accept && out_last && out_rb_count == KtRbW'(1));

endmodule
