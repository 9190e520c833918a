#ifndef KT_MODEL_H
#define KT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// SIZES
enum {
  KT_MODEL_MAX_ANTENNAS = 64,
  KT_MODEL_MAX_LAYERS = 16,
  KT_MODEL_SYMBOLS = 12,
  KT_MODEL_SC_PER_RB = 12,
  KT_MODEL_MAX_RB = 273,
  KT_MODEL_MAX_QM = 8,
  KT_MODEL_LINE_BYTES = 64,
  KT_MODEL_DESC_BYTES = 256,
  KT_MODEL_STATUS_BYTES = 128
};

// Complex arrays interleave I and Q (I at 2n, Q at 2n+1). Every array uses the
// maximum dimensions as strides, whatever the job's B and U:
//   h[layer][antenna]    index 2 (64 l + b)
//   y[symbol][antenna]   index 2 (64 t + b)
//   a[row][column]       index 2 (16 i + j), A' and X
//   mf[symbol][layer]    index 2 (16 t + i), Y and the equalized x
// Per-layer arrays hold 16 entries.
#define KT_MODEL_H_INDEX(l, b) (2 * (64 * (l) + (b)))
#define KT_MODEL_Y_INDEX(t, b) (2 * (64 * (t) + (b)))
#define KT_MODEL_A_INDEX(i, j) (2 * (16 * (i) + (j)))
#define KT_MODEL_MF_INDEX(t, i) (2 * (16 * (t) + (i)))
enum {
  KT_MODEL_H_WORDS = 2 * 16 * 64,
  KT_MODEL_Y_WORDS = 2 * 12 * 64,
  KT_MODEL_A_WORDS = 2 * 16 * 16,
  KT_MODEL_MF_WORDS = 2 * 12 * 16
};

// COMPLETION CODES
enum {
  KT_MODEL_OK = 0,
  KT_MODEL_BAD_DESCRIPTOR = 1,
  KT_MODEL_UNSUPPORTED = 2,
  KT_MODEL_ABORTED = 3,
  KT_MODEL_SEQUENCE_ERROR = 4,
  KT_MODEL_WRITE_ERROR = 5,
  KT_MODEL_DESC_READ_ERROR = 6
};

// injected responses, equal to the detail byte they cause
enum {
  KT_MODEL_RESP_SLVERR = 1,
  KT_MODEL_RESP_DECERR = 2,
  KT_MODEL_RESP_WITHHELD = 3,
  KT_MODEL_RESP_RLAST_EARLY = 4,  // read only, SEQUENCE_ERROR detail 1
  KT_MODEL_RESP_RLAST_LATE = 5    // read only, SEQUENCE_ERROR detail 2
};

// FAULT ENTRY BITS
enum {
  KT_MODEL_FAULT_CLIP_SAMPLE = 1 << 16,
  KT_MODEL_FAULT_CLIP_CHANNEL = 1 << 17,
  KT_MODEL_FAULT_ZERO_COLUMN = 1 << 18,
  KT_MODEL_FAULT_LOADED = 1 << 19,
  KT_MODEL_FAULT_FAILED = 1 << 20,
  KT_MODEL_FAULT_PROMOTED = 1 << 21
};

// PRIMITIVES
// rsqrt: 18-bit x with bits 17:16 not both zero, result Q1.17
// recip: 18-bit x with bit 17 set, result Q0.18
uint32_t kt_model_rsqrt(uint32_t x);
uint32_t kt_model_recip(uint32_t x);

// INGRESS OF ONE SUBCARRIER
// h holds layers 0 to U-1 and y the 12 data symbols, as 16-bit values. The shifted
// copies h_shifted and y_shifted may be null.
void kt_model_ingress(int32_t antennas, int32_t layers, const int32_t *h, const int32_t *y,
                      int32_t *exp_h, int32_t *exp_y, int32_t *clip_channel,
                      int32_t *clip_sample,  // bit t per data symbol
                      int32_t *zero_column,  // bit l per layer
                      int32_t *h_shifted, int32_t *y_shifted);

// GRAM ARRAY OF ONE SUBCARRIER
// a receives the upper triangle of A' with the lower triangle zero, mf receives Y.
void kt_model_gram(int32_t antennas, int32_t layers, const int32_t *h_shifted,
                   const int32_t *y_shifted, int32_t exp_h, int32_t zero_column,
                   int32_t noise_mant, int32_t noise_exp, int32_t *a, int32_t *mf,
                   int32_t *layer_exp,  // e_i
                   int32_t *noise,      // n'_i
                   int32_t *noise_shift,  // ne_i
                   int32_t *mf_exp);    // F

