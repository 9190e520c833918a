// Tile buffers with beat checks and per-subcarrier statistics, feeding the Gram array.
module kt_ingress
  import kt_pkg::*;
  import kt_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,
    kt_tile_if.dst tile,
    kt_rd_if.sink  chn_rsp,
    kt_rd_if.sink  smp_rsp,
    kt_sc_if.src   sc,
    kt_err_if.src  err,

    output logic [KtTags-1:0] busy_tag
);

  // TILE SLOTS
  // Slot s owns sample bank s. Slots and channel banks are both taken and
  // returned in tile order, so each is a ring. A two-bank tile is announced
  // twice, and the second announcement takes the bank after the first.
  ing_tile_t [IngSlots-1:0] slots;
  ing_stats_t [IngSlots-1:0][KtScPerRb-1:0] stats;
  logic [IngSlots-1:0][1:0][IngBankCountW-1:0] chan_count;  // per bank of the tile
  logic [IngSlots-1:0][8:0] smp_count;
  logic [IngSlots-1:0] complete;
  logic [IngSlots-1:0] lower_complete;
  logic [1:0] slot_head;
  logic [1:0] slot_tail;
  logic [1:0] slot_used;
  logic [1:0] chan_head;
  logic [1:0] chan_used;

  // A 2-bit slot index reads these copies, which are padded to four entries
  // with zeros, so that simulation and the netlist agree past the third slot.
  ing_tile_t [3:0] slots_padded;
  ing_stats_t [3:0][KtScPerRb-1:0] stats_padded;
  logic [3:0][1:0][IngBankCountW-1:0] chan_count_padded;
  logic [3:0][8:0] smp_count_padded;
  logic [3:0] complete_padded;
  logic [3:0] lower_complete_padded;

  always_comb begin
    slots_padded = '0;
    stats_padded = '0;
    chan_count_padded = '0;
    smp_count_padded = '0;
    complete_padded = '0;
    lower_complete_padded = '0;
    slots_padded[IngSlots-1:0] = slots;
    stats_padded[IngSlots-1:0] = stats;
    chan_count_padded[IngSlots-1:0] = chan_count;
    smp_count_padded[IngSlots-1:0] = smp_count;
    complete_padded[IngSlots-1:0] = complete;
    lower_complete_padded[IngSlots-1:0] = lower_complete;
  end

  // announcement

  logic [4:0] tile_layers;
  logic [1:0] tile_size;
  logic tile_two_banks;
  logic [9:0] tile_chan_beats;
  logic tile_accept;
  logic slot_take;
  logic upper_take;
  ing_tile_t tile_record;

  // The second half of an aborted tile reserves nothing, because its record may already be dropped.
  assign tile_layers = ctx.ctx[tile.tag].layers;
  assign tile_size = ing_size(ctx.ctx[tile.tag].antennas[6:5]);
  assign tile_two_banks = (tile_size == 2'd2) && (tile_layers > 5'd8);
  assign tile_chan_beats = (10'({tile_layers, 3'd0}) + 10'({tile_layers, 2'd0})) << tile_size;
  assign tile.ready = tile.upper ? (ctx.abort[tile.tag] || chan_used != 2'(IngBanks)) :
      (slot_used != 2'(IngSlots)) && (chan_used != 2'(IngBanks));
  assign tile_accept = tile.valid && tile.ready;
  assign slot_take = tile_accept && !tile.upper;
  assign upper_take = tile_accept && tile.upper && !ctx.abort[tile.tag];

  always_comb begin
    logic [1:0] offset;
    offset = chan_used;
    tile_record = '0;
    tile_record.valid = 1'b1;
    tile_record.tag = tile.tag;
    tile_record.tile = tile.tile;
    tile_record.last = tile.last;
    tile_record.layers = tile_layers;
    tile_record.size = tile_size;
    tile_record.two_banks = tile_two_banks;
    tile_record.chan_bank = ing_next_bank(chan_head);
    if (offset == 2'd0) begin
      tile_record.chan_bank = chan_head;
    end else if (offset == 2'd2) begin
      tile_record.chan_bank = ing_next_bank(ing_next_bank(chan_head));
    end
    tile_record.half_layers   = 4'((tile_layers + 5'd1) >> 1);
    tile_record.chan_expected = IngBankCountW'(tile_chan_beats >> tile_two_banks);
    tile_record.smp_expected  = 9'(9'd72 << tile_size);
  end

  // RELEASE BY THE STREAM
  // A dropped two-bank tile returns the banks it still holds, which may be none.
  logic free_first_bank;
  logic free_tile;
  logic free_lower_bank;
  logic [1:0] free_tile_banks;
  ing_tile_t head_tile;

  assign head_tile = slots_padded[slot_head];
  assign free_tile_banks = head_tile.two_banks ? 2'(free_lower_bank) + 2'(head_tile.upper) : 2'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots <= '0;
      slot_head <= '0;
      slot_tail <= '0;
      slot_used <= '0;
      chan_head <= '0;
      chan_used <= '0;
    end else begin
      logic [1:0] chan_taken;
      logic [1:0] chan_freed;
      chan_taken = 2'(slot_take || upper_take);
      chan_freed = 2'(free_first_bank) + (free_tile ? free_tile_banks : 2'd0);
      if (slot_take) begin
        slots[slot_tail] <= tile_record;
        slot_tail <= ing_next_bank(slot_tail);
      end
      if (upper_take) begin
        slots[ing_previous_bank(slot_tail)].upper <= 1'b1;
      end
      if (free_tile) begin
        slots[slot_head].valid <= 1'b0;
        slot_head <= ing_next_bank(slot_head);
      end
      slot_used <= slot_used + 2'(slot_take) - 2'(free_tile);
      chan_used <= chan_used + chan_taken - chan_freed;
      case (chan_freed)
        2'd1: chan_head <= ing_next_bank(chan_head);
        2'd2: chan_head <= ing_next_bank(ing_next_bank(chan_head));
        default: ;
      endcase
    end
  end

  // LANDING, CHANNEL PORT
  // Stage 0 registers the beat, stage 1 finds its tile and checks it, stage 2
  // writes the buffer and stage 3 folds the beat into the statistics.
  logic chan0_valid;
  // destination already checked on entry
  /* verilator lint_off UNUSEDSIGNAL */
  kt_rd_route_t chan0_route;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KtChnDataW-1:0] chan0_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan0_valid <= 1'b0;
    end else begin
      chan0_valid <= chn_rsp.rsp_valid && (chn_rsp.rsp_route.dst == KT_DST_CHAN);
    end
  end

  always_ff @(posedge clk) begin
    chan0_route <= chn_rsp.rsp_route;
    chan0_data  <= chn_rsp.rsp_data;
  end

  logic [IngSlots-1:0] chan0_match;
  logic [1:0] chan0_slot;
  // a landing beat reads a few fields of its tile record
  /* verilator lint_off UNUSEDSIGNAL */
  ing_tile_t chan0_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic chan0_inside;
  logic chan0_aborted;
  logic chan0_write;
  logic chan0_error;
  logic [5:0] chan0_half_beat;
  logic chan0_upper;
  logic chan0_room;
  logic [1:0][IngBankCountW-1:0] chan0_count;

  always_comb begin
    chan0_slot = '0;
    for (int slot = 0; slot < IngSlots; slot++) begin
      chan0_match[slot] = slots[slot].valid && slots[slot].tag == chan0_route.tag &&
          slots[slot].tile == chan0_route.tile;
      if (chan0_match[slot]) begin
        chan0_slot = 2'(slot);
      end
    end
  end

  assign chan0_tile = slots_padded[chan0_slot];
  assign chan0_count = chan_count_padded[chan0_slot];
  assign chan0_upper = chan0_tile.two_banks && (chan0_route.beat >= 6'd24);
  assign chan0_room = (!chan0_upper || chan0_tile.upper) && (chan0_count[chan0_upper] != chan0_tile.chan_expected);
  assign chan0_inside = (5'(chan0_route.row) < chan0_tile.layers) &&
      (chan0_route.beat < 6'(6'd12 << chan0_tile.size)) && chan0_room;
  assign chan0_aborted = ctx.abort[chan0_route.tag];
  assign chan0_write = chan0_valid && !chan0_aborted && (|chan0_match) && chan0_inside;
  assign chan0_error = chan0_valid && !chan0_aborted && !((|chan0_match) && chan0_inside);
  assign chan0_half_beat = chan0_upper ? chan0_route.beat - 6'd24 : chan0_route.beat;

  logic chan1_valid;
  logic [1:0] chan1_slot;
  logic [KtTagW-1:0] chan1_tag;
  logic chan1_upper;
  logic [1:0] chan1_bank;
  logic chan1_parity;
  logic [IngChanAddrW-1:0] chan1_addr;
  logic [3:0] chan1_sc;
  logic [KtLayerW-1:0] chan1_layer;
  logic [KtChnDataW-1:0] chan1_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan1_valid <= 1'b0;
    end else begin
      chan1_valid <= chan0_write;
    end
  end

  always_ff @(posedge clk) begin
    chan1_slot <= chan0_slot;
    chan1_tag <= chan0_route.tag;
    chan1_upper <= chan0_upper;
    chan1_bank <= chan0_upper ? ing_next_bank(chan0_tile.chan_bank) : chan0_tile.chan_bank;
    chan1_parity <= chan0_route.row[0];
    chan1_addr <= IngChanAddrW'(IngChanAddrW'(chan0_half_beat) * IngChanAddrW'(chan0_tile.half_layers)) +
        IngChanAddrW'(chan0_route.row[3:1]);
    chan1_sc <= 4'(chan0_route.beat >> chan0_tile.size);
    chan1_layer <= chan0_route.row;
    chan1_data <= chan0_data;
  end

  // A beat of a job aborted meanwhile is neither written nor counted.
  logic chan1_keep;
  kt_iq16_t [IngChanLanes-1:0] chan1_values;
  logic [IngMagW-1:0] chan1_mag;
  logic chan1_clip;
  logic chan1_nonzero;

  assign chan1_keep   = chan1_valid && !ctx.abort[chan1_tag];
  assign chan1_values = chan1_data;

  always_comb begin
    chan1_mag = '0;
    chan1_clip = 1'b0;
    chan1_nonzero = 1'b0;
    for (int lane = 0; lane < IngChanLanes; lane++) begin
      chan1_mag |= ing_magnitude(chan1_values[lane]);
      chan1_clip |= ing_clipped(chan1_values[lane]);
      chan1_nonzero |= chan1_values[lane] != '0;
    end
  end

  logic chan2_valid;
  logic [1:0] chan2_slot;
  logic [KtTagW-1:0] chan2_tag;
  logic chan2_upper;
  logic [3:0] chan2_sc;
  logic [KtLayerW-1:0] chan2_layer;
  logic [IngMagW-1:0] chan2_mag;
  logic chan2_clip;
  logic chan2_nonzero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan2_valid <= 1'b0;
    end else begin
      chan2_valid <= chan1_keep;
    end
  end

  always_ff @(posedge clk) begin
    chan2_slot <= chan1_slot;
    chan2_tag <= chan1_tag;
    chan2_upper <= chan1_upper;
    chan2_sc <= chan1_sc;
    chan2_layer <= chan1_layer;
    chan2_mag <= chan1_mag;
    chan2_clip <= chan1_clip;
    chan2_nonzero <= chan1_nonzero;
  end

  logic chan2_keep;

  assign chan2_keep = chan2_valid && !ctx.abort[chan2_tag];

  // LANDING, SAMPLE PORT
  logic smp0_valid;
  // destination already checked on entry
  /* verilator lint_off UNUSEDSIGNAL */
  kt_rd_route_t smp0_route;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KtSmpDataW-1:0] smp0_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smp0_valid <= 1'b0;
    end else begin
      smp0_valid <= smp_rsp.rsp_valid && (smp_rsp.rsp_route.dst == KT_DST_SMP);
    end
  end

  always_ff @(posedge clk) begin
    smp0_route <= smp_rsp.rsp_route;
    smp0_data  <= smp_rsp.rsp_data;
  end

  logic [IngSlots-1:0] smp0_match;
  logic [1:0] smp0_slot;
  // a landing beat reads a few fields of its tile record
  /* verilator lint_off UNUSEDSIGNAL */
  ing_tile_t smp0_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic smp0_inside;
  logic smp0_aborted;
  logic smp0_write;
  logic smp0_error;
  logic [8:0] smp0_count;

  always_comb begin
    smp0_slot = '0;
    for (int slot = 0; slot < IngSlots; slot++) begin
      smp0_match[slot] = slots[slot].valid && slots[slot].tag == smp0_route.tag &&
          slots[slot].tile == smp0_route.tile;
      if (smp0_match[slot]) begin
        smp0_slot = 2'(slot);
      end
    end
  end

  assign smp0_tile = slots_padded[smp0_slot];
  assign smp0_count = smp_count_padded[smp0_slot];
  assign smp0_inside = (smp0_route.row < 4'(KtSymbols)) && (smp0_route.beat < 6'(6'd6 << smp0_tile.size)) &&
      (smp0_count != smp0_tile.smp_expected);
  assign smp0_aborted = ctx.abort[smp0_route.tag];
  assign smp0_write = smp0_valid && !smp0_aborted && (|smp0_match) && smp0_inside;
  assign smp0_error = smp0_valid && !smp0_aborted && !((|smp0_match) && smp0_inside);

  logic smp1_valid;
  logic [1:0] smp1_slot;
  logic [KtTagW-1:0] smp1_tag;
  logic smp1_parity;
  logic [IngSmpAddrW-1:0] smp1_addr;
  logic [1:0] smp1_size;
  logic [5:0] smp1_beat;
  logic [KtSymbolW-1:0] smp1_symbol;
  logic [KtSmpDataW-1:0] smp1_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smp1_valid <= 1'b0;
    end else begin
      smp1_valid <= smp0_write;
    end
  end

  always_ff @(posedge clk) begin
    smp1_slot <= smp0_slot;
    smp1_tag <= smp0_route.tag;
    smp1_parity <= smp0_route.row[0];
    smp1_addr <= IngSmpAddrW'({smp0_route.beat, 2'b00} + {1'b0, smp0_route.beat, 1'b0}) +
        IngSmpAddrW'(smp0_route.row[3:1]);
    smp1_size <= smp0_tile.size;
    smp1_beat <= smp0_route.beat;
    smp1_symbol <= smp0_route.row;
    smp1_data <= smp0_data;
  end

  // At 16 antennas a sample beat carries two subcarriers, one per half.
  logic smp1_keep;
  kt_iq16_t [IngSmpLanes-1:0] smp1_values;
  logic [1:0][IngMagW-1:0] smp1_mag;
  logic [1:0] smp1_clip;

  assign smp1_keep   = smp1_valid && !ctx.abort[smp1_tag];
  assign smp1_values = smp1_data;

  always_comb begin
    smp1_mag  = '0;
    smp1_clip = '0;
    for (int lane = 0; lane < IngSmpLanes; lane++) begin
      smp1_mag[lane/16] |= ing_magnitude(smp1_values[lane]);
      smp1_clip[lane/16] |= ing_clipped(smp1_values[lane]);
    end
  end

  logic smp2_valid;
  logic [1:0] smp2_slot;
  logic [KtTagW-1:0] smp2_tag;
  logic smp2_split;
  logic [3:0] smp2_sc;
  logic [KtSymbolW-1:0] smp2_symbol;
  logic [1:0][IngMagW-1:0] smp2_mag;
  logic [1:0] smp2_clip;
  logic [KtSymbols-1:0] smp2_symbol_bit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smp2_valid <= 1'b0;
    end else begin
      smp2_valid <= smp1_keep;
    end
  end

  always_ff @(posedge clk) begin
    smp2_slot  <= smp1_slot;
    smp2_tag   <= smp1_tag;
    smp2_split <= smp1_size == 2'd0;
    case (smp1_size)
      2'd0: smp2_sc <= 4'({smp1_beat, 1'b0});
      2'd1: smp2_sc <= 4'(smp1_beat);
      default: smp2_sc <= 4'(smp1_beat >> 1);
    endcase
    smp2_symbol <= smp1_symbol;
    smp2_mag <= smp1_mag;
    smp2_clip <= smp1_clip;
  end

  logic smp2_keep;

  assign smp2_keep = smp2_valid && !ctx.abort[smp2_tag];
  assign smp2_symbol_bit = KtSymbols'(1) << smp2_symbol;

  // STATISTICS AND COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_count <= '0;
      smp_count  <= '0;
    end else begin
      for (int slot = 0; slot < IngSlots; slot++) begin
        if (slot_take && slot_tail == 2'(slot)) begin
          chan_count[slot] <= '0;
          smp_count[slot]  <= '0;
        end else begin
          if (chan2_keep && chan2_slot == 2'(slot)) begin
            chan_count[slot][chan2_upper] <= chan_count[slot][chan2_upper] + IngBankCountW'(1);
          end
          if (smp2_keep && smp2_slot == 2'(slot)) begin
            smp_count[slot] <= smp_count[slot] + 9'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < IngSlots; slot++) begin
      for (int index = 0; index < KtScPerRb; index++) begin
        if (slot_take && slot_tail == 2'(slot)) begin
          stats[slot][index] <= '0;
        end else begin
          if (chan2_keep && chan2_slot == 2'(slot) && chan2_sc == 4'(index)) begin
            stats[slot][index].chan_mag <= stats[slot][index].chan_mag | chan2_mag;
            stats[slot][index].chan_clip <= stats[slot][index].chan_clip | chan2_clip;
            stats[slot][index].chan_nonzero[chan2_layer] <= stats[slot][index].chan_nonzero[chan2_layer] |
                chan2_nonzero;
          end
          if (smp2_keep && smp2_slot == 2'(slot)) begin
            if (smp2_split && (smp2_sc == 4'(index) || smp2_sc + 4'd1 == 4'(index))) begin
              stats[slot][index].smp_mag <= stats[slot][index].smp_mag |
                  smp2_mag[smp2_sc != 4'(index)];
              stats[slot][index].smp_clip <= stats[slot][index].smp_clip |
                  (smp2_clip[smp2_sc != 4'(index)] ? smp2_symbol_bit : '0);
            end else if (!smp2_split && smp2_sc == 4'(index)) begin
              stats[slot][index].smp_mag <= stats[slot][index].smp_mag | smp2_mag[0] | smp2_mag[1];
              stats[slot][index].smp_clip <= stats[slot][index].smp_clip | ((|smp2_clip) ? smp2_symbol_bit : '0);
            end
          end
        end
      end
    end
  end

  // The first half of a two-bank tile can leave before the second has landed.
  always_comb begin
    for (int slot = 0; slot < IngSlots; slot++) begin
      lower_complete[slot] = slots[slot].valid && chan_count[slot][0] == slots[slot].chan_expected &&
          smp_count[slot] == slots[slot].smp_expected;
      complete[slot] = lower_complete[slot] &&
          (!slots[slot].two_banks || chan_count[slot][1] == slots[slot].chan_expected);
    end
  end

  // TILE BUFFERS
  logic [IngBanks-1:0][1:0] chan_read_en;
  logic [IngBanks-1:0][IngChanAddrW-1:0] chan_read_addr;
  logic [IngBanks-1:0][1:0][KtChnDataW-1:0] chan_read_data;
  logic [IngBanks-1:0][1:0] smp_read_en;
  logic [IngBanks-1:0][IngSmpAddrW-1:0] smp_read_addr;
  logic [IngBanks-1:0][1:0][KtSmpDataW-1:0] smp_read_data;
  logic [IngBanks-1:0][1:0] chan_write_en;
  logic [IngBanks-1:0][1:0] smp_write_en;

  for (genvar bank = 0; bank < IngBanks; bank++) begin : g_bank
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      assign chan_write_en[bank][parity] = chan1_keep && chan1_bank == 2'(bank) && chan1_parity == 1'(parity);
      assign smp_write_en[bank][parity] = smp1_keep && smp1_slot == 2'(bank) && smp1_parity == 1'(parity);

      kt_ram_sp #(
          .WIDTH(KtChnDataW),
          .DEPTH(IngChanDepth)
      ) u_chan (
          .clk  (clk),
          .en   (chan_write_en[bank][parity] || chan_read_en[bank][parity]),
          .we   (chan_write_en[bank][parity]),
          .addr (chan_write_en[bank][parity] ? chan1_addr : chan_read_addr[bank]),
          .wdata(chan1_data),
          .rdata(chan_read_data[bank][parity])
      );

      kt_ram_sp #(
          .WIDTH(KtSmpDataW),
          .DEPTH(IngSmpDepth)
      ) u_smp (
          .clk  (clk),
          .en   (smp_write_en[bank][parity] || smp_read_en[bank][parity]),
          .we   (smp_write_en[bank][parity]),
          .addr (smp_write_en[bank][parity] ? smp1_addr : smp_read_addr[bank]),
          .wdata(smp1_data),
          .rdata(smp_read_data[bank][parity])
      );
    end
  end

  // STREAM
  logic [KtTags-1:0] stream_busy;

  kt_ingress_stream u_stream (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx                (ctx),
      .head               (head_tile),
      .head_slot          (slot_head),
      .head_complete      (complete_padded[slot_head]),
      .head_lower_complete(lower_complete_padded[slot_head]),
      .head_stats         (stats_padded[slot_head]),
      .chan_read_en       (chan_read_en),
      .chan_read_addr     (chan_read_addr),
      .chan_read_data     (chan_read_data),
      .smp_read_en        (smp_read_en),
      .smp_read_addr      (smp_read_addr),
      .smp_read_data      (smp_read_data),
      .free_first_bank    (free_first_bank),
      .free_tile          (free_tile),
      .free_lower_bank    (free_lower_bank),
      .sc                 (sc),
      .busy_tag           (stream_busy)
  );

  // SEQUENCE ERRORS
  // One report per job. Later bad beats of a reported or aborted job are dropped.
  logic [KtTags-1:0] error_pending;
  logic [KtTags-1:0] error_reported;
  logic [KtTags-1:0] error_new;

  always_comb begin
    error_new = '0;
    if (chan0_error) begin
      error_new[chan0_route.tag] = 1'b1;
    end
    if (smp0_error) begin
      error_new[smp0_route.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_pending <= '0;
      error_reported <= '0;
      err.valid <= 1'b0;
      err.tag <= '0;
    end else begin
      error_pending  <= (error_pending | error_new) & ~error_reported & ~ctx.abort;
      error_reported <= error_reported & ctx.valid;
      if (err.valid && err.ready) begin
        err.valid <= 1'b0;
        error_reported[err.tag] <= 1'b1;
        error_pending[err.tag] <= 1'b0;
      end else if (!err.valid) begin
        for (int tag = KtTags - 1; tag >= 0; tag--) begin
          if (error_pending[tag] && !error_reported[tag]) begin
            err.valid <= 1'b1;
            err.tag   <= KtTagW'(tag);
          end
        end
      end
    end
  end

  assign err.code   = KT_CODE_SEQUENCE_ERROR;
  assign err.detail = KtDetailBadTile;
  assign err.addr   = '0;
  assign err.fatal  = 1'b0;

  // BUSY
  always_comb begin
    busy_tag = stream_busy | error_pending;
    if (err.valid) begin
      busy_tag[err.tag] = 1'b1;
    end
    for (int slot = 0; slot < IngSlots; slot++) begin
      if (slots[slot].valid) begin
        busy_tag[slots[slot].tag] = 1'b1;
      end
    end
    if (chan0_valid) busy_tag[chan0_route.tag] = 1'b1;
    if (chan1_valid) busy_tag[chan1_tag] = 1'b1;
    if (chan2_valid) busy_tag[chan2_tag] = 1'b1;
    if (smp0_valid) busy_tag[smp0_route.tag] = 1'b1;
    if (smp1_valid) busy_tag[smp1_tag] = 1'b1;
    if (smp2_valid) busy_tag[smp2_tag] = 1'b1;
  end

endmodule
