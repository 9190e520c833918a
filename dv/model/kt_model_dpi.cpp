#include "kt_model.h"

#include <cstring>

#include "svdpi.h"

namespace {

void line_to_bytes(const svBitVecVal *line, uint8_t *bytes) {
  for (int n = 0; n < 64; n++) bytes[n] = uint8_t(line[n / 4] >> (8 * (n % 4)));
}

void bytes_to_line(const uint8_t *bytes, svBitVecVal *line) {
  for (int w = 0; w < 16; w++)
    line[w] = svBitVecVal(bytes[4 * w]) | svBitVecVal(bytes[4 * w + 1]) << 8 | svBitVecVal(bytes[4 * w + 2]) << 16 |
              svBitVecVal(bytes[4 * w + 3]) << 24;
}

}  // namespace

extern "C" {

// STAGES
int kt_dpi_rsqrt(int x) { return int(kt_model_rsqrt(uint32_t(x))); }

int kt_dpi_recip(int x) { return int(kt_model_recip(uint32_t(x))); }

void kt_dpi_ingress(int antennas, int layers, const int *h, const int *y, int *exp_h, int *exp_y, int *clip_channel,
                    int *clip_sample, int *zero_column, int *h_shifted, int *y_shifted) {
  kt_model_ingress(antennas, layers, h, y, exp_h, exp_y, clip_channel, clip_sample, zero_column, h_shifted, y_shifted);
}

void kt_dpi_gram(int antennas, int layers, const int *h_shifted, const int *y_shifted, int exp_h, int zero_column,
                 int noise_mant, int noise_exp, int *a, int *mf, int *layer_exp, int *noise, int *noise_shift,
                 int *mf_exp) {
  kt_model_gram(antennas, layers, h_shifted, y_shifted, exp_h, zero_column, noise_mant, noise_exp, a, mf, layer_exp,
                noise, noise_shift, mf_exp);
}

void kt_dpi_chol(int layers, const int *a, int *x, int *inv_exp, int *loaded, int *failed) {
  kt_model_chol(layers, a, x, inv_exp, loaded, failed);
}

void kt_dpi_sme(int layers, const int *x, int inv_exp, int loaded, int failed, const int *mf, const int *layer_exp,
                const int *noise, const int *noise_shift, int mf_exp, int exp_h, int exp_y, const int *modulation, int llr_scale, int *eq,
                int *mu16, int *gain, int *gain_exp, int *rho, int *scale, int *shift) {
  kt_model_sme(layers, x, inv_exp, loaded, failed, mf, layer_exp, noise, noise_shift, mf_exp, exp_h, exp_y, modulation, llr_scale,
               eq, mu16, gain, gain_exp, rho, scale, shift);
}

void kt_dpi_sme_step(int layers, const int *x, int inv_exp, int loaded, int failed, unsigned int b2, const int *mf,
                     const int *layer_exp, const int *noise, const int *noise_shift, int mf_exp, int exp_h, int exp_y,
                     const int *modulation, int llr_scale, int *eq, int *mu16, int *gain, int *gain_exp, int *rho,
                     int *scale, int *shift) {
  kt_model_sme_step(layers, x, inv_exp, loaded, failed, b2, mf, layer_exp, noise, noise_shift, mf_exp, exp_h, exp_y,
                    modulation, llr_scale, eq, mu16, gain, gain_exp, rho, scale, shift);
}

int kt_dpi_step(int layers, int mode, int terms, int initializer, int alpha, int tau, const int *a, const int *layer_exp,
                int exp_h, const int *base_x, int base_inv_exp, const int *base_layer_exp, int base_exp_h, int *x,
                int *inv_exp, unsigned int *b2, unsigned long long *norm) {
  uint32_t error = 0;
  uint64_t value = 0;
  int pass = kt_model_step(layers, mode, terms, initializer, alpha, tau, a, layer_exp, exp_h, base_x, base_inv_exp,
                           base_layer_exp, base_exp_h, x, inv_exp, &error, &value);
  *b2 = error;
  *norm = value;
  return pass;
}

int kt_dpi_fault_entry(int layers, int clip_channel, int clip_sample, int zero_column, int loaded, int failed) {
  return int(kt_model_fault_entry(layers, clip_channel, clip_sample, zero_column, loaded, failed));
}

void kt_dpi_llr(int x_i, int x_q, int mu16, int scale, int shift, int modulation, int erase, int *llr) {
  kt_model_llr(x_i, x_q, mu16, scale, shift, modulation, erase, llr);
}

// TRANSFORM-PRECODING IDFT
// An output array is copied back whole, so every word past the transform is cleared.
int kt_dpi_idft(int rb_count, const int *in, int *out) {
  std::memset(out, 0, sizeof(int) * 2 * KT_MODEL_IDFT_MAX_POINTS);
  return kt_model_idft(rb_count, in, out, nullptr);
}

// PRECODER EXPORT
int kt_dpi_precoder(int antennas, int layers, const int *h_shifted, int exp_h, const int *layer_exp, int zero_column,
                    int clip_channel, const int *x, int inv_exp, int loaded, int failed, int *weights, int *weight_exp) {
  return int(kt_model_precoder(antennas, layers, h_shifted, exp_h, layer_exp, zero_column, clip_channel, x, inv_exp,
                               loaded, failed, weights, weight_exp, nullptr));
}

// An output array is copied back whole, so every word past the block is cleared.
int kt_dpi_precoder_block(int antennas, int layers, int header, const int *weights, int *words) {
  std::memset(words, 0, sizeof(int) * KT_MODEL_PRECODER_MAX_WORDS);
  return kt_model_precoder_block(antennas, layers, uint32_t(header), weights, reinterpret_cast<uint32_t *>(words));
}

unsigned long long kt_dpi_precoder_addr(unsigned long long base, int antennas, int layers, int rb) {
  return kt_model_precoder_addr(base, antennas, layers, rb);
}

// MEMORY AND ERRORS
void kt_dpi_reset(void) { kt_model_reset(); }

void kt_dpi_mem_write_line(unsigned long long addr, const svBitVecVal *data) {
  uint8_t bytes[64];
  line_to_bytes(data, bytes);
  kt_model_mem_write_line(addr, bytes);
}

void kt_dpi_mem_read_line(unsigned long long addr, svBitVecVal *data) {
  uint8_t bytes[64];
  kt_model_mem_read_line(addr, bytes);
  bytes_to_line(bytes, data);
}

unsigned long long kt_dpi_mem_unwritten_reads(void) { return kt_model_mem_unwritten_reads(); }

void kt_dpi_err_clear(void) { kt_model_err_clear(); }

void kt_dpi_err_add(unsigned long long lo, unsigned long long hi, int is_write, int resp) {
  kt_model_err_add(lo, hi, is_write, resp);
}

// JOBS
int kt_dpi_run_job(unsigned long long ring_base, int ring_index) {
  return kt_model_run_job(ring_base, uint32_t(ring_index));
}

int kt_dpi_job_result(int job, int *job_id, int *code, int *detail, unsigned long long *addr, int *detail_known,
                      int *addr_known, int *status_written, int *status_failed, int *halts, int *error_log) {
  kt_model_result_t r;
  std::memset(&r, 0, sizeof(r));
  int found = kt_model_job_result(job, &r);
  *job_id = int(r.job_id);
  *code = r.code;
  *detail = r.detail;
  *addr = r.addr;
  *detail_known = r.detail_known;
  *addr_known = r.addr_known;
  *status_written = r.status_written;
  *status_failed = r.status_failed;
  *halts = r.halts;
  *error_log = r.error_log;
  return found;
}

int kt_dpi_job_accepts(int job, unsigned long long addr, int detail) { return kt_model_job_accepts(job, addr, detail); }

int kt_dpi_job_eq(int job, int sc, int symbol, int layer, int *x_i, int *x_q, int *erased) {
  return kt_model_job_eq(job, sc, symbol, layer, x_i, x_q, erased);
}

// MODES
void kt_dpi_set_caps(int caps) { kt_model_set_caps(uint32_t(caps)); }

int kt_dpi_job_bound(int job, int sc, int *stepped, double *bound) { return kt_model_job_bound(job, sc, stepped, bound); }

int kt_dpi_job_step(int job, int sc, int *stepped, unsigned int *b2, int *inv_exp) {
  return kt_model_job_step(job, sc, stepped, b2, inv_exp);
}

int kt_dpi_job_quant(int job, int sc, int symbol, double *delta, double *q0) {
  return kt_model_job_quant(job, sc, symbol, delta, q0);
}

double kt_dpi_step_limit(double b, double delta, double q0, double own, double exact) {
  return kt_model_step_limit(b, delta, q0, own, exact);
}

int kt_dpi_job_exact(int job, int sc, int symbol, int layer, double *x_i, double *x_q) {
  return kt_model_job_exact(job, sc, symbol, layer, x_i, x_q);
}

int kt_dpi_job_dfts_gain(int job, int layer, int *mu_bar16, int *rho_bar) {
  return kt_model_job_dfts_gain(job, layer, mu_bar16, rho_bar);
}

// EXPECTATIONS
void kt_dpi_expect_clear(void) { kt_model_expect_clear(); }

int kt_dpi_expect_line(unsigned long long addr, svBitVecVal *data, svBitVecVal *mask) {
  uint8_t bytes[64];
  uint64_t bits;
  int any = kt_model_expect_line(addr, bytes, &bits);
  bytes_to_line(bytes, data);
  mask[0] = svBitVecVal(bits);
  mask[1] = svBitVecVal(bits >> 32);
  return any;
}

int kt_dpi_expect_lines(void) { return kt_model_expect_lines(); }

unsigned long long kt_dpi_expect_line_addr(int n) { return kt_model_expect_line_addr(n); }

}  // extern "C"
