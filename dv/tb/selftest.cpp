// Reference model and AXI master self-test

#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>

#include "axi_master.h"
#include "ref_model.h"

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const std::string& what) {
  ++checks;
  if (condition) return;
  ++failures;
  std::printf("FAIL %s\n", what.c_str());
}

// ECC properties and decoding

void test_ecc() {
  std::printf("checking the (40,32) code\n");
  qz::Ecc ecc;
  expect(ecc.minimum_distance_at_least_4() == 1, "minimum distance is at least 4");
  expect(ecc.device_blocks_invertible(), "every device block is invertible");
  for (int bit = 0; bit < 32; ++bit) expect(__builtin_popcount(ecc.column(bit)) % 2 == 1, "data columns have odd weight");
  for (int bit = 32; bit < 40; ++bit) expect(ecc.column(bit) == 1u << (bit - 32), "check columns form the identity");

  std::mt19937_64 rng(7);
  for (int trial = 0; trial < 2000; ++trial) {
    const uint32_t data = static_cast<uint32_t>(rng());
    const uint64_t clean = ecc.encode_beat(data);
    expect(ecc.syndrome(clean) == 0, "an encoded beat has syndrome 0");

    // Every single-bit error is corrected
    const int bit = static_cast<int>(rng() % 40);
    uint64_t beat = clean ^ (1ull << bit);
    expect(ecc.decode_beat(beat, -1) == qz::Ecc::Beat::Single && beat == clean, "single-bit error corrected");

    // Every double-bit error is detected
    int other = static_cast<int>(rng() % 40);
    if (other == bit) other = (bit + 1) % 40;
    beat = clean ^ (1ull << bit) ^ (1ull << other);
    expect(ecc.decode_beat(beat, -1) == qz::Ecc::Beat::Uncorrectable, "double-bit error detected");

    // Any error inside a marked device is corrected by erasure
    const int device = static_cast<int>(rng() % 5);
    const uint64_t error = (rng() & 0xff) << (8 * device);
    beat = clean ^ error;
    ecc.decode_beat(beat, device);
    expect(beat == clean, "erasure decoding restores the marked device");
  }

  // The poison signature is a codeword and decodes as itself
  std::array<uint64_t, 16> raw;
  ecc.encode_line(qz::Ecc::poison_signature(), raw);
  qz::LineData decoded;
  expect(ecc.decode_line(raw, -1, decoded) == qz::Ecc::Verdict::Clean && decoded == qz::Ecc::poison_signature(),
         "poison signature decodes clean");
  expect(qz::Ecc::poison_signature()[0] == 0xb9 && qz::Ecc::poison_signature()[3] == 0x9e, "poison word 0 bytes");

  // Two single-bit errors in two beats make the line uncorrectable
  qz::LineData data{};
  data[5] = 0x42;
  ecc.encode_line(data, raw);
  raw[1] ^= 1ull << 3;
  expect(ecc.decode_line(raw, -1, decoded) == qz::Ecc::Verdict::Corrected && decoded == data, "one beat corrected");
  raw[9] ^= 1ull << 30;
  expect(ecc.decode_line(raw, -1, decoded) == qz::Ecc::Verdict::Uncorrectable, "two corrected beats are a UE");
}

// Burst arithmetic against the AXI examples

