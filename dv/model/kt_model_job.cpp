#include "kt_model.h"
#include "kt_model_dfts.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstring>
#include <map>
#include <set>
#include <utility>
#include <vector>

namespace {

const uint64_t kAddrMask = (uint64_t(1) << 40) - 1;
const uint64_t kPage = 4096;

// MEMORY
struct memory_t {
  std::map<uint64_t, std::array<uint8_t, 64>> lines;
  uint64_t unwritten_reads = 0;

  uint8_t byte(uint64_t addr) {
    addr &= kAddrMask;
    auto it = lines.find(addr & ~uint64_t(63));
    if (it == lines.end()) {
      unwritten_reads++;
      return 0;
    }
    return it->second[addr & 63];
  }

  // a little-endian word, one lookup when it lies within a line
  uint32_t word(uint64_t addr) {
    addr &= kAddrMask;
    if ((addr & 63) > 60) {
      uint32_t value = 0;
      for (int n = 0; n < 4; n++) value |= uint32_t(byte(addr + n)) << (8 * n);
      return value;
    }
    auto it = lines.find(addr & ~uint64_t(63));
    if (it == lines.end()) {
      unwritten_reads += 4;
      return 0;
    }
    const uint8_t *p = it->second.data() + (addr & 63);
    return uint32_t(p[0]) | uint32_t(p[1]) << 8 | uint32_t(p[2]) << 16 | uint32_t(p[3]) << 24;
  }

  void write(uint64_t addr, uint8_t value) {
    addr &= kAddrMask;
    auto it = lines.find(addr & ~uint64_t(63));
    if (it == lines.end()) {
      it = lines.emplace(addr & ~uint64_t(63), std::array<uint8_t, 64>{}).first;
    }
    it->second[addr & 63] = value;
  }
};

// EXPECTED BYTES
struct expect_line_t {
  uint8_t data[64] = {};
  uint64_t owned = 0;  // some job writes the byte
  uint64_t mask = 0;   // value claimed
};

struct expect_t {
  std::map<uint64_t, expect_line_t> lines;
  std::vector<uint64_t> index;
  bool index_valid = false;

  // A second owner makes the byte unspecified, so its claim is dropped for good.
  void own(uint64_t addr, bool known, uint8_t value) {
    addr &= kAddrMask;
    expect_line_t &line = lines[addr & ~uint64_t(63)];
    uint64_t bit = uint64_t(1) << (addr & 63);
    if (line.owned & bit) {
      line.mask &= ~bit;
    } else {
      line.owned |= bit;
      if (known) {
        line.mask |= bit;
        line.data[addr & 63] = value;
      }
    }
    index_valid = false;
  }

  void claim(uint64_t addr, uint8_t value) { own(addr, true, value); }
  void touch(uint64_t addr) { own(addr, false, 0); }

  void claim_word(uint64_t addr, uint32_t value) {
    for (int n = 0; n < 4; n++) claim(addr + n, uint8_t(value >> (8 * n)));
  }

