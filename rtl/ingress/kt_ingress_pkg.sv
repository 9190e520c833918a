// Tile records and buffer geometry of the ingress.
package kt_ingress_pkg;
  import kt_pkg::*;

  // BUFFERS
  // Three tiles of (64, 8). A channel bank holds one tile, or half of a
  // 64-antenna tile above 8 layers. Each bank is split in two by layer parity
  // (channel) or symbol parity (samples), so a read fetches two rows at once.
  localparam int IngSlots = 3;
  localparam int IngBanks = 3;
  localparam int IngChanDepth = 192;
  localparam int IngSmpDepth = 144;
  localparam int IngChanAddrW = $clog2(IngChanDepth);
  localparam int IngSmpAddrW = $clog2(IngSmpDepth);
  localparam int IngChanLanes = KtChnDataW / 32;  // antennas per channel beat
  localparam int IngSmpLanes = KtSmpDataW / 32;  // antennas per sample beat
  localparam int IngMagW = 15;  // OR of fold() over 16-bit values
  localparam int IngBankCountW = 9;  // channel beats landed in one bank, at most 384

  // per-subcarrier statistics, built as beats land
  typedef struct packed {
    logic [IngMagW-1:0]     chan_mag;
    logic                   chan_clip;
    logic [KtMaxLayers-1:0] chan_nonzero;
    logic [IngMagW-1:0]     smp_mag;
    logic [KtSymbols-1:0]   smp_clip;
  } ing_stats_t;

  typedef struct packed {
    logic                     valid;
    logic [KtTagW-1:0]        tag;
    logic [KtRbW-1:0]         tile;
    logic                     last;           // last tile of the job
    logic [4:0]               layers;
    logic [1:0]               size;           // antennas: 0 for 16, 1 for 32, 2 for 64
    logic                     two_banks;      // channel tile spans two banks, six subcarriers each
    logic                     upper;          // second bank of a two-bank tile reserved
    logic [1:0]               chan_bank;      // first channel bank
    logic [3:0]               half_layers;    // ceil(U / 2), rows per parity
    logic [IngBankCountW-1:0] chan_expected;  // channel beats per bank
    logic [8:0]               smp_expected;
  } ing_tile_t;

  // antennas 16, 32 or 64 from bits 6:5 of the antenna count
  function automatic logic [1:0] ing_size(input logic [1:0] antennas_high);
    if (antennas_high[1]) begin
      return 2'd2;
    end
    return antennas_high[0] ? 2'd1 : 2'd0;
  endfunction

  function automatic logic [1:0] ing_next_bank(input logic [1:0] bank);
    return (bank == 2'd2) ? 2'd0 : bank + 2'd1;
  endfunction

  function automatic logic [1:0] ing_previous_bank(input logic [1:0] bank);
    return (bank == 2'd0) ? 2'd2 : bank - 2'd1;
  endfunction

  // block-floating-point exponent 15 - nbits(m), or 0 for m = 0
  function automatic logic [KtBfpExpW-1:0] ing_exponent(input logic [IngMagW-1:0] magnitude);
    for (int bit_index = IngMagW - 1; bit_index >= 0; bit_index--) begin
      if (magnitude[bit_index]) begin
        return KtBfpExpW'(IngMagW - 1 - bit_index);
      end
    end
    return '0;
  endfunction

  // OR of fold() over the 16-bit parts of complex values, clip and nonzero flags
  function automatic logic [IngMagW-1:0] ing_magnitude(input kt_iq16_t value);
    logic [KtIqW-1:0] fold_i;
    logic [KtIqW-1:0] fold_q;
    fold_i = value.i[KtIqW-1] ? ~value.i : value.i;
    fold_q = value.q[KtIqW-1] ? ~value.q : value.q;
    return IngMagW'(fold_i | fold_q);
  endfunction

  function automatic logic ing_clipped(input kt_iq16_t value);
    return value.i == -16'sd32768 || value.i == 16'sd32767 || value.q == -16'sd32768 || value.q == 16'sd32767;
  endfunction

endpackage
