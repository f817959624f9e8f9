// =============================================================================
// kcf_dpd_tb_obs_settings.cpp
// Write-back after the capture settings were rewritten
// =============================================================================

#include <cmath>
#include <cstdio>
#include <string>

#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kRmsDbfs = -20.0;

struct ObsSettings {
  int idelay = 0;
  int fdelay = 0;
  int32_t gain_i = 0x10000;
  int32_t gain_q = 0;
};

ObsSettings settings_of(int idelay, int fdelay, double gain, double phase_deg) {
  const Complex value = std::polar(gain, phase_deg * kPi / 180.0);
  return ObsSettings{idelay, fdelay, gain_code(value.real()), gain_code(value.imag())};
}

ObsSettings composed_settings(const kcf_dpd::AlignResult& result) {
  return ObsSettings{result.idelay, result.fdelay, result.cap_gain_i, result.cap_gain_q};
}

bool same(const ObsSettings& a, const ObsSettings& b) {
  return a.idelay == b.idelay && a.fdelay == b.fdelay && a.gain_i == b.gain_i &&
         a.gain_q == b.gain_q;
}

std::string describe(const ObsSettings& settings) {
  return "CAP_DELAY " + std::to_string(settings.idelay) + " + " +
         std::to_string(settings.fdelay) + "/64, CAP_GAIN " +
         std::to_string(settings.gain_i) + " " + std::to_string(settings.gain_q);
}

std::string describe(const kcf_dpd::AlignResult& result) {
  std::string text = "lag " + std::to_string(result.lag) + " frac " +
                     std::to_string(result.frac) + " gain " + std::to_string(result.gain_i) +
                     " " + std::to_string(result.gain_q) + " metric " +
                     std::to_string(result.metric);
  if (result.written_back) return text + ", written back " + describe(composed_settings(result));
  return text + (result.not_found ? ", not found" : ", found, nothing written back");
}

void write_settings(Bench& bench, const ObsSettings& settings) {
  const uint32_t delay = static_cast<uint32_t>(settings.idelay) |
                         (static_cast<uint32_t>(settings.fdelay) << 16);
  if (bench.write(reg::kCapDelay, delay) ||
      bench.write(reg::kCapGainI, static_cast<uint32_t>(settings.gain_i) & 0x3FFFF) ||
      bench.write(reg::kCapGainQ, static_cast<uint32_t>(settings.gain_q) & 0x3FFFF)) {
    bench.fail("capture setting write refused while idle");
  }
}

// Reads CAP_DELAY and CAP_GAIN, each read also checked against the model
void expect_settings(Bench& bench, const ObsSettings& wanted, const std::string& what) {
  AlignRun run;
  read_capture_settings(bench, run);
  const ObsSettings read{run.idelay, run.fdelay, run.cap_gain_i, run.cap_gain_q};
  if (!same(read, wanted)) {
    bench.fail(what + ": read " + describe(read) + ", expected " + describe(wanted));
  }
}

bool capture_valid(Bench& bench) {
  return (bench.read(reg::kStatus) & reg::kStatusCaptureValid) != 0;
}

struct Case {
  const char* name;
  PathSettings path;
  ObsSettings armed;    // D0, F0, G0
  ObsSettings written;  // D1, F1, G1
  bool write_back;
};

kcf_dpd::AlignSettings search_range(bool write_back) {
  kcf_dpd::AlignSettings settings;
  settings.first = -8;
  settings.count = 32;
  settings.floor = 0x1000;
  settings.write_back = write_back;
  return settings;
}

// Aligns the valid capture, which was taken with armed, while the registers
// hold written. Expected values come from the model's alignment of the
// model's words composed with armed; the same composed with written must
// differ, or the case tells nothing.
kcf_dpd::AlignResult align_and_check(Scene& scene, const std::string& name,
                                     const ObsSettings& armed, const ObsSettings& written,
                                     bool write_back) {
  Bench& bench = scene.bench();
  kcf_dpd::ObsModel& unit = obs_model(bench);
  if (!unit.words_known()) bench.fail(name + ": capture words unknown to the model");
  const kcf_dpd::AlignSettings settings = search_range(write_back);
  const kcf_dpd::AlignResult expected =
      kcf_dpd::align_captures(unit.tx_words(), unit.obs_words(), settings, armed.idelay,
                              armed.fdelay, armed.gain_i, armed.gain_q);
  const kcf_dpd::AlignResult stale =
      kcf_dpd::align_captures(unit.tx_words(), unit.obs_words(), settings, written.idelay,
                              written.fdelay, written.gain_i, written.gain_q);
  bench.note(name + ", capture " + describe(armed) + ", registers " + describe(written));
  bench.note(name + ", expected: " + describe(expected));
  bench.note(name + ", with the registers' settings: " + describe(stale));
  if (write_back && !same(armed, written) && expected.written_back == stale.written_back &&
      (!expected.written_back || same(composed_settings(expected), composed_settings(stale)))) {
    bench.fail(name + ": the two settings give the same write-back");
  }

  write_align_setup(bench, settings.first, settings.count, write_back, settings.floor);
  const AlignRun run = align_now(bench, scene.pump());
  if (!run.accepted) bench.fail(name + ": CMD.ALIGN refused");
  if (run.lag != expected.lag || run.frac != expected.frac ||
      run.gain_i != expected.gain_i || run.gain_q != expected.gain_q ||
      run.metric != expected.metric || run.not_found != expected.not_found) {
    bench.fail(name + ": alignment result differs from the model's alignment of the words");
  }
  if (expected.written_back) {
    if (64 * expected.idelay + expected.fdelay !=
        64 * armed.idelay + armed.fdelay + 64 * expected.peak + expected.steps) {
      bench.fail(name + ": composed delay is not 64 D0 + F0 + 64 p + u");
    }
    expect_settings(bench, composed_settings(expected), name + ", written back");
  } else {
    expect_settings(bench, written, name + ", registers after the alignment");
  }
  if (capture_valid(bench) == expected.written_back) {
    bench.fail(name + ": CAPTURE_VALID after the alignment");
  }
  return expected;
}

