#pragma once

#include <map>
#include <string>

#include "harness.h"

namespace tb {

using TestFunction = void (*)(Harness&);

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { test_registry()[name] = function; }
};

}  // namespace tb

#define ILM_TEST(name)                                                  \
  static void name(tb::Harness& h);                                     \
  static const tb::TestRegistration name##_registration(#name, name);  \
  static void name(tb::Harness& h)
