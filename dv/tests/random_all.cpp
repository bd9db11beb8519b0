// Full-feature random test

#include <algorithm>
#include <map>
#include <set>

#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

constexpr uint32_t kRhThreshold = 128;
constexpr uint32_t kScrubInterval = 16;
constexpr uint32_t kPdIdle = 8;
constexpr uint32_t kMinIsolations = 5;
constexpr int kRowsPer100k = 16;

class RandomAll {
 public:
  RandomAll(tb::Tb& tb, uint64_t cycles)
      : tb_(tb), watch_(tb), cycles_(cycles),
        rows_(static_cast<int>(std::max<uint64_t>(1, cycles / 100000)) * kRowsPer100k) {}

  void run();

 private:
  struct ScrubTarget {
    uint64_t line = 0;
    tb::WritePtr write;
    bool flipped = false;
  };

  bool start();
  void pick_faulty_ranks();
  bool in_region(uint64_t line) const;
  uint64_t pick_line();
  BurstShape shape_in(uint64_t line);
  void note_write(uint64_t line);
  void issue();
  bool flippable(uint64_t line, int subch) const;
  void flip();
  void plant_scrub_targets();
  void flip_scrub_targets();
  void poll();
  void adr_cycle();
  void reset_mid_traffic();
  void read_back(const char* what);
  int rank_index(uint64_t line) const;

  tb::Tb& tb_;
  tb::FaultWatch watch_;
  const uint64_t cycles_;
  const int rows_;
  tb::StartConfig config_;
  int first_row_ = 0;
  std::set<uint64_t> touched_;
  std::set<uint64_t> touched_since_reset_;
  std::vector<uint64_t> written_;
  std::vector<uint64_t> recent_;
  std::map<uint64_t, uint64_t> last_write_;
  std::set<uint64_t> flipped_;
  std::set<uint64_t> reserved_;
  std::vector<ScrubTarget> scrub_targets_;

  // Faults stay in one device per rank, so a mark always covers them
  std::array<int, 4> weak_device_{{-1, -1, -1, -1}};
  int lane_rank_ = 0;
  int dead_rank_ = 0;
  uint64_t flips_ = 0;
  uint64_t adr_cycles_ = 0;
  uint64_t resets_ = 0;

  // Isolations, marks and scrub repairs, with the counts lost to the reset added back
  std::array<uint32_t, 2> isolations_before_reset_{};
  std::array<uint32_t, 2> scrub_repairs_before_reset_{};
  std::array<int, 2> marks_{};
};

int RandomAll::rank_index(uint64_t line) const {
  const qz::DramAddr dram = qz::map_line(tb_.build, line, false);
  return 2 * dram.subch + dram.rank;
}

// Every bank group and bank, rows_ rows per rank. Few enough ACTs reach one
// row that fewer than 16 rows of a rank pass the tracker's trigger point in a
// CI run, so no bank sweep starts.
bool RandomAll::in_region(uint64_t line) const {
  if (line * 64 >= tb_.ref.capacity_bytes()) return false;
  const qz::DramAddr dram = qz::map_line(tb_.build, line, false);
  return dram.row >= first_row_ && dram.row < first_row_ + rows_;
}

uint64_t RandomAll::pick_line() {
  for (;;) {
    uint64_t line;

    // Half of the picks go back to a line written lately, so that reads and writes meet
    if (!recent_.empty() && tb_.rng() % 2 == 0) {
      line = recent_[tb_.rng() % recent_.size()];
    } else {
      const int index = static_cast<int>(tb_.rng() % (tb_.build.num_subch * tb_.build.num_ranks));
      const int subch = index / tb_.build.num_ranks;
      const int rank = index % tb_.build.num_ranks;
      const int bg = static_cast<int>(tb_.rng() % 8);
      const int bank = static_cast<int>(tb_.rng() % 4);
      const int row = first_row_ + static_cast<int>(tb_.rng() % rows_);
      line = line_at(tb_, subch, rank, bg, bank, row, static_cast<int>(tb_.rng() % 64));
    }
    if (!reserved_.count(line)) return line;
  }
}

