// =============================================================================
// kcf_dpd_tb_tests.cpp
// Datapath, flow control, bank and reset tests
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "kcf_dpd_tb_actuator.h"

using namespace kcf_dpd_tb;

namespace {

constexpr int kRandomRounds = 6;

std::string format_db(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f dB", value);
  return text;
}

// Every combination of extreme and near-full-scale components
std::vector<Sample> corner_samples() {
  const int16_t values[] = {-32768, -32767, -23171, -23170, -1, 0, 1,
                            23170,  23171,  32766,  32767};
  std::vector<Sample> samples;
  for (int16_t i : values) {
    for (int16_t q : values) samples.push_back(Sample{i, q});
  }
  return samples;
}

}  // namespace

// =============================================================================
// Datapath
// =============================================================================

KCF_DPD_TEST(smoke, 101) {
  Bench& bench = context.bench;
  bench.reset();
  expect(bench, bench.read(reg::kId) == reg::kIdValue, "ID");
  expect(bench, bench.read(reg::kLatency) == 24, "LATENCY");

  // Bypass first, then a realistic program
  stream(bench, ofdm_like(bench.rng(), 64 * bench.lanes(), -12.0));
  load_or_fail(bench, realistic_program(bench.branches()));
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  stream(bench, ofdm_like(bench.rng(), 512 * bench.lanes(), -12.0));
  finish(bench);
  expect(bench, read_status(bench) == reg::kStatusActiveBank, "bank 1 in force");
}

KCF_DPD_TEST(random_tables, 102) {
  Bench& bench = context.bench;
  bench.reset();
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  for (int round = 0; round < kRandomRounds; ++round) {
    // Polynomial tables on even rounds, raw random entries on odd ones
    if (round % 2 == 0) {
      load_or_fail(bench, random_program(bench.rng(), bench.branches()));
    } else {
      write_random_bank(bench, bench.rng());
      swap_or_fail(bench);
    }
    std::vector<Sample> samples = random_samples(bench.rng(), 200 * bench.lanes());
    const std::vector<Sample> shaped = ofdm_like(bench.rng(), 200 * bench.lanes(), -9.0);
    samples.insert(samples.end(), shaped.begin(), shaped.end());
    stream(bench, samples);
    wait_swap_done(bench);
  }
  finish(bench);
  bench.note(std::to_string(bench.saturated_samples()) + " saturated samples");
}

KCF_DPD_TEST(full_scale, 103) {
  Bench& bench = context.bench;
  bench.reset();
  const std::vector<Sample> corners = corner_samples();

  // Bypassed, then through unity, then through gains that saturate
  stream(bench, corners);
  std::vector<BranchProgram> unity(bench.branches());
  unity[0] = {true, 0, 0, {{1.0, 0.0}}};
  load_or_fail(bench, unity);
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  stream(bench, corners);
  wait_swap_done(bench);

  std::vector<BranchProgram> large(bench.branches());
  large[0] = {true, 0, 0, {{1.9, -1.9}, {0.2, 0.1}}};
  large[1] = {true, 1, 0, {{-1.5, 0.7}, {0.0, 0.0}, {0.5, 0.0}}};
  large[2] = {true, 7, 7, {{-2.0, -2.0}}};
  load_or_fail(bench, large);
  stream(bench, corners);
  stream(bench, random_samples(bench.rng(), 400 * bench.lanes()));
  finish(bench);

  expect(bench, bench.saturated_samples() > 0, "no sample saturated");
  const uint32_t counted = bench.read(reg::kStatSaturated);
  expect(bench, counted == bench.model().registers().stat_saturated(),
         "saturation count");
  bench.note(std::to_string(counted) + " saturated samples counted");
}

