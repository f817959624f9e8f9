// =============================================================================
// kcf_cover_dump.cpp
// Writes the coverage database of one simulation run
// =============================================================================

#include <cstdlib>
#include <fstream>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The file is named after the top module, the build and the selected test
// and goes to KCF_COVER_DIR.
extern "C" void kcf_cover_dump(const char* scope, const char* build) {
  static bool written = false;
  if (written) return;
  written = true;

  // The scope reads TOP.<top module>.<instance path>
  std::string top = scope;
  const std::string::size_type first = top.find('.');
  if (first != std::string::npos) top = top.substr(first + 1);
  top = top.substr(0, top.find('.'));

  VerilatedContext* const context = Verilated::threadContextp();
  const char* const test = context->commandArgsPlusMatch("test=");
  const std::string name = (test != nullptr && test[0] != '\0') ? test + 6 : "all";

  // A testbench that runs twice with other arguments gets numbered files
  const char* const dir = std::getenv("KCF_COVER_DIR");
  const std::string stem = std::string(dir != nullptr ? dir : ".") + "/" + top + "-" + build + "-" + name;
  std::string path = stem + ".dat";
  for (int run = 2; std::ifstream(path).good(); run++) path = stem + "-" + std::to_string(run) + ".dat";
  context->coveragep()->write(path.c_str());
}
