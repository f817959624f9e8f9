// =============================================================================
// kcf_model.h
// Fixed-point and double-precision reference models
// =============================================================================

#ifndef KCF_MODEL_H
#define KCF_MODEL_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

namespace kcf {

// =============================================================================
// Build configuration
// =============================================================================

struct Config {
  int lanes;
  int carriers;
  int iterations;
  int generators;
  int pulse_beats;
  int slots;
  int latency;     // beats, input beat j leaves with output beat j
  int busy_beats;  // B, generator reuse distance in beats

  static Config large();
  static Config small();
  bool is_small() const { return lanes == 1; }
};

// =============================================================================
// Port-level values
// =============================================================================

struct Sample {
  int16_t i;
  int16_t q;
};

inline uint32_t pack_sample(Sample sample) {
  return static_cast<uint16_t>(sample.i) |
         (static_cast<uint32_t>(static_cast<uint16_t>(sample.q)) << 16);
}

inline Sample unpack_sample(uint32_t word) {
  return Sample{static_cast<int16_t>(word & 0xFFFF),
                static_cast<int16_t>(word >> 16)};
}

// Lane 0 sits in bits 31 to 0 of tdata, lane 1 in bits 63 to 32
struct OutputBeat {
  uint64_t index;  // input beat carried, counted from the first beat after reset
  uint64_t tdata;
  bool marker;
  std::array<Sample, 2> samples;
  std::array<std::complex<double>, 2> ideal;  // double model, LSB 2^-15, if enabled
};

struct ReadResult {
  uint32_t data;
  bool error;
  bool exact;          // false: timing leaves the value open
  uint32_t alternate;  // the other value the block may return when !exact
  uint32_t known;      // bits the specification determines (memory never written)
};

// =============================================================================
// Decision logs
// =============================================================================

enum class PeakOutcome {
  Ignored,   // window disabled or without a valid bank
  Merged,
  Started,   // accepted and given a generator
  Dropped,   // accepted, no generator free
};

struct PeakEvent {
  int iteration;
  int64_t m;        // detection index, m = 2n + phase for sample n
  int64_t beat;     // beat of sample floor(m / 2)
  uint64_t window;  // window sequence number, 0 before the first marker
  PeakOutcome outcome;
  int generator;    // -1 unless Started
  int bank;         // -1 unless Started
  bool guarded;     // a larger power 5 to G positions after it
  bool secondary;   // guarded, or within G after the last accepted primary peak
};

struct StartEvent {
  int iteration;
  int64_t m;
  int64_t beat;
  uint64_t window;
  int generator;
  int bank;
  int32_t c_i;  // LSB 2^-16, 19-bit signed
  int32_t c_q;
  uint32_t csq;  // |c|^2, LSB 2^-20
  std::array<int32_t, 3> d_i;  // d[m-1], d[m], d[m+1], detection LSB
  std::array<int32_t, 3> d_q;
  uint32_t target;  // threshold times the iteration's level, Q0.16
};

// One complex tap per phase and tap index, Q2.14
struct Pulse {
  std::array<std::array<Sample, 255>, 2> taps;  // [phase][tap]
};

struct CarrierEntry {
  bool enable;
  int slot;
  uint16_t budget;
  int32_t offset;
};

struct WindowRecord {
  uint64_t window;
  int64_t first_beat;     // -1 for window 0
  uint64_t start_cycle;   // acceptance cycle of the first beat
  bool enable;
  uint16_t threshold;
  int guard;
  bool bank_valid;
  int bank;
  bool committed;         // the window took effect from a commit
  bool overrun;
  std::vector<uint32_t> accepted;  // per iteration
  std::vector<uint32_t> merged;
  std::vector<uint32_t> dropped;
  uint32_t residual;
  uint64_t csq_sum;       // S, sum of |c|^2 over every start of the window
  bool published;
  uint64_t injected;      // D, sum of |x - y|^2 over the window's output beats
  uint64_t band_total;    // F, power of d over every bin of the window's blocks
  std::vector<uint64_t> band;      // F_k, the part in the bins of carrier k
  std::vector<bool> empty_band;    // carrier enabled with no bin centre in its band
  int blocks;             // blocks given to the window
};

// One weight update of the carrier-weight loop, or the placement of a commit
struct UpdateRecord {
  uint64_t measured_window;  // window whose S and report were used
  bool commit;               // normalization for a commit, not a measurement
  bool held;                 // weights held (missing report, D or F zero)
  uint32_t flags;            // FLAGS bits this update set
  std::vector<int16_t> evm;     // Q8.8 per carrier, CAR_EVM after the update
  std::vector<int16_t> logw;    // Q5.11 per carrier
  std::vector<uint32_t> weight; // Q1.17 per carrier
  uint64_t decide_cycle = 0;    // d of a window update
  uint64_t start_cycle = 0;     // u, or the commit request
  bool started = false;
  bool moved = false;           // log weights moved and a pass follows
  bool dropped = false;         // not started before the next window start
  bool abandoned = false;       // a commit request came before it finished
  uint64_t csq_sum = 0;         // S
  uint64_t length = 0;          // L in beats
  std::vector<uint32_t> power;  // report used
  std::vector<bool> measured;
  std::vector<int64_t> rho;     // LSB 2^-16, measured carriers only
  uint64_t injected = 0;        // D, LSB 2^-30
  uint64_t band_total = 0;      // F, LSB 2^-34
  std::vector<uint64_t> band;   // F_k
};

// One pulse build into a bank
struct BuildRecord {
  int bank;
  bool abandoned;
  bool commit;                  // built from a committed table
  uint64_t start_cycle;
  uint64_t complete_cycle;      // valid unless abandoned
  std::vector<CarrierEntry> table;
  std::vector<uint32_t> weight; // Q1.17 used for the build
  std::vector<uint32_t> energy; // SLOT_ENERGY of each carrier's slot
  Pulse pulse;
  Sample center;
};

// A decision that the specification leaves to timing, which a test avoids
struct TimingHazard {
  uint64_t cycle;
  std::string what;
};

// Inputs of a window estimate, for a study that replaces the estimate
struct EstimateQuery {
  int64_t first_beat;                // first output beat of the window
  int64_t end_beat;                  // first output beat of the next window
  uint64_t injected;                 // D, LSB 2^-30
  uint64_t length;                   // L in beats
  std::vector<uint32_t> power;       // report used
  std::vector<CarrierEntry> table;   // table of the window's bank
  std::vector<uint32_t> weight;      // Q1.17 weights of the window's bank
  uint64_t band_total;               // F and F_k of the model's own estimate
  std::vector<uint64_t> band;
  const std::vector<std::array<std::complex<double>, 2>>* difference;  // x - y per beat, LSB 2^-15
};

// EVM^2 per carrier, or empty to keep the model's own estimate
using EstimateHook = std::function<std::vector<double>(const EstimateQuery&)>;

// =============================================================================
// Fixed-point model
// =============================================================================

class ModelState;

class Model {
 public:
  explicit Model(const Config& config);
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  const Config& config() const;

