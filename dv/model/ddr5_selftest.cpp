// DDR5 model self-test
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ddr5_model.h"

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

Ddr5Config quiet_config(int ranks = 1) {
  Ddr5Config config;
  config.num_ranks = ranks;
  config.print_violations = false;
  return config;
}

uint64_t test_beat(uint64_t tag, int beat) {
  return ((tag * 0x100000001B3ull) ^ (uint64_t(beat) * 0x0123456789ull) ^ 0x5A5A5A5A5Aull) & kDdr5BeatMask;
}

// Planned PHY outputs by cycle, played into one model
class Bench {
 public:
  explicit Bench(Ddr5Config config = quiet_config(), Ddr5Timing timing = Ddr5Timing())
      : model(config, timing) {}

  Ddr5Model model;
  std::map<uint64_t, PhyOut> plan;
  std::vector<std::pair<uint64_t, PhyIn>> returns;

  void row(uint64_t at, RowCmd cmd, int rank = 0, int bg = 0, int bank = 0, int row_address = 0) {
    PhyOut& out = plan[at];
    out.row_valid = true;
    out.row_cmd = uint8_t(cmd);
    out.row_rank = uint8_t(rank);
    out.row_bg = uint8_t(bg);
    out.row_bank = uint8_t(bank);
    out.row_row = uint16_t(row_address);
  }

  void act(uint64_t at, int rank, int bg, int bank, int row_address) {
    row(at, RowCmd::kAct, rank, bg, bank, row_address);
  }

  void pre(uint64_t at, int rank, int bg, int bank) { row(at, RowCmd::kPre, rank, bg, bank); }

  void col(uint64_t at, bool write, int rank, int bg, int bank, int column, bool ap) {
    PhyOut& out = plan[at];
    out.col_valid = true;
    out.col_wr = write;
    out.col_ap = ap;
    out.col_rank = uint8_t(rank);
    out.col_bg = uint8_t(bg);
    out.col_bank = uint8_t(bank);
    out.col_col = uint8_t(column);
  }

  void rd(uint64_t at, int rank, int bg, int bank, int column = 0, bool ap = false) {
    col(at, false, rank, bg, bank, column, ap);
  }

  // WR with its data at the write latency, beats from test_beat(tag)
  void wr(uint64_t at, int rank, int bg, int bank, int column = 0, bool ap = false, uint64_t tag = 1) {
    col(at, true, rank, bg, bank, column, ap);
    uint64_t first = at + uint64_t(model.config().write_latency);
    for (int half = 0; half < 2; ++half) {
      PhyOut& out = plan[first + uint64_t(half)];
      out.wrdata_valid = true;
      for (int j = 0; j < kDdr5BeatsPerCycle; ++j) {
        out.wrdata.set_beat(j, test_beat(tag, half * kDdr5BeatsPerCycle + j));
      }
    }
  }

  void run_to(uint64_t until) {
    while (model.cycle() < until) {
      uint64_t now = model.cycle();
      auto it = plan.find(now);
      PhyOut out = (it == plan.end()) ? PhyOut() : it->second;
      PhyIn in = model.tick(out);
      if (in.rddata_valid) {
        returns.emplace_back(now, in);
      }
    }
  }

  void run_plan(uint64_t tail = 64) {
    uint64_t last = plan.empty() ? 0 : plan.rbegin()->first;
    run_to(std::max(model.cycle(), last + 1) + tail);
  }
};

std::string rules_seen(const Ddr5Model& model) {
  std::string text;
  for (const Ddr5Violation& v : model.violations()) {
    text += "[" + v.rule + " @" + std::to_string(v.cycle) + ": " + v.message + "] ";
    if (text.size() > 400) {
      break;
    }
  }
  return text;
}

void expect_clean(const std::string& name, const Bench& bench) {
  check(bench.model.violation_count() == 0, name + " is clean", rules_seen(bench.model));
}

void expect_rule(const std::string& name, const Bench& bench, const std::string& rule) {
  check(bench.model.count_rule(rule) > 0, name + " flags " + rule, "seen: " + rules_seen(bench.model));
}

// Legal at the register value, flagged one cycle earlier
void gap_test(const std::string& name, const std::string& rule, int reg,
              const std::function<void(Bench&, int)>& build, Ddr5Config config = quiet_config(),
              Ddr5Timing timing = Ddr5Timing()) {
  {
    Bench bench(config, timing);
    build(bench, reg);
    bench.run_plan();
    expect_clean(name + " at " + std::to_string(reg) + " cycles", bench);
  }
  {
    Bench bench(config, timing);
    build(bench, reg - 1);
    bench.run_plan();
    expect_rule(name + " at " + std::to_string(reg - 1) + " cycles", bench, rule);
  }
}

