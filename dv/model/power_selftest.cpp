// ADR drain bound and power-down expectation self-test

#include <cstdio>
#include <string>

#include "adr_bound.h"
#include "ref_power.h"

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

// Errors of the power model that contain a text, over a run of cycles with no command
size_t idle_run(PowerExpect& power, uint64_t& cycle, uint64_t cycles, const std::string& text) {
  size_t errors = 0;
  for (uint64_t i = 0; i < cycles; ++i) {
    power.end_cycle(cycle++, false);
    for (const std::string& error : power.take_errors()) errors += error.find(text) != std::string::npos;
  }
  return errors;
}

size_t at(PowerExpect& power, uint64_t cycle, const PowerCommand& command) {
  power.command(command, cycle);
  return power.take_errors().size();
}

PowerCommand row_command(int rank, int code) {
  PowerCommand command;
  command.rank = rank;
  command.code = code;
  return command;
}

// Each rule of the power-down expectation fires on a broken sequence and stays
// quiet on a legal one
void test_power() {
  const int pd_idle = 16;
  const DmcSettings settings;
  const Build build = Build::large();
  DramAddr line;
  line.rank = 1;
  line.bg = 2;
  line.bank = 3;
  line.row = 0x40;
  line.col = 5;
  PowerCommand act = row_command(1, 1);
  act.bg = 2;
  act.bank = 3;
  act.row = 0x40;
  PowerCommand read = act;
  read.code = 0;
  read.col = 5;

  {
    PowerExpect power(build, settings, pd_idle, 10, 0);
    uint64_t cycle = 0;
    const size_t early = at(power, 5, row_command(1, 9));
    check(early == 1, "PDE within PD_IDLE of the start is flagged");
    cycle = 6;
    const size_t quiet = idle_run(power, cycle, 100, "nothing of its own");
    check(quiet == 3, "the other three ranks must sleep once idle", std::to_string(quiet));
  }
  {
    PowerExpect power(build, settings, pd_idle, 10, 0);
    uint64_t cycle = 0;
    idle_run(power, cycle, 20, "");
    check(at(power, cycle, row_command(1, 9)) == 0, "PDE after PD_IDLE quiet cycles is legal");
    power.accepted(line, false, cycle + 1);
    cycle += 2;
    const size_t late = idle_run(power, cycle, 40, "still in power-down");
    check(late == 1, "a rank left in power-down with a request of its own is flagged");
    check(at(power, cycle, row_command(1, 10)) == 0 && power.stats(0, 1).request_wakes == 1,
          "PDX for a waiting request is explained");
    check(at(power, cycle + 4, act) == 0 && at(power, cycle + 10, read) == 0 && power.waiting(0, 1) == 0,
          "the RD of the line serves it");
  }
  {
    PowerExpect power(build, settings, pd_idle, 10, 0);
    power.accepted(line, true, 0);
    check(at(power, 30, row_command(1, 9)) == 1, "PDE with a write of the rank waiting is flagged");
  }
  {
    PowerExpect power(build, settings, pd_idle, 10, 0);
    check(at(power, 20, row_command(1, 9)) == 0 && at(power, 40, row_command(1, 10)) == 0,
          "a PDX with nothing waiting is held until the next command");
    check(at(power, 44, row_command(1, 5)) == 0 && power.stats(0, 1).refresh_wakes == 1,
          "a PDX followed by a REF is a refresh wake");
    check(at(power, 200, row_command(1, 9)) == 0 && at(power, 220, row_command(1, 10)) == 0,
          "a second sleep and wake");
    check(at(power, 260, row_command(1, 9)) == 1, "a PDX followed by PDE with no command is flagged");
  }
}

}  // namespace

int main() {
  test_power();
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
