// =============================================================================
// kcf_dpd_model_obs.cpp
// Capture and alignment part of the DPD model
// =============================================================================

#include "kcf_dpd_model_obs.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <memory>
#include <stdexcept>

namespace kcf_dpd {

namespace {

using Wide = __int128;

constexpr double kPi = 3.14159265358979323846;
constexpr double kKaiserBeta = 6.0;
constexpr double kKaiserHalfSpan = 4.0;

constexpr uint32_t kCapWindowBase = 0x8000;
constexpr uint32_t kObsWindowBase = 0xC000;
constexpr uint32_t kCapDelayMask  = 0x003F03FF;
constexpr uint32_t kGainMask      = 0x0003FFFF;
constexpr uint32_t kRangeMask     = 0x03FF07FF;
constexpr int kReadWaits          = 2;
constexpr size_t kTapKeep         = 2048;

int64_t saturate(int64_t value, int64_t low, int64_t high) {
  return std::min(std::max(value, low), high);
}

int64_t sat18(int64_t value) { return saturate(value, -131072, 131071); }

int16_t sat16(int64_t value) {
  return static_cast<int16_t>(saturate(value, -32768, 32767));
}

int bitlen(unsigned __int128 value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

// norm(x) = (k, x >> k) with k = max(0, bitlen(x) - 17)
struct Norm {
  int shift;
  int64_t mantissa;
};

Norm norm(unsigned __int128 value) {
  const int shift = std::max(0, bitlen(value) - 17);
  return Norm{shift, static_cast<int64_t>(value >> shift)};
}

// rnd(num / den) for den > 0, half away from zero
Wide round_ratio(Wide num, Wide den) {
  const Wide magnitude = num < 0 ? -num : num;
  const Wide rounded = (2 * magnitude + den) / (2 * den);
  return num < 0 ? -rounded : rounded;
}

// num 2^exponent / den, rounded half away from zero
Wide round_scaled(Wide num, int exponent, Wide den) {
  if (exponent >= 0) return round_ratio(num << exponent, den);
  return round_ratio(num, den << (-exponent));
}

int sign(int64_t value) { return (value > 0) - (value < 0); }

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 200; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
    if (term < 1e-20 * sum) break;
  }
  return sum;
}

struct Sums {
  int64_t re = 0;
  int64_t im = 0;
};

// obs(n) conj(tx(m))
void accumulate(Sums& sums, Sample obs, Sample tx) {
  sums.re += static_cast<int64_t>(obs.i) * tx.i + static_cast<int64_t>(obs.q) * tx.q;
  sums.im += static_cast<int64_t>(obs.q) * tx.i - static_cast<int64_t>(obs.i) * tx.q;
}

int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

}  // namespace

// =============================================================================
// Capture numerics
// =============================================================================

int32_t sign_extend(uint32_t value, int bits) {
  const uint32_t mask = (bits >= 32) ? 0xFFFFFFFFu : ((1u << bits) - 1);
  const uint32_t field = value & mask;
  const uint32_t top = 1u << (bits - 1);
  return static_cast<int32_t>(field ^ top) - static_cast<int32_t>(top);
}

const FracTable& frac_coefficients() {
  static const FracTable table = [] {
    FracTable result{};
    for (int phase = 0; phase < kPhases; ++phase) {
      std::array<double, kFracTaps> taps{};
      double sum = 0.0;
      for (int k = 0; k < kFracTaps; ++k) {
        const double d = k - kFracAhead - phase / 64.0;
        const double ratio = d / kKaiserHalfSpan;
        const double window =
            bessel_i0(kKaiserBeta * std::sqrt(std::max(0.0, 1.0 - ratio * ratio))) /
            bessel_i0(kKaiserBeta);
        const double sinc = d == 0.0 ? 1.0 : std::sin(kPi * d) / (kPi * d);
        taps[k] = sinc * window;
        sum += taps[k];
      }
      for (int k = 0; k < kFracTaps; ++k) {
        result[phase][k] =
            static_cast<int32_t>(std::floor(65536.0 * taps[k] / sum + 0.5));
      }
    }
    return result;
  }();
  return table;
}

