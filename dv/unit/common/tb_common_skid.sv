// Testbench of kt_skid.
module tb_common_skid;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] done;

  always #5 clk = !clk;

  fifo_harness #(
      .WIDTH(24),
      .SKID (1'b1),
      .WORDS(50000)
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  fifo_harness #(
      .WIDTH(130),
      .SKID (1'b1),
      .WORDS(50000)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES && !(&done); cycle++) begin
      @(posedge clk);
    end
    if (!(&done)) begin
      $fatal(1, "common_skid: watchdog after %0d cycles, done %b", WATCHDOG_CYCLES, done);
    end
    $display("common_skid: PASS, two skid buffers matched their queue models");
    $finish;
  end

endmodule