KCF_DPD_TEST(accuracy, 104) {
  Bench& bench = context.bench;
  bench.reset();
  load_or_fail(bench, realistic_program(bench.branches()));
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  stream(bench, ofdm_like(bench.rng(), 16384, -13.0));
  finish(bench);

  // Error of the fixed-point output against the double evaluation
  const double db = bench.double_error_db();
  bench.note("output error against the double-precision GMP " + format_db(db) +
             " below signal power");
  if (db < 70.0) {
    bench.miss(target::kDoubleError, format_db(db) + ", target 70 dB");
  }
  expect(bench, bench.saturated_samples() == 0, "realistic program saturated");
}

// =============================================================================
// Flow control
// =============================================================================

KCF_DPD_TEST(throughput, 105) {
  Bench& bench = context.bench;
  bench.reset();
  load_or_fail(bench, realistic_program(bench.branches()));
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  const uint64_t beats = 2000;
  send_marked(bench, ofdm_like(bench.rng(), beats * bench.lanes(), -12.0));

  // Accept cycle of every beat and the cycle it first shows on m_axis
  std::vector<uint64_t> accepts;
  std::vector<uint64_t> shows;
  uint64_t seen = 0;
  while (bench.input_pending() > 0 || bench.accepted() < beats) {
    const uint64_t before = bench.accepted();
    bench.step();
    if (bench.accepted() > before) accepts.push_back(bench.cycle() - 1);
    while (seen < bench.delivered()) {
      shows.push_back(bench.cycle() - 1);
      ++seen;
    }
  }
  bench.flush();
  uint64_t gaps = 0;
  for (size_t n = 1; n < accepts.size(); ++n) {
    if (accepts[n] != accepts[n - 1] + 1) ++gaps;
  }
  const uint64_t latency = bench.latency() + 2;
  for (size_t j = 0; j < shows.size(); ++j) {
    if (shows[j] != accepts[j] + latency) {
      bench.fail("output beat " + std::to_string(j) + " after " +
                 std::to_string(shows[j] - accepts[j]) + " cycles, not N + 2");
    }
  }
  bench.note(std::to_string(accepts.size()) + " beats in " +
             std::to_string(accepts.back() - accepts.front() + 1) +
             " cycles, output N + 2 = " + std::to_string(latency) +
             " cycles after input for " + std::to_string(shows.size()) + " beats");
  if (gaps != 0) {
    bench.miss(target::kThroughput,
               std::to_string(gaps) + " input gaps with both sides ready");
  }
  finish(bench);

  // Random input gaps with the sink always ready: every offered beat is taken
  bench.reset();
  load_or_fail(bench, realistic_program(bench.branches()));
  bench.set_traffic(Traffic{0.4, 0.0, 1, 0.0});
  stream(bench, ofdm_like(bench.rng(), beats * bench.lanes(), -12.0));
  bench.set_traffic(Traffic{});
  char rate[64];
  std::snprintf(rate, sizeof rate, "%.4f", bench.both_ready_rate());
  bench.note(std::string("beats per cycle offered with the sink ready: ") + rate);
  if (bench.both_ready_rate() != 1.0) {
    bench.miss(target::kThroughput, std::string("offered beats taken at ") + rate);
  }
  finish(bench);
}

KCF_DPD_TEST(backpressure, 106) {
  Bench& bench = context.bench;
  bench.reset();
  load_or_fail(bench, realistic_program(bench.branches()));
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  observation_noise(bench, 0.01);
  const Traffic patterns[] = {
      {0.3, 0.0, 1, 0.0}, {0.0, 0.3, 6, 0.0}, {0.4, 0.4, 12, 0.5}, {0.05, 0.05, 40, 0.0}};
  for (const Traffic& traffic : patterns) {
    bench.set_traffic(traffic);
    stream(bench, ofdm_like(bench.rng(), 1500 * bench.lanes(), -12.0));
  }
  bench.set_traffic(Traffic{});
  stream(bench, ofdm_like(bench.rng(), 500 * bench.lanes(), -12.0));
  char rate[64];
  std::snprintf(rate, sizeof rate, "%.4f", bench.both_ready_rate());
  bench.note(std::string("beats per cycle offered with the sink ready, after stalls: ") + rate);
  finish(bench);
}

