// APB register driver

#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "pins.h"

namespace tb {

class ApbDriver {
 public:
  explicit ApbDriver(std::function<void()> tick) : tick_(std::move(tick)) {}

  // Blocking accesses; each takes a setup and an access cycle
  uint32_t read(uint32_t addr, bool* slverr = nullptr);
  void write(uint32_t addr, uint32_t data, bool* slverr = nullptr);

  void drive(ApbPins& pins) const;
  void sample(const ApbPins& pins);
  void clear() { state_ = State::Idle; }

  std::function<void(const std::string&)> on_error;
  int timeout = 64;

 private:
  enum class State { Idle, Setup, Access, Done };
  bool access(uint32_t addr, bool write, uint32_t data, uint32_t& rdata, bool& slverr);

  std::function<void()> tick_;
  State state_ = State::Idle;
  uint32_t addr_ = 0;
  uint32_t wdata_ = 0;
  bool write_ = false;
  uint32_t rdata_ = 0;
  bool slverr_ = false;
};

}  // namespace tb
