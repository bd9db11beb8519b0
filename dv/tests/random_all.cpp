// Full-feature random test

#include <set>

#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

constexpr uint32_t kRhThreshold = 128;
constexpr uint32_t kScrubInterval = 64;
constexpr uint32_t kPdIdle = 8;

class RandomAll {
 public:
  RandomAll(tb::Tb& tb, uint64_t cycles) : tb_(tb), watch_(tb), cycles_(cycles) {}

  void run();

 private:
  bool start();
  void pick_faulty_ranks();
  bool hot(uint64_t line) const;
  void pick_hot_lines();
  uint64_t hot_line();
  BurstShape shape_in(uint64_t line);
  void issue();
  void flip();
  void adr_cycle();
  void reset_mid_traffic();
  void read_back(const char* what);
  int rank_index(uint64_t line) const;

  tb::Tb& tb_;
  tb::FaultWatch watch_;
  const uint64_t cycles_;
  tb::StartConfig config_;
  std::vector<uint64_t> hot_lines_;
  int hot_row_ = 16;
  std::set<uint64_t> touched_;
  std::set<uint64_t> touched_since_reset_;
  std::set<uint64_t> flipped_;

  // Faults stay in one device per rank, so a mark always covers them
  std::array<int, 4> weak_device_{{-1, -1, -1, -1}};
  int lane_rank_ = 0;
  int dead_rank_ = 0;
  uint64_t flips_ = 0;
  uint64_t adr_cycles_ = 0;
  uint64_t resets_ = 0;
};

int RandomAll::rank_index(uint64_t line) const {
  const qz::DramAddr dram = qz::map_line(tb_.build, line, false);
  return 2 * dram.subch + dram.rank;
}

// Two bank groups, two banks and two rows per rank, so fewer than 16 rows of a
// rank reach the tracker threshold and no bank sweep is started. The rows lie
// past the reach of the scrub walk.
bool RandomAll::hot(uint64_t line) const {
  const qz::DramAddr dram = qz::map_line(tb_.build, line, false);
  return dram.bg < 2 && dram.bank < 2 && dram.row >= hot_row_ && dram.row < hot_row_ + 2;
}

void RandomAll::pick_hot_lines() {
  hot_lines_.clear();
  for (int s = 0; s < tb_.build.num_subch; ++s)
    for (int r = 0; r < tb_.build.num_ranks; ++r)
      for (int bg = 0; bg < 2; ++bg)
        for (int bank = 0; bank < 2; ++bank)
          for (int row = hot_row_; row < hot_row_ + 2; ++row)
            for (int col = 0; col < 64; ++col) hot_lines_.push_back(line_at(tb_, s, r, bg, bank, row, col));
}

uint64_t RandomAll::hot_line() { return hot_lines_[tb_.rng() % hot_lines_.size()]; }

