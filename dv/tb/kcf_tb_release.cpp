// =============================================================================
// kcf_tb_release.cpp
// Prototype slot release after a carrier moves
// =============================================================================

#include <string>
#include <vector>

#include "kcf_tb_tests.h"

namespace kcf_tb {

// =============================================================================
// proto_release
// =============================================================================

void test_proto_release(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();

  // Carrier 0 on the 40 MHz prototype, then moved to the 60 MHz one
  Setup setup;
  setup.carriers = {one_carrier(bench, 40, 100e6)};
  setup.threshold_db = 6.0;
  Scenario scenario(context, setup);
  Setup moved = setup;
  moved.carriers[0].bandwidth_mhz = 60;
  const int old_slot = scenario.slot_of(40);
  const int new_slot = scenario.slot_of(60);
  const Prototype& old_proto = scenario.prototypes().prototypes[old_slot];
  const Prototype& new_proto = scenario.prototypes().prototypes[new_slot];

  Setup empty = setup;
  empty.carriers.clear();

  scenario.configure();
  const uint64_t length = 9000;
  for (int w = 0; w < 5; ++w) scenario.queue_window(length);
  const std::vector<uint64_t>& markers = scenario.marker_beats();

  // Writes of unchanged values, so that only the response can differ
  auto data_write = [&](int slot, uint32_t word) {
    if (bench.write(reg::kProtoAddr, static_cast<uint32_t>(slot) << reg::kSlotShift)) {
      bench.fail("PROTO_ADDR write refused");
    }
    return !bench.write(reg::kProtoData, word);
  };
  auto energy_write = [&](int slot, uint32_t energy) {
    return !bench.write(reg::slot_energy(slot), energy);
  };
  auto refused_flag = [&]() {
    bench.run(4);
    return (bench.read(reg::kFlags) & reg::kFlagRefused) != 0;
  };
  auto clear_refused = [&]() {
    bench.write(reg::kFlags, reg::kFlagRefused);
    bench.run(4);
    if (refused_flag()) bench.fail("FLAGS.PROTO_REFUSED did not clear");
  };
  auto expect_slot_in_force = [&](int slot, const char* what) {
    const uint32_t config = bench.read(reg::act_config(0));
    if (config != (reg::kConfigEnable | (static_cast<uint32_t>(slot) << reg::kSlotShift))) {
      bench.fail(std::string(what) + ": ACT_CONFIG[0] reads " + hex(config));
    }
  };

  // First table in force
  scenario.run_to(markers[0] + 200);
  expect_slot_in_force(old_slot, "first table");
  clear_refused();
  if (data_write(old_slot, old_proto.words[0])) bench.fail("write to the slot in force accepted");
  if (!refused_flag()) bench.fail("refused write did not set FLAGS.PROTO_REFUSED");

  // Move, then both slots are in use until the window takes the new table
  scenario.run_to(markers[0] + 1000);
  scenario.program(moved);
  scenario.commit();
  bench.run(4);
  if ((bench.read(reg::kStatus) & reg::kBuilding) == 0) bench.fail("commit did not start a build");
  clear_refused();
  if (data_write(old_slot, old_proto.words[0])) {
    bench.fail("write to the slot of the table in force accepted during the build");
  }
  if (data_write(new_slot, new_proto.words[0])) {
    bench.fail("write to the slot of the build in progress accepted");
  }
  if (energy_write(old_slot, old_proto.energy)) bench.fail("energy write to a used slot accepted");

  // New table in force, old slot free
  scenario.run_to(markers[1] + 200);
  if (bench.read(reg::kCtrl) != 0) bench.fail("CTRL.COMMIT not cleared at the window start");
  expect_slot_in_force(new_slot, "moved table");
  clear_refused();
  if (!data_write(old_slot, old_proto.words[0])) bench.fail("write to the released slot refused");
  if (!energy_write(old_slot, old_proto.energy)) bench.fail("energy write to the released slot refused");
  if (refused_flag()) bench.fail("write to the released slot set FLAGS.PROTO_REFUSED");
  if (data_write(new_slot, new_proto.words[0])) bench.fail("write to the new slot in force accepted");
  if (energy_write(new_slot, new_proto.energy)) bench.fail("energy write to the new slot accepted");
  if (!refused_flag()) bench.fail("refused write did not set FLAGS.PROTO_REFUSED");

  // An empty table needs no build, so the last build's slot is released too
  scenario.run_to(markers[1] + 1000);
  scenario.program(empty);
  scenario.commit();
  clear_refused();
  if (data_write(new_slot, new_proto.words[0])) {
    bench.fail("write to the slot in force accepted while an empty commit waits");
  }
  if (!data_write(old_slot, old_proto.words[0])) {
    bench.fail("write to the released slot refused while an empty commit waits");
  }

  scenario.run_to(markers[2] + 200);
  if (bench.read(reg::kCtrl) != 0) bench.fail("CTRL.COMMIT not cleared at the window start");
  if (bench.read(reg::act_config(0)) & 1) bench.fail("carrier enabled after the empty commit");
  clear_refused();
  if (!data_write(new_slot, new_proto.words[0])) {
    bench.fail("write to the slot of the last build refused after the empty commit");
  }
  if (!energy_write(new_slot, new_proto.energy)) {
    bench.fail("energy write to the slot of the last build refused after the empty commit");
  }
  if (!data_write(old_slot, old_proto.words[0])) {
    bench.fail("write to the released slot refused after the empty commit");
  }
  if (refused_flag()) bench.fail("write to a released slot set FLAGS.PROTO_REFUSED");

  // Both slots stay free through later windows and weight updates
  scenario.run_to(markers[4] + 200);
  clear_refused();
  if (!data_write(old_slot, old_proto.words[0]) || !data_write(new_slot, new_proto.words[0])) {
    bench.fail("write to a released slot refused two windows later");
  }
  if (refused_flag()) bench.fail("late write to a released slot set FLAGS.PROTO_REFUSED");

  scenario.finish();
}

}  // namespace kcf_tb