// Timing rules of the table
void test_timing() {
  std::printf("-- timing rules\n");

  gap_test("ACT to RD", "tRCD", 5, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(uint64_t(g), 0, 0, 0);
  });
  gap_test("ACT to WR", "tRCD", 5, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(uint64_t(g), 0, 0, 0);
  });
  gap_test("PRE to ACT", "tRP", 6, [](Bench& b, int g) {
    b.act(0, 0, 1, 2, 10);
    b.pre(20, 0, 1, 2);
    b.act(20 + uint64_t(g), 0, 1, 2, 11);
  });
  gap_test("PREab to ACT", "tRP", 6, [](Bench& b, int g) {
    b.act(0, 0, 3, 1, 10);
    b.row(20, RowCmd::kPreAb);
    b.act(20 + uint64_t(g), 0, 3, 1, 11);
  });
  gap_test("ACT to PRE", "tRAS", 11, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.pre(uint64_t(g), 0, 0, 0);
  });
  Ddr5Timing long_rc;
  long_rc.trc = 80;
  gap_test("ACT to ACT same bank", "tRC", 20, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.pre(11, 0, 0, 0);
    b.act(uint64_t(g), 0, 0, 0, 11);
  }, quiet_config(), long_rc);
  gap_test("RD to PRE", "tRTP", 4, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(8, 0, 0, 0);
    b.pre(8 + uint64_t(g), 0, 0, 0);
  });
  gap_test("WR to PRE", "tWR", 18, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0);
    b.pre(5 + uint64_t(g), 0, 0, 0);
  });
  gap_test("ACT to ACT other bank group", "tRRD_S", 2, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(uint64_t(g), 0, 1, 0, 10);
  });
  gap_test("ACT to ACT same bank group", "tRRD_L", 2, [](Bench& b, int g) {
    b.act(0, 0, 2, 0, 10);
    b.act(uint64_t(g), 0, 2, 3, 10);
  });
  Ddr5Timing long_faw;
  long_faw.tfaw = 40;
  gap_test("fifth ACT", "tFAW", 10, [](Bench& b, int g) {
    for (int i = 0; i < 4; ++i) {
      b.act(uint64_t(2 * i), 0, i, 0, 10);
    }
    b.act(uint64_t(g), 0, 4, 0, 10);
  }, quiet_config(), long_faw);
  gap_test("fifth ACT at the reference tFAW", "tFAW", 8, [](Bench& b, int g) {
    for (int i = 0; i < 4; ++i) {
      b.act(uint64_t(2 * i), 0, i, 0, 10);
    }
    b.act(uint64_t(std::max(g, 7)), 0, 4, 0, 10);
  });
  gap_test("RD to RD other bank group", "tCCD_S", 2, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 1, 0, 10);
    b.rd(8, 0, 0, 0);
    b.rd(8 + uint64_t(g), 0, 1, 0);
  });
  gap_test("WR to WR other bank group", "tCCD_S", 2, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 1, 0, 10);
    b.wr(8, 0, 0, 0);
    b.wr(8 + uint64_t(g), 0, 1, 0);
  });
  gap_test("RD to RD same bank group", "tCCD_L", 2, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 0, 1, 10);
    b.rd(8, 0, 0, 0);
    b.rd(8 + uint64_t(g), 0, 0, 1);
  });
  gap_test("WR to WR same bank group", "tCCD_L_WR", 8, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 0, 1, 10);
    b.wr(8, 0, 0, 0);
    b.wr(8 + uint64_t(g), 0, 0, 1);
  });
  gap_test("WR to RD other bank group", "tWTR_S", 8, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 1, 0, 10);
    b.wr(8, 0, 0, 0);
    b.rd(8 + uint64_t(g), 0, 1, 0);
  });
  gap_test("WR to RD same bank group", "tWTR_L", 11, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 0, 1, 10);
    b.wr(8, 0, 0, 0);
    b.rd(8 + uint64_t(g), 0, 0, 1);
  });
  gap_test("RD to WR", "tRTW", 3, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 0, 5, 0, 10);
    b.rd(8, 0, 0, 0);
    b.wr(8 + uint64_t(g), 0, 5, 0);
  });
  gap_test("RD to WR other rank", "tRTW", 3, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 1, 0, 0, 10);
    b.rd(8, 0, 0, 0);
    b.wr(8 + uint64_t(g), 1, 0, 0);
  }, quiet_config(2));
  gap_test("RD to RD other rank", "tRTRS", 3, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 1, 0, 0, 10);
    b.rd(8, 0, 0, 0);
    b.rd(8 + uint64_t(g), 1, 0, 0);
  }, quiet_config(2));
  gap_test("WR to WR other rank", "tRTRS", 3, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 1, 0, 0, 10);
    b.wr(8, 0, 0, 0);
    b.wr(8 + uint64_t(g), 1, 0, 0);
  }, quiet_config(2));
  gap_test("WR to RD other rank", "tRTRS", 3, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(2, 1, 0, 0, 10);
    b.wr(8, 0, 0, 0);
    b.rd(8 + uint64_t(g), 1, 0, 0);
  }, quiet_config(2));
  gap_test("REFab to ACT", "tRFC", 95, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefAb);
    b.act(uint64_t(g), 0, 7, 3, 10);
  });
  gap_test("REFab to REFab", "tRFC", 95, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefAb);
    b.row(uint64_t(g), RowCmd::kRefAb);
  });
  gap_test("REFsb to ACT of a refreshed bank", "tRFCsb", 42, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 2);
    b.act(uint64_t(g), 0, 6, 2, 10);
  });
  gap_test("REFsb to ACT of another bank", "tREFSBRD", 10, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 2);
    b.act(uint64_t(g), 0, 6, 1, 10);
  });
  gap_test("REFsb to REFsb", "tREFSBRD", 10, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 0);
    b.row(uint64_t(g), RowCmd::kRefSb, 0, 0, 1);
  });
  gap_test("PRE to REFab", "tRP", 6, [](Bench& b, int g) {
    b.act(0, 0, 4, 0, 10);
    b.pre(20, 0, 4, 0);
    b.row(20 + uint64_t(g), RowCmd::kRefAb);
  });
  gap_test("PREsb to REFsb", "tRP", 6, [](Bench& b, int g) {
    b.act(0, 0, 4, 3, 10);
    b.row(20, RowCmd::kPreSb, 0, 0, 3);
    b.row(20 + uint64_t(g), RowCmd::kRefSb, 0, 0, 3);
  });
  gap_test("PDX to ACT", "tXP", 3, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(4, RowCmd::kPdx);
    b.act(4 + uint64_t(g), 0, 0, 0, 10);
  });
  gap_test("PDX to REFab", "tXP", 3, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(4, RowCmd::kPdx);
    b.row(4 + uint64_t(g), RowCmd::kRefAb);
  });
  gap_test("PDX to PDE", "tXP", 3, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(4, RowCmd::kPdx);
    b.row(4 + uint64_t(g), RowCmd::kPde);
  });
  gap_test("SRX to PDE", "tXS", 98, [](Bench& b, int g) {
    b.row(0, RowCmd::kSre);
    b.row(10, RowCmd::kSrx);
    b.row(10 + uint64_t(g), RowCmd::kPde);
  });
  gap_test("SRX to ACT", "tXS", 98, [](Bench& b, int g) {
    b.row(0, RowCmd::kSre);
    b.row(10, RowCmd::kSrx);
    b.act(10 + uint64_t(g), 0, 0, 0, 10);
  });
  gap_test("SRE to SRX", "tCKSRE", 5, [](Bench& b, int g) {
    b.row(0, RowCmd::kSre);
    b.row(uint64_t(g), RowCmd::kSrx);
  });
  gap_test("PDE to PDX", "tPD", 3, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(uint64_t(g), RowCmd::kPdx);
  });
  Ddr5Timing short_pd;
  short_pd.tpd = 0;
  gap_test("PDE to PDX with no tPD", "tCPDED", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(uint64_t(g), RowCmd::kPdx);
  }, quiet_config(), short_pd);
  Ddr5Timing long_cpded;
  long_cpded.tcpded = 16;
  gap_test("PDE to PDX with tCPDED above tPD", "tCPDED", 4, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(uint64_t(g), RowCmd::kPdx);
  }, quiet_config(), long_cpded);
  gap_test("PRE to PDE", "tRP", 6, [](Bench& b, int g) {
    b.act(0, 0, 2, 1, 10);
    b.pre(20, 0, 2, 1);
    b.row(20 + uint64_t(g), RowCmd::kPde);
  });
  gap_test("RDA to PDE", "tRP", 16, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(5, 0, 0, 0, 0, true);
    b.row(uint64_t(g), RowCmd::kPde);
  });
  gap_test("WRA to PDE", "tRP", 28, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0, 0, true);
    b.row(uint64_t(g), RowCmd::kPde);
  });
  gap_test("REFab to PDE", "tRFC", 95, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefAb);
    b.row(uint64_t(g), RowCmd::kPde);
  });
  gap_test("REFsb to PDE", "tRFCsb", 42, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 3);
    b.row(uint64_t(g), RowCmd::kPde);
  });
  gap_test("PRE to SRE", "tRP", 6, [](Bench& b, int g) {
    b.act(0, 0, 6, 3, 10);
    b.row(20, RowCmd::kPreAb);
    b.row(20 + uint64_t(g), RowCmd::kSre);
  });
  gap_test("REFab to SRE", "tRFC", 95, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefAb);
    b.row(uint64_t(g), RowCmd::kSre);
  });
  gap_test("REFsb to SRE", "tRFCsb", 42, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 1);
    b.row(uint64_t(g), RowCmd::kSre);
  });
  Ddr5Config slow_read = quiet_config();
  slow_read.read_latency = 30;
  gap_test("RDA to PDE with a long read latency", "PDE", 37, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(5, 0, 0, 0, 0, true);
    b.row(uint64_t(g), RowCmd::kPde);
  }, slow_read);
  // Switch the write floor off, since a write latency this far past tWR
  // would flag the auto-precharge before the PDE and SRE rules are reached
  Ddr5Config slow_write = quiet_config();
  slow_write.write_latency = 40;
  slow_write.write_floor = -1;
  gap_test("WRA to PDE with a long write latency", "PDE", 47, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0, 0, true);
    b.row(uint64_t(g), RowCmd::kPde);
  }, slow_write);
  gap_test("WRA to SRE with a long write latency", "SRE", 47, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0, 0, true);
    b.row(uint64_t(g), RowCmd::kSre);
  }, slow_write);
  gap_test("RDA to ACT", "tRP", 16, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(5, 0, 0, 0, 0, true);
    b.act(uint64_t(g), 0, 0, 0, 11);
  });
  gap_test("WRA to ACT", "tRP", 28, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0, 0, true);
    b.act(uint64_t(g), 0, 0, 0, 11);
  });
  gap_test("RDA late in a long row to ACT", "tRP", 21, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(12, 0, 0, 0, 0, true);
    b.act(uint64_t(g), 0, 0, 0, 11);
  });
  gap_test("WR then RDA to ACT", "tRP", 28, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0);
    b.rd(16, 0, 0, 0, 0, true);
    b.act(uint64_t(g), 0, 0, 0, 11);
  });
  gap_test("RDA to REFab", "tRP", 16, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.rd(5, 0, 0, 0, 0, true);
    b.row(uint64_t(g), RowCmd::kRefAb);
  });
}