// CHOLESKY INVERSION OF ONE A'
// a is read in its upper triangle. x receives the full Hermitian X.
void kt_model_chol(int32_t layers, const int32_t *a, int32_t *x, int32_t *inv_exp,
                   int32_t *loaded, int32_t *failed);

// EQUALIZATION AND GAIN OF ONE SUBCARRIER
// modulation holds the 2-bit code per layer. eq receives x per symbol and layer.
void kt_model_sme(int32_t layers, const int32_t *x, int32_t inv_exp, int32_t loaded,
                  int32_t failed, const int32_t *mf, const int32_t *layer_exp,
                  const int32_t *noise, const int32_t *noise_shift, int32_t mf_exp, int32_t exp_h,
                  int32_t exp_y,
                  const int32_t *modulation, int32_t llr_scale, int32_t *eq,
                  int32_t *mu16, int32_t *gain, int32_t *gain_exp, int32_t *rho,
                  int32_t *scale,   // cm
                  int32_t *shift);  // csh

// The same with the error term b2 (Q0.32) of a passing step, which counts as noise in the gain.
void kt_model_sme_step(int32_t layers, const int32_t *x, int32_t inv_exp, int32_t loaded,
                       int32_t failed, uint32_t b2, const int32_t *mf, const int32_t *layer_exp,
                       const int32_t *noise, const int32_t *noise_shift, int32_t mf_exp,
                       int32_t exp_h, int32_t exp_y, const int32_t *modulation, int32_t llr_scale,
                       int32_t *eq, int32_t *mu16, int32_t *gain, int32_t *gain_exp, int32_t *rho,
                       int32_t *scale, int32_t *shift);

// ADAPTIVE STEP OR APPROXIMATE INITIALIZER OF ONE SUBCARRIER
// a and layer_exp are those of the subcarrier w from kt_model_gram and exp_h its channel
// exponent from kt_model_ingress. Mode 1 (adaptive) starts from the base inverse base_x (full
// Hermitian, from kt_model_chol, zero for a FAILED base) with its exponent, the base's layer
// exponents and the base's channel exponent, and takes one Neumann term. Mode 2 (approximate)
// builds the initializer from a with the ALPHA field alpha and the initializer bit, and takes
// 'terms' terms; the base arguments are not read. tau is the TAU field. Returns 1 when the step
// passes, with x the full Hermitian inverse and inv_exp its exponent, as kt_model_chol gives
// them. b2 receives the error term in Q0.32 once the test is reached, and norm the weighted
// ||R||_F^2 in Q0.32 (2^32 when it saturates or R' leaves its range).
int32_t kt_model_step(int32_t layers, int32_t mode, int32_t terms, int32_t initializer,
                      int32_t alpha, int32_t tau, const int32_t *a, const int32_t *layer_exp,
                      int32_t exp_h, const int32_t *base_x, int32_t base_inv_exp,
                      const int32_t *base_layer_exp, int32_t base_exp_h, int32_t *x,
                      int32_t *inv_exp, uint32_t *b2, uint64_t *norm);

// Roundings of a step that reaches its Neumann terms, as the error bound of doc/arithmetic.rst
// needs them. g[k-1] is G_k = W^k - (Z + R' W^(k-1)) in the values of the scaling of w, [row][column]
// with I and Q interleaved like a.
typedef struct {
  int32_t terms;             // K
  int32_t residual_rounded;  // ze < 0, so T was rounded into R'
  double g[3][2 * 16 * 16];
} kt_model_step_rounding_t;

// kt_model_step that also fills rounding once the step reaches its Neumann terms (terms is 0
// before that). rounding may be null.
int32_t kt_model_step_rounding(int32_t layers, int32_t mode, int32_t terms, int32_t initializer,
                               int32_t alpha, int32_t tau, const int32_t *a, const int32_t *layer_exp,
                               int32_t exp_h, const int32_t *base_x, int32_t base_inv_exp,
                               const int32_t *base_layer_exp, int32_t base_exp_h, int32_t *x,
                               int32_t *inv_exp, uint32_t *b2, uint64_t *norm,
                               kt_model_step_rounding_t *rounding);

// Parts of the quantization term of one data symbol t of a passing step: delta, the bound of the
// weighted residual rounding times sum over k <= K of b1^k, and q0, the rounding of x and of the
// iterates, in LSBs of the equalized symbol. mf, mf_exp, exp_h, exp_y and layer_exp are those of w.
void kt_model_step_quant(int32_t layers, const int32_t *layer_exp, uint32_t b2,
                         const kt_model_step_rounding_t *rounding, const int32_t *mf, int32_t symbol,
                         int32_t mf_exp, int32_t exp_h, int32_t exp_y, double *delta, double *q0);

