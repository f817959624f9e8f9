// =============================================================================
// kcf_dpd_gate_link.cpp
// DPD testbench ports linked to the netlist in vvp
// =============================================================================

#include <fcntl.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cctype>
#include <chrono>
#include <sstream>
#include <stdexcept>
#include <vector>

#include "Vkcf_dpd_top.h"

namespace {

constexpr uint64_t kProgressCycles = 2000;
constexpr int kFields = 9;

uint64_t now_seconds() {
  using namespace std::chrono;
  return duration_cast<seconds>(steady_clock::now().time_since_epoch()).count();
}

// One hex field of vvp, where x and z digits leave the value unknown
uint64_t parse_field(const std::string& text, bool& unknown) {
  uint64_t value = 0;
  unknown = false;
  for (char digit : text) {
    const char lower = static_cast<char>(std::tolower(static_cast<unsigned char>(digit)));
    value <<= 4;
    if (lower == 'x' || lower == 'z') {
      unknown = true;
    } else if (std::isxdigit(static_cast<unsigned char>(lower))) {
      value |= std::stoul(std::string(1, lower), nullptr, 16);
    } else {
      throw std::runtime_error("bad field '" + text + "' from vvp");
    }
  }
  return value;
}

}  // namespace

std::string VerilatedContext::plusarg(const std::string& name) const {
  const std::string prefix = "+" + name + "=";
  for (const std::string& argument : arguments_) {
    if (argument.compare(0, prefix.size(), prefix) == 0) {
      return argument.substr(prefix.size());
    }
  }
  return "";
}

// =============================================================================
// Simulator process
// =============================================================================

Vkcf_dpd_top::Vkcf_dpd_top(VerilatedContext* context, const char*) : context_(context) {
  std::string simulator = context_->plusarg("vvp");
  const std::string image = context_->plusarg("image");
  if (simulator.empty()) simulator = "vvp";
  if (image.empty()) throw std::runtime_error("+image= names no vvp image");

  int to_pipe[2];
  int from_pipe[2];
  if (pipe(to_pipe) != 0 || pipe(from_pipe) != 0) {
    throw std::runtime_error("cannot open the pipes to vvp");
  }

  // A write after vvp has stopped must fail the run, not kill it unreported
  signal(SIGPIPE, SIG_IGN);
  std::fflush(stdout);
  std::fflush(stderr);

  simulator_ = fork();
  if (simulator_ < 0) throw std::runtime_error("cannot start vvp");
  if (simulator_ == 0) {
    // The pipes are moved above descriptor 4 first, so that the two dup2
    // calls below cannot close one another's source
    const int input = fcntl(to_pipe[0], F_DUPFD, 10);
    const int output = fcntl(from_pipe[1], F_DUPFD, 10);
    dup2(input, 3);
    dup2(output, 4);
    for (int descriptor : {to_pipe[0], to_pipe[1], from_pipe[0], from_pipe[1], input, output}) {
      if (descriptor > 4) close(descriptor);
    }
    std::vector<std::string> words = {simulator, "-n", image, "+link_in=/dev/fd/3",
                                      "+link_out=/dev/fd/4"};
    std::vector<char*> arguments;
    for (std::string& word : words) arguments.push_back(word.data());
    arguments.push_back(nullptr);
    execvp(arguments[0], arguments.data());
    std::perror("exec vvp");
    _exit(127);
  }

  close(to_pipe[0]);
  close(from_pipe[1]);
  to_simulator_ = fdopen(to_pipe[1], "w");
  from_simulator_ = fdopen(from_pipe[0], "r");
  start_seconds_ = now_seconds();
}

Vkcf_dpd_top::~Vkcf_dpd_top() { final(); }

void Vkcf_dpd_top::final() {
  if (simulator_ < 0) return;
  std::fclose(to_simulator_);
  std::fclose(from_simulator_);
  int status = 0;
  waitpid(simulator_, &status, 0);
  simulator_ = -1;
  std::printf("  vvp stopped after %llu cycles, %llu s\n",
              static_cast<unsigned long long>(cycles_),
              static_cast<unsigned long long>(now_seconds() - start_seconds_));
  std::fflush(stdout);
}

// =============================================================================
// Evaluation
// =============================================================================

void Vkcf_dpd_top::eval() {
  if (simulator_ < 0) throw std::runtime_error("vvp is not running");

  // Inputs
  const bool rising = clk && !clk_last_;
  clk_last_ = clk;
  std::fprintf(to_simulator_, "%x %x %x %llx %x %x %x %llx %x %x %x %x %x %x %x %x\n", clk,
               rst_n, s_axis_tvalid, static_cast<unsigned long long>(s_axis_tdata),
               s_axis_tuser, m_axis_tready, s_orx_tvalid,
               static_cast<unsigned long long>(s_orx_tdata), trigger, psel, penable, pwrite,
               paddr, pwdata, pstrb, pprot);
  if (std::fflush(to_simulator_) != 0) throw std::runtime_error("vvp stopped reading");
  if (!rst_n) reset_seen_ = true;

  // Outputs, settled
  char buffer[256];
  if (std::fgets(buffer, sizeof buffer, from_simulator_) == nullptr) {
    throw std::runtime_error("vvp stopped answering");
  }
  const std::string line(buffer);
  std::istringstream fields(line);
  std::string text[kFields];
  for (std::string& field : text) {
    if (!(fields >> field)) throw std::runtime_error("short line from vvp: " + line);
  }
  bool unknown[kFields];
  uint64_t value[kFields];
  for (int n = 0; n < kFields; ++n) value[n] = parse_field(text[n], unknown[n]);

  s_axis_tready = static_cast<uint8_t>(value[0]);
  m_axis_tvalid = static_cast<uint8_t>(value[1]);
  m_axis_tdata = static_cast<Beat>(value[2]);
  m_axis_tuser = static_cast<uint8_t>(value[3]);
  s_orx_tready = static_cast<uint8_t>(value[4]);
  pready = static_cast<uint8_t>(value[5]);
  prdata = static_cast<uint32_t>(value[6]);
  pslverr = static_cast<uint8_t>(value[7]);
  irq = static_cast<uint8_t>(value[8]);

  // Unknown values, once reset has been asserted. prdata is zero outside a
  // completed read, and the scenario never reads a word that is not defined,
  // so an unknown bit there fails in every cycle.
  if (reset_seen_) {
    const bool control =
        unknown[0] || unknown[1] || unknown[4] || unknown[5] || unknown[7] || unknown[8];
    const bool beat = m_axis_tvalid && (unknown[2] || unknown[3]);
    if (control || beat || unknown[6]) {
      throw std::runtime_error("unknown output in cycle " + std::to_string(cycles_) +
                               " (s_axis_tready m_axis_tvalid m_axis_tdata m_axis_tuser "
                               "s_orx_tready pready prdata pslverr irq): " + line);
    }
  }

  // Progress
  if (rising) {
    ++cycles_;
    if (cycles_ % kProgressCycles == 0) {
      std::printf("  cycle %llu, %llu s\n", static_cast<unsigned long long>(cycles_),
                  static_cast<unsigned long long>(now_seconds() - start_seconds_));
      std::fflush(stdout);
    }
  }
}
