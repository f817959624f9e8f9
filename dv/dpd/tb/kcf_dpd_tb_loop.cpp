// =============================================================================
// kcf_dpd_tb_loop.cpp
// Closed-loop adaptation through the block's own captures
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>

#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

constexpr double kRmsDbfs = -16.0;
constexpr int kRounds = 5;
constexpr double kTriggerLevel = 0.8;  // of the 1e-4 peak
constexpr int kFitFirst = 8;

// The cross-term columns are nearly collinear on a signal this oversampled.
// A small ridge keeps each branch's table well inside Q2.16 instead of
// letting large branch values cancel, which the table range cannot hold.
constexpr double kRidge = 1e-5;
constexpr double kAclrGain = 15.0;
constexpr double kNmseLimit = -35.0;

std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

// Output samples of one whole record period, from a beat at a period boundary
class OutputWindow {
 public:
  OutputWindow(Bench& bench, size_t samples) : lanes_(bench.lanes()), samples_(samples) {
    bench.on_output([this](const kcf_dpd::OutputBeat& beat) { take(beat); });
  }

  void open(uint64_t first_beat) {
    first_ = first_beat;
    signal_.assign(samples_, 0.0);
    filled_ = 0;
    armed_ = true;
  }
  bool full() const { return filled_ == samples_; }
  const Signal& signal() const { return signal_; }

 private:
  void take(const kcf_dpd::OutputBeat& beat) {
    if (!armed_ || beat.index < first_) return;
    const size_t offset = static_cast<size_t>(beat.index - first_) * lanes_;
    if (offset >= samples_) return;
    for (int lane = 0; lane < lanes_; ++lane) {
      signal_[offset + lane] = kcf_dpd::to_complex(beat.data[lane]);
    }
    filled_ += lanes_;
  }

  int lanes_;
  size_t samples_;
  uint64_t first_ = 0;
  bool armed_ = false;
  Signal signal_;
  size_t filled_ = 0;
};

// PA output of a periodic record, with memory wrapped around
Signal pa_period(const PaModel& pa, const Signal& transmit) {
  Signal repeated;
  for (int copy = 0; copy < 2; ++copy) {
    repeated.insert(repeated.end(), transmit.begin(), transmit.end());
  }
  const Signal driven = pa.apply(repeated);
  return Signal(driven.begin() + transmit.size(), driven.end());
}

Signal to_signal(const std::vector<Sample>& words) {
  Signal signal(words.size());
  for (size_t n = 0; n < words.size(); ++n) signal[n] = kcf_dpd::to_complex(words[n]);
  return signal;
}

struct Measure {
  double aclr_db;
  double nmse_db;
};

