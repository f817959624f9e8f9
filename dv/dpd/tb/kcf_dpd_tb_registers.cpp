// =============================================================================
// kcf_dpd_tb_registers.cpp
// Register map, refused accesses, statistics and interrupt tests
// =============================================================================

#include "kcf_dpd_tb_actuator.h"

using namespace kcf_dpd_tb;

namespace {

struct Field {
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;  // writable bits
};

// Read-write registers of the map, with their reset values
const Field kReadWrite[] = {
    {reg::kCtrl,       0x00000001, 0x00000003},
    {reg::kIrqMask,    0x00000000, 0x00000007},
    {reg::kCapCtrl,    0x00000000, 0x00000003},
    {reg::kCapLevel,   0x0000FFFF, 0x0000FFFF},
    {reg::kCapDelay,   0x00000000, 0x003F03FF},
    {reg::kCapGainI,   0x00010000, 0x0003FFFF},
    {reg::kCapGainQ,   0x00000000, 0x0003FFFF},
    {reg::kAlignCtrl,  0x00000000, 0x00000001},
    {reg::kAlignFloor, 0x00001000, 0x0000FFFF},
};

const uint32_t kReadOnly[] = {
    reg::kId,            reg::kBuild,         reg::kLatency,       reg::kStatus,
    reg::kIrqStatus,     reg::kStatSaturated, reg::kStatCaptures,  reg::kStatAborts,
    reg::kStatSwaps,     reg::kAlignLag,      reg::kAlignGainI,    reg::kAlignGainQ,
    reg::kAlignMetric,
};

void expect_error(Bench& bench, bool error, const std::string& what) {
  expect(bench, error, what + " not refused");
}

void expect_ok(Bench& bench, bool error, const std::string& what) {
  expect(bench, !error, what + " refused");
}

}  // namespace

// =============================================================================
// Map
// =============================================================================

KCF_DPD_TEST(register_map, 201) {
  Bench& bench = context.bench;
  bench.reset();

  // Identification
  const uint32_t build = bench.lanes() == 2 ? 0x000070C2 : 0x00007081;
  expect(bench, bench.read(reg::kId) == reg::kIdValue, "ID");
  expect(bench, bench.read(reg::kBuild) == build, "BUILD");
  expect(bench, bench.read(reg::kLatency) == 24, "LATENCY");

  // Reset values, then every writable bit and the reserved bits
  for (const uint32_t addr : kReadOnly) bench.read(addr);
  for (const Field& field : kReadWrite) {
    expect(bench, bench.read(field.addr) == field.reset, "reset of " + hex(field.addr, 4));
    expect_ok(bench, bench.write(field.addr, 0xFFFFFFFF), "write of " + hex(field.addr, 4));
    expect(bench, bench.read(field.addr) == field.mask, "ones in " + hex(field.addr, 4));
    expect_ok(bench, bench.write(field.addr, 0), "write of " + hex(field.addr, 4));
    expect(bench, bench.read(field.addr) == 0, "zeros in " + hex(field.addr, 4));
  }
  expect_ok(bench, bench.write(reg::kAlignRange, 0x01FF0000 | 0x7FE), "ALIGN_RANGE");
  bench.read(reg::kAlignRange);
  expect_ok(bench, bench.write(reg::kAlignRange, 0x00400000), "ALIGN_RANGE");

  // Write-only registers read zero
  expect(bench, bench.read(reg::kCmd) == 0, "CMD reads zero");
  expect(bench, bench.read(reg::kIrqClear) == 0, "IRQ_CLEAR reads zero");

  // Branch settings and tables of every branch, sign extension of entries
  for (int b = 0; b < bench.branches(); ++b) {
    expect(bench, bench.read(reg::branch(b)) == 0, "BRANCH reset");
    expect_ok(bench, bench.write(reg::branch(b), 0xFFFFFFFF), "BRANCH");
    expect(bench, bench.read(reg::branch(b)) == reg::kBranchMask, "BRANCH bits");
    expect_ok(bench, bench.write(reg::branch(b), 0), "BRANCH");
    const int entry = (b * 7) % kcf_dpd::kEntries;
    expect_ok(bench, bench.write(reg::table_i(b, entry), 0xFFFE0000 | 0x20001), "entry");
    expect(bench, bench.read(reg::table_i(b, entry)) == 0xFFFE0001, "entry sign");
    expect_ok(bench, bench.write(reg::table_q(b, 64), 0x1FFFF), "entry 64");
    expect(bench, bench.read(reg::table_q(b, 64)) == 0x1FFFF, "entry 64 value");
  }
}