// =============================================================================
// Reset
// =============================================================================

KCF_DPD_TEST(reset_traffic, 107) {
  Bench& bench = context.bench;
  std::uniform_int_distribution<int> when(30, 400);
  for (int round = 0; round < 4; ++round) {
    bench.reset(2 + round);
    expect(bench, !bench.write(reg::kIrqMask, reg::kIrqMaskAll), "mask");
    load_or_fail(bench, random_program(bench.rng(), bench.branches()));
    expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
    bench.set_traffic(Traffic{0.2, 0.2, 8, 0.0});
    send_marked(bench, random_samples(bench.rng(), 600 * bench.lanes()));

    // A read in flight when reset falls
    bench.run(when(bench.rng()));
    bench.start_read(reg::table_i(1, 3));
    bench.step();
    bench.assert_reset_now();
    bench.set_traffic(Traffic{});
    bench.run(3);

    // Beats waiting, and an access that starts in the first cycle after
    // reset or, on odd rounds, whose setup lies inside the reset window
    send_marked(bench, random_samples(bench.rng(), 100 * bench.lanes()));
    bench.release_reset_now();
    if (round % 2 == 1) {
      bench.start_read(reg::kStatus);
    } else {
      bench.run(kcf_dpd::kReleaseEdges);
      bench.start_read(reg::kStatus);
    }
    bench.finish_apb();
    const uint32_t status = bench.last_rdata();
    expect(bench, status == 0, "STATUS after reset");
    expect(bench, bench.read(reg::kCtrl) == reg::kCtrlBypass, "bypass after reset");
    bench.drain_input();
    finish(bench);
  }
}

// Samples before the reset must not reach the output through the delays
KCF_DPD_TEST(reset_history, 108) {
  Bench& bench = context.bench;
  bench.reset();
  std::vector<BranchProgram> program(bench.branches());
  program[0] = {true, 7, 7, {{1.0, 0.0}, {0.5, 0.0}}};
  program[1] = {true, 3, 5, {{0.3, -0.2}, {0.4, 0.1}}};
  load_or_fail(bench, program);
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  std::vector<Sample> loud(300 * bench.lanes(), Sample{30000, -30000});
  send_marked(bench, loud);
  bench.run(200);
  bench.assert_reset_now();
  bench.run(2);
  bench.release_reset_now();
  bench.run(kcf_dpd::kReleaseEdges);

  // Bypass cleared in the first cycle, then the program, then the beats
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  load_or_fail(bench, program);
  std::vector<Sample> quiet(40 * bench.lanes(), Sample{100, 50});
  stream(bench, quiet);
  finish(bench);
  const kcf_dpd::OutputBeat& first = bench.output_beats().front();
  expect(bench, !first.tags.bypass, "first beat bypassed");
}

// =============================================================================
// Bypass and swaps under traffic
// =============================================================================

KCF_DPD_TEST(bypass_traffic, 109) {
  Bench& bench = context.bench;
  bench.reset();
  load_or_fail(bench, realistic_program(bench.branches()));
  observation_noise(bench, 0.02);
  std::uniform_int_distribution<int> pause(0, 30);
  const Traffic patterns[] = {{0.0, 0.0, 1, 0.0}, {0.3, 0.3, 10, 0.0}};
  for (const Traffic& traffic : patterns) {
    bench.set_traffic(traffic);
    send_marked(bench, ofdm_like(bench.rng(), 3000 * bench.lanes(), -12.0));
    while (bench.input_pending() > 0) {
      bench.run(pause(bench.rng()));
      expect(bench, !bench.write(reg::kCtrl, (bench.rng()() & 1) ? 1 : 0), "CTRL");
    }
  }
  bench.set_traffic(Traffic{});
  finish(bench);
  uint64_t bypassed = 0;
  for (const kcf_dpd::OutputBeat& beat : bench.output_beats()) {
    if (beat.tags.bypass) ++bypassed;
  }
  bench.note(std::to_string(bypassed) + " of " + std::to_string(bench.delivered()) +
             " beats bypassed");
  expect(bench, bypassed > 0 && bypassed < bench.delivered(), "both tags seen");
}

