// Reset and start-up tests

#include "test_util.h"

using namespace tests;

// A reset with reads in flight, stray read data after it, and accesses right after enable
TB_TEST(reset_mid_traffic) {
  if (!tb.start()) return;
  const uint64_t base = 0x60000;
  for (int i = 0; i < 128; ++i) tb.axi.write_line(i % 8, base + i, tb::random_line(tb.rng));
  tb.drain();
  tb.wait_idle_status();

  for (int round = 0; round < 3 && !tb.stop_requested(); ++round) {
    // Reads and writes in flight when the reset comes
    for (int i = 0; i < 48; ++i) read_line(tb, i % 8, base + tb.rng() % 128);
    for (int i = 0; i < 8; ++i) tb.axi.write_line(8, base + 200 + i, tb::random_line(tb.rng));
    bool in_flight = false;
    tb.wait_for([&] {
      for (auto& model : tb.ddr) in_flight = in_flight || model->reads_in_flight() > 0;
      return in_flight;
    }, 2000, "reads at the PHY");
    tb.run(tb.rng() % 3);
    tb.progress("reset_mid_traffic: reset with %zu reads outstanding", tb.axi.reads_outstanding());
    tb.reset(4 + static_cast<int>(tb.rng() % 4), true);

    // The first APB access goes out in the first cycle after reset
    const uint32_t id = tb.reg_read(tb::reg::kId);
    tb.check(id == tb::reg::kIdReset, "ID right after reset reads 0x%08x", id);

    // Accesses are waiting when the controller is enabled, so the first one meets the first ready
    for (int i = 0; i < 16; ++i) read_line(tb, i % 4, base + tb.rng() % 128);
    tb.axi.write_line(5, base + 300 + round, tb::random_line(tb.rng));
    tb.program_timing();
    tb.enable(false);
    tb.drain();
  }
  for (int i = 0; i < 128; ++i) read_line(tb, i % 8, base + i);
  tb.drain();
}

// Held init-done delays the start, and an access waits at the port until the controller runs
TB_TEST(start_first_cycle) {
  tb.reset();
  tb.phy_pins.init_done = false;
  tb::StartConfig config;
  config.wait_running = false;
  const uint64_t line = 0x70000;
  tb.axi.write_line(3, line, tb::random_line(tb.rng));
  read_line(tb, 4, line);
  if (!tb.start(config)) return;
  tb.run(200);
  tb.check(tb.axi.writes_done == 0 && tb.axi.reads_done == 0, "traffic completed before PHY init-done");
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check(!(status & tb::reg::kStatusRunning), "STATUS.RUNNING set before PHY init-done (0x%08x)", status);
  tb.phy_pins.init_done = true;
  tb.drain();
  tb.check((tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0, "STATUS.RUNNING clear after start");
}

// Locked registers refuse writes while enabled, and unknown addresses get PSLVERR
TB_TEST(registers) {
  if (!tb.start()) return;
  bool slverr = false;
  const uint32_t before = tb.apb.read(tb::reg::kTimingBase, &slverr);
  tb.apb.write(tb::reg::kTimingBase, before + 1, &slverr);
  tb.check(slverr, "write to T_RCD while enabled got no PSLVERR");
  const uint32_t after = tb.reg_read(tb::reg::kTimingBase);
  tb.check(after == before, "T_RCD changed from %u to %u while enabled", before, after);
  const uint32_t unknown = tb.apb.read(0x0B0, &slverr);
  tb.check(slverr && unknown == 0, "read of an unlisted address: PSLVERR %d data 0x%08x", slverr, unknown);

  // Disable, wait for idle, rewrite a timing register and enable again
  tb.disable();
  tb.wait_idle_status();
  tb.apb.write(tb::reg::kTimingBase, before, &slverr);
  tb.check(!slverr, "write to T_RCD while disabled got PSLVERR");
  tb.enable(false);
  tb.axi.write_line(0, 0x800, tb::random_line(tb.rng));
  tb.drain();
  read_line(tb, 0, 0x800);
  tb.drain();
}

// STATUS.IDLE is set only after the last column command and its write data have left
TB_TEST(idle_status) {
  if (!tb.start()) return;
  no_backpressure(tb);
  for (int round = 0; round < 8 && !tb.stop_requested(); ++round) {
    for (int i = 0; i < 8 + 4 * round; ++i) tb.axi.write_line(0, 0xa0000 + 64 * round + i, tb::random_line(tb.rng));
    if (round % 2) tb.axi.write_bytes(1, (0xa0000 + 64 * round) * 64 + 9, {1, 2, 3});
    tb.drain();
    const uint64_t start = tb.cycle;
    while (!(tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIdle) && !tb.stop_requested()) {
      if (tb.cycle - start > 20000) {
        tb.error("STATUS.IDLE not set within 20000 cycles");
        return;
      }
    }
    const uint64_t idle_seen = tb.cycle;
    for (int i = 0; i < 32 && !tb.stop_requested(); ++i) {
      tb.tick();
      for (int s = 0; s < tb.build.num_subch; ++s) {
        const qz::PhyOut& out = tb.phy_pins.out[s];
        tb.check(!out.col_valid && !out.wrdata_valid,
                 "subchannel %d: %s %llu cycles after STATUS.IDLE read 1", s,
                 out.col_valid ? "column command" : "write data",
                 static_cast<unsigned long long>(tb.cycle - idle_seen));
      }
    }
    tb.progress("idle_status: round %d, STATUS.IDLE at cycle %llu", round, static_cast<unsigned long long>(idle_seen));
  }
}