  // Reset, called at the cycle of its release
  void reset(uint64_t cycle = 0);

  // Port events, in the order of their cycles. Cycles never decrease.
  bool apb_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t cycle);
  ReadResult apb_read(uint32_t addr, uint64_t cycle);
  void power_beat(int tid, uint32_t power, bool last, uint64_t cycle);
  void push_beat(uint64_t tdata, bool marker, uint64_t cycle);
  void push_beat(const Sample* samples, bool marker, uint64_t cycle);
  void advance(uint64_t cycle);

  // Optional: the cycle of each m_axis transfer. It bounds the pipeline step
  // of later input beats, which narrows the timing left open by stalls.
  void output_taken(uint64_t cycle);

  // Outputs in beat order, as soon as the model has enough look-ahead
  bool pop_output(OutputBeat& beat);
  uint64_t beats_pushed() const;
  uint64_t beats_output() const;

  // Double-precision model run from this model's decisions; off by default
  void enable_double(bool on);

  // Logs since reset. clear_logs() empties all but the windows, and reset()
  // empties all but the hazards.
  const std::vector<PeakEvent>& peaks() const;
  const std::vector<StartEvent>& starts() const;
  const std::vector<WindowRecord>& windows() const;
  const std::vector<UpdateRecord>& updates() const;
  const std::vector<BuildRecord>& builds() const;
  const std::vector<TimingHazard>& hazards() const;
  void clear_logs();

