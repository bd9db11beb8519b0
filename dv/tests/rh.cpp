// Row-hammer tests

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "ref_regs.h"
#include "test_util.h"

using namespace tests;

namespace {

// Row-hammer settings of one run
struct RhSettings {
  uint32_t threshold = QZ_DMC_RH_THRESHOLD_RESET;
  uint32_t window = QZ_DMC_RH_WINDOW_RESET;
  int rows_per_ref = qz::kDdr5RowsPerRef;
  std::vector<std::pair<int, int>> remap;  // logical row, physical row
  uint32_t persist_limit = 0;

  // The tracker triggers eight ACTs before the threshold, and thresholds
  // below 24 act as 24
  uint32_t trigger_point() const { return threshold == 0 ? 0 : std::max<uint32_t>(threshold, 24) - 8; }
};

// Row hashes of the count-min tables
int hash0(int row) { return (row & 0x1ff) ^ ((row >> 9) & 0x7f); }

int hash1(int row) { return (row >> 7) & 0x1ff; }

// A row other than row that shares the given hash, away from the victim
int partner(tb::Tb& tb, int row, int victim, int (*hash)(int)) {
  const int start = static_cast<int>(tb.rng() % qz::kDdr5Rows);
  for (int step = 0; step < qz::kDdr5Rows; ++step) {
    const int other = (start + step) % qz::kDdr5Rows;
    if (other != row && std::abs(other - victim) > 4 && hash(other) == hash(row)) return other;
  }
  return -1;
}

struct Bank {
  int subch = 0;
  int rank = 0;
  int bg = 0;
  int bank = 0;

  bool operator==(const Bank& other) const {
    return subch == other.subch && rank == other.rank && bg == other.bg && bank == other.bank;
  }
};

uint64_t row_key(const Bank& b, int row) {
  return (static_cast<uint64_t>(((b.subch * 2 + b.rank) * 8 + b.bg) * 4 + b.bank) << 16) | static_cast<uint64_t>(row);
}

Bank bank_of_key(uint64_t key) {
  const int index = static_cast<int>(key >> 16);
  return Bank{index / 64, (index / 32) % 2, (index / 4) % 8, index % 4};
}

// Reads to a list of rows of one bank, at most one per row in flight, so
// every read opens its row
struct Stream {
  int id = 0;
  Bank bank;
  std::vector<int> rows;
  std::vector<uint32_t> targets;  // ACTs each row should reach
  size_t depth = 1;               // reads in flight, each to another row
  size_t next = 0;
  uint64_t not_before = 0;
  uint64_t gap = 0;  // idle cycles after each finished read
  std::vector<std::pair<tb::ReadPtr, size_t>> pending;
  bool keep_alive = false;  // runs until the others are done
};

class Hammer {
 public:
  // Cycles between an ACT at the PHY and its count in the tracker may differ
  // by a few from one ACT to the next
  static constexpr uint64_t kEpochSlack = 16;

  Hammer(tb::Tb& tb, const RhSettings& settings) : tb_(tb), settings_(settings) {
    tb_.on_tick = [this] { sample(); };
  }
  ~Hammer() { tb_.on_tick = nullptr; }

  // ACTs of every row at the PHY, with their cycles
  std::map<uint64_t, uint32_t> acts;
  std::map<uint64_t, std::vector<uint64_t>> act_cycles;
  std::vector<Stream> streams;

  void run_cycles(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !tb_.stop_requested(); ++i) {
      service();
      tb_.tick();
    }
  }

  // Wait for a condition while the streams go on
  bool wait(const std::function<bool()>& done, uint64_t limit, const char* what) {
    const uint64_t start = tb_.cycle;
    while (!done()) {
      if (tb_.stop_requested()) return false;
      if (tb_.cycle - start >= limit) {
        tb_.error("timeout after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
        return false;
      }
      service();
      tb_.tick();
    }
    return true;
  }

  // Wait until the port is idle and queued neighbor refreshes are done
  void settle() {
    wait([this] { return tb_.axi.idle(); }, 400000, "outstanding AXI traffic");
    run_cycles(1500);
  }

  uint32_t count(const Bank& b, int row) const {
    auto found = acts.find(row_key(b, row));
    return found == acts.end() ? 0 : found->second;
  }

  uint64_t first(const Bank& b, int row) const {
    auto found = act_cycles.find(row_key(b, row));
    return found == act_cycles.end() ? qz::kNever : found->second.front();
  }

  uint64_t line(const Bank& b, int row) {
    return line_at(tb_, b.subch, b.rank, b.bg, b.bank, row, static_cast<int>(tb_.rng() % 64));
  }

  bool stream_done(const Stream& stream) const {
    for (size_t i = 0; i < stream.rows.size(); ++i)
      if (count(stream.bank, stream.rows[i]) < stream.targets[i]) return false;
    return true;
  }

  // Issue the next reads of every stream that still has work
  bool service() {
    bool busy = false;
    for (Stream& stream : streams) {
      const size_t in_flight = stream.pending.size();
      stream.pending.erase(std::remove_if(stream.pending.begin(), stream.pending.end(),
                                          [](const std::pair<tb::ReadPtr, size_t>& read) { return read.first->done; }),
                           stream.pending.end());
      if (stream.gap && stream.pending.size() < in_flight) stream.not_before = tb_.cycle + stream.gap;
      if (!stream.keep_alive && !stream.pending.empty()) busy = true;
      if (!stream.keep_alive && stream_done(stream)) continue;
      busy = busy || !stream.keep_alive;
      if (tb_.cycle < stream.not_before) continue;

      // Pick rows still short of their targets and not in flight
      for (size_t tries = 0; tries < stream.rows.size() && stream.pending.size() < stream.depth; ++tries) {
        const size_t index = stream.next++ % stream.rows.size();
        const bool in_flight =
            std::any_of(stream.pending.begin(), stream.pending.end(),
                        [index](const std::pair<tb::ReadPtr, size_t>& read) { return read.second == index; });
        if (in_flight) continue;
        if (stream.keep_alive || count(stream.bank, stream.rows[index]) < stream.targets[index])
          stream.pending.emplace_back(tb_.axi.read_lines(stream.id, line(stream.bank, stream.rows[index]), 1), index);
      }
    }
    return busy;
  }

  // Run every stream until each row has its ACTs; false on a timeout
  bool run(uint64_t limit, const char* what) {
    const uint64_t start = tb_.cycle;
    uint64_t last_report = start;
    while (service()) {
      if (tb_.stop_requested()) return false;
      if (tb_.cycle - start > limit) {
        tb_.error("%s: hammering not done within %llu cycles", what, static_cast<unsigned long long>(limit));
        return false;
      }
      if (tb_.cycle - last_report >= 10000) {
        last_report = tb_.cycle;
        tb_.progress("%s: %llu ACTs seen", what, static_cast<unsigned long long>(total_acts()));
      }
      tb_.tick();
    }
    streams.erase(std::remove_if(streams.begin(), streams.end(), [](const Stream& s) { return !s.keep_alive; }),
                  streams.end());
    return true;
  }

  // Let the keep-alive streams finish their last reads
  void stop_keep_alive() {
    for (Stream& stream : streams) stream.keep_alive = false;
    for (Stream& stream : streams) stream.targets.assign(stream.rows.size(), 0);
    run(200000, "keep-alive");
    streams.clear();
  }

  uint64_t total_acts(int subch = -1) const {
    uint64_t total = 0;
    for (const auto& entry : acts)
      if (subch < 0 || bank_of_key(entry.first).subch == subch) total += entry.second;
    return total;
  }

  uint64_t bank_acts(const Bank& b) const {
    uint64_t total = 0;
    for (const auto& entry : acts)
      if (bank_of_key(entry.first) == b) total += entry.second;
    return total;
  }

  // Neighbor refreshes that the ACTs seen require at least and allow at most.
  // A row outside the table is sure to trigger only when the trigger point's
  // worth of its ACTs falls within one window's span, which the current and
  // previous counts always cover. After that its exact count triggers every
  // trigger point's worth of ACTs.
  void trigger_bounds(int subch, uint64_t& low, uint64_t& high) const {
    const uint32_t point = settings_.trigger_point();
    const uint64_t span = settings_.window == 0 ? ~0ull : settings_.window - kEpochSlack;
    low = high = 0;
    for (const auto& entry : act_cycles) {
      if (bank_of_key(entry.first).subch != subch) continue;
      const std::vector<uint64_t>& cycles = entry.second;
      bool in_table = false;
      uint32_t exact = 0;
      size_t oldest = 0;
      for (size_t i = 0; i < cycles.size(); ++i) {
        if (in_table) {
          if (++exact == point) {
            ++low;
            exact = 0;
          }
          continue;
        }
        while (cycles[i] - cycles[oldest] >= span) ++oldest;
        if (i + 1 - oldest >= point) {
          ++low;
          in_table = true;
        }
      }
      high += 1 + cycles.size() / point;
    }
  }

 private:
  void sample() {
    if (!tb_.misc.rst_n) return;
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (!out.row_valid || out.row_cmd != static_cast<uint8_t>(qz::RowCmd::kAct)) continue;
      const uint64_t key = row_key(Bank{s, out.row_rank, out.row_bg, out.row_bank}, out.row_row);
      ++acts[key];
      act_cycles[key].push_back(tb_.cycle);
    }
  }