void test_bursts() {
  std::printf("checking burst address arithmetic\n");
  auto beats = qz::burst_beats(0x1038, 3, 3, qz::Burst::Wrap, 64);
  expect(beats.size() == 4 && beats[0].addr == 0x1038 && beats[1].addr == 0x1020 && beats[2].addr == 0x1028 &&
             beats[3].addr == 0x1030,
         "WRAP4 of 8 bytes from 0x1038 wraps at 0x1020");
  expect(beats[0].first_lane == 0x38 && beats[0].last_lane == 0x3f, "WRAP beat 0 lanes");

  beats = qz::burst_beats(0x1003, 2, 2, qz::Burst::Incr, 32);
  expect(beats[0].addr == 0x1003 && beats[0].first_lane == 3 && beats[0].last_lane == 3, "unaligned INCR first beat");
  expect(beats[1].addr == 0x1004 && beats[1].first_lane == 4 && beats[1].last_lane == 7, "INCR second beat");

  beats = qz::burst_beats(0x2005, 3, 1, qz::Burst::Fixed, 64);
  for (const auto& beat : beats) expect(beat.addr == 0x2005 && beat.first_lane == 5 && beat.last_lane == 5, "FIXED beats");

  expect(!qz::burst_legal(0xfc0, 1, 6, qz::Burst::Incr, 64), "INCR may not cross 4 KiB");
  expect(qz::burst_legal(0xf80, 1, 6, qz::Burst::Incr, 64), "INCR up to 4 KiB");
  expect(!qz::burst_legal(0x1000, 2, 6, qz::Burst::Wrap, 64), "WRAP length 3 is illegal");
  expect(!qz::burst_legal(0x1000, 16, 0, qz::Burst::Fixed, 64), "FIXED longer than 16 is illegal");

  // The address map is one-to-one over the low lines
  qz::Build large = qz::Build::large();
  std::map<std::string, uint64_t> seen;
  for (uint64_t line = 0; line < (1u << 14); ++line) {
    const qz::DramAddr dram = qz::map_line(large, line * 977 + 3, true);
    char key[64];
    std::snprintf(key, sizeof key, "%d.%d.%d.%d.%d.%d", dram.subch, dram.rank, dram.bg, dram.bank, dram.row, dram.col);
    expect(seen.emplace(key, line).second, "address map is one-to-one");
  }
  const qz::DramAddr first = qz::map_line(large, 1, false);
  expect(first.subch == 1 && first.bg == 0, "line 1 is on subchannel 1");
  const qz::DramAddr second = qz::map_line(large, 2, false);
  expect(second.subch == 0 && second.bg == 1, "line 2 is on bank group 1");
}

// A plain AXI slave with its own memory, for checking the master and the model

class FakeSlave {
 public:
  FakeSlave(int data_bytes, uint64_t capacity, std::mt19937_64& rng)
      : data_bytes_(data_bytes), capacity_(capacity), rng_(rng) {}

  bool corrupt_next_read = false;
  bool swap_b_order = false;

  void drive(tb::AxiPins& pins) {
    pins.awready = rng_() % 4 != 0;
    pins.wready = rng_() % 4 != 0;
    pins.arready = rng_() % 4 != 0;
    pins.bvalid = !b_ready_.empty();
    if (pins.bvalid) {
      pins.bid = b_ready_.front().first;
      pins.bresp = b_ready_.front().second;
    }
    pins.rvalid = !r_beats_.empty();
    if (pins.rvalid) {
      const Beat& beat = r_beats_.front();
      pins.rid = beat.id;
      pins.rresp = beat.resp;
      pins.rlast = beat.last;
      pins.ruser = 0;
      for (int lane = 0; lane < data_bytes_; ++lane) pins.rdata[lane] = beat.data[lane];
    }
  }

  void sample(const tb::AxiPins& pins) {
    if (pins.awvalid && pins.awready) aw_.push_back(pins);
    if (pins.wvalid && pins.wready) w_.push_back(pins);
    if (pins.bvalid && pins.bready) b_ready_.pop_front();
    if (pins.rvalid && pins.rready) r_beats_.pop_front();
    if (pins.arvalid && pins.arready) serve_read(pins);
    serve_write();
  }

 private:
  struct Beat {
    int id;
    int resp;
    bool last;
    std::array<uint8_t, 64> data;
  };

  // AXI address of beat n, written from the protocol's formulas
  uint64_t beat_address(uint64_t start, int n, int size, int len, int burst) const {
    const uint64_t number_bytes = 1ull << size;
    const uint64_t aligned = (start / number_bytes) * number_bytes;
    if (burst == 0) return start;
    if (burst == 1) return n == 0 ? start : aligned + n * number_bytes;
    const uint64_t length = static_cast<uint64_t>(len) + 1;
    const uint64_t boundary = (start / (number_bytes * length)) * (number_bytes * length);
    uint64_t address = start + n * number_bytes;
    if (address >= boundary + number_bytes * length) address -= number_bytes * length;
    return address;
  }

  bool out_of_range(uint64_t start, int size, int len, int burst) const {
    for (int n = 0; n <= len; ++n)
      if ((beat_address(start, n, size, len, burst) & ~63ull) >= capacity_) return true;
    return start >= capacity_;
  }

