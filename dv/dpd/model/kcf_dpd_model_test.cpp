// =============================================================================
// kcf_dpd_model_test.cpp
// Self-test of the DPD model on hand-worked cases
// =============================================================================

#include "kcf_dpd_model_test.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "kcf_dpd_model.h"
#include "kcf_dpd_model_regs.h"

namespace kcf_dpd_test {

namespace {

struct Case {
  const char* name;
  CaseBody body;
};

std::vector<Case>& registry() {
  static std::vector<Case> cases;
  return cases;
}

std::string current_case;
bool case_failed = false;

}  // namespace

CaseRegistration::CaseRegistration(const char* name, CaseBody body) {
  registry().push_back(Case{name, body});
}

void check(bool condition, const std::string& what) {
  if (condition) return;
  if (!case_failed) std::printf("  %s: %s\n", current_case.c_str(), what.c_str());
  case_failed = true;
}

}  // namespace kcf_dpd_test

using namespace kcf_dpd;
using kcf_dpd_test::check;

namespace {

constexpr uint64_t kSeed = 5150;

const Config kBuilds[2] = {Config::large(), Config::small()};

// =============================================================================
// Port driver of the model alone
// =============================================================================

class Driver {
 public:
  explicit Driver(const Config& config) : model(config), config_(config) {
    model.assert_reset();
    clock();
    model.release_reset();
    clock();
    clock();
  }

  PortOut clock() {
    last = model.clock(in);
    return last;
  }

  ApbResult access(uint32_t addr, bool write, uint32_t data = 0,
                   uint32_t strb = 0xF, int* waits = nullptr) {
    in.psel = true;
    in.penable = false;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = write ? strb : 0;
    step_streams();
    in.penable = true;
    int cycles = 0;
    while (true) {
      const PortOut out = step_streams();
      if (out.pready) {
        in.psel = false;
        in.penable = false;
        if (waits != nullptr) *waits = cycles;
        return ApbResult{out.pslverr, out.prdata};
      }
      if (++cycles > 16) {
        check(false, "APB access never completes");
        in.psel = false;
        in.penable = false;
        return ApbResult{true, 0};
      }
    }
  }

  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    return access(addr, true, data, strb).error;
  }

  uint32_t read(uint32_t addr, bool* error = nullptr) {
    const ApbResult result = access(addr, false);
    if (error != nullptr) *error = result.error;
    return result.rdata;
  }

  // One cycle with the queued stream input and the sink
  PortOut step_streams() {
    in.s_valid = !queue.empty();
    if (in.s_valid) in.s_data = pack_beat(queue.front(), config_.lanes);
    in.m_ready = sink_ready;
    const PortOut out = clock();
    if (in.s_valid && out.s_ready) {
      queue.erase(queue.begin());
      accept_cycles.push_back(model.cycle() - 1);
    }
    if (out.m_valid && in.m_ready) {
      outputs.push_back(model.taken_beats().front());
      valid_cycles.push_back(model.cycle() - 1);
      model.taken_beats().pop_front();
    }
    return out;
  }

  void run(int cycles) {
    for (int n = 0; n < cycles; ++n) step_streams();
  }

  Model model;
  PortIn in;
  PortOut last;
  std::vector<Beat> queue;
  bool sink_ready = true;
  std::vector<OutputBeat> outputs;
  std::vector<uint64_t> accept_cycles;
  std::vector<uint64_t> valid_cycles;

 private:
  Config config_;
};

Table constant_table(int32_t value_i, int32_t value_q) {
  Table table{};
  for (Coef& entry : table) entry = Coef{value_i, value_q};
  return table;
}

Table random_table(std::mt19937_64& rng, int spread) {
  std::uniform_int_distribution<int32_t> value(-spread, spread);
  Table table{};
  for (Coef& entry : table) entry = Coef{value(rng), value(rng)};
  return table;
}

// Writes a table and setting into the shadow bank through the port
void program(Driver& driver, int branch, const Table& table,
             const BranchSetting& setting) {
  for (int k = 0; k < kEntries; ++k) {
    check(!driver.write(reg::table_i(branch, k), coef_to_word(table[k].i)), "table write");
    check(!driver.write(reg::table_q(branch, k), coef_to_word(table[k].q)), "table write");
  }
  check(!driver.write(reg::branch(branch), setting.word()), "setting write");
}

std::vector<Beat> random_beats(std::mt19937_64& rng, int count) {
  std::vector<Beat> beats(count);
  for (Beat& beat : beats) {
    for (Sample& sample : beat) sample = unpack_sample(static_cast<uint32_t>(rng()));
  }
  return beats;
}

