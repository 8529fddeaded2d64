#include <cstdio>
#include <cstdlib>
#include <string>

#include "cover.h"
#include "harness.h"

using namespace sbm;

namespace {
std::string plusarg(int argc, char** argv, const std::string& name) {
  std::string prefix = "+" + name + "=";
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg.compare(0, prefix.size(), prefix) == 0) return arg.substr(prefix.size());
  }
  return "";
}
}  // namespace

int main(int argc, char** argv) {
  for (int index = 1; index < argc; index++) {
    if (std::string(argv[index]) == "+cover_list") {
      for (const auto& point : CoverMonitor::names()) printf("%s\n", point.c_str());
      return 0;
    }
  }

  std::string name = plusarg(argc, argv, "test");
  std::string seed_text = plusarg(argc, argv, "seed");
  uint64_t seed = seed_text.empty() ? 1 : std::stoull(seed_text);

  auto test = TestRegistry::create(name);
  if (!test) {
    fprintf(stderr, "unknown test '%s', known tests:\n", name.c_str());
    for (const auto& known : TestRegistry::names()) fprintf(stderr, "  %s\n", known.c_str());
    printf("%s: 0 passed, 1 failed\n", name.empty() ? "none" : name.c_str());
    return 1;
  }

  Harness harness(seed, name, argc, argv);
  std::string abort_reason;
  try {
    std::string budget = plusarg(argc, argv, "budget");
    harness.set_budget(budget.empty() ? test->budget() : std::stoull(budget));
    harness.reset();
    test->start(harness);
    while (!test->done(harness)) {
      test->tick(harness);
      harness.step();
    }
    test->finish(harness);
    harness.finish();
  } catch (const TestAbort& abort) {
    abort_reason = abort.reason;
  }

  harness.report();
  const DramModel& dram = harness.dram();
  for (const auto& rule : dram.rule_counts()) {
    printf("DRAM rule %-16s %llu violations\n", rule.first.c_str(), (unsigned long long)rule.second);
  }
  if (!abort_reason.empty()) {
    printf("ERROR cycle %llu: %s\n", (unsigned long long)harness.cycle(), abort_reason.c_str());
  }
  // A cover file that cannot be written fails the run, so a merge never reads a stale one
  bool cover_written = true;
  std::string cover_file = plusarg(argc, argv, "cover_file");
  if (!cover_file.empty() && !harness.write_cover(cover_file)) {
    printf("ERROR: cannot write the cover file %s\n", cover_file.c_str());
    cover_written = false;
  }
  bool pass = abort_reason.empty() && !harness.failed() && cover_written;
  printf("TEST %s seed=%llu cycles=%llu errors=%u %s\n", name.c_str(), (unsigned long long)seed,
         (unsigned long long)harness.cycle(), harness.errors() + (abort_reason.empty() ? 0 : 1) + (cover_written ? 0 : 1),
         pass ? "PASS" : "FAIL");
  printf("%s: %d passed, %d failed\n", name.c_str(), pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}