// =============================================================================
// Refused accesses
// =============================================================================

KCF_DPD_TEST(register_errors, 202) {
  Bench& bench = context.bench;
  bench.reset();
  bool error = false;

  // Unmapped addresses, reads return zero
  const uint32_t branches = static_cast<uint32_t>(bench.branches());
  const uint32_t unmapped[] = {
      0x000C, 0x001C, 0x002C, 0x00FC, 0x0114, 0x013C, 0x014C, 0x0160, 0x0200,
      0x3FFC, 0x0001, 0x0002, 0x0003, 0x0012, 0x4001, 0x8002, 0xC003,
      reg::branch(branches), reg::branch(15), reg::table_i(branches, 0),
      reg::table_q(15, 64), reg::table_i(0, 65), reg::table_q(0, 65),
      reg::table_i(0, 127) + 4};
  for (const uint32_t addr : unmapped) {
    const uint32_t value = bench.read(addr, &error);
    expect_error(bench, error, "read of " + hex(addr, 4));
    expect(bench, value == 0, "unmapped read data");
    expect_error(bench, bench.write(addr, 0xFFFFFFFF), "write of " + hex(addr, 4));
  }

  // Writes to read-only registers and the capture windows
  for (const uint32_t addr : kReadOnly) {
    expect_error(bench, bench.write(addr, 0xFFFFFFFF), "write of " + hex(addr, 4));
  }
  expect_error(bench, bench.write(reg::cap_tx(0), 1), "CAP_TX write");
  expect_error(bench, bench.write(reg::cap_obs(4095), 1), "CAP_OBS write");

  // Partial strobes on every kind of register change nothing
  const uint32_t strobes[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x7, 0xB, 0xD, 0xE};
  for (const uint32_t strb : strobes) {
    expect_error(bench, bench.write(reg::kCtrl, 0, strb), "CTRL strobe");
    expect_error(bench, bench.write(reg::kIrqMask, 7, strb), "IRQ_MASK strobe");
    expect_error(bench, bench.write(reg::kCmd, reg::kCmdSwap, strb), "CMD strobe");
    expect_error(bench, bench.write(reg::branch(0), 1, strb), "BRANCH strobe");
    expect_error(bench, bench.write(reg::table_q(0, 0), 5, strb), "TABLE strobe");
    expect_error(bench, bench.write(reg::kCapLevel, 0, strb), "CAP_LEVEL strobe");
  }
  expect(bench, bench.read(reg::kCtrl) == 1 && bench.read(reg::kIrqMask) == 0,
         "state after partial strobes");
  expect(bench, (read_status(bench) & reg::kStatusActiveBank) == 0, "no swap");

  // More than one command bit
  const uint32_t pairs[] = {0x03, 0x05, 0x09, 0x11, 0x06, 0x18, 0x1F,
                            0x21, 0x22, 0x24, 0x28, 0x30, 0x3F};
  for (const uint32_t bits : pairs) {
    expect_error(bench, bench.write(reg::kCmd, bits), "CMD " + hex(bits, 2));
  }
  expect_ok(bench, bench.write(reg::kCmd, 0), "empty CMD");
  expect_ok(bench, bench.write(reg::kCmd, 0xFFFFFFC0), "CMD reserved bits");
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdDisarm), "DISARM in Idle");

  // Alignment range and a command without a valid capture
  expect_error(bench, bench.write(reg::kAlignRange, 2u << 16), "lag count 2");
  expect_error(bench, bench.write(reg::kAlignRange, 513u << 16), "lag count 513");
  expect_error(bench, bench.write(reg::kAlignRange, (3u << 16) | 1022), "last lag 1024");
  expect_ok(bench, bench.write(reg::kAlignRange, (3u << 16) | 1021), "last lag 1023");
  expect_ok(bench, bench.write(reg::kAlignRange, (512u << 16) | 0x400), "first lag -1024");
  expect(bench, bench.read(reg::kAlignRange) == ((512u << 16) | 0x400), "ALIGN_RANGE");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdAlign), "ALIGN without capture");

  // Swap and shadow writes while pending, no steps so it stays pending
  swap_or_fail(bench);
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdSwap), "swap while pending");
  expect_error(bench, bench.write(reg::branch(0), 1), "BRANCH while pending");
  expect_error(bench, bench.write(reg::table_i(0, 0), 1), "TABLE.I while pending");
  expect_error(bench, bench.write(reg::table_q(bench.branches() - 1, 64), 1),
               "TABLE.Q while pending");
  bench.read(reg::table_i(0, 0), &error);
  expect_ok(bench, error, "shadow read while pending");
  expect(bench, read_status(bench) == (reg::kStatusActiveBank | reg::kStatusSwapPending),
         "pending, nothing refused");
  expect(bench, bench.read(reg::kIrqStatus) == 0, "no ERROR for a pending swap");
  expect(bench, bench.read(reg::kStatSwaps) == 1, "swap counted while pending");

  // The pending state ends after the 13th step
  send_marked(bench, std::vector<Sample>(20 * bench.lanes(), Sample{1, 1}));
  wait_swap_done(bench);

  // Refused swap: an enabled branch with an unwritten entry
  expect_ok(bench, bench.write(reg::branch(2), 1), "enable");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdSwap), "swap of unwritten branch");
  expect(bench, read_status(bench) == (reg::kStatusActiveBank | reg::kStatusSwapRefused),
         "refused swap status");
  finish(bench);
}

