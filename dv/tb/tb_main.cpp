// Testbench entry point

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "registry.h"
#include "tb.h"

namespace tb {

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

}  // namespace tb

namespace {

void usage() {
  std::printf("usage: tb --test NAME [--seed N] [--max-cycles N] [--hang-cycles N] [--verbose] [--trace FROM:TO] [--list] [+simulator args]\n");
}

}  // namespace

int main(int argc, char** argv) {
  tb::Options options;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) {
      options.test = argv[++i];
    } else if (arg == "--seed" && i + 1 < argc) {
      options.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--max-cycles" && i + 1 < argc) {
      options.max_cycles = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--hang-cycles" && i + 1 < argc) {
      options.hang_cycles = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--list") {
      list = true;
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (arg == "--trace" && i + 1 < argc) {
      // Port trace of cycles FROM:TO
      options.verbose = true;
      char* end = nullptr;
      options.trace_from = std::strtoull(argv[++i], &end, 0);
      if (end && *end == ':') options.trace_to = std::strtoull(end + 1, nullptr, 0);
    } else if (!arg.empty() && arg[0] == '+') {
      options.sim_args.push_back(arg);
    } else {
      usage();
      return 2;
    }
  }

  if (list) {
    for (const auto& entry : tb::test_registry()) std::printf("%s\n", entry.name);
    return 0;
  }

  const tb::TestEntry* chosen = nullptr;
  for (const auto& entry : tb::test_registry())
    if (options.test == entry.name) chosen = &entry;
  if (!chosen) {
    std::printf("FAIL %s seed=%llu: no such test\n", options.test.c_str(), static_cast<unsigned long long>(options.seed));
    return 1;
  }

  // Run the test, then the checks that every test shares
  std::printf("test %s seed %llu\n", chosen->name, static_cast<unsigned long long>(options.seed));
  tb::Tb bench(options);
  chosen->function(bench);
  if (!bench.stop_requested() && !bench.axi.idle()) bench.error("test ended with AXI traffic outstanding");
  for (size_t s = 0; s < bench.ddr.size(); ++s)
    for (const auto& violation : bench.ddr[s]->violations())
      if (&violation - &bench.ddr[s]->violations()[0] < 5)
        std::printf("violation subch %zu cycle %llu %s: %s\n", s, static_cast<unsigned long long>(violation.cycle),
                    violation.rule.c_str(), violation.message.c_str());

  const bool pass = bench.errors() == 0 && bench.ddr_violations() == 0;
  std::printf("%s %s seed=%llu cycles=%llu writes=%llu reads=%llu errors=%d violations=%llu\n", pass ? "PASS" : "FAIL",
              chosen->name, static_cast<unsigned long long>(options.seed), static_cast<unsigned long long>(bench.cycle),
              static_cast<unsigned long long>(bench.axi.writes_done), static_cast<unsigned long long>(bench.axi.reads_done),
              bench.errors(), static_cast<unsigned long long>(bench.ddr_violations()));
  return pass ? 0 : 1;
}