// The bound on ||x~ - x*|| for a symbol with ||x~|| = own and ||x*|| = exact (LSBs), from b and the
// two parts above: beta exact + q0 with beta = b + delta, and where beta < 1 also
// (beta own + q0) / (1 - beta), whichever is smaller.
double kt_model_step_limit(double b, double delta, double q0, double own, double exact);

// fault entry of one subcarrier in exact mode, without PROMOTED
uint32_t kt_model_fault_entry(int32_t layers, int32_t clip_channel, int32_t clip_sample,
                              int32_t zero_column, int32_t loaded, int32_t failed);

// LLR OF ONE LAYER-RE
// llr receives Qm signed bytes (bit j in llr[j]) and zero above Qm.
void kt_model_llr(int32_t x_i, int32_t x_q, int32_t mu16, int32_t scale, int32_t shift,
                  int32_t modulation, int32_t erase, int32_t *llr);

// TRANSFORM-PRECODING IDFT
// One (layer, symbol) row of M = 12 rb_count points, I and Q interleaved in and out.
enum {
  KT_MODEL_IDFT_STAGES = 4,
  KT_MODEL_IDFT_MAX_POINTS = 3240
};

typedef struct {
  int32_t radix[KT_MODEL_IDFT_STAGES];     // r_0 to r_3, 1 for a padding stage
  int32_t headroom[KT_MODEL_IDFT_STAGES];  // h of each stage
  int32_t frame_exp[KT_MODEL_IDFT_STAGES + 1];  // E_0 to E_4
  int32_t norm;            // N
  int32_t shift;           // 16 + t - E_4, before the cap at 38
  int32_t peak_butterfly;  // largest |X_q| component of the stages with r > 1
  int32_t range_errors;    // a_p, z_p, sums or B outside their stated widths
} kt_model_idft_info_t;

// Returns the number of stages with r > 1, or -1 when 12 rb_count is not a supported length.
int32_t kt_model_idft_radices(int32_t rb_count, int32_t *radix);

// Q1.16 twiddle of a 32-bit phase
void kt_model_idft_twiddle(uint32_t phase, int32_t *re, int32_t *im);

// Returns 0, or -1 for an unsupported rb_count with out untouched. info may be null.
int32_t kt_model_idft(int32_t rb_count, const int32_t *in, int32_t *out, kt_model_idft_info_t *info);

// PRECODER EXPORT
// Weights of one RB's subcarrier 6 as [antenna][layer], I and Q interleaved, at the maximum
// dimensions like the other arrays.
#define KT_MODEL_W_INDEX(b, i) (2 * (16 * (b) + (i)))
enum {
  KT_MODEL_W_WORDS = 2 * 64 * 16,
  KT_MODEL_PRECODER_HEADER_WORDS = 16,
  KT_MODEL_PRECODER_MAX_WORDS = 16 + 64 * 16
};

typedef struct {
  int32_t shift[KT_MODEL_MAX_LAYERS];  // s_i before its limits, 0 for a layer that is not valid
  int32_t sum_bits;      // most bits of fold(S) over every I and Q
  int32_t hn_saturated;  // hn components clamped to 18 bits
  int32_t saturated;     // weight components clamped to 16 bits
} kt_model_precoder_info_t;

// h_shifted, exp_h, zero_column and clip_channel come from kt_model_ingress, layer_exp from
// kt_model_gram, and x (read in its upper triangle), inv_exp, loaded and failed from
// kt_model_chol. weights receives the exported conj(W) and weight_exp EW. Returns the RB header.
// info may be null.
uint32_t kt_model_precoder(int32_t antennas, int32_t layers, const int32_t *h_shifted, int32_t exp_h,
                           const int32_t *layer_exp, int32_t zero_column, int32_t clip_channel,
                           const int32_t *x, int32_t inv_exp, int32_t loaded, int32_t failed,
                           int32_t *weights, int32_t *weight_exp, kt_model_precoder_info_t *info);

// The RB's block as little-endian words from its first byte: the header, 15 zero words and
// B U weights. Returns the number of words, 16 + B U.
int32_t kt_model_precoder_block(int32_t antennas, int32_t layers, uint32_t header, const int32_t *weights,
                                uint32_t *words);

// address of the block of RB rb of a job
uint64_t kt_model_precoder_addr(uint64_t base, int32_t antennas, int32_t layers, int32_t rb);