Sample frac_filter(const std::array<Sample, kFracTaps>& window, int phase) {
  const std::array<int32_t, kFracTaps>& taps = frac_coefficients().at(phase);
  int64_t sum_i = 0;
  int64_t sum_q = 0;
  for (int k = 0; k < kFracTaps; ++k) {
    sum_i += static_cast<int64_t>(taps[k]) * window[k].i;
    sum_q += static_cast<int64_t>(taps[k]) * window[k].q;
  }
  return Sample{sat16((sum_i + (1 << 15)) >> 16), sat16((sum_q + (1 << 15)) >> 16)};
}

Sample gain_product(Sample sample, int32_t gain_i, int32_t gain_q) {
  const int64_t product_i = static_cast<int64_t>(sample.i) * gain_i -
                            static_cast<int64_t>(sample.q) * gain_q;
  const int64_t product_q = static_cast<int64_t>(sample.i) * gain_q +
                            static_cast<int64_t>(sample.q) * gain_i;
  return Sample{sat16((product_i + (1 << 15)) >> 16),
                sat16((product_q + (1 << 15)) >> 16)};
}

std::vector<Sample> transmit_words(const std::vector<Sample>& tap,
                                   int64_t first, int64_t m0, int idelay,
                                   int fdelay) {
  std::vector<Sample> words(kCaptureSamples);
  for (int k = 0; k < kCaptureSamples; ++k) {
    std::array<Sample, kFracTaps> window{};
    for (int tap_index = 0; tap_index < kFracTaps; ++tap_index) {
      const int64_t index = m0 + k + kFracAhead - tap_index - idelay - first;
      if (index < 0 || index >= static_cast<int64_t>(tap.size())) {
        throw std::out_of_range("transmit word outside the tap record");
      }
      window[tap_index] = tap[static_cast<size_t>(index)];
    }
    words[k] = frac_filter(window, fdelay);
  }
  return words;
}

int capture_pipeline(const Config& config) { return config.lanes == 2 ? 11 : 12; }

int capture_span(const Config& config, int start_lane) {
  return capture_pipeline(config) + start_lane + kCaptureSamples / config.lanes - 1;
}

// =============================================================================
// Alignment numerics
// =============================================================================

uint32_t AlignResult::lag_word() const {
  return (static_cast<uint32_t>(lag) & 0x7FF) | (static_cast<uint32_t>(frac) << 16);
}