bool RandomAll::start() {
  // Capacity up to the last row of the traffic after the reset, so the scrub walk stays in the traffic's rows
  const int rows_per_mib = tb_.build.num_subch == 2 ? 2 : 8;
  const int last_row = 2 * rows_ + 8;
  config_.capacity_mib = static_cast<uint32_t>((last_row + rows_per_mib - 1) / rows_per_mib);

  // Persistent window over a quarter of the rows of the traffic
  const uint32_t row_pages = tb_.build.num_subch == 2 ? 128 : 32;
  config_.persist_base = static_cast<uint32_t>(first_row_ + rows_ / 4) * row_pages + row_pages / 4;
  config_.persist_limit = config_.persist_base + row_pages * static_cast<uint32_t>(rows_ / 4);
  if (!tb_.start(config_)) return false;
  tb_.progress("started: rows %d to %d, capacity %u MiB, scrub every %u cycles, PD_IDLE %u, RH_THRESHOLD %u",
               first_row_, first_row_ + rows_ - 1, config_.capacity_mib, config_.scrub_interval, config_.pd_idle,
               config_.rh_threshold);
  return true;
}

void RandomAll::pick_faulty_ranks() {
  const int ranks = tb_.build.num_subch * tb_.build.num_ranks;
  lane_rank_ = 0;
  dead_rank_ = ranks - 1;
  const int lane_device = static_cast<int>(tb_.rng() % 5);
  weak_device_[lane_rank_] = lane_device;
  weak_device_[dead_rank_] = lane_rank_ == dead_rank_ ? lane_device : static_cast<int>(tb_.rng() % 5);
}

// Burst inside one line, or across two lines of the region
BurstShape RandomAll::shape_in(uint64_t line) {
  const int max_size = full_size(tb_);
  for (;;) {
    BurstShape shape;
    shape.size = static_cast<int>(tb_.rng() % (max_size + 1));
    shape.type = static_cast<qz::Burst>(tb_.rng() % 3);
    const int bytes = 1 << shape.size;
    const bool pair = in_region(line + 1) && !reserved_.count(line + 1);
    const uint64_t span = (tb_.rng() % 8 == 0 && pair) ? 128 : 64;
    if (shape.type == qz::Burst::Wrap) {
      const int lens[] = {1, 3, 7, 15};
      shape.len = lens[tb_.rng() % 4];
      shape.addr = (line * 64 + tb_.rng() % 64) & ~static_cast<uint64_t>(bytes - 1);
      if (static_cast<uint64_t>(bytes) * (shape.len + 1) > 64) continue;
    } else if (shape.type == qz::Burst::Fixed) {
      shape.len = static_cast<int>(tb_.rng() % 16);
      shape.addr = line * 64 + tb_.rng() % 64;
    } else {
      shape.addr = line * 64 + tb_.rng() % 64;
      const uint64_t aligned = shape.addr & ~static_cast<uint64_t>(bytes - 1);
      const uint64_t room = line * 64 + span - aligned;
      shape.len = static_cast<int>(tb_.rng() % (room / bytes));
    }
    if (qz::burst_legal(shape.addr, shape.len, shape.size, shape.type, tb_.build.data_bytes)) return shape;
  }
}

void RandomAll::note_write(uint64_t line) {
  if (touched_.insert(line).second) written_.push_back(line);
  touched_since_reset_.insert(line);
  last_write_[line] = tb_.cycle;
  if (recent_.size() < static_cast<size_t>(4 * rows_)) {
    recent_.push_back(line);
  } else {
    recent_[tb_.rng() % recent_.size()] = line;
  }
}