KCF_DPD_TEST(refused_swap, 203) {
  Bench& bench = context.bench;
  bench.reset();
  expect_ok(bench, bench.write(reg::kIrqMask, reg::kIrqError), "mask");
  expect_ok(bench, bench.write(reg::kCtrl, 0), "bypass off");
  load_or_fail(bench, realistic_program(bench.branches()));
  send_marked(bench, ofdm_like(bench.rng(), 2000 * bench.lanes(), -12.0));
  wait_swap_done(bench);

  // Bank 0 is the shadow and holds nothing written since reset; every entry
  // of branch 3 but one Q component
  const int branch = 3;
  kcf_dpd::Table table = table_from_polynomial({{0.5, 0.1}});
  for (int k = 0; k < kcf_dpd::kEntries; ++k) {
    expect_ok(bench, bench.write(reg::table_i(branch, k), kcf_dpd::coef_to_word(table[k].i)),
              "entry I");
    if (k != 40) {
      expect_ok(bench, bench.write(reg::table_q(branch, k), kcf_dpd::coef_to_word(table[k].q)),
                "entry Q");
    }
  }
  expect_ok(bench, write_setting(bench, branch, {true, 1, 2}), "setting");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdSwap), "swap");
  expect(bench, read_status(bench) == (reg::kStatusActiveBank | reg::kStatusSwapRefused),
         "SWAP_REFUSED");
  expect(bench, bench.read(reg::kIrqStatus) == reg::kIrqError, "ERROR");
  bench.run(50);

  // The old bank stays in force and writes are still open
  expect_ok(bench, bench.write(reg::table_q(branch, 40), 0), "last entry");
  expect_ok(bench, bench.write(reg::kIrqClear, reg::kIrqError), "clear");
  swap_or_fail(bench);
  expect(bench, (read_status(bench) & reg::kStatusSwapRefused) == 0, "refused cleared");
  wait_swap_done(bench);

  // Disabled branches never block a swap, whatever they hold
  expect_ok(bench, write_setting(bench, 7, {false, 3, 3}), "disabled setting");
  swap_or_fail(bench);
  finish(bench);
}

// =============================================================================
// Statistics and interrupts
// =============================================================================

