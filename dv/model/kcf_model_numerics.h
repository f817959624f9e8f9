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

// Threshold that a correction aims at, T times the iteration's level of at
// most 0x8000
uint32_t target_threshold(uint32_t threshold, uint32_t level);

// Look-ahead of every qualified peak, and the free generators that a
// secondary peak leaves
constexpr int kSecondaryGuard = 4;
constexpr int kSecondaryReserve = 3;

// Peak rule at index 1 of energy[0 .. guard + 1]. Without guarded, a peak
// that the full guard passes over does not qualify; with it, such a peak
// qualifies as guarded.
bool qualifies(const uint32_t* energy, int guard, uint32_t threshold,
               bool* guarded = nullptr);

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

// Energy of one phase of a prototype within the band -beta to beta of half
// the rate at twice the sample rate, LSB 2^-16; beta = 1 gives the whole energy
uint32_t prototype_energy(const uint32_t* words, double beta = 1.0);

// =============================================================================
// Weight loop
// =============================================================================

// Base-2 logarithm of an unsigned integer of up to 58 bits, LSB 2^-16
int64_t log2_fixed(uint64_t value);

// Division truncated toward zero, zero for a zero divisor
int64_t divide(int64_t value, int64_t count);

struct LogLimits {
  int64_t floor;    // signed Q5.11
  int64_t ceiling;
  int64_t clamp(int64_t value) const;
};

// Inputs of a window update: D, L and the band sums of the window, and the
// enables, budgets and report of its record
struct EstimateInput {
  uint64_t injected;    // D, LSB 2^-30
  uint64_t length;      // L, beats
  int lambda;           // 1 in the large build, 0 in the small build
  uint64_t band_total;  // F, LSB 2^-34
  std::vector<uint64_t> band;  // F_k
  std::vector<bool> enable;
  std::vector<uint16_t> budget;
  std::vector<uint32_t> power;
};

struct Estimate {
  std::vector<bool> measured;
  std::vector<int64_t> v;    // log2 EVM^2, LSB 2^-16
  std::vector<int64_t> rho;  // log2 EVM^2 / B^2, LSB 2^-16
  std::vector<int16_t> evm;  // CAR_EVM, Q8.8
};

Estimate estimate(const EstimateInput& input);

// Log weight moves of the carriers in use; fewer than two leave them alone
std::vector<int16_t> control(const std::vector<int16_t>& log_weight,
                             const std::vector<int64_t>& rho,
                             const std::vector<bool>& in_use, uint16_t step,
                             const LogLimits& limits);

// Table values of one side of a commit
struct PlacementTable {
  std::vector<bool> enable;
  std::vector<uint16_t> budget;
  std::vector<uint32_t> energy;
};

struct Placement {
  std::vector<int16_t> log_weight;  // placed carriers changed, others kept
  std::vector<bool> placed;
};

Placement place(const std::vector<int16_t>& log_weight, const PlacementTable& in_force,
                const PlacementTable& committed, const std::vector<uint32_t>& power,
                const LogLimits& limits);

// Normalization with the carriers in use that are not placed set to the mean
// of the placed ones first
std::vector<uint32_t> normalize_placed(std::vector<int16_t>& log_weight,
                                       const std::vector<bool>& in_use,
                                       const std::vector<bool>& placed);


// =============================================================================
// Band energy
// =============================================================================

// One complex value of the band spectrum path, 18-bit components
struct BandValue {
  int32_t re;
  int32_t im;
};

// Sine taper of the fold, 256 L entries, unsigned Q0.17
const std::vector<uint32_t>& band_taper(int lanes);

// Fold of one lane. Pushing the difference of beat 256 h + 255 completes
// block h, which belongs to the window of beat 256 h.
class BandFold {
 public:
  BandFold(int lanes, int lane);
  void clear();
  // Difference per component, LSB 2^-15; true when a block is complete
  bool push(int32_t d_i, int32_t d_q, std::vector<BandValue>& block);

 private:
  int lanes_;
  int lane_;
  int64_t position_ = 0;
  std::vector<BandValue> held_;  // a of the previous 256 beats
  std::vector<BandValue> block_;
};

// Twiddle W_length^exponent with the rounding and saturation of the rotator
BandValue band_rotate(BandValue value, int exponent, int length);

// 256-point radix-4 FFT of a block, natural order, scaled by 1/256
std::vector<BandValue> band_fft(const std::vector<BandValue>& block);

// Two lanes joined into 512 points
std::vector<BandValue> band_join(const std::vector<BandValue>& first,
                                 const std::vector<BandValue>& second);

// Band of one carrier in units of Fs / 2^16, [low, high)
struct BandEdges {
  bool enable;
  int32_t low;
  int32_t high;
};

BandEdges band_edges(bool enable, int32_t offset, uint16_t width);
bool bin_in_band(int bin, const BandEdges& band, int lanes);
bool band_empty(const BandEdges& band, int lanes);

// F and F_k of one window, LSB 2^-34 of the block power
struct BandSums {
  uint64_t total = 0;
  std::vector<uint64_t> band;
};

void add_block_power(const std::vector<BandValue>& spectrum, const std::vector<BandEdges>& bands,
                     int lanes, BandSums& sums);

}  // namespace kcf

#endif