class Loop {
 public:
  Loop(TestContext& context, int carriers)
      : bench_(context.bench),
        scene_(bench_, context.seed,
               plan_for(bench_, carriers, kRmsDbfs), bench_.lanes() == 2 ? 2 : 4),
        input_(scene_.carriers().signal()),
        window_(bench_, input_.size()),
        pa_(shape_for(input_)) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    path_.delay = 20.0 + 200.0 * unit(scene_.rng());
    path_.gain_db = -3.0 + 6.0 * unit(scene_.rng());
    path_.phase_deg = 360.0 * unit(scene_.rng()) - 180.0;
    path_.snr_db = 45.0;
    branches_ = loop_branches(bench_.branches());
  }

  void run() {
    const double peak = ccdf_amplitude(input_, 1e-4);
    bench_.note(std::to_string(scene_.carriers().carriers()) + " carriers, " +
                format("%.1f dBFS RMS", kRmsDbfs) + format(", 1e-4 peak %.3f", peak) +
                format(", PA compression %.2f dB there", pa_.compression_db(peak)) +
                format(", path %.3f samples", path_.delay) +
                format(" %+.2f dB", path_.gain_db) + format(" %+.1f deg", path_.phase_deg));
    if (!pa_.monotonic_to(2.0 * peak)) bench_.fail("PA curve not monotonic over the drive");

    // Without predistortion, bypass set
    observe(input_);
    scene_.reset();
    bench_.write(reg::kIrqMask, reg::kIrqMaskAll);
    const Measure bare = measure_period();
    bench_.note("no predistortion: ACLR " + format("%.2f dB", bare.aclr_db) +
                format(", NMSE %.2f dB", bare.nmse_db));

    // Alignment on the input tap, as software runs it
    CaptureSetup align_setup;
    const AlignSearch search = align_search(bench_, scene_.pump(), align_setup);
    if (!search.found) bench_.fail("alignment not found");
    const AlignRun& aligned = search.runs.back();
    bench_.note("aligned in " + std::to_string(search.runs.size()) + " runs: CAP_DELAY " +
                std::to_string(aligned.idelay) + " + " + std::to_string(aligned.fdelay) +
                "/64, CAP_GAIN " + std::to_string(aligned.cap_gain_i) + " " +
                std::to_string(aligned.cap_gain_q));

    // Rounds: capture of the output tap, fit, tables, swap
    Measure last = bare;
    for (int round = 1; round <= kRounds; ++round) {
      CaptureSetup setup;
      setup.tx_tap = true;
      setup.source = kcf_dpd::kTriggerLevel;
      setup.level = static_cast<uint16_t>(
          std::min(65535.0, std::floor(kTriggerLevel * peak * 65536.0)));
      if (!capture_now(bench_, scene_.pump(), setup)) bench_.fail("loop capture aborted");
      const Signal tx = to_signal(read_capture(bench_, false));
      const Signal obs = to_signal(read_capture(bench_, true));

      const GmpCoefficients coefficients =
          fit_gmp(branches_, obs, tx, kFitFirst, tx.size(), kRidge);
      load(coefficients, round == 1);

      last = measure_period();
      bench_.note("round " + std::to_string(round) + ": ACLR " +
                  format("%.2f dB", last.aclr_db) +
                  format(" (%+.2f dB)", last.aclr_db - bare.aclr_db) +
                  format(", NMSE %.2f dB", last.nmse_db));
    }

    const double gain = last.aclr_db - bare.aclr_db;
    bench_.note("after " + std::to_string(kRounds) + " rounds: ACLR improved by " +
                format("%.2f dB", gain) + format(", NMSE %.2f dB", last.nmse_db) +
                ", " + std::to_string(bench_.saturated_samples()) + " saturated samples");
    if (gain < kAclrGain) {
      bench_.miss(target::kLoopAclr, format("ACLR improved by %.2f dB", gain));
    }
    if (last.nmse_db > kNmseLimit) {
      bench_.miss(target::kLoopNmse, format("NMSE %.2f dB", last.nmse_db));
    }
  }

 private:
  static PaShape shape_for(const Signal& input) {
    PaShape shape;
    shape.reference = ccdf_amplitude(input, 1e-4);
    return shape;
  }

  void observe(const Signal& transmit) {
    ObservationPath path(path_, scene_.rng()());
    scene_.feed().set_period(observe_period(transmit, &pa_, path));
  }

  // Tables from the coefficients into the shadow bank, a swap, and bypass
  // cleared on the first round
  void load(const GmpCoefficients& coefficients, bool first) {
    std::vector<BranchProgram> program(branches_.size());
    int limited = 0;
    const int used = static_cast<int>(std::ceil(ccdf_amplitude(input_, 0.0) * 64.0)) + 1;
    for (size_t b = 0; b < branches_.size(); ++b) {
      program[b].enable = true;
      program[b].data_delay = branches_[b].data_delay;
      program[b].env_delay = branches_[b].env_delay;
      program[b].coefficients = coefficients[b];
      const kcf_dpd::Table table = table_from_polynomial(coefficients[b]);
      for (int k = 0; k <= std::min(used, kcf_dpd::kEntries - 1); ++k) {
        if (std::abs(table[k].i) >= 131071 || std::abs(table[k].q) >= 131071) ++limited;
      }
    }
    if (limited > 0) bench_.note(std::to_string(limited) + " table entries in use limited");

    // The pending swap ends only with steps, so the queue is filled first
    run_pumped(bench_, scene_.pump(), [&] { return !bench_.model().swap_pending(); },
               10000, "swap done");
    scene_.feeder().pump(20000);
    if (!load_program(bench_, program)) bench_.fail("table load refused");
    if (first && bench_.write(reg::kCtrl, reg::kCtrlTxTap)) bench_.fail("bypass clear refused");
    run_pumped(bench_, scene_.pump(), [&] { return !bench_.model().swap_pending(); },
               100000, "swap done");
  }

  // One whole record period of output under the tables in force, the PA
  // response to it, and the observation of that from now on
  Measure measure_period() {
    const uint64_t period = input_.size() / static_cast<size_t>(bench_.lanes());
    const uint64_t after = bench_.model().counters().accepted + bench_.input_pending() + 64;
    window_.open((after + period - 1) / period * period);
    run_pumped(bench_, scene_.pump(), [&] { return window_.full(); }, 20 * period,
               "output period");
    const Signal output = window_.signal();
    const Signal driven = pa_period(pa_, output);
    observe(output);

    Measure result;
    result.aclr_db = measure_aclr_db(scene_.carriers(), driven);
    result.nmse_db = measure_nmse_db(driven, input_, 0, input_.size());
    return result;
  }

  Bench& bench_;
  Scene scene_;
  Signal input_;
  OutputWindow window_;
  PaModel pa_;
  PathSettings path_;
  std::vector<GmpBranch> branches_;
};

}  // namespace

KCF_DPD_TEST(loop_one_carrier, 6301) {
  Loop loop(context, 1);
  loop.run();
}

// Two 100 MHz carriers occupy 200 MHz, beyond the small build's 100 MHz
#ifndef KCF_DPD_BUILD_SMALL
KCF_DPD_TEST(loop_two_carriers, 6302) {
  Loop loop(context, 2);
  loop.run();
}
#endif

}  // namespace kcf_dpd_tb
