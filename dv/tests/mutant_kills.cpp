// Tests added for surviving mutants

#include <cstdint>
#include <vector>

#include "test_util.h"

using namespace tests;

// STATUS.IDLE stays 0 while read data waits for its R handshake
TB_TEST(idle_status_reads) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const uint64_t base_line = 0x2a0000;

  // Write the lines that the rounds read
  for (int i = 0; i < 16; ++i) tb.axi.write_line(i % 4, base_line + i, tb::random_line(tb.rng));
  tb.drain();
  if (!tb.wait_idle_status()) return;

  for (int round = 0; round < 6 && !tb.stop_requested(); ++round) {
    // Hold R low, so the read data stays in the controller
    tb.axi.rready_low = 100;
    const int reads = 1 + 3 * (round % 3);
    for (int i = 0; i < reads; ++i) read_line(tb, i % 4, base_line + (round + 5 * i) % 16);
    if (!tb.wait_for([&] { return tb.axi.queued_ar() == 0; }, 2000, "the AR handshakes")) return;

    // Poll STATUS while the data returns from the PHY and waits at R
    const uint64_t held_from = tb.cycle;
    int polls = 0;
    while (tb.cycle - held_from < 600 && !tb.stop_requested()) {
      const uint32_t status = tb.reg_read(tb::reg::kStatus);
      tb.check(!(status & tb::reg::kStatusIdle), "round %d: STATUS.IDLE read 1 with %zu reads waiting for R, %llu cycles after the last AR",
               round, tb.axi.reads_outstanding(), static_cast<unsigned long long>(tb.cycle - held_from));
      ++polls;
      tb.run(static_cast<uint64_t>(tb.rng() % 24));
    }
    tb.check(tb.axi.reads_outstanding() == static_cast<size_t>(reads), "round %d: %zu of %d reads finished with R held low",
             round, static_cast<size_t>(reads) - tb.axi.reads_outstanding(), reads);

    // Release R, and STATUS.IDLE must follow once every beat is handed over
    tb.axi.rready_low = round % 2 ? 50 : 0;
    tb.drain();
    if (!tb.wait_idle_status()) return;
    tb.progress("idle_status_reads: round %d, %d reads held, %d STATUS polls with IDLE clear", round, reads, polls);
  }
}
