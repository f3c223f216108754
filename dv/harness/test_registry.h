#pragma once

#include <map>
#include <string>

namespace lbn {

class Harness;

using TestFunction = void (*)(Harness&);

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { test_registry()[name] = function; }
};

}  // namespace lbn

#define LBN_TEST(name)                                                         \
  static void lbn_test_##name(lbn::Harness& h);                                \
  static lbn::TestRegistration lbn_test_registration_##name(#name, lbn_test_##name); \
  static void lbn_test_##name(lbn::Harness& h)
