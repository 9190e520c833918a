// Random traffic and queue scoreboard around one kt_fifo or kt_skid.
module fifo_harness #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int FLOP_MAX_BITS = 4096,
    parameter bit SKID = 1'b0,
    parameter int WORDS = 20000,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  if (SKID) begin : g_skid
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
  end else begin : g_fifo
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
  end

  // SCOREBOARD
  logic [WIDTH-1:0] expected[$];
  int pushes;
  int pops;
  int full_cycles;
  int empty_cycles;
  int stall_cycles;
  int both_cycles;
  int cycle;
  int in_percent;
  int out_percent;
  bit hold_input;

  function automatic int pick_percent();
    case ($urandom_range(
        3
    ))
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  // The DUT outputs depend only on its registers, so they are checked and the
  // next inputs chosen at the falling edge, half a cycle before they are used.
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
      out_ready = 1'b0;
      in_data = '0;
      hold_input = 1'b0;
      expected.delete();
      full_cycles = 0;
      empty_cycles = 0;
      stall_cycles = 0;
      both_cycles = 0;
      pushes = 0;
      pops = 0;
      cycle = 0;
      done = 1'b0;
      in_percent = 50;
      out_percent = 50;
    end else begin
      if (!SKID && int'(count) != expected.size()) begin
        $fatal(1, "%m: count %0d, model holds %0d", count, expected.size());
      end
      if (out_valid != (expected.size() != 0)) begin
        $fatal(1, "%m: out_valid %0b with %0d words held", out_valid, expected.size());
      end
      if (in_ready != (expected.size() < (SKID ? 2 : DEPTH))) begin
        $fatal(1, "%m: in_ready %0b with %0d words held", in_ready, expected.size());
      end
      if (out_valid && out_data !== expected[0]) begin
        $fatal(1, "%m: word %0d read %h, expected %h", pops, out_data, expected[0]);
      end
      if (expected.size() == (SKID ? 2 : DEPTH)) full_cycles++;
      if (expected.size() == 0) empty_cycles++;

      if (cycle % 200 == 0) begin
        in_percent  = pick_percent();
        out_percent = pick_percent();
      end
      cycle++;

      if (!hold_input) begin
        in_valid = (pushes < WORDS) && ($urandom_range(99) < in_percent);
        in_data  = random_word();
      end
      out_ready  = $urandom_range(99) < out_percent;
      hold_input = in_valid && !in_ready;
      if (hold_input) stall_cycles++;
      if (in_valid && in_ready && out_valid && out_ready) both_cycles++;

      if (out_valid && out_ready) begin
        void'(expected.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushes++;
      end
      if (pops == WORDS && !done) begin
        $display("%m: %0d words, %0d full, %0d empty, %0d stalled, %0d push-and-pop cycles", pops,
                 full_cycles, empty_cycles, stall_cycles, both_cycles);
        // A one-word FIFO never takes and gives a word in the same cycle because
        // in_ready does not look at out_ready.
        if (full_cycles == 0 || stall_cycles == 0 || (both_cycles == 0 && (SKID || DEPTH > 1))) begin
          $fatal(1, "%m: traffic never filled the buffer or never overlapped push and pop");
        end
        done = 1'b1;
      end
    end
  end

endmodule