// Direct evaluation of one sample from a flat stream, written apart from the
// model's history so that the two check each other
Sample direct_output(const std::vector<Sample>& stream, size_t n,
                     const Bank& bank, int branches, bool* limited) {
  auto at = [&](int back) {
    return static_cast<long>(n) - back >= 0 ? stream[n - back] : Sample{};
  };
  long long sum_i = 0;
  long long sum_q = 0;
  for (int b = 0; b < branches; ++b) {
    const BranchSetting& setting = bank.settings[b];
    if (!setting.enable) continue;
    const Sample envelope = at(setting.env_delay);
    const Sample data = at(setting.data_delay);
    const double power = 4.0 * (double(envelope.i) * envelope.i +
                                double(envelope.q) * envelope.q);
    long long amp = power >= 4294967296.0 ? 65536 : (long long)std::sqrt(power);
    while (amp * amp > power) --amp;
    while (amp < 65536 && (amp + 1) * (amp + 1) <= power) ++amp;
    const int index = static_cast<int>(amp / 1024);
    const int frac = static_cast<int>(amp % 1024);
    const Coef lower = bank.tables[b][index];
    const Coef upper = bank.tables[b][std::min(index + 1, 64)];
    const auto blend = [&](long long low, long long high) {
      const long long scaled = frac * (high - low) + 512;
      const long long floor_div = scaled >= 0 ? scaled / 1024 : -((-scaled + 1023) / 1024);
      return low + floor_div;
    };
    const long long gain_i = blend(lower.i, upper.i);
    const long long gain_q = blend(lower.q, upper.q);
    sum_i += data.i * gain_i - data.q * gain_q;
    sum_q += data.i * gain_q + data.q * gain_i;
  }
  const auto finish = [&](long long sum) {
    const double value = std::floor((static_cast<double>(sum) + 32768.0) / 65536.0);
    if (value > 32767.0 || value < -32768.0) *limited = true;
    return static_cast<int16_t>(std::clamp(value, -32768.0, 32767.0));
  };
  return Sample{finish(sum_i), finish(sum_q)};
}

}  // namespace

// =============================================================================
// Numerics
// =============================================================================

KCF_DPD_MODEL_CASE(amplitude_hand) {
  struct Row {
    int16_t i, q;
    uint32_t a_ext;
    int index, frac;
  };
  const Row rows[] = {
      {0, 0, 0, 0, 0},
      {1, 0, 2, 0, 2},
      {0, 1, 2, 0, 2},
      {100, -200, 447, 0, 447},
      {16384, 0, 32768, 32, 0},
      {32767, 0, 65534, 63, 1022},
      {23170, 23170, 65534, 63, 1022},
      {23171, 23171, 65536, 64, 0},
      {-32768, 0, 65536, 64, 0},
      {-32768, -32768, 65536, 64, 0},
  };
  for (const Row& row : rows) {
    const Sample sample{row.i, row.q};
    check(amplitude_ext(sample) == row.a_ext,
          "A of " + std::to_string(row.i) + "," + std::to_string(row.q));
    const Position where = position(sample);
    check(where.index == row.index && where.frac == row.frac, "position");
    check(amplitude(sample) == std::min<uint32_t>(row.a_ext, 65535), "a");
  }
}

KCF_DPD_MODEL_CASE(amplitude_random) {
  std::mt19937_64 rng(kSeed);
  for (int n = 0; n < 200000; ++n) {
    const Sample sample = unpack_sample(static_cast<uint32_t>(rng()));
    const uint64_t power4 =
        4 * static_cast<uint64_t>(int64_t{sample.i} * sample.i + int64_t{sample.q} * sample.q);
    const uint64_t a = amplitude_ext(sample);
    if (power4 >= (uint64_t{1} << 32)) {
      check(a == 65536, "A above full scale");
    } else {
      check(a * a <= power4 && (a + 1) * (a + 1) > power4, "isqrt bound");
    }
  }
}

KCF_DPD_MODEL_CASE(interpolate_hand) {
  struct Row {
    int32_t low, high;
    int frac;
    int32_t value;
  };
  const Row rows[] = {
      {0, 1024, 512, 512},     {0, -1, 512, 0},       {0, -1, 511, 0},
      {0, -1, 513, -1},        {0, -3, 1023, -3},     {5, 5, 700, 5},
      {131071, -131072, 1023, -130816}, {-131072, 131071, 1, -130816},
      {100, 200, 0, 100},
  };
  for (const Row& row : rows) {
    const Coef value = interpolate(Coef{row.low, row.low}, Coef{row.high, row.high}, row.frac);
    check(value.i == row.value && value.q == row.value,
          "interpolate " + std::to_string(row.low) + " " + std::to_string(row.high) +
              " f " + std::to_string(row.frac) + " gave " + std::to_string(value.i));
  }
}

KCF_DPD_MODEL_CASE(round_saturate_hand) {
  bool limited = false;
  check(round_saturate(32768, &limited) == 1 && !limited, "half rounds up");
  check(round_saturate(32767, &limited) == 0 && !limited, "below half");
  check(round_saturate(-32768, &limited) == 0 && !limited, "minus half");
  check(round_saturate(-32769, &limited) == -1 && !limited, "below minus half");
  check(round_saturate(int64_t{32767} << 16, &limited) == 32767 && !limited, "top");
  check(round_saturate((int64_t{32767} << 16) + 32768, &limited) == 32767 && limited,
        "top saturates");
  limited = false;
  check(round_saturate(int64_t{-32768} * 65536 - 32769, &limited) == -32768 && limited,
        "bottom saturates");
}