// Bank and rank state legality
void test_state() {
  std::printf("-- bank and rank state\n");

  {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.act(20, 0, 0, 0, 11);
    b.run_plan();
    expect_rule("ACT to an open bank", b, "STATE");
  }
  {
    Bench b;
    b.rd(10, 0, 0, 0);
    b.run_plan();
    expect_rule("RD to a closed bank", b, "STATE");
  }
  {
    Bench b;
    b.wr(10, 0, 3, 2);
    b.run_plan();
    expect_rule("WR to a closed bank", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.rd(5, 0, 0, 0, 0, true);
    b.rd(7, 0, 0, 0);
    b.run_plan();
    expect_rule("RD after RDA", b, "STATE");
  }
  {
    Bench b;
    b.pre(0, 0, 0, 0);
    b.row(2, RowCmd::kPreSb, 0, 0, 2);
    b.row(4, RowCmd::kPreAb);
    b.act(6, 0, 0, 0, 10);
    b.run_plan();
    expect_clean("PRE, PREsb and PREab to closed banks", b);
  }
  {
    Bench b;
    b.act(0, 0, 1, 1, 10);
    b.act(2, 0, 6, 1, 10);
    b.act(4, 0, 6, 2, 10);
    b.row(20, RowCmd::kPreSb, 0, 0, 1);
    b.rd(22, 0, 6, 2);
    b.run_plan();
    expect_clean("PREsb leaves other bank indexes open", b);
    check(!b.model.bank_open(0, 1, 1) && !b.model.bank_open(0, 6, 1) && b.model.bank_open(0, 6, 2),
          "PREsb closes its bank index in every bank group");
  }
  {
    Bench b;
    b.act(0, 0, 1, 1, 10);
    b.act(2, 0, 6, 1, 10);
    b.row(20, RowCmd::kPreSb, 0, 0, 1);
    b.rd(22, 0, 6, 1);
    b.run_plan();
    expect_rule("RD after PREsb", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 5, 0, 10);
    b.row(20, RowCmd::kRefAb);
    b.run_plan();
    expect_rule("REFab with a bank open", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 5, 1, 10);
    b.row(20, RowCmd::kRefSb, 0, 0, 1);
    b.run_plan();
    expect_rule("REFsb with a bank of its index open", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 5, 1, 10);
    b.row(20, RowCmd::kRefSb, 0, 0, 2);
    b.rd(30, 0, 5, 1);
    b.run_plan();
    expect_clean("REFsb with another bank index open", b);
  }
  {
    Bench b;
    b.act(0, 0, 5, 1, 10);
    b.row(20, RowCmd::kSre);
    b.run_plan();
    expect_rule("SRE with a bank open", b, "STATE");
  }
  {
    Bench b;
    b.row(0, RowCmd::kSre);
    b.act(200, 0, 0, 0, 10);
    b.run_plan();
    expect_rule("ACT to a rank in self-refresh", b, "STATE");
  }
  {
    Bench b;
    b.row(0, RowCmd::kSre);
    b.row(10, RowCmd::kRefAb);
    b.run_plan();
    expect_rule("REFab to a rank in self-refresh", b, "STATE");
  }
  {
    Bench b;
    b.row(0, RowCmd::kPde);
    b.rd(5, 0, 0, 0);
    b.run_plan();
    expect_rule("RD to a rank in power-down", b, "STATE");
  }
  for (RowCmd cmd : {RowCmd::kAct, RowCmd::kPre, RowCmd::kPreAb, RowCmd::kRefAb, RowCmd::kRefSb, RowCmd::kPde,
                     RowCmd::kSrx}) {
    Bench b;
    b.row(0, RowCmd::kPde);
    b.row(5, cmd);
    b.run_plan();
    expect_rule("row command " + std::to_string(int(cmd)) + " to a rank in power-down", b, "STATE");
  }
  for (RowCmd cmd : {RowCmd::kAct, RowCmd::kPreSb, RowCmd::kRefSb, RowCmd::kSre, RowCmd::kPde, RowCmd::kPdx}) {
    Bench b;
    b.row(0, RowCmd::kSre);
    b.row(10, cmd);
    b.run_plan();
    expect_rule("row command " + std::to_string(int(cmd)) + " to a rank in self-refresh", b, "STATE");
  }
  {
    Bench b;
    b.row(0, RowCmd::kSre);
    b.wr(10, 0, 0, 0);
    b.run_plan();
    expect_rule("WR to a rank in self-refresh", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 3, 3, 10);
    b.rd(5, 0, 3, 3, 7, true);
    b.row(17, RowCmd::kPde);
    b.row(20, RowCmd::kPdx);
    b.act(23, 0, 3, 3, 11);
    b.wr(28, 0, 3, 3, 1, true);
    b.row(56, RowCmd::kPde);
    b.row(59, RowCmd::kPdx);
    b.row(62, RowCmd::kRefAb);
    b.row(157, RowCmd::kSre);
    b.row(162, RowCmd::kSrx);
    b.act(260, 0, 3, 3, 12);
    b.rd(265, 0, 3, 3, 1);
    b.run_plan();
    expect_clean("power-down and self-refresh at their minimum spacing", b);
    check(b.returns.size() == 4, "reads around power-down return");
  }
  {
    Bench b;
    b.row(0, RowCmd::kPde);
    b.row(5, RowCmd::kSre);
    b.run_plan();
    expect_rule("SRE to a rank in power-down", b, "STATE");
  }
  {
    Bench b;
    b.row(0, RowCmd::kSrx);
    b.run_plan();
    expect_rule("SRX to an active rank", b, "STATE");
  }
  {
    Bench b;
    b.row(0, RowCmd::kPdx);
    b.run_plan();
    expect_rule("PDX to an active rank", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.row(20, RowCmd::kPde);
    b.run_plan();
    expect_rule("PDE with a bank open", b, "STATE");
  }
  {
    Bench b(quiet_config(2));
    b.row(0, RowCmd::kSre, 1);
    b.act(1, 0, 0, 0, 10);
    b.rd(6, 0, 0, 0);
    b.row(20, RowCmd::kSrx, 1);
    b.act(118, 1, 0, 0, 10);
    b.run_plan();
    expect_clean("self-refresh of one rank leaves the other running", b);
  }
  for (int code : {0, 11, 15}) {
    Bench b;
    b.row(0, RowCmd(code));
    b.run_plan();
    expect_rule("row command code " + std::to_string(code), b, "CMD");
  }
  {
    Bench b;
    b.act(0, 1, 0, 0, 10);
    b.run_plan();
    expect_rule("ACT to rank 1 of a one-rank model", b, "CMD");
  }
  {
    Bench b;
    PhyOut& out = b.plan[0];
    out.col_valid = true;
    out.col_col = 64;
    b.run_plan();
    expect_rule("column out of range", b, "CMD");
  }
}

// Write data timing and data paths
void test_data() {
  std::printf("-- data paths\n");

  {
    Bench b;
    b.act(0, 0, 2, 1, 300);
    b.wr(5, 0, 2, 1, 17, false, 42);
    b.rd(20, 0, 2, 1, 17);
    b.run_plan();
    expect_clean("WR then RD", b);
    bool ok = b.returns.size() == 2 && b.returns[0].first == 28 && b.returns[1].first == 29;
    for (int k = 0; ok && k < kDdr5BeatsPerBurst; ++k) {
      const PhyIn& in = b.returns[size_t(k / 8)].second;
      ok = in.rddata.beat(k % 8) == test_beat(42, k);
    }
    check(ok, "read returns the written burst after 8 cycles");
    uint64_t raw[kDdr5BeatsPerBurst];
    b.model.read_raw(Ddr5Loc{0, 2, 1, 300, 17}, raw);
    bool stored = true;
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      stored = stored && raw[k] == test_beat(42, k);
    }
    check(stored, "backdoor read sees the PHY write");
    check(b.model.stats().write_bus_cycles == 2 && b.model.stats().read_bus_cycles == 2 &&
              b.model.stats().wr == 1 && b.model.stats().rd == 1 &&
              b.model.stats().row_cmds[int(RowCmd::kAct)] == 1,
          "statistics count bursts and commands");
  }
  {
    Ddr5Config config = quiet_config();
    config.read_latency = 3;
    Bench b(config);
    Ddr5Loc a{0, 0, 0, 7, 1};
    Ddr5Loc c{0, 1, 0, 7, 2};
    uint64_t beats_a[kDdr5BeatsPerBurst];
    uint64_t beats_c[kDdr5BeatsPerBurst];
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      beats_a[k] = test_beat(100, k);
      beats_c[k] = test_beat(200, k);
    }
    b.model.write_raw(a, beats_a);
    b.model.write_raw(c, beats_c);
    b.act(0, 0, 0, 0, 7);
    b.act(2, 0, 1, 0, 7);
    b.rd(7, 0, 0, 0, 1);
    b.rd(9, 0, 1, 0, 2);
    b.run_plan();
    bool ok = b.returns.size() == 4 && b.returns[0].first == 10 && b.returns[3].first == 13;
    ok = ok && b.returns[0].second.rddata.beat(0) == beats_a[0] && b.returns[1].second.rddata.beat(7) == beats_a[15] &&
         b.returns[2].second.rddata.beat(0) == beats_c[0] && b.returns[3].second.rddata.beat(7) == beats_c[15];
    check(ok, "back-to-back reads return in order at latency 3");
  }
  {
    Ddr5Config config = quiet_config();
    config.read_jitter = 5;
    Bench b(config);
    for (int i = 0; i < 8; ++i) {
      b.act(uint64_t(2 * i), 0, i, 0, 9);
    }
    for (int i = 0; i < 8; ++i) {
      b.rd(30 + uint64_t(2 * i), 0, i, 0, i);
    }
    b.run_plan();
    bool ok = b.returns.size() == 16;
    for (size_t i = 0; ok && i < 16; i += 2) {
      int bg = int(i / 2);
      ok = b.returns[i + 1].first == b.returns[i].first + 1 &&
           b.returns[i].second.rddata.beat(0) ==
               Ddr5Model::default_beat(config.pattern_seed, 0, Ddr5Loc{0, bg, 0, 9, bg}, 0);
    }
    check(ok, "jittered reads keep order and pairs, unwritten data follows the pattern");
  }
  {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.col(5, true, 0, 0, 0, 0, false);
    PhyOut& first = b.plan[9];
    first.wrdata_valid = true;
    PhyOut& second = b.plan[10];
    second.wrdata_valid = true;
    b.run_plan();
    expect_rule("write data one cycle early", b, "WRDATA");
  }
  {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.col(5, true, 0, 0, 0, 0, false);
    b.plan[10].wrdata_valid = true;
    b.run_plan();
    expect_rule("second write-data cycle missing", b, "WRDATA");
  }
  {
    Bench b;
    b.plan[30].wrdata_valid = true;
    b.run_plan();
    expect_rule("write data with no WR", b, "WRDATA");
  }
  {
    Ddr5Config config = quiet_config();
    config.write_latency = 7;
    Bench b(config);
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0);
    b.run_plan();
    expect_clean("write data at a write latency of 7", b);
  }
  {
    Ddr5Config config = quiet_config();
    config.zero_fill = true;
    Ddr5Model model(config);
    uint64_t raw[kDdr5BeatsPerBurst];
    model.read_raw(Ddr5Loc{0, 3, 3, 65535, 63}, raw);
    bool zero = true;
    for (uint64_t beat : raw) {
      zero = zero && beat == 0;
    }
    check(zero && !model.written(Ddr5Loc{0, 3, 3, 65535, 63}), "zero fill reads unwritten data as zero");
  }
  {
    Bus320 bus;
    for (int j = 0; j < 8; ++j) {
      bus.set_beat(j, 0xFF00000000ull | uint64_t(j));
    }
    bool ok = true;
    for (int j = 0; j < 8; ++j) {
      ok = ok && bus.beat(j) == (0xFF00000000ull | uint64_t(j));
    }
    ok = ok && (bus.word[0] & 0xFFFFFFFFFFull) == 0xFF00000000ull && (bus.word[0] >> 40) == 1;
    check(ok, "bus beat j sits at bits 40j to 40j+39");
  }
}

