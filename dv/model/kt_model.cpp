#include "kt_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>

namespace {

typedef __int128 wide_t;

// ROUNDING AND SATURATION
// Shifts beyond these limits give the same result for every operand the datapath can hold.
wide_t rnd(wide_t x, int s) {
  if (s > 100) return 0;
  if (s > 0) {
    wide_t sum = x + (wide_t(1) << (s - 1));
    return sum >= 0 ? sum >> s : -((-sum + (wide_t(1) << s) - 1) >> s);
  }
  if (x == 0) return 0;
  if (-s > 60) return x > 0 ? (wide_t(1) << 100) : -(wide_t(1) << 100);
  return x * (wide_t(1) << -s);
}

int64_t sat(wide_t x, int n) {
  wide_t limit = (wide_t(1) << (n - 1)) - 1;
  return int64_t(std::min(std::max(x, -limit), limit));
}

int64_t usat(wide_t x, int n) {
  wide_t limit = (wide_t(1) << n) - 1;
  return int64_t(std::min(std::max(x, wide_t(0)), limit));
}

uint64_t fold(int64_t x) { return x >= 0 ? uint64_t(x) : uint64_t(-x - 1); }

int nbits(uint64_t x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

bool clipped(int32_t v) { return v == -32768 || v == 32767; }

// COMPLEX HELPERS
struct cplx {
  int64_t re, im;
};

cplx cmul(cplx a, cplx b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }

cplx cmul_conj(cplx a, cplx b) { return {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re}; }  // conj(a) b

cplx at(const int32_t *array, int index) { return {array[index], array[index + 1]}; }

void put(int32_t *array, int index, int64_t re, int64_t im) {
  array[index] = int32_t(re);
  array[index + 1] = int32_t(im);
}

// TABLES
struct tables_t {
  uint32_t trs[128];
  uint32_t trc[128];
  tables_t() {
    for (int i = 0; i < 128; i++) {
      double value = std::floor(131072.0 / std::sqrt((i + 0.5) / 128.0) + 0.5);
      trs[i] = uint32_t(std::min(value, 262143.0));
      uint64_t den = 257 + 2 * i;  // 2^18 / (1 + (i + 0.5) / 128) = 2^26 / (257 + 2i)
      uint64_t rounded = ((uint64_t(1) << 27) + den) / (2 * den);
      trc[i] = uint32_t(std::min<uint64_t>(rounded, 262143));
    }
  }
};

const tables_t &tables() {
  static const tables_t t;
  return t;
}

const int kLevelBits[4] = {1, 2, 3, 4};
const int64_t kWeight[4] = {131072, 26214, 6242, 1542};  // round(2^18 / K^2)
const int64_t kKq[4] = {5793, 12953, 26545, 53405};       // round(2^12 K)

// PAM level of one dimension from its bits c0 (first) to c(m-1)
int64_t level(int m, int bits) {
  int64_t a = 1 - 2 * ((bits >> (m - 1)) & 1);
  for (int c = m - 2; c >= 0; c--) a = (1 - 2 * ((bits >> c) & 1)) * ((int64_t(2) << (m - 2 - c)) - a);
  return a;
}

}  // namespace

extern "C" {

// PRIMITIVES
uint32_t kt_model_rsqrt(uint32_t x) {
  uint64_t y0 = tables().trs[(x >> 11) & 127];
  uint64_t s = (y0 * y0) >> 17;
  uint64_t w = (uint64_t(x) * s) >> 18;
  uint64_t u = w < 3 * (uint64_t(1) << 17) ? 3 * (uint64_t(1) << 17) - w : 0;
  return uint32_t(std::min<uint64_t>((y0 * u) >> 18, 262143));
}

uint32_t kt_model_recip(uint32_t x) {
  uint64_t y0 = tables().trc[((x & 0x1FFFF) >> 10) & 127];
  uint64_t w = (uint64_t(x) * y0) >> 17;
  uint64_t u = w < (uint64_t(1) << 19) ? (uint64_t(1) << 19) - w : 0;
  return uint32_t(std::min<uint64_t>((y0 * u) >> 18, 262143));
}

// INGRESS
void kt_model_ingress(int32_t antennas, int32_t layers, const int32_t *h, const int32_t *y,
                      int32_t *exp_h, int32_t *exp_y, int32_t *clip_channel, int32_t *clip_sample,
                      int32_t *zero_column, int32_t *h_shifted, int32_t *y_shifted) {
  uint64_t m_h = 0, m_y = 0;
  int32_t clip_h = 0, clip_y = 0, zero = 0;

  for (int l = 0; l < layers; l++) {
    bool all_zero = true;
    for (int b = 0; b < antennas; b++)
      for (int c = 0; c < 2; c++) {
        int32_t v = h[KT_MODEL_H_INDEX(l, b) + c];
        m_h |= fold(v);
        clip_h |= clipped(v);
        all_zero &= v == 0;
      }
    if (all_zero) zero |= 1 << l;
  }

  for (int t = 0; t < KT_MODEL_SYMBOLS; t++)
    for (int b = 0; b < antennas; b++)
      for (int c = 0; c < 2; c++) {
        int32_t v = y[KT_MODEL_Y_INDEX(t, b) + c];
        m_y |= fold(v);
        if (clipped(v)) clip_y |= 1 << t;
      }

  int e_h = m_h ? 15 - nbits(m_h) : 0;
  int e_y = m_y ? 15 - nbits(m_y) : 0;
  *exp_h = e_h;
  *exp_y = e_y;
  *clip_channel = clip_h;
  *clip_sample = clip_y;
  *zero_column = zero;

  if (h_shifted) {
    std::memset(h_shifted, 0, sizeof(int32_t) * KT_MODEL_H_WORDS);
    for (int l = 0; l < layers; l++)
      for (int b = 0; b < antennas; b++)
        for (int c = 0; c < 2; c++) h_shifted[KT_MODEL_H_INDEX(l, b) + c] = h[KT_MODEL_H_INDEX(l, b) + c] * (1 << e_h);
  }
  if (y_shifted) {
    std::memset(y_shifted, 0, sizeof(int32_t) * KT_MODEL_Y_WORDS);
    for (int t = 0; t < KT_MODEL_SYMBOLS; t++)
      for (int b = 0; b < antennas; b++)
        for (int c = 0; c < 2; c++) y_shifted[KT_MODEL_Y_INDEX(t, b) + c] = y[KT_MODEL_Y_INDEX(t, b) + c] * (1 << e_y);
  }
}

// GRAM ARRAY
void kt_model_gram(int32_t antennas, int32_t layers, const int32_t *h_shifted, const int32_t *y_shifted,
                   int32_t exp_h, int32_t zero_column, int32_t noise_mant, int32_t noise_exp, int32_t *a,
                   int32_t *mf, int32_t *layer_exp, int32_t *noise, int32_t *noise_shift, int32_t *mf_exp) {
  cplx g[16][16] = {};
  cplx m[16][12] = {};
  int e[16] = {};

  // exact sums
  for (int i = 0; i < layers; i++) {
    for (int j = i; j < layers; j++)
      for (int b = 0; b < antennas; b++) {
        cplx p = cmul_conj(at(h_shifted, KT_MODEL_H_INDEX(i, b)), at(h_shifted, KT_MODEL_H_INDEX(j, b)));
        g[i][j].re += p.re;
        g[i][j].im += p.im;
      }
    for (int t = 0; t < KT_MODEL_SYMBOLS; t++)
      for (int b = 0; b < antennas; b++) {
        cplx p = cmul_conj(at(h_shifted, KT_MODEL_H_INDEX(i, b)), at(y_shifted, KT_MODEL_Y_INDEX(t, b)));
        m[i][t].re += p.re;
        m[i][t].im += p.im;
      }
  }

  // regularization
  int64_t nq = usat(rnd(noise_mant & 0xFFFF, -(noise_exp + 2 * exp_h)), 38);
  for (int i = 0; i < layers; i++) g[i][i].re += nq;

  // layer scaling
  std::memset(a, 0, sizeof(int32_t) * KT_MODEL_A_WORDS);
  std::memset(layer_exp, 0, sizeof(int32_t) * KT_MODEL_MAX_LAYERS);
  std::memset(noise, 0, sizeof(int32_t) * KT_MODEL_MAX_LAYERS);
  std::memset(noise_shift, 0, sizeof(int32_t) * KT_MODEL_MAX_LAYERS);
  for (int i = 0; i < layers; i++) {
    if (zero_column >> i & 1) continue;
    int p = nbits(uint64_t(g[i][i].re)) - 1;
    e[i] = p / 2 + 1;
  }
  for (int i = 0; i < layers; i++) {
    bool zero_i = zero_column >> i & 1;
    layer_exp[i] = e[i];
    if (zero_i) {
      put(a, KT_MODEL_A_INDEX(i, i), 1 << 16, 0);
      noise[i] = 1 << 16;
      noise_shift[i] = -17;
      continue;
    }
    if (nq > 0) {
      int s = nbits(uint64_t(nq)) - 17;
      noise[i] = int32_t(std::min(rnd(nq, s), wide_t(131071)));
      noise_shift[i] = s - 2 * e[i];
    }
    for (int j = i; j < layers; j++) {
      if (zero_column >> j & 1) continue;
      int s = e[i] + e[j] - 17;
      put(a, KT_MODEL_A_INDEX(i, j), sat(rnd(g[i][j].re, s), 18), sat(rnd(g[i][j].im, s), 18));
    }
  }

  // matched filter scaling
  bool any = false;
  int top = 0;
  for (int i = 0; i < layers; i++) {
    if (zero_column >> i & 1) continue;
    for (int t = 0; t < KT_MODEL_SYMBOLS; t++)
      for (int64_t v : {m[i][t].re, m[i][t].im}) {
        if (v == 0) continue;
        int l = nbits(fold(v)) - e[i];
        if (!any || l > top) top = l;
        any = true;
      }
  }
  int f = any ? top - 16 : 0;
  *mf_exp = f;

  std::memset(mf, 0, sizeof(int32_t) * KT_MODEL_MF_WORDS);
  for (int i = 0; i < layers; i++) {
    if (zero_column >> i & 1) continue;
    for (int t = 0; t < KT_MODEL_SYMBOLS; t++)
      put(mf, KT_MODEL_MF_INDEX(t, i), sat(rnd(m[i][t].re, e[i] + f), 18), sat(rnd(m[i][t].im, e[i] + f), 18));
  }
}

}  // extern "C"

// CHOLESKY INVERSION
namespace {

// One attempt with loading d_load in Q.17. Returns false when the attempt fails.
bool chol_attempt(int u, const int32_t *a, int64_t d_load, int32_t *x, int32_t *inv_exp) {
  cplx l[16][16] = {};
  cplx minv[16][16] = {};
  int64_t r[16];
  int k[16];

  // factorization
  for (int j = 0; j < u; j++) {
    wide_t sum = wide_t(a[KT_MODEL_A_INDEX(j, j)]) * 131072 + wide_t(d_load) * 131072;
    for (int c = 0; c < j; c++) sum -= wide_t(l[j][c].re) * l[j][c].re + wide_t(l[j][c].im) * l[j][c].im;
    wide_t d = rnd(sum, 17);
    if (d < 32) return false;
    if (d > 131071) d = 131071;

    int shift = 0;
    while ((d << (1 + 2 * shift)) < 65536) shift++;
    r[j] = kt_model_rsqrt(uint32_t(d << (1 + 2 * shift)));
    k[j] = shift;

    for (int i = j + 1; i < u; i++) {
      cplx upper = at(a, KT_MODEL_A_INDEX(j, i));
      wide_t c_re = wide_t(upper.re) * 131072, c_im = -wide_t(upper.im) * 131072;
      for (int c = 0; c < j; c++) {
        cplx p = cmul_conj(l[j][c], l[i][c]);  // L_ic conj(L_jc)
        c_re -= p.re;
        c_im -= p.im;
      }
      c_re = rnd(c_re, 17);
      c_im = rnd(c_im, 17);
      l[i][j] = {sat(rnd(c_re * r[j], 17 - k[j]), 18), sat(rnd(c_im * r[j], 17 - k[j]), 18)};
    }
  }

  // inversion of L
  const int64_t limit = (int64_t(1) << 25) - 1;
  for (int j = 0; j < u; j++) {
    minv[j][j] = {r[j] << k[j], 0};
    for (int i = j + 1; i < u; i++) {
      wide_t s_re = 0, s_im = 0;
      for (int c = j; c < i; c++) {
        cplx p = cmul(l[i][c], minv[c][j]);
        s_re += p.re;
        s_im += p.im;
      }
      s_re = rnd(s_re, 17);
      s_im = rnd(s_im, 17);
      wide_t m_re = -rnd(s_re * r[i], 17 - k[i]);
      wide_t m_im = -rnd(s_im * r[i], 17 - k[i]);
      if (m_re > limit || m_re < -limit || m_im > limit || m_im < -limit) return false;
      minv[i][j] = {int64_t(m_re), int64_t(m_im)};
    }
  }

  // explicit inverse
  cplx p[16][16] = {};
  int top = 0;
  for (int i = 0; i < u; i++)
    for (int j = i; j < u; j++) {
      for (int c = j; c < u; c++) {
        cplx q = cmul_conj(minv[c][i], minv[c][j]);
        p[i][j].re += q.re;
        p[i][j].im += q.im;
      }
      top = std::max({top, nbits(fold(p[i][j].re)), nbits(fold(p[i][j].im))});
    }
  int sx = top - 17;
  for (int i = 0; i < u; i++)
    for (int j = i; j < u; j++) {
      int64_t re = sat(rnd(p[i][j].re, sx), 18), im = sat(rnd(p[i][j].im, sx), 18);
      put(x, KT_MODEL_A_INDEX(i, j), re, im);
      put(x, KT_MODEL_A_INDEX(j, i), re, -im);
    }
  *inv_exp = sx - 34;
  return true;
}

}  // namespace

extern "C" {

void kt_model_chol(int32_t layers, const int32_t *a, int32_t *x, int32_t *inv_exp, int32_t *loaded,
                   int32_t *failed) {
  std::memset(x, 0, sizeof(int32_t) * KT_MODEL_A_WORDS);
  *loaded = 0;
  *failed = 0;
  if (chol_attempt(layers, a, 0, x, inv_exp)) return;

  std::memset(x, 0, sizeof(int32_t) * KT_MODEL_A_WORDS);
  *loaded = 1;
  if (chol_attempt(layers, a, 512, x, inv_exp)) return;

  // A failed subcarrier keeps LOADED too, because loading was needed and tried.
  std::memset(x, 0, sizeof(int32_t) * KT_MODEL_A_WORDS);
  *inv_exp = 0;
  *failed = 1;
}

// EQUALIZATION AND GAIN
void kt_model_sme(int32_t layers, const int32_t *x, int32_t inv_exp, int32_t loaded, int32_t failed,
                  const int32_t *mf, const int32_t *layer_exp, const int32_t *noise, const int32_t *noise_shift, int32_t mf_exp,
                  int32_t exp_h, int32_t exp_y, const int32_t *modulation, int32_t llr_scale, int32_t *eq,
                  int32_t *mu16, int32_t *gain, int32_t *gain_exp, int32_t *rho, int32_t *scale,
                  int32_t *shift) {
  kt_model_sme_step(layers, x, inv_exp, loaded, failed, 0, mf, layer_exp, noise, noise_shift, mf_exp, exp_h, exp_y,
                    modulation, llr_scale, eq, mu16, gain, gain_exp, rho, scale, shift);
}

void kt_model_sme_step(int32_t layers, const int32_t *x, int32_t inv_exp, int32_t loaded, int32_t failed,
                       uint32_t b2, const int32_t *mf, const int32_t *layer_exp, const int32_t *noise,
                       const int32_t *noise_shift, int32_t mf_exp, int32_t exp_h, int32_t exp_y,
                       const int32_t *modulation, int32_t llr_scale, int32_t *eq, int32_t *mu16, int32_t *gain,
                       int32_t *gain_exp, int32_t *rho, int32_t *scale, int32_t *shift) {
  std::memset(eq, 0, sizeof(int32_t) * KT_MODEL_MF_WORDS);
  for (int n = 0; n < KT_MODEL_MAX_LAYERS; n++) mu16[n] = gain[n] = gain_exp[n] = rho[n] = scale[n] = shift[n] = 0;

  // equalized symbols
  for (int i = 0; i < layers; i++) {
    int s = layer_exp[i] + exp_y - exp_h - inv_exp - mf_exp - 12;
    for (int t = 0; t < KT_MODEL_SYMBOLS; t++) {
      wide_t re = 0, im = 0;
      for (int j = 0; j < layers; j++) {
        cplx p = cmul(at(x, KT_MODEL_A_INDEX(i, j)), at(mf, KT_MODEL_MF_INDEX(t, j)));
        re += p.re;
        im += p.im;
      }
      put(eq, KT_MODEL_MF_INDEX(t, i), sat(rnd(re, s), 16), sat(rnd(im, s), 16));
    }
  }

  // gain, SINR and LLR scale
  int64_t d_load = (loaded && !failed) ? 512 : 0;
  for (int i = 0; i < layers; i++) {
    int64_t t_noise = noise[i];
    int te = noise_shift[i];
    if (d_load) {
      t_noise = int64_t(rnd(int64_t(noise[i]), -(te + 17))) + d_load;
      te = -17;
    }
    int64_t p = t_noise * std::max<int64_t>(x[KT_MODEL_A_INDEX(i, i)], 0);
    int f = te + inv_exp;

    // step error as noise
    if (b2) {
      int fh = std::max(f, -50);
      p = int64_t(rnd(p, fh - f) + rnd(wide_t(b2), fh + 32));
      f = fh;
    }

    int64_t g = 0;
    int ge = 0;
    if (p > 0) {
      int64_t nu16 = int64_t(std::min(rnd(p, -(f + 16)), wide_t(65536)));
      mu16[i] = int32_t(65536 - nu16);
      int q = nbits(uint64_t(p));
      uint64_t pn = q >= 18 ? uint64_t(p) >> (q - 18) : uint64_t(p) << (18 - q);
      g = kt_model_recip(uint32_t(pn));
      ge = -17 - q - f;
    } else if (!failed) {
      mu16[i] = 65536;
      g = 1 << 17;
      ge = 32;
    }
    gain[i] = int32_t(g);
    gain_exp[i] = ge;
    rho[i] = int32_t(usat(rnd(g, -ge - 4) - 16, 20));

    int m = modulation[i] & 3;
    uint64_t c = uint64_t(g) * uint64_t(kWeight[m]) * uint64_t(llr_scale & 0xFFFF);
    int nc = nbits(c);
    int t = nc > 16 ? nc - 16 : 0;
    scale[i] = int32_t(c >> t);
    shift[i] = 54 - t - ge;
  }
}

// ADAPTIVE STEP AND APPROXIMATE INITIALIZER
namespace {

cplx upper_at(const int32_t *m, int i, int j) {  // Hermitian entry from the upper triangle
  if (i <= j) return at(m, KT_MODEL_A_INDEX(i, j));
  cplx c = at(m, KT_MODEL_A_INDEX(j, i));
  return {c.re, -c.im};
}

// initial inverse from the base, brought to the layer exponents of w
void base_initial(int u, const int32_t *base_x, int32_t base_exp, const int32_t *layer_exp,
                  const int32_t *base_layer_exp, int exp_h, int base_exp_h, cplx z[16][16], int *ze) {
  int d[16];
  for (int i = 0; i < u; i++) d[i] = layer_exp[i] - base_layer_exp[i];
  bool any = false;
  int top = 0;
  for (int i = 0; i < u; i++)
    for (int j = i; j < u; j++) {
      cplx c = at(base_x, KT_MODEL_A_INDEX(i, j));
      for (int64_t v : {c.re, c.im}) {
        if (v == 0) continue;
        int l = nbits(fold(v)) + d[i] + d[j];
        if (!any || l > top) top = l;
        any = true;
      }
    }
  for (int i = 0; i < 16; i++)
    for (int j = 0; j < 16; j++) z[i][j] = {0, 0};
  if (!any) {
    *ze = 0;
    return;
  }
  int sz = top - 17;
  for (int i = 0; i < u; i++)
    for (int j = i; j < u; j++) {
      cplx c = at(base_x, KT_MODEL_A_INDEX(i, j));
      int sh = sz - d[i] - d[j];
      z[i][j] = {sat(rnd(c.re, sh), 18), sat(rnd(c.im, sh), 18)};
      z[j][i] = {z[i][j].re, -z[i][j].im};
    }
  *ze = base_exp + sz + 2 * (base_exp_h - exp_h);
}

// reciprocal of an integer x > 0, with the value 2^(17 + nbits(x)) / x
uint64_t recip_of(uint64_t x, int *q) {
  *q = nbits(x);
  uint64_t pn = *q >= 18 ? x >> (*q - 18) : x << (18 - *q);
  return kt_model_recip(uint32_t(pn));
}

// diagonal initializer of approximate mode
void diagonal_initial(int u, int initializer, int alpha, const int32_t *a, const int32_t *layer_exp, cplx z[16][16],
                      int *ze) {
  const uint64_t cap = (uint64_t(1) << 50) - 1;
  uint64_t big_s[16], ra[16];
  int qa[16];
  wide_t c[16];
  int v[16];
  for (int i = 0; i < 16; i++)
    for (int j = 0; j < 16; j++) z[i][j] = {0, 0};

  // weighted row sums and diagonal reciprocals
  for (int i = 0; i < u; i++) {
    uint64_t sum = 0;
    for (int j = 0; j < u; j++) {
      cplx e = i == j ? cplx{a[KT_MODEL_A_INDEX(i, i)], 0} : upper_at(a, i, j);
      uint64_t sq = uint64_t(e.re * e.re) + uint64_t(e.im * e.im);
      int h = 2 * (layer_exp[j] - layer_exp[i]) - 10;
      uint64_t t;
      if (h >= 0)
        t = (sq && (h >= 50 || (sq << h) >> h != sq || (sq << h) > cap)) ? cap : std::min(sq << h, cap);
      else
        t = -h >= 64 ? 0 : sq >> -h;
      sum = std::min(sum + t, cap);
    }
    big_s[i] = sum;
    uint64_t diag = uint64_t(std::max<int64_t>(a[KT_MODEL_A_INDEX(i, i)], 32768));
    ra[i] = recip_of(diag, &qa[i]);
  }

  // entry i has the value c_i 2^v_i
  if (initializer) {
    for (int i = 0; i < u; i++) {
      int qs;
      uint64_t gs = recip_of(big_s[i], &qs);
      c[i] = wide_t(std::max<int64_t>(a[KT_MODEL_A_INDEX(i, i)], 32768)) * gs;
      v[i] = -10 - qs;
    }
  } else if (alpha == 0) {
    wide_t f = 0;
    for (int i = 0; i < u; i++) {
      wide_t ui = rnd(wide_t(ra[i]) * ra[i], 18);
      f += wide_t(big_s[i]) * ui * (wide_t(1) << (2 * (17 - qa[i])));
    }
    int qf = 0;
    for (wide_t rest = f; rest > 0; rest >>= 1) qf++;
    wide_t pn = qf >= 18 ? f >> (qf - 18) : f << (18 - qf);
    uint64_t gf = kt_model_recip(uint32_t(pn));
    for (int i = 0; i < u; i++) {
      c[i] = wide_t(u) * gf * ra[i];
      v[i] = 23 - qf - qa[i];
    }
  } else {
    for (int i = 0; i < u; i++) {
      c[i] = wide_t(alpha) * ra[i];
      v[i] = -14 - qa[i];
    }
  }

  int top = 0;
  for (int i = 0; i < u; i++) {
    int bits = 0;
    for (wide_t rest = c[i]; rest > 0; rest >>= 1) bits++;
    if (i == 0 || bits + v[i] > top) top = bits + v[i];
  }
  int sz = top - 17;
  for (int i = 0; i < u; i++) z[i][i] = {int64_t(std::min(rnd(c[i], sz - v[i]), wide_t(131071))), 0};
  *ze = sz;
}

}  // namespace

int32_t kt_model_step(int32_t layers, int32_t mode, int32_t terms, int32_t initializer, int32_t alpha, int32_t tau,
                      const int32_t *a, const int32_t *layer_exp, int32_t exp_h, const int32_t *base_x,
                      int32_t base_inv_exp, const int32_t *base_layer_exp, int32_t base_exp_h, int32_t *x,
                      int32_t *inv_exp, uint32_t *b2, uint64_t *norm) {
  return kt_model_step_rounding(layers, mode, terms, initializer, alpha, tau, a, layer_exp, exp_h, base_x,
                                base_inv_exp, base_layer_exp, base_exp_h, x, inv_exp, b2, norm, nullptr);
}

int32_t kt_model_step_rounding(int32_t layers, int32_t mode, int32_t terms, int32_t initializer, int32_t alpha,
                               int32_t tau, const int32_t *a, const int32_t *layer_exp, int32_t exp_h,
                               const int32_t *base_x, int32_t base_inv_exp, const int32_t *base_layer_exp,
                               int32_t base_exp_h, int32_t *x, int32_t *inv_exp, uint32_t *b2, uint64_t *norm,
                               kt_model_step_rounding_t *rounding) {
  const int u = layers;
  if (rounding) std::memset(rounding, 0, sizeof(*rounding));
  const int k_terms = mode == 1 ? 1 : terms;
  cplx z[16][16], r[16][16] = {};
  int ze;
  std::memset(x, 0, sizeof(int32_t) * KT_MODEL_A_WORDS);
  *inv_exp = 0;
  *b2 = 0;
  *norm = uint64_t(1) << 32;

  if (mode == 1)
    base_initial(u, base_x, base_inv_exp, layer_exp, base_layer_exp, exp_h, base_exp_h, z, &ze);
  else
    diagonal_initial(u, initializer, alpha & 0xFFFF, a, layer_exp, z, &ze);

  // residual
  const int64_t one = 131072, limit = one - 1;
  bool range_ok = true;
  for (int i = 0; i < u; i++)
    for (int j = 0; j < u; j++) {
      wide_t t_re = 0, t_im = 0;
      for (int k = 0; k < u; k++) {
        cplx p = cmul(z[i][k], upper_at(a, k, j));
        t_re += p.re;
        t_im += p.im;
      }
      wide_t re = (i == j ? one : 0) - rnd(t_re, -ze), im = -rnd(t_im, -ze);
      if (re > limit || re < -limit || im > limit || im < -limit) range_ok = false;
      else r[i][j] = {int64_t(re), int64_t(im)};
    }
  if (!range_ok) return 0;

  // weighted norm
  const uint64_t full = uint64_t(1) << 32;
  uint64_t sum = 0;
  for (int i = 0; i < u; i++)
    for (int j = 0; j < u; j++) {
      uint64_t sq = uint64_t(r[i][j].re * r[i][j].re) + uint64_t(r[i][j].im * r[i][j].im);
      int h = 2 * (layer_exp[j] - layer_exp[i]) - 2;
      uint64_t t;
      if (h >= 0)
        t = (sq && (h >= 32 || (sq << h) >> h != sq || (sq << h) > full)) ? full : std::min(sq << h, full);
      else
        t = -h >= 64 ? (sq ? 1 : 0) : (sq + (uint64_t(1) << -h) - 1) >> -h;
      sum = std::min(sum + t, full);
    }
  *norm = sum;
  if (sum >= full) return 0;

  // test
  uint64_t v = sum;
  for (int k = 1; k <= k_terms; k++) v = uint64_t((wide_t(v) * sum + (wide_t(full) - 1)) >> 32);
  *b2 = uint32_t(v);
  uint64_t tau2 = uint64_t(tau & 0xFFFF) * uint64_t(tau & 0xFFFF);
  if (v > tau2) return 0;

  // Neumann terms
  cplx w[16][16];
  for (int i = 0; i < 16; i++)
    for (int j = 0; j < 16; j++) w[i][j] = z[i][j];
  int we = ze;
  if (rounding) {
    rounding->terms = k_terms;
    rounding->residual_rounded = ze < 0;
  }
  for (int k = 1; k <= k_terms; k++) {
    // exact Z + R' W^(k-1) over the full matrix, against which the rounded and mirrored W^k is held
    double exact_re[16][16] = {}, exact_im[16][16] = {};
    if (rounding)
      for (int i = 0; i < u; i++)
        for (int j = 0; j < u; j++) {
          double re = std::ldexp(double(z[i][j].re), ze), im = std::ldexp(double(z[i][j].im), ze);
          for (int l = 0; l < u; l++) {
            cplx p = cmul(r[i][l], w[l][j]);
            re += std::ldexp(double(p.re), we - 17);
            im += std::ldexp(double(p.im), we - 17);
          }
          exact_re[i][j] = re;
          exact_im[i][j] = im;
        }

    wide_t p_re[16][16] = {}, p_im[16][16] = {};
    int top = 0;
    for (int i = 0; i < u; i++)
      for (int j = i; j < u; j++) {
        p_re[i][j] = rnd(z[i][j].re, we - ze - 17);
        p_im[i][j] = rnd(z[i][j].im, we - ze - 17);
        for (int l = 0; l < u; l++) {
          cplx wl = l <= j ? w[l][j] : cplx{w[j][l].re, -w[j][l].im};
          cplx p = cmul(r[i][l], wl);
          p_re[i][j] += p.re;
          p_im[i][j] += p.im;
        }
        top = std::max({top, nbits(fold(int64_t(p_re[i][j]))), nbits(fold(int64_t(p_im[i][j])))});
      }
    bool all_zero = true;
    for (int i = 0; i < u; i++)
      for (int j = i; j < u; j++) all_zero &= p_re[i][j] == 0 && p_im[i][j] == 0;
    if (all_zero) return 0;
    int sh = top - 17;
    for (int i = 0; i < u; i++)
      for (int j = i; j < u; j++) {
        w[i][j] = {sat(rnd(p_re[i][j], sh), 18), i == j ? 0 : sat(rnd(p_im[i][j], sh), 18)};
        w[j][i] = {w[i][j].re, -w[i][j].im};
      }
    we = we - 17 + sh;
    if (rounding)
      for (int i = 0; i < u; i++)
        for (int j = 0; j < u; j++) {
          double *g = rounding->g[k - 1] + KT_MODEL_A_INDEX(i, j);
          g[0] = std::ldexp(double(w[i][j].re), we) - exact_re[i][j];
          g[1] = std::ldexp(double(w[i][j].im), we) - exact_im[i][j];
        }
    if (we < ze - 20) return 0;
  }
  if (we < -128 || we > 127) return 0;

  // result
  for (int i = 0; i < u; i++)
    for (int j = 0; j < u; j++) put(x, KT_MODEL_A_INDEX(i, j), w[i][j].re, w[i][j].im);
  *inv_exp = we;
  return 1;
}

void kt_model_step_quant(int32_t layers, const int32_t *layer_exp, uint32_t b2,
                         const kt_model_step_rounding_t *rounding, const int32_t *mf, int32_t symbol,
                         int32_t mf_exp, int32_t exp_h, int32_t exp_y, double *delta, double *q0) {
  const int u = layers, k_terms = rounding->terms;
  double b = std::sqrt(b2 / 4294967296.0), b1 = std::pow(b, 1.0 / (k_terms + 1));

  // residual rounding, weighted as in R = E R' E^-1
  double weight = 0;
  for (int i = 0; i < u; i++)
    for (int j = 0; j < u; j++) weight += std::ldexp(1.0, 2 * (layer_exp[j] - layer_exp[i]));
  double sum_powers = 0;
  for (int k = 0; k <= k_terms; k++) sum_powers += std::pow(b1, k);
  *delta = rounding->residual_rounded ? sum_powers * std::ldexp(std::sqrt(weight), -17) / std::sqrt(2.0) : 0.0;

  // iterates, applied to Y_t and carried through R^(K-k)
  double total = std::sqrt(u / 2.0);
  for (int k = 1; k <= k_terms; k++) {
    double norm2 = 0;
    for (int i = 0; i < u; i++) {
      double re = 0, im = 0;
      for (int j = 0; j < u; j++) {
        const double *g = rounding->g[k - 1] + KT_MODEL_A_INDEX(i, j);
        double yr = mf[KT_MODEL_MF_INDEX(symbol, j)], yi = mf[KT_MODEL_MF_INDEX(symbol, j) + 1];
        re += g[0] * yr - g[1] * yi;
        im += g[0] * yi + g[1] * yr;
      }
      norm2 += (re * re + im * im) * std::ldexp(1.0, -2 * layer_exp[i]);
    }
    total += std::pow(b1, k_terms - k) * std::sqrt(norm2) * std::ldexp(1.0, mf_exp + exp_h - exp_y + 12);
  }
  *q0 = total;
}

double kt_model_step_limit(double b, double delta, double q0, double own, double exact) {
  double beta = b + delta, limit = beta * exact + q0;
  if (beta < 1) limit = std::min(limit, (beta * own + q0) / (1 - beta));
  return limit;
}

uint32_t kt_model_fault_entry(int32_t layers, int32_t clip_channel, int32_t clip_sample, int32_t zero_column,
                              int32_t loaded, int32_t failed) {
  uint32_t all = (1u << layers) - 1;
  uint32_t flagged = uint32_t(zero_column) & all;
  if (clip_channel || loaded || failed || (clip_sample & 0xFFF) == 0xFFF) flagged = all;
  uint32_t entry = flagged;
  if (clip_sample & 0xFFF) entry |= KT_MODEL_FAULT_CLIP_SAMPLE;
  if (clip_channel) entry |= KT_MODEL_FAULT_CLIP_CHANNEL;
  if (zero_column & all) entry |= KT_MODEL_FAULT_ZERO_COLUMN;
  if (loaded) entry |= KT_MODEL_FAULT_LOADED;
  if (failed) entry |= KT_MODEL_FAULT_FAILED;
  return entry;
}

// LLR DEMAPPER
void kt_model_llr(int32_t x_i, int32_t x_q, int32_t mu16, int32_t scale, int32_t shift, int32_t modulation,
                  int32_t erase, int32_t *llr) {
  int code = modulation & 3;
  int m = kLevelBits[code];
  for (int j = 0; j < KT_MODEL_MAX_QM; j++) llr[j] = 0;
  if (erase) return;

  int64_t u = 256 * int64_t(mu16);
  for (int dim = 0; dim < 2; dim++) {
    int64_t kx = kKq[code] * int64_t(dim ? x_q : x_i);
    for (int c = 0; c < m; c++) {
      bool found[2] = {false, false};
      int64_t best_level[2] = {0, 0};
      int64_t best_dist[2] = {0, 0};
      for (int bits = 0; bits < 1 << m; bits++) {
        int side = bits >> c & 1;
        int64_t a = level(m, bits);
        int64_t dist = kx - u * a;
        if (dist < 0) dist = -dist;
        if (!found[side] || dist < best_dist[side] || (dist == best_dist[side] && a < best_level[side])) {
          found[side] = true;
          best_level[side] = a;
          best_dist[side] = dist;
        }
      }
      int64_t a0 = best_level[0], a1 = best_level[1];
      wide_t v = 2 * wide_t(kx) - wide_t(u) * (a0 + a1);
      llr[2 * c + dim] = int32_t(sat(rnd(wide_t(a0 - a1) * v * scale, shift), 8));
    }
  }
}

}  // extern "C"