AlignResult align_captures(const std::vector<Sample>& tx,
                           const std::vector<Sample>& obs,
                           const AlignSettings& settings, int idelay,
                           int fdelay, int32_t cap_gain_i, int32_t cap_gain_q) {
  if (tx.size() != kCaptureSamples || obs.size() != kCaptureSamples) {
    throw std::invalid_argument("alignment needs two whole captures");
  }
  AlignResult result;

  // Search on the segment, lowest lag first so that ties keep it
  int peak = settings.first;
  Wide best = -1;
  for (int t = settings.first; t < settings.first + settings.count; ++t) {
    Sums sums;
    for (int n = kSegmentFirst; n <= kSegmentLast; ++n) {
      accumulate(sums, obs[n], tx[n - t]);
    }
    const int64_t re = magnitude(sums.re);
    const int64_t im = magnitude(sums.im);
    const int shift = norm(static_cast<unsigned __int128>(std::max(re, im))).shift;
    const Wide key = (static_cast<Wide>((re >> shift) * (re >> shift)) +
                      static_cast<Wide>((im >> shift) * (im >> shift)))
                     << (2 * shift);
    if (key > best) {
      best = key;
      peak = t;
    }
  }
  result.peak = peak;

  if (peak == settings.first || peak == settings.first + settings.count - 1) {
    result.edge = true;
    result.not_found = true;
    result.lag = peak;
    return result;
  }

  // Full-length sums at p - 1, p and p + 1
  Sums minus;
  Sums center;
  Sums plus;
  int64_t energy_tx = 0;
  int64_t energy_obs = 0;
  const int first = std::max(0, peak + 1);
  const int last = std::min(kCaptureSamples - 1, kCaptureSamples - 2 + peak);
  for (int n = first; n <= last; ++n) {
    accumulate(minus, obs[n], tx[n - peak + 1]);
    accumulate(center, obs[n], tx[n - peak]);
    accumulate(plus, obs[n], tx[n - peak - 1]);
    const Sample t = tx[n - peak];
    energy_tx += static_cast<int64_t>(t.i) * t.i + static_cast<int64_t>(t.q) * t.q;
    energy_obs += static_cast<int64_t>(obs[n].i) * obs[n].i +
                  static_cast<int64_t>(obs[n].q) * obs[n].q;
  }
  result.energy_tx = energy_tx;
  result.energy_obs = energy_obs;

  // Shared mantissa scale of the three correlations
  int64_t largest = 0;
  for (const Sums* sums : {&minus, &center, &plus}) {
    largest = std::max({largest, magnitude(sums->re), magnitude(sums->im)});
  }
  const int e = norm(static_cast<unsigned __int128>(largest)).shift;
  const int64_t x_minus = minus.re >> e;
  const int64_t y_minus = minus.im >> e;
  const int64_t x_center = center.re >> e;
  const int64_t y_center = center.im >> e;
  const int64_t x_plus = plus.re >> e;
  const int64_t y_plus = plus.im >> e;
  const Norm tx_norm = norm(static_cast<unsigned __int128>(energy_tx));
  const Norm obs_norm = norm(static_cast<unsigned __int128>(energy_obs));

  // Parabola vertex in steps of 1/64
  const int64_t p_minus = x_minus * x_minus + y_minus * y_minus;
  const int64_t p_center = x_center * x_center + y_center * y_center;
  const int64_t p_plus = x_plus * x_plus + y_plus * y_plus;
  const int64_t numerator = p_plus - p_minus;
  const int64_t curvature = 2 * p_center - p_minus - p_plus;
  int steps = 0;
  if (curvature <= 0 || magnitude(numerator) >= curvature) {
    steps = 32 * sign(numerator);
  } else {
    const Norm scaled = norm(static_cast<unsigned __int128>(curvature));
    const int64_t n = magnitude(numerator) >> scaled.shift;
    steps = sign(numerator) *
            static_cast<int>((64 * n + scaled.mantissa) / (2 * scaled.mantissa));
  }
  result.steps = steps;
  result.lag = steps < 0 ? peak - 1 : peak;
  result.frac = steps < 0 ? 64 + steps : steps;

  if (energy_tx == 0 || energy_obs == 0) {
    result.not_found = true;
    return result;
  }

  // Interpolated correlation, 8192 times the mantissa
  const int64_t u = steps;
  const int64_t x_i = 8192 * x_center + 64 * u * (x_plus - x_minus) +
                      u * u * (x_plus - 2 * x_center + x_minus);
  const int64_t y_i = 8192 * y_center + 64 * u * (y_plus - y_minus) +
                      u * u * (y_plus - 2 * y_center + y_minus);

  // Residual gain, Q2.16
  const int gain_exponent = e + 3 - tx_norm.shift;
  result.gain_i = static_cast<int32_t>(
      sat18(static_cast<int64_t>(round_scaled(x_i, gain_exponent, tx_norm.mantissa))));
  result.gain_q = static_cast<int32_t>(
      sat18(static_cast<int64_t>(round_scaled(y_i, gain_exponent, tx_norm.mantissa))));

  // Metric, Q0.16
  const int interp_shift =
      norm(static_cast<unsigned __int128>(std::max(magnitude(x_i), magnitude(y_i)))).shift;
  const Wide s_value =
      static_cast<Wide>((magnitude(x_i) >> interp_shift) * (magnitude(x_i) >> interp_shift)) +
      static_cast<Wide>((magnitude(y_i) >> interp_shift) * (magnitude(y_i) >> interp_shift));
  const Norm product = norm(static_cast<unsigned __int128>(
      static_cast<Wide>(tx_norm.mantissa) * obs_norm.mantissa));
  const int metric_exponent = 2 * interp_shift + 2 * e - 10 - tx_norm.shift -
                              obs_norm.shift - product.shift;
  Wide metric = 0;
  if (s_value > 0) {
    if (metric_exponent >= 0) {
      metric = metric_exponent > 60 ? Wide(65535)
                                    : (s_value << metric_exponent) / product.mantissa;
    } else if (-metric_exponent < 90) {
      metric = s_value / (static_cast<Wide>(product.mantissa) << (-metric_exponent));
    }
  }
  result.metric = static_cast<uint16_t>(metric > 65535 ? 65535 : metric);

  if (result.gain_i == 0 && result.gain_q == 0) {
    result.not_found = true;
    return result;
  }
  if (result.metric < settings.floor) {
    result.not_found = true;
    return result;
  }

  if (settings.write_back) {
    const int64_t composed = 64 * static_cast<int64_t>(idelay) + fdelay +
                             64 * static_cast<int64_t>(peak) + steps;
    if (composed < 0 || composed > 65535) {
      result.not_found = true;
      return result;
    }

    // Reciprocal of the residual gain, Q2.16
    const Norm power = norm(static_cast<unsigned __int128>(
        static_cast<int64_t>(result.gain_i) * result.gain_i +
        static_cast<int64_t>(result.gain_q) * result.gain_q));
    const int64_t inverse_i = sat18(static_cast<int64_t>(
        round_scaled(result.gain_i, 32 - power.shift, power.mantissa)));
    const int64_t inverse_q = sat18(static_cast<int64_t>(
        round_scaled(-static_cast<int64_t>(result.gain_q), 32 - power.shift,
                     power.mantissa)));

    result.written_back = true;
    result.idelay = static_cast<int>(composed >> 6);
    result.fdelay = static_cast<int>(composed & 63);
    result.cap_gain_i = static_cast<int32_t>(
        sat18((cap_gain_i * inverse_i - cap_gain_q * inverse_q + (1 << 15)) >> 16));
    result.cap_gain_q = static_cast<int32_t>(
        sat18((cap_gain_i * inverse_q + cap_gain_q * inverse_i + (1 << 15)) >> 16));
  }
  return result;
}

