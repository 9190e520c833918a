// Testbench of kt_fifo on flops and on RAM.
module tb_common_fifo;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [4:0] done;

  always #5 clk = !clk;

  // CONFIGURATIONS
  fifo_harness #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  fifo_harness #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_single (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  fifo_harness #(
      .WIDTH(72),
      .DEPTH(100)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  fifo_harness #(
      .WIDTH(32),
      .DEPTH(3),
      .FLOP_MAX_BITS(0)
  ) u_ram_shallow (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  fifo_harness #(
      .WIDTH(40),
      .DEPTH(16),
      .FLOP_MAX_BITS(0)
  ) u_ram_flop_array (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES && !(&done); cycle++) begin
      @(posedge clk);
    end
    if (!(&done)) begin
      $fatal(1, "common_fifo: watchdog after %0d cycles, done %b", WATCHDOG_CYCLES, done);
    end
    $display("common_fifo: PASS, five FIFOs matched their queue models");
    $finish;
  end

endmodule
