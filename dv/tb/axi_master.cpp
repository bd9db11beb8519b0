// AXI4 master with reference checks

#include "axi_master.h"

#include <algorithm>
#include <cstdio>

namespace tb {

AxiMaster::AxiMaster(qz::RefModel& ref, std::mt19937_64& rng)
    : ref_(ref), rng_(rng), data_bytes_(ref.build().data_bytes) {}

bool AxiMaster::chance(int percent) {
  if (percent <= 0) return false;
  if (percent >= 100) return true;
  return static_cast<int>(rng_() % 100) < percent;
}

void AxiMaster::error(const std::string& text) {
  if (on_error) on_error(text);
}

// Transaction builders

WritePtr AxiMaster::write(int id, uint64_t addr, int len, int size, qz::Burst burst,
                          const std::vector<std::vector<uint8_t>>& data, const std::vector<uint64_t>& strb,
                          bool lock) {
  auto txn = std::make_shared<qz::WriteTxn>();
  txn->serial = ++serial_;
  txn->id = id;
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->lock = lock;
  txn->wdata = data;
  txn->wstrb = strb;
  for (auto& beat : txn->wdata) beat.resize(data_bytes_, 0);
  txn->wstrb.resize(len + 1, 0);
  txn->wdata.resize(len + 1, std::vector<uint8_t>(data_bytes_, 0));
  if (!qz::burst_legal(addr, len, size, burst, data_bytes_)) {
    char text[160];
    std::snprintf(text, sizeof text, "testbench built an illegal write burst addr 0x%llx len %d size %d burst %d",
                  static_cast<unsigned long long>(addr), len, size, static_cast<int>(burst));
    error(text);
  }
  aw_queue_.push_back(txn);
  w_queue_.push_back(txn);
  return txn;
}

WritePtr AxiMaster::write_bytes(int id, uint64_t addr, const std::vector<uint8_t>& bytes) {
  // Full-width INCR beats; the strobes cover exactly the given bytes
  const uint64_t bus_mask = ~static_cast<uint64_t>(data_bytes_ - 1);
  const uint64_t first = addr & bus_mask;
  const uint64_t last = (addr + bytes.size() - 1) & bus_mask;
  const int beats = static_cast<int>((last - first) / data_bytes_) + 1;
  std::vector<std::vector<uint8_t>> data(beats, std::vector<uint8_t>(data_bytes_, 0));
  std::vector<uint64_t> strb(beats, 0);
  for (size_t i = 0; i < bytes.size(); ++i) {
    const uint64_t byte_addr = addr + i;
    const int beat = static_cast<int>(((byte_addr & bus_mask) - first) / data_bytes_);
    const int lane = byte_addr & (data_bytes_ - 1);
    data[beat][lane] = bytes[i];
    strb[beat] |= 1ull << lane;
  }
  int size = 0;
  while ((1 << size) < data_bytes_) ++size;
  return write(id, first, beats - 1, size, qz::Burst::Incr, data, strb);
}

WritePtr AxiMaster::write_line(int id, uint64_t line, const qz::LineData& data) {
  return write_bytes(id, line * qz::kLineBytes, std::vector<uint8_t>(data.begin(), data.end()));
}

WritePtr AxiMaster::fence(int id, int len, uint64_t addr) {
  int size = 0;
  while ((1 << size) < data_bytes_) ++size;
  std::vector<std::vector<uint8_t>> data(len + 1, std::vector<uint8_t>(data_bytes_, 0xa5));
  std::vector<uint64_t> strb(len + 1, ~0ull);
  auto txn = write(id, addr & ~static_cast<uint64_t>(data_bytes_ - 1), len, size, qz::Burst::Incr, data, strb);
  txn->fence = true;
  return txn;
}

ReadPtr AxiMaster::read(int id, uint64_t addr, int len, int size, qz::Burst burst, bool lock) {
  auto txn = std::make_shared<qz::ReadTxn>();
  txn->serial = ++serial_;
  txn->id = id;
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->lock = lock;
  if (!qz::burst_legal(addr, len, size, burst, data_bytes_)) {
    char text[160];
    std::snprintf(text, sizeof text, "testbench built an illegal read burst addr 0x%llx len %d size %d burst %d",
                  static_cast<unsigned long long>(addr), len, size, static_cast<int>(burst));
    error(text);
  }
  ar_queue_.push_back(txn);
  return txn;
}

ReadPtr AxiMaster::read_lines(int id, uint64_t line, int lines) {
  int size = 0;
  while ((1 << size) < data_bytes_) ++size;
  const int beats = lines * qz::kLineBytes / data_bytes_;
  return read(id, line * qz::kLineBytes, beats - 1, size, qz::Burst::Incr);
}

// Pin driving

void AxiMaster::drive(AxiPins& pins) {
  // Write address
  if (!aw_on_ && !aw_queue_.empty() && !chance(aw_gap)) {
    aw_on_ = true;
    aw_attr_ = rng_();
  }
  pins.awvalid = aw_on_;
  if (aw_on_) {
    const auto& txn = *aw_queue_.front();
    pins.awid = txn.id;
    pins.awaddr = txn.addr;
    pins.awlen = txn.len;
    pins.awsize = txn.size;
    pins.awburst = static_cast<int>(txn.burst);
    pins.awlock = txn.lock;
    // Attributes the controller ignores are random but held until the handshake
    pins.awcache = static_cast<int>(aw_attr_ & 15);
    pins.awprot = static_cast<int>((aw_attr_ >> 4) & 7);
    pins.awqos = static_cast<int>((aw_attr_ >> 8) & 15);
    pins.awuser = txn.fence;
  }

  // Write data, which may lead its address
  if (!w_on_ && !w_queue_.empty() && !chance(w_gap)) w_on_ = true;
  pins.wvalid = w_on_;
  if (w_on_) {
    const auto& txn = *w_queue_.front();
    for (int lane = 0; lane < data_bytes_; ++lane) pins.wdata[lane] = txn.wdata[w_beat_][lane];
    pins.wstrb = txn.wstrb[w_beat_];
    pins.wlast = w_beat_ == txn.len;
  }

  // Read address
  if (!ar_on_ && !ar_queue_.empty() && !chance(ar_gap)) {
    ar_on_ = true;
    ar_attr_ = rng_();
  }
  pins.arvalid = ar_on_;
  if (ar_on_) {
    const auto& txn = *ar_queue_.front();
    pins.arid = txn.id;
    pins.araddr = txn.addr;
    pins.arlen = txn.len;
    pins.arsize = txn.size;
    pins.arburst = static_cast<int>(txn.burst);
    pins.arlock = txn.lock;
    pins.arcache = static_cast<int>(ar_attr_ & 15);
    pins.arprot = static_cast<int>((ar_attr_ >> 4) & 7);
    pins.arqos = static_cast<int>((ar_attr_ >> 8) & 15);
  }

  pins.bready = !chance(bready_low);
  pins.rready = !chance(rready_low);
}

void AxiMaster::sample(const AxiPins& pins, uint64_t cycle) {
  char text[400];

  // Write address handshake
  if (pins.awvalid && pins.awready) {
    WritePtr txn = aw_queue_.front();
    aw_queue_.pop_front();
    aw_on_ = false;
    ref_.write_accepted(*txn, cycle);
    b_pending_.push_back(txn);
  }

  // Write data handshake
  if (pins.wvalid && pins.wready) {
    WritePtr txn = w_queue_.front();
    ++txn->w_beats_done;
    w_on_ = false;
    if (w_beat_ == txn->len) {
      txn->w_last_cycle = cycle;
      w_queue_.pop_front();
      w_beat_ = 0;
    } else {
      ++w_beat_;
    }
  }

  // Write response
  if (b_held_ && (!pins.bvalid || pins.bid != b_held_id_ || pins.bresp != b_held_resp_)) {
    std::snprintf(text, sizeof text, "B changed before its handshake (held id %d resp %d, now valid %d id %d resp %d)",
                  b_held_id_, b_held_resp_, pins.bvalid, pins.bid, pins.bresp);
    error(text);
  }
  b_held_ = false;
  if (pins.bvalid) {
    if (b_pending_.empty()) {
      std::snprintf(text, sizeof text, "B id %d with no write outstanding", pins.bid);
      error(text);
    } else {
      WritePtr txn = b_pending_.front();
      if (txn->b_cycle == qz::kNever) {
        if (pins.bid != txn->id) {
          std::snprintf(text, sizeof text, "B out of AW order: expected id %d (write 0x%llx), seen id %d", txn->id,
                        static_cast<unsigned long long>(txn->addr), pins.bid);
          error(text);
        }
        if (txn->w_beats_done != txn->len + 1) {
          std::snprintf(text, sizeof text, "B id %d before the last W beat of its write", pins.bid);
          error(text);
        }
        ref_.write_acked(*txn, cycle);
      }
      if (pins.bready) {
        if (pins.bresp != txn->expected_resp) {
          std::snprintf(text, sizeof text, "write id %d addr 0x%llx len %d: expected BRESP %d, seen %d", txn->id,
                        static_cast<unsigned long long>(txn->addr), txn->len, txn->expected_resp, pins.bresp);
          error(text);
        }
        txn->bresp = pins.bresp;
        b_pending_.pop_front();
        ++b_count;
        ++writes_done;
        if (on_write_done) on_write_done(txn);
      } else {
        b_held_ = true;
        b_held_id_ = pins.bid;
        b_held_resp_ = pins.bresp;
      }
    }
  }

  // Read address handshake
  if (pins.arvalid && pins.arready) {
    ReadPtr txn = ar_queue_.front();
    ar_queue_.pop_front();
    ar_on_ = false;
    ref_.read_accepted(*txn, cycle);
    r_pending_[txn->id].push_back(txn);
  }

  // Read data
  if (r_held_) {
    bool same = pins.rvalid && pins.rid == r_held_pins_.rid && pins.rresp == r_held_pins_.rresp &&
                pins.rlast == r_held_pins_.rlast && pins.ruser == r_held_pins_.ruser;
    for (int lane = 0; same && lane < data_bytes_; ++lane) same = pins.rdata[lane] == r_held_pins_.rdata[lane];
    if (!same) error("R changed before its handshake");
  }
  r_held_ = false;
  if (pins.rvalid) {
    auto found = r_pending_.find(pins.rid);
    if (found == r_pending_.end() || found->second.empty()) {
      std::snprintf(text, sizeof text, "R id %d with no read outstanding on that id", pins.rid);
      error(text);
    } else if (pins.rready) {
      ReadPtr txn = found->second.front();
      const int beat = txn->beats_seen;
      const int group = txn->group[beat];
      if (r_line_owner_ && (r_line_owner_ != txn || r_line_group_ != group)) {
        std::snprintf(text, sizeof text, "R id %d interleaved inside a line of id %d", pins.rid, r_line_owner_->id);
        error(text);
      }
      if (pins.rlast != (beat == txn->len)) {
        std::snprintf(text, sizeof text, "R id %d beat %d of %d: RLAST %d", pins.rid, beat, txn->len + 1, pins.rlast);
        error(text);
      }
      const bool poisoned = pins.rresp == qz::kSlvErr && pins.ruser == 1;
      std::vector<int>& excused = excused_[txn.get()];
      const bool group_excused = std::find(excused.begin(), excused.end(), group) != excused.end();
      if (group_excused) {
        if (!poisoned) {
          std::snprintf(text, sizeof text, "R id %d beat %d: line 0x%llx returned poison on an earlier beat, now resp %d ruser %d",
                        pins.rid, beat, static_cast<unsigned long long>(txn->groups[group].line), pins.rresp, pins.ruser);
          error(text);
        }
        ++poison_excused;
      } else {
        const std::string verdict = ref_.check_read_beat(*txn, beat, pins.rdata.data(), pins.rresp, pins.ruser);
        if (!verdict.empty()) {
          if (poisoned && !txn->decerr && poison_allowed && poison_allowed(*txn, txn->groups[group].line)) {
            excused.push_back(group);
            ++poison_excused;
          } else {
            error(verdict);
          }
        }
      }
      if (pins.rresp == qz::kDecErr) ++decerr_seen;
      if (pins.ruser) ++poison_seen;
      ++r_beats;
      ++txn->beats_seen;
      const bool group_end = txn->beats_seen > txn->len || txn->group[txn->beats_seen] != group;
      r_line_owner_ = group_end ? nullptr : txn;
      r_line_group_ = group_end ? -1 : group;
      if (txn->beats_seen > txn->len) {
        found->second.pop_front();
        excused_.erase(txn.get());
        ref_.read_done(*txn);
        ++reads_done;
        if (on_read_done) on_read_done(txn);
      }
    } else {
      r_held_ = true;
      r_held_pins_ = pins;
    }
  }
  (void)cycle;
}

void AxiMaster::clear() {
  aw_queue_.clear();
  w_queue_.clear();
  b_pending_.clear();
  ar_queue_.clear();
  r_pending_.clear();
  aw_on_ = w_on_ = ar_on_ = false;
  w_beat_ = 0;
  b_held_ = r_held_ = false;
  r_line_owner_ = nullptr;
  r_line_group_ = -1;
  excused_.clear();
}

bool AxiMaster::idle() const { return aw_queue_.empty() && w_queue_.empty() && b_pending_.empty() && ar_queue_.empty() && reads_outstanding() == 0; }

size_t AxiMaster::reads_outstanding() const {
  size_t count = 0;
  for (const auto& entry : r_pending_) count += entry.second.size();
  return count;
}

}  // namespace tb