bool RandomAll::start() {
  // Persistent window over half of the hot lines of the first hot row
  const uint32_t row_pages = tb_.build.num_subch == 2 ? 128 : 32;
  config_.persist_base = static_cast<uint32_t>(hot_row_) * row_pages + row_pages / 4;
  config_.persist_limit = config_.persist_base + row_pages / 2;
  if (!tb_.start(config_)) return false;
  tb_.progress("started: scrub every %u cycles, PD_IDLE %u, RH_THRESHOLD %u", config_.scrub_interval, config_.pd_idle,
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

// Burst inside one line, or across two hot lines
BurstShape RandomAll::shape_in(uint64_t line) {
  const int max_size = full_size(tb_);
  for (;;) {
    BurstShape shape;
    shape.size = static_cast<int>(tb_.rng() % (max_size + 1));
    shape.type = static_cast<qz::Burst>(tb_.rng() % 3);
    const int bytes = 1 << shape.size;
    const uint64_t span = (tb_.rng() % 8 == 0 && hot(line + 1)) ? 128 : 64;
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

void RandomAll::issue() {
  const uint64_t line = hot_line();
  const int id = static_cast<int>(tb_.rng() % 16);
  const int kind = static_cast<int>(tb_.rng() % 100);
  if (kind < 38) {
    shape_read(tb_, id, shape_in(line));
  } else if (kind < 44) {
    read_line(tb_, id, line);
  } else if (kind < 62) {
    tb_.axi.write_line(id, line, tb::random_line(tb_.rng));
    touched_.insert(line);
    touched_since_reset_.insert(line);
  } else if (kind < 95) {
    const BurstShape shape = shape_in(line);
    random_write(tb_, id, shape, 70);
    for (uint64_t touched : {line, line + 1})
      if (touched == line || hot(touched)) {
        touched_.insert(touched);
        touched_since_reset_.insert(touched);
      }
  } else {
    tb_.axi.fence(id);
  }
}

// Single-bit flip of a stored line, in the weak device of a faulty rank
void RandomAll::flip() {
  if (touched_.empty()) return;
  auto it = touched_.begin();
  std::advance(it, tb_.rng() % touched_.size());
  const uint64_t line = *it;
  if (flipped_.count(line)) return;
  const int weak = weak_device_[rank_index(line)];
  const int device = weak >= 0 ? weak : static_cast<int>(tb_.rng() % 5);
  tb_.flip_stored(line, device, static_cast<int>(tb_.rng() % 16), static_cast<uint8_t>(1u << (tb_.rng() % 8)));
  flipped_.insert(line);
  ++flips_;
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
  // Reset only between isolations, so no line is left holding a test pattern
  for (int tries = 0; tries < 40; ++tries) {
    if (!(tb_.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating)) {
      tb_.progress("reset with %zu writes and %zu reads outstanding", tb_.axi.writes_outstanding(),
                   tb_.axi.reads_outstanding());
      tb_.reset(8, true);
      watch_.after_reset();
      ++resets_;

      // The tracker starts from empty tables while the DRAM keeps its victim
      // counts, so move the traffic to fresh rows. Scrub stays off, because
      // its walk would start again on the rows it already activated.
      hot_row_ += 8;
      pick_hot_lines();
      touched_since_reset_.clear();
      config_.scrub_interval = 0;
      start();
      return;
    }
    tb_.run(50);
  }
  tb_.progress("reset skipped, an isolation ran at every try");
}

// Lines written before a reset are checked in DRAM only, because reading
// them would add ACTs to rows whose tracker counts the reset cleared
void RandomAll::read_back(const char* what) {
  for (uint64_t line : touched_since_reset_) read_line(tb_, static_cast<int>(line % 16), line);
  tb_.drain(200000);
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

  pick_hot_lines();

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
  uint64_t next_flip = begin + 1500;
  uint64_t next_report = begin + 10000;
  uint64_t next_poll = begin + 500;

  while (tb_.cycle - begin < cycles_ && !tb_.stop_requested()) {
    if (tb_.axi.reads_outstanding() + tb_.axi.writes_outstanding() < 20 && tb_.rng() % 4 == 0) issue();
    tb_.tick();

    if (tb_.cycle >= next_flip) {
      flip();
      next_flip = tb_.cycle + 1500 + tb_.rng() % 1500;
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
      watch_.poll();
      tb_.collect_log();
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
    if (watch_.wait_mark(s, r, 40000)) watch_.check_marked(s, r);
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

  std::string counters;
  for (int s = 0; s < tb_.build.num_subch; ++s) {
    char text[160];
    std::snprintf(text, sizeof text, " subchannel %d: ISO_COUNT 0x%08x SCRUB_COUNT 0x%08x RH_MITIG_COUNT %u;", s,
                  tb_.reg_read(tb::reg::iso_count(s)), tb_.reg_read(tb::reg::scrub_count(s)),
                  tb_.reg_read(tb::reg::rh_mitig_count(s)));
    counters += text;
  }
  tb_.progress("random_all:%s %llu ADR cycles, %llu resets, %llu flips", counters.c_str(),
               static_cast<unsigned long long>(adr_cycles_), static_cast<unsigned long long>(resets_),
               static_cast<unsigned long long>(flips_));
  tb_.check(adr_cycles_ == 2, "%llu of 2 ADR cycles completed", static_cast<unsigned long long>(adr_cycles_));
}

}  // namespace

TB_TEST(random_all) {
  tb.progress("random_all: 100000 cycles");
  RandomAll(tb, 100000).run();
}

TB_TEST(random_all_long) {
  tb.progress("random_all_long: 1000000 cycles");
  RandomAll(tb, 1000000).run();
}