  // Current state
  const Pulse& bank_pulse(int bank) const;
  bool bank_valid(int bank) const;
  std::vector<uint32_t> weights() const;
  std::vector<int16_t> log_weights() const;

  // Hazards closer than this many cycles to a deciding event are logged
  void set_timing_margin(uint64_t cycles);

  // For studies only. Every window update takes its estimate from the hook,
  // which then drives the controller, and the model keeps x - y of every
  // output beat for it. A hook that returns nothing keeps the band estimate.
  void set_estimate_hook(EstimateHook hook);

 private:
  std::unique_ptr<ModelState> state_;
};

}  // namespace kcf

#endif

// =============================================================================
// Changes
// =============================================================================
// 1  First version of the interface.
// 2  ReadResult.known marks bits the specification leaves open (a prototype
//    word never written since power-up reads as unknown).
// 3  reset() keeps the hazard log, so a test can check it at its end.
// 4  output_taken() added. Register timing follows the build timing table
//    (an entry shows to reads from the cycle after it), window starts count
//    from the cycle the first beat enters the pipeline, and the default
//    timing margin is zero.
// 5  Register timing of the current specification: a window start shows to
//    reads from setup cycle t + 2, a publication from setup cycle s + 2 and
//    any other flag or status change between setup cycles e + 1 and e + 3. A
//    write acts on the register file of its access cycle, and a write of 1 to
//    CTRL.COMMIT while a commit is pending has no effect. The step bounds use
//    the output transfers.
// 6  Carrier weight loop: power reports, window measurement, estimates, the
//    controller, the placement of a commit with the new C_N and the pass that
//    follows every update that moves the weights. UpdateRecord gains fields
//    at its end, and prototype_energy() takes the in-band fraction.
// 7  A window start shows to reads from setup cycle t + 1 and a publication
//    from setup cycle s + 1, so a STATS_CLEAR in access cycle s meets the
//    publication. A commit or shadow write in the access cycle of the window
//    start that takes the commit still finds the commit pending.
// 8  The commit request follows the CTRL write in cycle a + 1, so the weights
//    of a commit show from cycle a + 1 + C_N and PULSE_READY from
//    a + 11 + C_N + 510 N with the bank free. An update that only writes its
//    estimates runs until they show. A commit request in the cycle of a
//    window start that takes a pulse is a hazard.
// 9  The estimate uses the injected energy D of the output beats and the
//    split sum Q of the bank record, copied at the window end. D is known
//    N + 7 cycles after a window start, and C_E and C_U are 20 cycles
//    longer. WindowRecord.injected and UpdateRecord.injected and split added.
// 10 PeakEvent.guarded, PeakEvent.secondary and StartEvent.target added.
//    The parabola excess is doubled, each iteration aims its correction at
//    DP_LEVEL times T, and iterations after the first start secondary peaks.
// 11 The first cycle of a pass that waits for its bank follows the bank holds
//    of the specification exactly, and a window start in the cycle in which
//    a pulse becomes ready takes it without a hazard.
// 12 set_estimate_hook() and EstimateQuery added for studies that replace the
//    window estimate. The band-energy recipes (fold, FFT, join, band edges and
//    sums) are in the numerics and are not yet used by the model.
// 13 The band estimate replaces the split. Every output beat's difference is
//    folded, transformed and summed per window into F and F_k, with the bands
//    of SLOT_WIDTH latched at the window start. The update is decided once D,
//    F and the report are known, with the cycle counts of the band path and
//    the new C_E and C_U. F = 0 gives QUIET_WINDOW, FLAGS bit 7 is
//    EMPTY_BAND, and SLOT_WIDTH is refused like SLOT_ENERGY. WindowRecord
//    gains band_total, band, empty_band and blocks; UpdateRecord.split gives
//    way to band_total and band.
