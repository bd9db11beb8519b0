// DDR5 model command checks
#include "ddr5_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "ddr5_state.h"

namespace qz {

namespace {

const char* row_command_name(int code) {
  static const char* const kNames[] = {"NOP", "ACT",   "PRE", "PREsb", "PREab", "REFab",
                                       "REFsb", "SRE", "SRX", "PDE",   "PDX"};
  return (code >= 0 && code <= 10) ? kNames[code] : "unknown";
}

// Aggressor offset from the victim to counter slot
int victim_slot(int offset) { return offset < 0 ? offset + 2 : offset + 1; }

constexpr int kFlaggedSlot = 4;

}  // namespace

Ddr5Model::Ddr5Model(const Ddr5Config& config, const Ddr5Timing& timing)
    : impl_(new Impl), config_(config), timing_(timing) {
  if (config_.num_ranks < 1 || config_.num_ranks > 2) {
    throw std::invalid_argument("ddr5 model: num_ranks must be 1 or 2");
  }
  set_read_latency(config_.read_latency, config_.read_jitter);
  set_rows_per_ref(config_.rows_per_ref);
  if (config_.write_latency < 1) {
    throw std::invalid_argument("ddr5 model: write latency must be at least 1");
  }
  impl_->ranks.resize(size_t(config_.num_ranks));
  impl_->device_faults.resize(size_t(config_.num_ranks));
  impl_->random.seed(config_.pattern_seed ^ (uint64_t(config_.subchannel) * 0x9E3779B97F4A7C15ull));
  impl_->undefined_random.seed(config_.undefined_seed ^ (uint64_t(config_.subchannel + 1) * 0xC2B2AE3D27D4EB4Full));
}

Ddr5Model::~Ddr5Model() = default;

// Violation record
void Ddr5Model::flag(int rank, int bg, int bank, const std::string& rule, const std::string& message) {
  ++violation_count_;
  ++impl_->rule_counts[rule];
  if (violations_.size() < config_.max_kept_violations) {
    violations_.push_back(Ddr5Violation{cycle_, rank, bg, bank, rule, message});
  }
  if (config_.print_violations) {
    std::fprintf(stderr, "ddr5 subch %d cycle %llu rank %d bg %d bank %d [%s] %s\n", config_.subchannel,
                 static_cast<unsigned long long>(cycle_), rank, bg, bank, rule.c_str(), message.c_str());
  }
}

uint64_t Ddr5Model::count_rule(const std::string& rule) const {
  auto it = impl_->rule_counts.find(rule);
  return it == impl_->rule_counts.end() ? 0 : it->second;
}

void Ddr5Model::clear_violations() {
  violation_count_ = 0;
  violations_.clear();
  impl_->rule_counts.clear();
}

void Ddr5Model::clear_stats() { stats_ = Ddr5Stats(); }

// Options
void Ddr5Model::set_read_latency(int cycles, int jitter) {
  if (cycles < 1 || jitter < 0) {
    throw std::invalid_argument("ddr5 model: read latency must be at least 1 cycle");
  }
  config_.read_latency = cycles;
  config_.read_jitter = jitter;
}

void Ddr5Model::set_refresh_limits(int postpone, int pullin) {
  config_.postpone = postpone;
  config_.pullin = pullin;
}

void Ddr5Model::set_rh_threshold(int threshold, bool enable) {
  config_.rh_threshold = threshold;
  config_.rh_check = enable;
}

void Ddr5Model::set_rows_per_ref(int rows) {
  if (rows < 1 || rows > kDdr5Rows) {
    throw std::out_of_range("ddr5 model: rows per REF must be 1 to 65536");
  }
  config_.rows_per_ref = rows;
}

void Ddr5Model::set_row_remap(int logical_row, int physical_row) {
  if (logical_row < 0 || logical_row >= kDdr5Rows || physical_row < 0 || physical_row >= kDdr5Rows) {
    throw std::out_of_range("ddr5 model: remap row out of range");
  }
  impl_->remap[logical_row] = physical_row;
}

void Ddr5Model::clear_row_remap() { impl_->remap.clear(); }

int Ddr5Model::physical_row(int row) const {
  auto it = impl_->remap.find(row);
  return it == impl_->remap.end() ? row : it->second;
}

// State queries
bool Ddr5Model::in_self_refresh(int rank) const {
  return impl_->ranks.at(size_t(rank)).mode == Ddr5RankMode::kSelfRefresh;
}

bool Ddr5Model::in_power_down(int rank) const {
  return impl_->ranks.at(size_t(rank)).mode == Ddr5RankMode::kPowerDown;
}

bool Ddr5Model::bank_open(int rank, int bg, int bank) const {
  return impl_->ranks.at(size_t(rank)).bank.at(size_t(bg * kDdr5BanksPerGroup + bank)).open;
}

int Ddr5Model::open_row(int rank, int bg, int bank) const {
  const Ddr5Bank& b = impl_->ranks.at(size_t(rank)).bank.at(size_t(bg * kDdr5BanksPerGroup + bank));
  return b.open ? b.row : -1;
}

int Ddr5Model::refresh_debt(int rank) const {
  const Ddr5Rank& r = impl_->ranks.at(size_t(rank));
  int64_t worst = 0;
  for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
    worst = (i == 0) ? r.intervals - r.refreshes[0] : std::max(worst, r.intervals - r.refreshes[size_t(i)]);
  }
  return int(worst);
}