KCF_DPD_MODEL_CASE(coef_words) {
  check(coef_from_word(0x1FFFF) == 131071, "largest");
  check(coef_from_word(0x20000) == -131072, "smallest");
  check(coef_from_word(0xFFFFFFFF) == -1, "minus one");
  check(coef_from_word(0xFFFC0005) == 5, "upper bits ignored");
  check(coef_to_word(-1) == 0x3FFFF, "minus one word");
}

// =============================================================================
// Actuator
// =============================================================================

KCF_DPD_MODEL_CASE(unity_gain) {
  for (const Config& config : kBuilds) {
    Actuator actuator(config);
    Bank bank;
    bank.resize(config.branches);
    bank.settings[0].enable = true;
    bank.tables[0] = constant_table(65536, 0);
    const Sample edges[] = {{-32768, 32767}, {32767, -32768}, {-32768, -32768}, {1, -1}};
    for (const Sample& sample : edges) {
      Beat beat{};
      for (int lane = 0; lane < config.lanes; ++lane) beat[lane] = sample;
      actuator.push(beat);
      const ActuatorResult result = actuator.compute(bank, false);
      for (int lane = 0; lane < config.lanes; ++lane) {
        check(result.output[lane].i == sample.i && result.output[lane].q == sample.q,
              "unity gain " + config.name());
        check(!result.saturated[lane], "unity gain saturated");
      }
    }
  }
}

KCF_DPD_MODEL_CASE(negative_unity_saturates) {
  Actuator actuator(Config::small());
  Bank bank;
  bank.resize(8);
  bank.settings[3].enable = true;
  bank.tables[3] = constant_table(-65536, 0);
  actuator.push(Beat{Sample{-32768, 5}});
  const ActuatorResult result = actuator.compute(bank, false);
  check(result.output[0].i == 32767 && result.output[0].q == -5, "negated");
  check(result.saturated[0], "limited -(-1)");
}

KCF_DPD_MODEL_CASE(no_branch_is_zero) {
  Actuator actuator(Config::large());
  Bank bank;
  bank.resize(12);
  bank.tables[0] = constant_table(65536, 0);
  actuator.push(Beat{Sample{1000, 2000}, Sample{-3, 4}});
  const ActuatorResult result = actuator.compute(bank, false);
  check(result.output[0].i == 0 && result.output[1].q == 0, "disabled branches add zero");
  const ActuatorResult bypass = actuator.compute(bank, true);
  check(bypass.output[0].i == 1000 && bypass.output[1].q == 4, "bypass passes x");
}

KCF_DPD_MODEL_CASE(direct_random) {
  std::mt19937_64 rng(kSeed + 1);
  for (const Config& config : kBuilds) {
    for (int trial = 0; trial < 20; ++trial) {
      Bank bank;
      bank.resize(config.branches);
      std::uniform_int_distribution<int> delay(0, 7);
      for (int b = 0; b < config.branches; ++b) {
        bank.settings[b] = BranchSetting{(rng() & 1) != 0, delay(rng), delay(rng)};
        bank.tables[b] = random_table(rng, trial < 10 ? 20000 : 131072);
      }
      Actuator actuator(config);
      std::vector<Sample> stream;
      for (const Beat& beat : random_beats(rng, 40)) {
        actuator.push(beat);
        const ActuatorResult result = actuator.compute(bank, false);
        for (int lane = 0; lane < config.lanes; ++lane) stream.push_back(beat[lane]);
        for (int lane = 0; lane < config.lanes; ++lane) {
          bool limited = false;
          const size_t n = stream.size() - config.lanes + lane;
          const Sample want = direct_output(stream, n, bank, config.branches, &limited);
          check(result.output[lane].i == want.i && result.output[lane].q == want.q,
                "direct evaluation " + config.name() + " trial " + std::to_string(trial));
          check(result.saturated[lane] == limited, "saturation flag");
        }
      }
    }
  }
}

KCF_DPD_MODEL_CASE(delay_lines) {
  for (const Config& config : kBuilds) {
    for (int data_delay = 0; data_delay <= 7; ++data_delay) {
      Bank bank;
      bank.resize(config.branches);
      bank.settings[1] = BranchSetting{true, data_delay, 0};
      bank.tables[1] = constant_table(65536, 0);
      Actuator actuator(config);
      int next = 1;
      for (int beat_index = 0; beat_index < 10; ++beat_index) {
        Beat beat{};
        for (int lane = 0; lane < config.lanes; ++lane) {
          beat[lane] = Sample{static_cast<int16_t>(next), static_cast<int16_t>(-next)};
          ++next;
        }
        actuator.push(beat);
        const ActuatorResult result = actuator.compute(bank, false);
        for (int lane = 0; lane < config.lanes; ++lane) {
          const int n = beat_index * config.lanes + lane;
          const int want = n - data_delay >= 0 ? n - data_delay + 1 : 0;
          check(result.output[lane].i == want && result.output[lane].q == -want,
                "data delay " + std::to_string(data_delay) + " " + config.name());
        }
      }
    }
  }
}

