// =============================================================================
// kcf_model_path.cpp
// Sample path of the fixed-point and double-precision models
// =============================================================================

#include <algorithm>

#include "kcf_model_internal.h"

namespace kcf {

namespace {

int16_t saturate16(int64_t value) {
  return static_cast<int16_t>(std::max<int64_t>(-32768, std::min<int64_t>(32767, value)));
}

int64_t floor_half(int64_t value) { return value >> 1; }

}  // namespace

// =============================================================================
// Iteration pipeline
// =============================================================================

void ModelState::run_paths() {
  for (IterationPath& path : paths) run_path(path);
}

void ModelState::run_path(IterationPath& path) {
  const Interpolator& filter = Interpolator::get();
  constexpr int kTaps = 15;
  const int64_t mask = IterationPath::kMask;

  // Detection samples
  for (;;) {
    const int64_t m = path.detection_end;
    const int64_t n = floor_half(m);
    const bool odd = (m & 1) != 0;
    if (!odd && n >= path.input_end) break;
    if (odd && n + kTaps >= path.input_end) break;

    DetectionSample sample{};
    std::complex<double> ideal = 0.0;
    if (!odd) {
      const Sample x = path.input[n & mask];
      sample.i = x.i;
      sample.q = x.q;
      if (double_on) ideal = path.ideal_input[n & mask];
    } else {
      const int32_t* taps = filter.taps.data();
      const double* ideal_taps = filter.ideal.data();
      const int64_t base = (n - kTaps + 1) & mask;
      const Sample* early = &path.input[base + kTaps - 1];
      const Sample* late = &path.input[base + kTaps];
      int64_t sum_i = 0;
      int64_t sum_q = 0;
      for (int j = 0; j < kTaps; ++j) {
        sum_i += int64_t{taps[j]} * (early[-j].i + late[j].i);
        sum_q += int64_t{taps[j]} * (early[-j].q + late[j].q);
      }
      if (double_on) {
        const std::complex<double>* ideal_early = &path.ideal_input[base + kTaps - 1];
        const std::complex<double>* ideal_late = &path.ideal_input[base + kTaps];
        double real = 0.0;
        double imag = 0.0;
        for (int j = 0; j < kTaps; ++j) {
          real += ideal_taps[j] * (ideal_early[-j].real() + ideal_late[j].real());
          imag += ideal_taps[j] * (ideal_early[-j].imag() + ideal_late[j].imag());
        }
        ideal = std::complex<double>(real, imag);
      }
      const int64_t half = int64_t{1} << (filter.shift - 1);
      sample.i = static_cast<int32_t>(
          std::max<int64_t>(-131072, std::min<int64_t>(131071, (sum_i + half) >> filter.shift)));
      sample.q = static_cast<int32_t>(
          std::max<int64_t>(-131072, std::min<int64_t>(131071, (sum_q + half) >> filter.shift)));
    }
    sample.energy = detection_energy(sample.i, sample.q);
    path.detection[m & mask] = sample;
    if (double_on) path.ideal_detection[m & mask] = ideal;
    ++path.detection_end;
  }

  // Peak decisions in order of detection index
  for (;;) {
    const int64_t m = path.next_peak;
    if (m + 1 >= path.detection_end) break;
    const int64_t beat = floor_half(m) >> lane_shift;
    const Window& window = windows[window_at(path.peak_window, std::max<int64_t>(beat, 0))];
    const int guard = window.context.controls.guard;
    if (m + guard >= path.detection_end) break;
    decide_peak(path, m);
    ++path.next_peak;
  }

  // Outputs whose every pulse is known
  while (path.output_end < path.input_end && 2 * path.output_end + 256 <= path.next_peak) {
    const int64_t n = path.output_end;
    const Sample x = path.input[n & mask];
    std::array<int64_t, 2>& sum = path.sum[n & mask];
    const int16_t out_i = saturate16(int64_t{x.i} - ((sum[0] + 2) >> 2));
    const int16_t out_q = saturate16(int64_t{x.q} - ((sum[1] + 2) >> 2));
    sum = {0, 0};
    std::complex<double> ideal = 0.0;
    if (double_on) {
      ideal = path.ideal_input[n & mask] - path.ideal_sum[n & mask];
      path.ideal_sum[n & mask] = 0.0;
    }
    ++path.output_end;
    emit_sample(path, n, Sample{out_i, out_q}, ideal);
  }
}

// =============================================================================
// Qualification and allocation
// =============================================================================

void ModelState::decide_peak(IterationPath& path, int64_t m) {
  if (m < 0) return;
  const int64_t mask = IterationPath::kMask;
  const int64_t beat = floor_half(m) >> lane_shift;
  const size_t index = window_at(path.peak_window, beat);
  Window& window = windows[index];
  const Controls& controls = window.context.controls;

  // Peak rule, cheapest conditions first
  const uint32_t before = path.detection[(m - 1) & mask].energy;
  const uint32_t center = path.detection[m & mask].energy;
  if (!(center > before)) return;
  const uint32_t after = path.detection[(m + 1) & mask].energy;
  if (!above_threshold(before, center, after, threshold_power(controls.threshold))) return;
  const int guard = std::max(4, std::min(64, controls.guard));
  bool guarded = false;
  for (int j = 1; j <= guard; ++j) {
    if (path.detection[(m + j) & mask].energy <= center) continue;
    if (j <= kSecondaryGuard) return;
    guarded = true;
    break;
  }


  PeakEvent event{};
  event.iteration = path.index;
  event.m = m;
  event.beat = beat;
  event.window = index;
  event.generator = -1;
  event.bank = -1;

  if (!controls.enable || !window.context.bank_valid) {
    event.outcome = PeakOutcome::Ignored;
    peak_log.push_back(event);
    return;
  }
  const bool secondary = guarded || (path.has_last && m - path.last_accepted <= controls.guard);
  event.guarded = guarded;
  event.secondary = secondary;
  int free = 0;
  int generator = -1;
  for (int g = config.generators - 1; g >= 0; --g) {
    if (path.free_beat[g] > beat) continue;
    ++free;
    generator = g;
  }

  // A secondary peak takes a generator only while more than the reserve are
  // free, so that it never causes a drop of a later primary peak
  const bool near = path.has_started && m - path.last_started <= kSecondaryGuard;
  if (near || (secondary && (path.index == 0 || free <= kSecondaryReserve))) {
    // A primary peak merged next to a start still restarts the guard
    if (!secondary) {
      path.has_last = true;
      path.last_accepted = m;
    }
    event.outcome = PeakOutcome::Merged;
    window.record.merged[path.index] += 1;
    peak_log.push_back(event);
    return;
  }

  if (!secondary) {
    path.has_last = true;
    path.last_accepted = m;
  }
  window.record.accepted[path.index] += 1;
  if (generator < 0) {
    event.outcome = PeakOutcome::Dropped;
    window.record.dropped[path.index] += 1;
    peak_log.push_back(event);
    return;
  }

  path.free_beat[generator] = beat + config.busy_beats;
  path.has_started = true;
  path.last_started = m;
  event.outcome = PeakOutcome::Started;
  event.generator = generator;
  event.bank = window.context.bank;
  peak_log.push_back(event);
  start_pulse(path, m, window, generator);
}

// =============================================================================
// Correction and pulse
// =============================================================================

void ModelState::start_pulse(IterationPath& path, int64_t m, Window& window, int generator) {
  const int64_t mask = IterationPath::kMask;
  const int64_t beat = floor_half(m) >> lane_shift;
  const Controls& controls = window.context.controls;

  StartEvent start{};
  start.iteration = path.index;
  start.m = m;
  start.beat = beat;
  start.window = window.record.window;
  start.generator = generator;
  start.bank = window.context.bank;
  for (int j = 0; j < 3; ++j) {
    const DetectionSample& sample = path.detection[(m - 1 + j) & mask];
    start.d_i[j] = sample.i;
    start.d_q[j] = sample.q;
  }
  const uint32_t target = target_threshold(controls.threshold, controls.level[path.index]);
  start.target = target;
  const Correction c = correction(start.d_i, start.d_q, target);
  start.c_i = c.c_i;
  start.c_q = c.c_q;
  start.csq = c.csq;
  start_log.push_back(start);
  window.record.csq_sum += c.csq;

  // Bank hold of the peak, B + 50 steps from its assignment
  const int64_t assigned = beat + int64_t{path.index} * latency.iteration + latency.assign;
  window.last_hold_step = std::max(window.last_hold_step, assigned + latency.bank_hold);

  // Generator output added to every sample the pulse reaches
  const Pulse& pulse = window.context.build->pulse;
  const int64_t sample_index = floor_half(m);
  const int phase = static_cast<int>(m & 1);
  const int64_t c_i = c.c_i;
  const int64_t c_q = c.c_q;
  for (int tap = 0; tap < 255; ++tap) {
    const int64_t n = sample_index + tap - 127;
    if (n < path.output_end) continue;
    const Sample p = pulse.taps[phase][tap];
    const int64_t y_i = int64_t{p.i} * c_i - int64_t{p.q} * c_q;
    const int64_t y_q = int64_t{p.i} * c_q + int64_t{p.q} * c_i;
    std::array<int64_t, 2>& sum = path.sum[n & mask];
    sum[0] += (y_i + 4096) >> 13;
    sum[1] += (y_q + 4096) >> 13;
  }

  if (double_on) {
    std::array<std::complex<double>, 3> d;
    for (int j = 0; j < 3; ++j) d[j] = path.ideal_detection[(m - 1 + j) & mask] / 32768.0;
    const std::complex<double> ideal_c = ideal_correction(d, target / 65536.0);
    const std::vector<std::complex<double>>& composite = window.context.build->ideal;
    for (int tap = 0; tap < 255; ++tap) {
      const int64_t n = sample_index + tap - 127;
      if (n < path.output_end) continue;
      const int u = 2 * tap - 254 - phase;
      path.ideal_sum[n & mask] += ideal_c * composite[u + 255] * 32768.0;
    }
  }
}

// =============================================================================
// Iteration output
// =============================================================================

void ModelState::store_input(IterationPath& path, int64_t n, Sample value,
                             std::complex<double> ideal) {
  const int64_t index = n & IterationPath::kMask;
  path.input[index] = value;
  path.input[index + IterationPath::kRing] = value;
  path.ideal_input[index] = ideal;
  path.ideal_input[index + IterationPath::kRing] = ideal;
  path.input_end = n + 1;
}

void ModelState::emit_sample(IterationPath& path, int64_t n, Sample value,
                             std::complex<double> ideal) {
  // The double model saturates between iterations as the sample path does, so
  // that a clipped sample does not change what later iterations see
  if (path.index + 1 < config.iterations) {
    IterationPath& next = paths[path.index + 1];
    const std::complex<double> clipped(std::clamp(ideal.real(), -32768.0, 32767.0),
                                       std::clamp(ideal.imag(), -32768.0, 32767.0));
    store_input(next, n, value, clipped);
    return;
  }
  if (n < 0) return;

  // Residual overs of the last iteration
  const int64_t beat = n >> lane_shift;
  Window& window = windows[window_at(path.output_window, beat)];
  if (window.context.controls.enable) {
    const int64_t power = 4 * (int64_t{value.i} * value.i + int64_t{value.q} * value.q);
    const int64_t threshold = window.context.controls.threshold;
    if (power > threshold * threshold) window.record.residual += 1;
  }

  out_lanes.push_back(value);
  out_ideal.push_back(ideal);
  if (static_cast<int>(out_lanes.size()) < config.lanes) return;

  OutputBeat beat_out{};
  beat_out.index = static_cast<uint64_t>(output_beats);
  beat_out.marker = markers[output_beats] != 0;
  beat_out.tdata = 0;
  for (int lane = 0; lane < config.lanes; ++lane) {
    beat_out.samples[lane] = out_lanes[lane];
    beat_out.ideal[lane] = out_ideal[lane];
    beat_out.tdata |= uint64_t{pack_sample(out_lanes[lane])} << (32 * lane);
  }
  outputs.push_back(beat_out);
  ++output_beats;
  out_lanes.clear();
  out_ideal.clear();
}

}  // namespace kcf
