// Testbench clock, synchronous reset, cycle counter and watchdog.
module kt_tb_clkrst #(
    parameter int unsigned PERIOD_PS = 3125,
    parameter longint unsigned WATCHDOG_CYCLES = 2_000_000
) (
    output logic clk,
    output logic rst_n
);
  longint unsigned cycle = 0;  // rising edges so far
  longint unsigned watchdog_limit = WATCHDOG_CYCLES;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    if ($value$plusargs("watchdog=%d", watchdog_limit))
      $display("[clkrst] watchdog at %0d cycles", watchdog_limit);
    forever begin
      #(PERIOD_PS / 2 * 1ps) clk = 1'b1;
      #((PERIOD_PS - PERIOD_PS / 2) * 1ps) clk = 1'b0;
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle + 1 >= watchdog_limit)
      $fatal(1, "[clkrst] watchdog expired at cycle %0d", cycle + 1);
  end

  task automatic wait_cycles(input longint unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_watchdog(input longint unsigned limit);
    watchdog_limit = limit;
  endtask

  // Hold reset low for n rising edges, then release it after the last one.
  task automatic reset(input int unsigned n = 16);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Reset in the middle of traffic, after a delay in cycles.
  task automatic reset_after(input int unsigned delay, input int unsigned n = 4);
    repeat (delay) @(posedge clk);
    $display("[clkrst] reset asserted at cycle %0d for %0d cycles", cycle + 1, n);
    reset(n);
  endtask
endmodule