// Gain k / 64 at entry k, so the output is x(n) times |x(n - e)| rounded
KCF_DPD_MODEL_CASE(envelope_delay) {
  Table ramp{};
  for (int k = 0; k < kEntries; ++k) ramp[k] = Coef{k * 1024, 0};
  for (const Config& config : kBuilds) {
    Bank bank;
    bank.resize(config.branches);
    bank.settings[0] = BranchSetting{true, 0, 3};
    bank.tables[0] = ramp;
    Actuator actuator(config);
    std::vector<Sample> stream;
    for (int beat_index = 0; beat_index < 8; ++beat_index) {
      Beat beat{};
      for (int lane = 0; lane < config.lanes; ++lane) {
        const int n = beat_index * config.lanes + lane;
        beat[lane] = Sample{static_cast<int16_t>(16384), static_cast<int16_t>(n * 2048)};
        stream.push_back(beat[lane]);
      }
      actuator.push(beat);
      const ActuatorResult result = actuator.compute(bank, false);
      for (int lane = 0; lane < config.lanes; ++lane) {
        const size_t n = beat_index * config.lanes + lane;
        const Sample envelope = n >= 3 ? stream[n - 3] : Sample{};
        const int64_t gain = interpolate(ramp[position(envelope).index],
                                         ramp[std::min(position(envelope).index + 1, 64)],
                                         position(envelope).frac).i;
        bool limited = false;
        const int16_t want = round_saturate(int64_t{16384} * gain, &limited);
        check(result.output[lane].i == want, "envelope delay " + config.name());
      }
    }
  }
}

KCF_DPD_MODEL_CASE(ideal_close) {
  std::mt19937_64 rng(kSeed + 2);
  for (const Config& config : kBuilds) {
    Bank bank;
    bank.resize(config.branches);
    for (int b = 0; b < 3; ++b) {
      bank.settings[b] = BranchSetting{true, b, 2 - b};
      Table smooth{};
      for (int k = 0; k < kEntries; ++k) {
        smooth[k] = Coef{(b == 0 ? 65536 : 0) + k * 200 * (b + 1), -k * 100 * b};
      }
      bank.tables[b] = smooth;
    }
    Actuator actuator(config);
    double signal = 0.0;
    double error = 0.0;
    std::normal_distribution<double> gauss(0.0, 5000.0);
    for (int n = 0; n < 4000; ++n) {
      Beat beat{};
      for (int lane = 0; lane < config.lanes; ++lane) {
        beat[lane] = Sample{static_cast<int16_t>(std::clamp(gauss(rng), -32768.0, 32767.0)),
                            static_cast<int16_t>(std::clamp(gauss(rng), -32768.0, 32767.0))};
      }
      actuator.push(beat);
      const ActuatorResult result = actuator.compute(bank, false);
      for (int lane = 0; lane < config.lanes; ++lane) {
        const std::complex<double> output = to_complex(result.output[lane]);
        signal += std::norm(output);
        error += std::norm(output - result.ideal[lane]);
      }
    }
    const double db = 10.0 * std::log10(signal / error);
    check(db > 80.0, "fixed against double only " + std::to_string(db) + " dB");
  }
}

// =============================================================================
// Registers
// =============================================================================

KCF_DPD_MODEL_CASE(register_reset_values) {
  for (const Config& config : kBuilds) {
    Driver driver(config);
    check(driver.read(reg::kId) == reg::kIdValue, "ID");
    check(driver.read(reg::kBuild) == (uint32_t(config.lanes) | (uint32_t(config.branches) << 4) | (7u << 12)),
          "BUILD");
    check(driver.read(reg::kLatency) == 24, "LATENCY");
    check(driver.read(reg::kCtrl) == 1, "CTRL bypass on");
    check(driver.read(reg::kCmd) == 0, "CMD reads zero");
    check(driver.read(reg::kStatus) == 0, "STATUS");
    check(driver.read(reg::kIrqStatus) == 0 && driver.read(reg::kIrqMask) == 0, "IRQ");
    check(driver.read(reg::kCapLevel) == 0xFFFF, "CAP_LEVEL");
    check(driver.read(reg::kCapGainI) == 0x10000, "CAP_GAIN_I");
    check(driver.read(reg::kAlignRange) == 0x00400000, "ALIGN_RANGE");
    check(driver.read(reg::kAlignFloor) == 0x1000, "ALIGN_FLOOR");
    for (int b = 0; b < config.branches; ++b) {
      check(driver.read(reg::branch(b)) == 0, "BRANCH reset");
    }
  }
}

