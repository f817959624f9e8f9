// =============================================================================
// kcf_tb_study.cpp
// Causes of the PAPR residual on band-filling carriers
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <utility>

#include "kcf_model_numerics.h"
#include "kcf_tb_study.h"

namespace kcf_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kFineSpan = 16;
constexpr int kFinePhases = 64;

// =============================================================================
// Band-limited evaluation between samples
// =============================================================================

// Kaiser-windowed sinc on a table of 1/64 of a sample
class FineInterpolator {
 public:
  FineInterpolator() : table_(kFinePhases * 2 * kFineSpan) {
    const double beta = 8.0;
    for (int phase = 0; phase < kFinePhases; ++phase) {
      const double fraction = static_cast<double>(phase) / kFinePhases;
      for (int j = 0; j < 2 * kFineSpan; ++j) {
        const double x = (j - kFineSpan + 1) - fraction;
        const double sinc = (std::fabs(x) < 1e-12) ? 1.0 : std::sin(kPi * x) / (kPi * x);
        const double ratio = x / kFineSpan;
        const double window = (std::fabs(ratio) >= 1.0)
                                  ? 0.0
                                  : bessel(beta * std::sqrt(1.0 - ratio * ratio)) / bessel(beta);
        table_[phase * 2 * kFineSpan + j] = sinc * window;
      }
    }
  }

  // Value at position t of a sequence sampled at the integers, zero outside
  Complex at(const Complex* data, int64_t size, double t) const {
    const double base = std::floor(t);
    int phase = static_cast<int>(std::lround((t - base) * kFinePhases));
    int64_t first = static_cast<int64_t>(base);
    if (phase == kFinePhases) {
      phase = 0;
      ++first;
    }
    if (phase == 0) return (first >= 0 && first < size) ? data[first] : Complex(0.0);
    const double* taps = &table_[phase * 2 * kFineSpan];
    Complex sum = 0.0;
    for (int j = 0; j < 2 * kFineSpan; ++j) {
      const int64_t n = first + j - kFineSpan + 1;
      if (n < 0 || n >= size) continue;
      sum += data[n] * taps[j];
    }
    return sum;
  }

 private:
  std::vector<double> table_;

  static double bessel(double x) {
    double sum = 1.0;
    double term = 1.0;
    for (int k = 1; k < 40; ++k) {
      term *= (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
    }
    return sum;
  }
};

const FineInterpolator& fine() {
  static const FineInterpolator interpolator;
  return interpolator;
}

// =============================================================================
// Double-precision iteration with switchable causes
// =============================================================================

enum Outcome : uint8_t {
  kNone = 0,
  kStarted,
  kMerged,
  kDropped,
  kGuarded,    // above T, but a larger power within the guard follows
  kUnderrated, // true peak above T, the estimate is not
};

struct IterationTrace {
  std::vector<Complex> input;
  std::vector<uint8_t> outcome;  // by detection index
  std::vector<double> estimate;  // estimated height, started peaks
  std::vector<double> truth;     // true height at 4x, started peaks
  std::vector<double> offgrid;   // |pulse| at the true offset, started peaks
  int started = 0;
  int merged = 0;
  int dropped = 0;
  int guarded = 0;
  int underrated = 0;
};

struct StudyPulse {
  std::vector<Complex> taps;  // u = -255 to 254, units of one
};

class StudyRun {
 public:
  StudyRun(const kcf::Config& config, const StudyOptions& options, double threshold, int guard,
           const StudyPulse& pulse)
      : config_(config), options_(options), threshold_(threshold), guard_(guard), pulse_(pulse) {}

  std::vector<Complex> run(const std::vector<Complex>& input, std::vector<IterationTrace>& traces);

  // Height of the band-limited peak near detection index m, on the 4x grid
  static double peak_4x(const std::vector<Complex>& x, int64_t m) {
    double best = 0.0;
    for (int k = -2; k <= 2; ++k) {
      const double t = 0.5 * m + 0.25 * k;
      best = std::max(best, std::abs(fine().at(x.data(), x.size(), t)));
    }
    return best;
  }

  // Continuous peak near m: height and position in samples
  static double peak_fine(const std::vector<Complex>& x, int64_t m, double& position) {
    double best = -1.0;
    for (int k = -16; k <= 16; ++k) {
      const double t = 0.5 * m + k / 32.0;
      const double value = std::abs(fine().at(x.data(), x.size(), t));
      if (value > best) {
        best = value;
        position = t;
      }
    }
    return best;
  }

