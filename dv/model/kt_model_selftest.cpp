#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "kt_model.h"
#include "kt_model_dfts.h"

namespace {

typedef std::complex<double> cd;

long checks = 0, failures = 0;

void check(bool ok, const char *format, ...) {
  checks++;
  if (ok) return;
  failures++;
  if (failures > 40) return;
  va_list args;
  va_start(args, format);
  std::printf("FAIL ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

std::mt19937_64 rng(20240611);

double gauss() {
  static std::normal_distribution<double> dist(0.0, 1.0);
  return dist(rng);
}

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

// REFERENCE LINEAR ALGEBRA
// Inverse by Gauss-Jordan elimination with partial pivoting.
std::vector<cd> invert(std::vector<cd> m, int n) {
  std::vector<cd> inv(n * n, 0.0);
  for (int i = 0; i < n; i++) inv[i * n + i] = 1.0;
  for (int col = 0; col < n; col++) {
    int pivot = col;
    for (int r = col + 1; r < n; r++)
      if (std::abs(m[r * n + col]) > std::abs(m[pivot * n + col])) pivot = r;
    for (int c = 0; c < n; c++) {
      std::swap(m[col * n + c], m[pivot * n + c]);
      std::swap(inv[col * n + c], inv[pivot * n + c]);
    }
    cd scale = 1.0 / m[col * n + col];
    for (int c = 0; c < n; c++) {
      m[col * n + c] *= scale;
      inv[col * n + c] *= scale;
    }
    for (int r = 0; r < n; r++) {
      if (r == col) continue;
      cd factor = m[r * n + col];
      for (int c = 0; c < n; c++) {
        m[r * n + c] -= factor * m[col * n + c];
        inv[r * n + c] -= factor * inv[col * n + c];
      }
    }
  }
  return inv;
}

double frobenius(const std::vector<cd> &m) {
  double sum = 0;
  for (const cd &v : m) sum += std::norm(v);
  return std::sqrt(sum);
}

// 3GPP TS 38.211 sec. 5.1 mapping, written out per modulation
cd nr_symbol(int code, const int *b) {
  auto s = [&](int j) { return 1.0 - 2.0 * b[j]; };
  switch (code) {
    case 0:
      return cd(s(0), s(1)) / std::sqrt(2.0);
    case 1:
      return cd(s(0) * (2 - s(2)), s(1) * (2 - s(3))) / std::sqrt(10.0);
    case 2:
      return cd(s(0) * (4 - s(2) * (2 - s(4))), s(1) * (4 - s(3) * (2 - s(5)))) / std::sqrt(42.0);
    default:
      return cd(s(0) * (8 - s(2) * (4 - s(4) * (2 - s(6)))), s(1) * (8 - s(3) * (4 - s(5) * (2 - s(7))))) /
             std::sqrt(170.0);
  }
}

// all PAM levels of one dimension, value a/K, with the bits of that dimension
void pam_levels(int code, std::vector<std::pair<double, int>> &levels) {
  int m = code + 1;
  levels.clear();
  for (int pattern = 0; pattern < 1 << (2 * m); pattern++) {
    int bits[8] = {};
    for (int j = 0; j < 2 * m; j++) bits[j] = pattern >> j & 1;
    if (pattern & 0xAA) continue;  // Q bits zero, I level only
    int dim_bits = 0;
    for (int c = 0; c < m; c++) dim_bits |= bits[2 * c] << c;
    levels.push_back({nr_symbol(code, bits).real(), dim_bits});
  }
}

// RSQRT AND RECIP
void test_primitives() {
  // Table relative errors bound the Newton step: rsqrt leaves 1.5 e^2 + 0.5 e^3, recip leaves e^2.
  double rs_table = 0, rc_table = 0;
  for (int i = 32; i < 128; i++) {
    double entry = std::floor(131072.0 / std::sqrt((i + 0.5) / 128.0) + 0.5);
    double tie = std::fabs(131072.0 / std::sqrt((i + 0.5) / 128.0) - std::floor(131072.0 / std::sqrt((i + 0.5) / 128.0)) - 0.5);
    check(tie > 1e-6, "rsqrt table entry %d is within 1e-6 of a rounding tie", i);
    for (double xv : {i / 128.0, (i + 1) / 128.0})
      rs_table = std::max(rs_table, std::fabs(entry / 131072.0 * std::sqrt(xv) - 1.0));
  }
  for (int i = 0; i < 128; i++) {
    double entry = std::floor(262144.0 / (1 + (i + 0.5) / 128.0) + 0.5);
    for (double xv : {1 + i / 128.0, 1 + (i + 1) / 128.0}) rc_table = std::max(rc_table, std::fabs(entry / 262144.0 * xv - 1.0));
  }
  double rs_bound = 1.5 * rs_table * rs_table + 0.5 * rs_table * rs_table * rs_table;
  double rc_bound = rc_table * rc_table;

  double rs_worst = 0, rc_worst = 0;
  int rs_bad = 0, rc_bad = 0;
  for (uint32_t x = 1u << 16; x < 1u << 18; x++) {
    double exact = 131072.0 / std::sqrt(x / 262144.0);
    double got = kt_model_rsqrt(x);
    double target = std::min(exact, 262143.0);
    double error = std::fabs(got - target);
    rs_worst = std::max(rs_worst, error / exact);
    if (error > rs_bound * exact + 4) rs_bad++;
  }
  for (uint32_t x = 1u << 17; x < 1u << 18; x++) {
    double exact = 262144.0 * 131072.0 / x;
    double got = kt_model_recip(x);
    double error = std::fabs(got - std::min(exact, 262143.0));
    rc_worst = std::max(rc_worst, error / exact);
    if (error > rc_bound * exact + 4) rc_bad++;
  }
  std::printf("rsqrt: worst relative error %.3g, bound %.3g + 4 LSB, %d inputs outside\n", rs_worst, rs_bound, rs_bad);
  std::printf("recip: worst relative error %.3g, bound %.3g + 4 LSB, %d inputs outside\n", rc_worst, rc_bound, rc_bad);
  check(rs_bad == 0, "rsqrt outside its error bound for %d inputs", rs_bad);
  check(rc_bad == 0, "recip outside its error bound for %d inputs", rc_bad);
}

// SUBCARRIER HELPERS
struct subcarrier_t {
  int b, u;
  std::vector<int32_t> h, y;
};

void random_subcarrier(subcarrier_t &sc, int b, int u, double sigma) {
  sc.b = b;
  sc.u = u;
  sc.h.assign(KT_MODEL_H_WORDS, 0);
  sc.y.assign(KT_MODEL_Y_WORDS, 0);
  for (int l = 0; l < u; l++)
    for (int a = 0; a < b; a++)
      for (int c = 0; c < 2; c++) sc.h[KT_MODEL_H_INDEX(l, a) + c] = int32_t(std::lround(sigma * gauss()));
  for (int t = 0; t < 12; t++)
    for (int a = 0; a < b; a++)
      for (int c = 0; c < 2; c++) sc.y[KT_MODEL_Y_INDEX(t, a) + c] = int32_t(std::lround(sigma * gauss()));
}

void encode_noise(double n0, int32_t &mant, int32_t &exp) {
  if (n0 <= 0) {
    mant = exp = 0;
    return;
  }
  exp = int32_t(std::floor(std::log2(n0))) - 15;
  mant = int32_t(std::lround(n0 / std::ldexp(1.0, exp)));
  if (mant >= 65536) {
    mant >>= 1;
    exp++;
  }
}

// CHOLESKY INVERSE AGAINST GAUSSIAN ELIMINATION
void test_chol() {
  int cases = 0, worst_u = 0;
  double worst = 0;
  for (int n = 0; n < 400; n++) {
    int b = 16 << uniform(0, 2);
    int u = uniform(1, std::min(16, b / 2));
    subcarrier_t sc;
    random_subcarrier(sc, b, u, std::ldexp(1.0, uniform(4, 12)));
    int32_t eh, ey, cc, cs, zc, mant, exp, f, xe, loaded, failed;
    std::vector<int32_t> hs(KT_MODEL_H_WORDS), ys(KT_MODEL_Y_WORDS), a(KT_MODEL_A_WORDS), mf(KT_MODEL_MF_WORDS),
        x(KT_MODEL_A_WORDS);
    int32_t le[16], noise[16], noise_shift[16];
    kt_model_ingress(b, u, sc.h.data(), sc.y.data(), &eh, &ey, &cc, &cs, &zc, hs.data(), ys.data());
    if (cc || zc) continue;
    encode_noise(std::ldexp(1.0, uniform(0, 20)), mant, exp);
    kt_model_gram(b, u, hs.data(), ys.data(), eh, zc, mant, exp, a.data(), mf.data(), le, noise, noise_shift, &f);
    kt_model_chol(u, a.data(), x.data(), &xe, &loaded, &failed);

    std::vector<cd> av(u * u), xv(u * u);
    for (int i = 0; i < u; i++)
      for (int j = i; j < u; j++) {
        cd v(a[KT_MODEL_A_INDEX(i, j)] / 131072.0, a[KT_MODEL_A_INDEX(i, j) + 1] / 131072.0);
        av[i * u + j] = v;
        av[j * u + i] = std::conj(v);
      }
    for (int i = 0; i < u; i++)
      for (int j = 0; j < u; j++)
        xv[i * u + j] = cd(x[KT_MODEL_A_INDEX(i, j)], x[KT_MODEL_A_INDEX(i, j) + 1]) * std::ldexp(1.0, xe);
    std::vector<cd> inv = invert(av, u);
    double cond = frobenius(av) * frobenius(inv);
    std::vector<cd> diff(u * u);
    for (int i = 0; i < u * u; i++) diff[i] = xv[i] - inv[i];
    double rel = frobenius(diff) / frobenius(inv);
    check(!loaded && !failed, "chol case %d (B %d, U %d): loaded %d failed %d", n, b, u, loaded, failed);
    // The fixed-point factor holds 17 fraction bits, so the error grows as cond 2^-17 times a small factor.
    check(rel <= cond * std::ldexp(1.0, -12), "chol case %d (B %d, U %d): relative error %.3g, cond %.3g", n, b, u,
          rel, cond);
    for (int i = 0; i < u; i++)
      for (int j = 0; j < u; j++)
        check(x[KT_MODEL_A_INDEX(i, j)] == x[KT_MODEL_A_INDEX(j, i)] &&
                  x[KT_MODEL_A_INDEX(i, j) + 1] == -x[KT_MODEL_A_INDEX(j, i) + 1],
              "chol case %d: X not Hermitian at (%d, %d)", n, i, j);
    if (rel > worst) {
      worst = rel;
      worst_u = u;
    }
    cases++;
  }
  std::printf("chol: %d random cases, worst relative error %.3g (U %d)\n", cases, worst, worst_u);
  check(cases > 300, "chol: only %d usable random cases", cases);

  // two identical layers without noise need loading
  {
    subcarrier_t sc;
    random_subcarrier(sc, 32, 2, 3000);
    for (int a = 0; a < 32; a++)
      for (int c = 0; c < 2; c++) sc.h[KT_MODEL_H_INDEX(1, a) + c] = sc.h[KT_MODEL_H_INDEX(0, a) + c];
    int32_t eh, ey, cc, cs, zc, f, xe, loaded, failed, le[16], noise[16], noise_shift[16];
    std::vector<int32_t> hs(KT_MODEL_H_WORDS), ys(KT_MODEL_Y_WORDS), a(KT_MODEL_A_WORDS), mf(KT_MODEL_MF_WORDS),
        x(KT_MODEL_A_WORDS);
    kt_model_ingress(32, 2, sc.h.data(), sc.y.data(), &eh, &ey, &cc, &cs, &zc, hs.data(), ys.data());
    kt_model_gram(32, 2, hs.data(), ys.data(), eh, zc, 0, 0, a.data(), mf.data(), le, noise, noise_shift, &f);
    kt_model_chol(2, a.data(), x.data(), &xe, &loaded, &failed);
    check(loaded == 1 && failed == 0, "identical layers: loaded %d failed %d, expected 1 0", loaded, failed);
    std::vector<cd> av(4);
    for (int i = 0; i < 2; i++)
      for (int j = i; j < 2; j++) {
        cd v(a[KT_MODEL_A_INDEX(i, j)] / 131072.0, a[KT_MODEL_A_INDEX(i, j) + 1] / 131072.0);
        av[i * 2 + j] = v + (i == j ? std::ldexp(1.0, -8) : 0.0);
        av[j * 2 + i] = std::conj(av[i * 2 + j]);
      }
    std::vector<cd> inv = invert(av, 2), diff(4);
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++)
        diff[i * 2 + j] = cd(x[KT_MODEL_A_INDEX(i, j)], x[KT_MODEL_A_INDEX(i, j) + 1]) * std::ldexp(1.0, xe) - inv[i * 2 + j];
    double rel = frobenius(diff) / frobenius(inv);
    double cond = frobenius(av) * frobenius(inv);
    check(rel <= cond * std::ldexp(1.0, -12), "identical layers: loaded inverse relative error %.3g, cond %.3g", rel, cond);
  }

  // pivot threshold: d = 31 needs loading and d = 32 does not
  for (int pivot : {31, 32}) {
    std::vector<int32_t> a(KT_MODEL_A_WORDS, 0), x(KT_MODEL_A_WORDS);
    a[KT_MODEL_A_INDEX(0, 0)] = pivot;
    int32_t xe, loaded, failed;
    kt_model_chol(1, a.data(), x.data(), &xe, &loaded, &failed);
    double want = 1.0 / ((pivot + (pivot < 32 ? 512 : 0)) / 131072.0);
    double got = x[0] * std::ldexp(1.0, xe);
    check(loaded == (pivot < 32) && !failed && std::fabs(got / want - 1) < 1e-3,
          "pivot %d: loaded %d failed %d, inverse %.6g for %.6g", pivot, loaded, failed, got, want);
  }

  // L^-1 range: A'00 = 2^-8 and A'11 = 1/2 with the second pivot at 2^-10 give |M10| near 362,
  // beyond the 2^8 limit; the second pivot at 2^-8 gives |M10| near 181, inside it.
  for (double d1 : {std::ldexp(1.0, -10), std::ldexp(1.0, -8)}) {
    double a00 = std::ldexp(1.0, -8), a11 = 0.5, a01 = std::sqrt(a00 * (a11 - d1));
    double m10 = a01 / (a00 * std::sqrt(d1));
    bool over = m10 > 256;
    std::vector<int32_t> a(KT_MODEL_A_WORDS, 0), x(KT_MODEL_A_WORDS);
    a[KT_MODEL_A_INDEX(0, 0)] = int32_t(std::lround(a00 * 131072));
    a[KT_MODEL_A_INDEX(1, 1)] = int32_t(std::lround(a11 * 131072));
    a[KT_MODEL_A_INDEX(0, 1)] = int32_t(std::lround(a01 * 131072));
    int32_t xe, loaded, failed;
    kt_model_chol(2, a.data(), x.data(), &xe, &loaded, &failed);
    check(loaded == over && !failed, "M range, |M10| %.1f: loaded %d failed %d", m10, loaded, failed);
    std::vector<cd> av(4), diff(4);
    double load = over ? std::ldexp(1.0, -8) : 0;
    av[0] = a[KT_MODEL_A_INDEX(0, 0)] / 131072.0 + load;
    av[3] = a[KT_MODEL_A_INDEX(1, 1)] / 131072.0 + load;
    av[1] = av[2] = a[KT_MODEL_A_INDEX(0, 1)] / 131072.0;
    std::vector<cd> inv = invert(av, 2);
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++)
        diff[i * 2 + j] = cd(x[KT_MODEL_A_INDEX(i, j)], x[KT_MODEL_A_INDEX(i, j) + 1]) * std::ldexp(1.0, xe) - inv[i * 2 + j];
    double cond = frobenius(av) * frobenius(inv), rel = frobenius(diff) / frobenius(inv);
    check(rel <= cond * std::ldexp(1.0, -12), "M range, |M10| %.1f: relative error %.3g, cond %.3g", m10, rel, cond);
  }

  // an indefinite A' fails with and without loading
  {
    std::vector<int32_t> a(KT_MODEL_A_WORDS, 0), x(KT_MODEL_A_WORDS, 1);
    a[KT_MODEL_A_INDEX(0, 0)] = 1 << 16;
    a[KT_MODEL_A_INDEX(1, 1)] = 1 << 16;
    a[KT_MODEL_A_INDEX(0, 1)] = (1 << 17) - 1;
    int32_t xe = 5, loaded, failed;
    kt_model_chol(2, a.data(), x.data(), &xe, &loaded, &failed);
    bool zero = true;
    for (int32_t v : x) zero &= v == 0;
    check(loaded == 1 && failed == 1 && xe == 0 && zero, "indefinite A': loaded %d failed %d xe %d X zero %d", loaded,
          failed, xe, zero);
  }
}

// LLR SIGNS AND VALUES FOR NOISELESS SYMBOLS
void test_llr() {
  const int32_t scales[] = {4096, 16384, 65535};
  const double nus[] = {0.1, 0.01, 0.001};
  int bad_sign = 0, bad_value = 0, total = 0, small = 0;
  for (int code = 0; code < 4; code++) {
    int qm = 2 * (code + 1);
    for (double nu : nus)
      for (int32_t s : scales) {
        // one layer with X_00 = 2^17 (xe = -17) and n' chosen for the wanted nu
        std::vector<int32_t> x(KT_MODEL_A_WORDS, 0), mf(KT_MODEL_MF_WORDS, 0), eq(KT_MODEL_MF_WORDS);
        x[KT_MODEL_A_INDEX(0, 0)] = 1 << 17;
        int32_t le[16] = {1}, noise[16] = {}, noise_shift[16] = {-17}, mods[16] = {code};
        noise[0] = int32_t(std::lround(nu * 131072.0));
        int32_t mu16[16], g[16], ge[16], rho[16], cm[16], csh[16];
        kt_model_sme(1, x.data(), -17, 0, 0, mf.data(), le, noise, noise_shift, 0, 0, 0, mods, s, eq.data(), mu16, g, ge, rho, cm, csh);
        double nu_coded = noise[0] / 131072.0;
        double mu = mu16[0] / 65536.0, inv_nu = g[0] * std::ldexp(1.0, ge[0]);
        check(std::fabs(inv_nu * nu_coded - 1) < 1e-4, "sme: 1/nu %.6g for nu %.6g", inv_nu, nu_coded);
        check(std::fabs(mu - (1 - nu_coded)) <= 1.0 / 65536, "sme: mu %.6g for nu %.6g", mu, nu_coded);
        double rho_exact = 16 * (1 / nu_coded - 1);
        check(std::fabs(rho[0] - std::min(rho_exact, 1048575.0)) <= 1 + rho_exact * 1e-4, "sme: rho %d for nu %.6g",
              rho[0], nu_coded);

        std::vector<std::pair<double, int>> levels;
        pam_levels(code, levels);
        for (int pattern = 0; pattern < 1 << qm; pattern++) {
          int bits[8] = {};
          for (int j = 0; j < qm; j++) bits[j] = pattern >> j & 1;
          cd d = nr_symbol(code, bits);
          int32_t xi = int32_t(std::lround(4096 * mu * d.real())), xq = int32_t(std::lround(4096 * mu * d.imag()));
          int32_t llr[8];
          kt_model_llr(xi, xq, mu16[0], cm[0], csh[0], code, 0, llr);
          for (int j = 0; j < qm; j++) {
            // max-log value: s rho (min over bit 1 - min over bit 0), one dimension
            double comp = (j % 2 ? xq : xi) / 4096.0 / mu;
            double best[2] = {1e30, 1e30};
            for (auto &lv : levels) {
              int bit = lv.second >> (j / 2) & 1;
              best[bit] = std::min(best[bit], (comp - lv.first) * (comp - lv.first));
            }
            double exact = s / 4096.0 * mu * inv_nu * (best[1] - best[0]);

            // A noiseless LLR that rounds to zero carries no sign, so only the opposite sign is wrong there.
            total++;
            int want = bits[j] ? -1 : 1;
            bool sign_ok = llr[j] * want > 0 || (llr[j] == 0 && std::fabs(exact) < 0.5);
            if (!sign_ok) bad_sign++;
            if (std::fabs(exact) < 0.5) small++;
            double clamped = std::max(-127.0, std::min(127.0, exact));
            if (std::fabs(llr[j] - clamped) > 1.0) {
              bad_value++;
              if (bad_value < 5)
                std::printf("llr code %d nu %g s %d pattern %d bit %d: %d, max-log %.3f\n", code, nu, s, pattern, j,
                            llr[j], exact);
            }
          }
          int32_t erased[8];
          kt_model_llr(xi, xq, mu16[0], cm[0], csh[0], code, 1, erased);
          for (int j = 0; j < 8; j++) check(erased[j] == 0, "erased LLR %d is %d", j, erased[j]);
          for (int j = qm; j < 8; j++) check(llr[j] == 0, "LLR %d above Qm is %d", j, llr[j]);
        }
      }
  }
  std::printf("llr: %d noiseless bits (%d with |max-log| below 0.5), %d wrong signs, %d more than 1 from max-log\n",
              total, small, bad_sign, bad_value);
  check(bad_sign == 0, "llr: %d wrong or zero signs", bad_sign);
  check(small < total / 10, "llr: %d of %d bits below 0.5, too few signs tested", small, total);
  check(bad_value == 0, "llr: %d values more than 1 from the max-log value", bad_value);
}

// JOB IMAGES
struct job_spec_t {
  uint32_t cfg_extra = 0;
  int b = 16, u = 1, rbs = 1, first_rb = 0;
  int mods[16] = {};
  uint32_t waveform = 0;
  int32_t noise_mant = 0, noise_exp = 0;
  uint32_t llr_scale = 4096;
  uint32_t job_id = 0x1234;
  uint64_t ring = 0x10000, smp = 0x100000, chn = 0x400000, llr = 0x800000, fault = 0xC00000, status = 0xD00000;
  uint64_t scratch = 0xE00000;
  uint32_t smp_stride = 0, chn_stride = 0, llr_stride = 0;
  int index = 0;
};

void put32(uint8_t *p, uint32_t v) {
  for (int n = 0; n < 4; n++) p[n] = uint8_t(v >> (8 * n));
}

void write_descriptor(const job_spec_t &j) {
  uint8_t d[256] = {};
  int code = j.b == 16 ? 0 : j.b == 32 ? 1 : 2;
  uint64_t mod = 0;
  for (int l = 0; l < 16; l++) mod |= uint64_t(j.mods[l] & 15) << (4 * l);
  put32(d + 0x00, uint32_t(j.u) | uint32_t(code) << 5 | j.cfg_extra);
  put32(d + 0x04, j.job_id);
  put32(d + 0x08, uint32_t(j.first_rb) | uint32_t(j.rbs) << 16);
  put32(d + 0x0C, uint32_t(j.noise_mant & 0xFFFF) | uint32_t(j.noise_exp & 0xFF) << 16);
  put32(d + 0x14, j.llr_scale);
  put32(d + 0x18, uint32_t(mod));
  put32(d + 0x1C, uint32_t(mod >> 32));
  put32(d + 0x20, j.waveform);
  auto put_addr = [&](int offset, uint64_t a) {
    put32(d + offset, uint32_t(a));
    put32(d + offset + 4, uint32_t(a >> 32));
  };
  put_addr(0x28, j.smp);
  put32(d + 0x30, j.smp_stride);
  put_addr(0x38, j.chn);
  put32(d + 0x40, j.chn_stride);
  put_addr(0x48, j.llr);
  put32(d + 0x50, j.llr_stride);
  put_addr(0x58, j.fault);
  put_addr(0x60, j.status);
  put_addr(0x68, j.scratch);
  kt_model_mem_write(j.ring + 256 * uint64_t(j.index), d, 256);
}

int qm_of(int code) { return 2 * (code + 1); }

void default_strides(job_spec_t &j) {
  uint32_t run = 48 * j.b * j.rbs;
  j.chn_stride = (run + 63) / 64 * 64;
  j.smp_stride = (run + 127) / 128 * 128;
  int qmax = 0;
  for (int l = 0; l < j.u; l++) qmax = std::max(qmax, qm_of(j.mods[l]));
  j.llr_stride = (144 * j.rbs * qmax + 63) / 64 * 64;
}

void write_iq(uint64_t addr, int32_t i, int32_t q) {
  uint8_t p[4];
  put32(p, uint32_t(uint16_t(i)) | uint32_t(uint16_t(q)) << 16);
  kt_model_mem_write(addr, p, 4);
}

// zero-filled inputs, so every byte the job reads is written
void clear_inputs(const job_spec_t &j) {
  std::vector<uint8_t> zero(std::max(j.chn_stride, j.smp_stride), 0);
  for (int l = 0; l < j.u; l++) kt_model_mem_write(j.chn + uint64_t(l) * j.chn_stride, zero.data(), j.chn_stride);
  for (int t = 0; t < 12; t++) kt_model_mem_write(j.smp + uint64_t(t) * j.smp_stride, zero.data(), j.smp_stride);
}

kt_model_result_t result_of(int handle) {
  kt_model_result_t r;
  std::memset(&r, 0, sizeof(r));
  check(kt_model_job_result(handle, &r) == 1, "job handle %d unknown", handle);
  return r;
}

// claimed bytes over the whole expectation store
std::map<uint64_t, uint8_t> claimed_bytes() {
  std::map<uint64_t, uint8_t> out;
  int lines = kt_model_expect_lines();
  for (int n = 0; n < lines; n++) {
    uint64_t addr = kt_model_expect_line_addr(n);
    uint8_t data[64];
    uint64_t mask;
    kt_model_expect_line(addr, data, &mask);
    for (int b = 0; b < 64; b++)
      if (mask >> b & 1) out[addr + b] = data[b];
  }
  return out;
}

// ACCURACY AGAINST DOUBLE MMSE
void test_accuracy() {
  const int snrs[] = {0, 10, 20, 30};
  struct shape_t {
    int b, u;
    double sigma;
  } shapes[] = {{64, 8, 1500}, {32, 16, 900}};
  for (const shape_t &shape : shapes)
    for (int snr : snrs) {
      kt_model_reset();
      job_spec_t j;
      j.b = shape.b;
      j.u = shape.u;
      j.rbs = 24;
      for (int l = 0; l < j.u; l++) j.mods[l] = l % 4;
      default_strides(j);
      double n0 = 2 * shape.sigma * shape.sigma / std::pow(10.0, snr / 10.0);
      encode_noise(n0, j.noise_mant, j.noise_exp);
      double n0_coded = j.noise_mant * std::ldexp(1.0, j.noise_exp);
      write_descriptor(j);

      int k_total = 12 * j.rbs;
      std::vector<cd> h(size_t(k_total) * j.b * j.u), y(size_t(k_total) * 12 * j.b);
      for (int k = 0; k < k_total; k++) {
        for (int l = 0; l < j.u; l++)
          for (int a = 0; a < j.b; a++) {
            cd v(std::lround(shape.sigma * gauss()), std::lround(shape.sigma * gauss()));
            h[(size_t(k) * j.u + l) * j.b + a] = v;
            write_iq(j.chn + uint64_t(l) * j.chn_stride + 4 * (uint64_t(k) * j.b + a), int32_t(v.real()), int32_t(v.imag()));
          }
        for (int t = 0; t < 12; t++) {
          std::vector<cd> s(j.u);
          for (int l = 0; l < j.u; l++) {
            int bits[8];
            for (int &bit : bits) bit = uniform(0, 1);
            s[l] = nr_symbol(j.mods[l], bits);
          }
          for (int a = 0; a < j.b; a++) {
            cd v = std::sqrt(n0 / 2) * cd(gauss(), gauss());
            for (int l = 0; l < j.u; l++) v += h[(size_t(k) * j.u + l) * j.b + a] * s[l];
            cd q(std::lround(v.real()), std::lround(v.imag()));
            q = cd(std::max(-32767.0, std::min(32766.0, q.real())), std::max(-32767.0, std::min(32766.0, q.imag())));
            y[(size_t(k) * 12 + t) * j.b + a] = q;
            write_iq(j.smp + uint64_t(t) * j.smp_stride + 4 * (uint64_t(k) * j.b + a), int32_t(q.real()), int32_t(q.imag()));
          }
        }
      }

      int handle = kt_model_run_job(j.ring, 0);
      kt_model_result_t r = result_of(handle);
      check(r.code == KT_MODEL_OK, "accuracy job: code %d", r.code);

      double err = 0;
      long count = 0;
      for (int k = 0; k < k_total; k++) {
        std::vector<cd> gram(j.u * j.u);
        for (int i = 0; i < j.u; i++)
          for (int m = 0; m < j.u; m++) {
            cd sum = 0;
            for (int a = 0; a < j.b; a++) sum += std::conj(h[(size_t(k) * j.u + i) * j.b + a]) * h[(size_t(k) * j.u + m) * j.b + a];
            gram[i * j.u + m] = sum + (i == m ? n0_coded : 0.0);
          }
        std::vector<cd> inv = invert(gram, j.u);
        for (int t = 0; t < 12; t++) {
          std::vector<cd> mfv(j.u);
          for (int i = 0; i < j.u; i++)
            for (int a = 0; a < j.b; a++) mfv[i] += std::conj(h[(size_t(k) * j.u + i) * j.b + a]) * y[(size_t(k) * 12 + t) * j.b + a];
          for (int i = 0; i < j.u; i++) {
            cd ref = 0;
            for (int m = 0; m < j.u; m++) ref += inv[i * j.u + m] * mfv[m];
            int32_t xi, xq, erased;
            if (!kt_model_job_eq(handle, k, t, i, &xi, &xq, &erased)) {
              check(false, "accuracy job: no x record at (%d, %d, %d)", k, t, i);
              continue;
            }
            check(!erased, "accuracy job: layer-RE (%d, %d, %d) erased", k, t, i);
            err += std::norm(cd(xi, xq) / 4096.0 - ref);
            count++;
          }
        }
      }
      double db = 10 * std::log10(err / count);
      std::printf("accuracy: B %d U %d SNR %2d dB, %ld symbols, mean error %.1f dB against double MMSE\n", j.b, j.u, snr,
                  count, db);
      check(count == long(k_total) * 12 * j.u, "accuracy job: %ld symbols compared", count);
      check(db <= -40.0, "accuracy: B %d U %d SNR %d dB mean error %.1f dB above -40 dB", j.b, j.u, snr, db);
    }
}

// ADAPTIVE STEP AND APPROXIMATE INITIALIZER AGAINST DOUBLE PRECISION
struct gram_t {
  int32_t eh, ey, cc, cs, zc, f;
  int32_t le[16], noise[16], noise_shift[16];
  std::vector<int32_t> a, mf;
};

gram_t gram_of(const subcarrier_t &sc, int32_t mant, int32_t exp) {
  gram_t g;
  std::vector<int32_t> hs(KT_MODEL_H_WORDS), ys(KT_MODEL_Y_WORDS);
  g.a.assign(KT_MODEL_A_WORDS, 0);
  g.mf.assign(KT_MODEL_MF_WORDS, 0);
  kt_model_ingress(sc.b, sc.u, sc.h.data(), sc.y.data(), &g.eh, &g.ey, &g.cc, &g.cs, &g.zc, hs.data(), ys.data());
  kt_model_gram(sc.b, sc.u, hs.data(), ys.data(), g.eh, g.zc, mant, exp, g.a.data(), g.mf.data(), g.le, g.noise,
                g.noise_shift, &g.f);
  return g;
}

std::vector<cd> hermitian_value(const std::vector<int32_t> &m, int u, double scale) {
  std::vector<cd> v(u * u);
  for (int i = 0; i < u; i++)
    for (int j = i; j < u; j++) {
      cd c(m[KT_MODEL_A_INDEX(i, j)] * scale, m[KT_MODEL_A_INDEX(i, j) + 1] * scale);
      v[i * u + j] = c;
      v[j * u + i] = std::conj(c);
    }
  return v;
}

std::vector<cd> matmul(const std::vector<cd> &p, const std::vector<cd> &q, int u) {
  std::vector<cd> r(u * u, 0.0);
  for (int i = 0; i < u; i++)
    for (int k = 0; k < u; k++)
      for (int j = 0; j < u; j++) r[i * u + j] += p[i * u + k] * q[k * u + j];
  return r;
}

// Result of one step in double precision from the same initial inverse, with the weighted norm.
struct float_step_t {
  std::vector<cd> x;
  double norm;
};

float_step_t float_step(const std::vector<cd> &initial, const std::vector<cd> &a, const int32_t *le, int u, int terms) {
  std::vector<cd> t = matmul(initial, a, u), r(u * u);
  float_step_t out;
  out.norm = 0;
  for (int i = 0; i < u; i++)
    for (int j = 0; j < u; j++) {
      r[i * u + j] = (i == j ? 1.0 : 0.0) - t[i * u + j];
      out.norm += std::norm(r[i * u + j]) * std::ldexp(1.0, 2 * (le[j] - le[i]));
    }
  out.x = initial;
  for (int k = 0; k < terms; k++) {
    std::vector<cd> rx = matmul(r, out.x, u);
    for (int n = 0; n < u * u; n++) out.x[n] = initial[n] + rx[n];
  }
  return out;
}

// Lemma 4 with the quantization term, on the equalized symbols of a passing step
void check_bound(const char *what, int n, int u, const gram_t &g, const std::vector<int32_t> &x, int32_t xe,
                 uint32_t b2, const kt_model_step_rounding_t &rounding, double &worst, double &worst_old) {
  std::vector<int32_t> eq(KT_MODEL_MF_WORDS);
  int32_t mods[16] = {}, mu16[16], gain[16], gain_exp[16], rho[16], scale[16], shift[16];
  kt_model_sme_step(u, x.data(), xe, 0, 0, b2, g.mf.data(), g.le, g.noise, g.noise_shift, g.f, g.eh, g.ey, mods, 4096,
                    eq.data(), mu16, gain, gain_exp, rho, scale, shift);
  std::vector<cd> inv = invert(hermitian_value(g.a, u, 1.0 / 131072), u);
  double b = std::sqrt(b2 / 4294967296.0);
  for (int t = 0; t < 12; t++) {
    double err = 0, own = 0, exact_norm = 0;
    bool saturated = false;
    for (int i = 0; i < u; i++) {
      cd exact = 0;
      for (int m = 0; m < u; m++)
        exact += inv[i * u + m] * cd(g.mf[KT_MODEL_MF_INDEX(t, m)], g.mf[KT_MODEL_MF_INDEX(t, m) + 1]);
      exact *= std::ldexp(1.0, g.f + g.eh - g.le[i] - g.ey);
      cd got(eq[KT_MODEL_MF_INDEX(t, i)] / 4096.0, eq[KT_MODEL_MF_INDEX(t, i) + 1] / 4096.0);
      saturated |= std::abs(eq[KT_MODEL_MF_INDEX(t, i)]) == 32767 || std::abs(eq[KT_MODEL_MF_INDEX(t, i) + 1]) == 32767;
      err += std::norm(got - exact);
      own += std::norm(got);
      exact_norm += std::norm(exact);
    }
    if (saturated) continue;
    double delta, q0;
    kt_model_step_quant(u, g.le, b2, &rounding, g.mf.data(), t, g.f, g.eh, g.ey, &delta, &q0);
    double limit = std::ldexp(
        kt_model_step_limit(b, delta, q0, std::ldexp(std::sqrt(own), 12), std::ldexp(std::sqrt(exact_norm), 12)), -12);
    double old_limit = b / (1 - b) * std::sqrt(own) + std::ldexp(std::sqrt(double(u)), -12) + std::ldexp(u * std::sqrt(own), -11);
    worst_old = std::max(worst_old, std::sqrt(err) / old_limit);
    worst = std::max(worst, std::sqrt(err) / limit);
    check(std::sqrt(err) <= limit, "%s case %d symbol %d: error %.4g above the bound %.4g (b %.4g)", what,
          n, t, std::sqrt(err), limit, b);
  }

  // the step error counts as noise in the gain
  for (int i = 0; i < u; i++) {
    double noise = g.noise[i] * std::ldexp(1.0, g.noise_shift[i]);
    double diag = std::max(0, x[KT_MODEL_A_INDEX(i, i)]) * std::ldexp(1.0, xe);
    double nu = noise * diag + b2 / 4294967296.0;
    double want = 65536.0 * (1 - std::min(nu, 1.0));
    check(std::fabs(mu16[i] - want) <= 2 + 65536.0 * nu * 1e-4, "%s case %d layer %d: mu16 %d, float %.1f", what, n,
          i, mu16[i], want);
  }
}

void test_step() {
  int passed = 0, failed = 0, skipped = 0, undecided = 0;
  double worst_norm = 0, worst_x = 0, worst_bound = 0, worst_old = 0;
  for (int n = 0; n < 600; n++) {
    int b = 16 << uniform(0, 2);
    int u = uniform(1, std::min(16, b / 2));
    bool approximate = n % 3 == 2;
    int terms = approximate ? uniform(1, 3) : 1;
    int initializer = uniform(0, 1);
    int alpha = uniform(0, 1) ? 0 : uniform(8192, 20000);
    double sigma = std::ldexp(1.0, uniform(6, 11));

    // neighbour w of base c, with the layers spread by up to 12 dB
    subcarrier_t c, w;
    random_subcarrier(c, b, u, sigma);
    for (int l = 0; l < u; l++) {
      double gain = std::ldexp(1.0, -uniform(0, 2));
      for (int a = 0; a < b; a++)
        for (int q = 0; q < 2; q++) c.h[KT_MODEL_H_INDEX(l, a) + q] = int32_t(std::lround(c.h[KT_MODEL_H_INDEX(l, a) + q] * gain));
    }
    w = c;
    double drift = std::ldexp(1.0, -uniform(2, 9));
    for (int l = 0; l < u; l++)
      for (int a = 0; a < b; a++)
        for (int q = 0; q < 2; q++) w.h[KT_MODEL_H_INDEX(l, a) + q] += int32_t(std::lround(drift * sigma * gauss()));
    int32_t mant, exp;
    encode_noise(2 * sigma * sigma * std::ldexp(1.0, -uniform(0, 10)), mant, exp);
    gram_t gc = gram_of(c, mant, exp), gw = gram_of(w, mant, exp);
    if (gc.cc || gw.cc || gc.zc || gw.zc) {
      skipped++;
      continue;
    }

    std::vector<int32_t> xc(KT_MODEL_A_WORDS), x(KT_MODEL_A_WORDS);
    int32_t xe_c, loaded, fail, xe;
    kt_model_chol(u, gc.a.data(), xc.data(), &xe_c, &loaded, &fail);
    int tau = uniform(0, 3) ? uniform(64, 8192) : 65535;
    uint32_t b2;
    uint64_t norm;
    kt_model_step_rounding_t rounding;
    int pass = kt_model_step_rounding(u, approximate ? 2 : 1, terms, initializer, alpha, tau, gw.a.data(), gw.le,
                                      gw.eh, xc.data(), xe_c, gc.le, gc.eh, x.data(), &xe, &b2, &norm, &rounding);

    // initial inverse in double precision as the specification defines it
    std::vector<cd> initial(u * u, 0.0);
    if (approximate) {
      // the FADE paper's initializers on D^-1 A, whose entries in the scaling of w carry 2^(e_j - e_i)
      std::vector<cd> av = hermitian_value(gw.a, u, 1.0 / 131072);
      std::vector<double> row(u, 0.0);
      double total = 0;
      for (int i = 0; i < u; i++) {
        for (int j = 0; j < u; j++)
          if (j != i) row[i] += std::norm(av[i * u + j] / av[i * u + i].real()) * std::ldexp(1.0, 2 * (gw.le[j] - gw.le[i]));
        total += 1 + row[i];
      }
      for (int i = 0; i < u; i++) {
        double weight = initializer ? 1 / (1 + row[i]) : alpha ? alpha / 16384.0 : u / total;
        initial[i * u + i] = weight / av[i * u + i].real();
      }
    } else {
      for (int i = 0; i < u; i++)
        for (int j = 0; j < u; j++)
          initial[i * u + j] = cd(xc[KT_MODEL_A_INDEX(i, j)], xc[KT_MODEL_A_INDEX(i, j) + 1]) *
                               std::ldexp(1.0, xe_c + gw.le[i] - gc.le[i] + gw.le[j] - gc.le[j] + 2 * (gc.eh - gw.eh));
    }
    float_step_t f = float_step(initial, hermitian_value(gw.a, u, 1.0 / 131072), gw.le, u, terms);

    // norm: rounded up, within 18-bit rounding of Z and R' weighted by the layer exponents
    double weight = 1;
    for (int i = 0; i < u; i++)
      for (int j = 0; j < u; j++) weight = std::max(weight, std::ldexp(1.0, 2 * (gw.le[j] - gw.le[i])));
    double got_norm = norm / 4294967296.0;
    double tol = 1e-3 * f.norm + weight * u * u * std::ldexp(1.0, -14) * (std::sqrt(f.norm) + std::ldexp(1.0, -10));
    if (f.norm < 0.9 && norm < (uint64_t(1) << 32)) {
      worst_norm = std::max(worst_norm, std::fabs(got_norm - f.norm) / tol);
      check(got_norm >= f.norm - tol && got_norm <= f.norm + tol, "step case %d (B %d U %d K %d): norm %.6g, float %.6g",
            n, b, u, terms, got_norm, f.norm);
    }

    // outcome away from the threshold
    double float_b2 = std::pow(f.norm, terms + 1), tau2 = std::pow(tau / 65536.0, 2);
    if (f.norm < 0.9 && float_b2 < 0.8 * tau2) check(pass, "step case %d: float b^2 %.4g below tau^2 %.4g but failed", n, float_b2, tau2);
    else if (f.norm > 1.1 || float_b2 > 1.25 * tau2) check(!pass, "step case %d: float b^2 %.4g above tau^2 %.4g but passed", n, float_b2, tau2);
    else undecided++;

    if (!pass) {
      failed++;
      continue;
    }
    passed++;
    check(b2 <= uint64_t(tau) * tau, "step case %d: passed with b2 %u above tau^2", n, b2);

    // result against the double-precision iterate
    std::vector<cd> got(u * u), diff(u * u);
    for (int i = 0; i < u; i++)
      for (int j = 0; j < u; j++) {
        got[i * u + j] = cd(x[KT_MODEL_A_INDEX(i, j)], x[KT_MODEL_A_INDEX(i, j) + 1]) * std::ldexp(1.0, xe);
        diff[i * u + j] = got[i * u + j] - f.x[i * u + j];
        check(x[KT_MODEL_A_INDEX(i, j)] == x[KT_MODEL_A_INDEX(j, i)] &&
                  x[KT_MODEL_A_INDEX(i, j) + 1] == -x[KT_MODEL_A_INDEX(j, i) + 1],
              "step case %d: X not Hermitian at (%d, %d)", n, i, j);
      }
    double rel = frobenius(diff) / frobenius(f.x);
    worst_x = std::max(worst_x, rel);
    check(rel <= std::ldexp(1.0, -11) * weight, "step case %d (B %d U %d K %d): result off the float iterate by %.3g", n,
          b, u, terms, rel);
    check_bound(approximate ? "approximate" : "adaptive", n, u, gw, x, xe, b2, rounding, worst_bound, worst_old);
  }
  std::printf("step: %d passed, %d failed, %d near tau, %d skipped; worst norm error %.3g of its tolerance, "
              "worst result error %.3g, worst symbol error %.3g of the bound (%.3g of the unweighted q)\n",
              passed, failed, undecided, skipped, worst_norm, worst_x, worst_bound, worst_old);
  check(passed > 100 && failed > 50, "step: %d passed and %d failed, too few of one outcome", passed, failed);
  check(skipped < 150, "step: %d of 600 cases skipped", skipped);

  // a zero (FAILED) base fails every step, and a base loaded for identical users fails the singular neighbour
  {
    subcarrier_t c;
    random_subcarrier(c, 32, 4, 500);
    for (int a = 0; a < 32; a++)
      for (int q = 0; q < 2; q++) c.h[KT_MODEL_H_INDEX(1, a) + q] = c.h[KT_MODEL_H_INDEX(0, a) + q];
    gram_t g = gram_of(c, 0, 0);
    std::vector<int32_t> xc(KT_MODEL_A_WORDS, 0), x(KT_MODEL_A_WORDS);
    int32_t xe_c = 0, loaded, fail, xe;
    uint32_t b2;
    uint64_t norm;
    check(kt_model_step(4, 1, 1, 0, 0, 65535, g.a.data(), g.le, g.eh, xc.data(), 0, g.le, g.eh, x.data(), &xe, &b2,
                        &norm) == 0,
          "step from a zero base passed");
    kt_model_chol(4, g.a.data(), xc.data(), &xe_c, &loaded, &fail);
    check(loaded == 1 && fail == 0, "identical users: base loaded %d failed %d", loaded, fail);
    int pass = kt_model_step(4, 1, 1, 0, 0, 65535, g.a.data(), g.le, g.eh, xc.data(), xe_c, g.le, g.eh, x.data(), &xe,
                             &b2, &norm);
    check(pass == 0, "step from a loaded base on the singular subcarrier passed, norm %.4g", norm / 4294967296.0);
  }
}

// JOB IN ADAPTIVE AND APPROXIMATE MODE
// Channels vary slowly across the allocation, so some steps pass and some fail.
void test_mode_jobs() {
  struct mode_case_t {
    int mode, spacing, terms, b, u;
    int tau;
  } cases[] = {{1, 12, 1, 64, 8, 2048}, {1, 4, 1, 32, 4, 1024}, {2, 1, 2, 64, 4, 16384}, {2, 1, 3, 64, 2, 4096}};
  for (const mode_case_t &mc : cases) {
    for (int built = 0; built < 2; built++) {
      kt_model_reset();
      kt_model_set_caps(built ? 0xC : 0x0);
      job_spec_t j;
      j.b = mc.b;
      j.u = mc.u;
      j.rbs = 4;
      j.cfg_extra = uint32_t(mc.mode) << 8 | uint32_t(mc.spacing) << 10 | uint32_t(mc.terms) << 14;
      default_strides(j);
      encode_noise(2 * 1000.0 * 1000.0 / 300, j.noise_mant, j.noise_exp);
      write_descriptor(j);
      uint8_t tau[4];
      put32(tau, uint32_t(mc.tau));
      kt_model_mem_write(j.ring + 0x10, tau, 4);

      int k_total = 12 * j.rbs;
      std::vector<cd> taps(size_t(j.u) * j.b * 3);
      for (cd &tap : taps) tap = cd(gauss(), gauss()) * 400.0;
      for (int k = 0; k < k_total; k++) {
        for (int l = 0; l < j.u; l++)
          for (int a = 0; a < j.b; a++) {
            cd v = 0;
            for (int p = 0; p < 3; p++) v += taps[(size_t(l) * j.b + a) * 3 + p] * std::polar(1.0, -2 * M_PI * k * p * 6 / 4096.0);
            write_iq(j.chn + uint64_t(l) * j.chn_stride + 4 * (uint64_t(k) * j.b + a), int32_t(std::lround(v.real())),
                     int32_t(std::lround(v.imag())));
          }
        for (int t = 0; t < 12; t++)
          for (int a = 0; a < j.b; a++)
            write_iq(j.smp + uint64_t(t) * j.smp_stride + 4 * (uint64_t(k) * j.b + a), int32_t(std::lround(800 * gauss())),
                     int32_t(std::lround(800 * gauss())));
      }
      int handle = kt_model_run_job(j.ring, 0);
      kt_model_result_t r = result_of(handle);
      if (!built) {
        check(r.code == KT_MODEL_UNSUPPORTED, "mode %d without the part: code %d", mc.mode, r.code);
        continue;
      }
      check(r.code == KT_MODEL_OK, "mode %d job: code %d", mc.mode, r.code);

      std::map<uint64_t, uint8_t> bytes = claimed_bytes();
      auto word = [&](uint64_t addr) {
        uint32_t v = 0;
        for (int n = 0; n < 4; n++) v |= uint32_t(bytes[addr + n]) << (8 * n);
        return v;
      };
      int promoted = 0, stepped_count = 0, base_count = 0;
      for (int k = 0; k < k_total; k++) {
        uint32_t entry = word(j.fault + 4 * uint64_t(k));
        int32_t stepped;
        double bound;
        check(kt_model_job_bound(handle, k, &stepped, &bound) == 1, "mode job: no bound record at %d", k);
        bool base = mc.mode == 1 && k % mc.spacing == mc.spacing / 2;
        bool is_promoted = entry & KT_MODEL_FAULT_PROMOTED;
        check(!(base && is_promoted), "mode job: base point %d promoted", k);
        check(!(stepped && is_promoted) && (base || stepped || is_promoted), "mode job: subcarrier %d stepped %d entry %08x", k,
              stepped, entry);
        check(!stepped || bound * bound <= std::pow(mc.tau / 65536.0, 2) * (1 + 1e-9), "mode job: bound %.4g above tau", bound);
        promoted += is_promoted;
        stepped_count += stepped;
        base_count += base;
      }
      check(word(j.status + 0x18) == uint32_t(promoted), "mode job: status promotion count %u, fault map %d",
            word(j.status + 0x18), promoted);
      std::printf("mode %d S %d K %d B %d U %d: %d base points, %d steps passed, %d promoted\n", mc.mode, mc.spacing,
                  mc.terms, mc.b, mc.u, base_count, stepped_count, promoted);
      check(stepped_count > 0, "mode job: no step passed");
    }
  }
  kt_model_set_caps(0);
}

// JOB LAYOUT AND FLAGS
void test_layout() {
  kt_model_reset();
  job_spec_t j;
  j.b = 16;
  j.u = 3;
  j.rbs = 2;
  j.mods[0] = 0;
  j.mods[1] = 1;
  j.mods[2] = 3;
  default_strides(j);
  j.llr_stride += 128;  // a gap between layer buffers
  encode_noise(2 * 2000.0 * 2000.0 / 100, j.noise_mant, j.noise_exp);
  write_descriptor(j);
  clear_inputs(j);
  int k_total = 12 * j.rbs;
  for (int k = 0; k < k_total; k++) {
    for (int l = 0; l < j.u; l++)
      for (int a = 0; a < j.b; a++)
        write_iq(j.chn + uint64_t(l) * j.chn_stride + 4 * (uint64_t(k) * j.b + a), int32_t(2000 * gauss()), int32_t(2000 * gauss()));
    for (int t = 0; t < 12; t++)
      for (int a = 0; a < j.b; a++)
        write_iq(j.smp + uint64_t(t) * j.smp_stride + 4 * (uint64_t(k) * j.b + a), int32_t(3000 * gauss()), int32_t(3000 * gauss()));
  }
  // subcarrier 5: symbol 3 clipped; subcarrier 7: layer 1 zero; subcarrier 9: channel clipped
  write_iq(j.smp + 3 * uint64_t(j.smp_stride) + 4 * (5 * uint64_t(j.b) + 2), -32768, 0);
  for (int a = 0; a < j.b; a++) write_iq(j.chn + 1 * uint64_t(j.chn_stride) + 4 * (7 * uint64_t(j.b) + a), 0, 0);
  write_iq(j.chn + 4 * (9 * uint64_t(j.b) + 4), 100, 32767);
  // subcarrier 11: every symbol clipped
  for (int t = 0; t < 12; t++) write_iq(j.smp + t * uint64_t(j.smp_stride) + 4 * (11 * uint64_t(j.b)), 32767, 0);

  int handle = kt_model_run_job(j.ring, 0);
  kt_model_result_t r = result_of(handle);
  check(r.code == KT_MODEL_OK && r.status_written && !r.status_failed && r.error_log == 0,
        "layout job: code %d written %d failed %d log %d", r.code, r.status_written, r.status_failed, r.error_log);
  check(kt_model_mem_unwritten_reads() == 0, "layout job read %llu unwritten bytes",
        (unsigned long long)kt_model_mem_unwritten_reads());

  // every output address from the layout formulas, each exactly once
  std::map<uint64_t, int> owner;  // byte to its buffer
  int overlaps = 0;
  for (int l = 0; l < j.u; l++) {
    int qm = qm_of(j.mods[l]);
    uint64_t base = j.llr + uint64_t(l) * j.llr_stride;
    for (int t = 0; t < 12; t++)
      for (int k = 0; k < k_total; k++)
        for (int b = 0; b < qm; b++) {
          uint64_t addr = base + uint64_t(qm) * (uint64_t(12) * j.rbs * t + k) + b;
          check(addr >= base && addr < base + 144 * uint64_t(j.rbs) * qm, "LLR address outside layer %d buffer", l);
          overlaps += !owner.emplace(addr, l).second;
        }
  }
  for (uint64_t n = 0; n < 48 * uint64_t(j.rbs); n++) overlaps += !owner.emplace(j.fault + n, 100).second;
  for (uint64_t n = 0; n < 128; n++)
    if (n < 0x1C || n >= 0x20) overlaps += !owner.emplace(j.status + n, 200).second;
  check(overlaps == 0, "layout: %d output bytes addressed twice", overlaps);

  std::map<uint64_t, uint8_t> claimed = claimed_bytes();
  int missing = 0, extra = 0;
  for (auto &o : owner) missing += !claimed.count(o.first);
  for (auto &c : claimed) extra += !owner.count(c.first);
  size_t llr_total = 0;
  for (int l = 0; l < j.u; l++) llr_total += 144 * j.rbs * qm_of(j.mods[l]);
  std::printf("layout: %zu LLR bytes, %d fault map bytes, %zu bytes claimed, %d missing, %d extra\n", llr_total,
              48 * j.rbs, claimed.size(), missing, extra);
  check(missing == 0 && extra == 0, "layout: %d output bytes not claimed, %d claimed outside the buffers", missing, extra);
  check(claimed.size() == llr_total + 48 * j.rbs + 124, "layout: %zu bytes claimed", claimed.size());

  // fault entries and erasure
  auto fault = [&](int k) {
    uint32_t v = 0;
    for (int n = 0; n < 4; n++) v |= uint32_t(claimed[j.fault + 4 * k + n]) << (8 * n);
    return v;
  };
  auto llr_byte = [&](int l, int t, int k, int b) {
    int qm = qm_of(j.mods[l]);
    return int8_t(claimed[j.llr + uint64_t(l) * j.llr_stride + uint64_t(qm) * (uint64_t(k_total) * t + k) + b]);
  };
  check(fault(5) == KT_MODEL_FAULT_CLIP_SAMPLE, "fault 5 is %08x", fault(5));
  check(fault(7) == (KT_MODEL_FAULT_ZERO_COLUMN | 2), "fault 7 is %08x", fault(7));
  check(fault(9) == (KT_MODEL_FAULT_CLIP_CHANNEL | 7), "fault 9 is %08x", fault(9));
  check(fault(11) == (KT_MODEL_FAULT_CLIP_SAMPLE | 7), "fault 11 is %08x", fault(11));
  int flagged = 0;
  for (int k = 0; k < k_total; k++) flagged += (fault(k) & 0xFFFF) != 0;
  check(flagged == 3, "layout: %d flagged subcarriers", flagged);
  int nonzero_clean = 0;
  for (int l = 0; l < j.u; l++)
    for (int b = 0; b < qm_of(j.mods[l]); b++) {
      check(llr_byte(l, 3, 5, b) == 0, "clipped sample: LLR (%d, 3, 5, %d) not erased", l, b);
      check(llr_byte(l, 0, 9, b) == 0, "clipped channel: LLR (%d, 0, 9, %d) not erased", l, b);
      check(llr_byte(l, 6, 11, b) == 0, "all symbols clipped: LLR (%d, 6, 11, %d) not erased", l, b);
      check(l != 1 || llr_byte(1, 2, 7, b) == 0, "zero column: LLR (1, 2, 7, %d) not erased", b);
      nonzero_clean += llr_byte(l, 4, 5, b) != 0;
    }
  check(nonzero_clean > 0, "layout: no LLR of an unflagged RE is non-zero");

  // status counts: SINR sums skip subcarrier 9 for all layers and 7 for layer 1
  auto status_word = [&](int offset) {
    uint32_t v = 0;
    for (int n = 0; n < 4; n++) v |= uint32_t(claimed[j.status + offset + n]) << (8 * n);
    return v;
  };
  check(status_word(0x00) == j.job_id, "status job ID %08x", status_word(0x00));
  check(status_word(0x04) == 0, "status code word %08x", status_word(0x04));
  check(status_word(0x10) == (3u | 13u << 16), "status word 0x10 is %08x, expected 3 flagged and 13 clipped REs",
        status_word(0x10));
  check(status_word(0x14) == 0 && status_word(0x18) == 0, "status words 0x14 0x18 %08x %08x", status_word(0x14),
        status_word(0x18));
  for (int l = 0; l < 16; l++) {
    uint32_t sum = status_word(0x40 + 4 * l);
    check(l < j.u ? sum > 0 : sum == 0, "status SINR sum of layer %d is %u", l, sum);
  }
  // every claimed byte against the stage functions and the erasure and count rules
  {
    uint32_t fault_entries[24] = {};
    uint64_t sums[16] = {};
    int wrong_llr = 0, wrong_x = 0;
    for (int k = 0; k < k_total; k++) {
      std::vector<int32_t> h(KT_MODEL_H_WORDS, 0), y(KT_MODEL_Y_WORDS, 0), hs(KT_MODEL_H_WORDS), ys(KT_MODEL_Y_WORDS),
          a(KT_MODEL_A_WORDS), mf(KT_MODEL_MF_WORDS), x(KT_MODEL_A_WORDS), eq(KT_MODEL_MF_WORDS);
      for (int l = 0; l < j.u; l++)
        for (int ant = 0; ant < j.b; ant++) {
          uint8_t line[64];
          uint64_t addr = j.chn + uint64_t(l) * j.chn_stride + 4 * (uint64_t(k) * j.b + ant);
          kt_model_mem_read_line(addr & ~uint64_t(63), line);
          const uint8_t *p = line + (addr & 63);
          h[KT_MODEL_H_INDEX(l, ant)] = int16_t(p[0] | p[1] << 8);
          h[KT_MODEL_H_INDEX(l, ant) + 1] = int16_t(p[2] | p[3] << 8);
        }
      for (int t = 0; t < 12; t++)
        for (int ant = 0; ant < j.b; ant++) {
          uint8_t line[64];
          uint64_t addr = j.smp + uint64_t(t) * j.smp_stride + 4 * (uint64_t(k) * j.b + ant);
          kt_model_mem_read_line(addr & ~uint64_t(63), line);
          const uint8_t *p = line + (addr & 63);
          y[KT_MODEL_Y_INDEX(t, ant)] = int16_t(p[0] | p[1] << 8);
          y[KT_MODEL_Y_INDEX(t, ant) + 1] = int16_t(p[2] | p[3] << 8);
        }
      int32_t eh, ey, cc, cs, zc, f, xe, loaded, failed, le[16], noise[16], noise_shift[16];
      int32_t mods[16] = {j.mods[0], j.mods[1], j.mods[2]}, mu16[16], g[16], ge[16], rho[16], cm[16], csh[16];
      kt_model_ingress(j.b, j.u, h.data(), y.data(), &eh, &ey, &cc, &cs, &zc, hs.data(), ys.data());
      kt_model_gram(j.b, j.u, hs.data(), ys.data(), eh, zc, j.noise_mant, j.noise_exp, a.data(), mf.data(), le, noise, noise_shift, &f);
      kt_model_chol(j.u, a.data(), x.data(), &xe, &loaded, &failed);
      kt_model_sme(j.u, x.data(), xe, loaded, failed, mf.data(), le, noise, noise_shift, f, eh, ey, mods, int32_t(j.llr_scale),
                   eq.data(), mu16, g, ge, rho, cm, csh);
      fault_entries[k] = kt_model_fault_entry(j.u, cc, cs, zc, loaded, failed);
      for (int l = 0; l < j.u; l++) {
        bool layer_erased = cc || failed || (zc >> l & 1);
        if (!layer_erased) sums[l] += uint32_t(rho[l]);
        for (int t = 0; t < 12; t++) {
          int32_t llr[8], xi, xq, erased;
          bool erase = layer_erased || (cs >> t & 1);
          kt_model_llr(eq[KT_MODEL_MF_INDEX(t, l)], eq[KT_MODEL_MF_INDEX(t, l) + 1], mu16[l], cm[l], csh[l], mods[l], erase, llr);
          for (int bit = 0; bit < qm_of(j.mods[l]); bit++) wrong_llr += llr_byte(l, t, k, bit) != llr[bit];
          kt_model_job_eq(handle, k, t, l, &xi, &xq, &erased);
          wrong_x += xi != eq[KT_MODEL_MF_INDEX(t, l)] || xq != eq[KT_MODEL_MF_INDEX(t, l) + 1] || erased != erase;
        }
      }
    }
    int wrong_fault = 0;
    for (int k = 0; k < k_total; k++) wrong_fault += fault(k) != fault_entries[k];
    check(wrong_llr == 0 && wrong_x == 0 && wrong_fault == 0,
          "job assembly: %d LLR bytes, %d x records, %d fault entries differ from the stages", wrong_llr, wrong_x,
          wrong_fault);
    for (int l = 0; l < j.u; l++)
      check(status_word(0x40 + 4 * l) == sums[l], "status SINR sum of layer %d is %u, stages give %llu", l,
            status_word(0x40 + 4 * l), (unsigned long long)sums[l]);
  }

  int32_t xi, xq, erased;
  check(kt_model_job_eq(handle, 7, 0, 1, &xi, &xq, &erased) && erased, "x record: zero column not marked erased");
  check(kt_model_job_eq(handle, 7, 0, 0, &xi, &xq, &erased) && !erased, "x record: clean layer marked erased");
  check(!kt_model_job_eq(handle, k_total, 0, 0, &xi, &xq, &erased), "x record beyond the allocation");
}

// DESCRIPTOR CHECKS AND UNSUPPORTED PARTS
void expect_early(const char *name, const job_spec_t &j, int code, int detail) {
  kt_model_reset();
  write_descriptor(j);
  int handle = kt_model_run_job(j.ring, uint32_t(j.index));
  kt_model_result_t r = result_of(handle);
  check(r.code == code && r.detail == detail, "%s: code %d detail %d, expected %d %d", name, r.code, r.detail, code, detail);
  std::map<uint64_t, uint8_t> claimed = claimed_bytes();
  check(claimed.size() == 124, "%s: %zu bytes claimed, expected the status record only", name, claimed.size());
  uint8_t word4[4] = {claimed[j.status + 4], claimed[j.status + 5], claimed[j.status + 6], claimed[j.status + 7]};
  check(word4[0] == code && word4[1] == detail && (word4[2] | word4[3] << 8) == j.index, "%s: status word 4 wrong", name);
  check(kt_model_job_accepts(handle, 0, detail) == 1, "%s: zero address not accepted", name);
}

void test_descriptor_checks() {
  job_spec_t base;
  base.b = 16;
  base.u = 2;
  base.rbs = 4;
  base.index = 7;
  default_strides(base);

  struct bad_t {
    const char *name;
    int detail;
    void (*edit)(job_spec_t &);
  } cases[] = {
      {"reserved CFG bit", 1, [](job_spec_t &j) { j.cfg_extra = 1u << 20; }},
      {"antenna code 3", 2, [](job_spec_t &j) { j.cfg_extra = 3u << 5; }},
      {"U zero", 3, [](job_spec_t &j) { j.u = 0; }},
      {"U 17", 3, [](job_spec_t &j) { j.u = 17; }},
      {"mode 3", 4, [](job_spec_t &j) { j.cfg_extra = 3u << 8; }},
      {"adaptive S 5", 5, [](job_spec_t &j) { j.cfg_extra = 1u << 8 | 5u << 10; }},
      {"approximate terms 0", 6, [](job_spec_t &j) { j.cfg_extra = 2u << 8; }},
      {"N zero", 7, [](job_spec_t &j) { j.rbs = 0; }},
      {"first RB + N 274", 7, [](job_spec_t &j) { j.first_rb = 271; j.rbs = 3; }},
      {"modulation code 4", 8, [](job_spec_t &j) { j.mods[1] = 4; }},
      {"DFT-s-OFDM N 7", 9, [](job_spec_t &j) { j.waveform = 1; j.rbs = 7; j.llr_stride = 144 * 7 * 2; }},
      {"sample stride 64", 10, [](job_spec_t &j) { j.smp_stride = 64 * 13; }},
      {"channel address 32", 11, [](job_spec_t &j) { j.chn += 32; }},
      {"LLR stride short", 12, [](job_spec_t &j) { j.llr_stride = 144 * 4 * 2 - 64; }},
      {"fault address 16", 13, [](job_spec_t &j) { j.fault += 16; }},
  };
  for (const bad_t &c : cases) {
    job_spec_t j = base;
    c.edit(j);
    expect_early(c.name, j, KT_MODEL_BAD_DESCRIPTOR, c.detail);
  }
  {
    job_spec_t j = base;
    j.u = 17;
    j.cfg_extra = 3u << 5;  // detail 2 comes before detail 3
    expect_early("antenna code before U", j, KT_MODEL_BAD_DESCRIPTOR, 2);
  }
  {
    kt_model_reset();
    job_spec_t j = base;
    j.u = 16;
    default_strides(j);
    j.waveform = 1u << 16;  // above the layer field
    write_descriptor(j);
    clear_inputs(j);
    kt_model_result_t r = result_of(kt_model_run_job(j.ring, uint32_t(j.index)));
    check(r.code == KT_MODEL_OK, "16 layers on 16 antennas: code %d detail %d", r.code, r.detail);
  }
  struct unsupported_t {
    const char *name;
    void (*edit)(job_spec_t &);
  } parts[] = {
      {"adaptive mode", [](job_spec_t &j) { j.cfg_extra = 1u << 8 | 4u << 10; }},
      {"approximate mode", [](job_spec_t &j) { j.cfg_extra = 2u << 8 | 2u << 14; }},
      {"precoder export", [](job_spec_t &j) { j.cfg_extra = 1u << 17; }},
      {"DFT-s-OFDM layer", [](job_spec_t &j) { j.waveform = 2; }},
  };
  for (const unsupported_t &p : parts) {
    job_spec_t j = base;
    p.edit(j);
    expect_early(p.name, j, KT_MODEL_UNSUPPORTED, 0);
  }
}

// ERROR INJECTION
job_spec_t small_job(int b) {
  job_spec_t j;
  j.b = b;
  j.u = 2;
  j.rbs = 4;
  default_strides(j);
  encode_noise(1000, j.noise_mant, j.noise_exp);
  return j;
}

int run_small(const job_spec_t &j) {
  write_descriptor(j);
  clear_inputs(j);
  for (int k = 0; k < 12 * j.rbs; k++)
    for (int a = 0; a < j.b; a++) {
      for (int l = 0; l < j.u; l++)
        write_iq(j.chn + uint64_t(l) * j.chn_stride + 4 * (uint64_t(k) * j.b + a), int32_t(1000 * gauss()), int32_t(1000 * gauss()));
      for (int t = 0; t < 12; t++)
        write_iq(j.smp + uint64_t(t) * j.smp_stride + 4 * (uint64_t(k) * j.b + a), int32_t(2000 * gauss()), int32_t(2000 * gauss()));
    }
  return kt_model_run_job(j.ring, uint32_t(j.index));
}

// DFT-S-OFDM JOBS
// Layer 1 of a small job is a DFT-s-OFDM layer. Its scratch words must be the equalized symbols,
// and its LLRs the max-log values of a double-precision unitary IDFT of those words with the
// averaged gain, within 1.5 LSB and 3%.
struct dfts_view_t {
  std::map<uint64_t, uint8_t> bytes;
  bool has(uint64_t a) const { return bytes.count(a) != 0; }
  int8_t llr(uint64_t a) const { return int8_t(bytes.at(a)); }
  uint32_t word(uint64_t a) const {
    uint32_t v = 0;
    for (int n = 0; n < 4; n++) v |= uint32_t(bytes.at(a + n)) << (8 * n);
    return v;
  }
};

void dfts_row_llrs(const job_spec_t &j, int handle, const dfts_view_t &view, int t, int &compared, int &outside) {
  int m = 12 * j.rbs, code = j.mods[1], qm = qm_of(code);
  int32_t mu_bar16 = 0, rho_bar = 0;
  check(kt_model_job_dfts_gain(handle, 1, &mu_bar16, &rho_bar) == 1, "dfts: no averaged gain");
  double mu = mu_bar16 / 65536.0, rho = mu / (1 - mu);
  std::vector<cd> x(m), y(m);
  uint64_t row = j.scratch + 576 * uint64_t(j.rbs) + 48 * uint64_t(j.rbs) * t;
  for (int k = 0; k < m; k++) {
    uint32_t w = view.word(row + 4 * k);
    x[k] = cd(int16_t(w & 0xFFFF), int16_t(w >> 16)) / 4096.0;
  }
  for (int n = 0; n < m; n++) {
    cd sum = 0;
    for (int k = 0; k < m; k++) sum += x[k] * std::polar(1.0, 2 * M_PI * double(n) * k / m);
    y[n] = sum / std::sqrt(double(m));
  }
  std::vector<std::pair<double, int>> levels;
  pam_levels(code, levels);
  uint64_t base = j.llr + j.llr_stride + uint64_t(qm) * m * t;
  for (int n = 0; n < m; n++)
    for (int b = 0; b < qm; b++) {
      double comp = (b % 2 ? y[n].imag() : y[n].real()) / mu;
      double best[2] = {1e30, 1e30};
      for (auto &lv : levels) {
        int bit = lv.second >> (b / 2) & 1;
        best[bit] = std::min(best[bit], (comp - lv.first) * (comp - lv.first));
      }
      double want = j.llr_scale / 4096.0 * rho * (best[1] - best[0]);
      if (std::fabs(want) >= 120) continue;
      compared++;
      if (std::fabs(view.llr(base + uint64_t(qm) * n + b) - want) > 1.5 + 0.03 * std::fabs(want)) outside++;
    }
}

void test_dfts_jobs() {
  // the example of the specification, and the mean rounded half up
  {
    kt_dfts_job_t job;
    job.resize(1, 1);
    job.dfts = 1;
    job.llr_scale = 4096;
    for (int k = 0; k < 12; k++) job.mu16[k] = 32768;
    kt_dfts_gain_t g = kt_model_dfts_gain(job, 0);
    check(g.mu_bar16 == 32768 && g.rho_bar == 16, "dfts: mu_bar16 %d rho_bar %d for a gain of one half", g.mu_bar16,
          g.rho_bar);
    for (int k = 0; k < 12; k++) job.mu16[k] = 1000 + (k < 6);
    check(kt_model_dfts_gain(job, 0).mu_bar16 == 1001, "dfts: a mean of 1000.5 is not rounded up");
    for (int k = 0; k < 12; k++) job.mu16[k] = 65536;
    g = kt_model_dfts_gain(job, 0);
    check(g.mu_bar16 == 65536 && g.rho_bar == 1048575, "dfts: full gain gives mu_bar16 %d rho_bar %d", g.mu_bar16,
          g.rho_bar);
  }

  // refused without the IDFT, run with it
  for (int built = 0; built < 2; built++) {
    kt_model_reset();
    kt_model_set_caps(built ? 0xD : 0xC);
    job_spec_t j = small_job(16);
    j.waveform = 0xFFF2;  // bits above U are ignored
    kt_model_result_t r = result_of(run_small(j));
    check(r.code == (built ? KT_MODEL_OK : KT_MODEL_UNSUPPORTED), "dfts: code %d with CAPS bit 0 %d", r.code, built);
  }

  // a healthy job: scratch words, LLRs against double precision, the SINR word
  kt_model_reset();
  kt_model_set_caps(0xD);
  job_spec_t j = small_job(32);
  encode_noise(1e7, j.noise_mant, j.noise_exp);
  j.mods[1] = 1;
  j.waveform = 2;
  j.scratch = 0xE00000 + 17;  // bits 5:0 are ignored
  default_strides(j);
  int handle = run_small(j);
  j.scratch &= ~uint64_t(63);
  kt_model_result_t r = result_of(handle);
  check(r.code == KT_MODEL_OK, "dfts job: code %d", r.code);
  dfts_view_t view{claimed_bytes()};
  int m = 12 * j.rbs, compared = 0, outside = 0, scratch_wrong = 0;
  for (int t = 0; t < 12; t++)
    for (int k = 0; k < m; k++) {
      int32_t xi, xq, erased;
      kt_model_job_eq(handle, k, t, 1, &xi, &xq, &erased);
      uint64_t at = j.scratch + 576 * uint64_t(j.rbs) + 4 * (uint64_t(m) * t + k);
      uint32_t want = erased ? 0 : (uint32_t(xi) & 0xFFFF) | (uint32_t(xq) & 0xFFFF) << 16;
      if (!view.has(at) || view.word(at) != want) scratch_wrong++;
    }
  check(scratch_wrong == 0, "dfts job: %d scratch words differ from the equalized symbols", scratch_wrong);
  check(!view.has(j.scratch) && !view.has(j.scratch + 576 * uint64_t(j.rbs) - 1),
        "dfts job: scratch of a CP-OFDM layer claimed");
  for (int t = 0; t < 12; t++) dfts_row_llrs(j, handle, view, t, compared, outside);
  std::printf("dfts: %d LLRs of a DFT-s-OFDM layer against double precision, %d outside 1.5 + 3%%\n", compared,
              outside);
  check(compared > 2000 && outside == 0, "dfts job: %d of %d LLRs outside the tolerance", outside, compared);
  int32_t mu_bar16, rho_bar;
  kt_model_job_dfts_gain(handle, 1, &mu_bar16, &rho_bar);
  check(view.word(j.status + 0x44) == uint32_t(rho_bar) * uint32_t(m), "dfts job: SINR word %u for rho_bar %d",
        view.word(j.status + 0x44), rho_bar);

  // a clipped sample erases its row, a zero channel column every row of the layer
  for (int zero = 0; zero < 2; zero++) {
    kt_model_reset();
    kt_model_set_caps(0xD);
    write_descriptor(j);
    clear_inputs(j);
    for (int k = 0; k < m; k++)
      for (int a = 0; a < j.b; a++) {
        for (int l = 0; l < j.u; l++)
          write_iq(j.chn + uint64_t(l) * j.chn_stride + 4 * (uint64_t(k) * j.b + a),
                   zero && l == 1 && k == 7 ? 0 : int32_t(1000 * gauss()), int32_t(zero && l == 1 && k == 7 ? 0 : 1000 * gauss()));
        for (int t = 0; t < 12; t++)
          write_iq(j.smp + uint64_t(t) * j.smp_stride + 4 * (uint64_t(k) * j.b + a),
                   t == 3 && k == 5 && a == 0 ? 32767 : int32_t(2000 * gauss()), int32_t(2000 * gauss()));
      }
    handle = kt_model_run_job(j.ring, 0);
    view.bytes = claimed_bytes();
    kt_model_job_dfts_gain(handle, 1, &mu_bar16, &rho_bar);
    int nonzero[12] = {};
    for (int t = 0; t < 12; t++)
      for (int n = 0; n < 4 * m; n++) nonzero[t] += view.llr(j.llr + j.llr_stride + 4 * uint64_t(m) * t + n) != 0;
    bool rows_ok = true;
    for (int t = 0; t < 12; t++) rows_ok &= (nonzero[t] == 0) == (zero || t == 3);
    check(rows_ok, "dfts erasure %d: rows with LLRs %d %d %d %d", zero, nonzero[0], nonzero[3], nonzero[4], nonzero[11]);
    check(view.word(j.status + 0x44) == uint32_t(rho_bar) * uint32_t(m - zero), "dfts erasure %d: SINR word %u, rho_bar %d",
          zero, view.word(j.status + 0x44), rho_bar);
  }

  // A scratch read error aborts the job at the start of the failing burst. The rows of layer 1
  // are 192 bytes from 0xE00900, so symbol 6 starts on beat 27 and is read as one request of two
  // beats, the twelve before it taking beats 18 to 26.
  {
    kt_model_reset();
    kt_model_set_caps(0xD);
    uint64_t row = j.scratch + 576 * uint64_t(j.rbs) + 48 * uint64_t(j.rbs) * 6, at = row + 100;
    kt_model_err_add(at, at, 0, KT_MODEL_RESP_DECERR);
    handle = run_small(j);
    r = result_of(handle);
    check(row == 0xE00D80, "scratch read error: row at %llx", (unsigned long long)row);
    check(r.code == KT_MODEL_ABORTED && r.detail == 2 && r.addr_known && r.addr == row,
          "scratch read error: code %d detail %d address %llx", r.code, r.detail, (unsigned long long)r.addr);
    check(kt_model_job_accepts(handle, row, 2) && !kt_model_job_accepts(handle, at, 2) &&
              !kt_model_job_accepts(handle, row - 128, 2) && !kt_model_job_accepts(handle, row, 1),
          "scratch read error: accepted addresses wrong");
    view.bytes = claimed_bytes();
    check(!view.has(row) && !view.has(j.llr + j.llr_stride), "scratch read error: outputs claimed");
  }

  // a scratch write error: WRITE_ERROR, and the LLRs of rows in the failed page are not claimed
  {
    kt_model_reset();
    kt_model_set_caps(0xD);
    uint64_t row = j.scratch + 576 * uint64_t(j.rbs) + 48 * uint64_t(j.rbs) * 2;
    kt_model_err_add(row, row + 63, 1, KT_MODEL_RESP_SLVERR);
    handle = run_small(j);
    r = result_of(handle);
    view.bytes = claimed_bytes();
    uint64_t page = row / 4096;
    int known_rows = 0, unknown_rows = 0;
    for (int t = 0; t < 12; t++) {
      uint64_t lo = j.scratch + 576 * uint64_t(j.rbs) + 48 * uint64_t(j.rbs) * t, hi = lo + 48 * j.rbs - 1;
      bool hit = lo / 4096 <= page && page <= hi / 4096;
      bool claimed = view.has(j.llr + j.llr_stride + 4 * uint64_t(m) * t);
      if (hit != claimed) unknown_rows += hit, known_rows += !hit;
      else check(false, "scratch write error: row %d claimed %d with the failed page %d", t, claimed, hit);
    }
    check(r.code == KT_MODEL_WRITE_ERROR && unknown_rows > 0, "scratch write error: code %d, %d rows unknown", r.code,
          unknown_rows);
  }
  kt_model_set_caps(0);
}

void test_errors() {
  // one channel burst fails
  {
    kt_model_reset();
    job_spec_t j = small_job(16);
    uint64_t burst = j.chn + j.chn_stride + 48 * 16 * 2;  // layer 1, RB 2
    kt_model_err_add(burst + 100, burst + 100, 0, KT_MODEL_RESP_SLVERR);
    kt_model_result_t r = result_of(run_small(j));
    check(r.code == KT_MODEL_ABORTED && r.detail == 1 && r.addr == burst && r.addr_known && r.detail_known,
          "channel SLVERR: code %d detail %d addr %llx", r.code, r.detail, (unsigned long long)r.addr);
    check(r.error_log == 1 && !r.halts, "channel SLVERR: log %d halts %d", r.error_log, r.halts);
    std::map<uint64_t, uint8_t> claimed = claimed_bytes();
    check(claimed.size() == 124, "aborted job: %zu bytes claimed", claimed.size());
    uint32_t sum = 0;
    for (int n = 0x10; n < 0x80; n++)
      if (n < 0x1C || n >= 0x20) sum |= claimed[j.status + n];
    check(sum == 0, "aborted job: counts not zero");
  }

  // a channel row of 64 antennas above 8 layers is read in halves, so a failing burst of the
  // second half starts at the half or at the 4 KB page of the failing byte
  {
    kt_model_reset();
    job_spec_t j = small_job(64);
    j.u = 12;
    default_strides(j);
    uint64_t half = j.chn + j.chn_stride + 48 * 64 * 2 + 24 * 64;  // layer 1, RB 2, subcarrier 6
    uint64_t burst = std::max(half, (half + 100) & ~uint64_t(4095));
    kt_model_err_add(half + 100, half + 100, 0, KT_MODEL_RESP_SLVERR);
    kt_model_result_t r = result_of(run_small(j));
    check(r.code == KT_MODEL_ABORTED && r.detail == 1 && r.addr == burst && r.addr_known,
          "split channel SLVERR: code %d detail %d addr %llx, expected %llx", r.code, r.detail,
          (unsigned long long)r.addr, (unsigned long long)burst);
  }

  // a broken RLAST on a sample burst ends the job with SEQUENCE_ERROR at the burst's start
  for (int resp : {int(KT_MODEL_RESP_RLAST_EARLY), int(KT_MODEL_RESP_RLAST_LATE)}) {
    kt_model_reset();
    job_spec_t j = small_job(16);
    uint64_t burst = j.smp + 7 * uint64_t(j.smp_stride) + 48 * 16 * 1;  // symbol 7, RB 1
    kt_model_err_add(burst + 300, burst + 300, 0, resp);
    int handle = run_small(j);
    kt_model_result_t r = result_of(handle);
    int detail = resp - KT_MODEL_RESP_WITHHELD;
    check(r.code == KT_MODEL_SEQUENCE_ERROR && r.detail == detail && r.detail_known && r.addr_known && r.addr == burst &&
              r.error_log == 1,
          "RLAST fault %d: code %d detail %d", resp, r.code, r.detail);
    check(kt_model_job_accepts(handle, burst, detail) && !kt_model_job_accepts(handle, 0, detail) &&
              !kt_model_job_accepts(handle, burst, 3 - detail) && !kt_model_job_accepts(handle, burst + 64, detail),
          "RLAST fault %d: accepted set wrong", resp);
    uint8_t data[64];
    uint64_t mask;
    kt_model_expect_line(j.status, data, &mask);
    uint64_t named = 0;
    for (int n = 0; n < 5; n++) named |= uint64_t(data[8 + n]) << (8 * n);
    check((mask & 0x1FFF) == 0x1FFF && data[4] == KT_MODEL_SEQUENCE_ERROR && data[5] == detail && named == burst,
          "RLAST fault %d: status mask %016llx", resp, (unsigned long long)mask);
  }

  // a sample run crossing a 4 KB boundary fails in its second burst
  {
    kt_model_reset();
    job_spec_t j = small_job(64);  // runs of 3072 bytes
    j.smp = 0x200000 + 4096 - 1024;
    uint64_t boundary = 0x200000 + 4096;
    kt_model_err_add(boundary + 64, boundary + 127, 0, KT_MODEL_RESP_DECERR);
    int handle = run_small(j);
    kt_model_result_t r = result_of(handle);
    check(r.code == KT_MODEL_ABORTED && r.detail == 2 && r.addr == boundary && r.addr_known,
          "4 KB split: code %d detail %d addr %llx", r.code, r.detail, (unsigned long long)r.addr);
    check(kt_model_job_accepts(handle, boundary, 2) && !kt_model_job_accepts(handle, j.smp, 2),
          "4 KB split: accepted addresses wrong");
  }

  // two failing bursts: either address is acceptable and the address bytes are not claimed
  {
    kt_model_reset();
    job_spec_t j = small_job(16);
    uint64_t first = j.chn + 48 * 16 * 1, second = j.smp + 5 * uint64_t(j.smp_stride) + 48 * 16 * 3;
    kt_model_err_add(first, first, 0, KT_MODEL_RESP_SLVERR);
    kt_model_err_add(second + 8, second + 8, 0, KT_MODEL_RESP_WITHHELD);
    int handle = run_small(j);
    kt_model_result_t r = result_of(handle);
    check(r.code == KT_MODEL_ABORTED && !r.addr_known && !r.detail_known, "two read errors: code %d known %d %d", r.code,
          r.addr_known, r.detail_known);
    check(kt_model_job_accepts(handle, first, 1) && kt_model_job_accepts(handle, second, 3) &&
              !kt_model_job_accepts(handle, first, 3) && !kt_model_job_accepts(handle, second + 64, 3),
          "two read errors: accepted set wrong");
    uint8_t data[64];
    uint64_t mask;
    kt_model_expect_line(j.status, data, &mask);
    check((mask & 0x1F20) == 0 && (mask & 0xE0DF) == 0xE0DF, "two read errors: status mask %016llx",
          (unsigned long long)mask);
  }

  // a descriptor fetch error writes nothing and halts
  {
    kt_model_reset();
    job_spec_t j = small_job(16);
    j.index = 3;
    uint64_t desc = j.ring + 3 * 256;
    kt_model_err_add(desc + 0x70, desc + 0x70, 0, KT_MODEL_RESP_SLVERR);
    int handle = run_small(j);
    kt_model_result_t r = result_of(handle);
    check(r.code == KT_MODEL_DESC_READ_ERROR && !r.status_written && r.halts && r.addr == desc && r.error_log == 1,
          "descriptor error: code %d written %d halts %d", r.code, r.status_written, r.halts);
    check(kt_model_expect_lines() == 0, "descriptor error: %d lines claimed", kt_model_expect_lines());

    // bytes 0x80 to 0xFF are not read
    kt_model_err_clear();
    kt_model_err_add(desc + 0x80, desc + 0xFF, 0, KT_MODEL_RESP_SLVERR);
    r = result_of(kt_model_run_job(j.ring, 3));
    check(r.code == KT_MODEL_OK, "descriptor upper half: code %d", r.code);
  }

  // a write error in one LLR line
  {
    kt_model_reset();
    job_spec_t j = small_job(16);
    j.llr_stride = 8192;
    j.llr = 0x800000;
    uint64_t hit = j.llr + 8192 + 4096 + 128;  // layer 1, second page
    kt_model_err_add(hit + 5, hit + 5, 1, KT_MODEL_RESP_SLVERR);
    j.mods[1] = 3;
    j.rbs = 4;  // layer 1 holds 4608 bytes, over two pages
    int handle = run_small(j);
    kt_model_result_t r = result_of(handle);
    check(r.code == KT_MODEL_WRITE_ERROR && r.detail == 1 && r.detail_known && !r.addr_known && r.error_log == 1,
          "write error: code %d detail %d", r.code, r.detail);
    check(kt_model_job_accepts(handle, hit, 1) && kt_model_job_accepts(handle, j.llr + 8192 + 4096, 1) &&
              !kt_model_job_accepts(handle, hit + 64, 1) && !kt_model_job_accepts(handle, j.llr + 8192, 1) &&
              !kt_model_job_accepts(handle, hit, 2),
          "write error: accepted set wrong");
    std::map<uint64_t, uint8_t> claimed = claimed_bytes();
    int in_page = 0, first_page = 0;
    for (auto &c : claimed) {
      in_page += c.first >= j.llr + 8192 + 4096 && c.first < j.llr + 8192 + 8192;
      first_page += c.first >= j.llr + 8192 && c.first < j.llr + 8192 + 4096;
    }
    check(in_page == 0 && first_page == 4096, "write error: %d bytes claimed in the failed page, %d in the page before",
          in_page, first_page);
    uint32_t counts = 0;
    for (int n = 0; n < 4; n++) counts |= claimed[j.status + 0x40 + n];
    check(counts != 0, "write error: SINR sum of layer 0 not kept");
  }

  // a failed status write
  {
    kt_model_reset();
    job_spec_t j = small_job(16);
    kt_model_err_add(j.status + 64, j.status + 64, 1, KT_MODEL_RESP_DECERR);
    int handle = run_small(j);
    kt_model_result_t r = result_of(handle);
    check(r.code == KT_MODEL_OK && r.status_failed && r.halts && r.error_log == 1,
          "status write error: code %d failed %d halts %d log %d", r.code, r.status_failed, r.halts, r.error_log);
    check(kt_model_job_accepts(handle, j.status, 2) && !kt_model_job_accepts(handle, j.status + 64, 2) &&
              !kt_model_job_accepts(handle, j.status, 1),
          "status write error: log entry address or detail wrong");
    uint8_t data[64];
    uint64_t mask;
    check(!kt_model_expect_line(j.status, data, &mask) && !kt_model_expect_line(j.status + 64, data, &mask),
          "status write error: status bytes claimed");
  }

  // a read error wins over a write error
  {
    kt_model_reset();
    job_spec_t j = small_job(16);
    kt_model_err_add(j.llr, j.llr, 1, KT_MODEL_RESP_SLVERR);
    kt_model_err_add(j.smp, j.smp, 0, KT_MODEL_RESP_SLVERR);
    kt_model_result_t r = result_of(run_small(j));
    check(r.code == KT_MODEL_ABORTED && r.addr == j.smp, "read and write error: code %d", r.code);
  }

  // overlapping buffers of two jobs leave the shared bytes unclaimed
  {
    kt_model_reset();
    job_spec_t a = small_job(16), b = small_job(16);
    b.index = 1;
    b.status = a.status + 128;
    b.fault = a.fault + 64;
    run_small(a);
    run_small(b);
    std::map<uint64_t, uint8_t> claimed = claimed_bytes();
    int shared = 0;
    for (uint64_t n = 64; n < 48 * 4; n++) shared += claimed.count(a.fault + n);
    check(shared == 0, "overlapping fault maps: %d shared bytes claimed", shared);
    check(claimed.count(a.fault) && claimed.count(b.fault + 48 * 4 - 1), "overlapping fault maps: own bytes dropped");
  }
}

// TRANSFORM-PRECODING IDFT
// Distance of v from the nearest rounding tie, so that a table built in other precision agrees.
double tie_distance(double v) { return std::fabs(v - std::floor(v) - 0.5); }

// butterfly gain g_r, 0 for a padding stage
int idft_gain(int r) {
  switch (r) {
    case 1:
      return 0;
    case 2:
      return 2;
    case 3:
    case 4:
    case 5:
      return 3;
    default:
      return 4;
  }
}

std::vector<int> idft_lengths() {
  std::vector<int> counts;
  for (int a = 1; a <= 270; a *= 2)
    for (int b = a; b <= 270; b *= 3)
      for (int c = b; c <= 270; c *= 5) counts.push_back(c);
  std::sort(counts.begin(), counts.end());
  return counts;
}

struct idft_error_t {
  double rms, peak, sigma;
};

// Direct double-precision unitary IDFT, exact output clamped to the 16-bit range before the
// difference is taken.
idft_error_t idft_error(const std::vector<int32_t> &in, const std::vector<int32_t> &out) {
  const int points = int(in.size() / 2);
  std::vector<cd> root(points);
  for (int k = 0; k < points; k++) root[k] = std::polar(1.0, 2.0 * M_PI * k / points);
  double sum_error = 0, peak = 0, sum_exact = 0;
  for (int n = 0; n < points; n++) {
    cd sum = 0;
    int index = 0;
    for (int k = 0; k < points; k++) {
      sum += cd(in[2 * k], in[2 * k + 1]) * root[index];
      index += n;
      if (index >= points) index -= points;
    }
    sum /= std::sqrt(double(points));
    const double exact[2] = {sum.real(), sum.imag()};
    for (int c = 0; c < 2; c++) {
      double error = out[2 * n + c] - std::min(std::max(exact[c], -32767.0), 32767.0);
      sum_error += error * error;
      sum_exact += exact[c] * exact[c];
      peak = std::max(peak, std::fabs(error));
    }
  }
  return {std::sqrt(sum_error / (2 * points)), peak, std::sqrt(sum_exact / (2 * points))};
}

// input of one kind, one component
int32_t idft_input(const std::string &kind, int points, int bin, double phase, int k, int c) {
  double angle = phase - 2 * M_PI * double(int64_t(bin) * k % points) / points;
  double wave = c ? std::sin(angle) : std::cos(angle);
  if (kind == "gauss") return int32_t(std::min(32767.0, std::max(-32767.0, std::round(2896.3 * gauss()))));
  if (kind == "low") return int32_t(std::round(3 * gauss()));
  if (kind == "uniform") return uniform(-32767, 32767);
  if (kind == "qpsk") return uniform(0, 1) ? 2896 : -2896;
  if (kind == "impulse") return k == bin ? uniform(-32767, 32767) : 0;
  if (kind == "corner") return c ? -32767 : 32767;
  if (kind == "spike") return int32_t(std::lround(30000 / std::sqrt(double(points)) * wave));
  if (kind.rfind("gather", 0) == 0) {
    // a full-scale tone on the L_s inputs of one butterfly group of stage s, low noise elsewhere
    int radix[KT_MODEL_IDFT_STAGES], span = 1;
    kt_model_idft_radices(points / 12, radix);
    for (int s = 0; s < kind.back() - '0'; s++) span *= radix[s];
    int stride = points / span;
    if (k % stride != bin % stride) return int32_t(std::lround(4 * gauss()));
    return int32_t(std::lround(std::min(32767.0, std::max(-32767.0, 32767.0 * std::sqrt(2.0) * wave))));
  }
  return wave >= 0 ? 32767 : -32767;
}

// Every length and kind against the direct transform, with the range figures the model reports.
void idft_against_direct(const std::vector<std::string> &kinds, int draws = 1) {
  std::vector<double> worst_rms(kinds.size()), worst_peak(kinds.size());
  int worst_exp = -100, least_shift = 100, worst_butterfly = 0, range_errors = 0;
  for (int rb : idft_lengths()) {
    const int points = 12 * rb;
    std::vector<int32_t> in(2 * points), out(2 * points);
    for (size_t kind = 0; kind < kinds.size(); kind++)
      for (int draw = 0; draw < draws; draw++) {
        const int bin = uniform(0, points - 1);
        const double phase = 2 * M_PI * uniform(0, 4095) / 4096;
        for (int k = 0; k < points; k++)
          for (int c = 0; c < 2; c++) in[2 * k + c] = idft_input(kinds[kind], points, bin, phase, k, c);

        kt_model_idft_info_t info;
        check(kt_model_idft(rb, in.data(), out.data(), &info) == 0, "idft: N_RB %d refused", rb);
        idft_error_t e = idft_error(in, out);
        double rms_limit = 0.45 + 1.5e-4 * e.sigma, peak_limit = 2.5 + 6e-4 * e.sigma;
        check(e.rms <= rms_limit && e.peak <= peak_limit, "idft: M %d %s error %.3f RMS %.3f peak, limits %.3f %.3f",
              points, kinds[kind].c_str(), e.rms, e.peak, rms_limit, peak_limit);
        worst_rms[kind] = std::max(worst_rms[kind], e.rms / rms_limit);
        worst_peak[kind] = std::max(worst_peak[kind], e.peak / peak_limit);

        for (int s = 0; s <= KT_MODEL_IDFT_STAGES; s++) worst_exp = std::max(worst_exp, int(info.frame_exp[s]));
        check(info.frame_exp[4] >= -84 && info.frame_exp[4] <= 9, "idft: M %d %s E_4 %d", points, kinds[kind].c_str(),
              info.frame_exp[4]);
        least_shift = std::min(least_shift, int(info.shift));
        worst_butterfly = std::max(worst_butterfly, int(info.peak_butterfly));
        range_errors += info.range_errors;
      }
  }
  for (size_t kind = 0; kind < kinds.size(); kind++)
    std::printf("idft %-8s: worst RMS %.2f and worst peak %.2f of their limits over %d draws\n", kinds[kind].c_str(),
                worst_rms[kind], worst_peak[kind], 53 * draws);
  std::printf("idft: largest frame exponent %d, least normalization shift %d, largest butterfly output %.3f of 2^22\n",
              worst_exp, least_shift, worst_butterfly / 4194304.0);
  check(range_errors == 0, "idft: %d values outside their widths", range_errors);
  check(least_shift >= 13, "idft: normalization shift %d below 13", least_shift);
  check(worst_butterfly <= 0.89 * 4194304, "idft: butterfly output %d above 0.89 2^22", worst_butterfly);
}

void test_idft() {
  // supported lengths
  std::vector<int> counts = idft_lengths();
  check(counts.size() == 53, "idft: %zu supported N_RB values, expected 53", counts.size());
  int32_t radix[KT_MODEL_IDFT_STAGES];
  int accepted = 0;
  for (int rb = -1; rb <= 300; rb++) {
    bool listed = std::count(counts.begin(), counts.end(), rb) > 0;
    bool model = kt_model_idft_radices(rb, radix) >= 0;
    accepted += model;
    check(listed == model, "idft: N_RB %d %s by the model", rb, model ? "accepted" : "refused");
  }
  check(accepted == 53, "idft: model accepts %d N_RB values", accepted);
  std::vector<int32_t> probe(2 * KT_MODEL_IDFT_MAX_POINTS, 5), untouched(probe);
  check(kt_model_idft(7, probe.data(), untouched.data(), nullptr) == -1 && untouched == probe,
        "idft: N_RB 7 not refused or output written");

  // factorization and the exponent bound it implies
  for (int rb : counts) {
    const int points = 12 * rb;
    int stages = kt_model_idft_radices(rb, radix);
    int product = 1, gain = 0, padding = 0;
    bool order = true;
    for (int s = 0; s < KT_MODEL_IDFT_STAGES; s++) {
      product *= radix[s];
      gain += idft_gain(radix[s]);
      if (radix[s] == 1) padding++;
      else if (padding) order = false;
      if (s > 0 && radix[s] > radix[s - 1]) order = false;
      check(radix[s] >= 1 && radix[s] <= 10 && radix[s] != 7, "idft: M %d radix %d", points, radix[s]);
    }
    check(product == points && order && stages == 4 - padding, "idft: M %d factors as %d %d %d %d", points, radix[0],
          radix[1], radix[2], radix[3]);
    // The input has 16 bits, so h is at least 7 in the first stage and at least 0 after it.
    int t = 0;
    while ((1 << (2 * t)) < points) t++;
    check(gain - 7 <= 9 && 16 + t - (gain - 7) >= 13, "idft: M %d allows E up to %d, shift %d", points, gain - 7,
          16 + t - (gain - 7));
    double norm = std::ldexp(1.0, 16 + t) / std::sqrt(double(points));
    check(tie_distance(norm) > 1e-6 && norm >= 65536 && norm < 131072, "idft: M %d normalization %.6f", points, norm);
  }
  kt_model_idft_radices(270, radix);
  check(radix[0] == 10 && radix[1] == 9 && radix[2] == 9 && radix[3] == 4, "idft: 3,240 factors as %d %d %d %d", radix[0],
        radix[1], radix[2], radix[3]);
  kt_model_idft_radices(256, radix);
  check(radix[0] == 8 && radix[1] == 8 && radix[2] == 8 && radix[3] == 6, "idft: 3,072 factors as %d %d %d %d", radix[0],
        radix[1], radix[2], radix[3]);

  // tables clear of rounding ties
  int ties = 0;
  for (int k = 0; k < 1024; k++) {
    double angle = 2 * M_PI * k / 1024, fine = 2 * M_PI * k / 1048576;
    if (k < 256) ties += tie_distance(524288 * std::cos(angle)) < 1e-6 || tie_distance(524288 * std::sin(angle)) < 1e-6;
    ties += tie_distance(524288 * std::cos(fine)) < 1e-6 || tie_distance(524288 * std::sin(fine)) < 1e-6;
  }
  for (int r = 1; r <= 10; r++)
    for (int e = 0; e < r; e++) {
      double c = 524288 * std::cos(2 * M_PI * e / r), s = 524288 * std::sin(2 * M_PI * e / r);
      ties += (tie_distance(c) < 1e-6 && std::fabs(c - std::round(c)) > 1e-6) ||
              (tie_distance(s) < 1e-6 && std::fabs(s - std::round(s)) > 1e-6);
    }
  check(ties == 0, "idft: %d table entries within 1e-6 of a rounding tie", ties);

  // twiddle within 3.5 LSB per component
  double twiddle_worst = 0;
  int twiddle_bad = 0;
  for (uint64_t n = 0; n < (uint64_t(1) << 20) + 100000; n++) {
    uint32_t phase = n < (uint64_t(1) << 20) ? uint32_t(n << 12) : uint32_t(rng());
    int32_t re, im;
    kt_model_idft_twiddle(phase, &re, &im);
    double angle = 2 * M_PI * (phase / 4294967296.0);
    double error = std::max(std::fabs(re - 524288 * std::cos(angle)), std::fabs(im - 524288 * std::sin(angle)));
    twiddle_worst = std::max(twiddle_worst, error);
    twiddle_bad += error > 3.5;
  }
  std::printf("idft twiddle: worst component error %.3f LSB\n", twiddle_worst);
  check(twiddle_bad == 0, "idft: %d twiddles more than 3.5 LSB off", twiddle_bad);

  // zero in, zero out
  for (int rb : counts) {
    std::vector<int32_t> in(24 * rb, 0), out(24 * rb, 1);
    kt_model_idft(rb, in.data(), out.data(), nullptr);
    check(std::count(out.begin(), out.end(), 0) == 24 * rb, "idft: N_RB %d zero input gives a non-zero output", rb);
  }

  idft_against_direct({"gauss", "low", "uniform", "qpsk", "impulse", "corner", "spike"});
}

// Full-scale corners that add up in phase at one output, which saturates far beyond 16 bits, at eight
// bins and phases per length.
void test_idft_saturation() { idft_against_direct({"tone"}, 8); }

// Inputs that gather the frame's energy into the partial sums of one stage. The other values then
// carry the rounding of a frame exponent set by those sums, which grows with sqrt(M) sigma.
void test_idft_gathered() { idft_against_direct({"gather1", "gather2", "gather3"}, 4); }

// PRECODER EXPORT
// Eigenvalues of a Hermitian matrix by cyclic Jacobi rotations of its real symmetric form
// [[Re, -Im], [Im, Re]], which holds every eigenvalue twice.
std::vector<double> hermitian_eigenvalues(const std::vector<cd> &m, int n) {
  const int size = 2 * n;
  std::vector<double> s(size * size);
  double scale = 0;
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      cd v = 0.5 * (m[i * n + j] + std::conj(m[j * n + i]));
      s[i * size + j] = s[(i + n) * size + j + n] = v.real();
      s[i * size + j + n] = -v.imag();
      s[(i + n) * size + j] = v.imag();
      scale += std::norm(v);
    }
  for (int sweep = 0; sweep < 100; sweep++) {
    double off = 0;
    for (int p = 0; p < size; p++)
      for (int q = p + 1; q < size; q++) off += s[p * size + q] * s[p * size + q];
    if (off <= 1e-32 * scale) break;
    for (int p = 0; p < size; p++)
      for (int q = p + 1; q < size; q++) {
        double apq = s[p * size + q];
        if (apq == 0) continue;
        double theta = (s[q * size + q] - s[p * size + p]) / (2 * apq);
        double t = (theta >= 0 ? 1.0 : -1.0) / (std::fabs(theta) + std::sqrt(theta * theta + 1));
        double c = 1 / std::sqrt(t * t + 1), sn = t * c;
        for (int k = 0; k < size; k++) {
          double akp = s[k * size + p], akq = s[k * size + q];
          s[k * size + p] = c * akp - sn * akq;
          s[k * size + q] = sn * akp + c * akq;
        }
        for (int k = 0; k < size; k++) {
          double apk = s[p * size + k], aqk = s[q * size + k];
          s[p * size + k] = c * apk - sn * aqk;
          s[q * size + k] = sn * apk + c * aqk;
        }
      }
  }
  std::vector<double> values(size);
  for (int k = 0; k < size; k++) values[k] = s[k * size + k];
  std::sort(values.begin(), values.end());
  return values;
}

