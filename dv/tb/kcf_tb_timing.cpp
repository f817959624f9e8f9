// =============================================================================
// kcf_tb_timing.cpp
// Build timing under register traffic, and latency
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>

#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

// A read whose setup cycle is the given cycle
uint32_t read_at(Bench& bench, uint32_t addr, uint64_t setup) {
  if (bench.cycle() + 1 > setup) {
    bench.fail("read of " + hex(addr, 3) + " planned for a setup cycle already past");
  }
  bench.run(setup - 1 - bench.cycle());
  return bench.read(addr);
}

void expect_bits(Bench& bench, uint32_t value, uint32_t mask, uint32_t want,
                 const std::string& what) {
  if ((value & mask) != want) {
    bench.fail(what + ": read " + hex(value) + ", expected " + hex(want) + " in bits " + hex(mask));
  }
}

}  // namespace

// =============================================================================
// proto_reads
// =============================================================================

// Two builds, each with PROTO_DATA read back to back through its pass. The
// first build checks the cycle before each edge of the build timing table and
// the second the cycle of the edge itself, so that together they pin every
// edge to the cycle the specification gives.
void test_proto_reads(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, -100e6), one_carrier(bench, 60, 150e6),
                    one_carrier(bench, 20, 40e6)};
  setup.threshold_db = 6.5;
  Scenario scenario(context, setup);
  scenario.configure();
  Setup second = setup;
  second.carriers.pop_back();
  second.carriers[0].offset_hz *= 0.5;
  Setup third = setup;
  third.carriers[1].offset_hz = -third.carriers[1].offset_hz;

  Traffic traffic;
  traffic.gap = 0.2;
  traffic.stall = 0.005;
  traffic.stall_max = 30;
  bench.set_traffic(traffic);
  const uint64_t length = 9000;
  for (int w = 0; w < 4; ++w) scenario.queue_window(length);

  const uint64_t normalize = normalize_cycles(config);
  const uint32_t slot = static_cast<uint32_t>(scenario.slot_of(100));
  std::map<uint64_t, int> waits;
  int pass_reads = 0;
  uint64_t idle_wait = ~0ull;
  uint64_t pass_wait = 0;

  auto build = [&](const Setup& table, bool edge_cycle) {
    const uint64_t early = edge_cycle ? 0 : 1;
    scenario.program(table);
    bench.write(reg::kProtoAddr, (slot << reg::kSlotShift) | 100);
    const uint32_t weight_before = bench.read(reg::car_weight(0));
    scenario.commit();
    const uint64_t a = bench.cycle();
    const uint64_t carriers = table.carriers.size();
    const uint64_t pass_first = a + 2 + normalize;
    const uint64_t ready = a + 11 + normalize + 510 * carriers;

    // STATUS.BUILDING from a + 2
    expect_bits(bench, read_at(bench, reg::kStatus, a + 2 - early), reg::kBuilding,
                edge_cycle ? reg::kBuilding : 0, "STATUS.BUILDING around a + 2");
    expect_bits(bench, bench.read(reg::kStatus), reg::kBuilding, reg::kBuilding,
                "STATUS.BUILDING after a + 2");

    // Prototype reads through the normalization and the new weights at a + 1 + C_N
    while (bench.cycle() + 8 < a + 1 + normalize) {
      const uint64_t start = bench.cycle();
      bench.read(reg::kProtoData);
      idle_wait = std::min(idle_wait, bench.cycle() - start - 2);
    }
    const uint32_t weight = read_at(bench, reg::car_weight(0), a + 1 + normalize - early);
    if ((weight == weight_before) == edge_cycle) {
      bench.fail("CAR_WEIGHT[0] " + hex(weight) + (edge_cycle ? " not yet" : " already") +
                 " changed from " + hex(weight_before) + " at the cycle of the timing table");
    }

    // Back to back through the pass
    while (bench.cycle() + 10 < ready) {
      const uint64_t start = bench.cycle();
      bench.read(reg::kProtoData);
      const uint64_t wait = bench.cycle() - start - 2;
      ++waits[wait];
      if (start + 1 >= pass_first) {
        ++pass_reads;
        pass_wait = std::max(pass_wait, wait);
      }
    }

    // STATUS.PULSE_READY from a + 11 + C_N + 510 N, as BUILDING clears
    const uint32_t before = read_at(bench, reg::kStatus, ready - 1 - (edge_cycle ? 1 : 0));
    expect_bits(bench, before, reg::kBuilding | reg::kPulseReady, reg::kBuilding,
                "STATUS before the pulse is ready");
    const uint32_t after = bench.read(reg::kStatus);
    expect_bits(bench, after, reg::kBuilding | reg::kPulseReady, reg::kPulseReady,
                edge_cycle ? "STATUS in the cycle the pulse is ready"
                           : "STATUS after the pulse is ready");
    bench.check_pulse_center();

    char text[160];
    std::snprintf(text, sizeof text,
                  "commit at cycle %llu with %llu carriers, pulse ready at %llu as specified",
                  static_cast<unsigned long long>(a), static_cast<unsigned long long>(carriers),
                  static_cast<unsigned long long>(ready));
    bench.note(text);
  };

  run_until_accepted(scenario, 2000);
  build(second, false);
  run_until_accepted(scenario, length + 5000);
  build(third, true);
  scenario.run_windows();
  scenario.finish();

  std::string histogram;
  for (const auto& [wait, count] : waits) {
    histogram += " " + std::to_string(count) + " with " + std::to_string(wait);
  }
  bench.note(std::to_string(pass_reads) + " PROTO_DATA reads during the passes; wait cycles:" +
             histogram);
  require(bench, pass_reads > 400, "prototype reads during the passes");

  // A pass leaves the port idle every other cycle, so a read waits at most
  // one cycle longer than with the port idle
  if (pass_wait > idle_wait + 1) {
    bench.fail("PROTO_DATA read waited " + std::to_string(pass_wait) + " cycles in a pass and " +
               std::to_string(idle_wait) + " with the port idle");
  }
}