// Reset behaviour
void test_reset() {
  std::printf("-- reset\n");

  for (bool keep : {true, false}) {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.rd(5, 0, 0, 0);
    b.run_to(7);
    b.model.controller_reset(keep);
    b.run_to(40);
    check((b.returns.size() == 2) == keep,
          std::string("scheduled read data ") + (keep ? "returns" : "is dropped") + " after reset");
    check(!b.model.bank_open(0, 0, 0), "reset closes the banks");
    b.rd(41, 0, 0, 0);
    b.run_plan();
    expect_rule("RD after reset without ACT", b, "STATE");
  }
  {
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.col(5, true, 0, 0, 0, 0, false);
    b.run_to(7);
    b.model.controller_reset(false);
    b.run_to(40);
    expect_clean("write data owed before reset is not expected after it", b);
  }
  {
    // Store an old line, reset between a WR and its data
    const Ddr5Loc loc{0, 2, 1, 10, 7};
    uint64_t old_line[kDdr5BeatsPerBurst];
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      old_line[k] = test_beat(5, k);
    }
    std::vector<std::vector<uint64_t>> stored;
    for (uint64_t seed : {1, 1, 2}) {
      Ddr5Config config = quiet_config();
      config.undefined_seed = seed;
      Bench b(config);
      b.model.write_raw(loc, old_line);
      b.act(0, 0, 2, 1, 10);
      b.col(5, true, 0, 2, 1, 7, false);
      b.run_to(7);
      b.model.controller_reset(false);
      const std::vector<Ddr5Loc> lost = b.model.lost_writes();
      check(lost.size() == 1 && lost[0].bg == 2 && lost[0].bank == 1 && lost[0].row == 10 && lost[0].col == 7,
            "the WR without its data is a lost write after reset", std::to_string(lost.size()));
      b.run_to(40);
      expect_clean("a lost write", b);
      uint64_t now[kDdr5BeatsPerBurst];
      b.model.read_raw(loc, now);
      int same = 0;
      for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
        same += now[k] == old_line[k];
      }
      check(same == 0 && b.model.undefined_stores() == 2 && b.model.lost_writes().empty(),
            "a lost write leaves no beat of the old line (seed " + std::to_string(seed) + ")",
            std::to_string(same) + " beats kept, " + std::to_string(b.model.undefined_stores()) + " stores");
      stored.emplace_back(now, now + kDdr5BeatsPerBurst);
    }
    check(stored[0] == stored[1] && stored[0] != stored[2], "the bytes of a lost write follow its seed only");
  }
  {
    // Reset between the two data cycles of a WR
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0, 0, false, 3);
    b.run_to(11);
    b.model.controller_reset(false);
    b.plan.erase(11);
    b.run_to(40);
    uint64_t now[kDdr5BeatsPerBurst];
    b.model.read_raw(Ddr5Loc{0, 0, 0, 10, 0}, now);
    int first = 0;
    int second = 0;
    for (int k = 0; k < kDdr5BeatsPerCycle; ++k) {
      first += now[k] == test_beat(3, k);
      second += now[k + kDdr5BeatsPerCycle] == test_beat(3, k + kDdr5BeatsPerCycle);
    }
    expect_clean("a reset between the data cycles of a WR", b);
    check(first == kDdr5BeatsPerCycle && second == 0 && b.model.undefined_stores() == 1,
          "the first half is stored and the second half is undefined",
          std::to_string(first) + " and " + std::to_string(second) + " beats match");
  }
  {
    // Data for a WR from before the reset is flagged
    Bench b;
    b.act(0, 0, 0, 0, 10);
    b.wr(5, 0, 0, 0);
    b.run_to(7);
    b.model.controller_reset(false);
    b.run_to(40);
    expect_rule("write data after reset for a WR before it", b, "WRDATA");
    check(b.model.undefined_stores() == 0, "data that comes for a lost write is stored");
  }
  {
    // Lines left holding an isolation pattern are undefined after the reset
    Bench b;
    uint64_t pattern[kDdr5BeatsPerBurst];
    uint64_t complement[kDdr5BeatsPerBurst];
    uint64_t near[kDdr5BeatsPerBurst];
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      pattern[k] = 0x03ull << 32;
      complement[k] = ~pattern[k] & ((1ull << 40) - 1);
      near[k] = pattern[k];
    }
    near[9] ^= 1ull << 17;
    uint64_t other[kDdr5BeatsPerBurst];
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) other[k] = test_beat(4, k);
    const Ddr5Loc a{0, 1, 2, 33, 4};
    const Ddr5Loc c{0, 6, 0, 90, 63};
    b.model.write_raw(a, pattern);
    b.model.write_raw(c, complement);
    b.model.write_raw(Ddr5Loc{0, 3, 3, 12, 8}, near);
    b.model.write_raw(Ddr5Loc{0, 3, 3, 12, 9}, other);
    b.model.controller_reset(false);
    const std::vector<Ddr5Loc> left = b.model.lost_writes();
    int found = 0;
    for (const Ddr5Loc& loc : left)
      for (const Ddr5Loc& want : {a, c})
        found += loc.rank == want.rank && loc.bg == want.bg && loc.bank == want.bank && loc.row == want.row &&
                 loc.col == want.col;
    check(left.size() == 2 && found == 2, "lines holding pattern A or its complement are undefined after a reset",
          std::to_string(left.size()) + " lines, " + std::to_string(found) + " of them patterns");
  }
  {
    Bench b;
    b.row(0, RowCmd::kSre);
    b.run_to(10);
    b.model.controller_reset(false);
    b.act(20, 0, 0, 0, 10);
    b.run_plan();
    check(b.model.in_self_refresh(0), "self-refresh survives reset");
    expect_rule("ACT before SRX after reset in self-refresh", b, "STATE");
  }
  {
    Bench b;
    uint64_t beats[kDdr5BeatsPerBurst];
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      beats[k] = test_beat(9, k);
    }
    b.model.write_raw(Ddr5Loc{0, 4, 2, 1000, 3}, beats);
    b.model.force_self_refresh(0);
    b.model.controller_reset(false);
    b.model.start_refresh_clock();
    b.row(10, RowCmd::kSrx);
    b.act(108, 0, 4, 2, 1000);
    b.rd(113, 0, 4, 2, 3);
    b.run_plan();
    expect_clean("resume by SRX after a power loss", b);
    check(b.returns.size() == 2 && b.returns[0].second.rddata.beat(0) == beats[0],
          "data survives self-refresh and reset");
  }
}