KCF_DPD_MODEL_CASE(register_errors) {
  for (const Config& config : kBuilds) {
    Driver driver(config);
    bool error = false;

    // Unmapped reads return zero with an error
    const uint32_t unmapped[] = {0x000C, 0x001C, 0x002C, 0x0002, 0x0011,
                                 reg::branch(config.branches), reg::branch(15),
                                 0x0080, 0x0114, 0x015E, 0x0160, 0x3FFC,
                                 reg::table_i(config.branches, 0),
                                 reg::table_i(0, 65), reg::table_q(0, 65) + 8,
                                 0x4000 + 0x3FC};
    for (uint32_t addr : unmapped) {
      const uint32_t value = driver.read(addr, &error);
      check(error && value == 0, "unmapped read " + std::to_string(addr));
      check(driver.write(addr, 0xFFFFFFFF), "unmapped write " + std::to_string(addr));
    }

    // Read-only writes
    const uint32_t read_only[] = {reg::kId, reg::kBuild, reg::kLatency, reg::kStatus,
                                  reg::kIrqStatus, reg::kStatSaturated, reg::kStatCaptures,
                                  reg::kStatAborts, reg::kStatSwaps, reg::kAlignLag,
                                  reg::kAlignGainI, reg::kAlignGainQ, reg::kAlignMetric,
                                  reg::cap_tx(0), reg::cap_obs(4095)};
    for (uint32_t addr : read_only) {
      check(driver.write(addr, 0), "read-only write " + std::to_string(addr));
    }
    check(driver.read(reg::kId) == reg::kIdValue, "ID kept");

    // Strobes
    const uint32_t strobes[] = {0x0, 0x1, 0x7, 0xE, 0xB};
    for (uint32_t strb : strobes) {
      check(driver.write(reg::kCtrl, 0, strb), "partial strobe");
      check(driver.write(reg::table_i(0, 0), 5, strb), "partial strobe table");
    }
    check(driver.read(reg::kCtrl) == 1, "CTRL unchanged by partial strobes");

    // Reserved bits
    check(!driver.write(reg::kCtrl, 0xFFFFFFFC), "CTRL write");
    check(driver.read(reg::kCtrl) == 0, "CTRL reserved bits");
    check(!driver.write(reg::branch(0), 0xFFFFFFFF), "BRANCH write");
    check(driver.read(reg::branch(0)) == 0x771, "BRANCH reserved bits");
    check(!driver.write(reg::table_q(0, 64), 0xFFFE0001), "table write");
    check(driver.read(reg::table_q(0, 64)) == 0xFFFE0001, "table sign extension");
    check(!driver.write(reg::table_q(0, 64), 0x0003FFFF), "table write");
    check(driver.read(reg::table_q(0, 64)) == 0xFFFFFFFF, "table upper bits ignored");

    // Several commands at once
    check(driver.write(reg::kCmd, reg::kCmdSwap | reg::kCmdStatsClear), "two commands");
    for (uint32_t other = 1; other < reg::kCmdDisarm; other <<= 1) {
      check(driver.write(reg::kCmd, reg::kCmdDisarm | other), "disarm with another command");
    }
    check(!driver.write(reg::kCmd, 0), "empty command");
    check(!driver.write(reg::kCmd, 0xFFFFFFC0), "reserved command bits");
    check(driver.write(reg::kAlignRange, 2u << 16), "lag count below 3");
    check(driver.write(reg::kAlignRange, 513u << 16), "lag count above 512");
    check(driver.read(reg::kAlignRange) == 0x00400000, "ALIGN_RANGE kept");
    check(driver.write(reg::kCmd, reg::kCmdAlign), "align without capture");
  }
}