uint64_t align_cycles(const Config& config, int count, bool edge) {
  const bool large = config.lanes == 2;
  const uint64_t lags_per_pass = large ? 4 : 8;
  const uint64_t search_pass = large ? 1028 : 2062;
  const uint64_t full_pass = large ? 4100 : 8206;
  const uint64_t passes = (static_cast<uint64_t>(count) + lags_per_pass - 1) / lags_per_pass;
  uint64_t cycles = 2 + passes * search_pass + 40;
  if (!edge) cycles += full_pass + 560;
  return cycles;
}

// =============================================================================
// Unit: registers and commands
// =============================================================================

ObsModel::ObsModel(const Config& config)
    : config_(config),
      tx_words_(kCaptureSamples),
      obs_words_(kCaptureSamples) {
  reset();
  words_known_ = false;
}

void ObsModel::reset() {
  cap_ctrl_ = 0;
  cap_level_ = 0xFFFF;
  cap_delay_ = 0;
  cap_gain_i_ = 0x10000;
  cap_gain_q_ = 0;
  align_ctrl_ = 0;
  align_range_ = 0x00400000;
  align_floor_ = 0x1000;
  arm_now_ = false;
  disarm_now_ = false;
  trigger_now_ = false;
  align_now_ = false;

  // Words of a capture stopped by reset are not specified
  if (state_ == State::kCapture) words_known_ = false;
  state_ = State::kIdle;
  valid_ = false;
  aborted_ = false;
  remembered_ = false;
  done_pulse_ = false;
  abort_pulse_ = false;
  armed_settings_ = CaptureSettings{};
  fill_ = 0;

  tap_count_ = 0;
  obs_count_ = 0;
  tap_history_.clear();
  tap_first_ = 0;
  obs_record_.clear();

  align_busy_ = false;
  align_valid_ = false;
  pending_result_ = AlignResult{};
  result_ = AlignResult{};
}

