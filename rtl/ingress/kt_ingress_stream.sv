// Reads complete tiles from the tile buffers and streams them as antenna-pair beats.
module kt_ingress_stream
  import kt_pkg::*;
  import kt_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,

    // OLDEST TILE
    // the expected counts of the record are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input ing_tile_t                  head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [          1:0] head_slot,
    input logic                       head_complete,
    input logic                       head_lower_complete,  // first bank of a two-bank tile
    input ing_stats_t [KtScPerRb-1:0] head_stats,

    // TILE BUFFER READS
    output logic [IngBanks-1:0][             1:0]                 chan_read_en,
    output logic [IngBanks-1:0][IngChanAddrW-1:0]                 chan_read_addr,
    input  logic [IngBanks-1:0][             1:0][KtChnDataW-1:0] chan_read_data,
    output logic [IngBanks-1:0][             1:0]                 smp_read_en,
    output logic [IngBanks-1:0][ IngSmpAddrW-1:0]                 smp_read_addr,
    input  logic [IngBanks-1:0][             1:0][KtSmpDataW-1:0] smp_read_data,

    // SPACE RETURNED
    output logic free_first_bank,
    output logic free_tile,
    output logic free_lower_bank,

    kt_sc_if.src sc,

    output logic [KtTags-1:0] busy_tag
);

  // A block is one sample beat of each symbol (32 antennas, or two
  // subcarriers of 16 antennas) and the two channel beats of each layer that
  // cover the same antennas. Blocks are read into one of two buffers while
  // the other is sent.
  typedef enum logic [1:0] {
    BUFFER_FREE,
    BUFFER_FILLING,
    BUFFER_FULL
  } buffer_state_e;

  typedef struct packed {
    logic                    valid;
    logic                    chan_en;
    logic [1:0]              chan_bank;
    logic [IngChanAddrW-1:0] chan_addr;
    logic                    smp_en;
    logic [1:0]              smp_bank;
    logic [IngSmpAddrW-1:0]  smp_addr;
    logic                    buffer;
    logic                    half;         // channel beat 0 or 1 of the block
    logic [2:0]              layer_pair;
    logic [2:0]              symbol_pair;
    logic                    block_done;   // last read of the block
    logic                    free_first;
    logic                    free_tile;
    logic                    free_lower;
  } read_t;

  // READ SEQUENCE
  logic running;
  logic release_wait;
  logic [4:0] block;
  logic [3:0] step;
  logic write_buffer;
  buffer_state_e [1:0] buffer_state;
  logic first_freed;
  logic [4:0] block_count;
  logic [3:0] step_last;
  logic boundary;
  logic drop;
  logic block_landed;
  logic begin_block;
  read_t request;
  read_t request_next;

  assign block_count = 5'(5'd6 << head.size);
  assign step_last = ({head.half_layers, 1'b0} > 5'd6) ? 4'({head.half_layers, 1'b0} - 5'd1) : 4'd5;
  assign boundary = (head.size != 2'd2) || !block[0];
  assign drop = !running && !release_wait && head.valid && boundary && ctx.abort[head.tag];
  assign block_landed = (head.two_banks && block < 5'd12) ? head_lower_complete : head_complete;
  assign begin_block = !running && !release_wait && head.valid && !drop && block_landed &&
      buffer_state[write_buffer] == BUFFER_FREE;

  always_comb begin
    logic [5:0] beat;
    logic upper;
    logic [5:0] half_beat;
    logic [3:0] layer_pair;
    beat = '0;
    upper = 1'b0;
    half_beat = '0;
    layer_pair = '0;
    request_next = '0;
    request_next.buffer = write_buffer;
    request_next.free_lower = head.two_banks && !first_freed;
    if (drop) begin
      request_next.valid = 1'b1;
      request_next.free_tile = 1'b1;
    end else if (running) begin
      request_next.valid = 1'b1;
      request_next.half = step >= head.half_layers;
      layer_pair = request_next.half ? step - head.half_layers : step;
      request_next.layer_pair = 3'(layer_pair);
      request_next.chan_en = 5'(step) < {head.half_layers, 1'b0};
      beat = {block, request_next.half};
      upper = head.two_banks && beat >= 6'd24;
      half_beat = upper ? beat - 6'd24 : beat;
      request_next.chan_bank = upper ? ing_next_bank(head.chan_bank) : head.chan_bank;
      request_next.chan_addr = IngChanAddrW'(IngChanAddrW'(half_beat) * IngChanAddrW'(head.half_layers)) +
          IngChanAddrW'(layer_pair);
      request_next.smp_en = step < 4'd6;
      request_next.smp_bank = head_slot;
      request_next.smp_addr = IngSmpAddrW'(IngSmpAddrW'(block) * IngSmpAddrW'(6)) + IngSmpAddrW'(step);
      request_next.symbol_pair = 3'(step);
      request_next.block_done = step == step_last;
      request_next.free_first = request_next.block_done && head.two_banks && block == 5'd11;
      request_next.free_tile = request_next.block_done && block == block_count - 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      release_wait <= 1'b0;
      block <= '0;
      step <= '0;
      write_buffer <= 1'b0;
      first_freed <= 1'b0;
      request <= '0;
    end else begin
      request <= request_next;
      if (free_tile) begin
        release_wait <= 1'b0;
        first_freed  <= 1'b0;
      end
      if (request_next.free_first) begin
        first_freed <= 1'b1;
      end
      if (drop) begin
        release_wait <= 1'b1;
        block <= '0;
      end else if (begin_block) begin
        running <= 1'b1;
        step <= '0;
      end else if (running) begin
        if (step == step_last) begin
          running <= 1'b0;
          write_buffer <= !write_buffer;
          if (block == block_count - 5'd1) begin
            block <= '0;
            release_wait <= 1'b1;
          end else begin
            block <= block + 5'd1;
          end
        end else begin
          step <= step + 4'd1;
        end
      end
    end
  end

  always_comb begin
    chan_read_en   = '0;
    chan_read_addr = '0;
    smp_read_en    = '0;
    smp_read_addr  = '0;
    for (int bank = 0; bank < IngBanks; bank++) begin
      chan_read_addr[bank] = request.chan_addr;
      smp_read_addr[bank]  = request.smp_addr;
    end
    if (request.valid && request.chan_en) begin
      chan_read_en[request.chan_bank] = 2'b11;
    end
    if (request.valid && request.smp_en) begin
      smp_read_en[request.smp_bank] = 2'b11;
    end
  end

  // BLOCK BUFFERS
  // addresses are spent once the buffers have answered
  /* verilator lint_off UNUSEDSIGNAL */
  read_t landing;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KtChnDataW-1:0] hold_h[2][2][KtMaxLayers];
  logic [KtSmpDataW-1:0] hold_y[2][KtSymbols];
  kt_sc_flags_t [1:0][1:0] buffer_flags;
  logic [1:0][1:0][KtAntPairW-1:0] buffer_pair;
  logic [1:0][1:0] buffer_sc_last;
  logic [1:0][KtTagW-1:0] buffer_tag;
  logic read_buffer;
  logic [2:0] beat_pair;
  logic beat_half;
  logic emit;
  logic sc_load;
  logic [3:0][1:0][KtChnDataW-1:0] chan_data_padded;
  logic [3:0][1:0][KtSmpDataW-1:0] smp_data_padded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landing <= '0;
    end else begin
      landing <= request;
    end
  end

  assign free_first_bank = landing.valid && landing.free_first;
  assign free_tile = landing.valid && landing.free_tile;
  assign free_lower_bank = landing.free_lower;

  // bank data padded to four banks with zeros
  always_comb begin
    chan_data_padded = '0;
    smp_data_padded = '0;
    chan_data_padded[IngBanks-1:0] = chan_read_data;
    smp_data_padded[IngBanks-1:0] = smp_read_data;
  end

  always_ff @(posedge clk) begin
    if (landing.valid && landing.chan_en) begin
      hold_h[landing.buffer][landing.half][{
        landing.layer_pair, 1'b0
      }] <= chan_data_padded[landing.chan_bank][0];
      hold_h[landing.buffer][landing.half][{
        landing.layer_pair, 1'b1
      }] <= chan_data_padded[landing.chan_bank][1];
    end
    if (landing.valid && landing.smp_en) begin
      hold_y[landing.buffer][{landing.symbol_pair, 1'b0}] <= smp_data_padded[landing.smp_bank][0];
      hold_y[landing.buffer][{landing.symbol_pair, 1'b1}] <= smp_data_padded[landing.smp_bank][1];
    end
  end

  // statistics padded to sixteen subcarriers with zeros
  ing_stats_t [15:0] head_stats_padded;

  always_comb begin
    head_stats_padded = '0;
    head_stats_padded[KtScPerRb-1:0] = head_stats;
  end

  // subcarrier side information of the two halves, taken when the block starts
  always_ff @(posedge clk) begin
    if (begin_block) begin
      buffer_tag[write_buffer] <= head.tag;
      for (int half = 0; half < 2; half++) begin
        logic [3:0] index;
        ing_stats_t stat;
        kt_sc_flags_t flags;
        case (head.size)
          2'd0: index = 4'({block, 1'b0} + 6'(half));
          2'd1: index = 4'(block);
          default: index = 4'(block >> 1);
        endcase
        stat = head_stats_padded[index];
        flags.tag = head.tag;
        flags.sc = KtScW'({head.tile, 3'd0}) + KtScW'({head.tile, 2'd0}) + KtScW'(index);
        flags.job_last = head.last && index == 4'd11;
        flags.layers = head.layers;
        flags.exp_h = ing_exponent(stat.chan_mag);
        flags.exp_y = ing_exponent(stat.smp_mag);
        for (int layer = 0; layer < KtMaxLayers; layer++) begin
          flags.zero_column[layer] = (5'(layer) < head.layers) && !stat.chan_nonzero[layer];
        end
        flags.clip_channel = stat.chan_clip;
        flags.clip_sample  = stat.smp_clip;
        buffer_flags[write_buffer][half] <= flags;
        case (head.size)
          2'd0: begin
            buffer_pair[write_buffer][half] <= '0;
            buffer_sc_last[write_buffer][half] <= 1'b1;
          end
          2'd1: begin
            buffer_pair[write_buffer][half] <= KtAntPairW'(8 * half);
            buffer_sc_last[write_buffer][half] <= half == 1;
          end
          default: begin
            buffer_pair[write_buffer][half] <= KtAntPairW'({block[0], 4'd0}) + KtAntPairW'(8 * half);
            buffer_sc_last[write_buffer][half] <= block[0] && half == 1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_state <= {BUFFER_FREE, BUFFER_FREE};
    end else begin
      if (begin_block) begin
        buffer_state[write_buffer] <= BUFFER_FILLING;
      end
      if (landing.valid && landing.block_done) begin
        buffer_state[landing.buffer] <= BUFFER_FULL;
      end
      if (emit && beat_half && beat_pair == 3'd7) begin
        buffer_state[read_buffer] <= BUFFER_FREE;
      end
    end
  end

  // BEAT OUTPUT
  assign sc_load = !sc.valid || sc.ready;
  assign emit = sc_load && buffer_state[read_buffer] == BUFFER_FULL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_buffer <= 1'b0;
      beat_pair <= '0;
      beat_half <= 1'b0;
      sc.valid <= 1'b0;
    end else begin
      if (sc_load) begin
        sc.valid <= emit;
      end
      if (emit) begin
        beat_pair <= beat_pair + 3'd1;
        if (beat_pair == 3'd7) begin
          beat_half <= !beat_half;
          if (beat_half) begin
            read_buffer <= !read_buffer;
          end
        end
      end
    end
  end

  // Values are shifted by the subcarrier exponents, which keeps them inside 16 bits.
  always_ff @(posedge clk) begin
    if (emit) begin
      kt_sc_flags_t flags;
      flags = buffer_flags[read_buffer][beat_half];
      sc.flags <= flags;
      sc.pair  <= buffer_pair[read_buffer][beat_half] + KtAntPairW'(beat_pair);
      sc.last  <= buffer_sc_last[read_buffer][beat_half] && beat_pair == 3'd7;
      for (int antenna = 0; antenna < 2; antenna++) begin
        for (int layer = 0; layer < KtMaxLayers; layer++) begin
          kt_iq16_t value;
          value = hold_h[read_buffer][beat_half][layer][32*(2*int'(beat_pair)+antenna)+:32];
          if (5'(layer) < flags.layers) begin
            sc.h[antenna][layer].i <= value.i <<< flags.exp_h;
            sc.h[antenna][layer].q <= value.q <<< flags.exp_h;
          end else begin
            sc.h[antenna][layer] <= '0;
          end
        end
        for (int symbol = 0; symbol < KtSymbols; symbol++) begin
          kt_iq16_t value;
          value = hold_y[read_buffer][symbol][32*(16*int'(beat_half)+2*int'(beat_pair)+antenna)+:32];
          sc.y[antenna][symbol].i <= value.i <<< flags.exp_y;
          sc.y[antenna][symbol].q <= value.q <<< flags.exp_y;
        end
      end
    end
  end

  // BUSY
  always_comb begin
    busy_tag = '0;
    for (int index = 0; index < 2; index++) begin
      if (buffer_state[index] != BUFFER_FREE) begin
        busy_tag[buffer_tag[index]] = 1'b1;
      end
    end
    if (sc.valid) begin
      busy_tag[sc.flags.tag] = 1'b1;
    end
  end

endmodule