// =============================================================================
// swap_near_pass
// =============================================================================

namespace {

// Rows of the table of the Bank holds section
struct BankSteps {
  int64_t spacing;  // steps between iterations
  int64_t assign;   // assignment of a generator to a peak of beat 0
  int64_t hold;     // last step of that peak's bank hold
};

BankSteps bank_steps(const kcf::Config& config) {
  if (config.lanes == 2) return BankSteps{160, 43, 222};
  return BankSteps{239, 59, 364};
}

// Last step in which a window's beats or peaks hold its bank
int64_t last_held_step(const kcf::Config& config, const std::vector<kcf::StartEvent>& starts,
                       uint64_t window, int64_t end_beat, bool* by_peak) {
  const BankSteps steps = bank_steps(config);
  int64_t last = end_beat - 1 + steps.spacing * (config.iterations - 1) + steps.assign;
  *by_peak = false;
  for (const kcf::StartEvent& start : starts) {
    if (start.window != window) continue;
    const int64_t end = start.beat + steps.spacing * start.iteration + steps.hold;
    if (end > last) {
      last = end;
      *by_peak = true;
    }
  }
  return last;
}

class PassRun {
 public:
  PassRun(Scenario& scenario, const std::vector<Setup>& tables)
      : scenario_(scenario), bench_(scenario.bench()), tables_(tables) {}

  // Input gaps between the placed cycles, with the sink always ready so that
  // the step of a beat is the cycle after its acceptance
  void flowing() {
    Traffic traffic;
    traffic.gap = 0.15;
    bench_.set_traffic(traffic);
  }

  void dry() {
    while (bench_.input_pending() > 0) bench_.step();
  }

  // A window of `beats` whose marker is accepted as soon as possible
  void window(uint64_t beats) {
    flowing();
    scenario_.skip_next_report();
    scenario_.queue_window(beats);
  }

  // Commit of the next table with the input stopped. Returns its access cycle.
  uint64_t commit() {
    scenario_.program(tables_[next_table_++ % tables_.size()]);
    scenario_.commit();
    return bench_.cycle();
  }

