// =============================================================================
// kcf_model_numerics.h
// Integer recipes of detection, correction, synthesis and weights
// =============================================================================

#ifndef KCF_MODEL_NUMERICS_H
#define KCF_MODEL_NUMERICS_H

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "kcf_model.h"

namespace kcf {

// =============================================================================
// Correction
// =============================================================================

struct Correction {
  int32_t c_i;
  int32_t c_q;
  uint32_t csq;
};

// Detection samples before, center and after, LSB 2^-15; threshold LSB 2^-16
Correction correction(const std::array<int32_t, 3>& d_i,
                      const std::array<int32_t, 3>& d_q, uint32_t threshold);

// Real-arithmetic correction in units of full scale
std::complex<double> ideal_correction(const std::array<std::complex<double>, 3>& d,
                                      double threshold);

struct CorrectionTables {
  std::array<int64_t, 96> rs;
  std::array<int64_t, 64> rc;
  std::array<int64_t, 32> c0;
  std::array<int64_t, 32> c1;
  std::array<int64_t, 32> c2;
};

const CorrectionTables& correction_tables();

// =============================================================================
// Detection
// =============================================================================

// Half-band interpolator of the detection path
struct Interpolator {
  std::vector<int32_t> taps;  // h of x[n - j] + x[n + 1 + j], j = 0, 1, ...
  int shift;                  // output LSB is the input LSB after the shift
  std::vector<double> ideal;  // the same taps in units of one

  static const Interpolator& get();
};

uint32_t detection_energy(int32_t i, int32_t q);
uint32_t threshold_power(uint32_t threshold);

// Condition 1 of the peak rule, with the squared threshold T2
bool above_threshold(uint32_t before, uint32_t center, uint32_t after, uint32_t power);

// Peak rule at index 1 of energy[0 .. guard + 1]
bool qualifies(const uint32_t* energy, int guard, uint32_t threshold);

// =============================================================================
// Synthesis
// =============================================================================

struct SynthCarrier {
  int32_t offset;
  uint32_t weight;  // Q1.17
  const uint32_t* words;  // 128 prototype words of the carrier's slot
};

const std::array<int32_t, 4096>& sine_table();

void synthesize(const std::vector<SynthCarrier>& carriers, Pulse& pulse);

// Composite in real arithmetic, u = -255 to 254, units of full scale
std::vector<std::complex<double>> synthesize_ideal(
    const std::vector<SynthCarrier>& carriers);

int16_t prototype_coefficient(const uint32_t* words, int offset);

// =============================================================================
// Weights
// =============================================================================

// Linear weights for the carriers in use, from their log weights
std::vector<uint32_t> normalize(const std::vector<int16_t>& log_weight,
                                const std::vector<bool>& in_use);

uint32_t prototype_energy(const uint32_t* words);

}  // namespace kcf

#endif