KCF_DPD_TEST(swap_traffic, 110) {
  Bench& bench = context.bench;
  bench.reset();
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  load_or_fail(bench, realistic_program(bench.branches()));
  const Traffic patterns[] = {{0.0, 0.0, 1, 0.0}, {0.2, 0.3, 16, 0.0}, {0.5, 0.0, 1, 0.0}};
  int swaps = 0;
  for (const Traffic& traffic : patterns) {
    bench.set_traffic(traffic);
    for (int round = 0; round < 4; ++round) {
      send_marked(bench, ofdm_like(bench.rng(), 300 * bench.lanes(), -12.0));
      wait_swap_done(bench);
      write_random_bank(bench, bench.rng());
      bench.run(bench.rng()() % 40);
      swap_or_fail(bench);
      ++swaps;
      // A bypass write in the pending state takes effect on its own
      if (round % 2 == 1) {
        bench.run(bench.rng()() % 6);
        expect(bench, !bench.write(reg::kCtrl, 1), "bypass on");
        bench.run(bench.rng()() % 6);
        expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
      }
      bench.drain_input();
    }
  }
  bench.set_traffic(Traffic{});
  finish(bench);
  expect(bench, bench.read(reg::kStatSwaps) == static_cast<uint32_t>(swaps + 1),
         "swaps counted");
}

// One branch moves from l = e = 2 to l = 0, e = 3 across a swap
KCF_DPD_TEST(swap_delay_change, 111) {
  Bench& bench = context.bench;
  bench.reset();
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  std::vector<BranchProgram> before(bench.branches());
  before[0] = {true, 2, 2, {{0.9, 0.1}, {0.0, 0.0}, {0.3, -0.2}}};
  std::vector<BranchProgram> after(bench.branches());
  after[0] = {true, 0, 3, {{0.9, 0.1}, {0.0, 0.0}, {0.3, -0.2}}};

  // The swap falls at a different step in each round
  const Traffic patterns[] = {{0.0, 0.0, 1, 0.0}, {0.3, 0.3, 5, 0.0}};
  for (const Traffic& traffic : patterns) {
    bench.set_traffic(traffic);
    for (int phase = 0; phase < 6; ++phase) {
      write_program(bench, before);
      send_marked(bench, ofdm_like(bench.rng(), 100 * bench.lanes(), -8.0));
      swap_or_fail(bench);
      wait_swap_done(bench);
      write_program(bench, after);
      send_marked(bench, ofdm_like(bench.rng(), 100 * bench.lanes(), -8.0));
      bench.run(10 + phase);
      swap_or_fail(bench);
      wait_swap_done(bench);
      bench.drain_input();
    }
  }
  bench.set_traffic(Traffic{});
  finish(bench);
}

