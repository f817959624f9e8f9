// =============================================================================
// kcf_dpd_model_test.h
// Case registration and checks of the model self-test
// =============================================================================

#ifndef KCF_DPD_MODEL_TEST_H
#define KCF_DPD_MODEL_TEST_H

#include <string>

namespace kcf_dpd_test {

using CaseBody = void (*)();

struct CaseRegistration {
  CaseRegistration(const char* name, CaseBody body);
};

// Records a failed check of the running case, which then runs on
void check(bool condition, const std::string& what);

}  // namespace kcf_dpd_test

// Self-test cases live in files named *_test.cpp, which only the check target
// links: KCF_DPD_MODEL_CASE(amplitude_hand) { ... }
#define KCF_DPD_MODEL_CASE(name)                                              \
  static void kcf_dpd_case_##name();                                          \
  static const ::kcf_dpd_test::CaseRegistration kcf_dpd_case_registration_##name( \
      #name, &kcf_dpd_case_##name);                                           \
  static void kcf_dpd_case_##name()

#endif