 private:
  const kcf::Config& config_;
  const StudyOptions& options_;
  double threshold_;
  int guard_;
  const StudyPulse& pulse_;

  Complex pulse_at(double offset) const {
    const double index = 2.0 * offset + 255.0;
    if (index < 0.0 || index > 509.0) return 0.0;
    return fine().at(pulse_.taps.data(), pulse_.taps.size(), index);
  }

  double estimate(const std::vector<Complex>& d, const std::vector<double>& e, int64_t m,
                  double& offset) const;
};

// Height estimate and vertex offset in half samples
double StudyRun::estimate(const std::vector<Complex>& d, const std::vector<double>& e, int64_t m,
                          double& offset) const {
  const double before = e[m - 1];
  const double center = e[m];
  const double after = e[m + 1];
  const double slope = after - before;
  const double curvature = 2.0 * center - before - after;
  offset = 0.0;
  if (options_.height == HeightRule::Magnitude) {
    const double b = std::sqrt(before);
    const double c = std::sqrt(center);
    const double a = std::sqrt(after);
    const double dm = 2.0 * c - b - a;
    if (dm <= 0.0) return c;
    offset = (a - b) / (2.0 * dm);
    return std::min(c + (a - b) * (a - b) / (8.0 * dm), 1.25 * c);
  }
  if (options_.height == HeightRule::Quarter) {
    // Midpoints from a six-tap interpolator of the detection samples
    const double h0 = 0.59875, h1 = -0.11905, h2 = 0.02079;
    auto mid = [&](int64_t k) {
      return h0 * (d[k] + d[k + 1]) + h1 * (d[k - 1] + d[k + 2]) + h2 * (d[k - 2] + d[k + 3]);
    };
    const double left = std::norm(mid(m - 1));
    const double right = std::norm(mid(m));
    double e0 = left, e1 = center, e2 = right;
    double base_offset = 0.0;
    if (left > center && left >= right) {
      e0 = before; e1 = left; e2 = center; base_offset = -0.5;
    } else if (right > center) {
      e0 = center; e1 = right; e2 = after; base_offset = 0.5;
    }
    const double dd = 2.0 * e1 - e0 - e2;
    double best = e1;
    double local = 0.0;
    if (dd > 0.0) {
      best = std::min(e1 + (e2 - e0) * (e2 - e0) / (8.0 * dd), 1.25 * e1);
      local = (e2 - e0) / (4.0 * dd);
    }
    offset = base_offset + local;
    return std::sqrt(best);
  }
  if (curvature <= 0.0) return std::sqrt(center);
  offset = slope / (2.0 * curvature);
  const double excess = std::min(slope * slope / (8.0 * curvature * center), 0.25);
  return std::sqrt(center * (1.0 + options_.excess_scale * excess));
}

std::vector<Complex> StudyRun::run(const std::vector<Complex>& input,
                                   std::vector<IterationTrace>& traces) {
  const kcf::Config& config = config_;
  const int iterations = config.iterations + options_.extra_iterations;
  const int guard = options_.no_guard ? 4 : (options_.guard > 0 ? options_.guard : guard_);
  const double threshold = threshold_;
  const int lane_shift = config.lanes == 2 ? 1 : 0;
  const std::vector<double>& taps = kcf::Interpolator::get().ideal;

  std::vector<Complex> x = input;
  const int64_t size = static_cast<int64_t>(x.size());
  traces.assign(iterations, IterationTrace{});
  for (int iteration = 0; iteration < iterations; ++iteration) {
    IterationTrace& trace = traces[iteration];
    trace.input = x;
    trace.outcome.assign(2 * size, kNone);
    trace.estimate.assign(2 * size, 0.0);
    trace.truth.assign(2 * size, 0.0);
    trace.offgrid.assign(2 * size, 1.0);
    const double level =
        iteration < static_cast<int>(options_.level.size()) ? options_.level[iteration] : 1.0;

    // Detection samples
    std::vector<Complex> d(2 * size);
    std::vector<double> e(2 * size);
    for (int64_t n = 0; n < size; ++n) {
      d[2 * n] = x[n];
      Complex sum = 0.0;
      for (int k = 0; k < 15; ++k) {
        const int64_t early = n - k;
        const int64_t late = n + 1 + k;
        if (early >= 0) sum += x[early] * taps[k];
        if (late < size) sum += x[late] * taps[k];
      }
      d[2 * n + 1] = sum;
    }
    for (int64_t m = 0; m < 2 * size; ++m) e[m] = std::norm(d[m]);

    std::vector<Complex> correction(size, 0.0);
    bool has_last = false;
    int64_t last = 0;
    bool has_started = false;
    int64_t last_started = 0;
    std::vector<int64_t> free_beat(config.generators, 0);
    for (int64_t m = 3; m + 64 + 3 < 2 * size; ++m) {
      if (!(e[m] > e[m - 1]) || e[m] < e[m + 1]) continue;
      bool secondary = false;
      double offset = 0.0;
      double height = 0.0;
      double position = 0.5 * m;
      if (options_.exact_height || options_.exact_place) {
        height = peak_fine(x, m, position);
      }
      const double estimated = estimate(d, e, m, offset);
      if (!options_.exact_height) height = estimated;
      if (height <= threshold) {
        if (peak_4x(x, m) > threshold) {
          bool larger = false;
          for (int j = 1; j <= guard; ++j) larger |= e[m + j] > e[m];
          if (!larger) {
            trace.outcome[m] = kUnderrated;
            ++trace.underrated;
          }
        }
        continue;
      }
      bool larger = false;
      for (int j = 1; j <= guard; ++j) larger |= e[m + j] > e[m];
      bool merged = !options_.no_guard && has_last && m - last <= guard;
      const int64_t beat = (m >> 1) >> lane_shift;
      if ((larger || merged) && options_.secondary_guard > 0 &&
          iteration >= options_.secondary_from) {
        // Secondary peak: a generator only while more than the reserve are free
        bool near = has_started && m - last_started <= options_.secondary_guard;
        for (int j = 1; j <= options_.secondary_guard; ++j) near |= e[m + j] > e[m];
        int free = 0;
        for (int g = 0; g < config.generators; ++g) free += free_beat[g] <= beat;
        if (!near && free > options_.reserve) {
          larger = false;
          merged = false;
          secondary = true;
        }
      }
      if (larger) {
        trace.outcome[m] = kGuarded;
        ++trace.guarded;
        continue;
      }
      if (merged) {
        trace.outcome[m] = kMerged;
        ++trace.merged;
        continue;
      }
      if (!secondary) {
        has_last = true;
        last = m;
      }
      int generator = -1;
      for (int g = 0; g < config.generators; ++g) {
        if (free_beat[g] <= beat) {
          generator = g;
          break;
        }
      }
      if (generator < 0 && !options_.no_drop) {
        trace.outcome[m] = kDropped;
        ++trace.dropped;
        continue;
      }
      if (generator >= 0) free_beat[generator] = beat + config.busy_beats;
      trace.outcome[m] = kStarted;
      ++trace.started;
      has_started = true;
      last_started = m;

      // Correction, placed on the half-sample grid or at the true peak
      Complex c;
      double place = 0.5 * m;
      if (options_.exact_place) {
        const Complex value = fine().at(x.data(), size, position);
        c = value / std::abs(value) * (height - level * threshold);
        place = position;
      } else {
        c = d[m] / std::abs(d[m]) * (height - level * threshold);
        if (options_.offgrid) {
          // Pulse value at the vertex offset, from the half-sample curvature
          const double half = std::real(pulse_.taps[255 + 1]);
          const double tau = 0.5 * offset;
          const double value = 1.0 - 4.0 * (1.0 - half) * tau * tau;
          c /= value;
        }
        if (options_.self_scale) c *= height / std::abs(d[m]);
      }
      trace.estimate[m] = estimated;
      trace.truth[m] = peak_4x(x, m);
      {
        double true_position = 0.5 * m;
        peak_fine(x, m, true_position);
        trace.offgrid[m] = std::abs(pulse_at(true_position - 0.5 * m));
      }
      const double base = std::floor(place);
      for (int64_t n = static_cast<int64_t>(base) - 128; n <= static_cast<int64_t>(base) + 128;
           ++n) {
        if (n < 0 || n >= size) continue;
        const double offset_n = n - place;
        if (offset_n < -127.5 || offset_n > 127.0) continue;
        Complex p;
        if (options_.exact_place) {
          p = pulse_at(offset_n);
        } else {
          const int u = static_cast<int>(std::lround(2.0 * offset_n));
          p = pulse_.taps[u + 255];
        }
        correction[n] += c * p;
      }
    }
    for (int64_t n = 0; n < size; ++n) x[n] -= correction[n];
  }
  return x;
}

// =============================================================================
// Excess over the target level, split by cause
// =============================================================================

struct Split {
  std::map<std::string, double> samples;  // 4x samples above T + 0.3 dB
  double total = 0.0;
  double measured = 0.0;                  // 4x samples measured
};

void classify(const std::vector<Complex>& output, const IterationTrace& last, double threshold,
              double level_ratio, size_t first, size_t end, Split& split) {
  const int64_t size = static_cast<int64_t>(output.size());
  double mean = 0.0;
  for (size_t n = first; n < end; ++n) mean += std::norm(output[n]);
  mean /= static_cast<double>(end - first);
  const double limit = mean * level_ratio;
  split.measured += 4.0 * (end - first);

  for (size_t n = first; n < end; ++n) {
    for (int k = 0; k < 4; ++k) {
      const double t = n + 0.25 * k;
      const Complex value = fine().at(output.data(), size, t);
      if (std::norm(value) <= limit) continue;
      split.total += 1.0;

      // Before the last iteration
      const double before = std::abs(fine().at(last.input.data(), size, t));
      std::string cause;
      if (before <= threshold) {
        cause = "regrowth of the last iteration";
      } else {
        const int64_t centre = static_cast<int64_t>(std::lround(2.0 * t));
        int64_t found = -1;
        for (int64_t j = 0; j <= 3 && found < 0; ++j) {
          for (int64_t m : {centre - j, centre + j}) {
            if (m >= 0 && m < 2 * size && last.outcome[m] != kNone) {
              found = m;
              break;
            }
          }
        }
        if (found < 0) {
          cause = "other";
        } else {
          switch (last.outcome[found]) {
            case kMerged: cause = "merged by the guard"; break;
            case kGuarded: cause = "suppressed by the guard"; break;
            case kDropped: cause = "dropped"; break;
            case kUnderrated: cause = "height estimate, not qualified"; break;
            default: {
              // Larger of the two shortfalls of a started peak
              const double height_loss = last.truth[found] - last.estimate[found];
              const double place_loss =
                  (last.estimate[found] - threshold) * (1.0 - last.offgrid[found]);
              cause = height_loss > place_loss ? "height estimate, started"
                                               : "off-grid placement";
            }
          }
        }
      }
      split.samples[cause] += 1.0;
    }
  }
}

}  // namespace