// 2-norm condition number of a Hermitian matrix, infinite unless positive definite
double condition(const std::vector<cd> &m, int n) {
  std::vector<double> values = hermitian_eigenvalues(m, n);
  return values.front() > 0 ? values.back() / values.front() : INFINITY;
}

// One RB's subcarrier 6 through ingress, the Gram array and the Cholesky engine.
struct precoder_run_t {
  int b = 0, u = 0;
  int32_t noise_mant = 0, noise_exp = 0;
  std::vector<int32_t> hs, ys, a, mf, x, w;
  int32_t eh = 0, ey = 0, cc = 0, cs = 0, zc = 0, f = 0, xe = 0, loaded = 0, failed = 0, ew = 0;
  int32_t le[16] = {}, noise[16] = {}, noise_shift[16] = {};
  uint32_t header = 0;
  kt_model_precoder_info_t info = {};

  bool valid(int i) const { return !(zc >> i & 1); }
  cd hp(int antenna, int layer) const {
    return cd(hs[KT_MODEL_H_INDEX(layer, antenna)], hs[KT_MODEL_H_INDEX(layer, antenna) + 1]);
  }
  cd weight(int antenna, int layer) const {
    return cd(w[KT_MODEL_W_INDEX(antenna, layer)], w[KT_MODEL_W_INDEX(antenna, layer) + 1]) * std::ldexp(1.0, ew);
  }
  void export_weights() {
    header = kt_model_precoder(b, u, hs.data(), eh, le, zc, cc, x.data(), xe, loaded, failed, w.data(), &ew, &info);
  }
};

