// Top-level testbench

#include "tb.h"

#include <cstdio>
#include <type_traits>

#include "Vqz_dmc.h"
#include "verilated.h"

#ifndef TB_NUM_SUBCH
#error "TB_NUM_SUBCH must be set by the build"
#endif

namespace tb {

namespace {

// Bit access that works on plain integers and on wide words alike

template <class T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  if constexpr (std::is_integral_v<T>) {
    return lsb >= 64 ? 0 : (static_cast<uint64_t>(signal) >> lsb) & mask;
  } else {
    const int first = lsb / 32;
    const int last = (lsb + width - 1) / 32;
    unsigned __int128 gathered = 0;
    for (int word = last; word >= first; --word) gathered = (gathered << 32) | static_cast<uint32_t>(signal[word]);
    return static_cast<uint64_t>(gathered >> (lsb % 32)) & mask;
  }
}

template <class T>
void set_bits(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  value &= mask;
  if constexpr (std::is_integral_v<T>) {
    using U = std::make_unsigned_t<T>;
    const U field = static_cast<U>(mask << lsb);
    signal = static_cast<T>((static_cast<U>(signal) & ~field) | static_cast<U>(value << lsb));
  } else {
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int word = position / 32;
      const int shift = position % 32;
      const int take = std::min(32 - shift, width - bit);
      const uint32_t field = static_cast<uint32_t>(((1ull << take) - 1) << shift);
      const uint32_t part = static_cast<uint32_t>(((value >> bit) & ((1ull << take) - 1)) << shift);
      signal[word] = (signal[word] & ~field) | part;
      bit += take;
    }
  }
}

}  // namespace

// Verilated model and its pin copies
class Dut {
 public:
  explicit Dut(const Options& options) {
    context.debug(0);
    context.randReset(2);
    std::vector<std::string> args = options.sim_args;
    args.insert(args.begin(), "tb");
    char seed[64];
    std::snprintf(seed, sizeof seed, "+verilator+seed+%llu", static_cast<unsigned long long>(options.seed % 1000000007ull + 1));
    args.push_back(seed);
    args.push_back("+verilator+rand+reset+2");
    std::vector<const char*> argv;
    for (const auto& arg : args) argv.push_back(arg.c_str());
    context.commandArgs(static_cast<int>(argv.size()), argv.data());
    top = std::make_unique<Vqz_dmc>(&context, "top");
  }

  ~Dut() {
    top->final();
#if defined(VM_COVERAGE) && VM_COVERAGE
    // Write the counts of a coverage build, to the file that the run names
    context.coveragep()->write(context.coverageFilename());
#endif
  }

  void host_inputs(const AxiPins& axi, const ApbPins& apb, const MiscPins& misc, bool init_done, int data_bytes) {
    Vqz_dmc& t = *top;
    t.i_rst_n = misc.rst_n;
    t.i_adr_req = misc.adr_req;
    t.i_phy_init_done = init_done;

    t.i_axi_awvalid = axi.awvalid;
    t.i_axi_awid = axi.awid;
    t.i_axi_awaddr = axi.awaddr;
    t.i_axi_awlen = axi.awlen;
    t.i_axi_awsize = axi.awsize;
    t.i_axi_awburst = axi.awburst;
    t.i_axi_awlock = axi.awlock;
    t.i_axi_awcache = axi.awcache;
    t.i_axi_awprot = axi.awprot;
    t.i_axi_awqos = axi.awqos;
    t.i_axi_awuser = axi.awuser;

    t.i_axi_wvalid = axi.wvalid;
    for (int lane = 0; lane < data_bytes; ++lane) set_bits(t.i_axi_wdata, 8 * lane, 8, axi.wdata[lane]);
    set_bits(t.i_axi_wstrb, 0, data_bytes, axi.wstrb);
    t.i_axi_wlast = axi.wlast;
    t.i_axi_bready = axi.bready;

    t.i_axi_arvalid = axi.arvalid;
    t.i_axi_arid = axi.arid;
    t.i_axi_araddr = axi.araddr;
    t.i_axi_arlen = axi.arlen;
    t.i_axi_arsize = axi.arsize;
    t.i_axi_arburst = axi.arburst;
    t.i_axi_arlock = axi.arlock;
    t.i_axi_arcache = axi.arcache;
    t.i_axi_arprot = axi.arprot;
    t.i_axi_arqos = axi.arqos;
    t.i_axi_rready = axi.rready;

    t.i_apb_psel = apb.psel;
    t.i_apb_penable = apb.penable;
    t.i_apb_pwrite = apb.pwrite;
    t.i_apb_paddr = apb.paddr;
    t.i_apb_pwdata = apb.pwdata;
  }