uint32_t Ddr5Model::victim_count(int rank, int bg, int bank, int victim_row, int offset) const {
  if (offset < -2 || offset > 2 || offset == 0) {
    throw std::out_of_range("ddr5 model: aggressor offset must be -2, -1, 1 or 2");
  }
  auto it = impl_->victims.find(Impl::victim_key(rank, bg * kDdr5BanksPerGroup + bank, victim_row));
  return it == impl_->victims.end() ? 0 : it->second[size_t(victim_slot(offset))];
}

// Reset and start
void Ddr5Model::controller_reset(bool keep_scheduled_reads) {
  for (Ddr5Rank& rank : impl_->ranks) {
    int64_t sre = rank.sre;
    rank.clear_timers();
    rank.clock_running = false;

    // A rank in self-refresh stays there. Power-down ends because the PHY
    // initializes the DRAM again before the next enable.
    if (rank.mode == Ddr5RankMode::kSelfRefresh) {
      rank.sre = sre;
    } else {
      rank.mode = Ddr5RankMode::kActive;
    }
  }
  for (Ddr5WriteDue& write : impl_->writes_due) {
    write.lost = true;
  }

  // Find the lines left holding pattern A (data 0, check byte 0x03) or its complement
  impl_->pattern_lines.clear();
  for (const auto& entry : impl_->data) {
    const Ddr5Burst& burst = entry.second;
    for (const uint8_t flip : {uint8_t(0x00), uint8_t(0xff)}) {
      bool pattern = true;
      for (int beat = 0; beat < kDdr5BeatsPerBurst && pattern; ++beat)
        for (int d = 0; d < kDdr5Devices && pattern; ++d)
          pattern = burst.device[d][beat] == uint8_t((d == 4 ? 0x03 : 0x00) ^ flip);
      if (!pattern) continue;
      const uint32_t key = entry.first;
      Ddr5Loc loc;
      loc.rank = int(key >> 27);
      loc.bg = int((key >> 24) & 7);
      loc.bank = int((key >> 22) & 3);
      loc.row = int((key >> 6) & 0xffff);
      loc.col = int(key & 63);
      impl_->pattern_lines.push_back(loc);
    }
  }
  if (!keep_scheduled_reads) {
    reads_.clear();
  }
}

std::vector<Ddr5Loc> Ddr5Model::lost_writes() const {
  std::vector<Ddr5Loc> locations;
  std::vector<uint32_t> keys;
  for (const Ddr5WriteDue& write : impl_->writes_due) {
    uint32_t key = Impl::key(write.loc);
    if (write.lost && std::find(keys.begin(), keys.end(), key) == keys.end()) {
      keys.push_back(key);
      locations.push_back(write.loc);
    }
  }
  for (const Ddr5Loc& loc : impl_->pattern_lines) {
    uint32_t key = Impl::key(loc);
    if (std::find(keys.begin(), keys.end(), key) == keys.end()) {
      keys.push_back(key);
      locations.push_back(loc);
    }
  }
  return locations;
}

uint64_t Ddr5Model::undefined_stores() const { return impl_->undefined_stores; }

void Ddr5Model::start_refresh_clock() {
  for (Ddr5Rank& rank : impl_->ranks) {
    rank.clock_running = true;
    rank.elapsed = 0;
    rank.intervals = 0;
    rank.refreshes.fill(0);
  }
}

void Ddr5Model::force_self_refresh(int rank) {
  Ddr5Rank& r = impl_->ranks.at(size_t(rank));
  for (Ddr5Bank& b : r.bank) {
    b.open = false;
  }
  r.mode = Ddr5RankMode::kSelfRefresh;
  r.sre = kDdr5Never;
}

// Per-cycle step
PhyIn Ddr5Model::tick(const PhyOut& out) {
  int64_t row_pos = int64_t(cycle_) * 4;
  int64_t col_pos = row_pos + 2;

  impl_->write_data(*this, out);
  if (out.row_valid) {
    impl_->row_command(*this, out, row_pos);
  }
  if (out.col_valid) {
    impl_->column_command(*this, out, col_pos);
  }
  impl_->advance_refresh_clocks(*this);

  // Return read data
  PhyIn in;
  if (!reads_.empty()) {
    const ReadReturn& head = reads_.front();
    if (head.first_cycle == cycle_ || head.first_cycle + 1 == cycle_) {
      int first_beat = head.first_cycle == cycle_ ? 0 : kDdr5BeatsPerCycle;
      in.rddata_valid = true;
      for (int j = 0; j < kDdr5BeatsPerCycle; ++j) {
        in.rddata.set_beat(j, head.beats[first_beat + j]);
      }
      ++stats_.read_bus_cycles;
      if (first_beat != 0) {
        reads_.pop_front();
      }
    }
  }

  ++stats_.cycles;
  ++cycle_;
  return in;
}