// =============================================================================
// Study over several seeds
// =============================================================================

// A change of the algorithm as tried on the candidate and tuning seeds
StudyOptions change(double excess, std::vector<double> level, int secondary, int reserve,
                    int first = 1) {
  StudyOptions options;
  options.excess_scale = excess;
  options.level = std::move(level);
  options.secondary_guard = secondary;
  options.reserve = reserve;
  options.secondary_from = first;
  return options;
}

std::vector<StudyVariant> study_variants(const std::string& which) {
  std::vector<StudyVariant> variants;
  auto add = [&](const char* name, const StudyOptions& options) {
    variants.push_back(StudyVariant{name, options});
  };
  const StudyOptions previous;
  add("previous algorithm", previous);

  if (which == "causes") {
    StudyOptions options = previous;
    options.exact_height = true;
    add("exact height", options);
    options = previous;
    options.exact_place = true;
    add("exact placement", options);
    options.exact_height = true;
    add("exact height and placement", options);
    options = previous;
    options.no_guard = true;
    options.no_drop = true;
    add("guard 4, no merge, no drop", options);
    options = previous;
    options.no_drop = true;
    add("no drop", options);
    options = previous;
    options.extra_iterations = 1;
    add("one more iteration", options);
    options.exact_height = true;
    options.exact_place = true;
    options.no_drop = true;
    add("exact, no drop, one more iteration", options);
  }

  if (which == "candidates") {
    StudyOptions options = change(2.0, {}, 0, 0);
    options.self_scale = true;
    add("excess x2, scaled", options);
    add("excess x2, levels 0.95 0.98", change(2.0, {0.95, 0.98}, 0, 0));
    options = change(2.0, {0.95, 0.98}, 0, 0);
    options.self_scale = true;
    add("excess x2, scaled, levels 0.95 0.98", options);
    add("excess x1, levels 0.95 0.98", change(1.0, {0.95, 0.98}, 0, 0));
    options = change(2.0, {}, 4, 3, 0);
    options.self_scale = true;
    add("excess x2, scaled, secondary in every iteration, reserve 3", options);
    options.height = HeightRule::Quarter;
    options.excess_scale = 1.0;
    add("quarter-sample height, scaled, the same secondary", options);
    options = previous;
    options.height = HeightRule::Magnitude;
    add("magnitude parabola", options);
    options = previous;
    options.offgrid = true;
    add("off-grid compensation from the pulse curvature", options);
  }

  if (which == "reserve") {
    for (int reserve : {3, 4, 5}) {
      char name[64];
      std::snprintf(name, sizeof name, "excess x2, levels 0.95 0.95, reserve %d", reserve);
      add(name, change(2.0, {0.95, 0.95}, 4, reserve));
    }
  }

  if (which == "tune") {
    add("excess x2, levels 0.95 0.98, reserve 3", change(2.0, {0.95, 0.98}, 4, 3));
    add("excess x2, levels 0.95 0.98, reserve 2", change(2.0, {0.95, 0.98}, 4, 2));
    add("excess x2, levels 0.95 0.98, secondary guard 8", change(2.0, {0.95, 0.98}, 8, 3));
    add("excess x2.5, levels 0.95 0.98, reserve 3", change(2.5, {0.95, 0.98}, 4, 3));
    add("excess x2, levels 0.95 0.95, reserve 3", change(2.0, {0.95, 0.95}, 4, 3));
  }

  if (which == "chosen") {
    const StudyOptions chosen = change(2.0, {0.95, 0.95}, 4, 3);
    add("excess x2, levels 0.95 0.95 1.0, reserve 3", chosen);
    StudyOptions options = chosen;
    options.exact_height = true;
    add("the same with exact height", options);
    options = chosen;
    options.reserve = 0;
    options.no_drop = true;
    add("the same with reserve 0 and no drop", options);
    options = chosen;
    options.extra_iterations = 1;
    add("the same with one more iteration", options);
  }
  return variants;
}