  void phy_outputs(PhyPins& phy, int subchannels) {
    Vqz_dmc& t = *top;
    for (int s = 0; s < subchannels; ++s) {
      qz::PhyOut& out = phy.out[s];
      out.row_valid = get_bits(t.o_phy_row_valid, s, 1);
      out.row_cmd = static_cast<uint8_t>(get_bits(t.o_phy_row_cmd, 4 * s, 4));
      out.row_rank = static_cast<uint8_t>(get_bits(t.o_phy_row_rank, s, 1));
      out.row_bg = static_cast<uint8_t>(get_bits(t.o_phy_row_bg, 3 * s, 3));
      out.row_bank = static_cast<uint8_t>(get_bits(t.o_phy_row_bank, 2 * s, 2));
      out.row_row = static_cast<uint16_t>(get_bits(t.o_phy_row_row, 16 * s, 16));
      out.col_valid = get_bits(t.o_phy_col_valid, s, 1);
      out.col_wr = get_bits(t.o_phy_col_wr, s, 1);
      out.col_ap = get_bits(t.o_phy_col_ap, s, 1);
      out.col_rank = static_cast<uint8_t>(get_bits(t.o_phy_col_rank, s, 1));
      out.col_bg = static_cast<uint8_t>(get_bits(t.o_phy_col_bg, 3 * s, 3));
      out.col_bank = static_cast<uint8_t>(get_bits(t.o_phy_col_bank, 2 * s, 2));
      out.col_col = static_cast<uint8_t>(get_bits(t.o_phy_col_col, 6 * s, 6));
      out.wrdata_valid = get_bits(t.o_phy_wrdata_valid, s, 1);
      for (int j = 0; j < 8; ++j) out.wrdata.set_beat(j, get_bits(t.o_phy_wrdata, 320 * s + 40 * j, 40));
    }
  }

  void phy_inputs(const PhyPins& phy, int subchannels) {
    Vqz_dmc& t = *top;
    for (int s = 0; s < subchannels; ++s) {
      set_bits(t.i_phy_rddata_valid, s, 1, phy.in[s].rddata_valid);
      for (int j = 0; j < 8; ++j) set_bits(t.i_phy_rddata, 320 * s + 40 * j, 40, phy.in[s].rddata.beat(j));
    }
  }

  void host_outputs(AxiPins& axi, ApbPins& apb, MiscPins& misc, int data_bytes) {
    Vqz_dmc& t = *top;
    axi.awready = t.o_axi_awready;
    axi.wready = t.o_axi_wready;
    axi.bvalid = t.o_axi_bvalid;
    axi.bid = t.o_axi_bid;
    axi.bresp = t.o_axi_bresp;
    axi.arready = t.o_axi_arready;
    axi.rvalid = t.o_axi_rvalid;
    axi.rid = t.o_axi_rid;
    for (int lane = 0; lane < data_bytes; ++lane) axi.rdata[lane] = static_cast<uint8_t>(get_bits(t.o_axi_rdata, 8 * lane, 8));
    axi.rresp = t.o_axi_rresp;
    axi.rlast = t.o_axi_rlast;
    axi.ruser = t.o_axi_ruser & 1;
    apb.pready = t.o_apb_pready;
    apb.pslverr = t.o_apb_pslverr;
    apb.prdata = t.o_apb_prdata;
    misc.irq = t.o_irq;
    misc.adr_done = t.o_adr_done;
  }

  void eval(bool clock) {
    top->i_clk = clock;
    top->eval();
  }

  VerilatedContext context;
  std::unique_ptr<Vqz_dmc> top;
};

// Construction