// Minimum gap check
void Ddr5Model::Impl::gap(Ddr5Model& model, int rank, int bg, int bank, const char* rule, int64_t earlier,
                          int64_t later, int minimum, const char* what) {
  if (earlier == kDdr5Never) {
    return;
  }
  int64_t distance = later - earlier;
  if (distance < minimum) {
    char text[160];
    std::snprintf(text, sizeof text, "%s %lld nCK apart, minimum %d", what, static_cast<long long>(distance),
                  minimum);
    model.flag(rank, bg, bank, rule, text);
  }
}

// Write data
void Ddr5Model::Impl::write_data(Ddr5Model& model, const PhyOut& out) {
  uint64_t now = model.cycle_;
  if (writes_due.empty() && !out.wrdata_valid) {
    return;
  }
  std::vector<Ddr5WriteDue> due;
  std::vector<Ddr5WriteDue> lost;
  for (auto it = writes_due.begin(); it != writes_due.end();) {
    if (it->cycle <= now) {
      if (it->cycle == now) {
        (it->lost ? lost : due).push_back(*it);
      }
      it = writes_due.erase(it);
    } else {
      ++it;
    }
  }

  // Store what the bus carries for a lost write, random bytes when it is idle
  for (const Ddr5WriteDue& write : lost) {
    uint64_t beats[kDdr5BeatsPerBurst];
    model.read_raw(write.loc, beats);
    for (int j = 0; j < kDdr5BeatsPerCycle; ++j) {
      beats[write.half * kDdr5BeatsPerCycle + j] =
          out.wrdata_valid ? out.wrdata.beat(j) : undefined_random() & kDdr5BeatMask;
    }
    model.write_raw(write.loc, beats);
    if (out.wrdata_valid) {
      model.flag(write.loc.rank, write.loc.bg, write.loc.bank, "WRDATA",
                 "write data valid for a WR issued before the controller reset");
    } else {
      ++undefined_stores;
    }
  }

  if (out.wrdata_valid) {
    ++model.stats_.write_bus_cycles;
    if (due.empty()) {
      if (lost.empty()) {
        model.flag(-1, -1, -1, "WRDATA", "write data valid with no WR due in this cycle");
      }
      return;
    }
    for (const Ddr5WriteDue& write : due) {
      uint64_t beats[kDdr5BeatsPerBurst];
      model.read_raw(write.loc, beats);
      for (int j = 0; j < kDdr5BeatsPerCycle; ++j) {
        beats[write.half * kDdr5BeatsPerCycle + j] = out.wrdata.beat(j);
      }
      model.write_raw(write.loc, beats);
    }
    if (due.size() > 1) {
      model.flag(due[0].loc.rank, due[0].loc.bg, due[0].loc.bank, "WRDATA",
                 "write data of two WRs due in one cycle");
    }
  } else {
    for (const Ddr5WriteDue& write : due) {
      char text[128];
      std::snprintf(text, sizeof text, "write data %s half missing for WR of cycle %llu",
                    write.half == 0 ? "first" : "second",
                    static_cast<unsigned long long>(write.cycle - uint64_t(model.config_.write_latency) -
                                                    uint64_t(write.half)));
      model.flag(write.loc.rank, write.loc.bg, write.loc.bank, "WRDATA", text);
    }
  }
}

// Refresh debt
void Ddr5Model::Impl::advance_refresh_clocks(Ddr5Model& model) {
  const int limit = model.config_.postpone + 1;
  for (size_t r = 0; r < ranks.size(); ++r) {
    Ddr5Rank& rank = ranks[r];
    if (!rank.clock_running || rank.mode == Ddr5RankMode::kSelfRefresh) {
      continue;
    }
    rank.elapsed += 4;
    int64_t intervals = rank.elapsed / std::max(1, model.timing_.trefi);
    if (intervals == rank.intervals) {
      continue;
    }
    rank.intervals = intervals;
    for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
      int64_t debt = rank.intervals - rank.refreshes[size_t(i)];
      if (debt > limit) {
        char text[128];
        std::snprintf(text, sizeof text, "refresh debt of bank index %d is %lld intervals, limit %d", i,
                      static_cast<long long>(debt), limit);
        model.flag(int(r), -1, i, "REFDEBT", text);
      }
    }
  }
}

void Ddr5Model::Impl::count_refresh(Ddr5Model& model, int rank_index, int bank_index) {
  Ddr5Rank& rank = ranks[size_t(rank_index)];
  if (!rank.clock_running) {
    return;
  }
  ++rank.refreshes[size_t(bank_index)];

  // The model clock can start a little before the controller's own, so one
  // interval of slack is allowed on top of the pull-in limit.
  if (model.config_.pullin >= 0) {
    int64_t debt = rank.intervals - rank.refreshes[size_t(bank_index)];
    if (debt < -(model.config_.pullin + 1)) {
      char text[128];
      std::snprintf(text, sizeof text, "refresh of bank index %d pulled in %lld intervals ahead, limit %d",
                    bank_index, static_cast<long long>(-debt), model.config_.pullin + 1);
      model.flag(rank_index, -1, bank_index, "REFPULLIN", text);
    }
  }
}