// Refresh debt
void test_refresh() {
  std::printf("-- refresh debt\n");
  const uint64_t interval = 1248;

  {
    Bench b;
    b.model.start_refresh_clock();
    for (uint64_t i = 1; i <= 30; ++i) {
      b.row(i * interval, RowCmd::kRefAb);
    }
    b.run_plan();
    expect_clean("REFab every tREFI", b);
    check(b.model.refresh_debt(0) <= 1, "debt stays near zero");
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    b.run_to(6 * interval - 1);
    expect_clean("five intervals without refresh", b);
    b.run_to(6 * interval);
    expect_rule("six intervals without refresh", b, "REFDEBT");
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    for (uint64_t i = 0; i < 5; ++i) {
      b.row(5 * interval + 100 * i, RowCmd::kRefAb);
    }
    for (uint64_t i = 6; i <= 20; ++i) {
      b.row(i * interval + 600, RowCmd::kRefAb);
    }
    b.run_plan();
    expect_clean("four postponed refreshes caught up", b);
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    for (uint64_t i = 1; i <= 12; ++i) {
      for (int index = 0; index < 4; ++index) {
        b.row(i * interval + 20 * uint64_t(index), RowCmd::kRefSb, 0, 0, index);
      }
    }
    b.run_plan();
    expect_clean("four REFsb every tREFI", b);
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    for (uint64_t i = 1; i <= 12; ++i) {
      for (int index = 0; index < 3; ++index) {
        b.row(i * interval + 20 * uint64_t(index), RowCmd::kRefSb, 0, 0, index);
      }
    }
    b.run_plan();
    expect_rule("bank index 3 never refreshed", b, "REFDEBT");
  }
  {
    Bench b;
    b.row(0, RowCmd::kRefSb, 0, 0, 0);
    b.row(50, RowCmd::kRefSb, 0, 0, 1);
    b.row(100, RowCmd::kRefSb, 0, 0, 0);
    b.run_plan();
    expect_rule("REFsb to one bank index twice in a set", b, "REFSB_ORDER");
  }
  {
    Bench b;
    b.row(0, RowCmd::kRefSb, 0, 0, 2);
    b.row(11, RowCmd::kRefSb, 0, 0, 0);
    b.row(22, RowCmd::kRefSb, 0, 0, 3);
    b.row(33, RowCmd::kRefSb, 0, 0, 1);
    b.row(120, RowCmd::kRefAb);
    b.row(220, RowCmd::kRefSb, 0, 0, 2);
    b.run_plan();
    expect_clean("REFsb set in any order, then REFab", b);
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    for (uint64_t i = 0; i < 5; ++i) {
      b.row(10 + 100 * i, RowCmd::kRefAb);
    }
    b.run_plan();
    expect_clean("five pulled-in refreshes", b);
    b.row(b.model.cycle() + 10, RowCmd::kRefAb);
    b.run_plan();
    expect_rule("sixth pulled-in refresh", b, "REFPULLIN");
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    b.row(10, RowCmd::kSre);
    b.row(20 * interval, RowCmd::kSrx);
    b.run_plan();
    expect_clean("self-refresh holds the debt clock", b);
  }
  {
    Bench b;
    b.run_to(10 * interval);
    expect_clean("no debt before the refresh clock starts", b);
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    b.row(4 * interval + 10, RowCmd::kSre);
    b.row(4 * interval + 20, RowCmd::kSrx);
    b.run_to(10 * interval - 1);
    expect_clean("debt of four intervals is dropped at SRX", b);
    b.run_to(10 * interval + 100);
    expect_rule("six intervals after SRX without refresh", b, "REFDEBT");
  }
  {
    Bench b;
    b.model.start_refresh_clock();
    b.row(3 * interval, RowCmd::kSre);
    b.row(3 * interval + 10, RowCmd::kSrx);
    for (uint64_t i = 0; i < 5; ++i) {
      b.row(3 * interval + 200 + 100 * i, RowCmd::kRefAb);
    }
    b.run_plan();
    expect_clean("five refreshes pulled in after SRX", b);
    b.row(b.model.cycle() + 10, RowCmd::kRefAb);
    b.run_plan();
    expect_rule("sixth refresh pulled in after SRX", b, "REFPULLIN");
  }
  {
    Bench b;
    b.row(0, RowCmd::kRefSb, 0, 0, 0);
    b.row(50, RowCmd::kRefSb, 0, 0, 1);
    b.row(100, RowCmd::kSre);
    b.row(110, RowCmd::kSrx);
    b.row(210, RowCmd::kRefSb, 0, 0, 0);
    b.run_plan();
    expect_clean("REFsb set starts empty after SRX", b);
  }
}

