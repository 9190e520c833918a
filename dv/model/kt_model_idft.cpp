#include "kt_model.h"

#include <algorithm>
#include <cmath>
#include <vector>

namespace {

typedef __int128 wide_t;

// ROUNDING
wide_t floor_shift(wide_t x, int s) { return x >= 0 ? x >> s : -((-x + (wide_t(1) << s) - 1) >> s); }

wide_t rnd(wide_t x, int s) {
  if (s <= 0) return x * (wide_t(1) << -s);
  return floor_shift(x + (wide_t(1) << (s - 1)), s);
}

// half to even: bit s of x decides the tie
wide_t rne(wide_t x, int s) {
  wide_t odd = floor_shift(x, s) & 1;
  return floor_shift(x + (wide_t(1) << (s - 1)) - 1 + odd, s);
}

int64_t sat16(wide_t x) {
  if (x > 32767) return 32767;
  if (x < -32767) return -32767;
  return int64_t(x);
}

uint64_t fold(int64_t x) { return x >= 0 ? uint64_t(x) : uint64_t(-x - 1); }

int nbits(uint64_t x) {
  int n = 0;
  for (; x; x >>= 1) n++;
  return n;
}

bool fits(wide_t x, int width) { return x >= -(wide_t(1) << (width - 1)) && x < (wide_t(1) << (width - 1)); }

int64_t round_real(long double v) { return int64_t(std::floor(v + 0.5L)); }

const long double kPi = 3.141592653589793238462643383279502884L;

// WIDTHS
const int kFrac = 19;        // twiddles and butterfly roots, Q1.19
const int kValueBits = 23;   // I and Q of a buffer value
const int kStoreBits = 21;   // stored I and Q of a value at the fine scale
const int kAccBits = 46;     // butterfly sums
const int kShiftCap = 40;    // products V N stay below 2^39
const long double kUnit = 524288.0L;

struct cplx {
  int64_t re, im;
};

// TABLES
struct idft_tables_t {
  cplx quarter[256];
  cplx fine[1024];
  cplx root[11][10];  // c(r, e) for r = 1 to 10
  idft_tables_t() {
    for (int k = 0; k < 256; k++)
      quarter[k] = {round_real(kUnit * std::cos(2 * kPi * k / 1024)), round_real(kUnit * std::sin(2 * kPi * k / 1024))};
    for (int f = 0; f < 1024; f++)
      fine[f] = {round_real(kUnit * std::cos(2 * kPi * f / 1048576)),
                 round_real(kUnit * std::sin(2 * kPi * f / 1048576))};
    for (int r = 1; r <= 10; r++)
      for (int e = 0; e < r; e++)
        root[r][e] = {round_real(kUnit * std::cos(2 * kPi * e / r)), round_real(kUnit * std::sin(2 * kPi * e / r))};
  }
};

const idft_tables_t &idft_tables() {
  static const idft_tables_t t;
  return t;
}

// smallest g with r sqrt(2) <= 2^g, except radix 1, which passes its input through
int butterfly_gain(int r) {
  if (r == 1) return 0;
  int g = 0;
  while ((long double)(r) * std::sqrt(2.0L) > std::ldexp(1.0L, g)) g++;
  return g;
}

cplx twiddle(uint32_t phase) {
  const idft_tables_t &t = idft_tables();
  uint32_t index = uint32_t(((uint64_t(phase) + 2048) >> 12) & 0xFFFFF);
  cplx coarse = t.quarter[(index >> 10) & 255];
  for (uint32_t turn = 0; turn < index >> 18; turn++) coarse = {-coarse.im, coarse.re};
  cplx fine = t.fine[index & 1023];
  wide_t re = wide_t(coarse.re) * fine.re - wide_t(coarse.im) * fine.im;
  wide_t im = wide_t(coarse.re) * fine.im + wide_t(coarse.im) * fine.re;
  return {int64_t(rnd(re, kFrac)), int64_t(rnd(im, kFrac))};
}

bool supported(int32_t rb_count) {
  if (rb_count < 1 || rb_count > 270) return false;
  int32_t rest = rb_count;
  for (int32_t prime : {2, 3, 5})
    while (rest % prime == 0) rest /= prime;
  return rest == 1;
}

}  // namespace