// Row-hammer bookkeeping
void Ddr5Model::Impl::refresh_rows(Ddr5Model& model, int rank, int index, int rows) {
  Ddr5Bank& bank = ranks[size_t(rank)].bank[size_t(index)];
  if (model.config_.rh_check) {
    for (int k = 0; k < rows; ++k) {
      victims.erase(victim_key(rank, index, int((bank.refresh_pointer + uint32_t(k)) % kDdr5Rows)));
    }
  }
  bank.refresh_pointer = (bank.refresh_pointer + uint32_t(rows)) % kDdr5Rows;
}

void Ddr5Model::Impl::refresh_rank(int rank) {
  for (auto it = victims.begin(); it != victims.end();) {
    if (int(it->first >> 21) == rank) {
      it = victims.erase(it);
    } else {
      ++it;
    }
  }
}

// A physical row whose logical row was remapped away and that no entry names
// holds no data, so its disturbance is not checked
bool Ddr5Model::Impl::orphan(int physical) const {
  if (remap.empty() || remap.count(physical) == 0) {
    return false;
  }
  for (const auto& entry : remap) {
    if (entry.second == physical) {
      return false;
    }
  }
  return true;
}

void Ddr5Model::Impl::activate_row(Ddr5Model& model, int rank, int index, int row) {
  if (!model.config_.rh_check) {
    return;
  }
  int aggressor = model.physical_row(row);

  // An ACT restores the charge of its own row
  victims.erase(victim_key(rank, index, aggressor));

  for (int distance = -2; distance <= 2; ++distance) {
    int victim = aggressor + distance;
    if (distance == 0 || victim < 0 || victim >= kDdr5Rows || orphan(victim)) {
      continue;
    }
    int offset = -distance;
    auto& counts = victims[victim_key(rank, index, victim)];
    uint32_t count = ++counts[size_t(victim_slot(offset))];
    model.stats_.max_victim_count = std::max<uint64_t>(model.stats_.max_victim_count, count);
    uint32_t flagged_bit = 1u << victim_slot(offset);
    if (int64_t(count) > model.config_.rh_threshold && !(counts[kFlaggedSlot] & flagged_bit)) {
      counts[kFlaggedSlot] |= flagged_bit;
      char text[160];
      std::snprintf(text, sizeof text,
                    "victim row %d has seen %u ACTs of row %d since its last refresh, threshold %d", victim, count,
                    aggressor, model.config_.rh_threshold);
      model.flag(rank, index / kDdr5BanksPerGroup, index % kDdr5BanksPerGroup, "RH", text);
    }
  }
}

// Bank closing by PRE, PREsb or PREab
void Ddr5Model::Impl::close_bank(Ddr5Model& model, int rank, int index, int64_t pos) {
  Ddr5Bank& bank = ranks[size_t(rank)].bank[size_t(index)];

  // A PRE to a closed or closing bank is a NOP, so it starts no tRP
  if (!bank.open) {
    return;
  }
  const Ddr5Timing& t = model.timing_;
  int bg = index / kDdr5BanksPerGroup;
  int ba = index % kDdr5BanksPerGroup;
  gap(model, rank, bg, ba, "tRAS", bank.act, pos, t.tras, "ACT to PRE");
  if (bank.rd > bank.act) {
    gap(model, rank, bg, ba, "tRTP", bank.rd, pos, t.trtp, "RD to PRE");
  }
  if (bank.wr > bank.act) {
    gap(model, rank, bg, ba, "tWR", bank.wr, pos, t.wr_to_pre(), "WR to PRE");
  }
  check_write_floor(model, rank, bg, ba, bank.wr, pos, true, "WR to PRE");
  bank.open = false;
  bank.pre = pos;
}

// Closed banks with tRP met before REF or SRE
void Ddr5Model::Impl::check_closed(Ddr5Model& model, int rank, int index, int64_t pos, const char* command) {
  Ddr5Bank& bank = ranks[size_t(rank)].bank[size_t(index)];
  int bg = index / kDdr5BanksPerGroup;
  int ba = index % kDdr5BanksPerGroup;
  if (bank.open) {
    char text[96];
    std::snprintf(text, sizeof text, "%s with the bank open on row %d", command, bank.row);
    model.flag(rank, bg, ba, "STATE", text);
    bank.open = false;
    bank.pre = pos;
  }
  std::string what = std::string("PRE to ") + command;
  gap(model, rank, bg, ba, "tRP", bank.pre, pos, model.timing_.trp, what.c_str());
}

// A refresh in progress must end before SRE or PDE
void Ddr5Model::Impl::check_refresh_done(Ddr5Model& model, int r, int64_t pos, const char* command) {
  const Ddr5Rank& rank = ranks[size_t(r)];
  std::string what = std::string("REFab to ") + command;
  gap(model, r, -1, -1, "tRFC", rank.refab, pos, model.timing_.trfc1, what.c_str());
  what = std::string("REFsb to ") + command;
  for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
    gap(model, r, -1, i, "tRFCsb", rank.refsb[size_t(i)], pos, model.timing_.trfcsb, what.c_str());
  }
}

