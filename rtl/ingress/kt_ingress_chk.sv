// Assertions and cover points for kt_ingress, attached by bind.
module kt_ingress_chk
  import kt_pkg::*;
  import kt_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [KtTags-1:0] ctx_valid,
    input logic [KtTags-1:0] ctx_abort,

    // SPACE
    input ing_tile_t [IngSlots-1:0]                         slots,
    input logic      [IngSlots-1:0][1:0][IngBankCountW-1:0] chan_count,
    input logic      [IngSlots-1:0][8:0]                    smp_count,
    input logic      [         1:0]                         slot_used,
    input logic      [         1:0]                         chan_used,
    input logic      [         1:0]                         slot_head,
    input logic      [         1:0]                         slot_tail,
    input logic                                             tile_accept,
    input logic                                             upper_take,
    input logic      [  KtTagW-1:0]                         tile_tag,
    input logic      [   KtRbW-1:0]                         tile_index,

    // LANDING
    input logic chan_write,
    input logic [1:0] chan_slot,
    // only the row and beat of a route are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kt_rd_route_t chan_route,
    input logic smp_write,
    input logic [1:0] smp_slot,
    input kt_rd_route_t smp_route,
    /* verilator lint_on UNUSEDSIGNAL */

    // BUFFER PORTS
    input logic [IngBanks-1:0][1:0] chan_write_en,
    input logic [IngBanks-1:0][1:0] chan_read_en,
    input logic [IngBanks-1:0][1:0] smp_write_en,
    input logic [IngBanks-1:0][1:0] smp_read_en,

    // STREAM
    input logic                                           sc_valid,
    input logic                                           sc_ready,
    input kt_sc_flags_t                                   sc_flags,
    input logic         [KtAntPairW-1:0]                  sc_pair,
    input logic                                           sc_last,
    input kt_iq16_t     [           1:0][KtMaxLayers-1:0] sc_h,
    input kt_iq16_t     [           1:0][  KtSymbols-1:0] sc_y,

    // ERRORS
    input logic              err_valid,
    input logic              err_ready,
    input logic [KtTagW-1:0] err_tag
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // SPACE
  // Every held tile owns one sample bank and one or two channel banks.
  logic [IngSlots-1:0] held;
  logic [IngSlots-1:0] held_two;
  // only the identity and bank fields of the newest record are checked
  /* verilator lint_off UNUSEDSIGNAL */
  ing_tile_t newest;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int slot = 0; slot < IngSlots; slot++) begin
      held[slot] = slots[slot].valid;
      held_two[slot] = slots[slot].valid && slots[slot].two_banks && slots[slot].upper;
    end
  end

  assign newest = slots[ing_previous_bank(slot_tail)];

  // The second half is announced right after the first, for the same tile.
  a_upper_follows_lower :
  assert property (upper_take |-> newest.valid && newest.two_banks && !newest.upper &&
                   newest.tag == tile_tag && newest.tile == tile_index);

  // Reads by a slot index see zeros past the third slot.
  a_slot_index_range :
  assert property (slot_head < 2'(IngSlots) && slot_tail < 2'(IngSlots));

  a_slot_count :
  assert property (32'(slot_used) == $countones(held));

  a_bank_count :
  assert property (32'(chan_used) >= $countones(
      held
  ) && 32'(chan_used) <= $countones(
      held
  ) + $countones(
      held_two
  ));

  for (genvar slot = 0; slot < IngSlots; slot++) begin : g_slot
    a_chan_count_bound :
    assert property (slots[slot].valid |-> chan_count[slot][0] <= slots[slot].chan_expected &&
                     chan_count[slot][1] <= (slots[slot].upper ? slots[slot].chan_expected : '0));

    a_smp_count_bound :
    assert property (slots[slot].valid |-> smp_count[slot] <= slots[slot].smp_expected);
  end

  // LANDING
  // A beat is written at most once per tile.
  logic [IngSlots-1:0][KtMaxLayers-1:0][47:0] chan_landed;
  logic [IngSlots-1:0][  KtSymbols-1:0][23:0] smp_landed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_landed <= '0;
      smp_landed  <= '0;
    end else begin
      if (tile_accept) begin
        chan_landed[slot_tail] <= '0;
        smp_landed[slot_tail]  <= '0;
      end
      if (chan_write) begin
        chan_landed[chan_slot][chan_route.row][chan_route.beat] <= 1'b1;
      end
      if (smp_write) begin
        smp_landed[smp_slot][smp_route.row][smp_route.beat[4:0]] <= 1'b1;
      end
    end
  end

  a_chan_single_landing :
  assert property (chan_write |-> !chan_landed[chan_slot][chan_route.row][chan_route.beat]);

  a_smp_single_landing :
  assert property (smp_write |-> !smp_landed[smp_slot][smp_route.row][smp_route.beat[4:0]]);

  a_chan_bank_one_access :
  assert property ((chan_write_en & chan_read_en) == '0);

  a_smp_bank_one_access :
  assert property ((smp_write_en & smp_read_en) == '0);

  // STREAM ORDER
  // Subcarriers of a job leave in order from 0, and the pairs of a subcarrier from 0 up to last.
  logic sc_fire;
  logic in_subcarrier;
  logic [KtAntPairW-1:0] next_pair;
  kt_sc_flags_t first_flags;
  logic [KtTags-1:0][KtScW-1:0] next_sc;

  assign sc_fire = sc_valid && sc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_subcarrier <= 1'b0;
      next_pair <= '0;
      next_sc <= '0;
    end else begin
      for (int tag = 0; tag < KtTags; tag++) begin
        if (ctx_abort[tag] || !ctx_valid[tag]) begin
          next_sc[tag] <= '0;
        end
      end
      if (sc_fire) begin
        in_subcarrier <= !sc_last;
        next_pair <= sc_last ? '0 : next_pair + 1'b1;
        if (sc_last) begin
          next_sc[sc_flags.tag] <= sc_flags.job_last ? '0 : sc_flags.sc + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sc_fire && !in_subcarrier) begin
      first_flags <= sc_flags;
    end
  end

  a_pair_order :
  assert property (sc_fire |-> sc_pair == next_pair);

  a_flags_stable :
  assert property (sc_fire && in_subcarrier |-> sc_flags == first_flags);

  a_subcarrier_order :
  assert property (sc_fire && !in_subcarrier && !ctx_abort[sc_flags.tag] |-> sc_flags.sc == next_sc[sc_flags.tag]);

  a_sc_held :
  assert property (sc_valid && !sc_ready |=> sc_valid && $stable(
      {sc_flags, sc_pair, sc_last, sc_h, sc_y}
  ));

  a_err_held :
  assert property (err_valid && !err_ready |=> err_valid && $stable(err_tag));

  // COVERAGE
  c_three_tiles :
  cover property (slot_used == 2'(IngSlots));

  c_all_banks_taken :
  cover property (chan_used == 2'(IngBanks));

  c_two_bank_tile :
  cover property (tile_accept && slots[slot_tail].two_banks);

  c_upper_half :
  cover property (upper_take);

  c_stream_stall :
  cover property (sc_valid && !sc_ready);

endmodule