KCF_DPD_TEST(statistics, 204) {
  Bench& bench = context.bench;
  bench.reset();
  expect_ok(bench, bench.write(reg::kCtrl, 0), "bypass off");
  std::vector<BranchProgram> loud(bench.branches());
  loud[0] = {true, 0, 0, {{1.6, 0.9}}};
  load_or_fail(bench, loud);
  bench.set_traffic(Traffic{0.2, 0.2, 4, 0.0});

  // Counts read during traffic, then a clear during traffic
  send_marked(bench, ofdm_like(bench.rng(), 3000 * bench.lanes(), -6.0));
  for (int n = 0; n < 20; ++n) {
    bench.run(bench.rng()() % 50);
    bench.read(reg::kStatSaturated);
    if (n == 10) expect_ok(bench, bench.write(reg::kCmd, reg::kCmdStatsClear), "clear");
  }
  bench.drain_input();
  bench.set_traffic(Traffic{});
  wait_swap_done(bench);
  load_or_fail(bench, loud);
  send_marked(bench, ofdm_like(bench.rng(), 200 * bench.lanes(), -6.0));
  wait_swap_done(bench);
  finish(bench);
  const uint32_t saturated = bench.read(reg::kStatSaturated);
  const uint32_t swaps = bench.read(reg::kStatSwaps);
  bench.note(std::to_string(saturated) + " saturated samples and " +
             std::to_string(swaps) + " swaps counted since the clear");
  expect(bench, saturated > 0 && swaps == 1, "statistics");
  expect(bench, bench.read(reg::kStatCaptures) == 0 && bench.read(reg::kStatAborts) == 0,
         "capture counts");
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdStatsClear), "clear");
  expect(bench, bench.read(reg::kStatSaturated) == 0 && bench.read(reg::kStatSwaps) == 0,
         "cleared");
}

KCF_DPD_TEST(interrupts, 205) {
  Bench& bench = context.bench;
  bench.reset();

  // ERROR from a refused swap, masked first
  expect_ok(bench, bench.write(reg::branch(0), 1), "enable unwritten");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdSwap), "refused swap");
  bench.run(5);
  expect(bench, bench.read(reg::kIrqStatus) == reg::kIrqError, "ERROR set");

  // Mask and unmask, clear of other bits, then the bit itself
  for (int round = 0; round < 3; ++round) {
    expect_ok(bench, bench.write(reg::kIrqMask, reg::kIrqError), "mask");
    bench.run(3);
    expect_ok(bench, bench.write(reg::kIrqMask, reg::kIrqCaptureDone | reg::kIrqAlignDone),
              "other mask");
    bench.run(3);
  }
  expect_ok(bench, bench.write(reg::kIrqMask, reg::kIrqMaskAll), "mask all");
  expect_ok(bench, bench.write(reg::kIrqClear, reg::kIrqCaptureDone | reg::kIrqAlignDone),
            "clear others");
  bench.run(3);
  expect(bench, bench.model().registers().irq(), "irq high");
  expect_ok(bench, bench.write(reg::kIrqClear, 0xFFFFFFFF), "clear all");
  bench.run(3);
  expect(bench, bench.read(reg::kIrqStatus) == 0, "cleared");

  // A second refused swap sets it again, with the mask still open
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdSwap), "refused swap");
  bench.run(3);
  expect(bench, bench.model().registers().irq(), "irq again");
  expect_ok(bench, bench.write(reg::kIrqMask, 0), "mask off");
  bench.run(3);
  expect(bench, !bench.model().registers().irq(), "irq masked");
  finish(bench);
}

// =============================================================================
// Refusals that depend on the capture and alignment state
// =============================================================================

namespace {

void observation_stream(Bench& bench) {
  std::mt19937_64& rng = bench.rng();
  bench.set_orx_source([&rng](uint64_t, Beat& beat) {
    for (Sample& sample : beat) sample = kcf_dpd::unpack_sample(static_cast<uint32_t>(rng()));
    return true;
  });
}

// Captures once with the software trigger and waits for a valid capture
void capture_once(Bench& bench) {
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdArm), "arm");
  // A capture takes 4096 samples of each stream
  send_marked(bench, ofdm_like(bench.rng(), 6000, -12.0));
  bench.run(40);
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdTrigger), "trigger");
  bench.run_until(
      [&bench] {
        return (bench.model().registers().status() & reg::kStatusCaptureValid) != 0;
      },
      20000, "capture valid");
}