precoder_run_t precoder_stages(const subcarrier_t &sc, int32_t noise_mant, int32_t noise_exp) {
  precoder_run_t r;
  r.b = sc.b;
  r.u = sc.u;
  r.noise_mant = noise_mant;
  r.noise_exp = noise_exp;
  r.hs.assign(KT_MODEL_H_WORDS, 0);
  r.ys.assign(KT_MODEL_Y_WORDS, 0);
  r.a.assign(KT_MODEL_A_WORDS, 0);
  r.mf.assign(KT_MODEL_MF_WORDS, 0);
  r.x.assign(KT_MODEL_A_WORDS, 0);
  r.w.assign(KT_MODEL_W_WORDS, 0);
  kt_model_ingress(r.b, r.u, sc.h.data(), sc.y.data(), &r.eh, &r.ey, &r.cc, &r.cs, &r.zc, r.hs.data(), r.ys.data());
  kt_model_gram(r.b, r.u, r.hs.data(), r.ys.data(), r.eh, r.zc, noise_mant, noise_exp, r.a.data(), r.mf.data(), r.le,
                r.noise, r.noise_shift, &r.f);
  kt_model_chol(r.u, r.a.data(), r.x.data(), &r.xe, &r.loaded, &r.failed);
  return r;
}

// aligned noise nq of the Gram array
double aligned_noise(const precoder_run_t &r) {
  int shift = r.noise_exp + 2 * r.eh;
  double nq = shift >= 0 ? std::ldexp(double(r.noise_mant), shift)
                         : std::floor((r.noise_mant + std::ldexp(1.0, -shift - 1)) / std::ldexp(1.0, -shift));
  return std::min(nq, std::ldexp(1.0, 38) - 1);
}

