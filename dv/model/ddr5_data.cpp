// DDR5 model data store and faults
#include <stdexcept>

#include "ddr5_model.h"
#include "ddr5_state.h"

namespace qz {

namespace {

uint64_t splitmix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

void check_loc(const Ddr5Loc& loc, int num_ranks) {
  if (loc.rank < 0 || loc.rank >= num_ranks || loc.bg < 0 || loc.bg >= kDdr5BankGroups ||
      loc.bank < 0 || loc.bank >= kDdr5BanksPerGroup || loc.row < 0 || loc.row >= kDdr5Rows ||
      loc.col < 0 || loc.col >= kDdr5Columns) {
    throw std::out_of_range("ddr5 model: location out of range");
  }
}

void check_device(int rank, int device, int num_ranks) {
  if (rank < 0 || rank >= num_ranks || device < 0 || device >= kDdr5Devices) {
    throw std::out_of_range("ddr5 model: rank or device out of range");
  }
}

}  // namespace

// Bus helpers
uint64_t Bus320::beat(int j) const {
  int offset = j * kDdr5BeatBits;
  int index = offset / 64;
  int shift = offset % 64;
  uint64_t value = word[index] >> shift;
  if (shift + kDdr5BeatBits > 64) {
    value |= word[index + 1] << (64 - shift);
  }
  return value & kDdr5BeatMask;
}

void Bus320::set_beat(int j, uint64_t value) {
  value &= kDdr5BeatMask;
  int offset = j * kDdr5BeatBits;
  int index = offset / 64;
  int shift = offset % 64;
  word[index] = (word[index] & ~(kDdr5BeatMask << shift)) | (value << shift);
  if (shift + kDdr5BeatBits > 64) {
    int spill = shift + kDdr5BeatBits - 64;
    uint64_t high_mask = (uint64_t(1) << spill) - 1;
    word[index + 1] = (word[index + 1] & ~high_mask) | (value >> (64 - shift));
  }
}

bool Bus320::operator==(const Bus320& other) const {
  for (int i = 0; i < 5; ++i) {
    if (word[i] != other.word[i]) {
      return false;
    }
  }
  return true;
}

// Default contents
uint64_t Ddr5Model::default_beat(uint64_t seed, int subchannel, const Ddr5Loc& loc, int beat) {
  uint64_t key = Impl::key(loc);
  return splitmix64(seed ^ (uint64_t(subchannel) << 60) ^ (key << 4) ^ uint64_t(beat)) & kDdr5BeatMask;
}

// Backdoor access
void Ddr5Model::write_raw(const Ddr5Loc& loc, const uint64_t beats[kDdr5BeatsPerBurst]) {
  check_loc(loc, config_.num_ranks);
  Ddr5Burst& burst = impl_->data[Impl::key(loc)];
  for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
    for (int d = 0; d < kDdr5Devices; ++d) {
      burst.device[d][k] = uint8_t(beats[k] >> (8 * d));
    }
  }
}

void Ddr5Model::write_device(const Ddr5Loc& loc, int device, const uint8_t bytes[kDdr5BeatsPerBurst]) {
  check_loc(loc, config_.num_ranks);
  check_device(loc.rank, device, config_.num_ranks);
  uint64_t beats[kDdr5BeatsPerBurst];
  read_raw(loc, beats);
  for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
    beats[k] = (beats[k] & ~(uint64_t(0xFF) << (8 * device))) | (uint64_t(bytes[k]) << (8 * device));
  }
  write_raw(loc, beats);
}

void Ddr5Model::read_raw(const Ddr5Loc& loc, uint64_t beats[kDdr5BeatsPerBurst]) const {
  check_loc(loc, config_.num_ranks);
  auto it = impl_->data.find(Impl::key(loc));
  if (it == impl_->data.end()) {
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      beats[k] = config_.zero_fill ? 0 : default_beat(config_.pattern_seed, config_.subchannel, loc, k);
    }
    return;
  }
  for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
    uint64_t value = 0;
    for (int d = 0; d < kDdr5Devices; ++d) {
      value |= uint64_t(it->second.device[d][k]) << (8 * d);
    }
    beats[k] = value;
  }
}

bool Ddr5Model::written(const Ddr5Loc& loc) const {
  check_loc(loc, config_.num_ranks);
  return impl_->data.count(Impl::key(loc)) != 0;
}

void Ddr5Model::erase_data() { impl_->data.clear(); }

uint32_t Ddr5Model::reads_of(const Ddr5Loc& loc) const {
  check_loc(loc, config_.num_ranks);
  auto it = impl_->read_counts.find(Impl::key(loc));
  return it == impl_->read_counts.end() ? 0 : it->second;
}

void Ddr5Model::clear_read_counts() { impl_->read_counts.clear(); }

