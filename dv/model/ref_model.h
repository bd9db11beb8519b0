// Quezon-DMC reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

namespace qz {

constexpr int kLineBytes = 64;
constexpr int kBeatsPerLine = 16;
constexpr int kBeatBits = 40;
constexpr int kDevices = 5;
constexpr uint64_t kNever = ~0ull;

using LineData = std::array<uint8_t, kLineBytes>;

enum class Burst : uint8_t { Fixed = 0, Incr = 1, Wrap = 2 };

enum Resp : uint8_t { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

// Build geometry
struct Build {
  int num_subch = 2;
  int num_ranks = 2;
  int data_bytes = 64;
  int id_bits = 6;

  uint64_t max_capacity_mib() const { return 8192ull * num_subch * num_ranks; }
  static Build large() { return Build{2, 2, 64, 6}; }
  static Build small() { return Build{1, 1, 32, 6}; }
};

// DRAM location of one line
struct DramAddr {
  int subch = 0;
  int rank = 0;
  int bg = 0;
  int bank = 0;
  int row = 0;
  int col = 0;
};

DramAddr map_line(const Build& build, uint64_t line, bool bg_hash);
uint64_t line_of(const Build& build, const DramAddr& dram, bool bg_hash);

// One beat of a burst: its byte address and the AXI byte lanes it uses
struct BeatLanes {
  uint64_t addr;
  int first_lane;
  int last_lane;
};

std::vector<BeatLanes> burst_beats(uint64_t addr, int len, int size, Burst burst, int data_bytes);
bool burst_legal(uint64_t addr, int len, int size, Burst burst, int data_bytes);

// (40,32) SECDED code
class Ecc {
 public:
  Ecc();

  enum class Beat : uint8_t { Clean, Single, Uncorrectable };
  enum class Verdict : uint8_t { Clean, Corrected, Uncorrectable };

  uint8_t column(int bit) const { return columns_[bit]; }
  uint8_t check_bits(uint32_t data) const;
  uint8_t syndrome(uint64_t beat) const;
  uint64_t encode_beat(uint32_t data) const;

  // Decode one beat in place; mark is the erased device or -1
  Beat decode_beat(uint64_t& beat, int mark) const;

  // Decode 16 raw beats into line data
  Verdict decode_line(const std::array<uint64_t, kBeatsPerLine>& raw, int mark, LineData& data) const;

  void encode_line(const LineData& data, std::array<uint64_t, kBeatsPerLine>& raw) const;

  // Independent checks of the code
  int minimum_distance_at_least_4() const;
  bool device_blocks_invertible() const;

  static const LineData& poison_signature();

 private:
  std::array<uint8_t, kBeatBits> columns_;
  std::array<std::array<uint8_t, 8>, kDevices> inverse_;
  std::array<int, 256> single_bit_;
};

// Fault on the stored data of a rank or of one line
struct Fault {
  enum class Kind : uint8_t {
    Stuck,      // bits forced to value on every read, survive rewrites
    Flip,       // stored bits inverted, cleared when the line is rewritten
    Transient,  // bits inverted on the next read of the line only
  };

  Kind kind = Kind::Stuck;
  bool whole_rank = false;
  uint64_t line = 0;
  int subch = 0;
  int rank = 0;
  uint16_t beat_mask = 0xffff;
  uint64_t bit_mask = 0;
  uint64_t value = 0;
};

// Expected outcome of one line of a read
struct LineOutcome {
  bool decerr = false;
  bool poison = false;          // the read must return poison
  bool poison_allowed = false;  // poison or the data are both correct
  bool corrected = false;
  uint64_t serial = 0;
  LineData data{};
  uint64_t known = 0;  // bytes whose value is defined
  bool undefined = false;  // a lost write left the line undefined, so poison is allowed
};

// DRAM reads of one host read of a line under the recovery rules, with no
// other isolation request of its subchannel refused
struct RecoveryReads {
  int host = 0;                 // first read, retry and re-reads
  int isolation = 0;            // the isolation's own reads of the line
  int isolations = 0;
  int corrected_host = 0;       // corrected verdicts of the host reads
  int corrected_isolation = 0;  // corrected verdicts of the isolation reads
  bool poison = false;          // the host read ends in poison