std::vector<int> valid_layers(const precoder_run_t &r) {
  std::vector<int> layers;
  for (int i = 0; i < r.u; i++)
    if (r.valid(i)) layers.push_back(i);
  return layers;
}

// Regularized Gram matrix Ar of the valid layers in units of H', with the loading when LOADED.
std::vector<cd> reference_gram(const precoder_run_t &r, const std::vector<int> &layers) {
  const int n = int(layers.size());
  const double nq = aligned_noise(r);
  std::vector<cd> ar(n * n);
  for (int p = 0; p < n; p++)
    for (int q = 0; q < n; q++) {
      cd sum = 0;
      for (int antenna = 0; antenna < r.b; antenna++) sum += std::conj(r.hp(antenna, layers[p])) * r.hp(antenna, layers[q]);
      if (p == q) sum += nq + (r.loaded ? std::ldexp(1.0, 2 * r.le[layers[p]] - 8) : 0.0);
      ar[p * n + q] = sum;
    }
  return ar;
}

// Frobenius distance of the exported weights from conj(H' Y) 2^eH, with Y an inverse in units of H'
// over the valid layers. Weights of other layers must be zero.
double weight_error(const precoder_run_t &r, const std::vector<int> &layers, const std::vector<cd> &inverse) {
  const int n = int(layers.size());
  double sum = 0;
  for (int antenna = 0; antenna < r.b; antenna++)
    for (int q = 0; q < n; q++) {
      cd product = 0;
      for (int p = 0; p < n; p++) product += r.hp(antenna, layers[p]) * inverse[p * n + q];
      sum += std::norm(r.weight(antenna, layers[q]) - std::conj(product) * std::ldexp(1.0, r.eh));
    }
  return std::sqrt(sum);
}