KCF_DPD_MODEL_CASE(register_disarm) {
  for (const Config& config : kBuilds) {
    Driver driver(config);
    bool error = false;
    check(!driver.write(reg::kCmd, reg::kCmdDisarm), "disarm in Idle accepted");
    check(!driver.write(reg::kCapCtrl, 3), "level source");
    check(!driver.write(reg::kCmd, reg::kCmdArm), "arm");
    check(driver.read(reg::kStatus) == reg::kStatusArmed, "STATUS armed");

    // Locked while armed, and a disarm with another bit changes nothing
    check(driver.write(reg::kCapCtrl, 0), "CAP_CTRL refused while armed");
    check(driver.write(reg::kCapLevel, 0x1000), "CAP_LEVEL refused while armed");
    check(!driver.write(reg::kCmd, reg::kCmdArm), "arm again");
    check(!driver.write(reg::kCmd, reg::kCmdTrigger), "trigger of another source");
    driver.read(reg::cap_tx(0), &error);
    check(error, "window refused while armed");
    for (uint32_t other = 1; other < reg::kCmdDisarm; other <<= 1) {
      check(driver.write(reg::kCmd, reg::kCmdDisarm | other), "disarm with another command");
    }
    check(driver.read(reg::kStatus) == reg::kStatusArmed, "still armed");

    // The access after the disarm is decided on Idle
    check(!driver.write(reg::kCmd, reg::kCmdDisarm), "disarm accepted");
    check(!driver.write(reg::kCapCtrl, 0), "CAP_CTRL in the next access");
    check(driver.read(reg::kStatus) == 0, "STATUS idle");
    check(driver.read(reg::kIrqStatus) == 0, "no interrupt");
    check(driver.read(reg::kStatCaptures) == 0 && driver.read(reg::kStatAborts) == 0,
          "nothing counted");
    check(!driver.write(reg::kCapLevel, 0x1000), "CAP_LEVEL after the disarm");
    check(!driver.write(reg::kCtrl, reg::kCtrlBypass | reg::kCtrlTxTap), "TX_TAP change");
    driver.read(reg::cap_tx(0), &error);
    check(!error, "window open after the disarm");
    check(driver.write(reg::kCmd, reg::kCmdAlign), "align refused without a capture");
  }
}

KCF_DPD_MODEL_CASE(register_wait_cycles) {
  Driver driver(Config::large());
  int waits = -1;
  driver.access(reg::kCtrl, false, 0, 0, &waits);
  check(waits == 0, "CTRL read waits");
  driver.access(reg::table_i(1, 3), false, 0, 0, &waits);
  check(waits == 1, "table read waits");
  driver.access(reg::branch(1), true, 1, 0xF, &waits);
  check(waits == 1, "branch write waits");
  driver.access(reg::table_i(1, 3), true, 1, 0x7, &waits);
  check(waits == 0, "strobe refusal waits");
  driver.access(reg::table_i(1, 65), false, 0, 0, &waits);
  check(waits == 0, "unmapped entry waits");
  driver.access(reg::kCmd, true, reg::kCmdSwap | reg::kCmdArm, 0xF, &waits);
  check(waits == 0, "two commands wait");
  driver.access(reg::kCmd, true, reg::kCmdSwap, 0xF, &waits);
  check(waits == 1, "swap waits");
  driver.access(reg::kCmd, true, reg::kCmdSwap, 0xF, &waits);
  check(waits == 1, "pending swap waits");
  driver.access(reg::table_q(0, 0), true, 1, 0xF, &waits);
  check(waits == 1, "pending write waits");
  driver.access(reg::cap_tx(7), false, 0, 0, &waits);
  check(waits == 2, "capture read waits");
  driver.access(reg::kStatus, false, 0, 0, &waits);
  check(waits == 0, "STATUS waits");
}

// A refused swap shows in STATUS and irq from cycle a + 2
KCF_DPD_MODEL_CASE(refused_swap_timing) {
  Driver driver(Config::small());
  check(!driver.write(reg::kIrqMask, reg::kIrqError), "mask");
  check(!driver.write(reg::branch(0), 1), "enable unwritten");
  driver.in.psel = true;
  driver.in.pwrite = true;
  driver.in.paddr = reg::kCmd;
  driver.in.pwdata = reg::kCmdSwap;
  driver.in.pstrb = 0xF;
  driver.clock();
  driver.in.penable = true;
  PortOut out = driver.clock();
  check(!out.pready && !out.irq, "cycle a");
  out = driver.clock();
  check(out.pready && out.pslverr && !out.irq, "cycle a + 1");
  driver.in.psel = false;
  driver.in.penable = false;
  out = driver.clock();
  check(out.irq, "irq in cycle a + 2");
  check(driver.model.registers().swap_refused(), "refused");
}

KCF_DPD_MODEL_CASE(stats_clear_wins) {
  Driver driver(Config::small());
  check(!driver.write(reg::kCtrl, 0), "bypass off");
  for (int k = 0; k < kEntries; ++k) {
    driver.write(reg::table_i(0, k), 0x1FFFF);
    driver.write(reg::table_q(0, k), 0);
  }
  check(!driver.write(reg::branch(0), 1), "enable");
  check(!driver.write(reg::kCmd, reg::kCmdSwap), "swap");
  driver.queue.assign(200, Beat{Sample{30000, 0}});
  driver.run(60);
  const uint32_t before = driver.read(reg::kStatSaturated);
  check(before > 0, "counting");
  // Clear in a cycle with a saturated beat into the output slice
  driver.in.psel = true;
  driver.in.pwrite = true;
  driver.in.paddr = reg::kCmd;
  driver.in.pwdata = reg::kCmdStatsClear;
  driver.in.pstrb = 0xF;
  driver.step_streams();
  driver.in.penable = true;
  check(driver.model.step_now(), "step in cycle a");
  driver.step_streams();
  driver.in.psel = false;
  driver.in.penable = false;
  check(driver.model.registers().stat_saturated() == 0, "event of cycle a lost");
}

