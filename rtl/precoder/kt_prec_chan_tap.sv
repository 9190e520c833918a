// Channel tap of the precoder export on the ingress to Gram array link.
module kt_prec_chan_tap
  import kt_pkg::*;
  import kt_precoder_pkg::*;
#(
    parameter int Beats = 256  // held channel beats, 32 per RB at 64 antennas
) (
    input  logic                    clk,
    input  logic                    rst_n,
           kt_ctx_if.user           ctx,
           kt_sc_if.dst             up,
           kt_sc_if.src             gram,
           kt_sc_if.src             prec,
    input  logic                    inv_start,      // row 0 of an inverse offered to the precoder
    input  logic [      KtTagW-1:0] inv_start_tag,
    input  logic [       KtScW-1:0] inv_start_sc,
    output logic [      KtTags-1:0] busy_tag
);

  localparam int KeyDepth = 4;
  localparam int KeyPtrW = 2;
  localparam int CountW = $clog2(Beats + 1);
  localparam int HeldW = $clog2(Beats / 8 + 1);

  typedef struct packed {
    logic [KtTagW-1:0] tag;
    logic [KtScW-1:0]  sc;
  } key_t;

  typedef struct packed {
    key_t                                   key;
    logic [KtAntPairW-1:0]                  pair;
    logic                                   last;
    kt_iq16_t [1:0][KtMaxLayers-1:0]        h;
  } beat_t;

  // FORK
  logic hold_taken;
  logic hold_open;  // rest of a subcarrier whose first beat was taken
  logic want;
  logic hold_ready;
  logic hold_take;
  logic hold_valid;

  assign want = ctx.ctx[up.flags.tag].precoder_en && kt_prec_rb_center(up.flags.sc)
      && (hold_open || !ctx.abort[up.flags.tag]);

  kt_prec_fork u_fork (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (up.valid),
      .in_ready    (up.ready),
      .want        (want),
      .first_valid (gram.valid),
      .first_ready (gram.ready),
      .second_valid(hold_valid),
      .second_ready(hold_ready),
      .second_taken(hold_taken)
  );

  assign gram.flags = up.flags;
  assign gram.pair  = up.pair;
  assign gram.last  = up.last;
  assign gram.h     = up.h;
  assign gram.y     = up.y;

  assign hold_take = hold_valid && hold_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_open <= 1'b0;
    end else begin
      if (hold_take) begin
        hold_open <= !up.last;
      end
    end
  end

  // BEAT STAGE AND BUFFER
  // The beat is registered before it is written, and a place in the buffer is
  // reserved for it when the fork takes it.
  logic               stage_valid;
  beat_t              stage_beat;
  logic               fifo_in_ready;
  logic               fifo_valid;
  logic               fifo_pop;
  beat_t              fifo_beat;
  logic [CountW-1:0]  fifo_count;

  assign hold_ready = 32'(fifo_count) + 32'(stage_valid) < Beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= hold_take;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_take) begin
      stage_beat.key.tag <= up.flags.tag;
      stage_beat.key.sc <= up.flags.sc;
      stage_beat.pair <= up.pair;
      stage_beat.last <= up.last;
      stage_beat.h <= up.h;
    end
  end

  kt_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(Beats)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_ready (fifo_in_ready),
      .in_data  (stage_beat),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_beat),
      .count    (fifo_count)
  );

  // INVERSE KEYS
  // Keys of the inverses offered to the precoder, oldest first.
  key_t                key_queue[KeyDepth];
  logic [KeyPtrW-1:0]  key_rd;
  logic [KeyPtrW-1:0]  key_wr;
  logic [KeyPtrW:0]    key_count;
  logic                key_pop;
  key_t                key_front;

  assign key_front = key_queue[key_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_rd <= '0;
      key_wr <= '0;
      key_count <= '0;
    end else begin
      if (inv_start) begin
        key_wr <= key_wr + 1'b1;
      end
      if (key_pop) begin
        key_rd <= key_rd + 1'b1;
      end
      key_count <= key_count + (KeyPtrW + 1)'(inv_start) - (KeyPtrW + 1)'(key_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (inv_start) begin
      key_queue[key_wr].tag <= inv_start_tag;
      key_queue[key_wr].sc <= inv_start_sc;
    end
  end

  // RELEASE
  // The inverses reach the precoder in the order of the channels, but a job
  // aborted between the two links leaves channels without an inverse. The head
  // channel is sent only once its own inverse has been offered, so the precoder
  // pairs them correctly. It is dropped when a later inverse has been offered, or
  // when its job is aborted and no offered inverse waits for it.
  typedef enum logic [1:0] {
    RELEASE_IDLE,
    RELEASE_SEND,
    RELEASE_DROP
  } release_e;

  release_e release_state;
  logic     head_match;
  logic     head_orphan;
  logic     head_last;

  assign head_match = key_count != '0 && key_front == fifo_beat.key;
  assign head_orphan = key_count != '0 ? !head_match : ctx.abort[fifo_beat.key.tag];
  assign head_last = fifo_pop && fifo_beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_state <= RELEASE_IDLE;
    end else begin
      unique case (release_state)
        RELEASE_IDLE: begin
          if (fifo_valid && head_match) begin
            release_state <= RELEASE_SEND;
          end else if (fifo_valid && head_orphan) begin
            release_state <= RELEASE_DROP;
          end
        end
        default: begin
          if (head_last) begin
            release_state <= RELEASE_IDLE;
          end
        end
      endcase
    end
  end

  assign key_pop = release_state == RELEASE_SEND && head_last;

  assign prec.valid = release_state == RELEASE_SEND && fifo_valid;
  assign prec.pair = fifo_beat.pair;
  assign prec.last = fifo_beat.last;
  assign prec.h = fifo_beat.h;
  assign prec.y = '0;

  always_comb begin
    prec.flags = '0;
    prec.flags.tag = fifo_beat.key.tag;
    prec.flags.sc = fifo_beat.key.sc;
  end

  assign fifo_pop = fifo_valid && ((release_state == RELEASE_SEND && prec.ready)
      || release_state == RELEASE_DROP);

  // BUSY
  // Subcarriers per tag from the first beat taken to the last beat released.
  logic [KtTags-1:0][HeldW-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int t = 0; t < KtTags; t++) begin
        held[t] <= held[t]
            + HeldW'(hold_take && !hold_open && up.flags.tag == KtTagW'(t))
            - HeldW'(head_last && fifo_beat.key.tag == KtTagW'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < KtTags; t++) begin
      busy_tag[t] = held[t] != '0;
    end
  end

  logic unused_fifo_ready;
  assign unused_fifo_ready = fifo_in_ready;

endmodule
