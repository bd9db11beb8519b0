// Top-level testbench

#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_master.h"
#include "ddr5_model.h"
#include "pins.h"
#include "ref_model.h"
#include "tb_regs.h"

namespace tb {

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 3000000;
  uint64_t hang_cycles = 20000;
  bool verbose = false;
  uint64_t trace_from = 0;
  uint64_t trace_to = ~0ull;
  std::vector<std::string> sim_args;
};

// Register values written before enable
struct StartConfig {
  bool resume = false;
  bool same_bank_refresh = false;
  bool bg_hash = false;
  uint32_t capacity_mib = 0;
  uint32_t persist_base = 0;
  uint32_t persist_limit = 0;
  bool wait_running = true;
  uint32_t pd_idle = 0;
  uint32_t scrub_interval = 0;
  uint32_t rh_threshold = reg::kRhThresholdReset;
};

// One record of the error log
struct LogRecord {
  uint64_t cycle = 0;
  int type = 0;
  int subch = 0;
  int rank = 0;
  int device = 0;
  int beat = 0;
  int syndrome = 0;
  int result = 0;
  int row = 0;
  int bg = 0;
  int bank = 0;
  int col = 0;

  bool at(const qz::DramAddr& dram) const {
    return subch == dram.subch && rank == dram.rank && row == dram.row && bg == dram.bg && bank == dram.bank &&
           col == dram.col;
  }
};

class Dut;

class Tb {
 public:
  explicit Tb(const Options& options);
  ~Tb();

  const Options options;
  const qz::Build build;
  std::mt19937_64 rng;
  qz::RefModel ref;
  AxiMaster axi;
  ApbDriver apb;
  std::vector<std::unique_ptr<qz::Ddr5Model>> ddr;

  AxiPins axi_pins;
  ApbPins apb_pins;
  PhyPins phy_pins;
  MiscPins misc;
  uint64_t cycle = 0;

  // Clocking; on_tick runs at the end of every cycle
  std::function<void()> on_tick;
  void tick();
  void run(uint64_t cycles);
  bool wait_for(const std::function<bool()>& done, uint64_t limit, const char* what);
  bool drain(uint64_t limit = 400000);
  bool wait_idle_status(uint64_t limit = 200000);

  // Reset and start-up
  void reset(int cycles = 8, bool keep_scheduled_reads = false);
  bool start(const StartConfig& config = StartConfig());
  void program_timing();
  // awake_ranks is CTRL.AWAKE_RANKS, bit 2s + r, for the resume mode
  void enable(bool resume, uint32_t awake_ranks = 0);
  void disable();

  // Registers
  uint32_t reg_read(uint32_t addr) { return apb.read(addr); }
  void reg_write(uint32_t addr, uint32_t data) { apb.write(addr, data); }
  void set_device_mark(int subch, int rank, int device);

  // Fault injection through the device model, mirrored in the reference model
  qz::Ddr5Loc loc_of(uint64_t line) const;
  int subch_of(uint64_t line) const;
  void stuck_cell(uint64_t line, int device, int beat, uint8_t mask, bool value);
  void stuck_lane(int subch, int rank, int device, int dq, bool value);
  void dead_device(int subch, int rank, int device, qz::DeadMode mode);
  void transient(uint64_t line, int device, int beat, uint8_t mask);
  void flip_stored(uint64_t line, int device, int beat, uint8_t mask);
  void clear_faults();

  // Faults go to the reference model too unless this is cleared. Recovery
  // tests clear it for faults that isolation and erasure decoding must hide.
  bool mirror_faults = true;

  // Error byte of a device whose syndrome equals the column of target_bit in another device
  uint8_t alias_error(int device, int target_bit) const;

  // Log records, popped into log_records
  std::vector<LogRecord> log_records;
  size_t collect_log();
  size_t count_records(int type, int subch = -1) const;
  uint32_t log_lost() const { return log_lost_; }

  // Device of a DEV_MARK value for a rank, or -1
  static int mark_in(uint32_t dev_mark, int subch, int rank);

  // Stored line in the device model decodes to the newest acknowledged data
  bool line_stored(uint64_t line, uint32_t dev_mark, std::string* why);

  // Results
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void progress(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  int errors() const { return errors_; }
  bool hung() const { return hung_; }
  uint64_t ddr_violations() const;
  void print_timing_set() const;

  // Data bus statistics summed over the device models
  uint64_t bus_busy(int subch) const;

  // Stop driving the DUT after the first error so the log stays short
  bool stop_requested() const { return errors_ >= 20 || hung_; }

 private:
  void watchdog();
  void trace(bool in_reset) const;
  void eval_phase();

  std::unique_ptr<Dut> dut_;
  int errors_ = 0;
  bool hung_ = false;
  uint64_t last_activity_ = 0;
  uint64_t activity_marker_ = 0;
  bool enabled_ = false;
  uint64_t reset_cycles_ = 0;
  bool reset_reported_ = false;
  uint32_t log_lost_ = 0;
};

// Random helpers for tests
qz::LineData random_line(std::mt19937_64& rng);
std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t count);

}  // namespace tb
