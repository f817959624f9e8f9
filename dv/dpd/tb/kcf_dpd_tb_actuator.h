// =============================================================================
// kcf_dpd_tb_actuator.h
// Programs and stream helpers of the actuator tests
// =============================================================================

#ifndef KCF_DPD_TB_ACTUATOR_H
#define KCF_DPD_TB_ACTUATOR_H

#include <random>
#include <vector>

#include "kcf_dpd_model_regs.h"
#include "kcf_dpd_tb_bench.h"

namespace kcf_dpd_tb {

// A GMP of moderate nonlinearity and memory, as a PA of the class would need
std::vector<BranchProgram> realistic_program(int branches);

// Random enables, delays 0 to 7 and coefficients
std::vector<BranchProgram> random_program(std::mt19937_64& rng, int branches);

// Random settings and table entries written straight into the shadow bank,
// full range of both components; at least one branch is enabled
void write_random_bank(Bench& bench, std::mt19937_64& rng);

// Every table entry and setting of the shadow bank, and then a swap that must
// be accepted
void write_program(Bench& bench, const std::vector<BranchProgram>& program);
void load_or_fail(Bench& bench, const std::vector<BranchProgram>& program);
void swap_or_fail(Bench& bench);

void expect(Bench& bench, bool condition, const std::string& what);
uint32_t read_status(Bench& bench);

// Queues whole beats of the samples, with the window marker on about one
// beat in eight, and runs until the queue is taken
void send_marked(Bench& bench, const std::vector<Sample>& samples);
void stream(Bench& bench, const std::vector<Sample>& samples);

// Random observation beats with gaps and external trigger pulses, which the
// actuator path must ignore while no capture is armed
void observation_noise(Bench& bench, double trigger_rate);

// Flushes the pipeline and checks that every beat but the last N came out
void finish(Bench& bench);

}  // namespace kcf_dpd_tb

#endif
