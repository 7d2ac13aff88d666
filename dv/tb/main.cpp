// Test selection, seeds and the PASS/FAIL line
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "host.h"

namespace {

bool plus_arg(int argc, char** argv, const char* name, std::string* value) {
  size_t length = std::strlen(name);
  for (int index = 1; index < argc; index++) {
    if (argv[index][0] == '+' && std::strncmp(argv[index] + 1, name, length) == 0 && argv[index][1 + length] == '=') {
      *value = argv[index] + 2 + length;
      return true;
    }
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  tb::Options options;
  std::string value;
  if (plus_arg(argc, argv, "test", &value)) options.test = value;
  if (plus_arg(argc, argv, "seed", &value)) options.seed = std::strtoull(value.c_str(), nullptr, 0);
  options.core_period_ps = 0;
  if (plus_arg(argc, argv, "core_ps", &value)) options.core_period_ps = std::strtoull(value.c_str(), nullptr, 0);
  if (plus_arg(argc, argv, "fe_ps", &value)) options.fe_period_ps = std::strtoull(value.c_str(), nullptr, 0);
  if (plus_arg(argc, argv, "watchdog", &value)) options.watchdog_cycles = std::strtoull(value.c_str(), nullptr, 0);
  for (int index = 1; index < argc; index++) {
    if (std::strcmp(argv[index], "+verbose") == 0) options.verbose = true;
    if (std::strcmp(argv[index], "+force_clocks") == 0) options.force_clocks = true;
  }

  const tb::TestEntry* entry = nullptr;
  for (const tb::TestEntry& candidate : tb::test_registry())
    if (options.test == candidate.name) entry = &candidate;
  if (!entry) {
    std::printf("FAIL %s: unknown test; known:", options.test.c_str());
    for (const tb::TestEntry& candidate : tb::test_registry()) std::printf(" %s", candidate.name);
    std::printf("\n");
    return 1;
  }
  if (!options.fe_period_ps) options.fe_period_ps = entry->default_fe_period_ps;
  if (!options.core_period_ps) options.core_period_ps = entry->default_core_period_ps;
  std::printf("test %s seed %llu core %llu ps fe %llu ps\n", entry->name, static_cast<unsigned long long>(options.seed),
              static_cast<unsigned long long>(options.core_period_ps),
              static_cast<unsigned long long>(options.fe_period_ps));

  bool passed = false;
  tb::Env* env = nullptr;
  try {
    env = new tb::Env(context.get(), options);
    entry->function(*env);
    env->latch_markers.finish(*env);
    passed = env->tb.error_count() == 0;
  } catch (const tb::TestFailure&) {
    passed = false;
  } catch (const std::exception& exception) {
    std::printf("ERROR: %s\n", exception.what());
    passed = false;
  }
  if (passed) {
    std::printf("PASS %s (%llu core cycles)\n", entry->name,
                static_cast<unsigned long long>(env->tb.core_cycles()));
  } else {
    std::printf("FAIL %s: %s\n", entry->name,
                env && env->tb.error_count() ? env->tb.first_error().c_str() : "exception before the first check");
  }
  delete env;
  return passed ? 0 : 1;
}