// MEMORY
// A sparse byte-addressed 40-bit memory holding the job inputs, kept in 64-byte
// lines. Reads of lines never written return zero and are counted per byte.
void kt_model_reset(void);  // memory, error ranges, expectations and job records
void kt_model_mem_write_line(uint64_t addr, const uint8_t *data);  // 64 bytes, addr 64-aligned
void kt_model_mem_write(uint64_t addr, const uint8_t *data, uint32_t count);
void kt_model_mem_read_line(uint64_t addr, uint8_t *data);
uint64_t kt_model_mem_unwritten_reads(void);

// ERROR INJECTION
// Bursts touching the bytes lo to hi (inclusive) get the response. Read ranges
// cover both read ports and descriptor fetches. A withheld read is taken to
// stay silent for longer than TIMEOUT.
void kt_model_err_clear(void);
void kt_model_err_add(uint64_t lo, uint64_t hi, int32_t is_write, int32_t resp);

// JOBS
// Runs the descriptor at ring_base + 256 ring_index against the memory and the
// error ranges, and adds its output bytes to the expectations. Returns a job
// handle, counting from 0 since the last reset.
int32_t kt_model_run_job(uint64_t ring_base, uint32_t ring_index);

typedef struct {
  uint32_t job_id;
  int32_t code;
  int32_t detail;
  uint64_t addr;          // failing address, valid when addr_known
  int32_t detail_known;   // one detail possible
  int32_t addr_known;     // one address possible
  int32_t status_written; // a status record is written
  int32_t status_failed;  // the status write gets an error, FATAL and halt
  int32_t halts;          // the queue halts after this job
  int32_t error_log;      // entries this job adds to the error log
} kt_model_result_t;

// Returns 0 for an unknown handle.
int32_t kt_model_job_result(int32_t job, kt_model_result_t *result);

// 1 when the failing address and detail of the job's status record are among those the job
// allows, or those of its error log entry after a failed status write
int32_t kt_model_job_accepts(int32_t job, uint64_t addr, int32_t detail);

// Parts built, as CAPS bits 3:0. A descriptor that asks for another part is UNSUPPORTED.
// Reset leaves zero, so only exact mode runs.
void kt_model_set_caps(uint32_t caps);

// Error bound of a subcarrier of an OK or WRITE_ERROR job. stepped is 1 when its inverse comes
// from a passing step, and bound receives b = sqrt(b2 / 2^32). Returns 0 when there is none.
int32_t kt_model_job_bound(int32_t job, int32_t sc, int32_t *stepped, double *bound);

// b2 of a passing step of an OK or WRITE_ERROR job, with its inverse exponent. Returns 0 when there
// is none, and stepped 0 for a subcarrier that did not step or whose step failed.
int32_t kt_model_job_step(int32_t job, int32_t sc, int32_t *stepped, uint32_t *b2, int32_t *inv_exp);

// delta and q0 of kt_model_step_quant for symbol t of a stepped subcarrier. Returns 0 when there
// are none.
int32_t kt_model_job_quant(int32_t job, int32_t sc, int32_t symbol, double *delta, double *q0);

// Exact solution x* of the system the scheduler received (A' and Y of the subcarrier) in units
// of the 16-bit equalized symbol, for a subcarrier in adaptive or approximate mode.
int32_t kt_model_job_exact(int32_t job, int32_t sc, int32_t symbol, int32_t layer, double *x_i,
                           double *x_q);

// Equalized symbol of (subcarrier, symbol, layer) of an OK or WRITE_ERROR job.
// Returns 0 when there is none. erased is 1 when the LLRs of that layer-RE are zero.
int32_t kt_model_job_eq(int32_t job, int32_t sc, int32_t symbol, int32_t layer,
                        int32_t *x_i, int32_t *x_q, int32_t *erased);

// Averaged gain and SINR of DFT-s-OFDM layer 'layer' of an OK or WRITE_ERROR job, as the transform
// pass forms them. Returns 0 when the layer is not a DFT-s-OFDM layer of such a job.
int32_t kt_model_job_dfts_gain(int32_t job, int32_t layer, int32_t *mu_bar16, int32_t *rho_bar);

// EXPECTED BYTES
// Bytes that two jobs, or two buffers of one job, both claim are dropped from
// the mask, because their final value is unspecified.
void kt_model_expect_clear(void);
int32_t kt_model_expect_line(uint64_t addr, uint8_t *data, uint64_t *mask);  // 1 if any byte claimed
int32_t kt_model_expect_lines(void);
uint64_t kt_model_expect_line_addr(int32_t n);  // in address order

#ifdef __cplusplus
}
#endif

#endif