// Row-hammer victims
void test_row_hammer() {
  std::printf("-- row hammer\n");

  auto hammer = [](Bench& b, uint64_t start, int row, int count) {
    uint64_t at = start;
    for (int i = 0; i < count; ++i) {
      b.act(at, 0, 1, 2, row);
      b.pre(at + 11, 0, 1, 2);
      at += 17;
    }
    return at;
  };

  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 10;
    Bench b(config);
    hammer(b, 0, 100, 10);
    b.run_plan();
    expect_clean("ten ACTs at threshold 10", b);
    check(b.model.victim_count(0, 1, 2, 101, -1) == 10 && b.model.victim_count(0, 1, 2, 98, 2) == 10,
          "victims at distance one and two count the aggressor");
    hammer(b, b.model.cycle(), 100, 1);
    b.run_plan();
    expect_rule("eleventh ACT at threshold 10", b, "RH");
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 10;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 8);
    at = hammer(b, at, 101, 1);
    at = hammer(b, at, 99, 1);
    at = hammer(b, at, 98, 1);
    at = hammer(b, at, 102, 1);
    hammer(b, at, 100, 8);
    b.run_plan();
    expect_clean("victim ACTs restore the victims", b);
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 15;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    for (int i = 0; i < 13; ++i) {
      b.row(at + 100 * uint64_t(i), RowCmd::kRefAb);
    }
    hammer(b, at + 1400, 100, 10);
    b.run_plan();
    expect_clean("periodic refresh passing the victims clears them", b);
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 15;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    for (int i = 0; i < 12; ++i) {
      b.row(at + 100 * uint64_t(i), RowCmd::kRefAb);
    }
    hammer(b, at + 1400, 100, 10);
    b.run_plan();
    expect_rule("periodic refresh short of the victims", b, "RH");
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 15;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    for (int i = 0; i < 13 * 4; ++i) {
      b.row(at + 11 * uint64_t(i), RowCmd::kRefSb, 0, 0, i % 4);
    }
    hammer(b, at + 13 * 44 + 50, 100, 10);
    b.run_plan();
    expect_clean("thirteen REFsb sets clear the victims", b);
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 15;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    for (int i = 0; i < 12 * 4; ++i) {
      b.row(at + 11 * uint64_t(i), RowCmd::kRefSb, 0, 0, i % 4);
    }
    hammer(b, at + 13 * 44 + 50, 100, 10);
    b.run_plan();
    expect_rule("twelve REFsb sets fall short of the victims", b, "RH");
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 5;
    Bench b(config);
    b.model.set_row_remap(100, 5000);
    hammer(b, 0, 100, 6);
    b.run_plan();
    expect_rule("remapped aggressor", b, "RH");
    check(b.model.victim_count(0, 1, 2, 5001, -1) == 6 && b.model.victim_count(0, 1, 2, 101, -1) == 0,
          "remapped aggressor hits its physical neighbors");
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 5;
    Bench b(config);
    b.model.set_row_remap(101, 7000);
    b.model.set_row_remap(102, 7001);
    b.model.set_row_remap(9000, 102);
    hammer(b, 0, 100, 6);
    b.run_plan();
    check(b.model.count_rule("RH") == 3 && b.model.victim_count(0, 1, 2, 101, -1) == 0 &&
              b.model.victim_count(0, 1, 2, 102, -2) == 6 && b.model.victim_count(0, 1, 2, 99, 1) == 6,
          "a physical row remapped away and named by no entry is no victim", rules_seen(b.model));
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 10;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    b.row(at, RowCmd::kSre);
    b.row(at + 300 * 1248, RowCmd::kSrx);
    hammer(b, at + 300 * 1248 + 100, 100, 10);
    b.run_plan();
    expect_clean("self-refresh refreshes rows", b);
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 10;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    b.row(at, RowCmd::kSre);
    b.row(at + 2 * 1248 + 5, RowCmd::kSrx);
    hammer(b, at + 2 * 1248 + 200, 100, 1);
    b.run_plan();
    expect_rule("two intervals of self-refresh cover rows 0 to 15 only", b, "RH");
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 10;
    Bench b(config);
    uint64_t at = hammer(b, 0, 100, 10);
    b.row(at, RowCmd::kSre);
    b.row(at + 13 * 1248 + 5, RowCmd::kSrx);
    hammer(b, at + 13 * 1248 + 200, 100, 10);
    b.run_plan();
    expect_clean("thirteen intervals of self-refresh reach the victims", b);
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 10;
    Bench b(config);
    hammer(b, 0, 30000, 10);
    b.run_plan();
    b.model.force_self_refresh(0);
    b.model.controller_reset(false);
    b.row(b.model.cycle() + 5, RowCmd::kSrx);
    hammer(b, b.model.cycle() + 200, 30000, 10);
    b.run_plan();
    expect_clean("self-refresh of unknown length refreshes every row", b);
  }
  for (int refs : {14, 15}) {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 15;
    config.rows_per_ref = 4096;
    Bench b(config);
    uint64_t at = hammer(b, 0, 60000, 10);
    for (int i = 0; i < refs; ++i) {
      b.row(at + 100 * uint64_t(i), RowCmd::kRefAb);
    }
    hammer(b, at + 100 * 16, 60000, 10);
    b.run_plan();
    if (refs == 15) {
      expect_clean("fifteen REFs of 4096 rows reach row 60001", b);
    } else {
      expect_rule("fourteen REFs of 4096 rows fall short of row 60001", b, "RH");
    }
  }
  {
    Ddr5Config config = quiet_config();
    config.rh_threshold = 15;
    Bench b(config);
    b.model.set_rows_per_ref(8192);
    uint64_t at = hammer(b, 0, 16500, 10);
    std::vector<uint32_t> counts;
    for (int set = 0; set < 3; ++set) {
      at = std::max(at, b.model.cycle());
      for (int index : {0, 1, 3, 2}) {
        b.row(at, RowCmd::kRefSb, 0, 0, index);
        at += 50;
      }
      b.run_plan();
      counts.push_back(b.model.victim_count(0, 1, 2, 16501, -1));
    }
    expect_clean("three REFsb sets of 8192 rows", b);
    check(counts == std::vector<uint32_t>{10, 10, 0},
          "only the third REFsb of bank index 2 reaches row 16501 at 8192 rows per REF");
  }
}