// Read data still to return and write data still owed for a rank
void Ddr5Model::Impl::check_quiet(Ddr5Model& model, int r, int64_t pos, const char* command) {
  (void)pos;
  std::string rule = command;
  if (rule == "PDE") {
    size_t reads = 0;
    for (const ReadReturn& read : model.reads_) {
      reads += read.rank == r;
    }
    if (reads != 0) {
      char text[96];
      std::snprintf(text, sizeof text, "PDE with %zu read(s) of the rank in flight", reads);
      model.flag(r, -1, -1, rule, text);
    }
  }
  // Write data in the cycle of the command counts as not sent
  int64_t last = ranks[size_t(r)].wrdata_last;
  if (last != kDdr5Never && last >= int64_t(model.cycle_)) {
    char text[96];
    std::snprintf(text, sizeof text, "%s before the write data of the rank ends in cycle %lld", command,
                  static_cast<long long>(last));
    model.flag(r, -1, -1, rule, text);
  }
}

// Write data in before a RD of the rank or a PRE of the bank. The WR sits at
// phase 2, so a PRE at phase 0 of cycle W + N is 4N - 2 nCK after it.
void Ddr5Model::Impl::check_write_floor(Ddr5Model& model, int r, int bg, int ba, int64_t write, int64_t later,
                                        bool row_later, const char* what) {
  if (model.config_.write_floor < 0) {
    return;
  }
  const int cycles = model.config_.write_latency + model.config_.write_floor;
  gap(model, r, bg, ba, "WRFLOOR", write, later, 4 * cycles - (row_later ? 2 : 0), what);
}

// Row command floor
void Ddr5Model::Impl::check_row_gap(Ddr5Model& model, int r, int bg, int ba, RowCmd cmd, int64_t pos) {
  const int minimum = 4 * model.config_.row_gap;
  Ddr5Rank& rank = ranks[size_t(r)];

  // Collect the banks the command acts on
  std::vector<int> banks;
  switch (cmd) {
    case RowCmd::kAct:
    case RowCmd::kPre:
      banks.push_back(bg * kDdr5BanksPerGroup + ba);
      break;
    case RowCmd::kPreSb:
    case RowCmd::kRefSb:
      for (int g = 0; g < kDdr5BankGroups; ++g) banks.push_back(g * kDdr5BanksPerGroup + ba);
      break;
    default:
      for (int index = 0; index < kDdr5BanksPerRank; ++index) banks.push_back(index);
      break;
  }

  // Check against the latest row command to any of them, then stamp them
  int64_t latest = kDdr5Never;
  for (int index : banks) latest = std::max(latest, rank.bank[size_t(index)].row_cmd);
  gap(model, r, bg, ba, "ROWGAP", latest, pos, minimum, "row command after a row command to its bank");
  for (int index : banks) rank.bank[size_t(index)].row_cmd = pos;

  int64_t last_act = kDdr5Never;
  for (int64_t at : rank.act_bg) last_act = std::max(last_act, at);
  int64_t last_refsb = kDdr5Never;
  for (int64_t at : rank.refsb) last_refsb = std::max(last_refsb, at);
  if (cmd == RowCmd::kAct) {
    gap(model, r, bg, ba, "ROWGAP", last_act, pos, minimum, "ACT after an ACT of its rank");
    gap(model, r, bg, ba, "ROWGAP", last_refsb, pos, minimum, "ACT after a REFsb of its rank");
  }
  if (cmd == RowCmd::kRefSb) {
    gap(model, r, -1, ba, "ROWGAP", last_refsb, pos, minimum, "REFsb after a REFsb of its rank");
  }
}

