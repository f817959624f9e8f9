// =============================================================================
// align_signal.h
// OFDM test captures with a known observation path
// =============================================================================

#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

#include "align_ref.h"

namespace align_signal {

typedef std::complex<double> cd;

const int PERIOD = 8192;

// -----------------------------------------------------------------------------
// Transform
// -----------------------------------------------------------------------------

inline void fft(std::vector<cd> &data, bool inverse) {
  const size_t size = data.size();
  for (size_t i = 1, j = 0; i < size; ++i) {
    size_t bit = size >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= size; len <<= 1) {
    double angle = 2 * M_PI / (double)len * (inverse ? 1 : -1);
    cd root(std::cos(angle), std::sin(angle));
    for (size_t i = 0; i < size; i += len) {
      cd w(1);
      for (size_t j = 0; j < len / 2; ++j) {
        cd u = data[i + j];
        cd v = data[i + j + len / 2] * w;
        data[i + j] = u + v;
        data[i + j + len / 2] = u - v;
        w *= root;
      }
    }
  }
  if (inverse)
    for (auto &value : data) value /= (double)size;
}

// -----------------------------------------------------------------------------
// Signal
// -----------------------------------------------------------------------------

struct Carrier {
  double center_hz;
  double width_hz;
};

// Spectrum of a periodic OFDM signal with random 256QAM-like points, unit RMS
inline std::vector<cd> ofdm_spectrum(double rate_hz, const std::vector<Carrier> &carriers,
                                     std::mt19937 &rng) {
  std::vector<cd> spectrum(PERIOD, cd(0));
  std::uniform_int_distribution<int> level(0, 15);
  for (const Carrier &carrier : carriers) {
    double low = (carrier.center_hz - carrier.width_hz / 2) / rate_hz * PERIOD;
    double high = (carrier.center_hz + carrier.width_hz / 2) / rate_hz * PERIOD;
    for (int bin = (int)std::ceil(low); bin <= (int)std::floor(high); ++bin) {
      if (bin == 0) continue;
      int index = ((bin % PERIOD) + PERIOD) % PERIOD;
      spectrum[index] = cd(level(rng) - 7.5, level(rng) - 7.5);
    }
  }
  double energy = 0;
  for (auto &value : spectrum) energy += std::norm(value);
  double scale = (double)PERIOD / std::sqrt(energy);
  for (auto &value : spectrum) value *= scale;
  return spectrum;
}

// Time signal of a spectrum delayed by a fraction of samples
inline std::vector<cd> delayed(const std::vector<cd> &spectrum, double delay) {
  std::vector<cd> data(PERIOD);
  for (int index = 0; index < PERIOD; ++index) {
    int bin = index < PERIOD / 2 ? index : index - PERIOD;
    double angle = -2 * M_PI * bin * delay / PERIOD;
    data[index] = spectrum[index] * cd(std::cos(angle), std::sin(angle));
  }
  fft(data, true);
  return data;
}

inline int clip16(double value) {
  long rounded = std::lround(value);
  if (rounded > 32767) return 32767;
  if (rounded < -32768) return -32768;
  return (int)rounded;
}

// -----------------------------------------------------------------------------
// Captures of a linear observation path
// -----------------------------------------------------------------------------

struct Path {
  double delay;  // samples, observation later than the tap
  double gain_db;
  double phase_deg;
  double snr_db;
  double rms;  // transmit RMS, full scale 1
};

// The capture delays the tap by D + f/64 and scales the observation by the
// capture gain, as the capture unit would with ideal filters
inline void captures(const std::vector<cd> &spectrum, const Path &path, int delay, int fraction,
                     int gain_i, int gain_q, std::mt19937 &rng,
                     std::vector<align_ref::Sample> &tx, std::vector<align_ref::Sample> &obs) {
  const double full = 32768.0;
  std::vector<cd> tap = delayed(spectrum, delay + fraction / 64.0);
  std::vector<cd> seen = delayed(spectrum, path.delay);
  cd path_gain = std::polar(std::pow(10.0, path.gain_db / 20), path.phase_deg * M_PI / 180);
  cd capture_gain(gain_i / 65536.0, gain_q / 65536.0);
  double noise_rms = std::pow(10.0, -path.snr_db / 20) * std::abs(path_gain);
  std::normal_distribution<double> noise(0.0, noise_rms / std::sqrt(2.0));
  tx.resize(4096);
  obs.resize(4096);
  int offset = (int)(rng() % 2048);
  for (int n = 0; n < 4096; ++n) {
    cd t = tap[n + offset] * path.rms * full;
    cd o = (seen[n + offset] * path_gain + cd(noise(rng), noise(rng))) * capture_gain * path.rms *
           full;
    tx[n] = {clip16(t.real()), clip16(t.imag())};
    obs[n] = {clip16(o.real()), clip16(o.imag())};
  }
}

}  // namespace align_signal