extern "C" {

int32_t kt_model_idft_radices(int32_t rb_count, int32_t *radix) {
  if (!supported(rb_count)) return -1;
  int32_t rest = KT_MODEL_SC_PER_RB * rb_count;
  int stages = 0;
  for (int s = 0; s < KT_MODEL_IDFT_STAGES; s++) {
    radix[s] = 1;
    for (int32_t candidate : {10, 9, 8, 6, 5, 4, 3, 2})
      if (rest % candidate == 0) {
        radix[s] = candidate;
        rest /= candidate;
        stages = s + 1;
        break;
      }
  }
  return rest == 1 ? stages : -1;
}

void kt_model_idft_twiddle(uint32_t phase, int32_t *re, int32_t *im) {
  cplx w = twiddle(phase);
  *re = int32_t(w.re);
  *im = int32_t(w.im);
}

int32_t kt_model_idft(int32_t rb_count, const int32_t *in, int32_t *out, kt_model_idft_info_t *info) {
  kt_model_idft_info_t local;
  kt_model_idft_info_t &inf = info ? *info : local;
  inf = kt_model_idft_info_t();
  if (kt_model_idft_radices(rb_count, inf.radix) < 0) return -1;

  const idft_tables_t &tables = idft_tables();
  const int32_t points = KT_MODEL_SC_PER_RB * rb_count;
  std::vector<cplx> buffer(points), next(points);
  for (int32_t k = 0; k < points; k++) buffer[k] = {in[2 * k], in[2 * k + 1]};
  int32_t exponent = 0;
  int32_t span = 1;  // L_s
  inf.frame_exp[0] = 0;

  for (int s = 0; s < KT_MODEL_IDFT_STAGES; s++) {
    const int32_t r = inf.radix[s];
    const int32_t stride = points / (span * r);  // S_s
    const int gain = butterfly_gain(r);

    // headroom
    uint64_t bits = 0;
    for (const cplx &v : buffer) bits |= fold(v.re) | fold(v.im);
    const int headroom = bits ? kValueBits - 1 - nbits(bits) : 0;
    inf.headroom[s] = headroom;

    // twiddle step of this stage, round(2^32 / (L_s r))
    const uint64_t step = ((uint64_t(1) << 33) + uint64_t(span) * r) / (2 * uint64_t(span) * r);

    for (int32_t row = 0; row < span; row++)
      for (int32_t j = 0; j < stride; j++) {
        cplx z[10];
        for (int p = 0; p < r; p++) {
          cplx v = buffer[j + stride * p + r * stride * row];
          wide_t a_re = wide_t(v.re) << headroom, a_im = wide_t(v.im) << headroom;
          if (!fits(a_re, kValueBits) || !fits(a_im, kValueBits)) inf.range_errors++;
          cplx w = twiddle(uint32_t((uint64_t(row) * p * step) & 0xFFFFFFFFu));
          wide_t z_re = rnd(a_re * w.re - a_im * w.im, kFrac);
          wide_t z_im = rnd(a_re * w.im + a_im * w.re, kFrac);
          if (!fits(z_re, kValueBits + 1) || !fits(z_im, kValueBits + 1)) inf.range_errors++;
          z[p] = {int64_t(z_re), int64_t(z_im)};
        }

        for (int q = 0; q < r; q++) {
          wide_t sum_re = 0, sum_im = 0;
          for (int p = 0; p < r; p++) {
            cplx c = tables.root[r][(q * p) % r];
            sum_re += wide_t(z[p].re) * c.re - wide_t(z[p].im) * c.im;
            sum_im += wide_t(z[p].re) * c.im + wide_t(z[p].im) * c.re;
          }
          if (!fits(sum_re, kAccBits) || !fits(sum_im, kAccBits)) inf.range_errors++;
          wide_t x_re = rne(sum_re, kFrac + gain), x_im = rne(sum_im, kFrac + gain);
          // coarse scale, where the fine value does not fit the stored width
          if (!fits(x_re, kStoreBits) || !fits(x_im, kStoreBits)) {
            const int coarse = kValueBits - kStoreBits;
            x_re = rne(sum_re, kFrac + gain + coarse) * (wide_t(1) << coarse);
            x_im = rne(sum_im, kFrac + gain + coarse) * (wide_t(1) << coarse);
          }
          if (!fits(x_re, kValueBits) || !fits(x_im, kValueBits)) inf.range_errors++;
          if (r > 1) {
            int64_t peak = std::max(x_re >= 0 ? int64_t(x_re) : -int64_t(x_re), x_im >= 0 ? int64_t(x_im) : -int64_t(x_im));
            if (peak > inf.peak_butterfly) inf.peak_butterfly = int32_t(peak);
          }
          next[j + stride * row + (points / r) * q] = {int64_t(x_re), int64_t(x_im)};
        }
      }

    buffer.swap(next);
    exponent += gain - headroom;
    inf.frame_exp[s + 1] = exponent;
    span *= r;
  }

  // normalization by 1/sqrt(M)
  int t = 0;
  while ((int64_t(1) << (2 * t)) < points) t++;
  const int64_t norm = round_real(std::ldexp(1.0L, 16 + t) / std::sqrt((long double)(points)));
  const int shift = 16 + t - exponent;
  inf.norm = int32_t(norm);
  inf.shift = shift;
  for (int32_t n = 0; n < points; n++) {
    out[2 * n] = int32_t(sat16(rnd(wide_t(buffer[n].re) * norm, std::min(shift, kShiftCap))));
    out[2 * n + 1] = int32_t(sat16(rnd(wide_t(buffer[n].im) * norm, std::min(shift, kShiftCap))));
  }
  return 0;
}

}  // extern "C"