bool ObsModel::maps(uint32_t addr) const {
  if (addr >= kCapWindowBase) return true;
  switch (addr) {
    case reg::kCapCtrl:
    case reg::kCapLevel:
    case reg::kCapDelay:
    case reg::kCapGainI:
    case reg::kCapGainQ:
    case reg::kAlignCtrl:
    case reg::kAlignRange:
    case reg::kAlignFloor:
    case reg::kAlignLag:
    case reg::kAlignGainI:
    case reg::kAlignGainQ:
    case reg::kAlignMetric:
      return true;
    default:
      return false;
  }
}

bool ObsModel::capture_locked() const {
  return state_ != State::kIdle || align_busy_;
}

bool ObsModel::settings_locked() const { return capture_locked(); }

uint32_t ObsModel::status_bits() const {
  uint32_t bits = 0;
  if (state_ == State::kArmed) bits |= reg::kStatusArmed;
  if (state_ == State::kCapture) bits |= reg::kStatusCapturing;
  if (valid_) bits |= reg::kStatusCaptureValid;
  if (aborted_) bits |= reg::kStatusCaptureAborted;
  if (align_busy_) bits |= reg::kStatusAlignBusy;
  if (align_valid_) bits |= reg::kStatusAlignValid;
  if (align_valid_ && result_.not_found) bits |= reg::kStatusAlignNotFound;
  return bits;
}

ApbResult ObsModel::access(uint32_t addr, bool write, uint32_t wdata, uint64_t) {
  ApbResult result;

  // Capture window
  if (addr >= kCapWindowBase) {
    if (write || capture_locked()) {
      result.error = true;
      return result;
    }
    const bool observation = addr >= kObsWindowBase;
    const size_t index = ((addr - (observation ? kObsWindowBase : kCapWindowBase)) >> 2);
    const Sample word = observation ? obs_words_[index] : tx_words_[index];
    result.waits = kReadWaits;
    result.rdata = pack_sample(word);
    result.known = words_known_;
    return result;
  }

  // Results
  switch (addr) {
    case reg::kAlignLag:
    case reg::kAlignGainI:
    case reg::kAlignGainQ:
    case reg::kAlignMetric:
      if (write) {
        result.error = true;
      } else if (addr == reg::kAlignLag) {
        result.rdata = result_.lag_word();
      } else if (addr == reg::kAlignGainI) {
        result.rdata = static_cast<uint32_t>(result_.gain_i) & kGainMask;
      } else if (addr == reg::kAlignGainQ) {
        result.rdata = static_cast<uint32_t>(result_.gain_q) & kGainMask;
      } else {
        result.rdata = result_.metric;
      }
      return result;
    default:
      break;
  }

  // Settings
  uint32_t* target = nullptr;
  uint32_t mask = 0;
  bool locked = false;
  switch (addr) {
    case reg::kCapCtrl:    target = &cap_ctrl_;    mask = 0x3;           locked = capture_locked(); break;
    case reg::kCapLevel:   target = &cap_level_;   mask = 0xFFFF;        locked = capture_locked(); break;
    case reg::kCapDelay:   target = &cap_delay_;   mask = kCapDelayMask; locked = capture_locked(); break;
    case reg::kCapGainI:   target = &cap_gain_i_;  mask = kGainMask;     locked = capture_locked(); break;
    case reg::kCapGainQ:   target = &cap_gain_q_;  mask = kGainMask;     locked = capture_locked(); break;
    case reg::kAlignCtrl:  target = &align_ctrl_;  mask = 0x1;           locked = align_busy_;      break;
    case reg::kAlignRange: target = &align_range_; mask = kRangeMask;    locked = align_busy_;      break;
    case reg::kAlignFloor: target = &align_floor_; mask = 0xFFFF;        locked = align_busy_;      break;
    default:
      result.error = true;
      return result;
  }
  if (!write) {
    result.rdata = *target;
    return result;
  }
  if (locked) {
    result.error = true;
    return result;
  }
  if (addr == reg::kAlignRange) {
    const int first = sign_extend(wdata, 11);
    const int count = static_cast<int>((wdata >> 16) & 0x3FF);
    if (count < 3 || count > 512 || first + count - 1 > 1023) {
      result.error = true;
      return result;
    }
  }
  *target = wdata & mask;
  return result;
}

