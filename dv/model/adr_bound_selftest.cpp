// ADR drain bound at the reference timing set

#include <cstdio>
#include <string>

#include "adr_bound.h"

using namespace qz;

namespace {

int g_passed = 0;
int g_failed = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  if (condition) {
    ++g_passed;
    std::printf("PASS %s\n", name.c_str());
  } else {
    ++g_failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

}  // namespace

int main() {
  for (const Build& build : {Build::large(), Build::small()}) {
    const std::string which = build.num_subch == 2 ? "large" : "small";
    DmcSettings settings;
    settings.build = build;

    // Worst-case load of every other term, without and with every sweep
    AdrLoad none;
    none.sweeps = 0;
    AdrLoad every;
    every.sweeps = -1;
    const AdrBound idle = adr_drain_bound(settings, none);
    const AdrBound swept = adr_drain_bound(settings, every);

    std::printf("%s build, reference timing set, no sweep pending\n", which.c_str());
    idle.print();
    std::printf("%s build, reference timing set, every sweep pending (32 per rank, %d)\n", which.c_str(),
                32 * build.num_ranks);
    swept.print();

    // The sweep term stands for 32 sweeps per rank, and the refreshes grow with the drain
    AdrLoad one = none;
    one.sweeps = 1;
    const uint64_t sweep = adr_drain_bound(settings, one).term("sweeps");
    check(idle.term("sweeps") == 0, which + ": no sweep term with no sweep pending");
    check(swept.term("sweeps") == 32ull * build.num_ranks * sweep, which + ": 32 sweeps per rank",
          std::to_string(swept.term("sweeps")));
    check(swept.term("refreshes") > idle.term("refreshes"), which + ": the sweeps add refreshes");
    check(swept.total - swept.term("sweeps") - swept.term("refreshes") ==
              idle.total - idle.term("sweeps") - idle.term("refreshes"),
          which + ": the other terms do not depend on the sweeps");
    std::printf("%s build: bound %llu cycles with no sweep and %llu cycles with every sweep pending\n", which.c_str(),
                static_cast<unsigned long long>(idle.total), static_cast<unsigned long long>(swept.total));
  }
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