  tb::Tb& tb_;
  RhSettings settings_;
};

// Program the tracker and the device models, then start
bool rh_start(tb::Tb& tb, const RhSettings& settings, const char* name) {
  tb.reset();
  tb.reg_write(QZ_DMC_RH_THRESHOLD, settings.threshold);
  tb.reg_write(QZ_DMC_RH_WINDOW, settings.window);
  for (size_t i = 0; i < settings.remap.size(); ++i) {
    tb.reg_write(QZ_DMC_RH_REMAP_LOGICAL(i), QZ_DMC_RH_REMAP_VALID_MASK | static_cast<uint32_t>(settings.remap[i].first));
    tb.reg_write(QZ_DMC_RH_REMAP_PHYSICAL(i), static_cast<uint32_t>(settings.remap[i].second));
  }
  for (auto& model : tb.ddr) {
    model->set_rh_threshold(static_cast<int>(settings.threshold), true);
    model->set_rows_per_ref(settings.rows_per_ref);
    model->clear_row_remap();
    for (const auto& entry : settings.remap) model->set_row_remap(entry.first, entry.second);
  }
  std::printf("%s: RH_THRESHOLD %u (trigger point %u), RH_WINDOW %u cycles, device refreshes %d rows per REF "
              "(window of %d REFs), %zu remap entries\n",
              name, settings.threshold, settings.trigger_point(), settings.window, settings.rows_per_ref,
              qz::kDdr5Rows / settings.rows_per_ref, settings.remap.size());
  tb::StartConfig config;
  config.persist_limit = settings.persist_limit;
  return tb.start(config);
}

// Banks used by a test, spread over subchannels and ranks
std::vector<Bank> banks(const tb::Tb& tb, int per_rank) {
  std::vector<Bank> list;
  for (int i = 0; i < per_rank; ++i)
    for (int s = 0; s < tb.build.num_subch; ++s)
      for (int r = 0; r < tb.build.num_ranks; ++r) list.push_back(Bank{s, r, (3 * i + 1) % 8, (i / 2) % 4});
  return list;
}

int random_row(tb::Tb& tb, int low = 1000, int high = 64000) {
  return low + static_cast<int>(tb.rng() % static_cast<uint64_t>(high - low));
}

std::vector<qz::LogRecord> pop_log(tb::Tb& tb) {
  std::vector<qz::LogRecord> records;
  for (int guard = 0; guard < 64; ++guard) {
    const uint32_t status = tb.reg_read(QZ_DMC_LOG_STATUS);
    if ((status & QZ_DMC_LOG_STATUS_COUNT_MASK) == 0) break;
    const uint32_t data0 = tb.reg_read(QZ_DMC_LOG_DATA0);
    const uint32_t data1 = tb.reg_read(QZ_DMC_LOG_DATA1);
    tb.reg_write(QZ_DMC_LOG_POP, 1);
    records.push_back(qz::LogRecord::decode(data0, data1));
  }
  return records;
}

uint32_t mitigations(tb::Tb& tb, int subch) { return tb.reg_read(QZ_DMC_RH_MITIG_COUNT(subch)); }

// Let queued neighbor refreshes finish, then check their count per subchannel
void check_mitigations(tb::Tb& tb, Hammer& hammer, const char* name) {
  hammer.settle();
  for (int s = 0; s < tb.build.num_subch; ++s) {
    uint64_t low = 0;
    uint64_t high = 0;
    hammer.trigger_bounds(s, low, high);
    const uint32_t count = mitigations(tb, s);
    tb.progress("%s: subchannel %d has %llu ACTs and RH_MITIG_COUNT %u, allowed %llu to %llu, largest victim count %llu",
                name, s, static_cast<unsigned long long>(hammer.total_acts(s)), count,
                static_cast<unsigned long long>(low), static_cast<unsigned long long>(high),
                static_cast<unsigned long long>(tb.ddr[s]->stats().max_victim_count));
    tb.check(count >= low && count <= high, "%s: RH_MITIG_COUNT of subchannel %d is %u, expected %llu to %llu", name, s,
             count, static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
  }
}

void check_no_sweep(tb::Tb& tb, const char* name) {
  const uint32_t sweeps = tb.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  const uint32_t status = tb.reg_read(QZ_DMC_STATUS);
  const uint32_t interrupts = tb.reg_read(QZ_DMC_INT_STATUS);
  tb.check(sweeps == 0 && !(status & QZ_DMC_STATUS_RH_SWEEP_MASK) && !(interrupts & QZ_DMC_INT_RH_SWEEP_MASK),
           "%s: a sweep without a table overflow (RH_SWEEP_COUNT 0x%08x, STATUS 0x%08x, INT_STATUS 0x%08x)", name,
           sweeps, status, interrupts);
}

// Rows of bank memory that the reads return, written first so the data is checked
void seed_rows(tb::Tb& tb, const Bank& b, const std::vector<int>& rows) {
  for (int row : rows)
    tb.axi.write_line(7, line_at(tb, b.subch, b.rank, b.bg, b.bank, row, static_cast<int>(tb.rng() % 64)),
                      tb::random_line(tb.rng));
}

}  // namespace

