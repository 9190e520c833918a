#include "kt_model_dfts.h"

#include <algorithm>

#include "kt_model.h"

namespace {

typedef __int128 wide_t;

const int64_t kWeight[4] = {131072, 26214, 6242, 1542};  // round(2^18 / K^2)

wide_t rnd(wide_t x, int s) {
  if (s > 100) return 0;
  if (s > 0) {
    wide_t sum = x + (wide_t(1) << (s - 1));
    return sum >= 0 ? sum >> s : -((-sum + (wide_t(1) << s) - 1) >> s);
  }
  return x * (wide_t(1) << -s);
}

int64_t usat(wide_t x, int n) {
  wide_t limit = (wide_t(1) << n) - 1;
  return int64_t(std::min(std::max(x, wide_t(0)), limit));
}

int nbits(uint64_t x) {
  int n = 0;
  for (; x; x >>= 1) n++;
  return n;
}

int qm_of(int code) { return 2 * ((code & 3) + 1); }

// SINR and demapper scale of a gain in Q0.16, by the rule of the small-matrix engine with the
// noise fraction 2^16 - mu16 at exponent -16.
void gain_terms(int32_t mu16, int32_t modulation, int32_t llr_scale, kt_dfts_gain_t &out) {
  int64_t p = 65536 - int64_t(mu16);
  int f = -16;
  int64_t g;
  int ge;
  if (p > 0) {
    int q = nbits(uint64_t(p));
    uint64_t pn = q >= 18 ? uint64_t(p) >> (q - 18) : uint64_t(p) << (18 - q);
    g = kt_model_recip(uint32_t(pn));
    ge = -17 - q - f;
  } else {
    g = 1 << 17;
    ge = 32;
  }
  out.mu_bar16 = mu16;
  out.rho_bar = int32_t(usat(rnd(g, -ge - 4) - 16, 20));
  uint64_t c = uint64_t(g) * uint64_t(kWeight[modulation & 3]) * uint64_t(llr_scale & 0xFFFF);
  int nc = nbits(c);
  int t = nc > 16 ? nc - 16 : 0;
  out.scale = int32_t(c >> t);
  out.shift = 54 - t - ge;
}

}  // namespace

void kt_dfts_job_t::resize(int rb_count, int layer_count) {
  rbs = rb_count;
  layers = layer_count;
  size_t k_total = 12 * size_t(rb_count);
  eq.assign(k_total * 12 * layer_count * 2, 0);
  erased.assign(k_total * 12 * layer_count, 0);
  mu16.assign(k_total * layer_count, 0);
  layer_erased.assign(k_total * layer_count, 0);
}

// AVERAGED GAIN
// Every subcarrier of the allocation adds its mu16, erased or not, and the mean is rounded half up.
kt_dfts_gain_t kt_model_dfts_gain(const kt_dfts_job_t &job, int layer) {
  int k_total = 12 * job.rbs;
  uint64_t sum = 0;
  for (int k = 0; k < k_total; k++) sum += uint32_t(job.mu16[size_t(k) * job.layers + layer]);
  int32_t mu_bar = int32_t((sum + 6 * uint64_t(job.rbs)) / uint64_t(k_total));
  kt_dfts_gain_t gain;
  gain_terms(mu_bar, job.modulation[layer], job.llr_scale, gain);
  return gain;
}

// SCRATCH ROWS, TRANSFORM AND LLRS
void kt_model_dfts_job(const kt_dfts_job_t &job, const kt_dfts_claim_t &claim, const kt_dfts_unknown_t &unknown,
                       kt_dfts_result_t &result) {
  int k_total = 12 * job.rbs;
  int u = job.layers;
  std::vector<int32_t> in(2 * KT_MODEL_IDFT_MAX_POINTS), out(2 * KT_MODEL_IDFT_MAX_POINTS);

  for (int l = 0; l < u; l++) {
    if (!(job.dfts >> l & 1)) continue;
    kt_dfts_gain_t &gain = result.gain[l];
    gain = kt_model_dfts_gain(job, l);

    // status term
    uint64_t kept = 0;
    for (int k = 0; k < k_total; k++) kept += !job.layer_erased[size_t(k) * u + l];
    result.sinr[l] = uint32_t(std::min<uint64_t>(kept * uint64_t(gain.rho_bar), 0xFFFFFFFFull));

    int qm = qm_of(job.modulation[l]);
    for (int t = 0; t < 12; t++) {
      // scratch row, zero where erased
      uint64_t row = job.scratch_row(l) + 4 * uint64_t(k_total) * t;
      bool row_erased = false;
      for (int k = 0; k < k_total; k++) {
        size_t n = (size_t(k) * 12 + t) * u + l;
        bool erased = job.erased[n];
        row_erased |= erased;
        int32_t xi = erased ? 0 : job.eq[2 * n];
        int32_t xq = erased ? 0 : job.eq[2 * n + 1];
        uint32_t word = (uint32_t(xi) & 0xFFFF) | (uint32_t(xq) & 0xFFFF) << 16;
        for (int b = 0; b < 4; b++) claim(row + 4 * uint64_t(k) + b, uint8_t(word >> (8 * b)), true);
        in[2 * k] = xi;
        in[2 * k + 1] = xq;
      }
      result.row_erased[l][t] = row_erased;

      // transform and LLRs in time order
      bool known = row_erased || !unknown(row, row + 4 * uint64_t(k_total) - 1);
      if (!row_erased) kt_model_idft(job.rbs, in.data(), out.data(), nullptr);
      uint64_t base = job.llr_addr + uint64_t(l) * job.llr_stride + uint64_t(qm) * uint64_t(k_total) * t;
      for (int n = 0; n < k_total; n++) {
        int32_t llr[8];
        kt_model_llr(row_erased ? 0 : out[2 * n], row_erased ? 0 : out[2 * n + 1], gain.mu_bar16, gain.scale,
                     gain.shift, job.modulation[l], row_erased, llr);
        for (int j = 0; j < qm; j++) claim(base + uint64_t(qm) * n + j, uint8_t(llr[j]), known);
      }
    }
  }
}