  void serve_write() {
    if (aw_.empty()) return;
    const tb::AxiPins& aw = aw_.front();
    if (static_cast<int>(w_.size()) < aw.awlen + 1) return;
    const bool decerr = out_of_range(aw.awaddr, aw.awsize, aw.awlen, aw.awburst);
    for (int n = 0; n <= aw.awlen; ++n) {
      const tb::AxiPins& w = w_.front();
      const uint64_t address = beat_address(aw.awaddr, n, aw.awsize, aw.awlen, aw.awburst);
      const uint64_t number_bytes = 1ull << aw.awsize;
      const uint64_t lower = address & (data_bytes_ - 1);
      const uint64_t upper = ((address / number_bytes) * number_bytes & (data_bytes_ - 1)) + number_bytes - 1;
      for (uint64_t lane = lower; lane <= upper; ++lane)
        if (!decerr && !aw.awuser && ((w.wstrb >> lane) & 1))
          memory_[(address & ~static_cast<uint64_t>(data_bytes_ - 1)) + lane] = w.wdata[lane];
      w_.pop_front();
    }
    const std::pair<int, int> response{aw.awid, decerr ? 3 : 0};
    if (swap_b_order && stashed_.first < 0) {
      stashed_ = response;
    } else if (stashed_.first >= 0) {
      b_ready_.push_back(response);
      b_ready_.push_back(stashed_);
      if (stashed_.first != response.first) swap_b_order = false;
      stashed_ = {-1, 0};
    } else {
      b_ready_.push_back(response);
    }
    aw_.pop_front();
  }

  void serve_read(const tb::AxiPins& ar) {
    const bool decerr = out_of_range(ar.araddr, ar.arsize, ar.arlen, ar.arburst);
    for (int n = 0; n <= ar.arlen; ++n) {
      Beat beat{};
      beat.id = ar.arid;
      beat.resp = decerr ? 3 : 0;
      beat.last = n == ar.arlen;
      const uint64_t address = beat_address(ar.araddr, n, ar.arsize, ar.arlen, ar.arburst);
      const uint64_t base = address & ~static_cast<uint64_t>(data_bytes_ - 1);
      for (int lane = 0; lane < data_bytes_; ++lane) {
        auto found = memory_.find(base + lane);
        beat.data[lane] = decerr ? 0 : found == memory_.end() ? 0 : found->second;
      }
      if (corrupt_next_read && !decerr) {
        beat.data[address & (data_bytes_ - 1)] ^= 0x10;
        corrupt_next_read = false;
      }
      r_beats_.push_back(beat);
    }
  }

  int data_bytes_;
  uint64_t capacity_;
  std::mt19937_64& rng_;
  std::deque<tb::AxiPins> aw_;
  std::deque<tb::AxiPins> w_;
  std::deque<std::pair<int, int>> b_ready_;
  std::pair<int, int> stashed_{-1, 0};
  std::deque<Beat> r_beats_;
  std::map<uint64_t, uint8_t> memory_;
};

// Random legal burst inside a small window
void random_burst(std::mt19937_64& rng, int data_bytes, uint64_t window, uint64_t& addr, int& len, int& size,
                  qz::Burst& burst) {
  int max_size = 0;
  while ((1 << max_size) < data_bytes) ++max_size;
  for (;;) {
    size = static_cast<int>(rng() % (max_size + 1));
    burst = static_cast<qz::Burst>(rng() % 3);
    if (burst == qz::Burst::Wrap) {
      const int lens[] = {1, 3, 7, 15};
      len = lens[rng() % 4];
      addr = (rng() % window) & ~((1ull << size) - 1);
    } else if (burst == qz::Burst::Fixed) {
      len = static_cast<int>(rng() % 16);
      addr = rng() % window;
    } else {
      len = static_cast<int>(rng() % 20);
      addr = rng() % window;
    }
    if (qz::burst_legal(addr, len, size, burst, data_bytes)) return;
  }
}

int run_traffic(const qz::Build& build, uint64_t seed, bool corrupt, bool swap_b) {
  std::mt19937_64 rng(seed);
  qz::RefModel ref(build);
  ref.set_capacity_mib(1);
  tb::AxiMaster axi(ref, rng);
  int errors = 0;
  axi.on_error = [&](const std::string& text) {
    if (errors++ < 3) std::printf("  master reported: %s\n", text.c_str());
  };
  FakeSlave slave(build.data_bytes, 1ull << 20, rng);
  tb::AxiPins pins;
  uint64_t cycle = 0;

  // Keep reads of a window away from writes in flight, so old-or-new freedom is not needed
  for (int round = 0; round < 40; ++round) {
    for (int i = 0; i < 6; ++i) {
      uint64_t addr;
      int len, size;
      qz::Burst burst;
      random_burst(rng, build.data_bytes, 8192, addr, len, size, burst);
      if (rng() % 8 == 0) addr += (1ull << 20) - 4096;
      std::vector<std::vector<uint8_t>> data(len + 1, std::vector<uint8_t>(build.data_bytes));
      std::vector<uint64_t> strb(len + 1);
      for (int n = 0; n <= len; ++n) {
        for (auto& byte : data[n]) byte = static_cast<uint8_t>(rng());
        strb[n] = rng();
      }
      axi.write(static_cast<int>(rng() % 4), addr, len, size, burst, data, strb);
    }
    while (!axi.idle() && cycle < 1000000) {
      axi.drive(pins);
      slave.drive(pins);
      axi.sample(pins, cycle);
      slave.sample(pins);
      ++cycle;
    }
    for (int i = 0; i < 6; ++i) {
      uint64_t addr;
      int len, size;
      qz::Burst burst;
      random_burst(rng, build.data_bytes, 8192, addr, len, size, burst);
      axi.read(static_cast<int>(rng() % 4), addr, len, size, burst);
    }
    if (corrupt && round == 20) slave.corrupt_next_read = true;
    if (swap_b && round == 30) slave.swap_b_order = true;
    while (!axi.idle() && cycle < 1000000) {
      axi.drive(pins);
      slave.drive(pins);
      axi.sample(pins, cycle);
      slave.sample(pins);
      ++cycle;
    }
  }
  expect(axi.idle(), "traffic finished");
  return errors;
}