bool ObsModel::command(uint32_t bit, uint64_t) {
  if (bit == reg::kCmdArm) {
    if (align_busy_) return true;
    arm_now_ = true;
    return false;
  }
  if (bit == reg::kCmdTrigger) {
    trigger_now_ = true;
    return false;
  }
  if (bit == reg::kCmdAlign) {
    if (!valid_ || state_ != State::kIdle || align_busy_) return true;
    align_now_ = true;
    return false;
  }
  if (bit == reg::kCmdDisarm) {
    disarm_now_ = true;
    return false;
  }
  return true;
}

CaptureSettings ObsModel::current_settings(bool tx_tap) const {
  CaptureSettings settings;
  settings.tx_tap = tx_tap;
  settings.source = static_cast<int>(cap_ctrl_ & 3);
  settings.level = static_cast<uint16_t>(cap_level_);
  settings.idelay = static_cast<int>(cap_delay_ & 0x3FF);
  settings.fdelay = static_cast<int>((cap_delay_ >> 16) & 0x3F);
  settings.gain_i = sign_extend(cap_gain_i_, 18);
  settings.gain_q = sign_extend(cap_gain_q_, 18);
  return settings;
}

// =============================================================================
// Unit: clock edge
// =============================================================================

void ObsModel::start_capture(const ObsEdge& edge, int lane) {
  state_ = State::kCapture;
  start_cycle_ = edge.cycle;
  start_lane_ = lane;
  end_cycle_ = edge.cycle + static_cast<uint64_t>(capture_span(config_, lane));
  start_tap_ = tap_count_ + lane;
  start_obs_ = obs_count_ + lane;
  remembered_ = false;
  obs_record_.clear();
}

void ObsModel::finish_capture() {
  const CaptureSettings& settings = armed_settings_;
  const std::vector<Sample> tap(tap_history_.begin(), tap_history_.end());
  tx_words_ = transmit_words(tap, tap_first_, start_tap_, settings.idelay,
                             settings.fdelay);
  for (int k = 0; k < kCaptureSamples; ++k) {
    obs_words_[k] = gain_product(obs_record_.at(static_cast<size_t>(start_lane_ + k)),
                                 settings.gain_i, settings.gain_q);
  }
  words_known_ = true;
  state_ = State::kIdle;
  valid_ = true;
  done_pulse_ = true;
  ++completions_;
}

void ObsModel::stop_capture() {
  words_known_ = false;
  obs_record_.clear();
}