// =============================================================================
// Banks and swaps
// =============================================================================

KCF_DPD_MODEL_CASE(refused_swap) {
  for (const Config& config : kBuilds) {
    Driver driver(config);
    // No branch enabled: the empty shadow bank swaps
    check(!driver.write(reg::kCmd, reg::kCmdSwap), "empty swap");
    check(driver.read(reg::kStatus) == (reg::kStatusActiveBank | reg::kStatusSwapPending),
          "pending with bank 1");
    check(driver.write(reg::kCmd, reg::kCmdSwap), "swap while pending");
    check(driver.write(reg::branch(0), 1), "setting write while pending");
    check(driver.write(reg::table_i(0, 0), 1), "table write while pending");
    bool error = true;
    driver.read(reg::table_i(0, 0), &error);
    check(!error, "shadow read while pending");

    // Thirteen steps end the pending state
    driver.queue.assign(13, Beat{});
    driver.run(12);
    check(driver.model.swap_pending(), "pending before the 13th step");
    driver.run(20);
    check(driver.read(reg::kStatus) == reg::kStatusActiveBank, "pending over");
    check(driver.read(reg::kStatSwaps) == 1, "one swap counted");

    // Bank 0 is the shadow now; an enabled branch with one entry unwritten
    Table table = constant_table(65536, 0);
    program(driver, 2, table, BranchSetting{true, 0, 0});
    check(!driver.write(reg::table_q(2, 40), 7), "rewrite");
    check(!driver.write(reg::branch(3), 1), "enable an unwritten branch");
    check(driver.write(reg::kCmd, reg::kCmdSwap), "refused swap");
    check(driver.read(reg::kStatus) == (reg::kStatusActiveBank | reg::kStatusSwapRefused),
          "refused status");
    check(driver.read(reg::kIrqStatus) == reg::kIrqError, "error interrupt");
    check(driver.read(reg::kStatSwaps) == 1, "refused swap not counted");

    // Only the Q component of branch 3 written: still refused
    for (int k = 0; k < kEntries; ++k) driver.write(reg::table_q(3, k), 0);
    check(driver.write(reg::kCmd, reg::kCmdSwap), "half written branch");
    for (int k = 0; k < kEntries; ++k) driver.write(reg::table_i(3, k), 0);
    check(!driver.write(reg::kCmd, reg::kCmdSwap), "complete swap");
    check(driver.read(reg::kStatus) == reg::kStatusSwapPending, "refused clears on swap");
  }
}

KCF_DPD_MODEL_CASE(written_bits_reset) {
  Driver driver(Config::small());
  program(driver, 0, constant_table(1, 2), BranchSetting{true, 0, 0});
  driver.model.assert_reset();
  driver.clock();
  driver.model.release_reset();
  driver.clock();
  driver.clock();
  check(driver.read(reg::table_i(0, 5)) == 1, "table kept through reset");
  check(!driver.write(reg::branch(0), 1), "enable");
  check(driver.write(reg::kCmd, reg::kCmdSwap), "written bits cleared by reset");
}

// =============================================================================
// Flow control and tags
// =============================================================================

KCF_DPD_MODEL_CASE(latency_stream) {
  std::mt19937_64 rng(kSeed + 3);
  for (const Config& config : kBuilds) {
    Driver driver(config);
    const std::vector<Beat> beats = random_beats(rng, 100);
    driver.queue = beats;
    driver.run(160);
    check(driver.outputs.size() == 100 - 24, "beats out before the flush");
    for (size_t j = 0; j < driver.outputs.size(); ++j) {
      check(driver.valid_cycles[j] == driver.accept_cycles[j] + 26, "N + 2 cycles");
      check(driver.outputs[j].index == j, "order");
      check(pack_beat(driver.outputs[j].data, config.lanes) == pack_beat(beats[j], config.lanes),
            "bypass after reset");
    }
    check(driver.accept_cycles.size() == 100, "one beat per cycle");
    check(driver.accept_cycles.back() - driver.accept_cycles.front() == 99, "no gaps");
  }
}

KCF_DPD_MODEL_CASE(backpressure_slices) {
  Driver driver(Config::large());
  driver.queue.assign(200, Beat{});
  driver.run(40);
  driver.sink_ready = false;
  driver.run(10);
  check(driver.model.output_slice_count() == 2, "output slice full");
  check(driver.model.input_slice_count() == 2, "input slice full");
  check(!driver.last.s_ready, "tready low");
  const uint64_t steps = driver.model.counters().steps;
  driver.run(10);
  check(driver.model.counters().steps == steps, "no step while the output is full");
  driver.sink_ready = true;
  driver.run(1);
  check(driver.model.counters().steps == steps, "no step in the cycle that frees a place");
  driver.run(1);
  check(driver.model.counters().steps == steps + 1, "step once a place is free");
}