  // Window start in cycle ready + offset, where ready is the cycle that the
  // pulse of a commit in access cycle a is ready
  void place_start(uint64_t a, int offset) {
    const kcf::Config& config = bench_.config();
    const uint64_t carriers = tables_[(next_table_ - 1) % tables_.size()].carriers.size();
    const uint64_t ready = a + 11 + normalize_cycles(config) + 510 * carriers;
    const uint64_t start = ready + offset;
    require(bench_, start > bench_.cycle() + 2, "input stopped before the placed start");
    bench_.run(start - 2 - bench_.cycle());
    bench_.set_traffic(Traffic{});
    scenario_.skip_next_report();
    const size_t marker = bench_.accepted();
    scenario_.queue_window(kFirstBeats);
    bench_.step();
    require(bench_, bench_.accept_cycles().size() > marker &&
                        bench_.accept_cycles()[marker] + 1 == start,
            "window start in cycle " + std::to_string(start));
    dry();

    const kcf::WindowRecord& record = bench_.model().windows().back();
    const kcf::WindowRecord& before = bench_.model().windows().at(record.window - 1);
    const bool taken = offset >= 0;
    if (record.overrun == taken || record.committed != taken ||
        (record.bank == before.bank) == taken) {
      bench_.fail("window start " + std::to_string(offset) + " cycles from the ready pulse: " +
                  (record.overrun ? "overrun" : "no overrun") + ", bank " +
                  std::to_string(record.bank) + " after " + std::to_string(before.bank));
    }
    const uint32_t flags = bench_.read(reg::kFlags);
    if (((flags & reg::kFlagOverrun) != 0) == taken) {
      bench_.fail("FLAGS.OVERRUN " + hex(flags) + " after a start " + std::to_string(offset) +
                  " cycles from the ready pulse");
    }
    bench_.write(reg::kFlags, reg::kFlagOverrun);
    bench_.note("window start " + std::to_string(offset) + " cycles from the ready pulse " +
                (taken ? "takes it" : "overruns"));
  }

  // A commit just after a swap, with the input stopped while the old bank is
  // still held. STATUS is read with its setup cycle offset from the cycle in
  // which the pulse is ready.
  void waiting_pass(int offset) {
    const kcf::Config& config = bench_.config();
    dry();
    const std::vector<kcf::WindowRecord>& windows = bench_.model().windows();
    const kcf::WindowRecord current = windows.back();
    const kcf::WindowRecord previous = windows.at(current.window - 1);
    require(bench_, current.bank_valid && previous.bank_valid && current.bank != previous.bank,
            "swap before the waiting pass");
    const uint64_t a = commit();
    const uint64_t carriers = tables_[(next_table_ - 1) % tables_.size()].carriers.size();
    const uint64_t w = a + 1 + normalize_cycles(config);
    bench_.run(w + 600 - bench_.cycle());
    const uint32_t waiting = bench_.read(reg::kStatus);
    if ((waiting & (reg::kBuilding | reg::kPulseReady)) != reg::kBuilding) {
      bench_.fail("STATUS " + hex(waiting) + " while the pass waits for its bank");
    }

    // Input again, until every peak of the old window has been decided in the
    // last iteration and its last held step has passed
    flowing();
    const uint64_t resumed = static_cast<uint64_t>(current.first_beat) + kHeldBeats;
    scenario_.queue_beats(resumed - scenario_.queued_beats());
    dry();
    bool by_peak = false;
    const int64_t held = last_held_step(config, bench_.model().starts(), previous.window,
                                        current.first_beat, &by_peak);
    require(bench_, static_cast<uint64_t>(held) + 8 < resumed, "last held step inside the input");

    // The step of the last held beat is the cycle after its acceptance, and the
    // bank is free from the second cycle after that step
    const uint64_t free = bench_.accept_cycles().at(static_cast<size_t>(held)) + 3;
    require(bench_, free > w, "pass waiting for its bank");
    const uint64_t first = free + 1;
    first_cycle_ = first;
    const uint64_t ready = first + 510 * carriers + 9;

    char text[200];
    std::snprintf(text, sizeof text,
                  "pass waited %llu cycles for the bank held by %s to step %lld, first cycle %llu, "
                  "STATUS read %d cycles from ready",
                  static_cast<unsigned long long>(free - w), by_peak ? "a peak" : "the last beat",
                  static_cast<long long>(held), static_cast<unsigned long long>(first), offset);
    bench_.note(text);

    const uint32_t status = read_at(bench_, reg::kStatus, ready + offset);
    const uint32_t want = offset < 0 ? reg::kBuilding : reg::kPulseReady;
    expect_bits(bench_, status, reg::kBuilding | reg::kPulseReady, want,
                "STATUS " + std::to_string(offset) + " cycles from the ready pulse of a waiting pass");
    bench_.check_pulse_center();
  }

  // Beats of a window queued after its first ones
  void rest_of_window() {
    flowing();
    const uint64_t since = scenario_.queued_beats() - scenario_.marker_beats().back();
    scenario_.queue_beats(kWindowBeats + 64 - since);
    dry();
  }

  uint64_t first_cycle() const { return first_cycle_; }