void study_papr(StudyInput& input) {
  const std::vector<StudyVariant> variants = study_variants(input.which);
  const double level_ratio = std::pow(10.0, (input.threshold_db + 0.3) / 10.0);
  std::vector<double> papr_sum(variants.size(), 0.0);
  std::vector<double> papr_worst(variants.size(), 0.0);
  std::vector<Split> splits(variants.size());
  std::vector<std::vector<int>> counts(variants.size(), std::vector<int>(16, 0));

  for (size_t s = 0; s < input.records.size(); ++s) {
    const StudyRecord& record = input.records[s];
    StudyPulse pulse{record.pulse};
    for (size_t v = 0; v < variants.size(); ++v) {
      StudyRun run(input.config, variants[v].options, input.threshold, input.guard, pulse);
      std::vector<IterationTrace> traces;
      const std::vector<Complex> output = run.run(record.input, traces);
      const std::vector<Complex> measured(output.begin() + record.first,
                                          output.begin() + record.end);
      const double papr = measure_papr_db(measured, 1e-4);
      papr_sum[v] += papr;
      papr_worst[v] = std::max(papr_worst[v], papr);
      classify(output, traces.back(), input.threshold, level_ratio, record.first, record.end,
               splits[v]);
      for (size_t i = 0; i < traces.size() && i < 4; ++i) {
        counts[v][4 * i + 0] += traces[i].started;
        counts[v][4 * i + 1] += traces[i].merged + traces[i].guarded;
        counts[v][4 * i + 2] += traces[i].dropped;
        counts[v][4 * i + 3] += traces[i].underrated;
      }

      // Height estimate against the 4x peak, every started peak of the base
      if (v == 0) {
        for (const IterationTrace& trace : traces) {
          for (size_t m = 0; m < trace.outcome.size(); ++m) {
            if (trace.outcome[m] != kStarted) continue;
            input.height_error_db.push_back(20.0 * std::log10(trace.estimate[m] / trace.truth[m]));
          }
        }
      }
    }
  }

  const double seeds = static_cast<double>(input.records.size());
  for (size_t v = 0; v < variants.size(); ++v) {
    StudyResult result;
    result.name = variants[v].name;
    result.papr_mean = papr_sum[v] / seeds;
    result.papr_worst = papr_worst[v];
    result.split = splits[v].samples;
    result.over_fraction = splits[v].measured > 0 ? splits[v].total / splits[v].measured : 0.0;
    result.measured = splits[v].measured;
    for (int i = 0; i < 4; ++i) {
      result.started.push_back(counts[v][4 * i + 0] / seeds);
      result.merged.push_back(counts[v][4 * i + 1] / seeds);
      result.dropped.push_back(counts[v][4 * i + 2] / seeds);
      result.underrated.push_back(counts[v][4 * i + 3] / seeds);
    }
    input.results.push_back(result);
  }
}

}  // namespace kcf_tb
