// =============================================================================
// kcf_dpd_tb_actuator.cpp
// Programs and stream helpers of the actuator tests
// =============================================================================

#include "kcf_dpd_tb_actuator.h"

#include <cmath>

namespace kcf_dpd_tb {

// =============================================================================
// Programs
// =============================================================================

std::vector<BranchProgram> realistic_program(int branches) {
  // Gain of the main branch near 1, odd and even terms, short memory
  std::vector<BranchProgram> program(branches);
  program[0] = {true, 0, 0, {{1.0, 0.0}, {0.02, -0.01}, {0.12, 0.05}, {-0.04, 0.02}}};
  program[1] = {true, 1, 1, {{0.03, -0.02}, {0.0, 0.0}, {-0.05, 0.02}}};
  program[2] = {true, 2, 2, {{-0.01, 0.015}, {0.0, 0.0}, {0.02, -0.01}}};
  program[3] = {true, 0, 1, {{0.0, 0.0}, {0.0, 0.0}, {0.03, 0.01}}};
  program[4] = {true, 0, 2, {{0.0, 0.0}, {0.0, 0.0}, {-0.015, 0.02}}};
  program[5] = {true, 1, 0, {{0.0, 0.0}, {0.01, 0.0}, {0.02, -0.015}}};
  if (branches > 8) {
    program[8] = {true, 3, 3, {{0.005, -0.004}, {0.0, 0.0}, {0.01, 0.0}}};
    program[9] = {true, 0, 3, {{0.0, 0.0}, {0.0, 0.0}, {0.008, -0.006}}};
  }
  return program;
}

std::vector<BranchProgram> random_program(std::mt19937_64& rng, int branches) {
  std::uniform_int_distribution<int> delay(0, kcf_dpd::kMaxDelay);
  std::uniform_int_distribution<int> order(0, 6);
  std::normal_distribution<double> coefficient(0.0, 0.15);
  std::vector<BranchProgram> program(branches);
  for (BranchProgram& branch : program) {
    branch.enable = (rng() % 3) != 0;
    branch.data_delay = delay(rng);
    branch.env_delay = delay(rng);
    const int terms = order(rng) + 1;
    for (int k = 0; k < terms; ++k) {
      branch.coefficients.emplace_back(coefficient(rng), coefficient(rng));
    }
  }
  program[0].enable = true;
  program[0].coefficients[0] += 0.8;
  return program;
}

void write_random_bank(Bench& bench, std::mt19937_64& rng) {
  std::uniform_int_distribution<int> delay(0, kcf_dpd::kMaxDelay);
  std::uniform_int_distribution<int32_t> value(-131072, 131071);
  std::uniform_int_distribution<int32_t> small_value(-20000, 20000);
  const int first = static_cast<int>(rng() % bench.branches());
  for (int b = 0; b < bench.branches(); ++b) {
    kcf_dpd::BranchSetting setting;
    setting.enable = b == first || (rng() & 1) != 0;
    setting.data_delay = delay(rng);
    setting.env_delay = delay(rng);
    if (setting.enable) {
      // Half of the tables span the full range, so that sums saturate
      const bool wide = (rng() & 1) != 0;
      kcf_dpd::Table table{};
      for (Coef& entry : table) {
        entry.i = wide ? value(rng) : small_value(rng);
        entry.q = wide ? value(rng) : small_value(rng);
      }
      expect(bench, !write_table(bench, b, table), "table write refused");
    }
    expect(bench, !write_setting(bench, b, setting), "setting write refused");
  }
}

void write_program(Bench& bench, const std::vector<BranchProgram>& program) {
  for (int b = 0; b < bench.branches(); ++b) {
    const BranchProgram& branch = program[b];
    if (branch.enable) {
      expect(bench, !write_table(bench, b, table_from_polynomial(branch.coefficients)),
             "table write refused");
    }
    expect(bench,
           !write_setting(bench, b, {branch.enable, branch.data_delay, branch.env_delay}),
           "setting write refused");
  }
}

void load_or_fail(Bench& bench, const std::vector<BranchProgram>& program) {
  expect(bench, load_program(bench, program), "program load or swap refused");
}

void swap_or_fail(Bench& bench) { expect(bench, swap(bench), "swap refused"); }

// =============================================================================
// Checks and streams
// =============================================================================

void expect(Bench& bench, bool condition, const std::string& what) {
  if (!condition) bench.fail(what);
}

uint32_t read_status(Bench& bench) { return bench.read(reg::kStatus); }

void send_marked(Bench& bench, const std::vector<Sample>& samples) {
  const size_t lanes = static_cast<size_t>(bench.lanes());
  for (size_t first = 0; first + lanes <= samples.size(); first += lanes) {
    Beat beat{};
    for (size_t lane = 0; lane < lanes; ++lane) beat[lane] = samples[first + lane];
    bench.send(beat, (bench.rng()() & 7) == 0);
  }
}

void stream(Bench& bench, const std::vector<Sample>& samples) {
  send_marked(bench, samples);
  bench.drain_input();
}

void observation_noise(Bench& bench, double trigger_rate) {
  std::mt19937_64& rng = bench.rng();
  bench.set_orx_source([&rng, &bench, trigger_rate](uint64_t, Beat& beat) {
    for (Sample& sample : beat) sample = kcf_dpd::unpack_sample(static_cast<uint32_t>(rng()));
    if (std::uniform_real_distribution<double>(0.0, 1.0)(rng) < trigger_rate) {
      bench.pulse_trigger();
    }
    return (rng() & 3) != 0;
  });
}

void finish(Bench& bench) {
  const uint64_t queued = bench.accepted() + bench.input_pending();
  bench.flush();
  const uint64_t expected = queued;
  if (bench.delivered() != expected) {
    bench.fail("delivered " + std::to_string(bench.delivered()) + " beats of " +
               std::to_string(expected));
  }
  for (uint64_t j = 0; j < bench.output_beats().size(); ++j) {
    if (bench.output_beats()[j].index != j) {
      bench.fail("output beat " + std::to_string(j) + " carries input beat " +
                 std::to_string(bench.output_beats()[j].index));
    }
  }
  bench.note(std::to_string(bench.delivered()) + " beats checked against the model");
}

}  // namespace kcf_dpd_tb
