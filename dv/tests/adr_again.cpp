// ADR requested again after it fell

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "adr_util.h"

using namespace tests;

namespace {

// Rank states against the ports, every cycle. o_adr_done may be high only
// while the device models hold every rank in self-refresh, and an AXI ready
// only once every rank is out of it and T_XS has passed since its SRX.
class RankWatch {
 public:
  explicit RankWatch(tb::Tb& tb) : tb_(tb), all_(rank_bits(tb)) {
    tb_.on_tick = [this] { sample(); };
  }
  ~RankWatch() { tb_.on_tick = nullptr; }

  uint64_t done_rises = 0;
  uint64_t srx_count = 0;
  uint64_t sre_count = 0;
  uint64_t last_ready = qz::kNever;
  uint64_t done_faults = 0;
  uint64_t ready_faults = 0;

  uint64_t last_srx(int bit) const { return srx_[bit]; }

 private:
  void sample() {
    const uint64_t now = tb_.cycle;
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (!out.row_valid) continue;
      const int bit = 2 * s + out.row_rank;
      if (out.row_cmd == static_cast<uint8_t>(qz::RowCmd::kSrx)) {
        srx_[bit] = now;
        ++srx_count;
      } else if (out.row_cmd == static_cast<uint8_t>(qz::RowCmd::kSre)) {
        ++sre_count;
      }
    }
    const uint32_t asleep = ranks_in_self_refresh(tb_);

    // Report the first bad cycle of each o_adr_done pulse
    if (tb_.misc.adr_done) {
      if (!done_) ++done_rises;
      if (asleep != all_ && !done_reported_) {
        done_reported_ = true;
        ++done_faults;
        tb_.error("o_adr_done high with ranks 0x%x in self-refresh, expected 0x%x (pulse %llu)", asleep, all_,
                  static_cast<unsigned long long>(done_rises));
      }
    } else {
      done_reported_ = false;
    }
    done_ = tb_.misc.adr_done;

    // Report the first bad cycle of each run of ready cycles
    const bool ready = tb_.axi_pins.awready || tb_.axi_pins.arready;
    if (ready) {
      last_ready = now;
      std::string why;
      char text[160];
      if (asleep != 0) {
        std::snprintf(text, sizeof text, "ranks 0x%x still in self-refresh", asleep);
        why = text;
      }
      for (int bit = 0; bit < 4 && why.empty(); ++bit)
        if (srx_[bit] != qz::kNever && now - srx_[bit] < xs_) {
          std::snprintf(text, sizeof text, "rank bit %d had its SRX %llu cycles before, T_XS %llu", bit,
                        static_cast<unsigned long long>(now - srx_[bit]), static_cast<unsigned long long>(xs_));
          why = text;
        }
      if (!why.empty() && !ready_reported_) {
        ready_reported_ = true;
        ++ready_faults;
        tb_.error("AXI ready high (AW %d, AR %d): %s", tb_.axi_pins.awready, tb_.axi_pins.arready, why.c_str());
      }
    } else {
      ready_reported_ = false;
    }
  }

  tb::Tb& tb_;
  const uint32_t all_;
  const uint64_t xs_ = tb::reg::kTimingReset[tb::reg::kXs];
  std::array<uint64_t, 4> srx_{{qz::kNever, qz::kNever, qz::kNever, qz::kNever}};
  bool done_ = false;
  bool done_reported_ = false;
  bool ready_reported_ = false;
};

// A few open pages per rank, hit by every request of the test
struct HotPages {
  std::vector<uint64_t> lines;

  explicit HotPages(tb::Tb& tb) {
    for (int s = 0; s < tb.build.num_subch; ++s)
      for (int r = 0; r < tb.build.num_ranks; ++r)
        for (int page = 0; page < 3; ++page)
          for (int col = 0; col < 6; ++col)
            lines.push_back(line_at(tb, s, r, 1 + 3 * page, page % 4, 0x2a0 + page, 8 * col + page));
  }

  uint64_t pick(tb::Tb& tb) const { return lines[tb.rng() % lines.size()]; }
};

void queue_hot(tb::Tb& tb, const HotPages& pages, LineSet& lines, int writes, int reads) {
  for (int i = 0; i < writes; ++i) {
    if (tb.rng() % 3)
      write_full(tb, lines, i % 8, pages.pick(tb));
    else
      write_partial(tb, lines, i % 8, pages.pick(tb));
    if (i < reads) read_line(tb, 8 + i % 4, pages.pick(tb));
  }
}

// Every acknowledged line stored as the reference model holds it, read
// through the backdoor so that no cycle passes. The test sets no mark.
void check_stored(tb::Tb& tb, const LineSet& lines, const char* name) {
  int wrong = 0;
  for (uint64_t line : lines) {
    std::string why;
    if (!tb.line_stored(line, 0, &why) && ++wrong <= 5) tb.error("%s: %s", name, why.c_str());
  }
  tb.check(wrong == 0, "%s: %d of %zu lines not stored at o_adr_done", name, wrong, lines.size());
}

// Drain bound of the reference model, with T_CKSRE, T_XS and one SRX per
// rank added for a drain that follows a short fall
qz::AdrBound drain_bound(tb::Tb& tb, bool again) {
  qz::AdrLoad load;
  load.front_end_lines = static_cast<int>(tb.axi.writes_outstanding());
  load.phy_read_latency = phy_read_latency(tb);
  load.isolations = 0;
  load.sweeps = 0;
  load.power_down = false;
  qz::AdrBound bound = qz::adr_drain_bound(drain_settings(tb), load);
  if (again) {
    const uint64_t wake = tb::reg::kTimingReset[tb::reg::kCksre] + tb::reg::kTimingReset[tb::reg::kXs] +
                          static_cast<uint64_t>(tb.build.num_ranks);
    bound.terms.push_back({"self-refresh exit", "T_CKSRE + T_XS + one SRX per rank", wake});
    bound.total += wake;
  }
  return bound;
}

}  // namespace