// Double-sided hammering for sixteen thresholds' worth of ACTs per aggressor
TB_TEST(rh_double_sided_long) {
  RhSettings settings;
  settings.threshold = 24;
  if (!rh_start(tb, settings, "rh_double_sided_long")) return;
  Hammer hammer(tb, settings);
  int id = 0;
  for (const Bank& b : banks(tb, 2)) {
    const int victim = random_row(tb);
    Stream stream;
    stream.id = id++;
    stream.bank = b;
    stream.rows = {victim - 1, victim + 1};
    stream.targets.assign(2, 16 * settings.threshold);
    stream.depth = 2;
    seed_rows(tb, b, stream.rows);
    hammer.streams.push_back(stream);
    tb.progress("rh_double_sided_long: subchannel %d rank %d bg %d bank %d, victim row %d", b.subch, b.rank, b.bg,
                b.bank, victim);
  }
  hammer.run(400000, "rh_double_sided_long");
  check_mitigations(tb, hammer, "rh_double_sided_long");
  check_no_sweep(tb, "rh_double_sided_long");
}

// Many-sided patterns: 4 rows in one bank, 8 in one bank of each rank, and 18
// spread over banks of both ranks, each phase after a reset on fresh rows
TB_TEST(rh_many_sided) {
  RhSettings settings;
  settings.threshold = 24;
  struct Phase {
    int sides;
    int rounds;
  };
  const Phase phases[] = {{4, 3}, {8, 2}, {18, 2}};
  for (const Phase& phase : phases) {
    if (tb.stop_requested()) return;
    char name[64];
    std::snprintf(name, sizeof name, "rh_many_sided %d-sided", phase.sides);

    // Eighteen rows exceed the 16-entry table of one rank, so the small build
    // runs them as two groups of nine, each after a reset
    const int per_rank_limit = 9;
    const int groups = phase.sides <= per_rank_limit || tb.build.num_ranks == 2 ? 1 : 2;
    for (int group = 0; group < groups && !tb.stop_requested(); ++group) {
      if (!rh_start(tb, settings, name)) return;
      Hammer hammer(tb, settings);
      const int sides = phase.sides / groups;
      std::vector<Bank> places;
      if (phase.sides == 4) {
        places.push_back(Bank{0, 0, 2, 1});
      } else if (phase.sides == 8) {
        for (int r = 0; r < tb.build.num_ranks; ++r) places.push_back(Bank{tb.build.num_subch - 1, r, 5, 3});
      } else {
        for (int r = 0; r < tb.build.num_ranks; ++r)
          for (int i = 0; i < 3; ++i) places.push_back(Bank{r % tb.build.num_subch, r, 2 * i, i});
      }
      const int per_place = (sides + static_cast<int>(places.size()) - 1) / static_cast<int>(places.size());
      int left = sides;
      int id = 0;
      for (const Bank& b : places) {
        Stream stream;
        stream.id = id++;
        stream.bank = b;
        stream.depth = 2;
        const int base = random_row(tb);
        for (int k = 0; k < per_place && left > 0; ++k, --left) stream.rows.push_back(base + 2 * k);
        stream.targets.assign(stream.rows.size(), phase.rounds * settings.threshold);
        seed_rows(tb, b, stream.rows);
        tb.progress("%s: subchannel %d rank %d bg %d bank %d, %zu aggressors from row %d", name, b.subch, b.rank,
                    b.bg, b.bank, stream.rows.size(), base);
        hammer.streams.push_back(stream);
      }
      hammer.run(400000, name);
      check_mitigations(tb, hammer, name);
      check_no_sweep(tb, name);
    }
  }
}

// Twenty decoys per rank just below the trigger point, real aggressors, and
// for each aggressor one decoy on its h0 counter and one on its h1 counter, so
// both counters of the aggressor carry decoy counts
TB_TEST(rh_decoy_flood) {
  RhSettings settings;
  settings.threshold = 32;
  const uint32_t decoy_acts = settings.trigger_point() - 2;
  if (!rh_start(tb, settings, "rh_decoy_flood")) return;
  Hammer hammer(tb, settings);
  int id = 0;

  // Place 20 decoys per rank over three banks
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      for (int i = 0; i < 3; ++i) {
        Stream stream;
        stream.id = id++ % 16;
        stream.bank = Bank{s, r, 6, i};
        stream.depth = 2;
        for (int k = 0; k < (i < 2 ? 7 : 6); ++k) stream.rows.push_back(random_row(tb));
        stream.targets.assign(stream.rows.size(), decoy_acts);
        hammer.streams.push_back(stream);
      }
  hammer.run(300000, "rh_decoy_flood decoys");
  hammer.settle();
  const size_t decoy_rows = hammer.acts.size();
  tb.progress("rh_decoy_flood: %zu decoy rows at %u ACTs", decoy_rows, decoy_acts);
  for (int s = 0; s < tb.build.num_subch; ++s)
    tb.check(mitigations(tb, s) == 0, "rh_decoy_flood: subchannel %d has %u neighbor refreshes after decoys only", s,
             mitigations(tb, s));

  // Hammer aggressors in the decoy banks, each with a partner row on both hashes
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) {
      const Bank b{s, r, 6, static_cast<int>(tb.rng() % 3)};
      const int victim = random_row(tb);
      Stream stream;
      stream.id = id++ % 16;
      stream.bank = b;
      stream.depth = 2;
      for (int aggressor : {victim - 1, victim + 1}) {
        const int first = partner(tb, aggressor, victim, hash0);
        const int second = partner(tb, aggressor, victim, hash1);
        stream.rows.insert(stream.rows.end(), {aggressor, first, second});
        tb.progress("rh_decoy_flood: subchannel %d rank %d bank %d aggressor %d (h0 %d, h1 %d), decoys %d and %d", s, r,
                    b.bank, aggressor, hash0(aggressor), hash1(aggressor), first, second);
      }
      stream.targets.assign(stream.rows.size(), 4 * settings.threshold);
      seed_rows(tb, b, stream.rows);
      hammer.streams.push_back(stream);
    }
  hammer.run(400000, "rh_decoy_flood aggressors");
  check_mitigations(tb, hammer, "rh_decoy_flood");
  check_no_sweep(tb, "rh_decoy_flood");
}