void ObsModel::clock(const ObsEdge& edge, ObsEvents& events) {
  const int lanes = config_.lanes;
  const bool tap_moves = edge.step && edge.tap_valid;
  const bool orx_moves = edge.orx_valid;

  // Pulses of this cycle
  events.capture_done = done_pulse_;
  events.capture_aborted = abort_pulse_;
  done_pulse_ = false;
  abort_pulse_ = false;

  // Alignment completion, then a new start
  bool clear_valid = false;
  if (align_busy_ && edge.cycle == align_end_) {
    result_ = pending_result_;
    align_busy_ = false;
    align_valid_ = true;
    events.align_done = true;
    events.align_not_found = result_.not_found;
    ++alignments_;
    if (result_.written_back) {
      cap_delay_ = static_cast<uint32_t>(result_.idelay) |
                   (static_cast<uint32_t>(result_.fdelay) << 16);
      cap_gain_i_ = static_cast<uint32_t>(result_.cap_gain_i) & kGainMask;
      cap_gain_q_ = static_cast<uint32_t>(result_.cap_gain_q) & kGainMask;
      clear_valid = true;
    }
    if (align_hook_ != nullptr) align_hook_(align_context_, result_);
  }
  if (align_now_) {
    const int first = sign_extend(align_range_, 11);
    const int count = static_cast<int>((align_range_ >> 16) & 0x3FF);
    align_settings_.first = first;
    align_settings_.count = count;
    align_settings_.floor = static_cast<uint16_t>(align_floor_);
    align_settings_.write_back = (align_ctrl_ & 1) != 0;
    // The write-back composes with the settings that the capture took at its
    // arm, because software may rewrite the registers after the capture
    const CaptureSettings& settings = armed_settings_;
    pending_result_ = align_captures(tx_words_, obs_words_, align_settings_,
                                     settings.idelay, settings.fdelay,
                                     settings.gain_i, settings.gain_q);
    align_busy_ = true;
    align_valid_ = false;
    align_start_ = edge.cycle;
    align_end_ = edge.cycle + align_cycles(config_, count, pending_result_.edge);
  }
  if (clear_valid && state_ == State::kIdle) valid_ = false;

  // Capture control. An arm wins over every other event of its cycle, and a
  // disarm over every event but an arm.
  const bool disarm = !arm_now_ && disarm_now_ && state_ != State::kIdle;
  if (arm_now_) {
    if (state_ == State::kCapture) stop_capture();
    state_ = State::kArmed;
    valid_ = false;
    aborted_ = false;
    remembered_ = false;
    armed_settings_ = current_settings(edge.tx_tap);
    fill_ = 0;
  } else if (disarm) {
    // The flags are clear in Armed and Capture already, and the settings of
    // the last arm stay
    if (state_ == State::kCapture) stop_capture();
    state_ = State::kIdle;
    remembered_ = false;
    ++disarms_;
  } else if (state_ == State::kArmed) {
    const CaptureSettings& settings = armed_settings_;
    bool event = false;
    int lane = 0;
    switch (settings.source) {
      case kTriggerSoftware:
        event = trigger_now_;
        break;
      case kTriggerExternal:
        event = edge.trigger;
        break;
      case kTriggerMarker:
        event = tap_moves && edge.tap_user;
        break;
      default:
        for (int l = lanes - 1; l >= 0; --l) {
          if (tap_moves && edge.tap_amp[l] > settings.level) {
            event = true;
            lane = l;
          }
        }
        break;
    }
    const bool ready = tap_moves && fill_ >= settings.idelay + kFillMargin;
    if (ready && (event || remembered_)) {
      start_capture(edge, lane);
    } else if (event && (settings.source == kTriggerSoftware ||
                         settings.source == kTriggerExternal)) {
      remembered_ = true;
    }
    if (state_ == State::kArmed && tap_moves) fill_ += lanes;
  }

  // Streams of this cycle
  if (tap_moves) {
    for (int lane = 0; lane < lanes; ++lane) {
      tap_history_.push_back(armed_settings_.tx_tap ? edge.tap_output[lane]
                                                    : edge.tap_input[lane]);
    }
    tap_count_ += lanes;
  }
  if (orx_moves) {
    if (state_ == State::kCapture) {
      for (int lane = 0; lane < lanes; ++lane) obs_record_.push_back(edge.orx[lane]);
    }
    obs_count_ += lanes;
  }
  if (state_ != State::kCapture) {
    while (tap_history_.size() > kTapKeep) {
      tap_history_.pop_front();
      ++tap_first_;
    }
  }

  // Running capture, from its start cycle to the last write cycle
  if (!arm_now_ && !disarm && state_ == State::kCapture) {
    if (!tap_moves || !orx_moves) {
      state_ = State::kIdle;
      aborted_ = true;
      valid_ = false;
      abort_pulse_ = true;
      ++aborts_;
      stop_capture();
    } else if (edge.cycle == end_cycle_) {
      finish_capture();
    }
  }

  arm_now_ = false;
  disarm_now_ = false;
  trigger_now_ = false;
  align_now_ = false;
}

// =============================================================================
// Registration
// =============================================================================

namespace {

std::unique_ptr<ObsUnit> make_obs_model(const Config& config) {
  return std::make_unique<ObsModel>(config);
}

struct ObsRegistration {
  ObsRegistration() { register_obs_unit(&make_obs_model); }
};

const ObsRegistration obs_registration;

}  // namespace

}  // namespace kcf_dpd