KCF_DPD_MODEL_CASE(swap_tag_rule) {
  for (const Config& config : kBuilds) {
    Driver driver(config);
    check(!driver.write(reg::kCtrl, 0), "bypass off");
    program(driver, 0, constant_table(65536, 0), BranchSetting{true, 0, 0});
    driver.queue.assign(400, Beat{Sample{1000, 0}, Sample{1000, 0}});
    driver.run(50);

    // The swap acts at the edge of its first access cycle
    const uint64_t before = driver.model.counters().steps;
    driver.access(reg::kCmd, true, reg::kCmdSwap);
    check(driver.model.swap_pending(), "pending");
    int steps_after = 0;
    while (driver.model.swap_pending()) {
      const bool step = driver.model.step_now();
      driver.step_streams();
      if (step) ++steps_after;
    }
    check(driver.model.counters().steps - before >= 13, "steps counted");
    check(steps_after <= 13, "pending ends by the 13th step");
    driver.run(60);
    int bank0 = 0;
    int bank1 = 0;
    for (const OutputBeat& beat : driver.outputs) {
      if (beat.tags.bypass) continue;
      (beat.tags.bank ? bank1 : bank0)++;
      const int16_t want = beat.tags.bank ? 1000 : 0;
      check(beat.data[0].i == want, "output of the tagged bank");
    }
    check(bank0 > 0 && bank1 > 0, "both banks seen");
  }
}

// =============================================================================
// Statistics and interrupts
// =============================================================================

KCF_DPD_MODEL_CASE(statistics_irq) {
  Driver driver(Config::small());
  check(!driver.write(reg::kCtrl, 0), "bypass off");
  program(driver, 0, constant_table(131071, 0), BranchSetting{true, 0, 0});
  check(!driver.write(reg::kCmd, reg::kCmdSwap), "swap");
  driver.queue.assign(60, Beat{Sample{30000, 0}});
  driver.run(100);
  const uint32_t saturated = driver.read(reg::kStatSaturated);
  uint32_t want = 0;
  for (const OutputBeat& beat : driver.outputs) want += beat.saturated[0] ? 1 : 0;
  check(saturated >= want && saturated > 0, "saturated samples counted");
  check(!driver.write(reg::kCmd, reg::kCmdStatsClear), "clear");
  check(driver.read(reg::kStatSaturated) == 0 && driver.read(reg::kStatSwaps) == 0, "cleared");

  // Mask, level, clear
  for (int k = 0; k < kEntries; ++k) driver.write(reg::table_i(1, k), 0);
  check(!driver.write(reg::branch(1), 1), "enable");
  check(driver.write(reg::kCmd, reg::kCmdSwap), "refused");
  driver.clock();
  check(!driver.last.irq, "masked");
  check(!driver.write(reg::kIrqMask, 0xFFFFFFFF), "mask");
  check(driver.read(reg::kIrqMask) == 7, "mask bits");
  driver.clock();
  check(driver.last.irq, "irq high");
  check(!driver.write(reg::kIrqClear, reg::kIrqCaptureDone), "clear other");
  driver.clock();
  check(driver.last.irq, "irq still high");
  check(!driver.write(reg::kIrqClear, reg::kIrqError), "clear error");
  driver.clock();
  check(!driver.last.irq && driver.read(reg::kIrqStatus) == 0, "irq low");
}

KCF_DPD_MODEL_CASE(reset_outputs) {
  Model model(Config::large());
  PortIn in;
  in.s_valid = true;
  in.m_ready = true;
  in.psel = true;
  in.penable = true;
  model.assert_reset();
  PortOut out = model.clock(in);
  check(!out.s_ready && !out.m_valid && !out.pready && !out.orx_ready, "low in reset");
  model.release_reset();
  out = model.clock(in);
  check(!out.s_ready && !out.pready, "low at the first edge");
  out = model.clock(in);
  check(!out.s_ready && !out.pready, "low at the second edge");
  out = model.clock(in);
  check(out.s_ready && out.orx_ready, "open after two edges");
  check(!out.pready, "first open cycle is the setup of a waiting transfer");
  in.paddr = reg::kId;
  out = model.clock(in);
  check(out.pready && out.prdata == reg::kIdValue, "access after the first open cycle");
}

// =============================================================================
// Main
// =============================================================================

int main() {
  std::vector<kcf_dpd_test::Case>& cases = kcf_dpd_test::registry();
  std::sort(cases.begin(), cases.end(), [](const auto& a, const auto& b) {
    return std::strcmp(a.name, b.name) < 0;
  });
  int passed = 0;
  int failed = 0;
  for (const kcf_dpd_test::Case& entry : cases) {
    kcf_dpd_test::current_case = entry.name;
    kcf_dpd_test::case_failed = false;
    try {
      entry.body();
    } catch (const std::exception& error) {
      check(false, std::string("exception: ") + error.what());
    }
    std::printf("%s %s\n", kcf_dpd_test::case_failed ? "FAIL" : "PASS", entry.name);
    (kcf_dpd_test::case_failed ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