// Faults on reads
void test_faults() {
  std::printf("-- fault injection\n");
  Ddr5Loc loc{0, 3, 1, 777, 5};
  uint64_t beats[kDdr5BeatsPerBurst];
  for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
    beats[k] = test_beat(55, k);
  }

  auto read_twice = [&](Bench& b) {
    b.act(0, 0, 3, 1, 777);
    b.rd(5, 0, 3, 1, 5);
    b.rd(7, 0, 3, 1, 5);
    b.run_plan();
    std::vector<uint64_t> got;
    for (const auto& ret : b.returns) {
      for (int j = 0; j < kDdr5BeatsPerCycle; ++j) {
        got.push_back(ret.second.rddata.beat(j));
      }
    }
    return got;
  };

  {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_transient(0, 2, &loc, 4, 0x81);
    std::vector<uint64_t> got = read_twice(b);
    check(got.size() == 32 && got[4] == (beats[4] ^ (uint64_t(0x81) << 16)) && got[16 + 4] == beats[4] &&
              got[5] == beats[5] && b.model.pending_transients() == 0,
          "transient flip hits the next read only");
  }
  {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_transient(0, 4, nullptr, 0, 0x01);
    std::vector<uint64_t> got = read_twice(b);
    check(got.size() == 32 && got[0] == (beats[0] ^ (uint64_t(1) << 32)) && got[16] == beats[0],
          "transient flip at any location");
  }
  {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_stuck_cell(0, 1, loc, 9, 0xFF, true);
    std::vector<uint64_t> got = read_twice(b);
    uint64_t expect = beats[9] | (uint64_t(0xFF) << 8);
    uint64_t raw[kDdr5BeatsPerBurst];
    b.model.read_raw(loc, raw);
    check(got.size() == 32 && got[9] == expect && got[16 + 9] == expect && raw[9] == beats[9],
          "stuck cell forces every read and leaves the store");
  }
  {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_stuck_lane(0, 0, 3, false);
    std::vector<uint64_t> got = read_twice(b);
    bool ok = got.size() == 32;
    for (int k = 0; ok && k < 32; ++k) {
      ok = got[size_t(k)] == (beats[k % 16] & ~uint64_t(0x08));
    }
    check(ok, "stuck lane clears DQ3 of device 0 on every beat");
  }
  for (DeadMode mode : {DeadMode::kZeros, DeadMode::kOnes, DeadMode::kRandom}) {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_dead_device(0, 3, mode);
    std::vector<uint64_t> got = read_twice(b);
    bool ok = got.size() == 32;
    int differing = 0;
    for (int k = 0; ok && k < 32; ++k) {
      uint64_t other = ~(uint64_t(0xFF) << 24) & kDdr5BeatMask;
      ok = (got[size_t(k)] & other) == (beats[k % 16] & other);
      uint64_t byte = (got[size_t(k)] >> 24) & 0xFF;
      if (mode == DeadMode::kZeros) {
        ok = ok && byte == 0;
      } else if (mode == DeadMode::kOnes) {
        ok = ok && byte == 0xFF;
      }
      differing += byte != ((beats[k % 16] >> 24) & 0xFF);
    }
    check(ok && differing > 8, "dead device mode " + std::to_string(int(mode)) + " drives device 3 only");
  }
  {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_dead_device(0, 2, DeadMode::kZeros, 6);
    std::vector<uint64_t> got = read_twice(b);
    uint64_t dead = beats[3] & ~(uint64_t(0xFF) << 16);
    check(got.size() == 32 && got[3] == beats[3] && got[16 + 3] == dead,
          "a device dying in cycle 6 spares the RD of cycle 5 and not the RD of cycle 7");
  }
  {
    Bench b;
    b.model.write_raw(loc, beats);
    b.model.inject_dead_device(0, 0, DeadMode::kOnes);
    b.model.clear_faults();
    std::vector<uint64_t> got = read_twice(b);
    check(got.size() == 32 && got[0] == beats[0], "clear_faults restores reads");
  }
}

// Long legal stream across both ranks
void test_stream() {
  std::printf("-- legal stream\n");
  Ddr5Config config = quiet_config(2);
  Bench b(config);
  b.model.start_refresh_clock();
  uint64_t at = 0;
  uint64_t tag = 1;
  for (int round = 0; round < 40; ++round) {
    int rank = round % 2;
    for (int bg = 0; bg < 8; ++bg) {
      b.act(at + uint64_t(2 * bg), rank, bg, round % 4, 1000 + round);
    }
    uint64_t col_at = at + 20;
    for (int bg = 0; bg < 8; ++bg) {
      b.wr(col_at + uint64_t(2 * bg), rank, bg, round % 4, bg, false, tag++);
    }
    col_at += 16 + 11;
    for (int bg = 0; bg < 8; ++bg) {
      b.rd(col_at + uint64_t(2 * bg), rank, bg, round % 4, bg, true);
    }
    at = col_at + 16 + 30;
    if (round % 10 == 9) {
      b.row(at, RowCmd::kRefAb, 0);
      b.row(at + 1, RowCmd::kRefAb, 1);
      at += 100;
    }
  }
  b.run_plan();
  expect_clean("interleaved writes, reads with auto-precharge and refresh", b);
  check(b.returns.size() == 40 * 8 * 2, "every read returned");
  check(b.model.stats().bus_busy_cycles() == 40 * 8 * 4, "bus busy cycles count both directions");
}