// A swap while m_axis_tready is low stays pending until 13 steps have run
KCF_DPD_TEST(swap_stalled, 112) {
  Bench& bench = context.bench;
  bench.reset();
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  load_or_fail(bench, realistic_program(bench.branches()));
  send_marked(bench, ofdm_like(bench.rng(), 1000 * bench.lanes(), -12.0));
  bench.run(100);
  wait_swap_done(bench);

  write_program(bench, random_program(bench.rng(), bench.branches()));

  // Stall the sink until the pipeline stops, then swap
  send_marked(bench, ofdm_like(bench.rng(), 600 * bench.lanes(), -12.0));
  bench.run(30);
  bench.hold_output(1000);
  bench.run(40);
  expect(bench, !bench.model().step_now() && bench.input_pending() > 0, "pipeline stalled");
  swap_or_fail(bench);
  for (int attempt = 0; attempt < 8; ++attempt) {
    expect(bench, bench.write(reg::table_i(0, 10), 0x1234), "table write while pending");
    expect(bench, bench.write(reg::branch(1), 0x1), "setting write while pending");
    expect(bench, bench.write(reg::kCmd, reg::kCmdSwap), "second swap while pending");
    expect(bench, (read_status(bench) & reg::kStatusSwapPending) != 0, "pending");
    bench.run(20);
  }

  // The shadow bank is the old bank in force, unchanged by the refused writes
  const uint32_t shadow_entry = bench.read(reg::table_i(0, 10));
  expect(bench, shadow_entry != 0x1234, "refused write changed the shadow");
  bench.hold_output(0);
  wait_swap_done(bench);
  expect(bench, !bench.write(reg::table_i(0, 10), 0x1234), "write after pending");
  finish(bench);
}

// A shadow write or a swap whose first access cycle falls on each cycle
// around the end of the pending state, with and without stalls
KCF_DPD_TEST(pending_edge, 113) {
  Bench& bench = context.bench;
  bench.reset();
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  load_or_fail(bench, realistic_program(bench.branches()));
  send_marked(bench, ofdm_like(bench.rng(), 200 * bench.lanes(), -12.0));
  wait_swap_done(bench);
  write_program(bench, realistic_program(bench.branches()));

  int refused = 0;
  int accepted = 0;
  const Traffic patterns[] = {{0.0, 0.0, 1, 0.0}, {0.3, 0.3, 3, 0.0}};
  for (const Traffic& traffic : patterns) {
    bench.set_traffic(traffic);
    for (int wait = 6; wait < 22; ++wait) {
      send_marked(bench, ofdm_like(bench.rng(), 80 * bench.lanes(), -12.0));
      bench.run(4);
      swap_or_fail(bench);
      bench.run(wait);
      const bool error = bench.write(reg::table_q(1, 9), bench.rng()() & 0x3FFFF);
      (error ? refused : accepted)++;
      wait_swap_done(bench);
      const bool swap_error = bench.write(reg::kCmd, reg::kCmdSwap);
      expect(bench, !swap_error, "swap after the pending state");
      bench.run(wait);
      bench.read(reg::kStatus);
      wait_swap_done(bench);
    }
  }
  bench.set_traffic(Traffic{});
  bench.note(std::to_string(refused) + " writes refused and " + std::to_string(accepted) +
             " accepted around the end of the pending state");
  expect(bench, refused > 0 && accepted > 0, "both sides of the edge");
  finish(bench);
}

// Reset in the pending state and in the middle of a shadow write
KCF_DPD_TEST(reset_pending, 114) {
  Bench& bench = context.bench;
  for (int round = 0; round < 3; ++round) {
    bench.reset();
    expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
    load_or_fail(bench, realistic_program(bench.branches()));
    send_marked(bench, ofdm_like(bench.rng(), 300 * bench.lanes(), -12.0));
    bench.run(5 + round);
    expect(bench, (read_status(bench) & reg::kStatusSwapPending) != 0, "pending");
    if (round == 2) {
      bench.start_write(reg::table_i(0, 0), 5);
      bench.run(2);
    }
    bench.assert_reset_now();
    bench.run(2);
    bench.release_reset_now();
    bench.run(kcf_dpd::kReleaseEdges);
    expect(bench, read_status(bench) == 0, "no swap pending after reset");
    expect(bench, !bench.write(reg::branch(0), 0), "shadow write after reset");
    stream(bench, ofdm_like(bench.rng(), 100 * bench.lanes(), -12.0));
    finish(bench);
  }
}

// =============================================================================
// Random operations
// =============================================================================