Tb::Tb(const Options& opts)
    : options(opts),
      build(qz::Build{TB_NUM_SUBCH, TB_NUM_RANKS, TB_DATA_BYTES, 6}),
      rng(opts.seed),
      ref(build),
      axi(ref, rng),
      apb([this] { tick(); }) {
  dut_ = std::make_unique<Dut>(options);
  axi.on_error = [this](const std::string& text) { error("%s", text.c_str()); };
  apb.on_error = [this](const std::string& text) { error("%s", text.c_str()); };
  for (int s = 0; s < build.num_subch; ++s) {
    qz::Ddr5Config config;
    config.subchannel = s;
    config.num_ranks = build.num_ranks;
    config.read_latency = 8;
    config.read_jitter = 2;
    config.write_latency = static_cast<int>(reg::kTimingReset[reg::kWl]);
    config.postpone = 4;
    config.pullin = 4;
    config.rh_check = false;
    config.zero_fill = true;
    config.undefined_seed = opts.seed * 0x9E3779B97F4A7C15ull + 0x4C4F5354ull;
    config.print_violations = true;
    config.max_kept_violations = 100;
    ddr.push_back(std::make_unique<qz::Ddr5Model>(config));
  }
  misc.rst_n = false;
}

Tb::~Tb() = default;

// Clocking

void Tb::tick() {
  const int data_bytes = build.data_bytes;
  const bool in_reset = !misc.rst_n;
  if (in_reset) {
    axi_pins = AxiPins();
  } else {
    axi.drive(axi_pins);
  }
  apb.drive(apb_pins);

  // Settle the outputs of this cycle, then feed the device models
  dut_->host_inputs(axi_pins, apb_pins, misc, phy_pins.init_done, data_bytes);
  dut_->eval(false);
  dut_->phy_outputs(phy_pins, build.num_subch);
  const uint64_t violations_before = ddr_violations();
  // Keep reset-cycle outputs from the device models: a synchronous reset has not
  // cleared them before the first edge, and the reset rule below checks the rest
  for (int s = 0; s < build.num_subch; ++s) phy_pins.in[s] = ddr[s]->tick(in_reset ? qz::PhyOut() : phy_pins.out[s]);
  dut_->phy_inputs(phy_pins, build.num_subch);
  dut_->eval(false);
  dut_->host_outputs(axi_pins, apb_pins, misc, data_bytes);
  if (ddr_violations() != violations_before)
    error("device model flagged %llu violation(s)", static_cast<unsigned long long>(ddr_violations() - violations_before));

  // Reset and enable rules of the ports
  reset_cycles_ = in_reset ? reset_cycles_ + 1 : 0;
  if (reset_cycles_ >= 2) {
    bool any = axi_pins.awready || axi_pins.wready || axi_pins.arready || axi_pins.bvalid || axi_pins.rvalid ||
               apb_pins.pready || apb_pins.pslverr || misc.adr_done;
    for (int s = 0; s < build.num_subch; ++s)
      any = any || phy_pins.out[s].row_valid || phy_pins.out[s].col_valid || phy_pins.out[s].wrdata_valid;
    if (any && !reset_reported_) {
      reset_reported_ = true;
      error("an output that reset holds low is high in reset cycle %llu", static_cast<unsigned long long>(reset_cycles_));
    }
  }
  if (!in_reset && !enabled_ && (axi_pins.awready || axi_pins.wready || axi_pins.arready))
    error("an AXI ready is high before the controller was enabled");

  if (options.verbose) trace(in_reset);

  if (!in_reset) {
    axi.sample(axi_pins, cycle);
    const bool handshake = (axi_pins.awvalid && axi_pins.awready) || (axi_pins.wvalid && axi_pins.wready) ||
                           (axi_pins.bvalid && axi_pins.bready) || (axi_pins.arvalid && axi_pins.arready) ||
                           (axi_pins.rvalid && axi_pins.rready);
    if (handshake || axi.idle()) last_activity_ = cycle;
  } else {
    last_activity_ = cycle;
  }
  apb.sample(apb_pins);

  dut_->eval(true);
  ++cycle;
  watchdog();
  if (on_tick) on_tick();
}