// Row commands
void Ddr5Model::Impl::row_command(Ddr5Model& model, const PhyOut& out, int64_t pos) {
  const Ddr5Timing& t = model.timing_;
  int code = out.row_cmd;
  ++model.stats_.row_cmds[code & 15];

  if (code == 0 || code > int(RowCmd::kPdx)) {
    char text[64];
    std::snprintf(text, sizeof text, "unknown row command code %d", code);
    model.flag(out.row_rank, out.row_bg, out.row_bank, "CMD", text);
    return;
  }
  int r = out.row_rank;
  int bg = out.row_bg;
  int ba = out.row_bank;
  if (r >= model.config_.num_ranks || bg >= kDdr5BankGroups || ba >= kDdr5BanksPerGroup) {
    char text[96];
    std::snprintf(text, sizeof text, "%s with a field out of range", row_command_name(code));
    model.flag(r, bg, ba, "CMD", text);
    return;
  }
  Ddr5Rank& rank = ranks[size_t(r)];
  RowCmd cmd = RowCmd(code);
  if (model.config_.row_gap > 0) {
    check_row_gap(model, r, bg, ba, cmd, pos);
  }

  // Rank power state
  if (rank.mode == Ddr5RankMode::kSelfRefresh && cmd != RowCmd::kSrx) {
    char text[96];
    std::snprintf(text, sizeof text, "%s to a rank in self-refresh", row_command_name(code));
    model.flag(r, bg, ba, "STATE", text);
    return;
  }
  if (rank.mode == Ddr5RankMode::kPowerDown && cmd != RowCmd::kPdx) {
    char text[96];
    std::snprintf(text, sizeof text, "%s to a rank in power-down", row_command_name(code));
    model.flag(r, bg, ba, "STATE", text);
    return;
  }

  // Exit timings apply to every command
  gap(model, r, bg, ba, "tXS", rank.srx, pos, t.txs, "SRX to command");
  gap(model, r, bg, ba, "tXP", rank.pdx, pos, t.txp, "PDX to command");

  switch (cmd) {
    case RowCmd::kAct: {
      int index = bg * kDdr5BanksPerGroup + ba;
      Ddr5Bank& bank = rank.bank[size_t(index)];
      if (bank.open) {
        char text[96];
        std::snprintf(text, sizeof text, "ACT row %d to a bank open on row %d", out.row_row, bank.row);
        model.flag(r, bg, ba, "STATE", text);
      }
      gap(model, r, bg, ba, "tRP", bank.pre, pos, t.trp, "PRE to ACT");
      gap(model, r, bg, ba, "tRC", bank.act, pos, t.trc, "ACT to ACT same bank");
      for (int g = 0; g < kDdr5BankGroups; ++g) {
        if (g == bg) {
          gap(model, r, bg, ba, "tRRD_L", rank.act_bg[size_t(g)], pos, t.trrd_l, "ACT to ACT same bank group");
        } else {
          gap(model, r, bg, ba, "tRRD_S", rank.act_bg[size_t(g)], pos, t.trrd_s, "ACT to ACT other bank group");
        }
      }
      gap(model, r, bg, ba, "tFAW", rank.faw[size_t(rank.faw_next)], pos, t.tfaw, "fifth ACT after fourth earlier");
      gap(model, r, bg, ba, "tRFC", rank.refab, pos, t.trfc1, "REFab to ACT");
      for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
        if (i == ba) {
          gap(model, r, bg, ba, "tRFCsb", rank.refsb[size_t(i)], pos, t.trfcsb, "REFsb to ACT of a refreshed bank");
        } else {
          gap(model, r, bg, ba, "tREFSBRD", rank.refsb[size_t(i)], pos, t.trefsbrd, "REFsb to ACT of another bank");
        }
      }
      bank.open = true;
      bank.row = out.row_row;
      bank.act = pos;
      rank.act_bg[size_t(bg)] = pos;
      rank.faw[size_t(rank.faw_next)] = pos;
      rank.faw_next = (rank.faw_next + 1) % 4;
      activate_row(model, r, index, out.row_row);
      break;
    }

    case RowCmd::kPre:
      close_bank(model, r, bg * kDdr5BanksPerGroup + ba, pos);
      break;

    case RowCmd::kPreSb:
      for (int g = 0; g < kDdr5BankGroups; ++g) {
        close_bank(model, r, g * kDdr5BanksPerGroup + ba, pos);
      }
      break;

    case RowCmd::kPreAb:
      for (int index = 0; index < kDdr5BanksPerRank; ++index) {
        close_bank(model, r, index, pos);
      }
      break;

    case RowCmd::kRefAb: {
      for (int index = 0; index < kDdr5BanksPerRank; ++index) {
        check_closed(model, r, index, pos, "REFab");
      }
      gap(model, r, -1, -1, "tRFC", rank.refab, pos, t.trfc1, "REFab to REFab");

      // REFab after REFsb waits tRFCsb, as in JEDEC DDR5
      for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
        gap(model, r, -1, i, "tRFCsb", rank.refsb[size_t(i)], pos, t.trfcsb, "REFsb to REFab");
      }
      rank.refab = pos;
      for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
        count_refresh(model, r, i);
      }
      for (int index = 0; index < kDdr5BanksPerRank; ++index) {
        refresh_rows(model, r, index, model.config_.rows_per_ref);
      }
      break;
    }

    case RowCmd::kRefSb: {
      for (int g = 0; g < kDdr5BankGroups; ++g) {
        check_closed(model, r, g * kDdr5BanksPerGroup + ba, pos, "REFsb");
      }
      gap(model, r, -1, ba, "tRFC", rank.refab, pos, t.trfc1, "REFab to REFsb");

      // REFsb to the same bank index again waits tRFCsb, as in JEDEC DDR5
      for (int i = 0; i < kDdr5BanksPerGroup; ++i) {
        if (i == ba) {
          gap(model, r, -1, ba, "tRFCsb", rank.refsb[size_t(i)], pos, t.trfcsb, "REFsb to REFsb same bank");
        } else {
          gap(model, r, -1, ba, "tREFSBRD", rank.refsb[size_t(i)], pos, t.trefsbrd, "REFsb to REFsb");
        }
      }
      // A bank index may not see a second REFsb before every other index has
      // had one, as in JEDEC DDR5. A REFab leaves the set as it is.
      if (rank.refsb_set & (1u << ba)) {
        char text[96];
        std::snprintf(text, sizeof text, "REFsb to bank index %d again before the other bank indexes", ba);
        model.flag(r, -1, ba, "REFSB_ORDER", text);
      }
      rank.refsb_set |= 1u << ba;
      if (rank.refsb_set == (1u << kDdr5BanksPerGroup) - 1) {
        rank.refsb_set = 0;
      }
      rank.refsb[size_t(ba)] = pos;
      count_refresh(model, r, ba);
      for (int g = 0; g < kDdr5BankGroups; ++g) {
        refresh_rows(model, r, g * kDdr5BanksPerGroup + ba, model.config_.rows_per_ref);
      }
      break;
    }

    case RowCmd::kSre: {
      for (int index = 0; index < kDdr5BanksPerRank; ++index) {
        check_closed(model, r, index, pos, "SRE");
      }
      check_refresh_done(model, r, pos, "SRE");
      check_quiet(model, r, pos, "SRE");
      rank.mode = Ddr5RankMode::kSelfRefresh;
      rank.sre = pos;
      break;
    }

    case RowCmd::kSrx: {
      if (rank.mode != Ddr5RankMode::kSelfRefresh) {
        model.flag(r, -1, -1, "STATE", "SRX to a rank not in self-refresh");
        break;
      }
      gap(model, r, -1, -1, "tCKSRE", rank.sre, pos, t.tcksre, "SRE to SRX");

      // The device refreshed itself once per tREFI while in self-refresh. An
      // unknown entry time, as after a power loss, counts as a full tREFW.
      int64_t refreshes = (rank.sre == kDdr5Never) ? kDdr5Rows : (pos - rank.sre) / std::max(1, t.trefi);
      int64_t rows = refreshes * model.config_.rows_per_ref;
      if (rows >= kDdr5Rows) {
        refresh_rank(r);
        for (Ddr5Bank& bank : rank.bank) {
          bank.refresh_pointer = uint32_t((bank.refresh_pointer + uint64_t(rows)) % kDdr5Rows);
        }
      } else {
        for (int index = 0; index < kDdr5BanksPerRank; ++index) {
          refresh_rows(model, r, index, int(rows));
        }
      }

      // The rank leaves self-refresh with no refresh debt
      rank.elapsed = 0;
      rank.intervals = 0;
      rank.refreshes.fill(0);
      rank.refsb_set = 0;
      rank.mode = Ddr5RankMode::kActive;
      rank.srx = pos;
      break;
    }

    case RowCmd::kPde:
      for (int index = 0; index < kDdr5BanksPerRank; ++index) {
        check_closed(model, r, index, pos, "PDE");
      }
      check_refresh_done(model, r, pos, "PDE");
      check_quiet(model, r, pos, "PDE");
      if (t.rd_to_pde > 0) {
        gap(model, r, -1, -1, "tRDPDEN", rank.rd, pos, t.rd_to_pde, "RD to PDE");
      }
      if (t.wr_to_pde > 0) {
        gap(model, r, -1, -1, "tWRPDEN", rank.wr, pos, t.wr_to_pde, "WR to PDE");
      }
      rank.mode = Ddr5RankMode::kPowerDown;
      rank.pde = pos;
      break;

    case RowCmd::kPdx:
      if (rank.mode != Ddr5RankMode::kPowerDown) {
        model.flag(r, -1, -1, "STATE", "PDX to a rank not in power-down");
        break;
      }
      gap(model, r, -1, -1, "tCPDED", rank.pde, pos, t.tcpded, "PDE to PDX");
      gap(model, r, -1, -1, "tPD", rank.pde, pos, t.tpd, "PDE to PDX");
      rank.mode = Ddr5RankMode::kActive;
      rank.pdx = pos;
      break;

    case RowCmd::kNop:
      break;
  }
}

