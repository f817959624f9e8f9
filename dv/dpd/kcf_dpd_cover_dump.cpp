// =============================================================================
// kcf_dpd_cover_dump.cpp
// Writes the coverage database of one DPD model run
// =============================================================================

#include <cstdlib>
#include <fstream>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// The file is named after the top module, the build and the selected test
// and goes to KCF_COVER_DIR.
extern "C" void kcf_dpd_cover_dump(const char* scope, const char* build, svBit named) {
  // The scope reads TOP.<top module>.u_cover_dump
  std::string top = scope;
  const std::string::size_type first = top.find('.');
  if (first != std::string::npos) top = top.substr(first + 1);
  top = top.substr(0, top.find('.'));

  VerilatedContext* const context = Verilated::threadContextp();
  const char* const test = named ? context->commandArgsPlusMatch("test=") : nullptr;
  const std::string name = (test != nullptr && test[0] != '\0') ? test + 6 : "all";

  const char* const dir = std::getenv("KCF_COVER_DIR");
  const std::string stem = std::string(dir != nullptr ? dir : ".") + "/" + top + "-" + build + "-" + name;
  std::string path = stem + ".dat";
  for (int run = 2; std::ifstream(path).good(); run++) path = stem + "-" + std::to_string(run) + ".dat";
  context->coveragep()->write(path.c_str());

  // Some unit testbenches build a new model for every test in one context.
  // The points are dropped after each write, because the database still
  // points at the counters of the model that is about to be deleted.
  context->coveragep()->clear();
}
