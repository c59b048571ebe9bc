#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

namespace tb {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

}  // namespace tb

static std::string plusarg(int argc, char** argv, const char* name) {
  const std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  return "";
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::string name = plusarg(argc, argv, "test");
  const std::string seed_text = plusarg(argc, argv, "seed");
  const std::string target = plusarg(argc, argv, "target");

  if (name == "list") {
    for (const auto& [test, function] : tb::test_registry()) std::printf("%s\n", test.c_str());
    return 0;
  }
  auto found = tb::test_registry().find(name);
  if (found == tb::test_registry().end()) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  if (seed_text.empty()) {
    std::printf("FAIL %s: no +seed given\n", name.c_str());
    return 1;
  }
  const uint64_t seed = std::strtoull(seed_text.c_str(), nullptr, 0);

  try {
    tb::Harness h(seed, target.empty() ? "test-top" : target, argc, argv);
    h.reset(5);
    found->second(h);
    h.finish();
  } catch (const tb::Failure& failure) {
    std::fflush(stdout);
    std::printf("FAIL %s: %s\n", name.c_str(), failure.what());
    return 1;
  } catch (const std::exception& error) {
    std::fflush(stdout);
    std::printf("FAIL %s: exception %s\n", name.c_str(), error.what());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
