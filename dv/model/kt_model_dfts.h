#ifndef KT_MODEL_DFTS_H
#define KT_MODEL_DFTS_H

#include <stdint.h>

#include <functional>
#include <vector>

// DFT-s-OFDM layers of one job, between the subcarrier loop of kt_model_job.cpp and the
// transform pass. The loop fills the per-subcarrier arrays, and kt_model_dfts_job then claims the
// scratch rows and the LLRs of every DFT-s-OFDM layer.
struct kt_dfts_job_t {
  int rbs = 0;
  int layers = 0;
  uint32_t dfts = 0;  // one bit per DFT-s-OFDM layer below U
  int32_t modulation[16] = {};
  int32_t llr_scale = 0;
  uint64_t llr_addr = 0;
  uint64_t llr_stride = 0;
  uint64_t scratch_addr = 0;

  std::vector<int16_t> eq;            // [k][t][l][2] equalized symbols
  std::vector<uint8_t> erased;        // [k][t][l] LLRs of the RE erased
  std::vector<int32_t> mu16;          // [k][l] gain as the SME sends it
  std::vector<uint8_t> layer_erased;  // [k][l] layer erased at every symbol of the subcarrier

  void resize(int rb_count, int layer_count);
  uint64_t scratch_row(int layer) const { return scratch_addr + 576 * uint64_t(rbs) * layer; }
};

struct kt_dfts_gain_t {
  int32_t mu_bar16 = 0;  // averaged gain in Q0.16 (2^16 at most)
  int32_t rho_bar = 0;   // SINR in Q16.4 formed from mu_bar16
  int32_t scale = 0;     // cm of the demapper
  int32_t shift = 0;     // csh of the demapper
};

struct kt_dfts_result_t {
  kt_dfts_gain_t gain[16];
  uint32_t sinr[16] = {};        // status SINR sum of each DFT-s-OFDM layer
  uint8_t row_erased[16][12] = {};
};

// Averaged gain of one layer from the per-subcarrier gains and erasures.
kt_dfts_gain_t kt_model_dfts_gain(const kt_dfts_job_t &job, int layer);

// claim(addr, value, known): known is false where the byte is written but its value is not
// specified. unknown(lo, hi) tells whether scratch bytes lo to hi may not hold what the job wrote
// (a failed scratch write), so that LLRs computed from them are not known either.
typedef std::function<void(uint64_t, uint8_t, bool)> kt_dfts_claim_t;
typedef std::function<bool(uint64_t, uint64_t)> kt_dfts_unknown_t;
void kt_model_dfts_job(const kt_dfts_job_t &job, const kt_dfts_claim_t &claim, const kt_dfts_unknown_t &unknown,
                       kt_dfts_result_t &result);

#endif
