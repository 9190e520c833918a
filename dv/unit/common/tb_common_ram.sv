// Testbench of the RAM wrappers, on flops or on macro tiles.
module tb_common_ram;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [5:0] done;

  always #5 clk = !clk;

  // CONFIGURATIONS
  ram_harness #(
      .WIDTH(24),
      .DEPTH(64)
  ) u_sp_flops (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  ram_harness #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_sp_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  ram_harness #(
      .WIDTH(40),
      .DEPTH(1000)
  ) u_sp_deep (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  ram_harness #(
      .WIDTH(20),
      .DEPTH(50),
      .TWO_PORT(1'b1)
  ) u_two_port_flops (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  ram_harness #(
      .WIDTH(72),
      .DEPTH(100),
      .TWO_PORT(1'b1)
  ) u_two_port_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  ram_harness #(
      .WIDTH(130),
      .DEPTH(200),
      .TWO_PORT(1'b1)
  ) u_two_port_deep (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[5])
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES && !(&done); cycle++) begin
      @(posedge clk);
    end
    if (!(&done)) begin
      $fatal(1, "common_ram: watchdog after %0d cycles, done %b", WATCHDOG_CYCLES, done);
    end
`ifdef KT_RAM_MACROS
    $display("common_ram: PASS, six RAMs on macro tiles matched their array models");
`else
    $display("common_ram: PASS, six RAMs on plain arrays matched their array models");
`endif
    $finish;
  end

endmodule