// A row takes one ACT less than the trigger point before and after a window
// end. Each of ten rows gets two bursts, the second starting within one window
// of the first burst's first ACT, and the rows start a tenth of a window after
// each other, so the window ends fall at every phase
TB_TEST(rh_window_straddle) {
  RhSettings settings;
  settings.threshold = 32;
  settings.window = 10000;
  const uint32_t burst = settings.trigger_point() - 1;
  if (!rh_start(tb, settings, "rh_window_straddle")) return;
  Hammer hammer(tb, settings);
  const int pairs = 10;
  const uint64_t step = settings.window / pairs;
  std::vector<Bank> places = banks(tb, 10);
  places.resize(pairs);
  std::vector<int> rows;
  const uint64_t start = tb.cycle;

  // Leave the rows unwritten: a write would add an ACT that the tracker may
  // have forgotten by the second burst while the victims still count it
  for (int k = 0; k < pairs; ++k) {
    Stream stream;
    stream.id = k;
    stream.bank = places[k];
    stream.rows = {random_row(tb)};
    stream.targets = {burst};
    stream.not_before = start + step * static_cast<uint64_t>(k);
    rows.push_back(stream.rows[0]);
    hammer.streams.push_back(stream);
  }
  hammer.run(200000, "rh_window_straddle first bursts");
  for (int s = 0; s < tb.build.num_subch; ++s)
    tb.check(mitigations(tb, s) == 0, "rh_window_straddle: subchannel %d has %u neighbor refreshes after bursts of %u",
             s, mitigations(tb, s), burst);

  // Start each second burst one window less a margin after the first
  // burst's first ACT, so both bursts fit in one window's span
  const uint64_t margin = 1000;
  for (int k = 0; k < pairs; ++k) {
    Stream stream;
    stream.id = k;
    stream.bank = places[k];
    stream.rows = {rows[k]};
    stream.targets = {2 * burst};
    stream.not_before = hammer.first(places[k], rows[k]) + settings.window - margin;
    hammer.streams.push_back(stream);
  }
  hammer.run(200000, "rh_window_straddle second bursts");
  tb.progress("rh_window_straddle: %d pairs of %u-ACT bursts over %llu cycles", pairs, burst,
              static_cast<unsigned long long>(tb.cycle - start));
  check_mitigations(tb, hammer, "rh_window_straddle");
  for (int s = 0; s < tb.build.num_subch; ++s) {
    int expected = 0;
    for (const Bank& b : places) expected += b.subch == s;
    const uint32_t count = mitigations(tb, s);
    tb.check(count >= static_cast<uint32_t>(expected),
             "rh_window_straddle: subchannel %d has %u neighbor refreshes for %d pairs of %u ACTs", s, count, expected,
             2 * burst);
  }
}

// Colliding rows at a window reset, double-sided hammering across window ends
// on a device with a short refresh window, and a counter after an epoch wrap
TB_TEST(rh_window_collision) {
  // Keep the window above one REF interval plus the postponed and pulled-in
  // refreshes, so the victim check holds across window ends
  RhSettings settings;
  settings.threshold = 32;
  settings.window = 12000;
  settings.rows_per_ref = qz::kDdr5Rows;
  const uint32_t point = settings.trigger_point();
  if (!rh_start(tb, settings, "rh_window_collision")) return;
  const Bank b{0, 0, 3, 2};
  uint32_t triggers = 0;
  {
    Hammer hammer(tb, settings);
    auto burst = [&](int row, uint32_t acts, const char* what) {
      Stream stream;
      stream.bank = b;
      stream.rows = {row};
      stream.targets = {hammer.count(b, row) + acts};
      hammer.streams.push_back(stream);
      hammer.run(100000, what);
    };

    // Place a window reset between a row's ACTs, with rows on both of its
    // counters in the next window: the trigger-point ACT triggers
    const int row = random_row(tb);
    const int first = partner(tb, row, row, hash0);
    const int second = partner(tb, row, row, hash1);
    burst(row, point - 1, "rh_window_collision row");
    hammer.run_cycles(settings.window / 2);
    burst(first, point / 4, "rh_window_collision h0 partner");
    burst(second, point / 4, "rh_window_collision h1 partner");
    hammer.run_cycles(200);
    const uint32_t before = mitigations(tb, 0);
    burst(row, 1, "rh_window_collision trigger-point ACT");
    hammer.run_cycles(500);
    triggers = mitigations(tb, 0);
    tb.progress("rh_window_collision: row %d with partners %d and %d, %u neighbor refreshes before and %u after its "
                "trigger-point ACT",
                row, first, second, before, triggers);
    tb.check(before == 0 && triggers == 1,
             "rh_window_collision: %u neighbor refreshes before and %u after the trigger-point ACT of row %d, "
             "expected 0 and 1",
             before, triggers, row);

    // Hammer double-sided over one and a half windows
    const int victim = random_row(tb);
    Stream stream;
    stream.bank = Bank{tb.build.num_subch - 1, tb.build.num_ranks - 1, 1, 1};
    stream.rows = {victim - 1, victim + 1};
    stream.targets = {0, 0};
    stream.depth = 2;
    stream.keep_alive = true;
    hammer.streams.push_back(stream);
    hammer.run_cycles(3ull * settings.window / 2);
    hammer.stop_keep_alive();
    tb.progress("rh_window_collision: %u and %u ACTs over one and a half windows", hammer.count(stream.bank, victim - 1),
                hammer.count(stream.bank, victim + 1));
    check_mitigations(tb, hammer, "rh_window_collision");
  }

  // A counter left alone for four windows is read as current. A short window
  // keeps the wait short, and the row's few ACTs stay under the victim limit.
  settings.window = 2000;
  settings.rows_per_ref = qz::kDdr5RowsPerRef;
  if (!rh_start(tb, settings, "rh_window_collision wrap")) return;
  Hammer hammer(tb, settings);
  const int lone = random_row(tb);
  Stream stream;
  stream.bank = b;
  stream.rows = {lone};
  stream.targets = {point - 1};
  hammer.streams.push_back(stream);
  hammer.run(100000, "rh_window_collision row before the wrap");
  hammer.run_cycles(4 * static_cast<uint64_t>(settings.window));
  const uint32_t before = mitigations(tb, 0);
  stream.targets = {point};
  hammer.streams.push_back(stream);
  hammer.run(100000, "rh_window_collision row after four windows");
  hammer.run_cycles(500);
  const uint32_t after = mitigations(tb, 0);
  tb.progress("rh_window_collision: row %d after four windows, %u neighbor refreshes before and %u after its next ACT",
              lone, before, after);
  tb.check(before == 0 && after == 1,
           "rh_window_collision: %u neighbor refreshes before and %u after the first ACT of row %d after four windows, "
           "expected 0 and 1",
           before, after, lone);
}