void RandomAll::issue() {
  const uint64_t line = pick_line();
  const int id = static_cast<int>(tb_.rng() % 16);
  const int kind = static_cast<int>(tb_.rng() % 100);
  if (kind < 38) {
    shape_read(tb_, id, shape_in(line));
  } else if (kind < 44) {
    read_line(tb_, id, line);
  } else if (kind < 62) {
    tb_.axi.write_line(id, line, tb::random_line(tb_.rng));
    note_write(line);
  } else if (kind < 95) {
    const BurstShape shape = shape_in(line);
    random_write(tb_, id, shape, 70);
    std::set<uint64_t> lines;
    for (const qz::BeatLanes& beat : qz::burst_beats(shape.addr, shape.len, shape.size, shape.type, tb_.build.data_bytes))
      lines.insert(beat.addr / 64);
    for (uint64_t written : lines) note_write(written);
  } else {
    tb_.axi.fence(id);
  }
}

// A line takes one flip: written since the reset, not lately, in a rank without a mark
bool RandomAll::flippable(uint64_t line, int subch) const {
  const qz::DramAddr dram = qz::map_line(tb_.build, line, false);
  if (dram.subch != subch || flipped_.count(line) || reserved_.count(line)) return false;
  if (!touched_since_reset_.count(line) || watch_.marked(dram.subch, dram.rank)) return false;
  auto found = last_write_.find(line);
  return found == last_write_.end() || tb_.cycle - found->second > 3000;
}

// Single-bit flip of a stored line in the weak device of its rank, then a read
// of the line, which isolates it
void RandomAll::flip() {
  if (written_.empty()) return;
  const int subch = static_cast<int>(flips_ % tb_.build.num_subch);
  for (int tries = 0; tries < 32; ++tries) {
    const uint64_t line = written_[tb_.rng() % written_.size()];
    if (!flippable(line, subch)) continue;
    const int weak = weak_device_[rank_index(line)];
    const int device = weak >= 0 ? weak : static_cast<int>(tb_.rng() % 5);
    tb_.flip_stored(line, device, static_cast<int>(tb_.rng() % 16), static_cast<uint8_t>(1u << (tb_.rng() % 8)));
    flipped_.insert(line);
    read_line(tb_, static_cast<int>(tb_.rng() % 16), line);
    ++flips_;
    return;
  }
}

// Full writes of lines spread over the first rows of the scrub walk, in the
// ranks that never fail where the build has them, which no other traffic
// touches. Their flips are found by the scrub alone.
void RandomAll::plant_scrub_targets() {
  for (int n = 0; n < 6; ++n) {
    int subch = 0;
    int rank = 0;
    if (tb_.build.num_subch == 2) {
      subch = n % 2;
      rank = subch == 0 ? 1 : 0;
    }
    const uint64_t index = 96 * (n + 1) + tb_.rng() % 32;
    const int col = static_cast<int>(index % 64);
    const int bank = static_cast<int>((index / 64) % 4);
    const int bg = static_cast<int>((index / 256) % 8);
    const int row = first_row_ + static_cast<int>(index / 2048);
    const uint64_t line = line_at(tb_, subch, rank, bg, bank, row, col);
    ScrubTarget target;
    target.line = line;
    reserved_.insert(line);
    target.write = tb_.axi.write_line(static_cast<int>(tb_.rng() % 16), line, tb::random_line(tb_.rng));
    note_write(line);
    scrub_targets_.push_back(target);
    tb_.progress("scrub target line 0x%llx, subchannel %d rank %d, walk position %llu",
                 static_cast<unsigned long long>(line), subch, rank, static_cast<unsigned long long>(index));
  }
  recent_.clear();
}