  void build_index() {
    if (index_valid) return;
    index.clear();
    for (auto &entry : lines)
      if (entry.second.mask) index.push_back(entry.first);
    index_valid = true;
  }
};

struct err_range_t {
  uint64_t lo, hi;
  bool is_write;
  int resp;
};

// JOB RECORDS
struct job_t {
  kt_model_result_t result = {};
  std::set<std::pair<uint64_t, int>> failing;  // exact (address, detail) pairs
  std::vector<uint64_t> hit_lines;              // lines of failed writes
  std::set<int> write_details;
  std::set<uint64_t> owned_lines;
  int32_t layers = 0, subcarriers = 0;
  std::vector<int16_t> eq;       // [k][t][l][2]
  std::vector<uint8_t> erased;   // [k][t][l]
  std::vector<uint8_t> stepped;  // [k] inverse from a passing step
  std::vector<double> bound;     // [k] b of that step
  std::vector<uint32_t> b2;      // [k] its b2
  std::vector<int32_t> inv_exp;  // [k] its xe
  std::vector<double> delta;     // [k] residual rounding part of the quantization term
  std::vector<double> q0;        // [k][t] rounding of the iterates and of x, in LSBs
  std::vector<double> exact;     // [k][t][l][2] x* in units of the equalized symbol
  uint32_t dfts = 0;
  kt_dfts_gain_t dfts_gain[16];
  std::set<std::pair<uint64_t, int>> scratch_failing;  // failing scratch read bursts and their details
  uint64_t status_addr = 0;
  int status_detail = 0;  // detail of a failed status write
};

// Per-subcarrier results of ingress and the Gram array, kept until every inverse of the job is known.
struct subcarrier_t {
  int32_t exp_h, exp_y, clip_channel, clip_sample, zero_column, mf_exp;
  int32_t layer_exp[16], noise[16], noise_shift[16];
  std::vector<int32_t> a, mf;
  std::vector<int32_t> hs;  // shifted channel, kept for the precoder at subcarrier 6 of an RB
};

// x* of one subcarrier: A' (Hermitian from its upper triangle, Q1.17) solved against Y by
// Gaussian elimination with partial pivoting in double precision.
void exact_solution(int u, const subcarrier_t &sc, std::vector<double> &out, size_t offset) {
  typedef std::complex<double> c_t;
  c_t m[16][16 + 12];
  for (int i = 0; i < u; i++) {
    for (int j = 0; j < u; j++) {
      int r = std::min(i, j), c = std::max(i, j);
      c_t v(sc.a[KT_MODEL_A_INDEX(r, c)], sc.a[KT_MODEL_A_INDEX(r, c) + 1]);
      m[i][j] = (i <= j ? v : std::conj(v)) / 131072.0;
    }
    for (int t = 0; t < 12; t++) m[i][u + t] = c_t(sc.mf[KT_MODEL_MF_INDEX(t, i)], sc.mf[KT_MODEL_MF_INDEX(t, i) + 1]);
  }
  for (int col = 0; col < u; col++) {
    int pivot = col;
    for (int i = col + 1; i < u; i++)
      if (std::abs(m[i][col]) > std::abs(m[pivot][col])) pivot = i;
    for (int j = 0; j < u + 12; j++) std::swap(m[col][j], m[pivot][j]);
    if (std::abs(m[col][col]) == 0.0) return;  // singular: left at zero, and no step passes there
    for (int i = 0; i < u; i++) {
      if (i == col) continue;
      c_t factor = m[i][col] / m[col][col];
      for (int j = col; j < u + 12; j++) m[i][j] -= factor * m[col][j];
    }
  }
  for (int t = 0; t < 12; t++)
    for (int i = 0; i < u; i++) {
      c_t v = m[i][u + t] / m[i][i] * std::ldexp(1.0, sc.mf_exp + sc.exp_h - sc.layer_exp[i] - sc.exp_y);
      out[offset + 2 * (size_t(t) * u + i)] = v.real();
      out[offset + 2 * (size_t(t) * u + i) + 1] = v.imag();
    }
}

struct state_t {
  memory_t memory;
  expect_t expect;
  std::vector<err_range_t> errors;
  std::vector<job_t> jobs;
  uint32_t caps = 0;
};

state_t &state() {
  static state_t s;
  return s;
}

// DESCRIPTOR
struct descriptor_t {
  uint32_t word[32];
  uint64_t addr(int offset) const { return (uint64_t(word[offset / 4 + 1] & 0xFF) << 32) | word[offset / 4]; }
};

int qm_of(int code) { return 2 * (code + 1); }

bool smooth(uint32_t n) {
  for (uint32_t p : {2u, 3u, 5u})
    while (n % p == 0) n /= p;
  return n == 1;
}

// bursts of one run, split at 4 KB boundaries
void split_run(uint64_t start, uint64_t bytes, std::vector<std::pair<uint64_t, uint64_t>> &bursts) {
  uint64_t addr = start & kAddrMask, end = addr + bytes;
  while (addr < end) {
    uint64_t stop = std::min(end, (addr / kPage + 1) * kPage);
    bursts.push_back({addr, stop - 1});
    addr = stop;
  }
}

void read_hits(const std::vector<err_range_t> &errors, uint64_t lo, uint64_t hi,
               std::set<std::pair<uint64_t, int>> &failing) {
  for (const err_range_t &range : errors)
    if (!range.is_write && !(hi < range.lo || range.hi < lo)) failing.insert({lo, range.resp});
}

}  // namespace