void expect_settings_locked(Bench& bench, const std::string& state) {
  const uint32_t settings[] = {reg::kCapCtrl, reg::kCapLevel, reg::kCapDelay, reg::kCapGainI,
                               reg::kCapGainQ};
  for (const uint32_t addr : settings) {
    expect_error(bench, bench.write(addr, 0), hex(addr, 4) + " write while " + state);
  }
  const uint32_t ctrl = bench.read(reg::kCtrl);
  expect_error(bench, bench.write(reg::kCtrl, ctrl ^ reg::kCtrlTxTap),
               "TX_TAP change while " + state);
  expect_ok(bench, bench.write(reg::kCtrl, ctrl ^ reg::kCtrlBypass),
            "BYPASS change while " + state);
  bool error = false;
  bench.read(reg::cap_tx(5), &error);
  expect_error(bench, error, "CAP_TX read while " + state);
  bench.read(reg::cap_obs(4095), &error);
  expect_error(bench, error, "CAP_OBS read while " + state);
}

}  // namespace

KCF_DPD_TEST(register_capture_errors, 206) {
  Bench& bench = context.bench;
  bench.reset();
  observation_stream(bench);

  // Armed and waiting for a trigger, with no transmit traffic
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdArm), "arm");
  expect(bench, (read_status(bench) & reg::kStatusArmed) != 0, "armed");
  expect_settings_locked(bench, "armed");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdAlign), "ALIGN while armed");
  expect_ok(bench, bench.write(reg::kAlignFloor, 0x2000), "ALIGN_FLOOR while armed");
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdArm), "arm again");

  // Capturing, then a complete capture unlocks the settings and the window
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdArm), "arm");
  send_marked(bench, ofdm_like(bench.rng(), 6000, -12.0));
  bench.run(40);
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdTrigger), "trigger");
  bench.run(20);
  expect(bench, (read_status(bench) & reg::kStatusCapturing) != 0, "capturing");
  expect_settings_locked(bench, "capturing");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdAlign), "ALIGN while capturing");
  bench.run_until(
      [&bench] {
        return (bench.model().registers().status() & reg::kStatusCaptureValid) != 0;
      },
      20000, "capture valid");
  bool error = true;
  for (int n = 0; n < 8; ++n) {
    bench.read(reg::cap_tx(n * 509), &error);
    expect_ok(bench, error, "CAP_TX read of a valid capture");
    bench.read(reg::cap_obs(n * 511 + 3), &error);
    expect_ok(bench, error, "CAP_OBS read of a valid capture");
  }
  expect_ok(bench, bench.write(reg::kCapLevel, 0x8000), "CAP_LEVEL after the capture");
  expect_ok(bench, bench.write(reg::kCtrl, reg::kCtrlTxTap), "TX_TAP after the capture");
  bench.drain_input();
  finish(bench);
}

KCF_DPD_TEST(register_align_errors, 207) {
  Bench& bench = context.bench;
  bench.reset();
  observation_stream(bench);
  capture_once(bench);
  read_status(bench);

  // Alignment running
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdAlign), "align");
  expect(bench, (read_status(bench) & reg::kStatusAlignBusy) != 0, "align busy");
  expect_settings_locked(bench, "aligning");
  const uint32_t align_settings[] = {reg::kAlignCtrl, reg::kAlignRange, reg::kAlignFloor};
  for (const uint32_t addr : align_settings) {
    expect_error(bench, bench.write(addr, bench.read(addr)), hex(addr, 4) + " while aligning");
  }
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdArm), "ARM while aligning");
  expect_error(bench, bench.write(reg::kCmd, reg::kCmdAlign), "ALIGN while aligning");
  bench.run_until(
      [&bench] {
        return (bench.model().registers().status() & reg::kStatusAlignBusy) == 0;
      },
      200000, "alignment done");
  expect_ok(bench, bench.write(reg::kCmd, reg::kCmdArm), "ARM after the alignment");
  bench.drain_input();
  finish(bench);
}
