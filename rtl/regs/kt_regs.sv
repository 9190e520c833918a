// APB4 register block with interrupt status and the error log.
module kt_regs
  import kt_pkg::*;
#(
    parameter bit HasIdft     = 1'b0,
    parameter bit HasPrecoder = 1'b0,
    parameter int GramLanes   = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

           kt_regs_if.regs regs,
    output logic           irq
);

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCaps = 12'h008;
  localparam logic [11:0] AddrCtrl = 12'h010;
  localparam logic [11:0] AddrStat = 12'h014;
  localparam logic [11:0] AddrRingBaseLo = 12'h020;
  localparam logic [11:0] AddrRingBaseHi = 12'h024;
  localparam logic [11:0] AddrRingSize = 12'h028;
  localparam logic [11:0] AddrProdIdx = 12'h02C;
  localparam logic [11:0] AddrConsIdx = 12'h030;
  localparam logic [11:0] AddrTimeout = 12'h034;
  localparam logic [11:0] AddrIrqStatus = 12'h040;
  localparam logic [11:0] AddrIrqEnable = 12'h044;
  localparam logic [11:0] AddrErrlogStat = 12'h050;
  localparam logic [11:0] AddrErrlogPop = 12'h054;
  localparam logic [11:0] AddrErrlogCode = 12'h058;
  localparam logic [11:0] AddrErrlogJob = 12'h05C;
  localparam logic [11:0] AddrErrlogAddrLo = 12'h060;
  localparam logic [11:0] AddrErrlogAddrHi = 12'h064;
  localparam logic [11:0] AddrJobsDone = 12'h070;
  localparam logic [11:0] AddrJobsFailed = 12'h074;

  localparam logic [31:0] IdValue = 32'h4B54_4D44;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int IrqBits = 4;
  localparam int LogDepth = 16;
  localparam int LogIdxW = 4;
  localparam logic [12:0] RingSizeMin = 13'd2;
  localparam logic [12:0] RingSizeMax = 13'd4096;
  localparam logic [KtTimeoutW-1:0] TimeoutReset = 24'd65536;

  typedef struct packed {
    kt_code_e           code;
    logic [7:0]         detail;
    logic [KtTagW-1:0]  tag;
    logic [31:0]        job_id;
    logic [KtAddrW-1:0] addr;
  } log_entry_t;

  // STATE
  logic                        enable_q;
  logic       [          31:8] ring_lo_q;
  logic       [           7:0] ring_hi_q;
  logic       [          12:0] ring_size_q;
  logic       [KtRingIdxW-1:0] prod_idx_q;
  logic       [KtTimeoutW-1:0] timeout_q;
  logic       [   IrqBits-1:0] irq_status_q;
  logic       [   IrqBits-1:0] irq_enable_q;
  logic       [          31:0] jobs_done_q;
  logic       [          31:0] jobs_failed_q;
  log_entry_t                  log_mem        [LogDepth];
  logic       [   LogIdxW-1:0] log_head_q;
  logic       [     LogIdxW:0] log_count_q;
  logic                        log_overflow_q;

  // ACCESS DECODE
  logic                        access;
  logic                        wr_access;
  logic                        rd_access;
  logic       [          11:0] addr;
  logic       [          31:0] strb_mask;
  logic                        ring_writable;

  assign access = apb_psel && apb_penable;
  assign wr_access = access && apb_pwrite;
  assign rd_access = access && !apb_pwrite;
  assign addr = {apb_paddr[11:2], 2'b00};

  // byte offset within a word carries no meaning
  logic unused_paddr;
  assign unused_paddr  = ^apb_paddr[1:0];
  assign ring_writable = !enable_q && !regs.busy;

  always_comb begin
    for (int byte_idx = 0; byte_idx < 4; byte_idx++) begin
      strb_mask[8*byte_idx+:8] = {8{apb_pstrb[byte_idx]}};
    end
  end

  // merge of write data with the current value under PSTRB
  function automatic logic [31:0] merged(input logic [31:0] current, input logic [31:0] data,
                                         input logic [31:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // READ VALUES
  logic       [31:0] ring_lo_value;
  logic       [31:0] ring_hi_value;
  logic       [31:0] ring_size_value;
  logic       [31:0] prod_value;
  logic       [31:0] timeout_value;
  logic       [31:0] ring_size_next;
  logic       [31:0] prod_next;
  logic       [31:0] timeout_next;
  logic       [31:0] ring_lo_next;
  logic       [31:0] ring_hi_next;
  logic       [31:0] irq_enable_next;
  log_entry_t        log_head;
  logic              log_empty;

  assign ring_lo_value = {ring_lo_q, 8'h00};
  assign ring_hi_value = {24'h0, ring_hi_q};
  assign ring_size_value = {19'h0, ring_size_q};
  assign prod_value = {20'h0, prod_idx_q};
  assign timeout_value = {8'h0, timeout_q};
  assign ring_size_next = merged(ring_size_value, apb_pwdata, strb_mask);
  assign prod_next = merged(prod_value, apb_pwdata, strb_mask);
  assign timeout_next = merged(timeout_value, apb_pwdata, strb_mask);
  assign ring_lo_next = merged(ring_lo_value, apb_pwdata, strb_mask);
  assign ring_hi_next = merged(ring_hi_value, apb_pwdata, strb_mask);
  assign irq_enable_next = merged({28'h0, irq_enable_q}, apb_pwdata, strb_mask);

  // bits outside the fields are dropped on write
  logic unused_merge;
  assign unused_merge = ^{ring_lo_next[7:0], ring_hi_next[31:8], irq_enable_next[31:IrqBits], ring_size_next[31:13],
      prod_next[31:KtRingIdxW], timeout_next[31:KtTimeoutW]};
  assign log_empty = (log_count_q == '0);
  assign log_head = log_empty ? '0 : log_mem[log_head_q];

  // WRITE LEGALITY
  logic write_ok;

  always_comb begin
    unique case (addr)
      AddrCtrl, AddrIrqStatus, AddrIrqEnable, AddrErrlogPop: write_ok = 1'b1;
      AddrRingBaseLo, AddrRingBaseHi: write_ok = ring_writable;
      AddrRingSize:
      write_ok = ring_writable && (ring_size_next[12:0] >= RingSizeMin) && (ring_size_next[12:0] <= RingSizeMax);
      AddrProdIdx: write_ok = ({1'b0, prod_next[KtRingIdxW-1:0]} < ring_size_q);
      AddrTimeout: write_ok = (timeout_next[KtTimeoutW-1:0] != '0);
      default: write_ok = 1'b0;
    endcase
  end

  logic read_ok;
  always_comb begin
    unique case (addr)
      AddrId, AddrVersion, AddrCaps, AddrCtrl, AddrStat, AddrRingBaseLo, AddrRingBaseHi, AddrRingSize,
          AddrProdIdx, AddrConsIdx, AddrTimeout, AddrIrqStatus, AddrIrqEnable, AddrErrlogStat,
          AddrErrlogCode, AddrErrlogJob, AddrErrlogAddrLo, AddrErrlogAddrHi, AddrJobsDone,
          AddrJobsFailed:
      read_ok = 1'b1;
      default: read_ok = 1'b0;
    endcase
  end

  logic do_write;
  assign do_write = wr_access && write_ok;

  // APB RESPONSE
  always_comb begin
    apb_prdata = '0;
    if (rd_access) begin
      unique case (addr)
        AddrId: apb_prdata = IdValue;
        AddrVersion: apb_prdata = VersionValue;
        AddrCaps: apb_prdata = {GramLanes[15:0], 12'h0, 1'b1, 1'b1, HasPrecoder, HasIdft};
        AddrCtrl: apb_prdata = {31'h0, enable_q};
        AddrStat: apb_prdata = {29'h0, !log_empty, regs.halted, regs.busy};
        AddrRingBaseLo: apb_prdata = ring_lo_value;
        AddrRingBaseHi: apb_prdata = ring_hi_value;
        AddrRingSize: apb_prdata = ring_size_value;
        AddrProdIdx: apb_prdata = prod_value;
        AddrConsIdx: apb_prdata = {20'h0, regs.cons_idx};
        AddrTimeout: apb_prdata = timeout_value;
        AddrIrqStatus: apb_prdata = {28'h0, irq_status_q};
        AddrIrqEnable: apb_prdata = {28'h0, irq_enable_q};
        AddrErrlogStat: apb_prdata = {23'h0, log_overflow_q, 3'h0, log_count_q};
        AddrErrlogCode: apb_prdata = {14'h0, log_head.tag, log_head.detail, log_head.code};
        AddrErrlogJob: apb_prdata = log_head.job_id;
        AddrErrlogAddrLo: apb_prdata = log_head.addr[31:0];
        AddrErrlogAddrHi: apb_prdata = {24'h0, log_head.addr[KtAddrW-1:32]};
        AddrJobsDone: apb_prdata = jobs_done_q;
        AddrJobsFailed: apb_prdata = jobs_failed_q;
        default: apb_prdata = '0;
      endcase
    end
  end

  assign apb_pready  = rst_n && access;
  assign apb_pslverr = rst_n && access && (apb_pwrite ? !write_ok : !read_ok);

  // CONTROL REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      ring_lo_q <= '0;
      ring_hi_q <= '0;
      ring_size_q <= RingSizeMin;
      timeout_q <= TimeoutReset;
      irq_enable_q <= '0;
    end else if (do_write) begin
      unique case (addr)
        AddrCtrl: if (apb_pstrb[0]) enable_q <= apb_pwdata[0];
        AddrRingBaseLo: ring_lo_q <= ring_lo_next[31:8];
        AddrRingBaseHi: ring_hi_q <= ring_hi_next[7:0];
        AddrRingSize: ring_size_q <= ring_size_next[12:0];
        AddrTimeout: timeout_q <= timeout_next[KtTimeoutW-1:0];
        AddrIrqEnable: irq_enable_q <= irq_enable_next[IrqBits-1:0];
        default: ;
      endcase
    end
  end

  // PRODUCER INDEX
  // The index takes one write enable and a two-way data select. Written from two arms of the
  // case above, it gave the synthesized reference an unknown value for the addresses of neither arm.
  logic prod_write;
  logic [KtRingIdxW-1:0] prod_idx_next;

  assign prod_write = do_write && (addr == AddrRingSize || addr == AddrProdIdx);
  assign prod_idx_next = (addr == AddrRingSize) ? '0 : prod_next[KtRingIdxW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_idx_q <= '0;
    end else if (prod_write) begin
      prod_idx_q <= prod_idx_next;
    end
  end

  assign regs.enable = enable_q;
  assign regs.ring_reset = do_write && (addr == AddrRingSize);
  assign regs.halt_clear = do_write && (addr == AddrCtrl) && apb_pstrb[0] && apb_pwdata[1];
  assign regs.ring_base = {ring_hi_q, ring_lo_q};
  assign regs.ring_size = ring_size_q;
  assign regs.prod_idx = prod_idx_q;
  assign regs.timeout = timeout_q;

  // INTERRUPTS
  logic [IrqBits-1:0] irq_events;
  logic [IrqBits-1:0] irq_clear;
  logic               log_push;

  assign irq_events = {log_push, regs.ev_fatal, regs.ev_job_error, regs.ev_done};
  assign irq_clear = (do_write && (addr == AddrIrqStatus) && apb_pstrb[0]) ? apb_pwdata[IrqBits-1:0] : '0;

  // an event in the cycle of its clear keeps the bit set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(((irq_status_q & ~irq_clear) | irq_events) & irq_enable_q);
    end
  end

  // JOB COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_done_q   <= '0;
      jobs_failed_q <= '0;
    end else begin
      jobs_done_q   <= jobs_done_q + {31'h0, regs.ev_done};
      jobs_failed_q <= jobs_failed_q + {31'h0, regs.ev_job_error};
    end
  end

  // ERROR LOG
  logic log_pop;
  logic log_full;
  logic [LogIdxW-1:0] log_tail;

  assign log_pop  = do_write && (addr == AddrErrlogPop) && !log_empty;
  assign log_full = (log_count_q == LogDepth[LogIdxW:0]);
  assign log_push = regs.log_valid && (!log_full || log_pop);
  assign log_tail = log_head_q + log_count_q[LogIdxW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_head_q <= '0;
      log_count_q <= '0;
      log_overflow_q <= 1'b0;
    end else begin
      if (log_pop) log_head_q <= log_head_q + 1'b1;
      log_count_q <= log_count_q + {{LogIdxW{1'b0}}, log_push} - {{LogIdxW{1'b0}}, log_pop};
      if (regs.log_valid && log_full && !log_pop) begin
        log_overflow_q <= 1'b1;
      end else if (do_write && (addr == AddrErrlogPop)) begin
        log_overflow_q <= 1'b0;
      end
    end
  end

  // entries are read only below the count, so storage needs no reset
  always_ff @(posedge clk) begin
    if (log_push) begin
      log_mem[log_tail] <= '{
          code: regs.log_code,
          detail: regs.log_detail,
          tag: regs.log_tag,
          job_id: regs.log_job_id,
          addr: regs.log_addr
      };
    end
  end

endmodule