// The header, the zero weights of layers that are not valid, the block words and the claims that
// hold for every inverse from the Cholesky engine.
void check_precoder_export(const char *name, int n, const precoder_run_t &r) {
  uint32_t header = (uint32_t(r.ew) & 0xFF) | uint32_t(r.loaded) << 8 | uint32_t(r.failed) << 9 |
                    uint32_t(r.cc != 0) << 10 | uint32_t(r.zc) << 16;
  check(r.header == header, "precoder %s %d: header %08x, expected %08x", name, n, r.header, header);

  // EW from the diagonal of X: G is the largest ceil(g_i / 2) with 2^(n_i) just above Re X(i, i)
  bool any = false;
  int g_top = 0;
  for (int i = 0; i < r.u; i++) {
    if (!r.valid(i)) continue;
    int bits = 1;
    if (r.x[KT_MODEL_A_INDEX(i, i)] > 0) std::frexp(double(r.x[KT_MODEL_A_INDEX(i, i)]), &bits);
    int g = std::max(bits, 1) + r.xe - 2 * r.le[i] + 2 * r.eh;
    g_top = any ? std::max(g_top, int(std::ceil(g / 2.0))) : int(std::ceil(g / 2.0));
    any = true;
  }
  int ew = !any || r.failed ? 0 : g_top - 15;
  check(r.ew == ew, "precoder %s %d: EW %d, expected %d", name, n, r.ew, ew);
  check(r.ew >= -59 && r.ew <= 9, "precoder %s %d: EW %d outside -59 to 9", name, n, r.ew);
  check(r.info.sum_bits <= 39, "precoder %s %d: |S| needs %d bits", name, n, r.info.sum_bits);
  for (int i = 0; i < r.u; i++) {
    if (r.valid(i) && !r.failed)
      check(r.info.shift[i] >= 1, "precoder %s %d: s_%d is %d before its limits", name, n, i, r.info.shift[i]);
    if (!r.valid(i) || r.failed)
      for (int antenna = 0; antenna < r.b; antenna++)
        check(r.w[KT_MODEL_W_INDEX(antenna, i)] == 0 && r.w[KT_MODEL_W_INDEX(antenna, i) + 1] == 0,
              "precoder %s %d: weight (%d, %d) of a layer that is not valid is not zero", name, n, antenna, i);
  }

  std::vector<uint32_t> words(KT_MODEL_PRECODER_MAX_WORDS, 0xDEADBEEF);
  int count = kt_model_precoder_block(r.b, r.u, r.header, r.w.data(), words.data());
  check(count == 16 + r.b * r.u, "precoder %s %d: block of %d words", name, n, count);
  check(words[0] == r.header, "precoder %s %d: block header %08x", name, n, words[0]);
  for (int k = 1; k < 16; k++) check(words[k] == 0, "precoder %s %d: header line word %d is %08x", name, n, k, words[k]);
  for (int antenna = 0; antenna < r.b; antenna++)
    for (int i = 0; i < r.u; i++) {
      uint32_t word = uint32_t(uint16_t(r.w[KT_MODEL_W_INDEX(antenna, i)])) |
                      uint32_t(uint16_t(r.w[KT_MODEL_W_INDEX(antenna, i) + 1])) << 16;
      check(words[16 + antenna * r.u + i] == word, "precoder %s %d: block word of (%d, %d)", name, n, antenna, i);
    }
}