// Register accesses of every kind, swaps, bypass changes, capture commands
// and resets at random points of random traffic
KCF_DPD_TEST(random_ops, 115) {
  Bench& bench = context.bench;
  std::mt19937_64& rng = bench.rng();
  bench.reset();
  observation_noise(bench, 0.002);
  std::uniform_int_distribution<int> action(0, 99);
  std::uniform_int_distribution<int> pause(0, 12);
  std::uniform_int_distribution<uint32_t> any_addr(0, 0xFFFF);
  const Traffic patterns[] = {{0.0, 0.0, 1, 0.0}, {0.2, 0.2, 6, 0.1}, {0.5, 0.5, 20, 0.0}};
  int resets = 0;
  int swaps = 0;

  for (int step = 0; step < 3000; ++step) {
    if (step % 500 == 0) bench.set_traffic(patterns[(step / 500) % 3]);
    if (bench.input_pending() < 50) {
      send_marked(bench, random_samples(rng, 200 * bench.lanes()));
    }
    const int choice = action(rng);
    const int branch = static_cast<int>(rng() % bench.branches());
    const int entry = static_cast<int>(rng() % kcf_dpd::kEntries);
    if (choice < 25) {
      const uint32_t value = static_cast<uint32_t>(rng());
      bench.write((rng() & 1) ? reg::table_i(branch, entry) : reg::table_q(branch, entry), value);
    } else if (choice < 35) {
      bench.write(reg::branch(branch), static_cast<uint32_t>(rng()));
    } else if (choice < 42) {
      bench.write(reg::kCmd, reg::kCmdSwap);
    } else if (choice < 50) {
      bench.write(reg::kCtrl, static_cast<uint32_t>(rng()) & reg::kCtrlBypass);
    } else if (choice < 60) {
      bench.read(reg::kStatus);
    } else if (choice < 65) {
      bench.read(reg::kStatSaturated);
    } else if (choice < 70) {
      bench.read((rng() & 1) ? reg::table_i(branch, entry) : reg::branch(branch));
    } else if (choice < 74) {
      bench.write(reg::kIrqMask, static_cast<uint32_t>(rng()));
    } else if (choice < 77) {
      bench.write(reg::kIrqClear, static_cast<uint32_t>(rng()));
    } else if (choice < 79) {
      bench.write(reg::kCmd, reg::kCmdStatsClear);
    } else if (choice < 82) {
      bench.read(any_addr(rng) & ~3u);
    } else if (choice < 84) {
      bench.write(any_addr(rng), static_cast<uint32_t>(rng()), static_cast<uint32_t>(rng() & 0xF));
    } else if (choice < 86) {
      bench.write(reg::kCmd, 1u << (rng() % 6));
    } else if (choice < 87) {
      bench.write(reg::kCmd, static_cast<uint32_t>(rng()) & 0x3F);
    } else if (choice < 88) {
      // Reset, sometimes in the middle of an access
      if (rng() & 1) {
        bench.start_write(reg::table_i(branch, entry), static_cast<uint32_t>(rng()));
        bench.step();
      }
      bench.assert_reset_now();
      bench.run(1 + rng() % 4);
      bench.release_reset_now();
      bench.run(kcf_dpd::kReleaseEdges);
      observation_noise(bench, 0.002);
      ++resets;
    } else if (choice < 90) {
      // A whole program now and then, so that swaps are also accepted
      const std::vector<BranchProgram> program = random_program(rng, bench.branches());
      for (int b = 0; b < bench.branches(); ++b) {
        if (program[b].enable) {
          write_table(bench, b, table_from_polynomial(program[b].coefficients));
        }
        write_setting(bench, b, {program[b].enable, program[b].data_delay, program[b].env_delay});
      }
      if (bench.write(reg::kCmd, reg::kCmdSwap) == false) ++swaps;
    } else {
      bench.run(pause(rng) * 8);
    }
    bench.run(pause(rng));
  }
  bench.set_traffic(Traffic{});
  finish(bench);
  bench.note(std::to_string(resets) + " resets and " + std::to_string(swaps) +
             " accepted swaps after whole programs");
}
