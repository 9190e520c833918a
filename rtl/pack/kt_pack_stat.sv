// Fault map lines, status counts and per-layer SINR sums of the packer.
module kt_pack_stat
  import kt_pkg::*;
  import kt_pack_pkg::*;
#(
    parameter bit HasIdft = 1'b1
) (
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,
    kt_stat_if.dst stat,

    // JOB OF THE STAT SIDE
    input  logic              job_valid,
    input  logic [KtTagW-1:0] job_tag,
    input  logic              job_no_data,
    output logic              job_next,

    // FAULT MAP LINES, one write request each
    output logic                       line_valid,
    output logic [         KtTagW-1:0] line_tag,
    output logic [        KtAddrW-1:0] line_addr,
    output logic [      KtWrDataW-1:0] line_data,
    output logic [PackLineEntries-1:0] line_entries,
    input  logic                       line_pop,

    // TOTALS OF THE LAST FINISHED JOB
    output logic                         snap_valid,
    output logic [     KtTagW-1:0]       snap_tag,
    output logic [           15:0]       snap_flagged,
    output logic [           15:0]       snap_clipped,
    output logic [           15:0]       snap_loaded,
    output logic [           15:0]       snap_failed,
    output logic [           15:0]       snap_promoted,
    output logic [KtMaxLayers-1:0][31:0] snap_sinr,
    output logic                         snap_final,     // SINR sums of DFT-s-OFDM layers formed
    input  logic                         snap_release,

    // AVERAGED SINR OF DFT-S-OFDM LAYERS
    input logic                rho_valid,
    input logic [KtLayerW-1:0] rho_layer,
    input logic [  KtRhoW-1:0] rho_bar,
    input logic                scale_start  // every rho_bar of the snapshot's job has arrived
);

  localparam int LineDepth = 2;
  localparam int EntryW = KtFaultW;

  // A new fault map line starts when the 4-bit entry counter wraps.
  if (PackLineEntries != 16) begin : g_entries_check
    $error("kt_pack_stat: a fault map line must hold 16 entries");
  end

  typedef struct packed {
    logic [KtTagW-1:0]          tag;
    logic [KtAddrW-1:0]         addr;
    logic [KtWrDataW-1:0]       data;
    logic [PackLineEntries-1:0] entries;
  } line_t;

  typedef struct packed {
    logic [15:0]                  flagged;
    logic [15:0]                  clipped;
    logic [15:0]                  loaded;
    logic [15:0]                  failed;
    logic [15:0]                  promoted;
    logic [KtMaxLayers-1:0][31:0] sinr;
  } totals_t;

  typedef enum logic [1:0] {
    StatIdle,
    StatRun,
    StatNext
  } stat_state_e;

  // The position of a record comes from the stat side's own count.
  typedef struct packed {
    logic [KtTagW-1:0]                  tag;
    logic [KtFaultW-1:0]                fault;
    logic [KtMaxLayers-1:0]             sinr_valid;
    logic [KtMaxLayers-1:0][KtRhoW-1:0] rho;
    logic [3:0]                         clipped_res;
  } record_t;

  // INPUT REGISTER
  record_t rec_in;
  record_t rec;
  logic    rec_valid;
  logic    rec_ready;

  assign rec_in = '{
          tag: stat.stat.tag,
          fault: stat.stat.fault,
          sinr_valid: stat.stat.sinr_valid,
          rho: stat.stat.rho,
          clipped_res: stat.stat.clipped_res
      };

  // position fields of the link, compared with the count by the checker only
  logic unused_position;
  assign unused_position = ^{stat.stat.sc, stat.stat.job_last};

  kt_skid #(
      .WIDTH($bits(record_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stat.valid),
      .in_ready (stat.ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec)
  );

  // JOB STATE
  stat_state_e                                   state_q;
  logic        [         KtTagW-1:0]             tag_q;
  logic        [                4:0]             layers_q;
  logic        [          KtScW-1:0]             sc_q;
  logic        [          KtScW-1:0]             sc_last_q;  // K - 1
  logic        [                3:0]             entry_q;  // entry within the line
  logic        [        KtAddrW-1:0]             addr_q;
  logic        [PackLineEntries-1:0][EntryW-1:0] line_q;
  totals_t                                       totals_q;

  logic                                          drop;
  logic                                          accept;
  logic                                          rec_end;
  logic                                          line_end;
  logic                                          line_push;
  logic                                          line_push_ready;

  assign rec_end = (sc_q == sc_last_q);
  assign line_end = rec_end || (entry_q == 4'(PackLineEntries - 1));

  // Records of an aborted job are taken and dropped wherever the stat side is.
  assign drop = rec_valid && ctx.abort[rec.tag];
  assign accept = rec_valid && !drop && (state_q == StatRun) && (rec.tag == tag_q) &&
      !ctx.abort[tag_q] && (!line_end || line_push_ready) && (!rec_end || !snap_valid);
  assign rec_ready = drop || accept;
  assign line_push = accept && line_end;

  assign job_next = (state_q == StatNext);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StatIdle;
    end else begin
      unique case (state_q)
        StatIdle: begin
          if (job_valid) state_q <= job_no_data ? StatNext : StatRun;
        end
        StatRun: begin
          if (ctx.abort[tag_q] || (accept && rec_end)) state_q <= StatNext;
        end
        default: state_q <= StatIdle;
      endcase
    end
  end

  // TOTALS
  // A DFT-s-OFDM layer counts its subcarriers that are not erased, and the
  // count is multiplied by rho_bar once the transform pass has sent it.
  totals_t                   totals_next;
  logic    [KtMaxLayers-1:0] dfts_q;  // DFT-s-OFDM layers of the stat side's job

  always_comb begin
    totals_next = totals_q;
    totals_next.flagged = totals_q.flagged + 16'(rec.fault[KtMaxLayers-1:0] != '0);
    totals_next.clipped = totals_q.clipped + 16'(rec.clipped_res);
    totals_next.loaded = totals_q.loaded + 16'(rec.fault[KtFaultLoaded]);
    totals_next.failed = totals_q.failed + 16'(rec.fault[KtFaultFailed]);
    totals_next.promoted = totals_q.promoted + 16'(rec.fault[KtFaultPromoted]);
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      logic [32:0] sum;
      sum = 33'(totals_q.sinr[layer]);
      if (rec.sinr_valid[layer] && (5'(layer) < layers_q)) begin
        sum = sum + (dfts_q[layer] ? 33'd1 : 33'(rec.rho[layer]));
      end
      totals_next.sinr[layer] = sum[32] ? '1 : sum[31:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
      layers_q <= '0;
      dfts_q <= '0;
      sc_q <= '0;
      sc_last_q <= '0;
      entry_q <= '0;
      addr_q <= '0;
      totals_q <= '0;
      snap_valid <= 1'b0;
    end else begin
      if ((state_q == StatIdle) && job_valid) begin
        tag_q <= job_tag;
        layers_q <= ctx.ctx[job_tag].layers;
        dfts_q <= HasIdft ? ctx.ctx[job_tag].dfts & kt_layer_mask(ctx.ctx[job_tag].layers) : '0;
        sc_q <= '0;
        sc_last_q <= KtScW'({ctx.ctx[job_tag].rb_count, 3'b000}) +
            KtScW'({ctx.ctx[job_tag].rb_count, 2'b00}) - 1'b1;
        entry_q <= '0;
        addr_q <= ctx.ctx[job_tag].fault_addr;
        totals_q <= '0;
      end else if (accept) begin
        sc_q <= sc_q + 1'b1;
        entry_q <= entry_q + 1'b1;
        if (line_end) addr_q <= addr_q + KtAddrW'(KtWrDataW / 8);
        totals_q <= rec_end ? '0 : totals_next;
      end

      if (accept && rec_end) begin
        snap_valid <= 1'b1;
      end else if (snap_release) begin
        snap_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) line_q[entry_q] <= rec.fault;
  end

  logic [KtMaxLayers-1:0] snap_dfts;

  always_ff @(posedge clk) begin
    if (accept && rec_end) begin
      snap_tag <= tag_q;
      snap_dfts <= dfts_q;
      snap_flagged <= totals_next.flagged;
      snap_clipped <= totals_next.clipped;
      snap_loaded <= totals_next.loaded;
      snap_failed <= totals_next.failed;
      snap_promoted <= totals_next.promoted;
    end
  end

  // DFT-S-OFDM SINR SUMS
  // One layer per cycle through one multiplier. The count and rho_bar of the
  // layer are selected into registers first, and the product is registered
  // before it replaces the count. A count of at most 3,276 times a 20-bit
  // rho_bar fits 32 bits.
  localparam int CountW = 12;

  logic                               scale_run_q;
  logic                               scaled_q;
  logic [   KtLayerW-1:0]             scale_layer_q;
  logic                               operand_valid_q;
  logic [   KtLayerW-1:0]             operand_layer_q;
  logic [     CountW-1:0]             operand_count_q;
  logic [     KtRhoW-1:0]             operand_rho_q;
  logic                               product_valid_q;
  logic [   KtLayerW-1:0]             product_layer_q;
  logic [           31:0]             product_q;
  logic [KtMaxLayers-1:0][KtRhoW-1:0] rho_q;

  if (HasIdft) begin : g_rho
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rho_q <= '0;
      end else if (rho_valid) begin
        rho_q[rho_layer] <= rho_bar;
      end
    end
  end else begin : g_no_rho
    logic unused_rho;
    assign rho_q = '0;
    assign unused_rho = ^{rho_valid, rho_layer, rho_bar};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_run_q <= 1'b0;
      scaled_q <= 1'b0;
      scale_layer_q <= '0;
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= scale_run_q && !snap_release && snap_dfts[scale_layer_q];
      product_valid_q <= operand_valid_q && !snap_release;
      // The status of an aborted job does not wait for the sums, so its release
      // also ends a run, or the run would finish into the next job's snapshot.
      if (snap_release) begin
        scale_run_q <= 1'b0;
        scaled_q <= 1'b0;
      end else if (scale_start && snap_valid && !scale_run_q && !scaled_q) begin
        scale_run_q   <= 1'b1;
        scale_layer_q <= '0;
      end else if (scale_run_q) begin
        scale_layer_q <= scale_layer_q + 1'b1;
        if (scale_layer_q == KtLayerW'(KtMaxLayers - 1)) begin
          scale_run_q <= 1'b0;
          scaled_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_run_q) begin
      operand_layer_q <= scale_layer_q;
      operand_count_q <= snap_sinr[scale_layer_q][CountW-1:0];
      operand_rho_q   <= rho_q[scale_layer_q];
    end
    if (operand_valid_q) begin
      product_layer_q <= operand_layer_q;
      product_q <= 32'(operand_count_q) * 32'(operand_rho_q);
    end
  end

  always_ff @(posedge clk) begin
    if (accept && rec_end) begin
      snap_sinr <= totals_next.sinr;
    end else if (product_valid_q) begin
      snap_sinr[product_layer_q] <= product_q;
    end
  end

  // The last product lands two cycles after the run ends.
  assign snap_final = snap_valid &&
      ((snap_dfts == '0) || (scaled_q && !operand_valid_q && !product_valid_q));

  // FAULT MAP LINES
  line_t line_new;
  line_t line_head;
  logic [$clog2(LineDepth+1)-1:0] line_count;

  always_comb begin
    line_new.tag  = tag_q;
    line_new.addr = addr_q;
    for (int entry = 0; entry < PackLineEntries; entry++) begin
      // entries past the line's end go out as zero under strobe-off, never as stale words
      if (4'(entry) == entry_q) line_new.data[EntryW*entry+:EntryW] = rec.fault;
      else if (4'(entry) < entry_q) line_new.data[EntryW*entry+:EntryW] = line_q[entry];
      else line_new.data[EntryW*entry+:EntryW] = '0;
      line_new.entries[entry] = (4'(entry) <= entry_q);
    end
  end

  kt_fifo #(
      .WIDTH($bits(line_t)),
      .DEPTH(LineDepth)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_push),
      .in_ready (line_push_ready),
      .in_data  (line_new),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_head),
      .count    (line_count)
  );

  // the queue's own count is not needed, because a line is pushed only with room
  logic unused_count;
  assign unused_count = ^line_count;

  assign line_tag = line_head.tag;
  assign line_addr = line_head.addr;
  assign line_data = line_head.data;
  assign line_entries = line_head.entries;

endmodule
