// =============================================================================
// kcf_dpd_tb_loop.h
// Test carriers, GMP estimation and linearity measurements
// =============================================================================

#ifndef KCF_DPD_TB_LOOP_H
#define KCF_DPD_TB_LOOP_H

#include <complex>
#include <cstdint>
#include <random>
#include <vector>

#include "kcf_dpd_model.h"

namespace kcf_dpd_tb {

using Complex = std::complex<double>;
using Signal = std::vector<Complex>;

// =============================================================================
// FFT
// =============================================================================

// In place, length a power of two; the inverse is unscaled
void loop_fft(Signal& data, bool inverse);

// =============================================================================
// OFDM carriers
// =============================================================================

// 100 MHz NR carriers at 30 kHz spacing, 273 resource blocks of random 256QAM
// symbols, without cyclic prefix, so every symbol is one period of its FFT
struct CarrierPlan {
  double sample_rate = 983.04e6;
  std::vector<double> offsets_hz;  // carrier centers, rounded to the grid
  double rms_dbfs = -15.0;
};

class CarrierSignal {
 public:
  CarrierSignal(const CarrierPlan& plan, uint64_t seed);

  int symbol_length() const { return symbol_length_; }
  int carriers() const { return static_cast<int>(centers_.size()); }
  int subcarriers() const { return width_; }
  int center_bin(int carrier) const { return centers_[carrier]; }
  double sample_rate() const { return plan_.sample_rate; }

  // Appends whole symbols to the record
  void add_symbols(int count);
  const std::vector<kcf_dpd::Sample>& samples() const { return samples_; }
  Signal signal() const;  // the quantized record, full scale 1
  size_t length() const { return samples_.size(); }

  // Occupied bins of carrier k, and the bins of its neighbours one carrier
  // bandwidth either side of the whole group
  std::vector<int> carrier_bins(int carrier) const;
  std::vector<int> adjacent_bins(bool upper) const;

 private:
  CarrierPlan plan_;
  int symbol_length_;
  int width_;
  std::vector<int> centers_;
  double amplitude_;
  std::mt19937_64 rng_;
  std::vector<kcf_dpd::Sample> samples_;
};

kcf_dpd::Sample quantize_sample(const Complex& value, bool* limited = nullptr);

// =============================================================================
// Measurements
// =============================================================================

// Adjacent-channel leakage ratio in dB, the worse side, on whole symbols of a
// record that starts on a symbol boundary
double measure_aclr_db(const CarrierSignal& plan, const Signal& signal);

// Complex gain g that minimises |output - g input|^2
Complex ls_gain(const Signal& output, const Signal& input, size_t begin,
                size_t end);

// |output / g - input|^2 over |input|^2 with the least-squares gain, in dB
double measure_nmse_db(const Signal& output, const Signal& input,
                       size_t begin, size_t end);

// Amplitude at the given CCDF probability, full scale 1
double ccdf_amplitude(const Signal& signal, double probability);

double power_db(double ratio);

// =============================================================================
// GMP estimation
// =============================================================================

struct GmpBranch {
  int data_delay = 0;
  int env_delay = 0;
};

// Branch delays of the closed loop, as many as the build has
std::vector<GmpBranch> loop_branches(int branches);

// Orders of the amplitude polynomial of each branch: F(r) = sum a_k r^k
constexpr int kGmpOrders = 7;

using GmpCoefficients = std::vector<std::vector<Complex>>;  // [branch][k]

// Least squares of target(n) against x(n - l) |x(n - e)|^k over n in
// [first, end), with first at least the largest delay, and a ridge term on
// the coefficients of the unit-norm columns
GmpCoefficients fit_gmp(const std::vector<GmpBranch>& branches,
                        const Signal& basis, const Signal& target,
                        size_t first, size_t end, double ridge = 0.0);

// The GMP in double precision over a whole record, zero before its start
Signal apply_gmp(const std::vector<GmpBranch>& branches,
                 const GmpCoefficients& coefficients, const Signal& input);

// Complex least squares by Householder QR on unit-norm columns, with an
// optional ridge term lambda |c|^2 on their coefficients
std::vector<Complex> solve_least_squares(std::vector<std::vector<Complex>> columns,
                                         std::vector<Complex> rhs, double ridge = 0.0);

}  // namespace kcf_dpd_tb

#endif