void test_traffic() {
  std::printf("checking the AXI master and model against a plain slave\n");
  for (const auto& build : {qz::Build::large(), qz::Build::small()}) {
    for (uint64_t seed = 1; seed <= 3; ++seed) {
      const int errors = run_traffic(build, seed, false, false);
      expect(errors == 0, "clean traffic passes, " + std::to_string(build.data_bytes) + " byte bus");
    }
    expect(run_traffic(build, 9, true, false) > 0, "a corrupted read byte is caught");
    expect(run_traffic(build, 9, false, true) > 0, "B out of AW order is caught");
  }
}

// Old-or-new freedom and stored poison in the model

void test_model_rules() {
  std::printf("checking ordering and poison rules of the model\n");
  qz::Build build = qz::Build::large();
  qz::RefModel ref(build);
  std::mt19937_64 rng(3);
  tb::AxiMaster axi(ref, rng);

  // A read accepted before the B may see old or new data, one accepted after must see new
  qz::WriteTxn write;
  write.id = 1;
  write.addr = 0x4000;
  write.len = 0;
  write.size = 6;
  write.wdata = {std::vector<uint8_t>(64, 0x77)};
  write.wstrb = {~0ull};
  ref.write_accepted(write, 10);
  qz::ReadTxn early;
  early.addr = 0x4000;
  early.size = 6;
  ref.read_accepted(early, 11);
  std::vector<uint8_t> old_line(64, 0);
  expect(ref.check_read_beat(early, 0, old_line.data(), qz::kOkay, 0).empty(), "early read may return old data");
  ref.read_done(early);
  ref.write_acked(write, 20);
  qz::ReadTxn late;
  late.addr = 0x4000;
  late.size = 6;
  ref.read_accepted(late, 20);
  expect(!ref.check_read_beat(late, 0, old_line.data(), qz::kOkay, 0).empty(), "late read may not return old data");
  ref.read_done(late);

  // A host write of the signature reads back as poison
  qz::WriteTxn signature = write;
  signature.addr = 0x8000;
  const auto& poison = qz::Ecc::poison_signature();
  signature.wdata = {std::vector<uint8_t>(poison.begin(), poison.end())};
  ref.write_accepted(signature, 30);
  ref.write_acked(signature, 31);
  expect(ref.expect_line(0x8000 / 64).poison, "signature write reads as poison");

  // A partial write over an uncorrectable line is stored poisoned and survives a later mark
  qz::Fault fault;
  fault.kind = qz::Fault::Kind::Stuck;
  fault.line = 0x4000 / 64;
  fault.beat_mask = 1;
  fault.bit_mask = 0x3ull << 8;
  fault.value = 0;
  ref.add_fault(fault);
  expect(ref.expect_line(fault.line).poison, "double-bit stuck fault gives poison");
  qz::WriteTxn partial = write;
  partial.wstrb = {0xff};
  ref.write_accepted(partial, 40);
  ref.write_acked(partial, 41);
  ref.clear_faults();
  expect(ref.expect_line(fault.line).poison, "partial write over UE line is stored poisoned");
  ref.set_device_mark(0, 0, 1);
  expect(ref.expect_line(fault.line).poison, "stored poison survives a device mark");
}

}  // namespace

int main() {
  test_ecc();
  test_bursts();
  test_model_rules();
  test_traffic();
  std::printf("%d checks, %d failed\n", checks, failures);
  std::printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