  int reads() const { return host + isolation; }
};

struct WriteTxn;
struct ReadTxn;

// Transaction-level model of the controller
class RefModel {
 public:
  explicit RefModel(const Build& build);

  const Build& build() const { return build_; }
  const Ecc& ecc() const { return ecc_; }

  // Settings mirrored from the registers
  void set_capacity_mib(uint64_t mib);
  void set_bg_hash(bool on) { bg_hash_ = on; }
  void set_persist_window(uint64_t base, uint64_t limit) {
    persist_base_ = base;
    persist_limit_ = limit;
  }
  void set_device_mark(int subch, int rank, int device);
  void set_unwritten_zero(bool zero) { unwritten_zero_ = zero; }

  // Recovery rules of the ECC sections: a corrected line in a rank without a
  // mark is released only with its true data, an uncorrectable line may
  // return poison or, once an isolation has marked the device, its true
  // data, and an isolation may store a line poisoned when it cannot mark a
  // single device. Reads of a rank whose mark the model knows are
  // erasure-decoded and must return the true data with OKAY where the faults
  // lie in the marked device. Off by default, which keeps the single-retry
  // rules without isolation.
  void set_recovery_rules(bool on) { recovery_rules_ = on; }
  bool recovery_rules() const { return recovery_rules_; }
  uint64_t capacity_bytes() const { return capacity_bytes_; }
  bool bg_hash() const { return bg_hash_; }

  // Faults the test injects through the device model
  void add_fault(const Fault& fault);
  void clear_faults();

  // A reset loses queued writes, so bytes that any pending version changed
  // become unknown, and the line stays undefined while it may still hold an
  // older version that reads as poison or undefined
  void after_reset();

  // A WR of the line reached the DRAM before a reset and its data never
  // came. The line reads as any data or poison until a full-line write, and
  // a partial write merges over the undefined bytes.
  void line_undefined(uint64_t line);

  // Every acknowledged write has reached DRAM (STATUS.IDLE seen with no traffic)
  void settled() { settled_serial_ = next_serial_ - 1; }

  // Host side events, in the order the harness sees them
  void write_accepted(WriteTxn& txn, uint64_t cycle);
  void write_acked(WriteTxn& txn, uint64_t cycle);
  void read_accepted(ReadTxn& txn, uint64_t cycle);

  // Check one R beat; returns an empty string when it is acceptable
  std::string check_read_beat(ReadTxn& txn, int beat, const uint8_t* rdata, int resp, int ruser);
  void read_done(ReadTxn& txn);

  // Expected outcome of reading a line now, after every acknowledged write
  LineOutcome expect_line(uint64_t line);

  // Reads that one host read of the line takes now, under the recovery rules.
  // A waiting read is issued again when the isolation of its own line ends,
  // marked verified, or when an isolation marks a device of its rank. A
  // verified read that is corrected is released only when that isolation
  // found a hard single-bit fault and the read corrected exactly that bit,
  // and waits for a new isolation otherwise.
  RecoveryReads recovery_reads(uint64_t line) const;

  // An isolation of the line ended with the result of its log record. Its
  // write-back replaced the stored line, so the flips of every version are
  // gone, unless it wrote back the raw line (device marked or skipped) or
  // wrote nothing (clean).
  void isolation_ended(uint64_t line, int result);

  bool line_decerr(uint64_t line) const { return line * kLineBytes >= capacity_bytes_; }
  bool write_decerr(uint64_t addr, int len, int size, Burst burst) const;
  bool line_persistent(uint64_t line) const;