  static constexpr uint64_t kFirstBeats = 96;
  static constexpr uint64_t kHeldBeats = 700;  // beyond the last held step in both builds

 private:
  Scenario& scenario_;
  Bench& bench_;
  std::vector<Setup> tables_;
  size_t next_table_ = 0;
  uint64_t first_cycle_ = 0;
};

}  // namespace

// Window starts in the cycle before, in and after the one in which a
// committed pulse is ready, each followed by a pass that waits for the bank
// of the window before the swap, with STATUS read before, in and after its
// ready cycle. The next window uses the pulse of the waiting pass.
void test_swap_near_pass(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  Setup setup;
  setup.carriers = {one_carrier(bench, 60, -120e6), one_carrier(bench, 40, 170e6)};
  setup.threshold_db = 6.0;
  Setup moved = setup;
  moved.carriers[0].offset_hz = -setup.carriers[0].offset_hz;
  Setup wide = setup;
  wide.carriers.push_back(one_carrier(bench, 20, 20e6));
  Scenario scenario(context, setup);
  scenario.configure();
  PassRun run(scenario, {moved, wide, setup});
  run.window(kWindowBeats + 64);
  run.dry();

  // Placed start, then a waiting pass whose pulse the next window takes
  const int placed[] = {0, 1, -1};
  const int read[] = {-1, 0, 1};
  for (int round = 0; round < 3; ++round) {
    run.place_start(run.commit(), placed[round]);
    if (placed[round] < 0) {
      run.rest_of_window();
      run.window(PassRun::kFirstBeats);
    }
    run.waiting_pass(read[round]);
    run.rest_of_window();
    run.window(round < 2 ? kWindowBeats + 64 : 2000);
    run.dry();

    const kcf::WindowRecord& record = bench.model().windows().back();
    const kcf::WindowRecord& before = bench.model().windows().at(record.window - 1);
    require(bench, record.committed && record.bank_valid && record.bank != before.bank,
            "window on the pulse of the waiting pass");
    const uint64_t modelled = bench.model().builds().back().start_cycle;
    if (modelled != run.first_cycle()) {
      bench.fail("model starts the waiting pass in cycle " + std::to_string(modelled) +
                 ", the bank holds give " + std::to_string(run.first_cycle()));
    }
  }
  scenario.finish();
  require(bench, count_outcome(bench, 0, kcf::PeakOutcome::Started) > 0, "no peak started");
}

// =============================================================================
// latency_all
// =============================================================================

namespace {

class LatencyRun {
 public:
  explicit LatencyRun(Scenario& scenario) : scenario_(scenario), bench_(scenario.bench()) {}

  // Input under the given traffic, until the queue runs dry
  void stream(uint64_t beats, const Traffic& traffic) {
    bench_.set_traffic(traffic);
    scenario_.queue_beats(beats);
    dry();
  }

  // Enough beats since the last marker that the next marker starts a window
  void fill_window(uint64_t before_marker, const Traffic& traffic) {
    const uint64_t since = scenario_.queued_beats() - scenario_.marker_beats().back();
    if (since + before_marker < kWindowBeats + 16) {
      stream(kWindowBeats + 16 - since - before_marker, traffic);
    }
  }

  // Clean flow over span input beats, with a window starting marker_at beats
  // in when marker_at is not negative. The span starts after the input has
  // run dry, or without a gap 16 beats after a stall ends.
  void clean(uint64_t span, int64_t marker_at, const std::string& what, bool drain = true) {
    if (drain) dry();
    bench_.set_traffic(Traffic{});
    bench_.end_stall();
    const uint64_t first = bench_.accepted() + (drain ? 0 : 16);
    const uint64_t have = bench_.accepted() + bench_.input_pending();
    const uint64_t need = first + span + 8;
    const uint64_t queued = need > have ? need - have : 0;
    if (marker_at >= 0) {
      if (queued <= static_cast<uint64_t>(marker_at)) bench_.fail("marker beyond the clean span");
      scenario_.queue_beats(static_cast<uint64_t>(marker_at));
      scenario_.queue_window(queued - static_cast<uint64_t>(marker_at));
    } else {
      scenario_.queue_beats(queued);
    }
    run_until_accepted(scenario_, first + span + 4);
    const uint64_t latency = bench_.latency();
    const uint64_t from = first >= latency ? first - latency : 0;
    check_exact_latency(bench_, from, first + span - latency);
    bench_.note("  after " + what);
    ++checks_;
  }

