#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "harness.h"
#include "test_registry.h"
#include "verilated.h"

namespace lbn {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

}  // namespace lbn

namespace {

void usage() {
  std::printf("usage: lbn_harness +test=NAME [+seed=N] [+max_cycles=N] [+verbose] [+vcd=FILE] [+name=value ...]\n");
  std::printf("tests:");
  for (const auto& [name, function] : lbn::test_registry()) std::printf(" %s", name.c_str());
  std::printf("\n");
}

}  // namespace

int main(int argc, char** argv) {
  lbn::Options options;
  for (int i = 1; i < argc; ++i) options.args.push_back(argv[i]);
  options.test = options.get_string("test", "");
  if (options.test.empty()) {
    for (const auto& arg : options.args) {
      if (!arg.empty() && arg[0] != '+' && arg[0] != '-') options.test = arg;
    }
  }
  options.seed = static_cast<uint64_t>(options.get("seed", 1));
  options.max_cycles = static_cast<uint64_t>(options.get("max_cycles", 2000000));
  options.pclk_ps = static_cast<uint64_t>(options.get("pclk_ps", 10000));
  options.verbose = options.has("verbose");
  options.vcd = options.get_string("vcd", "");
  options.max_violations = static_cast<int>(options.get("max_violations", 20));

  auto found = lbn::test_registry().find(options.test);
  if (found == lbn::test_registry().end()) {
    usage();
    std::printf("FAIL %s: no such test\n", options.test.c_str());
    return 2;
  }

  std::printf("test %s seed %llu\n", options.test.c_str(), static_cast<unsigned long long>(options.seed));
  auto wall_start = std::chrono::steady_clock::now();
  std::string failure;
  uint64_t cycles = 0;
  {
    lbn::Harness harness(options);
    std::printf("build %s\n", harness.build().name().c_str());
    try {
      found->second(harness);
      harness.final_checks();
    } catch (const lbn::TestFailure& error) {
      failure = error.what();
    }
    if (failure.empty() && harness.failed()) failure = harness.failure();
    harness.print_summary();
    cycles = harness.cycle();
  }
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("simulated %llu cycles in %.2f s, %.0f cycles/s\n", static_cast<unsigned long long>(cycles), seconds,
              seconds > 0 ? double(cycles) / seconds : 0.0);

  if (!failure.empty()) {
    std::printf("FAIL %s: %s\n", options.test.c_str(), failure.c_str());
    return 1;
  }
  std::printf("PASS %s\n", options.test.c_str());
  return 0;
}
