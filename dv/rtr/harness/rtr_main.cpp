// Runs one named router test: harness +test=NAME [+seed=N] [verilator args]
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <stdexcept>
#include <string>

#include "rtr_tests.h"

using namespace rtrdv;

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) name = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "--list") {
      for (const auto& t : registry()) std::printf("%s\n", t.name.c_str());
      return 0;
    }
  }
  const std::string full = name + (RTR_HARNESS_SMALL ? "_rtr_small" : "_rtr");
  const TestCase* test = nullptr;
  for (const auto& t : registry())
    if (t.name == name) test = &t;
  if (!test) {
    std::printf("FAIL %s: no such test\n", full.c_str());
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  std::string reason;
  uint64_t cycles = 0;
  try {
    Bench bench(context.get(), seed, test->max_cycles);
    try {
      test->body(bench);
    } catch (const TestFailure& f) {
      reason = f.reason;
    } catch (const std::exception& e) {
      reason = std::string("exception: ") + e.what() + " (cycle " + std::to_string(bench.cycle()) + ")";
    }
    cycles = bench.cycle();
  } catch (const std::exception& e) {
    reason = std::string("exception: ") + e.what();
  }
  if (reason.empty()) {
    std::printf("%llu cycles\n", static_cast<unsigned long long>(cycles));
    std::printf("PASS %s\n", full.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", full.c_str(), reason.c_str());
  return 1;
}