// Column commands
void Ddr5Model::Impl::column_command(Ddr5Model& model, const PhyOut& out, int64_t pos) {
  const Ddr5Timing& t = model.timing_;
  const char* name = out.col_wr ? (out.col_ap ? "WRA" : "WR") : (out.col_ap ? "RDA" : "RD");
  if (out.col_wr) {
    ++(out.col_ap ? model.stats_.wra : model.stats_.wr);
  } else {
    ++(out.col_ap ? model.stats_.rda : model.stats_.rd);
  }

  int r = out.col_rank;
  int bg = out.col_bg;
  int ba = out.col_bank;
  if (r >= model.config_.num_ranks || bg >= kDdr5BankGroups || ba >= kDdr5BanksPerGroup ||
      out.col_col >= kDdr5Columns) {
    char text[96];
    std::snprintf(text, sizeof text, "%s with a field out of range", name);
    model.flag(r, bg, ba, "CMD", text);
    return;
  }
  Ddr5Rank& rank = ranks[size_t(r)];
  int index = bg * kDdr5BanksPerGroup + ba;
  Ddr5Bank& bank = rank.bank[size_t(index)];

  // Column commands sit at phase 2, two nCK after the row phase of their cycle
  if (model.config_.row_gap > 0) {
    gap(model, r, bg, ba, "ROWGAP", bank.row_cmd, pos, 4 * model.config_.row_gap + 2,
        "column command after a row command to its bank");
  }

  if (rank.mode != Ddr5RankMode::kActive) {
    char text[96];
    std::snprintf(text, sizeof text, "%s to a rank in %s", name,
                  rank.mode == Ddr5RankMode::kSelfRefresh ? "self-refresh" : "power-down");
    model.flag(r, bg, ba, "STATE", text);
    return;
  }
  gap(model, r, bg, ba, "tXS", rank.srx, pos, t.txs, "SRX to command");
  gap(model, r, bg, ba, "tXP", rank.pdx, pos, t.txp, "PDX to command");

  // A RD or WR to a closed bank still moves data, so the bus stays in step
  if (!bank.open) {
    char text[96];
    std::snprintf(text, sizeof text, "%s to a closed bank", name);
    model.flag(r, bg, ba, "STATE", text);
  }
  gap(model, r, bg, ba, "tRCD", bank.act, pos, t.trcd, "ACT to RD or WR");

  Ddr5Loc loc{r, bg, ba, bank.row, out.col_col};
  if (!out.col_wr) {
    for (int g = 0; g < kDdr5BankGroups; ++g) {
      if (g == bg) {
        gap(model, r, bg, ba, "tCCD_L", rank.rd_bg[size_t(g)], pos, t.tccd_l, "RD to RD same bank group");
        gap(model, r, bg, ba, "tWTR_L", rank.wr_bg[size_t(g)], pos, t.wr_to_rd_l(), "WR to RD same bank group");
      } else {
        gap(model, r, bg, ba, "tCCD_S", rank.rd_bg[size_t(g)], pos, t.tccd_s, "RD to RD other bank group");
        gap(model, r, bg, ba, "tWTR_S", rank.wr_bg[size_t(g)], pos, t.wr_to_rd_s(), "WR to RD other bank group");
      }
    }
    for (size_t o = 0; o < ranks.size(); ++o) {
      if (int(o) != r) {
        gap(model, r, bg, ba, "tRTRS", ranks[o].rd, pos, t.rank_to_rank(), "RD to RD other rank");
        gap(model, r, bg, ba, "tRTRS", ranks[o].wr, pos, t.rank_to_rank(), "WR to RD other rank");
      }
    }
    check_write_floor(model, r, bg, ba, rank.wr, pos, false, "WR to RD of the rank");
    rank.rd_bg[size_t(bg)] = pos;
    rank.rd = pos;
    bank.rd = pos;

    // Schedule the read data, in command order
    ReadReturn ret;
    ret.rank = r;
    uint64_t latency = uint64_t(model.config_.read_latency);
    if (model.config_.read_jitter > 0) {
      latency += random() % uint64_t(model.config_.read_jitter + 1);
    }
    ret.first_cycle = model.cycle_ + latency;
    if (!model.reads_.empty()) {
      ret.first_cycle = std::max(ret.first_cycle, model.reads_.back().first_cycle + 2);
    }
    model.read_faulted(loc, true, ret.beats);
    model.reads_.push_back(ret);
    model.stats_.max_reads_in_flight = std::max<uint64_t>(model.stats_.max_reads_in_flight, model.reads_.size());
  } else {
    for (int g = 0; g < kDdr5BankGroups; ++g) {
      if (g == bg) {
        gap(model, r, bg, ba, "tCCD_L_WR", rank.wr_bg[size_t(g)], pos, t.tccd_l_wr, "WR to WR same bank group");
      } else {
        gap(model, r, bg, ba, "tCCD_S", rank.wr_bg[size_t(g)], pos, t.tccd_s, "WR to WR other bank group");
      }
    }
    for (size_t o = 0; o < ranks.size(); ++o) {
      gap(model, r, bg, ba, "tRTW", ranks[o].rd, pos, t.rd_to_wr(), "RD to WR");
      if (int(o) != r) {
        gap(model, r, bg, ba, "tRTRS", ranks[o].wr, pos, t.rank_to_rank(), "WR to WR other rank");
      }
    }
    rank.wr_bg[size_t(bg)] = pos;
    rank.wr = pos;
    bank.wr = pos;

    uint64_t first = model.cycle_ + uint64_t(model.config_.write_latency);
    writes_due.push_back(Ddr5WriteDue{first, 0, loc});
    writes_due.push_back(Ddr5WriteDue{first + 1, 1, loc});
    rank.wrdata_last = int64_t(first + 1);
  }

  // Auto-precharge is a PRE at the earliest point that every PRE rule of the
  // bank allows, counted in nCK, so tWR of an earlier WR also holds off RDA.
  if (out.col_ap && bank.open) {
    int64_t pre = std::max({bank.act + t.tras, bank.rd + t.trtp, bank.wr + t.wr_to_pre()});
    check_write_floor(model, r, bg, ba, bank.wr, pre, true, "WR to auto-precharge");
    bank.open = false;
    bank.pre = pre;
  }
}

}  // namespace qz