extern "C" {

// MEMORY AND ERROR RANGES
void kt_model_reset(void) {
  state_t &s = state();
  s.memory = memory_t();
  s.expect = expect_t();
  s.errors.clear();
  s.jobs.clear();
}

void kt_model_mem_write_line(uint64_t addr, const uint8_t *data) {
  for (int n = 0; n < 64; n++) state().memory.write((addr & ~uint64_t(63)) + n, data[n]);
}

void kt_model_mem_write(uint64_t addr, const uint8_t *data, uint32_t count) {
  for (uint32_t n = 0; n < count; n++) state().memory.write(addr + n, data[n]);
}

void kt_model_mem_read_line(uint64_t addr, uint8_t *data) {
  memory_t &memory = state().memory;
  auto it = memory.lines.find(addr & kAddrMask & ~uint64_t(63));
  if (it == memory.lines.end())
    std::memset(data, 0, 64);
  else
    std::memcpy(data, it->second.data(), 64);
}

uint64_t kt_model_mem_unwritten_reads(void) { return state().memory.unwritten_reads; }

void kt_model_err_clear(void) { state().errors.clear(); }

void kt_model_err_add(uint64_t lo, uint64_t hi, int32_t is_write, int32_t resp) {
  state().errors.push_back({lo & kAddrMask, hi & kAddrMask, is_write != 0, resp});
}

// JOB
int32_t kt_model_run_job(uint64_t ring_base, uint32_t ring_index) {
  state_t &s = state();
  s.jobs.emplace_back();
  int32_t handle = int32_t(s.jobs.size() - 1);
  job_t &job = s.jobs.back();
  kt_model_result_t &res = job.result;

  // descriptor fetch
  uint64_t desc_addr = ((ring_base & kAddrMask & ~uint64_t(255)) + 256 * uint64_t(ring_index & 0xFFF)) & kAddrMask;
  read_hits(s.errors, desc_addr, desc_addr + 127, job.failing);
  if (!job.failing.empty()) {
    res.code = KT_MODEL_DESC_READ_ERROR;
    res.detail = job.failing.begin()->second;
    res.addr = desc_addr;
    res.detail_known = 1;
    for (auto &f : job.failing) res.detail_known &= f.second == res.detail;
    res.addr_known = 1;
    res.halts = 1;
    res.error_log = 1;
    return handle;
  }
  descriptor_t d;
  for (int n = 0; n < 32; n++) d.word[n] = s.memory.word(desc_addr + 4 * n);

  // fields
  uint32_t cfg = d.word[0];
  int u = cfg & 31;
  int antenna_code = cfg >> 5 & 3;
  int mode = cfg >> 8 & 3;
  int spacing = cfg >> 10 & 15;
  int terms = cfg >> 14 & 3;
  int initializer = cfg >> 16 & 1;
  uint32_t tau = d.word[4] & 0xFFFF;
  uint32_t alpha = d.word[9] & 0xFFFF;
  int precoder = cfg >> 17 & 1;
  uint32_t rb_first = d.word[2] & 0x1FF, rbs = d.word[2] >> 16 & 0x1FF;
  uint32_t noise_mant = d.word[3] & 0xFFFF;
  int32_t noise_exp = int8_t(d.word[3] >> 16 & 0xFF);
  uint32_t llr_scale = d.word[5] & 0xFFFF;
  uint64_t modulation = uint64_t(d.word[7]) << 32 | d.word[6];
  uint32_t waveform = d.word[8] & 0xFFFF;
  uint64_t smp_addr = d.addr(0x28), chn_addr = d.addr(0x38), llr_addr = d.addr(0x48), fault_addr = d.addr(0x58);
  uint64_t status_addr = d.addr(0x60) & ~uint64_t(63);
  uint64_t scratch_addr = d.addr(0x68) & ~uint64_t(63);
  uint64_t precoder_addr = d.addr(0x78) & ~uint64_t(63);
  uint32_t smp_stride = d.word[0x30 / 4], chn_stride = d.word[0x40 / 4], llr_stride = d.word[0x50 / 4];
  int b = antenna_code <= 2 ? 16 << antenna_code : 0;
  res.job_id = d.word[1];

  int qmax = 0;
  bool mod_ok = true;
  for (int l = 0; l < u && l < 16; l++) {
    int code = modulation >> (4 * l) & 15;
    if (code > 3) mod_ok = false;
    else qmax = std::max(qmax, qm_of(code));
  }
  uint32_t used_layers = u >= 1 && u <= 16 ? (1u << u) - 1 : 0;
  bool dfts_ok = true;
  uint32_t dfts = waveform & used_layers;
  if (dfts) dfts_ok = smooth(rbs) && rbs <= 270;

  // descriptor checks
  int detail = 0;
  if (cfg >> 18) detail = 1;
  else if (antenna_code > 2) detail = 2;
  else if (u < 1 || u > 16 || u > b) detail = 3;
  else if (mode > 2) detail = 4;
  else if (mode == 1 && !(spacing == 1 || spacing == 2 || spacing == 3 || spacing == 4 || spacing == 6 || spacing == 12)) detail = 5;
  else if (mode == 2 && !(terms >= 1 && terms <= 3)) detail = 6;
  else if (rbs < 1 || rbs > 273 || rb_first + rbs > 273) detail = 7;
  else if (!mod_ok) detail = 8;
  else if (!dfts_ok) detail = 9;
  else if (smp_addr % 128 || smp_stride % 128) detail = 10;
  else if (chn_addr % 64 || chn_stride % 64) detail = 11;
  else if (llr_addr % 64 || llr_stride % 64 || uint64_t(llr_stride) < 144 * uint64_t(rbs) * qmax) detail = 12;
  else if (fault_addr % 64) detail = 13;

  if (detail) {
    res.code = KT_MODEL_BAD_DESCRIPTOR;
    res.detail = detail;
  } else if ((mode == 1 && !(s.caps & 4)) || (mode == 2 && !(s.caps & 8)) || (precoder && !(s.caps & 2)) ||
             (dfts && !(s.caps & 1))) {
    res.code = KT_MODEL_UNSUPPORTED;
  }
  res.detail_known = 1;
  res.addr_known = 1;
  job.dfts = res.code == KT_MODEL_OK ? dfts : 0;

  uint32_t counts[3] = {0, 0, 0};  // words 0x10, 0x14, 0x18
  uint64_t sinr[16] = {};
  int k_total = 12 * int(rbs);
  bool data_job = res.code == KT_MODEL_OK;

  // read errors
  // A channel row of a 64-antenna tile above 8 layers is read as two halves of six subcarriers,
  // so a failing burst of the second half starts at the half.
  if (data_job) {
    std::vector<std::pair<uint64_t, uint64_t>> bursts;
    bool split = b == 64 && u > 8;
    for (uint32_t rb = 0; rb < rbs; rb++) {
      uint64_t offset = 48 * uint64_t(b) * rb;
      for (int l = 0; l < u; l++) {
        uint64_t row = chn_addr + uint64_t(l) * chn_stride + offset;
        if (split) {
          split_run(row, 24 * b, bursts);
          split_run(row + 24 * b, 24 * b, bursts);
        } else {
          split_run(row, 48 * b, bursts);
        }
      }
      for (int t = 0; t < 12; t++) split_run(smp_addr + uint64_t(t) * smp_stride + offset, 48 * b, bursts);
    }
    for (auto &burst : bursts) read_hits(s.errors, burst.first, burst.second, job.failing);
    if (!job.failing.empty()) {
      int resp = job.failing.begin()->second;
      bool sequence = resp == KT_MODEL_RESP_RLAST_EARLY || resp == KT_MODEL_RESP_RLAST_LATE;
      res.code = sequence ? KT_MODEL_SEQUENCE_ERROR : KT_MODEL_ABORTED;
      res.detail = sequence ? resp - KT_MODEL_RESP_WITHHELD : resp;
      res.addr = job.failing.begin()->first;
      res.detail_known = 1;
      for (auto &f : job.failing) res.detail_known &= f.second == resp;
      res.addr_known = job.failing.size() == 1;
      data_job = false;
    }
  }

  // A scratch read error aborts the job in its transform pass. Each row is read as the 128-byte
  // beats that hold it, cut into requests that end at the row's last beat, after 16 beats or where
  // the beats requested since the pass began reach a multiple of 32, and each request is split at
  // 4 KB into bursts. A failing burst reports its start address. Where several bursts fail, the
  // first response decides, so each of them is allowed.
  if (data_job && dfts) {
    uint64_t requested = 0;
    for (int l = 0; l < u; l++) {
      if (!(dfts >> l & 1)) continue;
      for (int t = 0; t < 12; t++) {
        uint64_t lo = (scratch_addr + 576 * uint64_t(rbs) * l + 48 * uint64_t(rbs) * t) & kAddrMask;
        uint64_t beat = lo / 128, last_beat = (lo + 48 * uint64_t(rbs) - 1) / 128;
        while (beat <= last_beat) {
          uint64_t count = std::min<uint64_t>({last_beat - beat + 1, 16, 32 - requested % 32});
          std::vector<std::pair<uint64_t, uint64_t>> bursts;
          split_run(128 * beat, 128 * count, bursts);
          for (auto &burst : bursts)
            for (const err_range_t &range : s.errors)
              if (!range.is_write && !(burst.second < range.lo || range.hi < burst.first)) {
                job.scratch_failing.insert({burst.first, range.resp});
                break;
              }
          requested += count;
          beat += count;
        }
      }
    }
    if (!job.scratch_failing.empty()) {
      res.code = KT_MODEL_ABORTED;
      res.detail = job.scratch_failing.begin()->second;
      res.addr = job.scratch_failing.begin()->first;
      res.detail_known = 1;
      for (auto &f : job.scratch_failing) res.detail_known &= f.second == res.detail;
      res.addr_known = job.scratch_failing.size() == 1;
      data_job = false;
    }
  }

  // subcarriers
  if (data_job) {
    job.layers = u;
    job.subcarriers = k_total;
    job.eq.assign(size_t(k_total) * 12 * u * 2, 0);
    job.erased.assign(size_t(k_total) * 12 * u, 0);

    int32_t mods[16] = {};
    for (int l = 0; l < u; l++) mods[l] = modulation >> (4 * l) & 3;

    std::vector<int32_t> h(KT_MODEL_H_WORDS), y(KT_MODEL_Y_WORDS), hs(KT_MODEL_H_WORDS), ys(KT_MODEL_Y_WORDS);
    std::vector<int32_t> eq(KT_MODEL_MF_WORDS);
    int32_t mu16[16], gain[16], gain_exp[16], rho[16], scale[16], shift[16];
    uint32_t flagged = 0, clipped_res = 0, loaded_count = 0, failed_count = 0, promoted_count = 0;
    std::vector<subcarrier_t> scs(k_total);
    kt_dfts_job_t transform;
    if (dfts) {
      transform.resize(int(rbs), u);
      transform.dfts = dfts;
      for (int l = 0; l < u; l++) transform.modulation[l] = mods[l];
      transform.llr_scale = int32_t(llr_scale);
      transform.llr_addr = llr_addr;
      transform.llr_stride = llr_stride;
      transform.scratch_addr = scratch_addr;
    }

    // ingress and Gram array
    for (int k = 0; k < k_total; k++) {
      std::fill(h.begin(), h.end(), 0);
      std::fill(y.begin(), y.end(), 0);
      for (int l = 0; l < u; l++)
        for (int ant = 0; ant < b; ant++) {
          uint32_t v = s.memory.word(chn_addr + uint64_t(l) * chn_stride + 4 * (uint64_t(k) * b + ant));
          h[KT_MODEL_H_INDEX(l, ant)] = int16_t(v & 0xFFFF);
          h[KT_MODEL_H_INDEX(l, ant) + 1] = int16_t(v >> 16);
        }
      for (int t = 0; t < 12; t++)
        for (int ant = 0; ant < b; ant++) {
          uint32_t v = s.memory.word(smp_addr + uint64_t(t) * smp_stride + 4 * (uint64_t(k) * b + ant));
          y[KT_MODEL_Y_INDEX(t, ant)] = int16_t(v & 0xFFFF);
          y[KT_MODEL_Y_INDEX(t, ant) + 1] = int16_t(v >> 16);
        }

      subcarrier_t &sc = scs[k];
      sc.a.assign(KT_MODEL_A_WORDS, 0);
      sc.mf.assign(KT_MODEL_MF_WORDS, 0);
      kt_model_ingress(b, u, h.data(), y.data(), &sc.exp_h, &sc.exp_y, &sc.clip_channel, &sc.clip_sample,
                       &sc.zero_column, hs.data(), ys.data());
      kt_model_gram(b, u, hs.data(), ys.data(), sc.exp_h, sc.zero_column, int32_t(noise_mant), noise_exp,
                    sc.a.data(), sc.mf.data(), sc.layer_exp, sc.noise, sc.noise_shift, &sc.mf_exp);
      if (precoder && k % 12 == 6) sc.hs = hs;
    }

    // inverses: base points and every exact-mode subcarrier by Cholesky, the rest by a step
    // with promotion to Cholesky when the step fails
    if (mode != 0) {
      job.stepped.assign(k_total, 0);
      job.bound.assign(k_total, 0.0);
      job.b2.assign(k_total, 0);
      job.inv_exp.assign(k_total, 0);
      job.delta.assign(k_total, 0.0);
      job.q0.assign(size_t(k_total) * 12, 0.0);
      job.exact.assign(size_t(k_total) * 12 * u * 2, 0.0);
    }
    int group = mode == 1 ? spacing : 1;
    std::vector<int32_t> base_x(KT_MODEL_A_WORDS);
    int32_t base_exp = 0, base_loaded = 0, base_failed = 0;
    std::vector<int32_t> x(KT_MODEL_A_WORDS);
    for (int first = 0; first < k_total; first += group) {
      int base = first + group / 2;
      if (mode != 2) kt_model_chol(u, scs[base].a.data(), base_x.data(), &base_exp, &base_loaded, &base_failed);

      for (int k = first; k < first + group; k++) {
        subcarrier_t &sc = scs[k];
        int32_t inv_exp = base_exp, loaded = base_loaded, failed = base_failed, promoted = 0;
        uint32_t b2 = 0;
        if (mode != 0) exact_solution(u, sc, job.exact, size_t(k) * 12 * u * 2);
        if (mode == 0 || (mode == 1 && k == base)) {
          x = base_x;
        } else {
          uint64_t norm;
          kt_model_step_rounding_t rounding;
          int32_t pass = kt_model_step_rounding(u, mode, terms, initializer, int32_t(alpha), int32_t(tau),
                                                sc.a.data(), sc.layer_exp, sc.exp_h, base_x.data(), base_exp,
                                                scs[base].layer_exp, scs[base].exp_h, x.data(), &inv_exp, &b2,
                                                &norm, &rounding);
          loaded = failed = 0;
          if (pass) {
            job.stepped[k] = 1;
            job.bound[k] = std::sqrt(double(b2) / 4294967296.0);
            job.b2[k] = b2;
            job.inv_exp[k] = inv_exp;
            for (int t = 0; t < 12; t++)
              kt_model_step_quant(u, sc.layer_exp, b2, &rounding, sc.mf.data(), t, sc.mf_exp, sc.exp_h, sc.exp_y,
                                  &job.delta[k], &job.q0[size_t(k) * 12 + t]);
          } else {
            b2 = 0;
            promoted = 1;
            kt_model_chol(u, sc.a.data(), x.data(), &inv_exp, &loaded, &failed);
          }
        }
        kt_model_sme_step(u, x.data(), inv_exp, loaded, failed, b2, sc.mf.data(), sc.layer_exp, sc.noise,
                          sc.noise_shift, sc.mf_exp, sc.exp_h, sc.exp_y, mods, int32_t(llr_scale), eq.data(), mu16,
                          gain, gain_exp, rho, scale, shift);

        // precoder block from the inverse this subcarrier was equalized with
        if (precoder && k % 12 == 6) {
          std::vector<int32_t> weights(KT_MODEL_W_WORDS);
          std::vector<uint32_t> words(KT_MODEL_PRECODER_MAX_WORDS);
          int32_t weight_exp;
          uint32_t header = kt_model_precoder(b, u, sc.hs.data(), sc.exp_h, sc.layer_exp, sc.zero_column,
                                              sc.clip_channel, x.data(), inv_exp, loaded, failed, weights.data(),
                                              &weight_exp, nullptr);
          int32_t count = kt_model_precoder_block(b, u, header, weights.data(), words.data());
          uint64_t at = kt_model_precoder_addr(precoder_addr, b, u, k / 12);
          for (int32_t n = 0; n < count; n++) s.expect.claim_word(at + 4 * uint64_t(n), words[n]);
        }

        // LLRs
        for (int t = 0; t < 12; t++)
          for (int l = 0; l < u; l++) {
            bool erase = sc.clip_channel || failed || (sc.zero_column >> l & 1) || (sc.clip_sample >> t & 1);
            int32_t xi = eq[KT_MODEL_MF_INDEX(t, l)], xq = eq[KT_MODEL_MF_INDEX(t, l) + 1];
            size_t n = (size_t(k) * 12 + t) * u + l;
            job.eq[2 * n] = int16_t(xi);
            job.eq[2 * n + 1] = int16_t(xq);
            job.erased[n] = erase;
            if (dfts >> l & 1) {
              transform.eq[2 * n] = int16_t(xi);
              transform.eq[2 * n + 1] = int16_t(xq);
              transform.erased[n] = erase;
              continue;
            }

            int32_t llr[8];
            kt_model_llr(xi, xq, mu16[l], scale[l], shift[l], mods[l], erase, llr);
            int qm = qm_of(mods[l]);
            uint64_t at = llr_addr + uint64_t(l) * llr_stride + uint64_t(qm) * (uint64_t(k_total) * t + k);
            for (int j = 0; j < qm; j++) s.expect.claim(at + j, uint8_t(llr[j]));
          }

        // fault entry and counts
        uint32_t entry = kt_model_fault_entry(u, sc.clip_channel, sc.clip_sample, sc.zero_column, loaded, failed);
        if (promoted) entry |= KT_MODEL_FAULT_PROMOTED;
        s.expect.claim_word(fault_addr + 4 * uint64_t(k), entry);
        if (entry & 0xFFFF) flagged++;
        clipped_res += __builtin_popcount(uint32_t(sc.clip_sample) & 0xFFF);
        loaded_count += loaded;
        failed_count += failed;
        promoted_count += promoted;
        for (int l = 0; l < u; l++) {
          bool layer_erased = sc.clip_channel || failed || (sc.zero_column >> l & 1);
          if (dfts >> l & 1) {
            transform.mu16[size_t(k) * u + l] = mu16[l];
            transform.layer_erased[size_t(k) * u + l] = layer_erased;
          } else if (!layer_erased) {
            sinr[l] = std::min<uint64_t>(sinr[l] + uint32_t(rho[l]), 0xFFFFFFFFull);
          }
        }
      }
    }
    counts[0] = (flagged & 0xFFFF) | (clipped_res & 0xFFFF) << 16;
    counts[1] = (loaded_count & 0xFFFF) | (failed_count & 0xFFFF) << 16;
    counts[2] = promoted_count & 0xFFFF;

    // write errors
    for (int l = 0; l < u; l++) {
      uint64_t start = llr_addr + uint64_t(l) * llr_stride;
      uint64_t bytes = 144 * uint64_t(rbs) * qm_of(mods[l]);
      for (uint64_t line = start & ~uint64_t(63); line < start + bytes; line += 64) job.owned_lines.insert(line & kAddrMask);
    }
    for (uint64_t line = fault_addr; line < fault_addr + 48 * uint64_t(rbs); line += 64) job.owned_lines.insert(line & kAddrMask);
    if (precoder)
      for (uint64_t n = 0; n < (64 + 4 * uint64_t(b) * u) * rbs; n += 64)
        job.owned_lines.insert((precoder_addr + n) & kAddrMask);
    for (int l = 0; l < u; l++) {
      if (!(dfts >> l & 1)) continue;
      uint64_t start = transform.scratch_row(l);
      for (uint64_t line = start & ~uint64_t(63); line < start + 576 * uint64_t(rbs); line += 64)
        job.owned_lines.insert(line & kAddrMask);
    }
    std::set<uint64_t> pages;
    for (uint64_t line : job.owned_lines)
      for (const err_range_t &range : s.errors)
        if (range.is_write && !(line + 63 < range.lo || range.hi < line)) {
          job.hit_lines.push_back(line);
          job.write_details.insert(range.resp);
        }
    if (!job.hit_lines.empty()) {
      res.code = KT_MODEL_WRITE_ERROR;
      res.detail = *job.write_details.begin();
      res.detail_known = job.write_details.size() == 1;
      res.addr_known = 0;

      // Bursts never cross a page, so every byte outside the pages of failed lines is written.
      for (uint64_t line : job.hit_lines) pages.insert(line / kPage);
      for (auto &entry : s.expect.lines)
        if (pages.count(entry.first / kPage) && job.owned_lines.count(entry.first)) entry.second.mask = 0;
    }

    // DFT-s-OFDM layers: scratch rows, transform pass and their SINR sums. A row with a byte in a
    // page of a failed write may have been read back with other content, so its LLRs are not known.
    if (dfts) {
      kt_dfts_result_t pass;
      auto in_failed_page = [&](uint64_t addr) {
        addr &= kAddrMask;
        return pages.count(addr / kPage) && job.owned_lines.count(addr & ~uint64_t(63));
      };
      auto claim = [&](uint64_t addr, uint8_t value, bool known) {
        if (known && !in_failed_page(addr))
          s.expect.claim(addr, value);
        else
          s.expect.touch(addr);
      };
      auto unknown = [&](uint64_t lo, uint64_t hi) {
        for (uint64_t page = (lo & kAddrMask) / kPage; page <= (hi & kAddrMask) / kPage; page++)
          if (pages.count(page)) return true;
        return false;
      };
      kt_model_dfts_job(transform, claim, unknown, pass);
      for (int l = 0; l < u; l++)
        if (dfts >> l & 1) {
          sinr[l] = pass.sinr[l];
          job.dfts_gain[l] = pass.gain[l];
        }
    }
  } else if (res.code == KT_MODEL_ABORTED || res.code == KT_MODEL_SEQUENCE_ERROR) {
    // an aborted job may have written any part of its buffers
    for (int l = 0; l < u; l++) {
      int code = modulation >> (4 * l) & 3;
      uint64_t start = llr_addr + uint64_t(l) * llr_stride;
      for (uint64_t n = 0; n < 144 * uint64_t(rbs) * qm_of(code); n++) s.expect.touch(start + n);
    }
    for (uint64_t n = 0; n < 48 * uint64_t(rbs); n++) s.expect.touch(fault_addr + n);
    for (int l = 0; l < u; l++)
      if (dfts >> l & 1)
        for (uint64_t n = 0; n < 576 * uint64_t(rbs); n++) s.expect.touch(scratch_addr + 576 * uint64_t(rbs) * l + n);
    if (precoder)
      for (uint64_t n = 0; n < (64 + 4 * uint64_t(b) * u) * rbs; n++) s.expect.touch(precoder_addr + n);
  }

  // status record
  bool counted = res.code == KT_MODEL_OK || res.code == KT_MODEL_WRITE_ERROR;
  res.status_written = 1;
  job.status_addr = status_addr;
  for (const err_range_t &range : s.errors)
    if (range.is_write && !(status_addr + 127 < range.lo || range.hi < status_addr)) {
      res.status_failed = 1;
      job.status_detail = std::max(job.status_detail, range.resp);
    }
  res.halts = res.status_failed;
  // the entry of a failed status write takes the place of the job's own entry
  res.error_log = res.status_failed ? 1 : res.code != KT_MODEL_OK;

  uint8_t record[128] = {};
  auto put_word = [&](int offset, uint32_t value) {
    for (int n = 0; n < 4; n++) record[offset + n] = uint8_t(value >> (8 * n));
  };
  put_word(0x00, res.job_id);
  put_word(0x04, uint32_t(res.code) | uint32_t(res.detail & 0xFF) << 8 | (ring_index & 0xFFF) << 16);
  put_word(0x08, res.addr_known ? uint32_t(res.addr) : 0);
  put_word(0x0C, res.addr_known ? uint32_t(res.addr >> 32 & 0xFF) : 0);
  if (counted) {
    put_word(0x10, counts[0]);
    put_word(0x14, counts[1]);
    put_word(0x18, counts[2]);
    for (int l = 0; l < u; l++) put_word(0x40 + 4 * l, uint32_t(sinr[l]));
  }
  for (int n = 0; n < 128; n++) {
    bool unknown = res.status_failed || (n >= 0x1C && n < 0x20) || (n == 0x05 && !res.detail_known) ||
                   (n >= 0x08 && n < 0x0D && !res.addr_known);
    if (unknown)
      s.expect.touch(status_addr + n);
    else
      s.expect.claim(status_addr + n, record[n]);
  }
  return handle;
}

int32_t kt_model_job_result(int32_t job, kt_model_result_t *result) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  *result = s.jobs[job].result;
  return 1;
}