  // Input taken, random stall ended and every output that can leave gone, so
  // that both slices are empty
  void dry() {
    while (bench_.input_pending() > 0) bench_.step();
    bench_.set_traffic(Traffic{});
    bench_.end_stall();
    const uint64_t latency = bench_.latency();
    while (bench_.delivered() + latency < bench_.accepted()) bench_.step();
    bench_.run(20);
  }

  int checks() const { return checks_; }

 private:
  Scenario& scenario_;
  Bench& bench_;
  int checks_ = 0;
};

// STATUS is first polled well after a build, because proto_reads checks the
// build timing and this test is about latency
void wait_built(Scenario& scenario, size_t carriers) {
  Bench& bench = scenario.bench();
  bench.run(normalize_cycles(bench.config()) + 510 * carriers + 2000);
  scenario.wait_pulse_ready(60000);
}

}  // namespace

void test_latency_all(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  if (bench.read(reg::kLatency) != static_cast<uint32_t>(bench.latency())) {
    bench.fail("LATENCY register differs from the builds table");
  }
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 100e6), one_carrier(bench, 40, -150e6)};
  setup.threshold_db = 6.5;
  Scenario scenario(context, setup);
  scenario.configure();
  LatencyRun run(scenario);
  const uint64_t span = 1500;

  Traffic gaps;
  gaps.gap = 0.3;
  gaps.stall = 0.01;
  gaps.stall_max = 20;
  Traffic rough;
  rough.gap = 0.2;
  rough.stall = 0.004;
  rough.stall_max = 400;

  // From reset, with the first window
  run.clean(span + bench.latency(), 0, "reset");

  // Input gaps, then backpressure for twelve pulse lengths
  run.stream(3000, gaps);
  run.clean(span, -1, "input gaps");
  scenario.queue_beats(1000);
  bench.hold_output(12 * config.pulse_beats * 4);
  run.clean(span, -1, "long backpressure", false);

  // Guard and threshold change, taking effect inside a clean span
  Setup changed = setup;
  changed.guard = 48;
  changed.threshold_db = 7.5;
  scenario.program(changed);
  scenario.commit();
  wait_built(scenario, changed.carriers.size());
  run.fill_window(700, gaps);
  run.clean(span, 700, "guard and threshold change");

  // Carrier table swap
  Setup swapped = changed;
  swapped.carriers[0].offset_hz = -swapped.carriers[0].offset_hz;
  swapped.carriers.push_back(one_carrier(bench, 20, 300e6));
  scenario.program(swapped);
  scenario.commit();
  wait_built(scenario, swapped.carriers.size());
  run.fill_window(700, rough);
  run.clean(span, 700, "table swap");

  // Overrun: a window starts while a build over every carrier runs
  run.fill_window(300, gaps);
  Setup wide = swapped;
  wide.carriers.clear();
  for (int k = 0; k < config.carriers; ++k) {
    wide.carriers.push_back(one_carrier(bench, 20, -400e6 + 100e6 * k));
  }
  scenario.program(wide);
  if (bench.read(reg::kFlags) & reg::kFlagOverrun) {
    bench.fail("FLAGS.OVERRUN set before the overrun");
  }
  scenario.commit();
  run.clean(span, 300, "window start during a build");
  if ((bench.read(reg::kFlags) & reg::kFlagOverrun) == 0) {
    bench.fail("FLAGS.OVERRUN not set by a window start during a build");
  }
  bench.write(reg::kFlags, reg::kFlagOverrun);
  wait_built(scenario, wide.carriers.size());
  run.fill_window(700, rough);
  run.clean(span, 700, "the restarted build taken");

  // Long random stalls and gaps
  run.stream(6000, rough);
  run.clean(span, -1, "random stalls");
  scenario.finish();

  // Reset in the middle of traffic
  bench.set_traffic(gaps);
  scenario.queue_beats(3000);
  run_until_accepted(scenario, bench.accepted() + 1500);
  bench.reset(3);
  Scenario after(context, setup);
  LatencyRun restart(after);
  restart.clean(span + bench.latency(), 0, "reset in mid-traffic");
  after.finish();
  if (bench.read(reg::kLatency) != static_cast<uint32_t>(bench.latency())) {
    bench.fail("LATENCY register changed");
  }
  require(bench, run.checks() + restart.checks() == 9, "every latency span checked");
}

}  // namespace kcf_tb