namespace {

// Hammer adjacent rows of one bank until its sweep starts, and check what
// the start shows. Returns the last cycle at which STATUS.RH_SWEEP read 0, or
// kNever on a failure.
uint64_t overflow_until_sweep(tb::Tb& tb, Hammer& hammer, const RhSettings& settings, const Bank& target,
                                           int base, int rows, uint64_t gap, const char* name) {
  // Keep the port busy elsewhere with reads that spread over many rows. The
  // gap keeps the counters of their bank far below the trigger point, which
  // dense traffic reaches through collisions in a long run.
  Stream background;
  background.id = 9;
  background.gap = gap;
  background.bank = Bank{tb.build.num_subch - 1, tb.build.num_ranks - 1, 7, 3};
  for (int k = 0; k < 4096; ++k) background.rows.push_back(random_row(tb));
  background.targets.assign(background.rows.size(), 0);
  background.keep_alive = true;
  hammer.streams.push_back(background);

  Stream stream;
  stream.id = 1;
  stream.bank = target;
  stream.depth = 2;
  for (int k = 0; k < rows; ++k) stream.rows.push_back(base + k);
  stream.targets.assign(rows, settings.threshold);
  hammer.streams.push_back(stream);

  // Poll STATUS until the sweep shows, then stop hammering the held bank
  bool waiting = false;
  const uint64_t hammer_start = tb.cycle;
  uint64_t before = tb.cycle;
  while (!waiting) {
    if (tb.stop_requested()) return qz::kNever;
    if (tb.cycle - hammer_start > 200000) {
      tb.error("%s: no sweep within 200000 cycles of hammering, %llu ACTs in the bank", name,
               static_cast<unsigned long long>(hammer.bank_acts(target)));
      return qz::kNever;
    }
    before = tb.cycle;
    hammer.run_cycles(200);
    waiting = tb.reg_read(QZ_DMC_STATUS) & QZ_DMC_STATUS_RH_SWEEP_MASK;
  }
  hammer.streams[1].targets.assign(rows, 0);
  tb.progress("%s: STATUS.RH_SWEEP set after %llu cycles and %llu ACTs in the bank", name,
              static_cast<unsigned long long>(tb.cycle - hammer_start),
              static_cast<unsigned long long>(hammer.bank_acts(target)));

  // STATUS.RH_SWEEP also shows a sweep that waits, so wait for its start
  uint32_t sweeps = 0;
  const uint64_t wait_start = tb.cycle;
  while (sweeps == 0) {
    if (tb.stop_requested()) return qz::kNever;
    if (tb.cycle - wait_start > 20000) {
      tb.error("%s: STATUS.RH_SWEEP set but no sweep counted within 20000 cycles", name);
      return qz::kNever;
    }
    hammer.run_cycles(100);
    sweeps = tb.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  }
  tb.progress("%s: sweep counted %llu cycles after STATUS.RH_SWEEP", name,
              static_cast<unsigned long long>(tb.cycle - wait_start));

  // Check the count, the interrupt and the one log record of the start
  const uint32_t field = (sweeps & QZ_DMC_RH_SWEEP_COUNT_MASK(target.subch)) >> QZ_DMC_RH_SWEEP_COUNT_SHIFT(target.subch);
  const uint32_t interrupts = tb.reg_read(QZ_DMC_INT_STATUS);
  tb.check(field == 1 && sweeps == (1u << QZ_DMC_RH_SWEEP_COUNT_SHIFT(target.subch)),
           "%s: RH_SWEEP_COUNT 0x%08x, expected one sweep in subchannel %d", name, sweeps, target.subch);
  tb.check(interrupts & QZ_DMC_INT_RH_SWEEP_MASK, "%s: INT_STATUS.RH_SWEEP clear (0x%08x)", name, interrupts);
  tb.reg_write(QZ_DMC_INT_STATUS, QZ_DMC_INT_RH_SWEEP_MASK);
  tb.check(!(tb.reg_read(QZ_DMC_INT_STATUS) & QZ_DMC_INT_RH_SWEEP_MASK), "%s: INT_STATUS.RH_SWEEP not cleared", name);
  int sweep_records = 0;
  for (const qz::LogRecord& record : pop_log(tb)) {
    tb.progress("%s: log %s", name, record.text().c_str());
    if (record.type != static_cast<int>(qz::LogType::kRowHammerSweep)) continue;
    ++sweep_records;
    tb.check(record.subch == target.subch && record.rank == target.rank && record.bg == target.bg &&
                 record.bank == target.bank && record.row >= base && record.row < base + rows,
             "%s: sweep record names subchannel %d rank %d bg %d bank %d row %d, expected bank %d/%d/%d/%d and a row "
             "of %d to %d",
             name, record.subch, record.rank, record.bg, record.bank, record.row, target.subch, target.rank, target.bg,
             target.bank, base, base + rows - 1);
  }
  tb.check(sweep_records == 1, "%s: %d sweep records at the start of one sweep", name, sweep_records);
  return before;
}

}  // namespace

// 24 adjacent rows of one bank reach the trigger point: the table overflows
// and the bank's sweep starts, is counted, flagged and logged, holds the bank
// while other banks work, and a reset ends it
TB_TEST(rh_table_overflow) {
  const char* name = "rh_table_overflow";
  RhSettings settings;
  settings.threshold = 24;
  if (!rh_start(tb, settings, name)) return;
  const Bank target{0, 0, 4, 1};
  const int base = random_row(tb, 2000, 60000);
  {
    Hammer hammer(tb, settings);
    if (overflow_until_sweep(tb, hammer, settings, target, base, 24, 100, name) == qz::kNever) return;

    // Watch the sweep for a while: the bank is activated at its row cycle,
    // a read of it waits, and the background reads go on
    const uint64_t bank_before = hammer.bank_acts(target);
    const uint64_t reads_before = tb.axi.reads_done;
    tb::ReadPtr held = read_line(tb, 2, line_at(tb, target.subch, target.rank, target.bg, target.bank, base, 0));
    const uint64_t watch = 4000;
    hammer.run_cycles(watch);
    const uint64_t swept = hammer.bank_acts(target) - bank_before;
    const uint64_t row_cycle = std::max(tb::reg::kTimingReset[tb::reg::kRc],
                                        tb::reg::kTimingReset[tb::reg::kRas] + tb::reg::kTimingReset[tb::reg::kRp]);
    tb.progress("%s: %llu ACTs in the swept bank and %llu reads elsewhere in %llu cycles (row cycle %llu)", name,
                static_cast<unsigned long long>(swept), static_cast<unsigned long long>(tb.axi.reads_done - reads_before),
                static_cast<unsigned long long>(watch), static_cast<unsigned long long>(row_cycle));
    tb.check(swept >= watch / row_cycle / 2, "%s: only %llu ACTs in the swept bank in %llu cycles", name,
             static_cast<unsigned long long>(swept), static_cast<unsigned long long>(watch));
    tb.check(!held->done, "%s: a read of the swept bank finished during the sweep", name);
    tb.check(tb.axi.reads_done - reads_before >= 10, "%s: only %llu reads of other banks during the sweep", name,
             static_cast<unsigned long long>(tb.axi.reads_done - reads_before));
    tb.check(tb.reg_read(QZ_DMC_STATUS) & QZ_DMC_STATUS_RH_SWEEP_MASK, "%s: STATUS.RH_SWEEP fell during the sweep",
             name);
  }

  // Reset in the sweep: the tracker starts empty and the bank serves reads
  if (!rh_start(tb, settings, name)) return;
  const uint32_t sweeps = tb.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  const uint32_t status = tb.reg_read(QZ_DMC_STATUS);
  tb.check(sweeps == 0 && !(status & QZ_DMC_STATUS_RH_SWEEP_MASK),
           "%s: after the reset RH_SWEEP_COUNT is 0x%08x and STATUS 0x%08x", name, sweeps, status);
  Hammer hammer(tb, settings);
  Stream stream;
  stream.bank = target;
  stream.rows = {base + 200};
  stream.targets = {settings.trigger_point()};
  hammer.streams.push_back(stream);
  hammer.run(50000, "rh_table_overflow after the reset");
  check_mitigations(tb, hammer, name);
}

