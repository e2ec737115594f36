// Top-level testbench entry

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <map>
#include <memory>
#include <string>

#include "tcj_bench.h"
#include "tcj_tests.h"
#include "verilated.h"

namespace {

bool plusarg(const char* arg, const char* name, std::string* value) {
  size_t length = std::strlen(name);
  if (std::strncmp(arg, name, length) != 0) return false;
  *value = arg + length;
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  tcjtb::Options options;
  std::string value;
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "+test=", &value)) options.test = value;
    if (plusarg(argv[i], "+seed=", &value)) options.seed = std::strtoull(value.c_str(), nullptr, 0);
    if (plusarg(argv[i], "+events=", &value)) options.events = std::strtol(value.c_str(), nullptr, 0);
    if (plusarg(argv[i], "+dump=", &value)) options.dump = value;
    if (plusarg(argv[i], "+trace_frames=", &value)) options.trace_frames = std::strtol(value.c_str(), nullptr, 0);
    if (std::strcmp(argv[i], "+verbose") == 0) options.verbose = true;
  }

  // List the tests when none is named
  std::map<std::string, tcjtb::TestFunction> table = tcjtb::test_table();
  for (auto& item : tcjtb::spy_test_table()) table.insert(item);
  auto found = table.find(options.test);
  if (found == table.end()) {
    std::printf("usage: %s +test=<name> [+seed=<n>] [+events=<n>] [+dump=<file>]\ntests:", argv[0]);
    for (auto& item : table) std::printf(" %s", item.first.c_str());
    std::printf("\n");
    return 2;
  }

  // Start every register from a random value, seeded from the test seed
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF) + 1);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  auto started = std::chrono::steady_clock::now();
  bool passed = false;
  long failures = 0;
  {
    tcjtb::Bench bench(context.get(), options);
    if (!options.dump.empty()) {
      bench.dump_file = std::fopen(options.dump.c_str(), "w");
      if (!bench.dump_file) std::printf("cannot open %s\n", options.dump.c_str());
    }
    try {
      found->second(bench);
      passed = bench.passed() && !context->gotError();
    } catch (const std::exception& error) {
      std::printf("[%s seed %llu] aborted: %s\n", options.test.c_str(),
                  static_cast<unsigned long long>(options.seed), error.what());
      passed = false;
    }
    failures = bench.failures();
    if (context->gotError()) std::printf("[%s] assertion or $error raised in the design\n", options.test.c_str());
    std::printf("[%s seed %llu] %ld frames checked, %ld mismatches\n", options.test.c_str(),
                static_cast<unsigned long long>(options.seed), bench.frames_checked(), failures);
    if (bench.dump_file) std::fclose(bench.dump_file);
  }

  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("%s %s seed %llu (%.1f s)\n", passed ? "PASS" : "FAIL", options.test.c_str(),
              static_cast<unsigned long long>(options.seed), seconds);
  return passed ? 0 : 1;
}