// Flip a planted line once the device model holds its write
void RandomAll::flip_scrub_targets() {
  for (ScrubTarget& target : scrub_targets_) {
    if (target.flipped || target.write->b_cycle == qz::kNever || tb_.cycle < target.write->b_cycle + 200) continue;
    if (!tb_.line_stored(target.line, watch_.last(), nullptr)) continue;
    const int weak = weak_device_[rank_index(target.line)];
    const int device = weak >= 0 ? weak : static_cast<int>(tb_.rng() % 5);
    tb_.flip_stored(target.line, device, static_cast<int>(tb_.rng() % 16), static_cast<uint8_t>(1u << (tb_.rng() % 8)));
    target.flipped = true;
    ++flips_;
  }
}

// Poll the marks and the log, and count the marks the controller set
void RandomAll::poll() {
  std::array<bool, 4> before{};
  for (int index = 0; index < 4; ++index)
    before[index] = watch_.marked(index / 2, index % 2);
  watch_.poll();
  for (int s = 0; s < tb_.build.num_subch; ++s)
    for (int r = 0; r < tb_.build.num_ranks; ++r)
      if (!before[2 * s + r] && watch_.marked(s, r)) ++marks_[s];
  tb_.collect_log();
}

// Drain to self-refresh, check that every acknowledged write is stored, resume
void RandomAll::adr_cycle() {
  const uint64_t start = tb_.cycle;
  tb_.progress("ADR raised with %zu writes and %zu reads outstanding", tb_.axi.writes_outstanding(),
               tb_.axi.reads_outstanding());
  tb_.misc.adr_req = true;
  if (!tb_.wait_for([&] { return tb_.misc.adr_done; }, 200000, "o_adr_done")) return;
  tb_.progress("ADR done after %llu cycles", static_cast<unsigned long long>(tb_.cycle - start));
  if (!tb_.wait_for([&] { return tb_.axi.writes_unacked() == 0; }, 20000, "B of every accepted write during ADR"))
    return;
  for (int s = 0; s < tb_.build.num_subch; ++s)
    for (int r = 0; r < tb_.build.num_ranks; ++r)
      tb_.check(tb_.ddr[s]->in_self_refresh(r), "subchannel %d rank %d not in self-refresh at o_adr_done", s, r);
  const uint32_t status = tb_.reg_read(tb::reg::kStatus);
  tb_.check(status & tb::reg::kStatusAdrDone, "STATUS 0x%08x: ADR_DONE clear at o_adr_done", status);
  const uint32_t dev_mark = tb_.reg_read(tb::reg::kDevMark);
  int wrong = 0;
  for (uint64_t line : touched_) {
    std::string why;
    if (!tb_.line_stored(line, dev_mark, &why) && ++wrong <= 5) tb_.error("after ADR: %s", why.c_str());
  }
  tb_.progress("ADR: %zu lines checked in DRAM, %d wrong", touched_.size(), wrong);
  tb_.misc.adr_req = false;
  tb_.wait_for([&] { return !tb_.misc.adr_done; }, 100, "o_adr_done to fall");
  tb_.reg_write(tb::reg::kIntStatus, tb::reg::kIntAdrDone);
  ++adr_cycles_;
}

void RandomAll::reset_mid_traffic() {
  // A reset during an isolation leaves its line undefined, which the models follow
  const bool isolating = tb_.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating;
  for (int s = 0; s < tb_.build.num_subch; ++s) {
    isolations_before_reset_[s] = tb_.reg_read(tb::reg::iso_count(s)) & 0xffff;
    scrub_repairs_before_reset_[s] = tb_.reg_read(tb::reg::scrub_count(s)) >> 16;
  }
  tb_.progress("reset with %zu writes and %zu reads outstanding, %s", tb_.axi.writes_outstanding(),
               tb_.axi.reads_outstanding(), isolating ? "during an isolation" : "between isolations");
  tb_.reset(8, true);
  watch_.after_reset();
  ++resets_;

  // The tracker starts from empty tables while the DRAM keeps its victim
  // counts, so move the traffic to fresh rows. Scrub stays off, because
  // its walk would start again on the rows it already activated.
  first_row_ += rows_ + 8;
  touched_since_reset_.clear();
  written_.clear();
  recent_.clear();
  config_.scrub_interval = 0;
  start();
}