// The same overflow with 64 rows, waiting for the end of the sweep of every row
TB_TEST(rh_table_overflow_long) {
  const char* name = "rh_table_overflow_long";
  RhSettings settings;
  settings.threshold = 24;
  if (!rh_start(tb, settings, name)) return;
  const Bank target{0, 0, 4, 1};
  const int base = random_row(tb, 2000, 60000);
  Hammer hammer(tb, settings);
  const uint64_t before = overflow_until_sweep(tb, hammer, settings, target, base, 64, 1000, name);
  if (before == qz::kNever) return;
  const uint32_t mitigations_at_start = mitigations(tb, target.subch);
  tb::ReadPtr held = read_line(tb, 2, line_at(tb, target.subch, target.rank, target.bg, target.bank, base, 0));

  // Wait for the sweep to end
  const uint64_t wait_start = tb.cycle;
  for (;;) {
    const uint32_t status = tb.reg_read(QZ_DMC_STATUS);
    if (!(status & QZ_DMC_STATUS_RH_SWEEP_MASK)) break;
    if (tb.stop_requested()) return;
    if (tb.cycle - wait_start > 2500000) {
      tb.error("%s: no finished sweep within 2500000 cycles (STATUS 0x%08x)", name, status);
      return;
    }
    hammer.run_cycles(10000);
    if ((tb.cycle - wait_start) % 100000 < 10000)
      tb.progress("%s: %llu ACTs in the swept bank", name, static_cast<unsigned long long>(hammer.bank_acts(target)));
  }
  int missed = 0;
  for (int row = 0; row < qz::kDdr5Rows; ++row) {
    auto found = hammer.act_cycles.find(row_key(target, row));
    if (found == hammer.act_cycles.end() || found->second.back() < before) {
      if (missed < 5) tb.error("%s: row %d was not activated by the sweep", name, row);
      ++missed;
    }
  }
  tb.progress("%s: sweep over after %llu cycles, %d rows missed", name,
              static_cast<unsigned long long>(tb.cycle - wait_start), missed);

  // The bank is released, and nothing more is counted or logged
  hammer.stop_keep_alive();
  hammer.wait([&] { return held->done; }, 5000, "the read of the swept bank");
  hammer.run_cycles(5000);
  const uint32_t sweeps = tb.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  tb.check(sweeps == (1u << QZ_DMC_RH_SWEEP_COUNT_SHIFT(target.subch)), "%s: RH_SWEEP_COUNT 0x%08x after the sweep",
           name, sweeps);
  tb.check(!(tb.reg_read(QZ_DMC_INT_STATUS) & QZ_DMC_INT_RH_SWEEP_MASK), "%s: INT_STATUS.RH_SWEEP set again", name);
  for (const qz::LogRecord& record : pop_log(tb))
    tb.check(record.type != static_cast<int>(qz::LogType::kRowHammerSweep), "%s: a second sweep record %s", name,
             record.text().c_str());
  tb.progress("%s: RH_MITIG_COUNT %u at the sweep start and %u now", name, mitigations_at_start,
              mitigations(tb, target.subch));
}

// A triggering row whose neighbors are remapped: the physical neighbors are
// refreshed by their logical names, and a neighbor that no row names is skipped
TB_TEST(rh_remap) {
  RhSettings settings;
  settings.threshold = 32;
  const int a = 20000;
  const int b = 30000;
  // Rows a + 1 and 50001 swap places, row a + 2 moves to the spare row 50002
  // (never used by the host), and row b moves to 41000
  settings.remap = {{a + 1, 50001}, {50001, a + 1}, {a + 2, 50002}, {b, 41000}};
  if (!rh_start(tb, settings, "rh_remap")) return;
  Hammer hammer(tb, settings);
  const Bank bank{0, 0, 2, 2};
  Stream stream;
  stream.bank = bank;
  stream.rows = {a, b};
  stream.targets = {6 * settings.trigger_point(), 6 * settings.trigger_point()};
  stream.depth = 2;
  seed_rows(tb, bank, stream.rows);
  hammer.streams.push_back(stream);
  hammer.run(200000, "rh_remap");
  check_mitigations(tb, hammer, "rh_remap");
  tb.progress("rh_remap: ACTs of rows %d %d %d %d %d %d %d: %u %u %u %u %u %u %u", a - 2, a - 1, a + 1, a + 2, 50001,
              41001, b + 1, hammer.count(bank, a - 2), hammer.count(bank, a - 1), hammer.count(bank, a + 1),
              hammer.count(bank, a + 2), hammer.count(bank, 50001), hammer.count(bank, 41001), hammer.count(bank, b + 1));
  const uint32_t triggers = 6;
  tb.check(hammer.count(bank, 50001) >= triggers && hammer.count(bank, a - 1) >= triggers &&
               hammer.count(bank, a - 2) >= triggers,
           "rh_remap: physical neighbors of row %d refreshed %u, %u and %u times, expected %u", a,
           hammer.count(bank, 50001), hammer.count(bank, a - 1), hammer.count(bank, a - 2), triggers);
  tb.check(hammer.count(bank, a + 1) == 0 && hammer.count(bank, a + 2) == 0,
           "rh_remap: rows %d and %d, remapped away, were activated %u and %u times", a + 1, a + 2,
           hammer.count(bank, a + 1), hammer.count(bank, a + 2));
  tb.check(hammer.count(bank, 41001) >= triggers && hammer.count(bank, 40999) >= triggers &&
               hammer.count(bank, b + 1) == 0,
           "rh_remap: neighbors of row %d at physical 41000 refreshed %u and %u times, row %d %u times", b,
           hammer.count(bank, 40999), hammer.count(bank, 41001), b + 1, hammer.count(bank, b + 1));
}

