// Formal harness for kt_regs: interrupt status, APB response and error log occupancy.
module kt_fv_regs
  import kt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic               [11:0] apb_paddr,
    input logic               [31:0] apb_pwdata,
    input logic               [ 3:0] apb_pstrb,
    input logic     [KtRingIdxW-1:0] cons_idx,
    input logic                      busy,
    input logic                      halted,
    input logic                      ev_done,
    input logic                      ev_job_error,
    input logic                      ev_fatal,
    input logic                      log_valid,
    input kt_code_e                  log_code,
    input logic               [ 7:0] log_detail,
    input logic         [KtTagW-1:0] log_tag,
    input logic               [31:0] log_job_id,
    input logic        [KtAddrW-1:0] log_addr
);

  localparam logic [11:0] AddrIrqStatus = 12'h040;
  localparam logic [11:0] AddrErrlogPop = 12'h054;

  kt_regs_if regs ();

  assign regs.cons_idx = cons_idx;
  assign regs.busy = busy;
  assign regs.halted = halted;
  assign regs.ev_done = ev_done;
  assign regs.ev_job_error = ev_job_error;
  assign regs.ev_fatal = ev_fatal;
  assign regs.log_valid = log_valid;
  assign regs.log_code = log_code;
  assign regs.log_detail = log_detail;
  assign regs.log_tag = log_tag;
  assign regs.log_job_id = log_job_id;
  assign regs.log_addr = log_addr;

  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  kt_regs u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .regs       (regs),
      .irq        (irq)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // INTERNAL STATE
  logic [3:0] irq_status;
  logic [4:0] log_count;
  logic log_push;
  logic log_overflow;

  assign irq_status = u_dut.irq_status_q;
  assign log_count = u_dut.log_count_q;
  assign log_push = u_dut.log_push;
  assign log_overflow = u_dut.log_overflow_q;

  // ACCESSES OF THE PREVIOUS CYCLE
  logic write_access;
  logic [3:0] events;
  logic [3:0] clears;
  logic pop_write;
  logic past_active;
  logic [3:0] past_status;
  logic [3:0] past_events;
  logic [3:0] past_clears;
  logic past_full;
  logic past_valid;
  logic past_pop;
  logic past_push;

  assign write_access = apb_psel && apb_penable && apb_pwrite;
  assign events = {log_push, ev_fatal, ev_job_error, ev_done};
  assign clears = (write_access && {apb_paddr[11:2], 2'b00} == AddrIrqStatus && apb_pstrb[0]) ?
      apb_pwdata[3:0] : 4'h0;
  assign pop_write = write_access && {apb_paddr[11:2], 2'b00} == AddrErrlogPop;

  always_ff @(posedge clk) begin
    past_active <= rst_n;
    past_status <= irq_status;
    past_events <= events;
    past_clears <= clears;
    past_full <= log_count == 5'd16;
    past_valid <= log_valid;
    past_pop <= pop_write;
    past_push <= log_push;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_ready_in_access : assert (apb_pready == (apb_psel && apb_penable));
      a_error_with_ready : assert (!apb_pslverr || apb_pready);
      a_log_bounded : assert (log_count <= 5'd16);
      a_full_pop_accepts : assert (!(log_count == 5'd16 && log_valid && pop_write) || log_push);
      a_push_below_full : assert (!log_valid || log_push || log_count == 5'd16);
    end else begin
      a_ready_low_in_reset : assert (!apb_pready && !apb_pslverr);
    end
    if (rst_n && past_active) begin
      a_event_keeps_bit : assert ((irq_status & past_events) == past_events);
      a_status_next : assert (irq_status == ((past_status & ~past_clears) | past_events));
      a_full_pop_keeps_full : assert (!(past_full && past_valid && past_pop) || log_count == 5'd16);
      a_full_pop_no_overflow : assert (!(past_full && past_valid && past_pop) || !log_overflow);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_full_pop_push : cover (log_count == 5'd16 && log_valid && pop_write);
      c_clear_meets_event : cover (clears[0] && ev_done);
    end
  end

endmodule