int32_t kt_model_job_accepts(int32_t job, uint64_t addr, int32_t detail) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  const job_t &j = s.jobs[job];
  addr &= kAddrMask;
  // a failed status write logs WRITE_ERROR with its own detail at the status record
  if (j.result.status_failed) return addr == j.status_addr && detail == j.status_detail;
  switch (j.result.code) {
    case KT_MODEL_ABORTED:
      if (!j.scratch_failing.empty()) return j.scratch_failing.count({addr, detail}) != 0;
      return j.failing.count({addr, detail}) != 0;
    case KT_MODEL_DESC_READ_ERROR:
      return j.failing.count({addr, detail}) != 0;
    case KT_MODEL_SEQUENCE_ERROR:
      // the burst's start address, for details 1 and 2 alone
      if (detail < 1 || detail > 2) return 0;
      return j.failing.count({addr, detail + KT_MODEL_RESP_WITHHELD}) != 0;
    case KT_MODEL_WRITE_ERROR:
      // The failing burst starts in an owned line of the page of a failed line, at or below it.
      // Bursts behind a held W beat fail too, but never ahead of the burst that owns the beat.
      if (!j.write_details.count(detail) || !j.owned_lines.count(addr & ~uint64_t(63))) return 0;
      for (uint64_t line : j.hit_lines)
        if (addr / kPage == line / kPage && addr <= line + 63) return 1;
      return 0;
    default:
      return addr == 0 && detail == j.result.detail;
  }
}