// The synchronized request falls for 1 to 4 cycles, and for a few longer
// gaps up to past T_CKSRE + T_XS, a few cycles after o_adr_done, while writes
// wait on AW and reads and writes to a few hot pages are in flight
TB_TEST(adr_request_again) {
  if (!tb.start()) return;
  tb.axi.bready_low = 0;
  RankWatch watch(tb);
  const HotPages pages(tb);
  LineSet lines;
  const char* name = "adr_request_again";
  const int cksre = static_cast<int>(tb::reg::kTimingReset[tb::reg::kCksre]);
  const int xs = static_cast<int>(tb::reg::kTimingReset[tb::reg::kXs]);
  const std::vector<int> gaps = {1, 2, 3, 4, 2, 1, 4, 3, 5, 8, 20, 60, xs, cksre + xs - 1, cksre + xs + 2, 140};

  for (size_t round = 0; round < gaps.size() && !tb.stop_requested(); ++round) {
    const int gap = gaps[round];
    const int aw_gap = tb.axi.aw_gap;
    queue_hot(tb, pages, lines, 24, 10);
    tb.run(5 + tb.rng() % 40);

    // Drain with the first request
    const qz::AdrBound first_bound = drain_bound(tb, false);
    if (adr_raise(tb, first_bound.total, name) == qz::kNever) {
      first_bound.print();
      return;
    }
    tb.wait_for([&] { return tb.axi.writes_unacked() == 0; }, 2000, "the B of every accepted write");
    check_stored(tb, lines, name);
    if (round % 4 == 3) check_adr_done(tb, lines, name);

    // Hold writes on AW through the fall, presented in every cycle
    const size_t accepted_before = tb.axi.writes_done + tb.axi.writes_unacked();
    queue_hot(tb, pages, lines, 8, 4);
    tb.axi.aw_gap = 0;
    tb.run(1 + tb.rng() % 4);

    // Drop the request for the gap, counting SRX and writes taken in it
    const uint64_t srx_before = watch.srx_count;
    const uint64_t fell = tb.cycle;
    tb.misc.adr_req = false;
    tb.run(static_cast<uint64_t>(gap));
    const uint64_t srx_in_gap = watch.srx_count - srx_before;
    const size_t taken_in_gap = tb.axi.writes_done + tb.axi.writes_unacked() - accepted_before;
    tb.progress("%s: round %zu, i_adr_req low for %d cycles from cycle %llu, %llu SRX and %zu writes taken", name,
                round, gap, static_cast<unsigned long long>(fell), static_cast<unsigned long long>(srx_in_gap),
                taken_in_gap);

    // Raise it again and wait for the second drain. After a short gap
    // o_adr_done may still be high from the first drain, so wait for its
    // fall before its next rise.
    const qz::AdrBound second_bound = drain_bound(tb, true);
    const uint64_t raised = tb.cycle;
    tb.misc.adr_req = true;
    if (!tb.wait_for([&] { return !tb.misc.adr_done; }, 8, "o_adr_done to fall after the short fall")) return;
    if (!tb.wait_for([&] { return tb.misc.adr_done; }, second_bound.total, "o_adr_done of the second drain")) {
      second_bound.print();
      return;
    }
    tb.progress("%s: o_adr_done %llu cycles after the request came back (bound %llu)", name,
                static_cast<unsigned long long>(tb.cycle - raised), static_cast<unsigned long long>(second_bound.total));
    check_adr_done(tb, lines, name);
    tb.axi.aw_gap = aw_gap;

    // Drop it for good and check that every rank leaves self-refresh first
    tb.run(tb.rng() % 16);
    const uint64_t released = tb.cycle;
    const uint64_t srx_before_release = watch.srx_count;
    adr_release(tb, name);
    if (!tb.wait_for([&] { return tb.axi_pins.awready || tb.axi_pins.arready; }, 4000, "an AXI ready after ADR"))
      return;
    const uint64_t resumed = tb.cycle;
    tb.check(watch.srx_count - srx_before_release == static_cast<uint64_t>(tb.build.num_subch * tb.build.num_ranks),
             "%s: %llu SRX between the fall and the first ready, expected one per rank", name,
             static_cast<unsigned long long>(watch.srx_count - srx_before_release));
    uint64_t last_srx = 0;
    for (int s = 0; s < tb.build.num_subch; ++s)
      for (int r = 0; r < tb.build.num_ranks; ++r)
        if (watch.last_srx(2 * s + r) != qz::kNever) last_srx = std::max(last_srx, watch.last_srx(2 * s + r));
    tb.progress("%s: ready %llu cycles after the fall, %llu after the last SRX", name,
                static_cast<unsigned long long>(resumed - released), static_cast<unsigned long long>(resumed - last_srx));
    tb.drain();
  }
  tb.progress("%s: %llu o_adr_done pulses, %llu SRE, %llu SRX", name, static_cast<unsigned long long>(watch.done_rises),
              static_cast<unsigned long long>(watch.sre_count), static_cast<unsigned long long>(watch.srx_count));
  tb.check(watch.done_rises == 2 * gaps.size(), "%s: %llu o_adr_done pulses, expected %zu", name,
           static_cast<unsigned long long>(watch.done_rises), 2 * gaps.size());
  read_back(tb, lines);
}
