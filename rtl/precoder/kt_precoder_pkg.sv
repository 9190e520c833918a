// Widths and records shared by the parts of the precoder export.
package kt_precoder_pkg;
  import kt_pkg::*;

  // SIZES
  localparam int KtPrecSlots = 2;
  localparam int KtPrecSlotW = 1;
  localparam int KtPrecAnts = 2;  // antennas of one H beat, one MAC group
  localparam int KtPrecPairCountW = KtAntPairW + 1;  // 8, 16 or 32 antenna pairs
  localparam int KtPrecLayersW = KtLayerW + 1;  // U, 1 to 16
  localparam int KtPrecPairsPerLine = 8;
  localparam int KtPrecPosW = 3;
  localparam int KtPrecFifoDepth = 8;
  localparam int KtPrecCreditW = 4;

  // NUMBER FORMATS
  localparam int KtPrecHnW = 18;  // hn in Q.17
  localparam int KtPrecSumW = 36;  // one complex product, |value| < 2^35
  localparam int KtPrecShiftW = 6;  // s_i, 1 to 41
  localparam int KtPrecShiftMax = 41;
  localparam int KtPrecExpW = 11;  // signed exponent arithmetic
  localparam int KtPrecWeightW = 16;
  localparam int KtPrecEwOffset = 15;

  // RAM WORDS
  localparam int KtPrecHWordW = KtPrecAnts * KtMaxLayers * $bits(kt_iq16_t);
  localparam int KtPrecXWordW = KtMaxLayers * $bits(kt_cm18_t);

  typedef struct packed {
    logic signed [KtAccW-1:0] q;
    logic signed [KtAccW-1:0] i;
  } kt_prec_acc_t;

  typedef struct packed {
    logic signed [KtPrecHnW-1:0] q;
    logic signed [KtPrecHnW-1:0] i;
  } kt_prec_hn_t;

  // per-RB fields from the inverse link
  typedef struct packed {
    logic [KtTagW-1:0]                       tag;
    logic [KtScW-1:0]                        sc;
    logic [KtPrecLayersW-1:0]                layers;
    logic [KtMaxLayers-1:0]                  zero_column;
    logic                                    clip_channel;
    logic                                    loaded;
    logic                                    failed;
    logic [KtBfpExpW-1:0]                    exp_h;
    logic signed [KtShiftW-1:0]              inv_exp;
    logic [KtMaxLayers-1:0][KtLayerExpW-1:0] layer_exp;
  } kt_prec_info_t;

  // one MAC step: antenna pair, layer j of the sum
  typedef struct packed {
    logic [KtPrecSlotW-1:0] slot;
    logic [KtAntPairW-1:0]  pair;
    logic [KtLayerW-1:0]    j;
    logic                   first;  // j = 0
    logic                   last;  // j = U - 1
    logic                   rb_first;  // first group of the RB
    logic                   rb_last;  // last group of the RB
  } kt_prec_step_t;

  // step fields that the lanes carry past the RAMs
  typedef struct packed {
    logic [KtPrecSlotW-1:0] slot;
    logic                   first;
    logic                   last;
    logic                   rb_first;
    logic                   rb_last;
  } kt_prec_lane_step_t;

  // group result meta, towards the serializer
  typedef struct packed {
    logic [KtPrecSlotW-1:0] slot;
    logic                   rb_first;
    logic                   rb_last;
  } kt_prec_group_t;

  // subcarrier 6 of an RB, k = 12 r + 6: k is 2 mod 4 and a multiple of 3
  function automatic logic kt_prec_rb_center(input logic [KtScW-1:0] sc);
    logic [2:0] even_bits;
    logic [2:0] odd_bits;
    logic signed [3:0] balance;
    even_bits = '0;
    odd_bits = '0;
    for (int b = 0; b < KtScW; b += 2) begin
      even_bits += 3'(sc[b]);
      odd_bits += 3'(sc[b+1]);
    end
    balance = 4'(even_bits) - 4'(odd_bits);
    return sc[1:0] == 2'b10 && (balance == 4'sd0 || balance == 4'sd3 || balance == -4'sd3
        || balance == 4'sd6 || balance == -4'sd6);
  endfunction

endpackage
