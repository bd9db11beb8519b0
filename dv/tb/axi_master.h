// AXI4 master with reference checks

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "pins.h"
#include "ref_model.h"

namespace tb {

using WritePtr = std::shared_ptr<qz::WriteTxn>;
using ReadPtr = std::shared_ptr<qz::ReadTxn>;

class AxiMaster {
 public:
  AxiMaster(qz::RefModel& ref, std::mt19937_64& rng);

  // Percentages of cycles where a channel idles or a ready is low
  int aw_gap = 20;
  int w_gap = 20;
  int ar_gap = 20;
  int bready_low = 25;
  int rready_low = 25;

  // Queue host transactions
  WritePtr write(int id, uint64_t addr, int len, int size, qz::Burst burst,
                 const std::vector<std::vector<uint8_t>>& data, const std::vector<uint64_t>& strb, bool lock = false);
  WritePtr write_bytes(int id, uint64_t addr, const std::vector<uint8_t>& bytes);
  WritePtr write_line(int id, uint64_t line, const qz::LineData& data);
  WritePtr fence(int id, int len = 0, uint64_t addr = 0);
  ReadPtr read(int id, uint64_t addr, int len, int size, qz::Burst burst, bool lock = false);
  ReadPtr read_lines(int id, uint64_t line, int lines);

  // One clock: drive before the edge, sample the handshakes at the edge
  void drive(AxiPins& pins);
  void sample(const AxiPins& pins, uint64_t cycle);
  void clear();

  bool idle() const;
  size_t writes_outstanding() const { return aw_queue_.size() + b_pending_.size(); }
  size_t reads_outstanding() const;
  size_t queued_aw() const { return aw_queue_.size(); }
  size_t queued_ar() const { return ar_queue_.size(); }
  size_t writes_unacked() const { return b_pending_.size(); }

  // Statistics
  uint64_t writes_done = 0;
  uint64_t reads_done = 0;
  uint64_t r_beats = 0;
  uint64_t b_count = 0;
  uint64_t decerr_seen = 0;
  uint64_t poison_seen = 0;
  uint64_t ready_stall_cycles = 0;
  uint64_t poison_excused = 0;

  std::function<void(const std::string&)> on_error;

  // Accept poison where the reference model expects data, for a line whose
  // rank holds a fault that only a later device mark can correct
  std::function<bool(const qz::ReadTxn&, uint64_t line)> poison_allowed;
  std::function<void(const ReadPtr&)> on_read_done;
  std::function<void(const WritePtr&)> on_write_done;

  int data_bytes() const { return data_bytes_; }

 private:
  bool chance(int percent);
  void error(const std::string& text);

  qz::RefModel& ref_;
  std::mt19937_64& rng_;
  int data_bytes_;
  uint64_t serial_ = 0;

  std::deque<WritePtr> aw_queue_;
  std::deque<WritePtr> w_queue_;
  std::deque<WritePtr> b_pending_;
  std::deque<ReadPtr> ar_queue_;
  std::map<int, std::deque<ReadPtr>> r_pending_;

  bool aw_on_ = false;
  bool w_on_ = false;
  bool ar_on_ = false;
  uint64_t aw_attr_ = 0;
  uint64_t ar_attr_ = 0;
  int w_beat_ = 0;

  // Held response state, for the stability checks
  bool b_held_ = false;
  int b_held_id_ = 0;
  int b_held_resp_ = 0;
  bool r_held_ = false;
  AxiPins r_held_pins_;
  ReadPtr r_line_owner_;
  int r_line_group_ = -1;

  // Line groups answered with excused poison; their later beats must be poison too
  std::map<const qz::ReadTxn*, std::vector<int>> excused_;
};

}  // namespace tb