int32_t kt_model_job_eq(int32_t job, int32_t sc, int32_t symbol, int32_t layer, int32_t *x_i, int32_t *x_q,
                        int32_t *erased) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  const job_t &j = s.jobs[job];
  if (sc < 0 || sc >= j.subcarriers || symbol < 0 || symbol >= 12 || layer < 0 || layer >= j.layers) return 0;
  size_t n = (size_t(sc) * 12 + symbol) * j.layers + layer;
  *x_i = j.eq[2 * n];
  *x_q = j.eq[2 * n + 1];
  *erased = j.erased[n];
  return 1;
}

void kt_model_set_caps(uint32_t caps) { state().caps = caps & 0xF; }

int32_t kt_model_job_bound(int32_t job, int32_t sc, int32_t *stepped, double *bound) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  const job_t &j = s.jobs[job];
  if (sc < 0 || sc >= j.subcarriers) return 0;
  *stepped = j.stepped.empty() ? 0 : j.stepped[sc];
  *bound = j.bound.empty() ? 0.0 : j.bound[sc];
  return 1;
}

int32_t kt_model_job_step(int32_t job, int32_t sc, int32_t *stepped, uint32_t *b2, int32_t *inv_exp) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  const job_t &j = s.jobs[job];
  if (j.stepped.empty() || sc < 0 || sc >= j.subcarriers) return 0;
  *stepped = j.stepped[sc];
  *b2 = j.b2[sc];
  *inv_exp = j.inv_exp[sc];
  return 1;
}