  uint64_t persistent_lines_written() const { return persistent_lines_; }
  uint64_t corrected_reads() const { return corrected_reads_; }
  uint64_t poisoned_reads() const { return poisoned_reads_; }

  // Lines of a write after merging its beats
  struct LineWrite {
    uint64_t line;
    uint64_t mask;
    LineData data;
  };
  std::vector<LineWrite> merge_write(const WriteTxn& txn) const;

 private:
  struct Version {
    uint64_t serial;
    LineData data;
    uint64_t known;
    bool poison;
    bool may_poison = false;  // an isolation may have stored it poisoned
    bool undefined = false;   // stored by a lost write, see line_undefined
    uint64_t acked_cycle;
    const WriteTxn* writer;
    std::vector<uint64_t> flips;  // stored flip masks per beat, empty when none
  };
  struct History {
    std::deque<Version> versions;
    int readers = 0;
    // A pruned version that read as poison or undefined may stay in DRAM
    // until the write with this serial has settled
    uint64_t open_until = 0;
  };

  History& history(uint64_t line);
  void prune(uint64_t line, History& hist);
  static bool reads_open(const Version& version);
  void apply_faults(uint64_t line, const Version& version, std::array<uint64_t, kBeatsPerLine>& raw,
                    bool with_transient) const;
  LineOutcome outcome(uint64_t line, const Version& version, bool consume);
  LineOutcome recovery_outcome(uint64_t line, const Version& version);
  void pattern_failures(uint64_t line, unsigned& devices, int& bits) const;
  std::array<uint64_t, kBeatsPerLine> failing_bits(uint64_t line) const;
  int corrected_bit(const std::array<uint64_t, kBeatsPerLine>& raw) const;
  bool isolation_may_poison(uint64_t line, const Version& version) const;
  int mark_of(uint64_t line) const;

  Build build_;
  Ecc ecc_;
  uint64_t capacity_bytes_;
  bool bg_hash_ = false;
  bool unwritten_zero_ = true;
  bool recovery_rules_ = false;
  uint64_t persist_base_ = 0;
  uint64_t persist_limit_ = 0;
  uint64_t persistent_lines_ = 0;
  uint64_t corrected_reads_ = 0;
  uint64_t poisoned_reads_ = 0;
  uint64_t next_serial_ = 1;
  uint64_t settled_serial_ = 0;
  std::array<int, 4> marks_{{-1, -1, -1, -1}};
  std::vector<Fault> faults_;
  std::unordered_map<uint64_t, History> lines_;
};

// Host transactions shared by the driver and the model
struct WriteTxn {
  uint64_t serial = 0;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  Burst burst = Burst::Incr;
  bool lock = false;
  bool fence = false;
  std::vector<std::vector<uint8_t>> wdata;  // per beat, data_bytes
  std::vector<uint64_t> wstrb;              // per beat, bit per lane
  int expected_resp = kOkay;
  uint64_t aw_cycle = kNever;
  uint64_t w_last_cycle = kNever;
  uint64_t b_cycle = kNever;
  int w_beats_done = 0;
  int bresp = -1;
  bool persistent = false;
  int lines = 0;
};

struct ReadTxn {
  uint64_t serial = 0;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  Burst burst = Burst::Incr;
  bool lock = false;
  uint64_t ar_cycle = kNever;
  int beats_seen = 0;
  bool done = false;
  std::vector<BeatLanes> beats;
  std::vector<int> group;  // line group of each beat
  struct Group {
    uint64_t line = 0;
    uint64_t base_serial = 0;
    bool started = false;
    int poisoned = -1;  // whether the beats seen so far were poison, -1 before the first
    std::vector<LineOutcome> options;  // outcomes still consistent with the beats seen
  };
  bool decerr = false;
  std::vector<Group> groups;
  std::vector<std::vector<uint8_t>> rdata;
  std::vector<int> rresp;
  std::vector<int> ruser;
};

}  // namespace qz