// Lines written before a reset are checked in DRAM only, because reading
// them would add ACTs to rows whose tracker counts the reset cleared
void RandomAll::read_back(const char* what) {
  for (uint64_t line : touched_since_reset_) read_line(tb_, static_cast<int>(line % 16), line);
  tb_.drain(400000);
  tb_.progress("%s: %zu lines read back", what, touched_since_reset_.size());
}

void RandomAll::run() {
  config_.pd_idle = kPdIdle;
  config_.scrub_interval = kScrubInterval;
  config_.rh_threshold = kRhThreshold;
  for (auto& model : tb_.ddr) model->set_rh_threshold(static_cast<int>(kRhThreshold), true);
  if (!start()) return;
  tb_.mirror_faults = false;
  pick_faulty_ranks();
  plant_scrub_targets();

  // Event times as fractions of the run
  const uint64_t begin = tb_.cycle;
  const uint64_t lane_at = begin + cycles_ / 4;
  const uint64_t dead_at = begin + cycles_ / 2;
  const std::vector<uint64_t> adr_at = {begin + cycles_ * 35 / 100, begin + cycles_ * 80 / 100};
  const uint64_t reset_at = begin + cycles_ * 62 / 100;
  bool lane_done = false;
  bool dead_done = false;
  bool reset_done = false;
  size_t adr_next = 0;
  uint64_t next_flip = begin + 1000;
  uint64_t next_report = begin + 10000;
  uint64_t next_poll = begin + 500;

  while (tb_.cycle - begin < cycles_ && !tb_.stop_requested()) {
    if (tb_.axi.reads_outstanding() + tb_.axi.writes_outstanding() < 20 && tb_.rng() % 4 == 0) issue();
    tb_.tick();

    if (tb_.cycle >= next_flip) {
      flip();
      next_flip = tb_.cycle + 1000 + tb_.rng() % 1000;
    }
    if (!lane_done && tb_.cycle >= lane_at) {
      lane_done = true;
      const int s = lane_rank_ / 2;
      const int r = lane_rank_ % 2;
      const int dq = static_cast<int>(tb_.rng() % 8);
      tb_.progress("DQ %d of device %d, subchannel %d rank %d, sticks", dq, weak_device_[lane_rank_], s, r);
      tb_.stuck_lane(s, r, weak_device_[lane_rank_], dq, (tb_.rng() & 1) != 0);
      watch_.failing(s, r, weak_device_[lane_rank_]);
    }
    if (!dead_done && tb_.cycle >= dead_at) {
      dead_done = true;
      const int s = dead_rank_ / 2;
      const int r = dead_rank_ % 2;
      const qz::DeadMode mode = static_cast<qz::DeadMode>(tb_.rng() % 3);
      tb_.progress("device %d of subchannel %d rank %d dies (mode %d)", weak_device_[dead_rank_], s, r,
                   static_cast<int>(mode));
      tb_.dead_device(s, r, weak_device_[dead_rank_], mode);
      watch_.failing(s, r, weak_device_[dead_rank_]);
    }
    if (adr_next < adr_at.size() && tb_.cycle >= adr_at[adr_next]) {
      ++adr_next;
      adr_cycle();
    }
    if (!reset_done && tb_.cycle >= reset_at) {
      reset_done = true;
      reset_mid_traffic();
    }
    if (tb_.cycle >= next_poll) {
      poll();
      if (!reset_done) flip_scrub_targets();
      next_poll = tb_.cycle + 500;
    }
    if (tb_.cycle >= next_report) {
      tb_.progress("%llu writes, %llu reads, %llu flips, %llu poisoned beats before a mark, %zu log records",
                   static_cast<unsigned long long>(tb_.axi.writes_done),
                   static_cast<unsigned long long>(tb_.axi.reads_done), static_cast<unsigned long long>(flips_),
                   static_cast<unsigned long long>(tb_.axi.poison_excused), tb_.log_records.size());
      next_report += 10000;
    }
  }
  if (tb_.stop_requested()) return;
  tb_.drain(200000);

  // Every failing rank ends marked, and every read after its mark is clean
  read_back("first read-back");
  for (int index = 0; index < 4; ++index) {
    const int s = index / 2;
    const int r = index % 2;
    if (s >= tb_.build.num_subch || r >= tb_.build.num_ranks || !watch_.failing(s, r)) continue;
    if (!watch_.marked(s, r) && watch_.wait_mark(s, r, 40000)) ++marks_[s];
    if (watch_.marked(s, r)) watch_.check_marked(s, r);
  }
  const uint64_t excused = tb_.axi.poison_excused;
  read_back("read-back after the marks");
  tb_.check(tb_.axi.poison_excused == excused, "poison returned after every failing rank was marked");
  tb_.wait_idle_status();
  const uint32_t dev_mark = tb_.reg_read(tb::reg::kDevMark);
  int wrong = 0;
  for (uint64_t line : touched_) {
    std::string why;
    if (!tb_.line_stored(line, dev_mark, &why) && ++wrong <= 5) tb_.error("at the end: %s", why.c_str());
  }
  tb_.progress("%zu lines checked in DRAM, %d wrong", touched_.size(), wrong);

  // Isolations per subchannel, the counts before the reset added back
  std::string counters;
  uint32_t scrub_repairs = 0;
  for (int s = 0; s < tb_.build.num_subch; ++s) {
    const uint32_t iso = tb_.reg_read(tb::reg::iso_count(s));
    const uint32_t isolations = isolations_before_reset_[s] + (iso & 0xffff);
    const uint32_t scrub = tb_.reg_read(tb::reg::scrub_count(s));
    scrub_repairs += scrub_repairs_before_reset_[s] + (scrub >> 16);
    char text[200];
    std::snprintf(text, sizeof text,
                  " subchannel %d: %u isolations (%u before the reset), %d marks, %u scrub repairs, RH_MITIG_COUNT %u;",
                  s, isolations, isolations_before_reset_[s], marks_[s], scrub_repairs_before_reset_[s] + (scrub >> 16),
                  tb_.reg_read(tb::reg::rh_mitig_count(s)));
    counters += text;
    tb_.check(isolations >= kMinIsolations, "subchannel %d saw %u isolations, at least %u needed", s, isolations,
              kMinIsolations);
    tb_.check(marks_[s] >= 1, "no isolation marked a device in subchannel %d", s);
  }
  const uint32_t sweeps = tb_.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  tb_.progress("random_all:%s %llu ADR cycles, %llu resets, %llu flips, %zu scrub targets, RH_SWEEP_COUNT 0x%08x",
               counters.c_str(), static_cast<unsigned long long>(adr_cycles_), static_cast<unsigned long long>(resets_),
               static_cast<unsigned long long>(flips_), scrub_targets_.size(), sweeps);
  tb_.check(scrub_repairs >= 1, "the scrub walk repaired no line that the traffic wrote");
  tb_.check(adr_cycles_ == 2, "%llu of 2 ADR cycles completed", static_cast<unsigned long long>(adr_cycles_));
  uint64_t victim = 0;
  for (const auto& model : tb_.ddr) victim = std::max(victim, model->stats().max_victim_count);
  tb_.progress("random_all: %llu cycles, largest victim count %llu of %u", static_cast<unsigned long long>(tb_.cycle),
               static_cast<unsigned long long>(victim), kRhThreshold);
}

}  // namespace

TB_TEST(random_all) {
  tb.progress("random_all: 100000 cycles of traffic");
  RandomAll(tb, 100000).run();
}

TB_TEST(random_all_long) {
  tb.progress("random_all_long: 1000000 cycles of traffic");
  RandomAll(tb, 1000000).run();
}