// A fence queued behind a burst of neighbor refreshes completes
TB_TEST(rh_fence_behind_mitigation) {
  RhSettings settings;
  settings.threshold = 24;
  settings.persist_limit = 0x0fffffff;
  const uint32_t point = settings.trigger_point();
  if (!rh_start(tb, settings, "rh_fence_behind_mitigation")) return;
  Hammer hammer(tb, settings);
  std::vector<Bank> places;
  // Six triggers fill the queue past its last five free places, short of the
  // eight that would turn a trigger into a sweep
  for (int i = 0; i < 3; ++i) places.push_back(Bank{0, 0, 2 * i, i});
  std::vector<int> victims;
  int id = 0;
  for (const Bank& b : places) {
    Stream stream;
    stream.id = id++;
    stream.bank = b;
    victims.push_back(random_row(tb));
    stream.rows = {victims.back() - 1, victims.back() + 1};
    stream.targets.assign(2, point - 1);
    stream.depth = 2;
    hammer.streams.push_back(stream);
  }
  hammer.run(100000, "rh_fence_behind_mitigation warm-up");

  // Push every aggressor past the trigger point together, with persistent
  // writes and a fence behind them
  for (size_t i = 0; i < places.size(); ++i) {
    Stream stream;
    stream.id = static_cast<int>(i);
    stream.bank = places[i];
    stream.rows = {victims[i] - 1, victims[i] + 1};
    stream.targets.assign(2, 3 * point);
    stream.depth = 2;
    hammer.streams.push_back(stream);
  }
  for (int k = 0; k < 48; ++k) {
    const Bank& b = places[k % places.size()];
    tb.axi.write_line(10, line_at(tb, b.subch, b.rank, b.bg, b.bank, victims[k % places.size()] + 3, k),
                      tb::random_line(tb.rng));
  }
  const uint64_t queued = tb.cycle;
  tb::WritePtr fence = tb.axi.fence(11);
  hammer.run(200000, "rh_fence_behind_mitigation");
  hammer.wait([&] { return fence->b_cycle != qz::kNever; }, 100000, "the fence B");
  if (fence->b_cycle != qz::kNever)
    tb.progress("rh_fence_behind_mitigation: fence B %llu cycles after it was queued",
                static_cast<unsigned long long>(fence->b_cycle - queued));
  check_mitigations(tb, hammer, "rh_fence_behind_mitigation");
  for (int k = 0; k < 48; ++k) {
    const Bank& b = places[k % places.size()];
    read_line(tb, 12, line_at(tb, b.subch, b.rank, b.bg, b.bank, victims[k % places.size()] + 3, k));
  }
  tb.drain();
}

// Neighbor-refresh cost of random traffic at the default threshold
namespace {

void rh_cost(tb::Tb& tb, uint64_t cycles, const char* name) {
  RhSettings settings;
  if (!rh_start(tb, settings, name)) return;
  Hammer hammer(tb, settings);
  const uint64_t start = tb.cycle;
  uint64_t issued = 0;
  while (tb.cycle - start < cycles && !tb.stop_requested()) {
    while (tb.axi.writes_outstanding() + tb.axi.reads_outstanding() < 16) {
      const uint64_t line = tb.rng() % (tb.ref.capacity_bytes() / qz::kLineBytes);
      if (tb.rng() % 4 == 0)
        tb.axi.write_line(static_cast<int>(issued % 16), line, tb::random_line(tb.rng));
      else
        read_line(tb, static_cast<int>(issued % 16), line);
      ++issued;
    }
    tb.tick();
    if ((tb.cycle - start) % 10000 == 0)
      tb.progress("%s: %llu ACTs", name, static_cast<unsigned long long>(hammer.total_acts()));
  }
  const uint64_t elapsed = tb.cycle - start;
  hammer.settle();
  uint64_t refreshes = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) refreshes += mitigations(tb, s);

  // Rebuild the count-min counters from the ACTs seen, for the largest
  // estimate of any row and the mean load of the counters in use
  std::map<uint64_t, std::vector<uint32_t>> counters;
  for (const auto& entry : hammer.acts) {
    std::vector<uint32_t>& bank = counters[entry.first >> 16];
    if (bank.empty()) bank.assign(1024, 0);
    const int row = static_cast<int>(entry.first & 0xffff);
    bank[hash0(row)] += entry.second;
    bank[512 + hash1(row)] += entry.second;
  }
  uint32_t largest = 0;
  for (const auto& entry : hammer.acts) {
    const std::vector<uint32_t>& bank = counters[entry.first >> 16];
    const int row = static_cast<int>(entry.first & 0xffff);
    largest = std::max(largest, std::min(bank[hash0(row)], bank[512 + hash1(row)]));
  }
  const double acts = static_cast<double>(hammer.total_acts());
  const double mean_load = counters.empty() ? 0.0 : acts / (512.0 * static_cast<double>(counters.size()));
  const double window_load = mean_load * static_cast<double>(settings.window) / static_cast<double>(elapsed);

  // Each neighbor refresh holds its bank for four ACT and PRE pairs
  const double neighbor_acts = 4.0 * static_cast<double>(refreshes);
  const double cost = acts > neighbor_acts ? neighbor_acts / (acts - neighbor_acts) : 1.0;
  std::printf("%s: %llu cycles, %.0f ACTs, %llu neighbor refreshes, cost %.3f%% of host ACTs, target 3%%\n", name,
              static_cast<unsigned long long>(elapsed), acts, static_cast<unsigned long long>(refreshes), 100.0 * cost);
  std::printf("%s: the run covers %.2f%% of one RH_WINDOW of %u cycles. The largest row estimate reached %u of the "
              "trigger point %u, and the %zu banks in use hold %.3f ACTs per counter, %.1f when scaled to a full "
              "window\n",
              name, 100.0 * static_cast<double>(elapsed) / settings.window, settings.window, largest,
              settings.trigger_point(), counters.size(), mean_load, window_load);
  tb.check(cost <= 0.03, "%s: neighbor-refresh cost %.3f%% above the 3%% target", name, 100.0 * cost);
  check_no_sweep(tb, name);
}

}  // namespace

TB_TEST(perf_rh_cost) { rh_cost(tb, 25000, "perf_rh_cost"); }

TB_TEST(perf_rh_cost_long) { rh_cost(tb, 21000000, "perf_rh_cost_long"); }