void test_row_gap() {
  std::printf("-- two-cycle floor after row commands\n");

  // Zero every row timing so that only the floor can fire
  Ddr5Timing zero;
  zero.trcd = zero.trp = zero.tras = zero.trc = zero.trrd_s = zero.trrd_l = zero.tfaw = 0;
  zero.trfc1 = zero.trfcsb = zero.trefsbrd = zero.txp = zero.txs = zero.tcksre = zero.tcpded = zero.tpd = 0;
  const Ddr5Config one_rank = quiet_config();
  const Ddr5Config two_ranks = quiet_config(2);

  gap_test("floor ACT to RD", "ROWGAP", 2, [](Bench& b, int g) {
    b.act(0, 0, 1, 1, 10);
    b.rd(uint64_t(g), 0, 1, 1);
  }, one_rank, zero);
  gap_test("floor ACT to WR", "ROWGAP", 2, [](Bench& b, int g) {
    b.act(0, 0, 1, 1, 10);
    b.wr(uint64_t(g), 0, 1, 1);
  }, one_rank, zero);
  gap_test("floor ACT to PRE", "ROWGAP", 2, [](Bench& b, int g) {
    b.act(0, 0, 2, 3, 10);
    b.pre(uint64_t(g), 0, 2, 3);
  }, one_rank, zero);
  gap_test("floor PRE to ACT of another row", "ROWGAP", 2, [](Bench& b, int g) {
    b.act(0, 0, 2, 3, 10);
    b.pre(4, 0, 2, 3);
    b.act(4 + uint64_t(g), 0, 2, 3, 11);
  }, one_rank, zero);
  gap_test("floor ACT to ACT of another bank group", "ROWGAP", 2, [](Bench& b, int g) {
    b.act(0, 0, 0, 0, 10);
    b.act(uint64_t(g), 0, 5, 0, 10);
  }, one_rank, zero);
  gap_test("floor PREsb to ACT of a closed bank", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kPreSb, 0, 0, 2);
    b.act(uint64_t(g), 0, 6, 2, 10);
  }, one_rank, zero);
  gap_test("floor REFab to ACT", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefAb);
    b.act(uint64_t(g), 0, 4, 1, 10);
  }, one_rank, zero);
  gap_test("floor REFsb to ACT of another bank index", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 0);
    b.act(uint64_t(g), 0, 3, 1, 10);
  }, one_rank, zero);
  gap_test("floor REFsb to REFsb", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kRefSb, 0, 0, 0);
    b.row(uint64_t(g), RowCmd::kRefSb, 0, 0, 1);
  }, one_rank, zero);
  gap_test("floor PDE to PDX", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(uint64_t(g), RowCmd::kPdx);
  }, one_rank, zero);
  gap_test("floor PDX to ACT", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kPde);
    b.row(4, RowCmd::kPdx);
    b.act(4 + uint64_t(g), 0, 0, 0, 10);
  }, one_rank, zero);
  gap_test("floor SRE to SRX", "ROWGAP", 2, [](Bench& b, int g) {
    b.row(0, RowCmd::kSre);
    b.row(uint64_t(g), RowCmd::kSrx);
  }, one_rank, zero);

  // Commands to other banks and ranks may follow in the next cycle
  {
    Bench b(two_ranks, zero);
    b.act(0, 0, 1, 0, 10);
    b.act(4, 0, 1, 1, 10);
    b.rd(5, 0, 1, 0);
    b.act(5, 1, 1, 1, 10);
    b.pre(6, 0, 1, 1);
    b.act(7, 0, 3, 3, 12);
    b.row(10, RowCmd::kPreSb, 1, 0, 1);
    b.act(11, 1, 2, 2, 13);
    b.run_plan();
    expect_clean("floor spares other banks and the other rank's ACT", b);
  }

  // A column command in the cycle of a row command to its bank
  {
    Bench b(one_rank, zero);
    b.act(0, 0, 1, 1, 10);
    b.pre(6, 0, 1, 1);
    b.rd(6, 0, 1, 1);
    b.run_plan();
    expect_rule("floor RD in the cycle of a PRE to its bank", b, "ROWGAP");
  }

  // Switched off, the zeroed timings pass the next cycle
  {
    Ddr5Config off = one_rank;
    off.row_gap = 0;
    Bench b(off, zero);
    b.act(0, 0, 1, 1, 10);
    b.rd(1, 0, 1, 1);
    b.act(1, 0, 2, 1, 10);
    b.row(2, RowCmd::kRefSb, 0, 0, 0);
    b.act(3, 0, 4, 2, 11);
    b.run_plan();
    expect_clean("floor off at zero timings", b);
  }
}

void test_write_floor() {
  std::printf("-- write data before a RD of the rank or a PRE of the bank\n");

  // Shorten the WR to RD and WR to PRE timings so that only the floor can fire
  Ddr5Timing short_write;
  short_write.twtr_s = short_write.twtr_l = short_write.twr = -(short_write.cwl + short_write.burst);
  const Ddr5Config one_rank = quiet_config();
  const int floor = one_rank.write_latency + one_rank.write_floor;

  gap_test("write floor WR to RD same bank", "WRFLOOR", floor, [](Bench& b, int g) {
    b.act(0, 0, 2, 1, 10);
    b.wr(8, 0, 2, 1, 4);
    b.rd(8 + uint64_t(g), 0, 2, 1, 4);
  }, one_rank, short_write);
  gap_test("write floor WR to RD other bank group", "WRFLOOR", floor, [](Bench& b, int g) {
    b.act(0, 0, 2, 1, 10);
    b.act(2, 0, 6, 0, 10);
    b.wr(8, 0, 2, 1);
    b.rd(8 + uint64_t(g), 0, 6, 0);
  }, one_rank, short_write);
  gap_test("write floor WR to PRE", "WRFLOOR", floor, [](Bench& b, int g) {
    b.act(0, 0, 3, 2, 10);
    b.wr(12, 0, 3, 2);
    b.pre(12 + uint64_t(g), 0, 3, 2);
  }, one_rank, short_write);
  gap_test("write floor WR to PREsb", "WRFLOOR", floor, [](Bench& b, int g) {
    b.act(0, 0, 3, 2, 10);
    b.wr(12, 0, 3, 2);
    b.row(12 + uint64_t(g), RowCmd::kPreSb, 0, 0, 2);
  }, one_rank, short_write);
  gap_test("write floor WR to PREab", "WRFLOOR", floor, [](Bench& b, int g) {
    b.act(0, 0, 3, 2, 10);
    b.wr(12, 0, 3, 2);
    b.row(12 + uint64_t(g), RowCmd::kPreAb);
  }, one_rank, short_write);

  // The floor follows the write latency
  Ddr5Config long_latency = one_rank;
  long_latency.write_latency = 13;
  gap_test("write floor WR to RD at write latency 13", "WRFLOOR", 16, [](Bench& b, int g) {
    b.act(0, 0, 1, 1, 10);
    b.wr(8, 0, 1, 1);
    b.rd(8 + uint64_t(g), 0, 1, 1);
  }, long_latency, short_write);
  gap_test("write floor WR to PRE at write latency 13", "WRFLOOR", 16, [](Bench& b, int g) {
    b.act(0, 0, 1, 1, 10);
    b.wr(8, 0, 1, 1);
    b.pre(8 + uint64_t(g), 0, 1, 1);
  }, long_latency, short_write);

  // Auto-precharge counts where the model applies it, which is WR + tWR
  // here: 4 * 8 - 2 nCK from the WR meets the floor, one nCK less does not
  for (int offset = 0; offset < 2; ++offset) {
    Ddr5Timing timing = short_write;
    timing.twr = 4 * floor - 2 - timing.cwl - timing.burst - offset;
    Bench b(one_rank, timing);
    b.act(0, 0, 4, 3, 10);
    b.wr(20, 0, 4, 3, 0, true);
    b.run_plan();
    if (offset == 0) {
      expect_clean("write floor WRA with its auto-precharge at the floor", b);
    } else {
      expect_rule("write floor WRA with its auto-precharge one nCK short", b, "WRFLOOR");
    }
  }

  // Other banks, the other rank and a closed bank are free
  {
    Ddr5Config two_ranks = quiet_config(2);
    Bench b(two_ranks, short_write);
    b.act(0, 0, 1, 1, 10);
    b.act(2, 0, 1, 2, 10);
    b.act(4, 1, 5, 0, 10);
    b.wr(10, 0, 1, 1);
    b.rd(13, 1, 5, 0);
    b.pre(14, 0, 1, 2);
    b.pre(15, 0, 6, 1);
    b.row(18, RowCmd::kPreSb, 1, 0, 0);
    b.run_plan();
    expect_clean("write floor spares other banks, the other rank and closed banks", b);
  }

  // At the reference timing set every WR timing meets the floor
  {
    Bench b;
    b.act(0, 0, 1, 1, 10);
    b.act(2, 0, 5, 1, 10);
    b.wr(8, 0, 1, 1);
    b.rd(16, 0, 5, 1);
    b.rd(19, 0, 1, 1, 0, true);
    b.wr(24, 0, 5, 1, 0, true);
    b.run_plan();
    expect_clean("write floor at the reference timing set", b);
  }

  // Switched off, a RD and a PRE may follow a WR at once
  {
    Ddr5Config off = one_rank;
    off.write_floor = -1;
    Bench b(off, short_write);
    b.act(0, 0, 1, 1, 10);
    b.act(2, 0, 2, 1, 10);
    b.wr(8, 0, 1, 1);
    b.rd(9, 0, 2, 1);
    b.pre(11, 0, 1, 1);
    b.run_plan();
    expect_clean("write floor off", b);
  }
}

}  // namespace

int main() {
  test_timing();
  test_state();
  test_data();
  test_reset();
  test_refresh();
  test_row_hammer();
  test_faults();
  test_stream();
  test_row_gap();
  test_write_floor();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
