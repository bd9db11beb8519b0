// Testbench pin bundles

#pragma once

#include <array>
#include <cstdint>

#include "ddr5_model.h"

namespace tb {

constexpr int kMaxSubch = 2;

struct AxiPins {
  // Write address
  bool awvalid = false;
  bool awready = false;
  int awid = 0;
  uint64_t awaddr = 0;
  int awlen = 0;
  int awsize = 0;
  int awburst = 0;
  bool awlock = false;
  int awcache = 0;
  int awprot = 0;
  int awqos = 0;
  bool awuser = false;

  // Write data
  bool wvalid = false;
  bool wready = false;
  std::array<uint8_t, 64> wdata{};
  uint64_t wstrb = 0;
  bool wlast = false;

  // Write response
  bool bvalid = false;
  bool bready = false;
  int bid = 0;
  int bresp = 0;

  // Read address
  bool arvalid = false;
  bool arready = false;
  int arid = 0;
  uint64_t araddr = 0;
  int arlen = 0;
  int arsize = 0;
  int arburst = 0;
  bool arlock = false;
  int arcache = 0;
  int arprot = 0;
  int arqos = 0;

  // Read data
  bool rvalid = false;
  bool rready = false;
  int rid = 0;
  std::array<uint8_t, 64> rdata{};
  int rresp = 0;
  bool rlast = false;
  int ruser = 0;
};

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
};

struct PhyPins {
  std::array<qz::PhyOut, kMaxSubch> out;
  std::array<qz::PhyIn, kMaxSubch> in;
  bool init_done = true;
};

struct MiscPins {
  bool rst_n = false;
  bool irq = false;
  bool adr_req = false;
  bool adr_done = false;
};

}  // namespace tb
