// LLRs of the transform pass: packs each DFT-s-OFDM layer's beats into lines of its LLR buffer.
module kt_pack_pass
  import kt_pkg::*;
  import kt_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,

    // TRANSFORM BEATS
    input  logic               beat_valid,
    output logic               beat_ready,
    input  kt_pack_pass_beat_t beat,

    // BURST REQUESTS
    output logic                run_valid,
    output logic [  KtTagW-1:0] run_tag,
    output logic [ KtAddrW-1:0] run_addr,
    output logic [KtBeatsW-1:0] run_beats,
    input  logic                run_take,

    // DATA BEATS
    output logic                    data_valid,
    output logic [   KtWrDataW-1:0] data,
    output logic [PackGranules-1:0] data_granules,
    output logic                    data_last,
    input  logic                    data_pop,

    // PROGRESS
    output logic              held_valid,  // a line is queued or being packed
    output logic [KtTagW-1:0] held_tag,
    output logic              last_valid,  // the pass's last beat has been packed
    output logic [KtTagW-1:0] last_tag
);

  localparam int Lanes = KtLanesPerBeat;

  // STAGE 1
  // The layer offset l LLR_STRIDE is a 4 x 32 product. It is formed here as two
  // sums of two shifted terms each, which the next stage adds to LLR_ADDR.
  logic                                         p1_valid;
  logic                                         p1_ready;
  logic [         KtTagW-1:0]                   p1_tag;
  logic                                         p1_start;  // time point 0 of symbol 0
  logic                                         p1_end;  // last time point of symbol 11
  logic                                         p1_last;  // last beat of the pass
  logic [                2:0]                   p1_count;  // granules of the vector, Qm / 2
  logic [PackVecGranules-1:0][PackGranuleW-1:0] p1_vec;
  logic [               34:0]                   p1_offset_low;  // bits 1:0 of l
  logic [               35:0]                   p1_offset_high;  // bits 3:2 of l

  logic                                         beat_start;
  logic                                         beat_end;
  logic [               34:0]                   offset_low;
  logic [               35:0]                   offset_high;

  always_comb begin
    logic [31:0] stride;
    stride = ctx.ctx[beat.tag].llr_stride;
    offset_low = (beat.layer[0] ? 35'(stride) : '0) + (beat.layer[1] ? {2'd0, stride, 1'b0} : '0);
    offset_high = (beat.layer[2] ? {2'd0, stride, 2'b0} : '0) + (beat.layer[3] ? {1'd0, stride, 3'b0} : '0);
  end

  assign beat_start = (beat.symbol == '0) && (beat.sc == '0);
  assign beat_end = (beat.symbol == 4'(KtSymbols - 1)) &&
      (beat.sc + KtScW'(Lanes) == KtScW'({ctx.ctx[beat.tag].rb_count, 3'b000}) +
      KtScW'({ctx.ctx[beat.tag].rb_count, 2'b00}));
  assign beat_ready = p1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else if (p1_ready) begin
      p1_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && p1_ready) begin
      p1_tag   <= beat.tag;
      p1_start <= beat_start;
      p1_end   <= beat_end;
      p1_last  <= beat.job_last;
      p1_count <= 3'(beat.modulation) + 3'd1;
      p1_vec   <= kt_pack_compact(beat.modulation, beat.llr);
      if (beat_start) begin
        p1_offset_low  <= offset_low;
        p1_offset_high <= offset_high;
      end
    end
  end

  // STAGE 2, LINE ASSEMBLY
  logic           [PackGranules-1:0][PackGranuleW-1:0] line_q;
  logic           [PackGranules-1:0]                   mask_q;
  logic           [             2:0]                   pos_q;
  logic           [     KtAddrW-1:0]                   addr_q;
  logic                                                first_q;  // next line opens the layer

  logic                                                cur_first;
  kt_pack_merge_t                                      merge;
  logic                                                emit;
  logic                                                line_ready;

  always_comb begin
    cur_first = p1_start || first_q;
    merge = kt_pack_merge(p1_start ? '0 : line_q, p1_start ? '0 : mask_q, p1_start ? '0 : pos_q,
                          p1_vec, p1_count);

    // A layer holds 18 N Qm granules, so its last line ends at granule 4 or 8.
    emit = (merge.fill >= 4'(PackGranules)) || p1_end;
  end

  assign p1_ready = !p1_valid || !emit || line_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q  <= '0;
      pos_q   <= '0;
      first_q <= 1'b0;
    end else if (p1_valid && p1_ready) begin
      pos_q <= merge.fill[2:0];
      if (emit) begin
        mask_q  <= merge.spill_mask;
        first_q <= 1'b0;
      end else begin
        mask_q  <= merge.mask;
        first_q <= cur_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid && p1_ready) begin
      line_q <= emit ? merge.spill_line : merge.line;
    end
  end

  // LINE ADDRESS
  // No line closes on the first beat of a layer, so that beat only loads the
  // layer's base into base_q, and the layer's first line is placed there.
  logic [KtAddrW-1:0] base_q;
  logic [KtAddrW-1:0] line_addr;

  assign line_addr = first_q ? base_q : addr_q;

  always_ff @(posedge clk) begin
    if (p1_valid && p1_start) begin
      base_q <= ctx.ctx[p1_tag].llr_addr + KtAddrW'(p1_offset_low) + KtAddrW'(p1_offset_high);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else if (p1_valid && emit && line_ready) begin
      addr_q <= line_addr + KtAddrW'(KtWrDataW / 8);
    end
  end

  // LINE QUEUE
  logic              lines_held;
  logic [KtTagW-1:0] lines_held_tag;
  logic              unused_mark;

  kt_pack_lines u_lines (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (ctx.abort),
      .in_valid     (p1_valid && emit),
      .in_ready     (line_ready),
      .in_tag       (p1_tag),
      .in_addr      (line_addr),
      .in_data      (merge.line),
      .in_granules  (merge.mask),
      .in_first     (first_q),
      .in_final     (p1_end),
      .in_mark      (1'b0),
      .run_valid    (run_valid),
      .run_tag      (run_tag),
      .run_addr     (run_addr),
      .run_beats    (run_beats),
      .run_take     (run_take),
      .data_valid   (data_valid),
      .data         (data),
      .data_granules(data_granules),
      .data_last    (data_last),
      .data_mark    (unused_mark),
      .data_pop     (data_pop),
      .held_valid   (lines_held),
      .held_tag     (lines_held_tag)
  );

  // A partial line in stage 2 belongs to the job of the last beat packed. The
  // partial line of an aborted job is forgotten, as the next pass starts afresh.
  logic [KtTagW-1:0] packed_tag_q;
  logic              partial_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_q <= 1'b0;
      packed_tag_q <= '0;
      last_valid <= 1'b0;
      last_tag <= '0;
    end else begin
      last_valid <= p1_valid && p1_ready && p1_last;
      if (p1_valid && p1_ready) begin
        partial_q <= !p1_end;
        packed_tag_q <= p1_tag;
        last_tag <= p1_tag;
      end else if (ctx.abort[packed_tag_q]) begin
        partial_q <= 1'b0;
      end
    end
  end

  // A beat in stage 1 counts even for an aborted job, so that its line reaches
  // the queue, where it is dropped, before the job's status.
  assign held_valid = p1_valid || (partial_q && !ctx.abort[packed_tag_q]) || lines_held;
  assign held_tag   = p1_valid ? p1_tag : partial_q ? packed_tag_q : lines_held_tag;

endmodule