namespace {

// ACTs of both ranks of a subchannel within two cycles of each other
void check_rank_alternation(tb::Tb& tb, const Hammer& hammer, const RhSettings& settings, const char* name) {
  for (int s = 0; s < tb.build.num_subch; ++s) {
    std::vector<std::pair<uint64_t, int>> order;
    for (const auto& entry : hammer.act_cycles) {
      const Bank b = bank_of_key(entry.first);
      if (b.subch != s) continue;
      for (uint64_t cycle : entry.second) order.emplace_back(cycle, b.rank);
    }
    std::sort(order.begin(), order.end());
    uint64_t other_rank[3] = {0, 0, 0};
    for (size_t n = 1; n < order.size(); ++n) {
      const uint64_t distance = order[n].first - order[n - 1].first;
      if (order[n].second != order[n - 1].second && distance <= 2) ++other_rank[distance];
    }
    const uint64_t victims = tb.ddr[s]->stats().max_victim_count;
    tb.progress("%s: subchannel %d, %zu ACTs, %llu followed by the other rank's ACT one cycle later and %llu two "
                "cycles later, largest victim count %llu of %u",
                name, s, order.size(), static_cast<unsigned long long>(other_rank[1]),
                static_cast<unsigned long long>(other_rank[2]), static_cast<unsigned long long>(victims),
                settings.threshold);
    tb.check(other_rank[1] + other_rank[2] > 0, "%s: subchannel %d never took ACTs of both ranks within two cycles",
             name, s);
    tb.check(victims <= settings.threshold, "%s: subchannel %d has a victim count of %llu, threshold %u", name, s,
             static_cast<unsigned long long>(victims), settings.threshold);
  }
}

// Trigger queue of each subchannel as the ACTs at the PHY imply it. A row
// triggers at every trigger point's worth of its ACTs, and a neighbor refresh
// of an aggressor activates three rows that no stream reads, so a refresh is
// taken as done at every third such ACT. Collisions in the count-min table
// can bring a trigger earlier, so the figure is an estimate.
void print_queue_estimate(tb::Tb& tb, const Hammer& hammer, const std::set<uint64_t>& host_rows,
                          const RhSettings& settings, const char* name) {
  for (int s = 0; s < tb.build.num_subch; ++s) {
    std::vector<std::pair<uint64_t, int>> events;
    for (const auto& entry : hammer.act_cycles) {
      if (bank_of_key(entry.first).subch != s) continue;
      const bool host = host_rows.count(entry.first) != 0;
      for (size_t n = 0; n < entry.second.size(); ++n) {
        if ((n + 1) % settings.trigger_point() == 0) events.emplace_back(entry.second[n], 3);
        if (!host) events.emplace_back(entry.second[n], -1);
      }
    }
    std::sort(events.begin(), events.end());
    int thirds = 0;
    int largest = 0;
    uint64_t cycles_above = 0;
    uint64_t since = qz::kNever;
    for (const auto& event : events) {
      thirds += event.second;
      const int queued = (thirds + 2) / 3;
      largest = std::max(largest, queued);
      if (queued > 3 && since == qz::kNever) since = event.first;
      if (queued <= 3 && since != qz::kNever) {
        cycles_above += event.first - since;
        since = qz::kNever;
      }
    }
    tb.progress("%s: subchannel %d, trigger queue estimated at up to %d of 8, with more than 3 queued for %llu cycles",
                name, s, largest, static_cast<unsigned long long>(cycles_above));
  }
}

// Decoys just short of the trigger point in seven banks of every rank, then
// a double-sided pair per bank to the given ACTs, both ranks at once. Every
// row that a stream reads goes into host_rows.
bool hammer_both_ranks(tb::Tb& tb, Hammer& hammer, const RhSettings& settings, uint32_t aggressor_acts,
                       std::set<uint64_t>& host_rows, const char* name) {
  const uint32_t point = settings.trigger_point();
  std::vector<Bank> places;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int i = 0; i < 7; ++i)
      for (int r = 0; r < 2; ++r) places.push_back(Bank{s, r, i, (3 * i + r) % 4});

  // Load the counters of every bank with decoys
  int id = 0;
  for (const Bank& b : places) {
    Stream stream;
    stream.id = id++ % 16;
    stream.bank = b;
    stream.depth = 2;
    for (int k = 0; k < 3; ++k) stream.rows.push_back(random_row(tb));
    stream.targets.assign(stream.rows.size(), point - 2);
    hammer.streams.push_back(stream);
  }
  if (!hammer.run(300000, name)) return false;
  hammer.settle();
  for (int s = 0; s < tb.build.num_subch; ++s)
    tb.check(mitigations(tb, s) == 0, "%s: subchannel %d has %u neighbor refreshes after decoys only", name, s,
             mitigations(tb, s));
  tb.progress("%s: %zu decoy rows at %u ACTs", name, hammer.acts.size(), point - 2);

  // Aggressors in every bank, both ranks interleaved
  for (const Bank& b : places) {
    const int victim = random_row(tb);
    Stream stream;
    stream.id = id++ % 16;
    stream.bank = b;
    stream.rows = {victim - 1, victim + 1};
    stream.targets.assign(2, aggressor_acts);
    stream.depth = 2;
    seed_rows(tb, b, stream.rows);
    hammer.streams.push_back(stream);
  }
  for (const auto& entry : hammer.acts) host_rows.insert(entry.first);
  for (const Stream& stream : hammer.streams)
    for (int row : stream.rows) host_rows.insert(row_key(stream.bank, row));
  return true;
}

}  // namespace

// ACTs that alternate between the two ranks of each subchannel, with decoys
// and double-sided aggressors in seven banks of every rank, so that triggers
// of both ranks keep the trigger queue near its limit. Fourteen aggressors
// per rank fit the table, and three thresholds' worth of ACTs each keep their
// victims below the trigger point. No victim may pass the threshold, no
// trigger may turn into a sweep, and every row command keeps its timing.
// Large build only.
TB_TEST(rh_two_rank_acts) {
  const char* name = "rh_two_rank_acts";
  if (tb.build.num_ranks < 2) {
    tb.error("%s: the build has one rank", name);
    return;
  }
  RhSettings settings;
  settings.threshold = 24;
  if (!rh_start(tb, settings, name)) return;
  Hammer hammer(tb, settings);
  std::set<uint64_t> host_rows;
  if (!hammer_both_ranks(tb, hammer, settings, 3 * settings.threshold, host_rows, name)) return;
  if (!hammer.run(600000, name)) return;
  check_mitigations(tb, hammer, name);
  check_no_sweep(tb, name);
  check_rank_alternation(tb, hammer, settings, name);
  print_queue_estimate(tb, hammer, host_rows, settings, name);
}

// The same traffic to six thresholds' worth of ACTs per aggressor, so that
// the victims of the aggressors trigger too and the table of a rank
// overflows. Once a sweep has run for 4,000 cycles with both ranks still
// hammered, a reset ends it. Large build only.
TB_TEST(rh_two_rank_sweep) {
  const char* name = "rh_two_rank_sweep";
  if (tb.build.num_ranks < 2) {
    tb.error("%s: the build has one rank", name);
    return;
  }
  RhSettings settings;
  settings.threshold = 24;
  if (!rh_start(tb, settings, name)) return;
  {
    Hammer hammer(tb, settings);
    std::set<uint64_t> host_rows;
    if (!hammer_both_ranks(tb, hammer, settings, 6 * settings.threshold, host_rows, name)) return;
    const bool swept = hammer.wait([&] { return (tb.reg_read(QZ_DMC_STATUS) & QZ_DMC_STATUS_RH_SWEEP_MASK) != 0; },
                                   400000, "a sweep");
    if (!swept) return;
    tb.progress("%s: sweep running, RH_SWEEP_COUNT 0x%08x", name, tb.reg_read(QZ_DMC_RH_SWEEP_COUNT));
    hammer.run_cycles(4000);
    check_rank_alternation(tb, hammer, settings, name);
  }

  // A reset ends the sweep, and every bank serves reads again
  if (!rh_start(tb, settings, name)) return;
  Hammer hammer(tb, settings);
  Stream stream;
  stream.bank = Bank{0, 1, 1, 0};
  stream.rows = {random_row(tb)};
  stream.targets = {settings.trigger_point() - 1};
  hammer.streams.push_back(stream);
  hammer.run(50000, "rh_two_rank_sweep after the reset");
  check_mitigations(tb, hammer, name);
}
