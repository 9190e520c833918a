// Scratch row reader of the transform pass: reads, realignment and the point stream into the IDFT.
module kt_dfts_read
  import kt_pkg::*;
#(
    parameter int Slots = 32,  // 128-byte beats of read buffer
    parameter int MaxChunk = 16,  // beats of one read request
    localparam int SlotW = $clog2(Slots)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic           [     KtTagW-1:0] start_tag,
    input  logic           [    KtAddrW-1:0] start_base,      // SCRATCH_ADDR, bits 5:0 ignored
    input  logic           [      KtRbW-1:0] start_rb_count,
    input  logic           [KtMaxLayers-1:0] start_layers,    // DFT-s-OFDM layers below U
    input  logic                             abort,           // the running pass is aborted
           kt_rd_if.client                   rd,
           kt_idft_if.src                    feed,
    output logic                             row_valid,       // a row starts into the IDFT
    input  logic                             row_ready,
    output logic           [     KtTagW-1:0] row_tag,
    output logic           [   KtLayerW-1:0] row_layer,
    output logic           [  KtSymbolW-1:0] row_symbol,
    output logic                             row_last,        // last row of the pass
    output logic                             idle
);

  localparam int BeatBytes = KtSmpDataW / 8;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int WordsPerBeat = BeatBytes / 4;
  localparam int WordW = $clog2(WordsPerBeat);
  localparam int RowBytesW = 14;  // 48 N
  localparam int LayerBytesW = 18;  // 576 N
  localparam int LengthW = 12;  // M = 12 N
  localparam int RowSpanW = RowBytesW + 1;
  localparam int RowBeatsW = 8;
  localparam int FreeW = $clog2(Slots + 1);
  localparam int FeedDepth = 4;
  localparam int FeedCountW = $clog2(FeedDepth + 1);
  localparam int RowDepth = Slots;
  localparam int LastSymbol = KtSymbols - 1;

  // The slot pointers wrap by their width.
  if (Slots != 2 ** SlotW) begin : g_slots_check
    $error("kt_dfts_read: Slots must be a power of two");
  end

  typedef enum logic [2:0] {
    KT_REQ_IDLE,
    KT_REQ_SEEK,
    KT_REQ_ROW,
    KT_REQ_ISSUE,
    KT_REQ_DONE
  } req_state_e;

  typedef struct packed {
    logic [WordW-1:0]     word;    // first point's word within its beat
    logic [KtLayerW-1:0]  layer;
    logic [KtSymbolW-1:0] symbol;
    logic                 last;
  } row_t;

  typedef struct packed {
    logic signed [KtXW-1:0] re;
    logic signed [KtXW-1:0] im;
    logic                   last;
  } point_t;

  // PASS CONSTANTS
  logic [KtTagW-1:0] tag;
  logic [KtRbW-1:0] rb_count;
  logic [KtMaxLayers-1:0] layers;
  logic [RowBytesW-1:0] row_bytes;
  logic [LayerBytesW-1:0] layer_bytes;
  logic [LengthW-1:0] last_point;  // M - 1

  always_ff @(posedge clk) begin
    if (start) begin
      tag <= start_tag;
      rb_count <= start_rb_count;
      layers <= start_layers;
      row_bytes <= (RowBytesW'(start_rb_count) << 5) + (RowBytesW'(start_rb_count) << 4);
      layer_bytes <= (LayerBytesW'(start_rb_count) << 9) + (LayerBytesW'(start_rb_count) << 6);
      last_point <= (LengthW'(start_rb_count) << 3) + (LengthW'(start_rb_count) << 2) - 1'b1;
    end
  end

  // ROW SEQUENCE AND READ REQUESTS
  req_state_e req_state;
  logic [KtLayerW-1:0] req_layer;
  logic [KtSymbolW-1:0] req_symbol;
  logic [KtAddrW-1:0] layer_addr;
  logic [KtAddrW-1:0] row_addr;
  logic [KtAddrW-1:0] chunk_addr;
  logic [RowBeatsW-1:0] beats_left;
  logic req_row_last;
  logic [SlotW-1:0] wr_slot;
  logic [FreeW-1:0] free_slots;
  logic [FreeW-1:0] released;
  logic [RowBeatsW-1:0] chunk;
  logic [RowBeatsW-1:0] to_wrap;
  logic load;
  logic req_valid;
  logic [KtMaxLayers-1:0] layers_from;
  logic row_push;
  logic row_push_ready;
  row_t row_in;
  logic [RowSpanW-1:0] row_span;  // bytes from the first beat's start to the row's end

  assign layers_from = layers >> req_layer;
  assign to_wrap = RowBeatsW'(Slots) - RowBeatsW'(wr_slot);
  assign row_span = RowSpanW'(row_addr[BeatShift-1:0]) + RowSpanW'(row_bytes);

  always_comb begin
    chunk = beats_left;
    if (chunk > RowBeatsW'(MaxChunk)) begin
      chunk = RowBeatsW'(MaxChunk);
    end
    if (chunk > to_wrap) begin
      chunk = to_wrap;
    end
  end

  // A request reserves its slots when it is loaded, so every response has space.
  assign load = req_state == KT_REQ_ISSUE && !abort && (!req_valid || rd.req_ready) &&
      FreeW'(chunk) <= free_slots;
  assign row_push = req_state == KT_REQ_ROW && !abort && row_push_ready;

  always_comb begin
    row_in.word   = row_addr[BeatShift-1:2];
    row_in.layer  = req_layer;
    row_in.symbol = req_symbol;
    row_in.last   = req_symbol == KtSymbolW'(LastSymbol) && layers_from[KtMaxLayers-1:1] == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_state <= KT_REQ_IDLE;
      req_valid <= 1'b0;
    end else begin
      if (rd.req_ready) begin
        req_valid <= 1'b0;
      end
      if (load) begin
        req_valid <= 1'b1;
      end
      if (start) begin
        req_state <= KT_REQ_SEEK;
      end else if (abort && req_state != KT_REQ_IDLE) begin
        req_state <= KT_REQ_DONE;
      end else begin
        unique case (req_state)
          KT_REQ_SEEK: begin
            if (layers_from[0]) begin
              req_state <= KT_REQ_ROW;
            end else if (req_layer == KtLayerW'(KtMaxLayers - 1)) begin
              req_state <= KT_REQ_DONE;
            end
          end
          KT_REQ_ROW: begin
            if (row_push) begin
              req_state <= KT_REQ_ISSUE;
            end
          end
          KT_REQ_ISSUE: begin
            if (load && chunk == beats_left) begin
              if (req_row_last) begin
                req_state <= KT_REQ_DONE;
              end else if (req_symbol == KtSymbolW'(LastSymbol)) begin
                req_state <= KT_REQ_SEEK;
              end else begin
                req_state <= KT_REQ_ROW;
              end
            end
          end
          KT_REQ_DONE: begin
            if (idle) begin
              req_state <= KT_REQ_IDLE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      req_layer  <= '0;
      req_symbol <= '0;
      layer_addr <= {start_base[KtAddrW-1:6], 6'd0};
    end else begin
      unique case (req_state)
        KT_REQ_SEEK: begin
          if (!layers_from[0] && req_layer != KtLayerW'(KtMaxLayers - 1)) begin
            req_layer  <= req_layer + 1'b1;
            layer_addr <= layer_addr + KtAddrW'(layer_bytes);
          end
          req_symbol <= '0;
          row_addr   <= layer_addr;
        end
        KT_REQ_ROW: begin
          chunk_addr   <= {row_addr[KtAddrW-1:BeatShift], BeatShift'(0)};
          beats_left   <= RowBeatsW'((row_span + RowSpanW'(BeatBytes - 1)) >> BeatShift);
          req_row_last <= row_in.last;
        end
        KT_REQ_ISSUE: begin
          if (load) begin
            chunk_addr <= chunk_addr + (KtAddrW'(chunk) << BeatShift);
            beats_left <= beats_left - chunk;
            if (chunk == beats_left) begin
              if (req_symbol == KtSymbolW'(LastSymbol)) begin
                req_layer  <= req_layer + 1'b1;
                layer_addr <= layer_addr + KtAddrW'(layer_bytes);
              end else begin
                req_symbol <= req_symbol + 1'b1;
                row_addr   <= row_addr + KtAddrW'(row_bytes);
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      rd.req_addr  <= chunk_addr;
      rd.req_beats <= KtBeatsW'(chunk);
      rd.req_route <= '{tag: tag, dst: KT_DST_SCRATCH, tile: '0, row: '0, beat: 6'(wr_slot)};
    end
  end

  assign rd.req_valid = req_valid;

  // SLOT ACCOUNTING
  logic flush_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_slot <= '0;
      free_slots <= FreeW'(Slots);
    end else if (start || flush_done) begin
      wr_slot <= '0;
      free_slots <= FreeW'(Slots);
    end else begin
      if (load) begin
        wr_slot <= wr_slot + SlotW'(chunk);
      end
      free_slots <= free_slots - (load ? FreeW'(chunk) : '0) + released;
    end
  end

  // ROW QUEUE
  logic row_pop;
  logic row_head_valid;
  row_t row_head;
  logic [$clog2(RowDepth+1)-1:0] row_count;

  kt_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(RowDepth)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_push),
      .in_ready (row_push_ready),
      .in_data  (row_in),
      .out_valid(row_head_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (row_count)
  );

  // READ BUFFER
  logic rsp_write;
  logic [SlotW-1:0] rsp_slot;
  logic [Slots-1:0] filled;
  logic read_en;
  logic [SlotW-1:0] rd_slot;
  logic [KtSmpDataW-1:0] read_data;

  assign rsp_write = rd.rsp_valid && rd.rsp_route.dst == KT_DST_SCRATCH &&
      rd.rsp_route.tag == tag && req_state != KT_REQ_IDLE && !abort;
  assign rsp_slot = rd.rsp_route.beat[SlotW-1:0];

  kt_ram_1r1w #(
      .WIDTH(KtSmpDataW),
      .DEPTH(Slots)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (read_en),
      .rd_addr(rd_slot),
      .rd_data(read_data),
      .wr_en  (rsp_write),
      .wr_addr(rsp_slot),
      .wr_data(rd.rsp_data)
  );

  // POINT READER
  // A slot is released one cycle after the reader leaves it, which keeps the
  // slot count and the filled flags off the read enable's path. The filled
  // flag of the read slot is kept in a register of its own (slot_ready), found
  // for both next read slots and chosen by leave_slot, because a lookup in the
  // flags by rd_slot ahead of read_en missed the clock.
  // An aborted row that has started into the IDFT is finished with whatever the
  // buffer holds, because the IDFT needs every point up to last. Its results
  // are dropped at the output.
  logic rd_active;
  logic [LengthW-1:0] point;
  logic [WordW-1:0] word;
  logic point_last;
  logic leave_slot;
  logic left;  // a slot was left in the previous cycle
  logic [SlotW-1:0] left_slot;
  logic feed_credit;
  logic feed_push;
  logic feed_push_ready;
  logic [FeedCountW-1:0] feed_count;
  logic slot_ready;
  logic [SlotW-1:0] next_slot;
  logic stay_ready;
  logic next_ready;
  logic v1;
  logic [WordW-1:0] word1;
  logic last1;
  point_t feed_in;
  point_t feed_head;

  assign point_last = point == last_point;
  assign feed_credit = feed_count + FeedCountW'(v1) < FeedCountW'(FeedDepth);
  assign read_en = rd_active && (slot_ready || abort) && feed_credit;
  assign leave_slot = read_en && (word == WordW'(WordsPerBeat - 1) || point_last);
  assign row_pop = row_head_valid && (abort || (!rd_active && row_ready));
  assign released = FreeW'(left && !abort);

  assign row_valid = row_head_valid && !rd_active && !abort;
  assign row_tag = tag;
  assign row_layer = row_head.layer;
  assign row_symbol = row_head.symbol;
  assign row_last = row_head.last;

  // Flags of both candidates in the next cycle, with this cycle's set and clear.
  assign next_slot = rd_slot + 1'b1;
  assign stay_ready = (filled[rd_slot] || (rsp_write && rsp_slot == rd_slot)) &&
      !(left && left_slot == rd_slot);
  assign next_ready = (filled[next_slot] || (rsp_write && rsp_slot == next_slot)) &&
      !(left && left_slot == next_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready <= 1'b0;
    end else if (start || flush_done) begin
      slot_ready <= 1'b0;
    end else begin
      slot_ready <= leave_slot ? next_ready : stay_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_slot <= '0;
      filled <= '0;
      v1 <= 1'b0;
      left <= 1'b0;
    end else begin
      v1   <= read_en;
      left <= leave_slot;
      if (start || flush_done) begin
        rd_slot <= '0;
        filled  <= '0;
      end else begin
        if (rsp_write) begin
          filled[rsp_slot] <= 1'b1;
        end
        if (left) begin
          filled[left_slot] <= 1'b0;
        end
        if (leave_slot) begin
          rd_slot <= next_slot;
        end
      end
      if (row_pop && !abort) begin
        rd_active <= 1'b1;
      end else if (read_en && point_last) begin
        rd_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_pop && !abort) begin
      point <= '0;
      word  <= row_head.word;
    end else if (read_en) begin
      point <= point + 1'b1;
      word  <= word + 1'b1;
    end
    if (read_en) begin
      word1 <= word;
      last1 <= point_last;
    end
    left_slot <= rd_slot;
  end

  // WORD SELECT
  assign feed_push = v1;
  assign feed_in.re = read_data[32*word1+:KtXW];
  assign feed_in.im = read_data[32*word1+KtXW+:KtXW];
  assign feed_in.last = last1;

  kt_fifo #(
      .WIDTH($bits(point_t)),
      .DEPTH(FeedDepth)
  ) u_feed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_push),
      .in_ready (feed_push_ready),
      .in_data  (feed_in),
      .out_valid(feed.valid),
      .out_ready(feed.ready),
      .out_data (feed_head),
      .count    (feed_count)
  );

  assign feed.tag = tag;
  assign feed.rb_count = rb_count;
  assign feed.last = feed_head.last;
  assign feed.re = feed_head.re;
  assign feed.im = feed_head.im;

  // FLUSH AND IDLE
  // After an abort the buffer is cleared once no request, row or point is left.
  assign flush_done = abort && req_state == KT_REQ_DONE && !req_valid && !row_head_valid &&
      !rd_active && !v1;
  assign idle = req_state == KT_REQ_IDLE || (req_state == KT_REQ_DONE && !req_valid &&
      !row_head_valid && !rd_active && !v1 && feed_count == '0);

  logic unused_rd;
  assign unused_rd = ^{feed_push_ready, row_count, start_base[5:0], rd.rsp_route.tile, rd.rsp_route.row,
      rd.rsp_route.beat[5:SlotW]};

endmodule