// Print the port activity of this cycle
void Tb::trace(bool in_reset) const {
  if (cycle < options.trace_from || cycle > options.trace_to) return;
  const unsigned long long now = cycle;
  if (in_reset) return;
  const AxiPins& a = axi_pins;
  if (a.awvalid && a.awready)
    std::printf("trace %llu AW id %d addr 0x%llx len %d size %d burst %d lock %d user %d\n", now, a.awid,
                static_cast<unsigned long long>(a.awaddr), a.awlen, a.awsize, a.awburst, a.awlock, a.awuser);
  if (a.wvalid && a.wready)
    std::printf("trace %llu W strb 0x%llx last %d\n", now, static_cast<unsigned long long>(a.wstrb), a.wlast);
  if (a.bvalid) std::printf("trace %llu B%s id %d resp %d\n", now, a.bready ? "" : " (stalled)", a.bid, a.bresp);
  if (a.arvalid && a.arready)
    std::printf("trace %llu AR id %d addr 0x%llx len %d size %d burst %d lock %d\n", now, a.arid,
                static_cast<unsigned long long>(a.araddr), a.arlen, a.arsize, a.arburst, a.arlock);
  if (a.rvalid && a.rready) {
    std::string data;
    char byte[4];
    for (int lane = build.data_bytes - 1; lane >= 0; --lane) {
      std::snprintf(byte, sizeof byte, "%02x", a.rdata[lane]);
      data += byte;
    }
    std::printf("trace %llu R id %d resp %d last %d user %d data %s\n", now, a.rid, a.rresp, a.rlast, a.ruser,
                data.c_str());
  }
  if (apb_pins.psel && apb_pins.penable && apb_pins.pready)
    std::printf("trace %llu APB %s 0x%03x data 0x%08x%s\n", now, apb_pins.pwrite ? "write" : "read", apb_pins.paddr,
                apb_pins.pwrite ? apb_pins.pwdata : apb_pins.prdata, apb_pins.pslverr ? " PSLVERR" : "");
  static const char* const kRowNames[] = {"NOP", "ACT", "PRE", "PREsb", "PREab", "REFab", "REFsb", "SRE",
                                          "SRX", "PDE", "PDX", "?11", "?12", "?13", "?14", "?15"};
  for (int s = 0; s < build.num_subch; ++s) {
    const qz::PhyOut& out = phy_pins.out[s];
    if (out.row_valid)
      std::printf("trace %llu phy%d %s rank %d bg %d bank %d row 0x%x\n", now, s, kRowNames[out.row_cmd & 15],
                  out.row_rank, out.row_bg, out.row_bank, out.row_row);
    if (out.col_valid)
      std::printf("trace %llu phy%d %s%s rank %d bg %d bank %d col %d\n", now, s, out.col_wr ? "WR" : "RD",
                  out.col_ap ? "A" : "", out.col_rank, out.col_bg, out.col_bank, out.col_col);
    if (out.wrdata_valid) std::printf("trace %llu phy%d wrdata beat0 0x%010llx\n", now, s,
                                      static_cast<unsigned long long>(out.wrdata.beat(0)));
    if (phy_pins.in[s].rddata_valid)
      std::printf("trace %llu phy%d rddata beat0 0x%010llx\n", now, s,
                  static_cast<unsigned long long>(phy_pins.in[s].rddata.beat(0)));
  }
}

void Tb::watchdog() {
  if (hung_) return;
  if (cycle >= options.max_cycles) {
    hung_ = true;
    error("watchdog: cycle limit %llu reached", static_cast<unsigned long long>(options.max_cycles));
  } else if (cycle - last_activity_ > options.hang_cycles) {
    hung_ = true;
    error("watchdog: no AXI handshake for %llu cycles with %zu writes and %zu reads outstanding",
          static_cast<unsigned long long>(options.hang_cycles), axi.writes_outstanding(), axi.reads_outstanding());
  }
}

void Tb::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stop_requested(); ++i) tick();
}