// Captures with armed, then writes and reads back written
void capture_then_rewrite(Scene& scene, const Case& test) {
  Bench& bench = scene.bench();
  scene.observe_linear(test.path);
  write_settings(bench, test.armed);
  expect_settings(bench, test.armed, std::string(test.name) + ", before the arm");
  if (!capture_now(bench, scene.pump(), CaptureSetup{})) {
    bench.fail(std::string(test.name) + ": capture aborted");
  }
  write_settings(bench, test.written);
  expect_settings(bench, test.written, std::string(test.name) + ", written after the capture");
}

PathSettings path_of(double delay, double gain_db, double phase_deg) {
  PathSettings path;
  path.delay = delay;
  path.gain_db = gain_db;
  path.phase_deg = phase_deg;
  return path;
}

std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

}  // namespace

// =============================================================================
// Settings rewritten between a capture and its alignment
// =============================================================================

KCF_DPD_TEST(align_settings_changed, 6206) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  scene.observe_linear(path_of(100.0, 0.0, 0.0));
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqMaskAll);

  // Write-back in range with both settings
  const Case within{"in range", path_of(211.0 + 23.0 / 64.0, -3.0, 70.0),
                    settings_of(203, 45, 1.3, -35.0), settings_of(590, 9, 0.55, 140.0), true};
  capture_then_rewrite(scene, within);
  const kcf_dpd::AlignResult first =
      align_and_check(scene, within.name, within.armed, within.written, true);
  if (!first.written_back) bench.fail("in range: no write-back");

  // A second capture with the written-back settings, and a second run
  const ObsSettings composed = composed_settings(first);
  if (!capture_now(bench, scene.pump(), CaptureSetup{})) bench.fail("second capture aborted");
  const kcf_dpd::AlignResult second =
      align_and_check(scene, "second run", composed, composed, true);
  if (!second.written_back) bench.fail("second run: no write-back");
  const Complex path_gain = std::polar(std::pow(10.0, within.path.gain_db / 20.0),
                                       within.path.phase_deg * kPi / 180.0);
  const Complex total = gain_value(second.cap_gain_i, second.cap_gain_q) * path_gain;
  const double delay = second.idelay + second.fdelay / 64.0 - within.path.delay;
  const double gain_db = 20.0 * std::log10(std::abs(total));
  const double phase_deg = std::arg(total) * 180.0 / kPi;
  bench.note("residual after two runs " + format("%+.4f samples", delay) +
             format(", %+.4f dB", gain_db) + format(", %+.3f degrees", phase_deg));
  if (std::abs(delay) > 1.0 / 32.0 || std::abs(gain_db) > 0.05 || std::abs(phase_deg) > 0.5) {
    bench.fail("two runs do not compose to the path");
  }

  // The registers' settings would compose above 1023 63/64
  const Case above{"registers out of range", path_of(1010.5, 2.0, -120.0),
                   settings_of(1000, 10, 0.9, 25.0), settings_of(1020, 40, 1.1, -80.0), true};
  capture_then_rewrite(scene, above);
  if (!align_and_check(scene, above.name, above.armed, above.written, true).written_back) {
    bench.fail("registers out of range: no write-back");
  }

  // The capture's settings compose above the range: refused, registers kept,
  // and the next arm takes the written settings
  const Case refused{"capture out of range", path_of(1026.25, -1.0, 160.0),
                     settings_of(1020, 0, 1.2, 45.0), settings_of(1015, 20, 0.8, -10.0), true};
  capture_then_rewrite(scene, refused);
  if (!align_and_check(scene, refused.name, refused.armed, refused.written, true).not_found) {
    bench.fail("capture out of range: found");
  }
  if (!capture_now(bench, scene.pump(), CaptureSetup{})) bench.fail("capture at D1 aborted");
  const kcf_dpd::AlignResult next =
      align_and_check(scene, "capture at D1", refused.written, refused.written, false);
  const int expected_steps = static_cast<int>(std::lround(
      64.0 * (refused.path.delay - refused.written.idelay - refused.written.fdelay / 64.0)));
  if (std::abs(64 * next.lag + next.frac - expected_steps) > 2) {
    bench.fail("capture at D1: residual does not match the written settings");
  }

  // Without write-back the registers keep D1, F1, G1; a later write-back of
  // the same capture still composes with its own settings
  const Case open{"without write-back", path_of(150.75, 4.0, -45.0),
                  settings_of(140, 33, 0.75, 100.0), settings_of(700, 2, 1.5, -150.0), false};
  capture_then_rewrite(scene, open);
  if (align_and_check(scene, open.name, open.armed, open.written, false).not_found) {
    bench.fail("without write-back: not found");
  }
  const ObsSettings third = settings_of(64, 63, 0.5, 30.0);
  write_settings(bench, third);
  expect_settings(bench, third, "third settings");
  if (!align_and_check(scene, "write-back after a run without", open.armed, third, true)
           .written_back) {
    bench.fail("write-back after a run without: no write-back");
  }
}

}  // namespace kcf_dpd_tb
