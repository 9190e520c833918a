// Widths and types of the transform-precoding IDFT.
package kt_idft_pkg;
  import kt_pkg::*;

  localparam int KtIdftStages = 4;
  localparam int KtIdftMaxLength = 3240;
  localparam int KtIdftIndexW = 6;  // length table index
  localparam int KtIdftAddrW = 12;
  localparam int KtIdftRadixW = 4;
  localparam int KtIdftMaxRadix = 10;
  localparam int KtIdftGrowthW = 3;
  localparam int KtIdftMantW = 23;  // I and Q between stages
  localparam int KtIdftStoreW = 21;  // I and Q of a buffer word
  localparam int KtIdftCoarseShift = KtIdftMantW - KtIdftStoreW;
  localparam int KtIdftTwW = 21;  // twiddles and butterfly constants, Q1.19
  localparam int KtIdftTwFrac = 19;
  localparam int KtIdftZW = 24;  // twiddled input of the butterfly
  localparam int KtIdftAccW = 46;
  localparam int KtIdftExpW = 8;  // signed frame exponent
  localparam int KtIdftShiftW = 5;  // block-floating-point headroom, 0 to 21
  localparam int KtIdftPhaseW = 32;
  localparam int KtIdftCoarseW = 10;
  localparam int KtIdftFineW = 10;
  localparam int KtIdftFineImW = 13;  // imaginary part of a fine factor
  localparam int KtIdftFineDeficitW = 4;  // 2^19 less the real part of a fine factor
  localparam int KtIdftNormW = 17;
  localparam int KtIdftNormShiftW = 3;

  typedef struct packed {
    logic signed [KtIdftMantW-1:0] re;
    logic signed [KtIdftMantW-1:0] im;
  } kt_idft_cplx_t;

  typedef struct packed {
    logic signed [KtIdftTwW-1:0] re;
    logic signed [KtIdftTwW-1:0] im;
  } kt_idft_tw_t;

  // Buffer word. A value whose I or Q does not fit the stored width is a
  // multiple of 2^KtIdftCoarseShift and is kept shifted down by that much.
  typedef struct packed {
    logic                           coarse;
    logic signed [KtIdftStoreW-1:0] re;
    logic signed [KtIdftStoreW-1:0] im;
  } kt_idft_word_t;

  typedef struct packed {
    logic [KtIdftRadixW-1:0]  radix;
    logic [KtIdftAddrW-1:0]   span;  // read stride and butterflies per twiddle row
    logic [KtIdftAddrW:0]     count;  // twiddle rows, up to the whole length
    logic [KtIdftAddrW-1:0]   block;  // read step from one twiddle row to the next
    logic [KtIdftAddrW-1:0]   out_stride;
    logic [KtIdftGrowthW-1:0] growth;
    logic [KtIdftPhaseW-1:0]  phase_step;
  } kt_idft_stage_t;

  typedef struct packed {
    logic [KtRbW-1:0]                        rb_count;
    logic [KtIdftAddrW-1:0]                  length;
    logic [KtIdftNormW-1:0]                  norm;
    logic [KtIdftNormShiftW-1:0]             norm_shift;
    kt_idft_stage_t [KtIdftStages-1:0]       stage;
  } kt_idft_length_t;

  // Point between stages, carrying its write address in the next buffer.
  typedef struct packed {
    kt_idft_cplx_t                  value;
    logic [KtIdftAddrW-1:0]         addr;
    logic [KtIdftIndexW-1:0]        index;
    logic signed [KtIdftExpW-1:0]   exponent;
    logic [KtTagW-1:0]              tag;
    logic                           last;
  } kt_idft_token_t;

endpackage