int32_t kt_model_job_quant(int32_t job, int32_t sc, int32_t symbol, double *delta, double *q0) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  const job_t &j = s.jobs[job];
  if (j.stepped.empty() || sc < 0 || sc >= j.subcarriers || !j.stepped[sc] || symbol < 0 || symbol >= 12) return 0;
  *delta = j.delta[sc];
  *q0 = j.q0[size_t(sc) * 12 + symbol];
  return 1;
}

int32_t kt_model_job_exact(int32_t job, int32_t sc, int32_t symbol, int32_t layer, double *x_i, double *x_q) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size()) return 0;
  const job_t &j = s.jobs[job];
  if (j.exact.empty() || sc < 0 || sc >= j.subcarriers || symbol < 0 || symbol >= 12 || layer < 0 ||
      layer >= j.layers)
    return 0;
  size_t n = (size_t(sc) * 12 + symbol) * j.layers + layer;
  *x_i = j.exact[2 * n] * 4096.0;
  *x_q = j.exact[2 * n + 1] * 4096.0;
  return 1;
}

int32_t kt_model_job_dfts_gain(int32_t job, int32_t layer, int32_t *mu_bar16, int32_t *rho_bar) {
  state_t &s = state();
  if (job < 0 || size_t(job) >= s.jobs.size() || layer < 0 || layer >= 16) return 0;
  const job_t &j = s.jobs[job];
  bool counted = j.result.code == KT_MODEL_OK || j.result.code == KT_MODEL_WRITE_ERROR;
  if (!counted || !(j.dfts >> layer & 1)) return 0;
  *mu_bar16 = j.dfts_gain[layer].mu_bar16;
  *rho_bar = j.dfts_gain[layer].rho_bar;
  return 1;
}

// EXPECTATIONS
void kt_model_expect_clear(void) { state().expect = expect_t(); }

int32_t kt_model_expect_line(uint64_t addr, uint8_t *data, uint64_t *mask) {
  expect_t &e = state().expect;
  auto it = e.lines.find(addr & kAddrMask & ~uint64_t(63));
  std::memset(data, 0, 64);
  *mask = 0;
  if (it == e.lines.end()) return 0;
  for (int n = 0; n < 64; n++)
    if (it->second.mask >> n & 1) data[n] = it->second.data[n];
  *mask = it->second.mask;
  return *mask != 0;
}

int32_t kt_model_expect_lines(void) {
  expect_t &e = state().expect;
  e.build_index();
  return int32_t(e.index.size());
}

uint64_t kt_model_expect_line_addr(int32_t n) {
  expect_t &e = state().expect;
  e.build_index();
  return n >= 0 && size_t(n) < e.index.size() ? e.index[n] : 0;
}

}  // extern "C"