bool Tb::wait_for(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = cycle;
  while (!done()) {
    if (stop_requested()) return false;
    if (cycle - start >= limit) {
      error("timeout after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
      return false;
    }
    tick();
  }
  return true;
}

bool Tb::drain(uint64_t limit) { return wait_for([this] { return axi.idle(); }, limit, "outstanding AXI traffic"); }

bool Tb::wait_idle_status(uint64_t limit) {
  const uint64_t start = cycle;
  while (!stop_requested()) {
    if ((reg_read(reg::kStatus) & reg::kStatusIdle) && axi.idle()) {
      ref.settled();
      return true;
    }
    if (cycle - start > limit) {
      error("STATUS.IDLE not set within %llu cycles", static_cast<unsigned long long>(limit));
      return false;
    }
    run(16);
  }
  return false;
}

// Reset and start-up

void Tb::reset(int cycles, bool keep_scheduled_reads) {
  misc.rst_n = false;
  enabled_ = false;
  axi.clear();
  apb.clear();
  for (auto& model : ddr) model->controller_reset(keep_scheduled_reads);
  ref.after_reset();

  // Mark the lines of WRs whose data the reset cut off
  size_t lost = 0;
  for (int s = 0; s < build.num_subch; ++s)
    for (const qz::Ddr5Loc& loc : ddr[s]->lost_writes()) {
      const qz::DramAddr dram{s, loc.rank, loc.bg, loc.bank, loc.row, loc.col};
      ref.line_undefined(qz::line_of(build, dram, ref.bg_hash()));
      ++lost;
    }
  if (lost) progress("reset: %zu WRs without their data, their lines are undefined", lost);
  for (int i = 0; i < cycles; ++i) tick();
  misc.rst_n = true;
}

void Tb::program_timing() {
  for (int i = 0; i < reg::kTimingCount; ++i) reg_write(reg::kTimingBase + 4 * i, reg::kTimingReset[i]);
  reg_write(reg::kRefi, reg::kRefiReset);
}

void Tb::enable(bool resume, uint32_t awake_ranks) {
  reg_write(reg::kCtrl, reg::kCtrlEnable | (resume ? reg::kCtrlResume : 0) |
                            ((awake_ranks << 4) & QZ_DMC_CTRL_AWAKE_RANKS_MASK));
  enabled_ = true;
  for (auto& model : ddr) model->start_refresh_clock();
}

void Tb::disable() { reg_write(reg::kCtrl, 0); }

bool Tb::start(const StartConfig& config) {
  if (!misc.rst_n) reset();
  const uint32_t id = reg_read(reg::kId);
  check(id == reg::kIdReset, "ID reads 0x%08x, expected 0x515A0001", id);
  const uint32_t build_word = reg_read(reg::kBuild);
  const uint32_t want = static_cast<uint32_t>(build.num_subch) | (build.num_ranks << 4) | (build.data_bytes << 8) |
                        (6u << 16);
  check(build_word == want, "BUILD reads 0x%08x, expected 0x%08x", build_word, want);

  program_timing();
  uint32_t ref_word = reg::kRefReset | (config.same_bank_refresh ? reg::kRefSameBank : 0);
  reg_write(reg::kRef, ref_word);
  reg_write(reg::kMap, config.bg_hash ? 1 : 0);
  ref.set_bg_hash(config.bg_hash);
  if (config.capacity_mib) {
    reg_write(reg::kCapacity, config.capacity_mib);
    ref.set_capacity_mib(config.capacity_mib);
  } else {
    ref.set_capacity_mib(build.max_capacity_mib());
  }
  reg_write(reg::kPersistBase, config.persist_base);
  reg_write(reg::kPersistLimit, config.persist_limit);
  ref.set_persist_window(config.persist_base, config.persist_limit);
  if (config.pd_idle) reg_write(reg::kPdIdle, config.pd_idle);
  if (config.scrub_interval) reg_write(reg::kScrubInterval, config.scrub_interval);
  if (config.rh_threshold != reg::kRhThresholdReset) reg_write(reg::kRhThreshold, config.rh_threshold);

  enable(config.resume);
  if (!config.wait_running) return true;
  const uint64_t started = cycle;
  while (!(reg_read(reg::kStatus) & reg::kStatusRunning)) {
    if (stop_requested()) return false;
    if (cycle - started > 4000) {
      error("STATUS.RUNNING not set within 4000 cycles of enable");
      return false;
    }
  }
  progress("controller running at cycle %llu", static_cast<unsigned long long>(cycle));
  return true;
}

void Tb::set_device_mark(int subch, int rank, int device) {
  uint32_t value = reg_read(reg::kDevMark);
  const int shift = 8 * (2 * subch + rank);
  value &= ~(0xffu << shift);
  if (device >= 0) value |= (8u | static_cast<uint32_t>(device)) << shift;
  reg_write(reg::kDevMark, value);
  ref.set_device_mark(subch, rank, device);
}

// Faults

qz::Ddr5Loc Tb::loc_of(uint64_t line) const {
  const qz::DramAddr dram = qz::map_line(build, line, ref.bg_hash());
  qz::Ddr5Loc loc;
  loc.rank = dram.rank;
  loc.bg = dram.bg;
  loc.bank = dram.bank;
  loc.row = dram.row;
  loc.col = dram.col;
  return loc;
}

int Tb::subch_of(uint64_t line) const { return qz::map_line(build, line, ref.bg_hash()).subch; }

void Tb::stuck_cell(uint64_t line, int device, int beat, uint8_t mask, bool value) {
  const qz::Ddr5Loc loc = loc_of(line);
  ddr[subch_of(line)]->inject_stuck_cell(loc.rank, device, loc, beat, mask, value);
  if (!mirror_faults) return;
  qz::Fault fault;
  fault.kind = qz::Fault::Kind::Stuck;
  fault.line = line;
  fault.beat_mask = static_cast<uint16_t>(1u << beat);
  fault.bit_mask = static_cast<uint64_t>(mask) << (8 * device);
  fault.value = value ? fault.bit_mask : 0;
  ref.add_fault(fault);
}

void Tb::stuck_lane(int subch, int rank, int device, int dq, bool value) {
  ddr[subch]->inject_stuck_lane(rank, device, dq, value);
  if (!mirror_faults) return;
  qz::Fault fault;
  fault.kind = qz::Fault::Kind::Stuck;
  fault.whole_rank = true;
  fault.subch = subch;
  fault.rank = rank;
  fault.bit_mask = 1ull << (8 * device + dq);
  fault.value = value ? fault.bit_mask : 0;
  ref.add_fault(fault);
}

void Tb::dead_device(int subch, int rank, int device, qz::DeadMode mode) {
  ddr[subch]->inject_dead_device(rank, device, mode);
  if (!mirror_faults) return;
  qz::Fault fault;
  fault.kind = qz::Fault::Kind::Stuck;
  fault.whole_rank = true;
  fault.subch = subch;
  fault.rank = rank;
  fault.bit_mask = 0xffull << (8 * device);
  // Random bytes are modelled as a fixed pattern; only erasure decoding makes them predictable
  fault.value = mode == qz::DeadMode::kOnes ? fault.bit_mask : mode == qz::DeadMode::kZeros ? 0 : 0x5aull << (8 * device);
  ref.add_fault(fault);
}

void Tb::transient(uint64_t line, int device, int beat, uint8_t mask) {
  const qz::Ddr5Loc loc = loc_of(line);
  ddr[subch_of(line)]->inject_transient(loc.rank, device, &loc, beat, mask);
  if (!mirror_faults) return;
  qz::Fault fault;
  fault.kind = qz::Fault::Kind::Transient;
  fault.line = line;
  fault.beat_mask = static_cast<uint16_t>(1u << beat);
  fault.bit_mask = static_cast<uint64_t>(mask) << (8 * device);
  ref.add_fault(fault);
}

void Tb::flip_stored(uint64_t line, int device, int beat, uint8_t mask) {
  const qz::Ddr5Loc loc = loc_of(line);
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  ddr[subch_of(line)]->read_raw(loc, beats);
  beats[beat] ^= static_cast<uint64_t>(mask) << (8 * device);
  ddr[subch_of(line)]->write_raw(loc, beats);
  if (!mirror_faults) return;
  qz::Fault fault;
  fault.kind = qz::Fault::Kind::Flip;
  fault.line = line;
  fault.beat_mask = static_cast<uint16_t>(1u << beat);
  fault.bit_mask = static_cast<uint64_t>(mask) << (8 * device);
  ref.add_fault(fault);
}

void Tb::clear_faults() {
  for (auto& model : ddr) model->clear_faults();
  ref.clear_faults();
}

uint8_t Tb::alias_error(int device, int target_bit) const {
  const qz::Ecc& ecc = ref.ecc();
  for (int error = 1; error < 256; ++error)
    if (ecc.syndrome(static_cast<uint64_t>(error) << (8 * device)) == ecc.column(target_bit))
      return static_cast<uint8_t>(error);
  return 0;
}

// Log

size_t Tb::collect_log() {
  size_t popped = 0;
  for (int guard = 0; guard < 64 && !stop_requested(); ++guard) {
    const uint32_t status = reg_read(reg::kLogStatus);
    const uint32_t lost = (status & reg::kLogLostMask) >> reg::kLogLostShift;
    if (lost != log_lost_) {
      progress("log lost %u records", lost);
      log_lost_ = lost;
    }
    if ((status & reg::kLogCountMask) == 0) break;
    const uint32_t word0 = reg_read(reg::kLogData0);
    const uint32_t word1 = reg_read(reg::kLogData1);
    reg_write(reg::kLogPop, 1);
    LogRecord record;
    record.cycle = cycle;
    record.type = word0 & 15;
    record.subch = (word0 >> 4) & 1;
    record.rank = (word0 >> 5) & 1;
    record.device = (word0 >> 6) & 7;
    record.beat = (word0 >> 9) & 15;
    record.syndrome = (word0 >> 13) & 255;
    record.result = (word0 >> 21) & 7;
    record.row = word1 & 0xffff;
    record.bg = (word1 >> 16) & 7;
    record.bank = (word1 >> 19) & 3;
    record.col = (word1 >> 21) & 63;
    if (options.verbose)
      progress("log type %d subch %d rank %d device %d beat %d syndrome 0x%02x result %d row 0x%x bg %d bank %d col %d",
               record.type, record.subch, record.rank, record.device, record.beat, record.syndrome, record.result,
               record.row, record.bg, record.bank, record.col);
    log_records.push_back(record);
    ++popped;

    // Tell the reference model that the isolation's write-back replaced the line
    if (record.type == reg::kLogIsoResult) {
      const qz::DramAddr dram{record.subch, record.rank, record.bg, record.bank, record.row, record.col};
      ref.isolation_ended(qz::line_of(build, dram, ref.bg_hash()), record.result);
    }
  }
  return popped;
}

size_t Tb::count_records(int type, int subch) const {
  size_t count = 0;
  for (const LogRecord& record : log_records)
    if (record.type == type && (subch < 0 || record.subch == subch)) ++count;
  return count;
}

int Tb::mark_in(uint32_t dev_mark, int subch, int rank) {
  const uint32_t byte = (dev_mark >> (8 * (2 * subch + rank))) & 0xff;
  return (byte & 8) ? static_cast<int>(byte & 7) : -1;
}

bool Tb::line_stored(uint64_t line, uint32_t dev_mark, std::string* why) {
  const qz::LineOutcome want = ref.expect_line(line);
  if (want.decerr) return true;
  const qz::DramAddr dram = qz::map_line(build, line, ref.bg_hash());
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  ddr[dram.subch]->read_raw(loc_of(line), beats);
  std::array<uint64_t, qz::kBeatsPerLine> raw;
  for (int k = 0; k < qz::kBeatsPerLine; ++k) raw[k] = beats[k];
  qz::LineData data;
  const qz::Ecc::Verdict verdict = ref.ecc().decode_line(raw, mark_in(dev_mark, dram.subch, dram.rank), data);
  const bool poison = verdict == qz::Ecc::Verdict::Uncorrectable || data == qz::Ecc::poison_signature();
  char text[256];
  if (poison != want.poison && !(poison && want.undefined)) {
    std::snprintf(text, sizeof text, "line 0x%llx is stored %s, expected %s", static_cast<unsigned long long>(line),
                  poison ? "poisoned" : "clean", want.poison ? "poison" : "data");
    if (why) *why = text;
    return false;
  }
  if (poison) return true;
  for (int i = 0; i < qz::kLineBytes; ++i)
    if (((want.known >> i) & 1) && data[i] != want.data[i]) {
      std::snprintf(text, sizeof text, "line 0x%llx byte %d is stored as 0x%02x, expected 0x%02x",
                    static_cast<unsigned long long>(line), i, data[i], want.data[i]);
      if (why) *why = text;
      return false;
    }
  return true;
}

// Results

void Tb::error(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  ++errors_;
  if (errors_ <= 20) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text);
  std::fflush(stdout);
}

void Tb::progress(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[%8llu] %s\n", static_cast<unsigned long long>(cycle), text);
  std::fflush(stdout);
}

void Tb::check(bool condition, const char* format, ...) {
  if (condition) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  error("%s", text);
}

uint64_t Tb::ddr_violations() const {
  uint64_t count = 0;
  for (const auto& model : ddr) count += model->violation_count();
  return count;
}

uint64_t Tb::bus_busy(int subch) const { return ddr[subch]->stats().bus_busy_cycles(); }

void Tb::print_timing_set() const {
  std::printf("timing set (controller cycles):");
  for (int i = 0; i < reg::kTimingCount; ++i) std::printf(" %s=%u", reg::kTimingName[i], reg::kTimingReset[i]);
  std::printf(" T_REFI=%u\n", reg::kRefiReset);
}

// Random helpers

qz::LineData random_line(std::mt19937_64& rng) {
  qz::LineData data;
  for (auto& byte : data) byte = static_cast<uint8_t>(rng());
  return data;
}

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

}  // namespace tb
