// Types and rounding helpers shared by the Gram array modules.
package kt_gram_pkg;
  import kt_pkg::*;

  // RESULT STORE
  // A bank holds the off-diagonal Gram lines first and the matched-filter lines from GramMfLine.
  localparam int GramCols = KtMaxLayers;
  localparam int GramBanks = 3;
  localparam int GramMfLine = 8;
  localparam int GramLines = GramMfLine + KtSymbols;
  localparam int GramStoreDepth = GramBanks * GramLines;
  localparam int GramStoreAddrW = $clog2(GramStoreDepth);
  localparam int GramLineW = $clog2(GramLines);
  localparam int GramStoreParts = 4;  // column groups of the store, one address copy each
  localparam int GramSelW = 5;  // right operand: H layer 0 to 15, y symbol 16 to 27
  localparam int GramShiftW = 6;
  localparam int GramZW = 20;  // rounding intermediate, clamped
  localparam logic signed [GramZW-1:0] GramZMax = {1'b0, {(GramZW - 1) {1'b1}}};
  localparam logic signed [GramZW-1:0] GramZMin = {1'b1, {(GramZW - 1) {1'b0}}};

  typedef enum logic [1:0] {
    GRAM_DIAG = 2'd0,
    GRAM_OFF  = 2'd1,
    GRAM_MF   = 2'd2
  } gram_kind_e;

  typedef struct packed {
    logic signed [KtAccW-1:0] q;
    logic signed [KtAccW-1:0] i;
  } gram_acc_t;

  // one issue cycle of the array, carried along the pipeline
  typedef struct packed {
    logic                 valid;
    gram_kind_e           kind;
    logic [GramLineW-1:0] line;       // off-diagonal line or symbol
    logic [3:0]           chunk;
    logic                 line_last;  // last chunk of the line
    logic                 sc_last;    // last chunk of the subcarrier
    logic [1:0]           bank;       // result bank
    logic                 operand;    // operand bank
    logic [1:0]           size;       // antennas: 0 for 16, 1 for 32, 2 for 64
  } gram_token_t;

  // ROUNDING
  // rnd(x, sh - 17) is ((x 2^18) >> sh + 1) >> 1 for sh >= 0. The first step
  // is clamped to GramZW bits, which keeps every result that can pass an
  // 18-bit saturation exact.
  function automatic logic signed [GramZW-1:0] gram_shift(input logic signed [KtAccW-1:0] x,
                                                          input logic [GramShiftW-1:0] sh);
    logic signed [KtAccW+17:0] wide;
    logic signed [KtAccW+17:0] shifted;
    wide = {x, 18'd0};
    shifted = wide >>> sh;
    if (shifted > (KtAccW + 18)'(GramZMax)) begin
      return GramZMax;
    end
    if (shifted < (KtAccW + 18)'(GramZMin)) begin
      return GramZMin;
    end
    return GramZW'(shifted);
  endfunction

  function automatic logic signed [KtMantW-1:0] gram_sat18(input logic signed [GramZW-1:0] z);
    logic signed [GramZW-1:0] r;
    r = (z + GramZW'(1)) >>> 1;
    if (r > GramZW'((1 << (KtMantW - 1)) - 1)) begin
      return KtMantW'((1 << (KtMantW - 1)) - 1);
    end
    if (r < -GramZW'((1 << (KtMantW - 1)) - 1)) begin
      return -KtMantW'((1 << (KtMantW - 1)) - 1);
    end
    return KtMantW'(r);
  endfunction

  function automatic logic [KtNoiseW-1:0] gram_usat17(input logic signed [GramZW-1:0] z);
    logic signed [GramZW-1:0] r;
    r = (z + GramZW'(1)) >>> 1;
    if (r < 0) begin
      return '0;
    end
    if (r > GramZW'((1 << KtNoiseW) - 1)) begin
      return '1;
    end
    return KtNoiseW'(r);
  endfunction

  // nbits(fold(x)), the magnitude bits of a two's complement value
  function automatic logic [5:0] gram_bits(input logic signed [KtAccW-1:0] x);
    logic [KtAccW-1:0] folded;
    folded = x[KtAccW-1] ? ~x : x;
    for (int bit_index = KtAccW - 1; bit_index >= 0; bit_index--) begin
      if (folded[bit_index]) begin
        return 6'(bit_index + 1);
      end
    end
    return '0;
  endfunction

endpackage
