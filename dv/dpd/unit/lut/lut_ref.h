// =============================================================================
// lut_ref.h
// Cycle reference of the gain tables, bank swap and interpolation
// =============================================================================

#ifndef LUT_REF_H
#define LUT_REF_H

#include <array>
#include <cstdint>

namespace lut_ref {

static const int ENTRIES = 65;
static const int LAST = ENTRIES - 1;
static const int COEF_W = 18;
static const int FRAC_W = 10;
static const int PEND_STEPS = 13;

enum Op { OP_TABLE_WRITE = 0, OP_TABLE_READ = 1, OP_SETTING_WRITE = 2, OP_SETTING_READ = 3, OP_SWAP = 4 };

inline int sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  value &= (sign << 1) - 1;
  return int(value ^ sign) - int(sign);
}

inline int64_t floor_div(int64_t value, int64_t divisor) {
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

// F = F_i + floor((f d + 512) / 1024)
inline int interpolate(int low, int high, int frac) {
  const int64_t d = int64_t(high) - low;
  return int(low + floor_div(int64_t(frac) * d + 512, 1024));
}

struct Request {
  bool valid = false;
  int op = 0;
  int branch = 0;
  int entry = 0;
  int comp = 0;
  uint32_t wdata = 0;
};

struct Setting {
  int enable = 0;
  int data_delay = 0;
  int env_delay = 0;

  bool operator==(const Setting &other) const {
    return enable == other.enable && data_delay == other.data_delay && env_delay == other.env_delay;
  }
};

template <int LANES, int BRANCHES>
class Model {
 public:
  struct Position {
    int index = 0;
    int frac = 0;
  };

  using Positions = std::array<std::array<Position, LANES>, BRANCHES>;

  struct Stage {
    int bank = 0;
    int bypass = 0;
    std::array<Setting, BRANCHES> settings{};
    std::array<std::array<std::array<int, 2>, LANES>, BRANCHES> gain{};
    std::array<std::array<bool, LANES>, BRANCHES> known{};
  };

  struct Response {
    bool valid = false;
    bool refused = false;
    bool data_known = false;
    uint32_t rdata = 0;
  };

  struct Counts {
    long swaps = 0;
    long refused_pending = 0;
    long refused_unwritten = 0;
    long writes_refused = 0;
    long reads = 0;
    long extreme_diffs = 0;
    long rounding_ties = 0;
  };

  Model() { reset(); }

  // Tables and their known flags are data, and survive a reset
  void reset() {
    for (auto &bank : written_)
      for (auto &branch : bank)
        for (auto &entry : branch) entry = {false, false};
    for (auto &bank : settings_)
      for (auto &setting : bank) setting = Setting{};
    active_ = 0;
    pending_ = false;
    count_ = 0;
    tap_ = Stage{};
    tap_positions_ = Positions{};
    for (auto &stage : stages_) {
      stage = Stage{};
      for (auto &branch : stage.known) branch.fill(true);
    }
    response_ = Response{};
    swap_done_ = false;
  }

  // One clock edge. The pipeline reads the state before the edge, the
  // request changes it afterwards.
  void clock(bool step, const Request &request, int bypass, const Positions &positions) {
    const int shadow = 1 - active_;

    if (step) {
      stages_[3] = stages_[2];
      stages_[3].settings = settings_[stages_[2].bank];
      stages_[2] = stages_[1];
      stages_[1] = stages_[0];
      stages_[0] = read(tap_, tap_positions_);
      tap_ = Stage{};
      tap_.bank = active_;
      tap_.bypass = bypass;
      tap_positions_ = positions;
    }

    Response response;
    bool swap_now = false;
    if (request.valid) {
      response.valid = true;
      const bool write_op = request.op == OP_TABLE_WRITE || request.op == OP_SETTING_WRITE;
      if (pending_ && (write_op || request.op == OP_SWAP)) {
        response.refused = true;
        if (write_op) counts_.writes_refused++;
        if (request.op == OP_SWAP) counts_.refused_pending++;
      } else if (request.op == OP_TABLE_WRITE) {
        table_[shadow][request.branch][request.entry][request.comp] =
            sign_extend(request.wdata, COEF_W);
        known_[shadow][request.branch][request.entry][request.comp] = true;
        written_[shadow][request.branch][request.entry][request.comp] = true;
      } else if (request.op == OP_SETTING_WRITE) {
        Setting &setting = settings_[shadow][request.branch];
        setting.enable = request.wdata & 1;
        setting.data_delay = (request.wdata >> 4) & 7;
        setting.env_delay = (request.wdata >> 8) & 7;
      } else if (request.op == OP_TABLE_READ) {
        response.data_known = known_[shadow][request.branch][request.entry][request.comp];
        response.rdata = uint32_t(table_[shadow][request.branch][request.entry][request.comp]);
        counts_.reads++;
      } else if (request.op == OP_SETTING_READ) {
        const Setting &setting = settings_[shadow][request.branch];
        response.data_known = true;
        response.rdata = uint32_t(setting.enable | setting.data_delay << 4 | setting.env_delay << 8);
      } else if (request.op == OP_SWAP) {
        if (swap_blocked(shadow)) {
          response.refused = true;
          counts_.refused_unwritten++;
        } else {
          swap_now = true;
          counts_.swaps++;
        }
      }
    }

    if (swap_now) {
      active_ = shadow;
      pending_ = true;
      count_ = PEND_STEPS;
    } else if (pending_ && step) {
      count_--;
      pending_ = count_ != 0;
    }
    response_ = response;
    swap_done_ = swap_now;
  }

  bool swap_blocked(int bank) const {
    for (int branch = 0; branch < BRANCHES; branch++) {
      if (!settings_[bank][branch].enable) continue;
      for (int entry = 0; entry < ENTRIES; entry++) {
        if (!written_[bank][branch][entry][0] || !written_[bank][branch][entry][1]) return true;
      }
    }
    return false;
  }

  const Stage &output() const { return stages_[3]; }
  const Response &response() const { return response_; }
  bool swap_done() const { return swap_done_; }
  int active() const { return active_; }
  bool pending() const { return pending_; }
  int shadow() const { return 1 - active_; }
  const Setting &setting(int bank, int branch) const { return settings_[bank][branch]; }
  const Counts &counts() const { return counts_; }

 private:
  Stage read(const Stage &tap, const Positions &positions) {
    Stage stage = tap;
    for (int branch = 0; branch < BRANCHES; branch++) {
      for (int lane = 0; lane < LANES; lane++) {
        const int low = positions[branch][lane].index;
        const int high = low == LAST ? LAST : low + 1;
        const auto &table = table_[tap.bank][branch];
        const auto &known = known_[tap.bank][branch];
        stage.known[branch][lane] = known[low][0] && known[low][1] && known[high][0] && known[high][1];
        for (int comp = 0; comp < 2; comp++) {
          const int frac = positions[branch][lane].frac;
          const int64_t d = int64_t(table[high][comp]) - table[low][comp];
          stage.gain[branch][lane][comp] = interpolate(table[low][comp], table[high][comp], frac);
          if (!stage.known[branch][lane]) continue;
          if (d >= (1 << COEF_W) - 2 || d <= 2 - (1 << COEF_W)) counts_.extreme_diffs++;
          if (d != 0 && ((frac * d) % 1024 + 1024) % 1024 == 512) counts_.rounding_ties++;
        }
      }
    }
    return stage;
  }

  std::array<std::array<std::array<std::array<int, 2>, ENTRIES>, BRANCHES>, 2> table_{};
  std::array<std::array<std::array<std::array<bool, 2>, ENTRIES>, BRANCHES>, 2> known_{};
  std::array<std::array<std::array<std::array<bool, 2>, ENTRIES>, BRANCHES>, 2> written_{};
  std::array<std::array<Setting, BRANCHES>, 2> settings_{};
  int active_ = 0;
  bool pending_ = false;
  int count_ = 0;
  Stage tap_;
  Positions tap_positions_{};
  std::array<Stage, 4> stages_{};
  Response response_;
  bool swap_done_ = false;
  Counts counts_;
};

}  // namespace lut_ref

#endif