void test_precoder() {
  // block addresses: 64 + 4 B U bytes per RB from the base with bits 5:0 cleared
  for (int b : {16, 32, 64})
    for (int u = 1; u <= 16; u++) {
      uint64_t base = 0xFF'FFFF'F000ull + 0x25;
      uint64_t want = (0xFF'FFFF'F000ull + 5 * (64 + 4 * uint64_t(b) * u)) & 0xFF'FFFF'FFFFull;
      check(kt_model_precoder_addr(base, b, u, 5) == want, "precoder address of RB 5 at B %d U %d", b, u);
    }

  // Directed values with X given directly. With e = 17 the channel enters hn unchanged, and with
  // X(i, i) = 2^16, xe = -16 and eH = 0 every layer has g = -33, so EW = -31, c = -50 and s = 19.
  // Weights are then rnd(8 X / 2^16, 3) of the entries below, ties included.
  {
    precoder_run_t r;
    r.b = 16;
    r.u = 2;
    r.hs.assign(KT_MODEL_H_WORDS, 0);
    r.x.assign(KT_MODEL_A_WORDS, 0);
    r.w.assign(KT_MODEL_W_WORDS, 0);
    r.le[0] = r.le[1] = 17;
    r.xe = -16;
    r.hs[KT_MODEL_H_INDEX(0, 0)] = 8;        // H'(0, 0) = 8
    r.hs[KT_MODEL_H_INDEX(1, 1)] = 8;        // H'(1, 1) = 8
    r.hs[KT_MODEL_H_INDEX(0, 2)] = 4;        // H'(2, 0) = 4 + 12j
    r.hs[KT_MODEL_H_INDEX(0, 2) + 1] = 12;
    r.hs[KT_MODEL_H_INDEX(0, 3)] = -4;       // H'(3, 0) = -4 - 12j
    r.hs[KT_MODEL_H_INDEX(0, 3) + 1] = -12;
    r.x[KT_MODEL_A_INDEX(0, 0)] = 1 << 16;
    r.x[KT_MODEL_A_INDEX(1, 1)] = 1 << 16;
    r.x[KT_MODEL_A_INDEX(0, 1)] = 1 << 15;   // X(0, 1) = (1 + j) 2^15
    r.x[KT_MODEL_A_INDEX(0, 1) + 1] = 1 << 15;
    r.x[KT_MODEL_A_INDEX(1, 0)] = 12345;     // the lower triangle is never read
    r.x[KT_MODEL_A_INDEX(1, 0) + 1] = -777;
    r.export_weights();
    check(r.ew == -31 && r.header == 0xE1, "precoder directed: EW %d header %08x", r.ew, r.header);
    // S(0, 1) = 8 X(0, 1) = 2^18 (1 + j) rounds to 1 + j, and S(1, 0) = 8 conj(X(0, 1)) = 2^18 (1 - j)
    // rounds to 1 + 0j, because a tie rounds up. The block holds the conjugates.
    const int32_t want[4][2][2] = {{{1, 0}, {1, -1}},
                                   {{1, 0}, {1, 0}},
                                   {{1, -2}, {0, -1}},  // S(2, 1) = (4 + 12j)(1 + j) 2^15 = (-1 + 2j) 2^18
                                   {{0, 1}, {1, 1}}};   // S(3, 1) = (1 - 2j) 2^18
    for (int antenna = 0; antenna < 4; antenna++)
      for (int i = 0; i < 2; i++)
        check(r.w[KT_MODEL_W_INDEX(antenna, i)] == want[antenna][i][0] &&
                  r.w[KT_MODEL_W_INDEX(antenna, i) + 1] == want[antenna][i][1],
              "precoder directed: weight (%d, %d) is %d%+dj, expected %d%+dj", antenna, i,
              r.w[KT_MODEL_W_INDEX(antenna, i)], r.w[KT_MODEL_W_INDEX(antenna, i) + 1], want[antenna][i][0],
              want[antenna][i][1]);

    // H' = 2^14 at e = 15 gives hn = 2^16. X(0, 0) = 2^17 - 1 with xe = -15 and eH = 1 gives EW = -28
    // and s = 18, so the weight rnd(2^17 - 1, 2) = 2^15 saturates to 32767.
    std::fill(r.hs.begin(), r.hs.end(), 0);
    std::fill(r.x.begin(), r.x.end(), 0);
    r.u = 1;
    r.le[0] = 15;
    r.eh = 1;
    r.xe = -15;
    r.hs[KT_MODEL_H_INDEX(0, 5)] = 1 << 14;
    r.x[KT_MODEL_A_INDEX(0, 0)] = (1 << 17) - 1;
    r.export_weights();
    check(r.ew == -28 && r.w[KT_MODEL_W_INDEX(5, 0)] == 32767 && r.w[KT_MODEL_W_INDEX(5, 0) + 1] == 0 &&
              r.info.saturated == 1,
          "precoder directed saturation: EW %d weight %d%+dj, %d saturated", r.ew, r.w[KT_MODEL_W_INDEX(5, 0)],
          r.w[KT_MODEL_W_INDEX(5, 0) + 1], r.info.saturated);
  }

  // Random subcarriers with spread layer powers, noise and exponents at both ends. Each is held
  // against the float value of the engine's own inverse (the hn and output terms of the bound),
  // and a correctly rounded inverse of A' against the full bound where the bound is claimed.
  int cases = 0, claimed = 0, loaded_cases = 0, loaded_claimed = 0, clipped_cases = 0, zero_cases = 0, saturated = 0;
  int sum_bits = 0, least_shift = 100;
  double worst_float = 0, worst_claimed = 0, worst_unclaimed = 0, worst_engine = 0;
  int ew_low = 100, ew_high = -100, eh_low = 100, eh_high = -100;
  for (int n = 0; n < 600; n++) {
    int b = 16 << uniform(0, 2);
    int u = n % 10 == 0 ? uniform(1, 16) : uniform(1, std::min(16, b / 2));
    subcarrier_t sc;
    random_subcarrier(sc, b, u, std::ldexp(1.0, uniform(0, 12)));
    if (n % 3 == 0)
      for (int l = 0; l < u; l++) {
        int drop = uniform(0, 8);
        for (int antenna = 0; antenna < b; antenna++)
          for (int c = 0; c < 2; c++) sc.h[KT_MODEL_H_INDEX(l, antenna) + c] >>= drop;
      }
    for (int32_t &v : sc.h) v = std::max(-32767, std::min(32766, v));
    if (n % 13 == 0) sc.h[KT_MODEL_H_INDEX(uniform(0, u - 1), uniform(0, b - 1))] = 32767;
    if (n % 11 == 0 && u > 1) {
      int l = uniform(0, u - 1);
      for (int antenna = 0; antenna < b; antenna++) sc.h[KT_MODEL_H_INDEX(l, antenna)] = sc.h[KT_MODEL_H_INDEX(l, antenna) + 1] = 0;
    }
    if (n % 17 == 0 && u > 1) {
      for (int antenna = 0; antenna < b; antenna++)
        for (int c = 0; c < 2; c++) sc.h[KT_MODEL_H_INDEX(1, antenna) + c] = sc.h[KT_MODEL_H_INDEX(0, antenna) + c];
    }
    int32_t mant = 0, exp = 0;
    if (n % 17 != 0) encode_noise(std::ldexp(1.0, uniform(-10, 40)), mant, exp);

    precoder_run_t r = precoder_stages(sc, mant, exp);
    if (r.failed) continue;
    r.export_weights();
    check_precoder_export("random", n, r);
    cases++;
    loaded_cases += r.loaded;
    clipped_cases += r.cc != 0;
    zero_cases += r.zc != 0;
    saturated += r.info.saturated;
    ew_low = std::min(ew_low, int(r.ew));
    ew_high = std::max(ew_high, int(r.ew));
    eh_low = std::min(eh_low, int(r.eh));
    eh_high = std::max(eh_high, int(r.eh));
    sum_bits = std::max(sum_bits, int(r.info.sum_bits));
    for (int i = 0; i < u; i++)
      if (r.valid(i)) least_shift = std::min(least_shift, int(r.info.shift[i]));

    std::vector<int> layers = valid_layers(r);
    const int m = int(layers.size());
    if (m == 0) continue;

    // against the float value of the engine's inverse
    std::vector<cd> xv(m * m), xs(m * m);
    double trace = 0;
    for (int p = 0; p < m; p++)
      for (int q = 0; q < m; q++) {
        int i = layers[p], j = layers[q];
        cd v(r.x[KT_MODEL_A_INDEX(i, j)], r.x[KT_MODEL_A_INDEX(i, j) + 1]);
        xs[p * m + q] = v;
        xv[p * m + q] = v * std::ldexp(1.0, r.xe - r.le[i] - r.le[j]);
        if (p == q) trace += xv[p * m + q].real();
      }
    double t_x = std::ldexp(std::sqrt(trace), r.eh);
    double kappa_x = condition(xs, m);
    double output_term = std::sqrt(b * u / 2.0) * std::ldexp(1.0, r.ew);
    double bound_x = std::sqrt(kappa_x * b * u) * std::ldexp(1.0, -15) / std::sqrt(2.0) * t_x + output_term;
    double error_x = weight_error(r, layers, xv);
    check(error_x <= bound_x, "precoder random %d (B %d U %d): error %.4g against the engine's inverse, bound %.4g",
          n, b, u, error_x, bound_x);
    worst_float = std::max(worst_float, error_x / bound_x);

    // full bound with a correctly rounded inverse of A' (plus the loading)
    std::vector<cd> scaled(m * m);
    for (int p = 0; p < m; p++)
      for (int q = 0; q < m; q++) {
        int i = std::min(layers[p], layers[q]), j = std::max(layers[p], layers[q]);
        cd v(r.a[KT_MODEL_A_INDEX(i, j)] / 131072.0, r.a[KT_MODEL_A_INDEX(i, j) + 1] / 131072.0);
        scaled[p * m + q] = layers[p] <= layers[q] ? v : std::conj(v);
        if (p == q && r.loaded) scaled[p * m + q] += std::ldexp(1.0, -8);
      }
    std::vector<cd> exact = invert(scaled, m);
    double peak = 0;
    for (const cd &v : exact) peak = std::max({peak, std::fabs(v.real()), std::fabs(v.imag())});
    int xe = int(std::floor(std::log2(peak))) - 16;
    precoder_run_t rounded = r;
    std::fill(rounded.x.begin(), rounded.x.end(), 0);
    for (int p = 0; p < m; p++)
      for (int q = p; q < m; q++) {
        cd v = exact[p * m + q] * std::ldexp(1.0, -xe);
        int32_t re = int32_t(std::max(-131071.0, std::min(131071.0, std::floor(v.real() + 0.5))));
        int32_t im = p == q ? 0 : int32_t(std::max(-131071.0, std::min(131071.0, std::floor(v.imag() + 0.5))));
        rounded.x[KT_MODEL_A_INDEX(layers[p], layers[q])] = re;
        rounded.x[KT_MODEL_A_INDEX(layers[p], layers[q]) + 1] = im;
        rounded.x[KT_MODEL_A_INDEX(layers[q], layers[p])] = re;
        rounded.x[KT_MODEL_A_INDEX(layers[q], layers[p]) + 1] = -im;
      }
    rounded.xe = xe;
    rounded.export_weights();
    check_precoder_export("rounded", n, rounded);

    std::vector<cd> ar = reference_gram(r, layers), ar_scaled(m * m);
    for (int p = 0; p < m; p++)
      for (int q = 0; q < m; q++) ar_scaled[p * m + q] = ar[p * m + q] * std::ldexp(1.0, -r.le[layers[p]] - r.le[layers[q]]);
    std::vector<cd> ar_inverse = invert(ar, m);
    double kappa = condition(ar_scaled, m);
    double trace_ref = 0;
    for (int p = 0; p < m; p++) trace_ref += ar_inverse[p * m + p].real();
    double t = std::ldexp(std::sqrt(trace_ref), r.eh);
    double first = std::pow(kappa, 1.5) * u * std::ldexp(1.0, -14) / std::sqrt(2.0);
    double eps = first + std::sqrt(kappa) * u * std::ldexp(1.0, -16) * std::sqrt(2.0) +
                 std::sqrt(kappa * b * u) * std::ldexp(1.0, -16) * std::sqrt(2.0);
    double bound = eps * t + std::sqrt(b * u / 2.0) * std::ldexp(1.0, rounded.ew);
    double error = weight_error(rounded, layers, ar_inverse);
    double engine_bound = eps * t + output_term;
    if (first <= 0.125) {
      claimed++;
      loaded_claimed += r.loaded;
      check(error <= bound, "precoder rounded %d (B %d U %d, kappa %.3g): error %.4g, bound %.4g", n, b, u, kappa,
            error, bound);
      worst_claimed = std::max(worst_claimed, error / bound);
      worst_engine = std::max(worst_engine, weight_error(r, layers, ar_inverse) / engine_bound);
    } else {
      worst_unclaimed = std::max(worst_unclaimed, error / bound);
    }
  }
  std::printf("precoder: %d random RBs (%d LOADED, %d clipped, %d with zero columns), eH %d to %d, EW %d to %d, "
              "%d saturated weight components\n",
              cases, loaded_cases, clipped_cases, zero_cases, eh_low, eh_high, ew_low, ew_high, saturated);
  std::printf("precoder: |S| up to %d bits, least s_i before its limits %d\n", sum_bits, least_shift);
  std::printf("precoder: worst error %.3f of the hn and output terms against the engine's own inverse\n", worst_float);
  std::printf("precoder: %d RBs inside the bound's claim (%d LOADED), worst error %.3f of the bound with a correctly rounded "
              "inverse; outside the claim the worst is %.3f of it (not checked)\n",
              claimed, loaded_claimed, worst_claimed, worst_unclaimed);
  std::printf("precoder: with the engine's inverse the worst error is %.3f of the bound (not checked, the engine adds "
              "its own error)\n",
              worst_engine);
  check(cases >= 500 && claimed >= 300 && loaded_cases >= 10 && clipped_cases >= 10 && zero_cases >= 10,
        "precoder: too few cases of a kind (%d, %d claimed, %d LOADED, %d clipped, %d zero columns)", cases, claimed,
        loaded_cases, clipped_cases, zero_cases);
  check(eh_low == 0 && eh_high >= 13, "precoder: channel exponents %d to %d do not reach both ends", eh_low, eh_high);

  // FAILED: X zero from an indefinite A', with the channel of a healthy subcarrier
  {
    subcarrier_t sc;
    random_subcarrier(sc, 32, 2, 3000);
    precoder_run_t r = precoder_stages(sc, 0, 0);
    std::vector<int32_t> indefinite(KT_MODEL_A_WORDS, 0);
    indefinite[KT_MODEL_A_INDEX(0, 0)] = 1 << 16;
    indefinite[KT_MODEL_A_INDEX(1, 1)] = 1 << 16;
    indefinite[KT_MODEL_A_INDEX(0, 1)] = (1 << 17) - 1;
    kt_model_chol(2, indefinite.data(), r.x.data(), &r.xe, &r.loaded, &r.failed);
    check(r.failed == 1 && r.loaded == 1, "precoder FAILED: engine gave loaded %d failed %d", r.loaded, r.failed);
    r.export_weights();
    check_precoder_export("failed", 0, r);
    check(r.ew == 0 && (r.header & 0x300) == 0x300, "precoder FAILED: EW %d header %08x", r.ew, r.header);
    bool zero = true;
    for (int32_t v : r.w) zero &= v == 0;
    check(zero, "precoder FAILED: weights not zero");
  }

  // every layer a zero column: no valid layer, so EW is 0 and every weight is zero
  {
    subcarrier_t sc;
    random_subcarrier(sc, 16, 3, 1000);
    std::fill(sc.h.begin(), sc.h.end(), 0);
    precoder_run_t r = precoder_stages(sc, 1000, 0);
    r.export_weights();
    check_precoder_export("all zero", 0, r);
    check(r.ew == 0 && r.header == 0x0007'0000, "precoder all zero columns: EW %d header %08x", r.ew, r.header);
  }

  // Downlink through H^T at 30 dB: the exported weights deliver each stream with the others
  // suppressed, and the same weights without the conjugate do not.
  double worst_sir = -1e9, best_plain = -1e9;
  for (int n = 0; n < 20; n++) {
    subcarrier_t sc;
    random_subcarrier(sc, 64, 8, 1500);
    int32_t mant, exp;
    encode_noise(2 * 1500.0 * 1500.0 * 1e-3, mant, exp);
    precoder_run_t r = precoder_stages(sc, mant, exp);
    r.export_weights();
    double plain_leak = 0, plain_own = 0;
    for (int i = 0; i < 8; i++) {
      double own = 0, leak = 0, plain_i_own = 0, plain_i_leak = 0;
      for (int j = 0; j < 8; j++) {
        cd sum = 0, plain = 0;
        for (int antenna = 0; antenna < 64; antenna++) {
          cd h(sc.h[KT_MODEL_H_INDEX(i, antenna)], sc.h[KT_MODEL_H_INDEX(i, antenna) + 1]);
          sum += h * r.weight(antenna, j);
          plain += h * std::conj(r.weight(antenna, j));
        }
        (i == j ? own : leak) += std::norm(sum);
        (i == j ? plain_i_own : plain_i_leak) += std::norm(plain);
      }
      check(std::fabs(own - 1) < 0.05, "precoder downlink %d: user %d receives its stream at power %.4f", n, i, own);
      worst_sir = std::max(worst_sir, 10 * std::log10(leak / own));
      plain_own += plain_i_own;
      plain_leak += plain_i_leak;
    }
    best_plain = std::max(best_plain, 10 * std::log10(plain_leak / plain_own));
  }
  std::printf("precoder: downlink leak at most %.1f dB below the own stream; without the conjugate the leak is "
              "%.1f dB above it at least\n",
              -worst_sir, best_plain);
  check(worst_sir < -30, "precoder downlink: leak %.1f dB of the own stream", worst_sir);
  check(best_plain > 0, "precoder downlink without the conjugate: leak %.1f dB of the own stream", best_plain);
}

}  // namespace

// The saturating IDFT inputs run on their own, so that the two runs can go side by side.
int main(int argc, char **argv) {
  if (argc > 1 && std::strcmp(argv[1], "idft-saturation") == 0) {
    test_idft_saturation();
  } else if (argc > 1 && std::strcmp(argv[1], "idft-gathered") == 0) {
    test_idft_gathered();
  } else {
    test_primitives();
    test_chol();
    test_llr();
    test_accuracy();
    test_step();
    test_mode_jobs();
    test_layout();
    test_descriptor_checks();
    test_errors();
    test_idft();
    test_precoder();
    test_dfts_jobs();
  }
  std::printf("%ld checks, %ld failed\n", checks, failures);
  if (checks == 0 || failures) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
