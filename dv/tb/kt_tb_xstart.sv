// Reset of kt_mud from unknown state: control outputs known and idle through reset and after it.
module kt_tb_xstart;
  import kt_pkg::*;

  localparam int unsigned ResetCycles = 16;  // rising edges with rst_n low
  localparam int unsigned IdleCycles = 64;  // checked after the release
  localparam int unsigned Controls = 10;
  localparam int unsigned PeriodPs = 3125;

  // PORTS
`include "kt_tb_ports.svh"

  kt_mud u_dut (.*);

  // CLOCK AND RESET
  int unsigned edges = 0;

  initial begin
    clk = 1'b0;
    forever begin
      #(PeriodPs / 2 * 1ps) clk = 1'b1;
      #((PeriodPs - PeriodPs / 2) * 1ps) clk = 1'b0;
    end
  end

  // Reset rises at the falling edge after the last reset cycle, so that every check of a reset
  // cycle sees rst_n low.
  initial rst_n = 1'b0;

  always @(posedge clk) edges <= edges + 1;

  always @(negedge clk) if (edges == ResetCycles) rst_n <= 1'b1;

  // IDLE INPUTS
  // The memory side holds every READY high, so that a VALID output would complete a transfer.
  assign apb_psel    = 1'b0;
  assign apb_penable = 1'b0;
  assign apb_pwrite  = 1'b0;
  assign apb_paddr   = '0;
  assign apb_pwdata  = '0;
  assign apb_pstrb   = '0;
  assign apb_pprot   = '0;
  assign smp_arready = 1'b1;
  assign smp_rvalid  = 1'b0;
  assign smp_rid     = '0;
  assign smp_rdata   = '0;
  assign smp_rresp   = '0;
  assign smp_rlast   = 1'b0;
  assign chn_arready = 1'b1;
  assign chn_rvalid  = 1'b0;
  assign chn_rid     = '0;
  assign chn_rdata   = '0;
  assign chn_rresp   = '0;
  assign chn_rlast   = 1'b0;
  assign wr_awready  = 1'b1;
  assign wr_wready   = 1'b1;
  assign wr_bvalid   = 1'b0;
  assign wr_bid      = '0;
  assign wr_bresp    = '0;

  // CONTROL OUTPUTS
  // The first eight must be low in reset.
  logic  [Controls-1:0] control;
  string                control_name[Controls];

  assign control = {
    irq,
    apb_pslverr,
    apb_pready,
    wr_bready,
    wr_wvalid,
    wr_awvalid,
    chn_rready,
    chn_arvalid,
    smp_rready,
    smp_arvalid
  };

  initial
    control_name = '{
        "smp_arvalid",
        "smp_rready",
        "chn_arvalid",
        "chn_rready",
        "wr_awvalid",
        "wr_wvalid",
        "wr_bready",
        "apb_pready",
        "apb_pslverr",
        "irq"
    };

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check_cycle(input string phase, input int unsigned edge_count,
                                      input bit in_reset);
    for (int i = 0; i < Controls; i++) begin
      checks++;
      if ($isunknown(control[i])) begin
        errors++;
        if (errors <= 40)
          $display("[xstart] ERROR %s cycle %0d: %s is %b", phase, edge_count, control_name[i],
                   control[i]);
      end else if (in_reset && i < 8 && control[i] !== 1'b0) begin
        errors++;
        if (errors <= 40)
          $display("[xstart] ERROR %s cycle %0d: %s is high in reset", phase, edge_count,
                   control_name[i]);
      end
    end
  endfunction

  // Unknown bits of the address and data outputs
  function automatic int unsigned unknown_bits();
    return $countbits({smp_araddr, chn_araddr, wr_awaddr, wr_wdata, wr_wstrb, apb_prdata, wr_wlast},
                      1'bx, 1'bz);
  endfunction

  // MAIN
  // Outputs are sampled a quarter cycle after the rising edge that set them.
  // Some output bit must be unknown before the first edge, or the run did not start from X.
  initial begin
    int unsigned unknown_start;
    $display("[xstart] reset held for %0d cycles, idle for %0d cycles after it", ResetCycles,
             IdleCycles);
    #(PeriodPs / 4 * 1ps);
    unknown_start = unknown_bits() + $countbits(control, 1'bx, 1'bz);
    $display("[xstart] before the first edge: %0d control outputs and %0d address and data bits unknown",
             $countbits(control, 1'bx, 1'bz), unknown_bits());
    if (unknown_start == 0) $fatal(1, "[xstart] every output known before the first edge");

    for (int unsigned n = 1; n <= ResetCycles; n++) begin
      @(posedge clk);
      #(PeriodPs / 4 * 1ps);
      if (rst_n !== 1'b0 || edges != n) $fatal(1, "[xstart] reset cycle %0d out of step", n);
      check_cycle("reset", n, 1'b1);
    end
    $display("[xstart] end of reset: %0d address and data output bits unknown", unknown_bits());

    for (int unsigned n = 1; n <= IdleCycles; n++) begin
      @(posedge clk);
      #(PeriodPs / 4 * 1ps);
      if (rst_n !== 1'b1 || edges != ResetCycles + n)
        $fatal(1, "[xstart] idle cycle %0d out of step", n);
      check_cycle("idle", n, 1'b0);
    end
    $display("[xstart] end of idle: %0d address and data output bits unknown", unknown_bits());

    if (checks != Controls * (ResetCycles + IdleCycles))
      $fatal(1, "[xstart] %0d checks made, expected %0d", checks,
             Controls * (ResetCycles + IdleCycles));
    if (errors != 0) $fatal(1, "[xstart] FAILED with %0d errors", errors);
    $display("[xstart] PASSED: %0d control outputs known over %0d cycles", Controls,
             ResetCycles + IdleCycles);
    $finish;
  end
endmodule