// Read path with faults
void Ddr5Model::read_faulted(const Ddr5Loc& loc, bool consume, uint64_t beats[kDdr5BeatsPerBurst]) {
  read_raw(loc, beats);
  uint32_t key = Impl::key(loc);
  if (consume) {
    ++impl_->read_counts[key];
  }

  // Apply stuck cells
  auto range = impl_->stuck_cells.equal_range(key);
  for (auto it = range.first; it != range.second; ++it) {
    const Ddr5StuckCell& cell = it->second;
    uint64_t mask = uint64_t(cell.mask) << (8 * cell.device);
    beats[cell.beat] = cell.value ? (beats[cell.beat] | mask) : (beats[cell.beat] & ~mask);
  }

  // Apply transient flips
  if (consume) {
    auto& list = impl_->transients;
    for (size_t i = 0; i < list.size();) {
      const Ddr5Transient& flip = list[i];
      if (flip.rank == loc.rank && (flip.any_location || flip.key == key)) {
        beats[flip.beat] ^= uint64_t(flip.mask) << (8 * flip.device);
        list.erase(list.begin() + long(i));
      } else {
        ++i;
      }
    }
  }

  // Apply stuck lanes and dead devices
  for (int d = 0; d < kDdr5Devices; ++d) {
    const Ddr5DeviceFault& fault = impl_->device_faults[size_t(loc.rank)][size_t(d)];
    for (int k = 0; k < kDdr5BeatsPerBurst; ++k) {
      uint64_t byte = (beats[k] >> (8 * d)) & 0xFF;
      byte = (byte & ~uint64_t(fault.stuck_zero)) | fault.stuck_one;
      if (fault.dead && cycle_ >= fault.dead_from) {
        if (fault.dead_mode == DeadMode::kZeros) {
          byte = 0;
        } else if (fault.dead_mode == DeadMode::kOnes) {
          byte = 0xFF;
        } else if (consume) {
          byte = impl_->random() & 0xFF;
        }
      }
      beats[k] = (beats[k] & ~(uint64_t(0xFF) << (8 * d))) | (byte << (8 * d));
    }
  }
}

void Ddr5Model::peek_read(const Ddr5Loc& loc, uint64_t beats[kDdr5BeatsPerBurst]) const {
  const_cast<Ddr5Model*>(this)->read_faulted(loc, false, beats);
}

// Fault injection
void Ddr5Model::inject_transient(int rank, int device, const Ddr5Loc* loc, int beat, uint8_t mask) {
  check_device(rank, device, config_.num_ranks);
  if (beat < 0 || beat >= kDdr5BeatsPerBurst) {
    throw std::out_of_range("ddr5 model: beat out of range");
  }
  Ddr5Transient flip{rank, device, loc == nullptr, 0, beat, mask};
  if (loc != nullptr) {
    check_loc(*loc, config_.num_ranks);
    if (loc->rank != rank) {
      throw std::invalid_argument("ddr5 model: transient location in another rank");
    }
    flip.key = Impl::key(*loc);
  }
  impl_->transients.push_back(flip);
}

void Ddr5Model::inject_stuck_cell(int rank, int device, const Ddr5Loc& loc, int beat, uint8_t mask, bool value) {
  check_device(rank, device, config_.num_ranks);
  check_loc(loc, config_.num_ranks);
  if (beat < 0 || beat >= kDdr5BeatsPerBurst || loc.rank != rank) {
    throw std::out_of_range("ddr5 model: stuck cell out of range");
  }
  impl_->stuck_cells.emplace(Impl::key(loc), Ddr5StuckCell{device, beat, mask, value});
}

void Ddr5Model::inject_stuck_lane(int rank, int device, int dq, bool value) {
  check_device(rank, device, config_.num_ranks);
  if (dq < 0 || dq > 7) {
    throw std::out_of_range("ddr5 model: DQ out of range");
  }
  Ddr5DeviceFault& fault = impl_->device_faults[size_t(rank)][size_t(device)];
  uint8_t bit = uint8_t(1u << dq);
  if (value) {
    fault.stuck_one |= bit;
    fault.stuck_zero &= uint8_t(~bit);
  } else {
    fault.stuck_zero |= bit;
    fault.stuck_one &= uint8_t(~bit);
  }
}

void Ddr5Model::inject_dead_device(int rank, int device, DeadMode mode, uint64_t from_cycle) {
  check_device(rank, device, config_.num_ranks);
  Ddr5DeviceFault& fault = impl_->device_faults[size_t(rank)][size_t(device)];
  fault.dead = true;
  fault.dead_mode = mode;
  fault.dead_from = from_cycle;
}

void Ddr5Model::clear_faults() {
  impl_->transients.clear();
  impl_->stuck_cells.clear();
  for (auto& rank : impl_->device_faults) {
    rank.fill(Ddr5DeviceFault());
  }
}

size_t Ddr5Model::pending_transients() const { return impl_->transients.size(); }

}  // namespace qz
