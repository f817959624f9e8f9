// =============================================================================
// kcf_tb_signal.h
// OFDM stimulus, prototypes and signal measurements
// =============================================================================

#ifndef KCF_TB_SIGNAL_H
#define KCF_TB_SIGNAL_H

#include <complex>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

namespace kcf_tb {

using Complex = std::complex<double>;

// =============================================================================
// FFT
// =============================================================================

// In place, length a power of two; inverse is unscaled
void fft(std::vector<Complex>& data, bool inverse);

// =============================================================================
// Prototypes
// =============================================================================

struct Prototype {
  int bandwidth_mhz = 0;
  int resource_blocks = 0;
  uint32_t energy = 0;  // SLOT_ENERGY code, LSB 2^-16
  std::vector<uint32_t> words;
};

struct PrototypeSet {
  double sample_rate = 0.0;
  std::vector<Prototype> prototypes;

  const Prototype& find(int bandwidth_mhz) const;
};

PrototypeSet load_prototypes(const std::string& path);

// =============================================================================
// OFDM carriers
// =============================================================================

struct CarrierSpec {
  double offset_hz = 0.0;  // rounded to the subcarrier grid
  int bandwidth_mhz = 100;
  double power_db = 0.0;   // relative to the other carriers
  double budget = 0.05;    // EVM fraction
};

// New offset and power of one carrier from a given symbol on
struct CarrierChange {
  int symbol = 0;
  int index = 0;
  double offset_hz = 0.0;
  double power_db = 0.0;
};

class OfdmSource {
 public:
  OfdmSource(double sample_rate, const std::vector<CarrierSpec>& carriers,
             double rms_dbfs, uint64_t seed);

  int symbol_length() const { return symbol_length_; }
  int carriers() const { return static_cast<int>(carriers_.size()); }
  const CarrierSpec& carrier(int index) const { return carriers_[index]; }
  int center_bin(int index) const { return centers_[index]; }
  int center_bin(int symbol, int index) const {
    return symbol_centers_.at(symbol).at(index);
  }
  int subcarriers(int index) const { return widths_[index]; }

  // Append one symbol to the sample record
  void next_symbol();

  // Retune or rescale a carrier from a symbol not yet made
  void schedule(const CarrierChange& change);
  int symbols() const { return symbols_; }

  // Quantized composite, Q1.15 per component
  const std::vector<int16_t>& i() const { return i_; }
  const std::vector<int16_t>& q() const { return q_; }
  void overwrite(size_t n, int16_t i, int16_t q);
  size_t length() const { return i_.size(); }

  // Mean power per sample of one carrier over [begin, end), full scale 1
  double carrier_power(int index, size_t begin, size_t end) const;

  // Transmitted bin values of one symbol and carrier, in the composite's scale
  const std::vector<Complex>& reference(int symbol, int index) const;

  // Carrier offset in units of Fs / 2^32
  int32_t offset_code(int index) const;

 private:
  double sample_rate_;
  int symbol_length_;
  std::vector<CarrierSpec> carriers_;
  std::vector<int> centers_;
  std::vector<int> widths_;
  std::vector<double> amplitudes_;
  std::vector<CarrierChange> changes_;
  std::vector<std::vector<int>> symbol_centers_;
  std::mt19937_64 rng_;
  int symbols_ = 0;
  std::vector<int16_t> i_;
  std::vector<int16_t> q_;
  std::vector<std::vector<double>> carrier_energy_;  // prefix sums per carrier
  std::vector<std::vector<std::vector<Complex>>> references_;

  int grid_center(double offset_hz, int width) const;
};

// =============================================================================
// Measurements
// =============================================================================

// EVM of one carrier over whole symbols, as a power ratio
double measure_evm2(const OfdmSource& source, int carrier,
                    const std::vector<Complex>& output, int first_symbol,
                    int last_symbol);

// Peak-to-average power at the given CCDF probability on the 4x-interpolated
// signal, in dB
double measure_papr_db(const std::vector<Complex>& signal,
                       double probability);

// The same on the samples alone, without interpolation
double measure_sample_papr_db(const std::vector<Complex>& signal,
                              double probability);

double to_db(double ratio);

}  // namespace kcf_tb

#endif
