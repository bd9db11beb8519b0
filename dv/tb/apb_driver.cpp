// APB register driver

#include "apb_driver.h"

#include <cstdio>

namespace tb {

void ApbDriver::drive(ApbPins& pins) const {
  pins.psel = state_ == State::Setup || state_ == State::Access;
  pins.penable = state_ == State::Access;
  pins.pwrite = write_;
  pins.paddr = addr_;
  pins.pwdata = wdata_;
}

void ApbDriver::sample(const ApbPins& pins) {
  if (state_ == State::Setup) {
    state_ = State::Access;
    return;
  }
  if (state_ == State::Access && pins.pready) {
    rdata_ = pins.prdata;
    slverr_ = pins.pslverr;
    state_ = State::Done;
  }
}

bool ApbDriver::access(uint32_t addr, bool write, uint32_t data, uint32_t& rdata, bool& slverr) {
  addr_ = addr;
  write_ = write;
  wdata_ = data;
  state_ = State::Setup;
  for (int wait = 0; wait < timeout && state_ != State::Done; ++wait) tick_();
  if (state_ != State::Done) {
    char text[96];
    std::snprintf(text, sizeof text, "APB %s 0x%03x got no PREADY in %d cycles", write ? "write" : "read", addr,
                  timeout);
    state_ = State::Idle;
    if (on_error) on_error(text);
    return false;
  }
  state_ = State::Idle;
  rdata = rdata_;
  slverr = slverr_;
  return true;
}

uint32_t ApbDriver::read(uint32_t addr, bool* slverr) {
  uint32_t rdata = 0;
  bool error = false;
  access(addr, false, 0, rdata, error);
  if (slverr) {
    *slverr = error;
  } else if (error && on_error) {
    char text[64];
    std::snprintf(text, sizeof text, "APB read 0x%03x got PSLVERR", addr);
    on_error(text);
  }
  return rdata;
}

void ApbDriver::write(uint32_t addr, uint32_t data, bool* slverr) {
  uint32_t rdata = 0;
  bool error = false;
  access(addr, true, data, rdata, error);
  if (slverr) {
    *slverr = error;
  } else if (error && on_error) {
    char text[80];
    std::snprintf(text, sizeof text, "APB write 0x%03x = 0x%08x got PSLVERR", addr, data);
    on_error(text);
  }
}

}  // namespace tb
