#include "harness.h"

#include <cstdio>
#include <cstring>
#include <map>
#include <set>

#include "Vsbm_top.h"
#include "cover.h"
#include "regs.h"
#include "signal.h"
#include "verilated.h"
#ifdef SBM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace sbm {

// TEST REGISTRY

namespace {
std::map<std::string, TestFactory>& registry() {
  static std::map<std::string, TestFactory> tests;
  return tests;
}

std::set<std::string>& duplicates() {
  static std::set<std::string> names;
  return names;
}

constexpr unsigned kIdWidth = 6;
constexpr unsigned kLenWidth = 8;

}  // namespace

bool TestRegistry::add(const std::string& name, TestFactory factory) {
  if (!registry().emplace(name, std::move(factory)).second) duplicates().insert(name);
  return true;
}

// A name registered twice runs neither test, so the clash cannot go unnoticed
std::unique_ptr<Test> TestRegistry::create(const std::string& name) {
  if (duplicates().count(name)) {
    fprintf(stderr, "test '%s' is registered more than once\n", name.c_str());
    return nullptr;
  }
  auto found = registry().find(name);
  return found == registry().end() ? nullptr : found->second();
}

std::vector<std::string> TestRegistry::names() {
  std::vector<std::string> names;
  for (const auto& entry : registry()) names.push_back(entry.first);
  return names;
}

void Test::start(Harness& h) { h.init(); }

// CONSTRUCTION

Harness::Harness(uint64_t seed, const std::string& test_name, int argc, char** argv)
    : seed_(seed), test_name_(test_name), rng_(seed * 0x9e3779b97f4a7c15ull + 1) {
  for (int index = 1; index < argc; index++) args_.emplace_back(argv[index]);
  timing_ = Timing::defaults();
  refresh_ = RefreshConfig::defaults();
  init_table_ = default_init_table();

  // Random initial state of every flop and memory, seeded per run
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(seed % 0x7fffffff) + 1);
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);   // an assertion ends the test through the harness, with a verdict
  top_ = std::make_unique<Vsbm_top>(context_.get(), "top");

#ifdef SBM_TRACE
  if (has_plusarg("trace")) {
    context_->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    top_->trace(trace_, 99);
    std::string file = plusarg("trace");
    if (file.empty()) file = "build/" + test_name + ".vcd";
    trace_->open(file.c_str());
    std::string start = plusarg("trace_start");
    std::string stop = plusarg("trace_stop");
    trace_start_ = start.empty() ? 0 : std::stoull(start);
    trace_stop_ = stop.empty() ? ~uint64_t(0) : std::stoull(stop);
  }
#endif

  for (int port = 0; port < kNumPorts; port++) masters_.push_back(std::make_unique<AxiMaster>(*this, port));
  apb_ = std::make_unique<ApbMaster>();
  dram_ = std::make_unique<DramModel>(seed);
  tracker_ = std::make_unique<RowHammerTracker>();
  tracker_->set_reporter([this](uint64_t cycle, const std::string& text) { error("RH: %s", text.c_str()); },
                         [this](uint64_t cycle, const std::string& text) { note("RH: %s", text.c_str()); });
  configure_models();
  if (has_plusarg("phy_delay")) dram_->set_read_delay(std::stoi(plusarg("phy_delay")));
  dram_->set_reporter([this](const std::string& text) { error("%s", text.c_str()); });
  bool command_log = has_plusarg("dfi_log");
  dram_->set_command_hook([this, command_log](const DramCommand& command) {
    if (command_log) {
      printf("DFI cycle %llu CK %llu PC%d %s bank %d row %d col %d%s\n", (unsigned long long)command.cycle,
             (unsigned long long)command.ck, command.pc, dram_op_name(command.op), command.bank, command.row,
             command.col, command.ap ? " ap" : "");
    }
    tracker_->command(command);
    for (Listener* listener : listeners_) listener->on_dram_cmd(command);
  });
  dram_->set_data_hook([this](uint64_t cycle, int pc, int bank, int row, int col, bool write,
                              const Block& data, uint32_t mask) {
    for (Listener* listener : listeners_) listener->on_dram_data(cycle, pc, bank, row, col, write, data, mask);
  });
  cover_ = std::make_unique<CoverMonitor>(*this);
  add_listener(cover_.get());

  // Power-on: every flop holds a random value until rst_n falls in the first reset
  budget_end_ = ~uint64_t(0);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
}

Harness::~Harness() {
#ifdef SBM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
  if (top_) top_->final();
}

// SUPPORT

bool Harness::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return double(rng_() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

std::string Harness::plusarg(const std::string& name) const {
  std::string prefix = "+" + name + "=";
  for (const auto& arg : args_) {
    if (arg.compare(0, prefix.size(), prefix) == 0) return arg.substr(prefix.size());
  }
  return "";
}

bool Harness::has_plusarg(const std::string& name) const {
  std::string plain = "+" + name;
  std::string prefix = plain + "=";
  for (const auto& arg : args_) {
    if (arg == plain || arg.compare(0, prefix.size(), prefix) == 0) return true;
  }
  return false;
}

void Harness::error(const char* format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  errors_++;
  if (errors_ <= error_limit_) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, buffer);
  if (errors_ == error_limit_) throw TestAbort{"error limit reached"};
}

void Harness::note(const char* format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  printf("NOTE cycle %llu: %s\n", (unsigned long long)cycle_, buffer);
}

bool Harness::irq() { return top_->irq; }

void Harness::configure_models() {
  dram_->configure(timing_, refresh_, init_table_);
  dram_->configure_row_hammer(rh_);
  tracker_->configure(rh_, timing_);
}

void Harness::set_budget(uint64_t cycles) { budget_end_ = cycle_ + cycles; }

bool Harness::write_cover(const std::string& path) const { return cover_->write(path); }

uint64_t Harness::cover_count(const std::string& name) const { return cover_->count(name); }

bool Harness::all_masters_idle() const {
  for (const auto& master : masters_) {
    if (!master->idle()) return false;
  }
  return true;
}

bool Harness::wait_until(const std::function<bool()>& condition, uint64_t max_cycles) {
  uint64_t end = cycle_ + max_cycles;
  while (!condition()) {
    if (cycle_ >= end) return false;
    step();
  }
  return true;
}

bool Harness::wait_idle(uint64_t max_cycles) {
  return wait_until([this] { return all_masters_idle() && !dram_->data_in_flight(); }, max_cycles);
}

bool Harness::wait_mitigations(uint64_t max_cycles) {
  return wait_until([this] { return tracker_->owed_count() == 0; }, max_cycles);
}

// INPUTS

void Harness::drive_reset_inputs() {
  Vsbm_top& top = *top_;
  // Random values are cut to the port width. The Verilated model reads whole input words, and a
  // stray bit above the width (axi_arvalid bit 7, say) reads as a valid on a port that does not exist.
  auto random_bits = [this](int width) {
    uint32_t value = uint32_t(rng_());
    return width >= 32 ? value : value & ((uint32_t(1) << width) - 1);
  };
  auto random32 = [&random_bits] { return random_bits(32); };
  top.init_auto_start = rng_() & 1;
  top.ecc_enable = ecc_enable_;
  top.axi_awvalid = random_bits(kNumPorts);
  top.axi_wvalid = random_bits(kNumPorts);
  top.axi_arvalid = random_bits(kNumPorts);
  top.axi_bready = random_bits(kNumPorts);
  top.axi_rready = random_bits(kNumPorts);
  top.axi_awid = random_bits(kNumPorts * 6);
  top.axi_arid = random_bits(kNumPorts * 6);
  top.axi_awlen = random_bits(kNumPorts * 8);
  top.axi_arlen = random_bits(kNumPorts * 8);
  top.axi_awsize = random_bits(kNumPorts * 3);
  top.axi_arsize = random_bits(kNumPorts * 3);
  top.axi_awburst = random_bits(kNumPorts * 2);
  top.axi_arburst = random_bits(kNumPorts * 2);
  top.axi_awlock = random_bits(kNumPorts);
  top.axi_arlock = random_bits(kNumPorts);
  top.axi_awqos = random_bits(kNumPorts * 4);
  top.axi_arqos = random_bits(kNumPorts * 4);
  top.axi_wlast = random_bits(kNumPorts);
  for (int word = 0; word < 4; word++) {
    top.axi_awaddr[word] = random32();
    top.axi_araddr[word] = random32();
    top.axi_wstrb[word] = random32();
  }
  for (int word = 0; word < 32; word++) {
    top.axi_wdata[word] = random32();
    top.dfi_rddata[word] = random32();
  }
  for (int word = 0; word < 4; word++) top.dfi_rddata_ecc[word] = random32();
  top.port_urgent = random_bits(kNumPorts);
  top.apb_psel = rng_() & 1;
  top.apb_penable = rng_() & 1;
  top.apb_pwrite = rng_() & 1;
  top.apb_paddr = random_bits(12);
  top.apb_pwdata = random32();
  top.apb_pstrb = random_bits(4);
  top.dfi_init_complete = rng_() & 1;
  top.dfi_rddata_valid = random_bits(kNumPc * 4);
}

void Harness::drive_inputs() {
  Vsbm_top& top = *top_;
  top.init_auto_start = init_auto_start_;
  top.ecc_enable = ecc_enable_;
  top.port_urgent = port_urgent_;
  if (!in_reset_ && init_auto_start_) init_started_ = true;

  for (int port = 0; port < kNumPorts; port++) {
    AxiPortIn in;
    if (!in_reset_) masters_[port]->drive(in);
    unsigned bit = unsigned(port);
    set_field(top.axi_awvalid, bit, 1, in.awvalid);
    set_field(top.axi_awid, bit * kIdWidth, kIdWidth, in.aw.id);
    set_field(top.axi_awaddr, bit * 32, 32, in.aw.addr);
    set_field(top.axi_awlen, bit * kLenWidth, kLenWidth, in.aw.len);
    set_field(top.axi_awsize, bit * 3, 3, in.aw.size);
    set_field(top.axi_awburst, bit * 2, 2, in.aw.burst);
    set_field(top.axi_awlock, bit, 1, in.aw.lock);
    set_field(top.axi_awqos, bit * 4, 4, in.aw.qos);
    set_field(top.axi_wvalid, bit, 1, in.wvalid);
    for (int byte = 0; byte < kBlockBytes; byte++) set_byte(top.axi_wdata, bit * 256 + byte * 8, in.wdata[byte]);
    set_field(top.axi_wstrb, bit * 32, 32, in.wstrb);
    set_field(top.axi_wlast, bit, 1, in.wlast);
    set_field(top.axi_bready, bit, 1, in.bready);
    set_field(top.axi_arvalid, bit, 1, in.arvalid);
    set_field(top.axi_arid, bit * kIdWidth, kIdWidth, in.ar.id);
    set_field(top.axi_araddr, bit * 32, 32, in.ar.addr);
    set_field(top.axi_arlen, bit * kLenWidth, kLenWidth, in.ar.len);
    set_field(top.axi_arsize, bit * 3, 3, in.ar.size);
    set_field(top.axi_arburst, bit * 2, 2, in.ar.burst);
    set_field(top.axi_arlock, bit, 1, in.ar.lock);
    set_field(top.axi_arqos, bit * 4, 4, in.ar.qos);
    set_field(top.axi_rready, bit, 1, in.rready);
  }

  ApbIn apb;
  if (!in_reset_) apb_->drive(apb);
  top.apb_psel = apb.psel;
  top.apb_penable = apb.penable;
  top.apb_pwrite = apb.pwrite;
  top.apb_paddr = apb.paddr & 0xfff;
  top.apb_pwdata = apb.pwdata;
  top.apb_pstrb = apb.pstrb;
}

// OUTPUTS

void Harness::check_reset_outputs() {
  Vsbm_top& top = *top_;
  auto expect_zero = [this](const char* name, uint64_t value) {
    if (value) error("in reset: %s = 0x%llx, expected 0", name, (unsigned long long)value);
  };
  expect_zero("axi_awready", top.axi_awready);
  expect_zero("axi_wready", top.axi_wready);
  expect_zero("axi_arready", top.axi_arready);
  expect_zero("axi_bvalid", top.axi_bvalid);
  expect_zero("axi_rvalid", top.axi_rvalid);
  expect_zero("apb_pready", top.apb_pready);
  expect_zero("dfi_reset_n", top.dfi_reset_n);
  expect_zero("dfi_cke", top.dfi_cke);
  expect_zero("dfi_init_start", top.dfi_init_start);
  expect_zero("dfi_row_cmd", top.dfi_row_cmd);
  expect_zero("dfi_col_cmd", top.dfi_col_cmd);
  expect_zero("dfi_wrdata_en", top.dfi_wrdata_en);
  expect_zero("irq", top.irq);
}

void Harness::sample_outputs() {
  Vsbm_top& top = *top_;

  // PHY and DRAM
  DfiOut dfi;
  dfi.reset_n = top.dfi_reset_n;
  dfi.cke = top.dfi_cke;
  dfi.init_start = top.dfi_init_start;
  for (int phase = 0; phase < kNumPhases; phase++) {
    unsigned bit = unsigned(phase);
    dfi.row_cmd[phase] = uint8_t(get_field(top.dfi_row_cmd, bit * 4, 4));
    dfi.row_bank[phase] = uint8_t(get_field(top.dfi_row_bank, bit * 4, 4));
    dfi.row_addr[phase] = uint16_t(get_field(top.dfi_row_addr, bit * 15, 15));
    dfi.col_cmd[phase] = uint8_t(get_field(top.dfi_col_cmd, bit * 2, 2));
    dfi.col_bank[phase] = uint8_t(get_field(top.dfi_col_bank, bit * 4, 4));
    dfi.col_addr[phase] = uint8_t(get_field(top.dfi_col_addr, bit * 5, 5));
    dfi.col_ap[phase] = get_field(top.dfi_col_ap, bit, 1);
  }
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int phase = 0; phase < kNumPhases; phase++) {
      unsigned lane = unsigned(pc * kNumPhases + phase);
      dfi.wrdata_en[pc][phase] = get_field(top.dfi_wrdata_en, lane, 1);
      dfi.wrdata_mask[pc][phase] = uint16_t(get_field(top.dfi_wrdata_mask, lane * 16, 16));
      for (int byte = 0; byte < kPhaseBytes; byte++) {
        dfi.wrdata[pc][phase][byte] = get_byte(top.dfi_wrdata, lane * 128 + byte * 8);
      }
    }
  }
  // At power-on the internal reset may start low, so it has no falling edge and the flops only
  // reset at the first clock edge. Cycle 0 is therefore left unchecked.
  DfiIn phy;
  if (cycle_ == 0) dfi = DfiOut();
  dram_->cycle(cycle_, dfi, phy);
  top.dfi_init_complete = phy.init_complete;
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int phase = 0; phase < kNumPhases; phase++) {
      unsigned lane = unsigned(pc * kNumPhases + phase);
      set_field(top.dfi_rddata_valid, lane, 1, phy.rddata_valid[pc][phase]);
      for (int byte = 0; byte < kPhaseBytes; byte++) {
        uint8_t value = phy.rddata_valid[pc][phase] ? phy.rddata[pc][phase][byte] : uint8_t(rng_());
        set_byte(top.dfi_rddata, lane * 128 + byte * 8, value);
      }
      // Outside ECC mode the check-bit lanes carry noise, which the controller must ignore
      uint16_t checks = phy.rddata_ecc_valid[pc][phase] ? phy.rddata_ecc[pc][phase] : uint16_t(rng_());
      set_field(top.dfi_rddata_ecc, lane * 16, 16, checks);
    }
  }
  top.eval();

  if (in_reset_) {
    if (cycle_ > 0) check_reset_outputs();
    return;
  }
  tracker_->cycle(cycle_, dfi.init_start, top.irq, ecc_irq_enabled_);

  // Ports
  for (int port = 0; port < kNumPorts; port++) {
    unsigned bit = unsigned(port);
    AxiPortIn in;
    in.awvalid = get_field(top.axi_awvalid, bit, 1);
    in.wvalid = get_field(top.axi_wvalid, bit, 1);
    in.arvalid = get_field(top.axi_arvalid, bit, 1);
    in.bready = get_field(top.axi_bready, bit, 1);
    in.rready = get_field(top.axi_rready, bit, 1);
    AxiPortOut out;
    out.awready = get_field(top.axi_awready, bit, 1);
    out.wready = get_field(top.axi_wready, bit, 1);
    out.arready = get_field(top.axi_arready, bit, 1);
    out.bvalid = get_field(top.axi_bvalid, bit, 1);
    out.bid = uint8_t(get_field(top.axi_bid, bit * kIdWidth, kIdWidth));
    out.bresp = uint8_t(get_field(top.axi_bresp, bit * 2, 2));
    out.rvalid = get_field(top.axi_rvalid, bit, 1);
    out.rid = uint8_t(get_field(top.axi_rid, bit * kIdWidth, kIdWidth));
    out.rresp = uint8_t(get_field(top.axi_rresp, bit * 2, 2));
    out.rlast = get_field(top.axi_rlast, bit, 1);
    for (int byte = 0; byte < kBlockBytes; byte++) out.rdata[byte] = get_byte(top.axi_rdata, bit * 256 + byte * 8);
    masters_[port]->sample(in, out);
  }

  ApbOut apb;
  apb.pready = top.apb_pready;
  apb.prdata = top.apb_prdata;
  apb.pslverr = top.apb_pslverr;
  if (apb_->busy() && top.apb_penable && !apb.pready) {
    error("APB: PREADY low in the access phase (address 0x%03x)", unsigned(top.apb_paddr));
  }
  apb_->sample(apb);
  cover_->sample(cycle_);
}

// CLOCK

void Harness::trace_dump() {
#ifdef SBM_TRACE
  if (trace_ && cycle_ >= trace_start_ && cycle_ <= trace_stop_) trace_->dump(context_->time());
#endif
}

void Harness::clock_edge() {
  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  trace_dump();
  context_->timeInc(1);
  top_->clk = 0;
  top_->eval();

  cycle_++;
  if (rst_n_ && in_reset_) {
    // The synchronizer releases at the second edge with rst_n high
    release_count_++;
    if (release_count_ == 2) {
      in_reset_ = false;
      first_cycle_after_reset_ = cycle_;
    }
  }
}

void Harness::step(int cycles) {
  for (int count = 0; count < cycles; count++) {
    if (cycle_ >= budget_end_) throw TestAbort{"watchdog: test did not finish in its cycle budget (hang)"};
    top_->rst_n = rst_n_;
    if (!rst_n_) {
      drive_reset_inputs();
    } else {
      drive_inputs();
    }
    top_->eval();
    sample_outputs();
    trace_dump();
    clock_edge();
    // Assertions past +verilator+error+limit let the run go on, but still fail it
    uint64_t assertion_errors = uint64_t(context_->errorCount());
    if (assertion_errors != assertion_errors_) {
      errors_ += unsigned(assertion_errors - assertion_errors_);
      assertion_errors_ = assertion_errors;
    }
    if (context_->gotError()) {
      errors_++;
      throw TestAbort{"assertion failed in the RTL (message above)"};
    }
  }
}

// RESET

void Harness::reset(int cycles) {
  if (cycles < 0) cycles = 4 + int(random(17));
  rst_n_ = false;
  in_reset_ = true;
  release_count_ = 0;
  init_done_seen_ = false;
  init_started_ = false;
  timing_ = Timing::defaults();
  refresh_ = RefreshConfig::defaults();
  rh_ = RowHammerConfig::defaults();
  ecc_irq_enabled_ = false;
  tracker_->reset();
  configure_models();
  ecc_en_ = ecc_enable_;
  follow_ecc_bit();
  for (auto& master : masters_) master->flush();
  apb_->flush();
  for (Listener* listener : listeners_) listener->on_reset(cycle_);
  step(cycles);
  rst_n_ = true;
  while (in_reset_) step();
}

// APB

bool Harness::apb_write(uint32_t addr, uint32_t data) {
  apb_->start(true, addr, data);
  uint64_t limit = cycle_ + 16;
  while (!apb_->done()) {
    if (cycle_ > limit) {
      error("APB write to 0x%03x did not complete", addr);
      throw TestAbort{"APB hang"};
    }
    step();
  }
  for (Listener* listener : listeners_) listener->on_apb(cycle_ - 1, true, addr, data, apb_->slverr());
  if ((addr & 0xffc) == reg::kEccCtrl && !apb_->slverr()) {
    ecc_en_ = data & reg::kEccCtrlEn;
    follow_ecc_bit();
  }
  if (!apb_->slverr()) follow_register_write(addr & 0xffc, data);
  return apb_->slverr();
}

bool Harness::apb_read(uint32_t addr, uint32_t& data) {
  apb_->start(false, addr, 0);
  uint64_t limit = cycle_ + 16;
  while (!apb_->done()) {
    if (cycle_ > limit) {
      error("APB read of 0x%03x did not complete", addr);
      throw TestAbort{"APB hang"};
    }
    step();
  }
  data = apb_->read_data();
  for (Listener* listener : listeners_) listener->on_apb(cycle_ - 1, false, addr, data, apb_->slverr());
  if (!apb_->slverr()) tracker_->register_read(cycle_ - 1, addr & 0xffc, data);
  return apb_->slverr();
}

uint32_t Harness::apb_read(uint32_t addr) {
  uint32_t data = 0;
  if (apb_read(addr, data)) error("APB read of 0x%03x: unexpected PSLVERR", addr);
  return data;
}

void Harness::apb_write_ok(uint32_t addr, uint32_t data) {
  if (apb_write(addr, data)) error("APB write of 0x%08x to 0x%03x: unexpected PSLVERR", data, addr);
}

// INITIALIZATION

// The DRAM model checks with the set that the timing registers hold: the reset values, then every
// write that the registers accept, cut to the field width. Writes after INIT_STARTED must be refused
// and leave the model as it was.
void Harness::follow_register_write(uint32_t addr, uint32_t data) {
  tracker_->register_write(cycle_ - 1, addr, data);
  if (addr == reg::kEccCtrl && (data & (reg::kEccCtrlCeIrqEn | reg::kEccCtrlUeIrqEn))) ecc_irq_enabled_ = true;
  if (follow_row_hammer_write(addr, data)) {
    configure_models();
    return;
  }
  if (addr == reg::kCtrl && (data & reg::kCtrlInitStart)) init_started_ = true;
  if (addr == reg::kRefresh) {
    refresh_.all_bank = data & 1;
    refresh_.postpone_limit = (data >> 8) & 31;
    refresh_.pullin_limit = (data >> 16) & 31;
    configure_models();
  }
  uint32_t index = (addr - reg::kTiming) / 4;
  if (addr < reg::kTiming || index >= reg::kTimingCount || init_started_) return;
  timing_.at(int(index)) = data & ((1u << reg::kTimingWidth[index]) - 1);
  configure_models();
}

// A write to a row-hammer register is followed only where the specification accepts it. The
// answer of the design is left to the tests, which expect PSLVERR at the unmapped addresses of
// release 1.1 too.
bool Harness::follow_row_hammer_write(uint32_t addr, uint32_t data) {
  switch (addr) {
    case reg::kTimingRfm:
      if (!init_started_) rh_.rfm = data & ((1u << reg::kTimingRfmWidth) - 1);
      return true;
    case reg::kRhCtrl:
      if (init_started_ && bool(data & reg::kRhCtrlEn) != rh_.enable) return true;
      rh_.enable = data & reg::kRhCtrlEn;
      rh_.overflow_irq = data & reg::kRhCtrlOvfIrqEn;
      return true;
    case reg::kRhThreshold:
      if (!init_started_ && data >= reg::kRhThresholdMin && data <= reg::kRhThresholdMax) rh_.threshold = data;
      return true;
    case reg::kRhWindow:
      if (!init_started_ && data != 0 && data <= reg::kRhWindowMax) rh_.window = data;
      return true;
    default:
      return false;
  }
}

void Harness::program_row_hammer(const RowHammerConfig& config) {
  if (config.rfm != rh_.rfm) apb_write_ok(reg::kTimingRfm, config.rfm);
  if (config.threshold != rh_.threshold) apb_write_ok(reg::kRhThreshold, config.threshold);
  if (config.window != rh_.window) apb_write_ok(reg::kRhWindow, config.window);
  if (config.enable != rh_.enable || config.overflow_irq != rh_.overflow_irq) {
    apb_write_ok(reg::kRhCtrl, reg::rh_ctrl(config.enable, config.overflow_irq));
  }
}

void Harness::program_timing(const Timing& timing) {
  for (int index = 0; index < Timing::kCount; index++) {
    apb_write_ok(reg::kTiming + 4 * uint32_t(index), timing.at(index));
  }
}

void Harness::program_refresh(const RefreshConfig& refresh) {
  apb_write_ok(reg::kRefresh, reg::refresh(refresh.all_bank, refresh.postpone_limit, refresh.pullin_limit));
}

void Harness::program_init_table(const InitTable& table) {
  init_table_ = table;
  for (int entry = 0; entry < kInitEntries; entry++) {
    const InitEntry& e = table[entry];
    uint32_t word0 = (e.command & 15u) | (e.pc_mask & 3u) << 4 | (e.bank & 15u) << 8 | uint32_t(e.last) << 12 |
                     (e.addr & 0x7fffu) << 16;
    apb_write_ok(reg::kInit + 8 * uint32_t(entry), word0);
    apb_write_ok(reg::kInit + 8 * uint32_t(entry) + 4, e.wait_ck);
  }
  configure_models();
}

void Harness::start_init() { apb_write_ok(reg::kCtrl, reg::kCtrlInitStart); }

bool Harness::wait_init_done(uint64_t max_cycles) {
  uint64_t end = cycle_ + max_cycles;
  while (cycle_ < end) {
    if (apb_read(reg::kStatus) & reg::kStatusInitDone) {
      init_done_seen_ = true;
      for (Listener* listener : listeners_) listener->on_init_done(cycle_);
      return true;
    }
    step(8);
  }
  error("STATUS.INIT_DONE not set within %llu cycles", (unsigned long long)max_cycles);
  return false;
}

// The ECC mode bit of the default table follows ECC_CTRL.EN, so it is left out of the comparison.
// A table that differs from the default elsewhere was written by the test and keeps the bit as
// written.
bool Harness::default_table() const {
  InitTable reset_table = default_init_table();
  for (int entry = 0; entry < kInitEntries; entry++) {
    const InitEntry& a = init_table_[entry];
    const InitEntry& b = reset_table[entry];
    uint16_t ignored = entry == kEccInitEntry ? uint16_t(1u << kEccModeBit) : 0;
    if (a.command != b.command || a.pc_mask != b.pc_mask || a.bank != b.bank || a.last != b.last ||
        (a.addr & ~ignored) != (b.addr & ~ignored) || a.wait_ck != b.wait_ck) {
      return false;
    }
  }
  return true;
}

void Harness::follow_ecc_bit() {
  uint16_t bit = uint16_t(1u << kEccModeBit);
  uint16_t& addr = init_table_[kEccInitEntry].addr;
  uint16_t followed = uint16_t((addr & ~bit) | (ecc_en_ ? bit : 0));
  if (!default_table() || followed == addr) return;
  addr = followed;
  configure_models();
}

void Harness::init() { init(timing_, refresh_); }

// Only the registers that differ from what they hold are written.
void Harness::init(const Timing& timing, const RefreshConfig& refresh) {
  for (int index = 0; index < Timing::kCount; index++) {
    if (timing.at(index) != timing_.at(index)) apb_write_ok(reg::kTiming + 4 * uint32_t(index), timing.at(index));
  }
  if (refresh.all_bank != refresh_.all_bank || refresh.postpone_limit != refresh_.postpone_limit ||
      refresh.pullin_limit != refresh_.pullin_limit) {
    program_refresh(refresh);
  }

  if (default_table()) {
    follow_ecc_bit();
  } else {
    program_init_table(init_table_);
  }
  program_row_hammer(rh_wanted_);

  configure_models();
  start_init();
  if (!wait_init_done()) throw TestAbort{"initialization did not complete"};
}

// END OF TEST

// A test that does not expect mitigations runs with the protection at its defaults, where no
// workload of the test list comes near the threshold
void Harness::finish() {
  tracker_->finish(cycle_);
  if (mitigations_expected_) return;
  for (int pc = 0; pc < kNumPc; pc++) {
    if (tracker_->rfm_predicted(pc) || tracker_->rfm_seen(pc) || tracker_->overflow_events(pc)) {
      error("RH: PC%d has %llu mitigations predicted, %llu RFMs seen and %llu overflow events in a test that expects none",
            pc, (unsigned long long)tracker_->rfm_predicted(pc), (unsigned long long)tracker_->rfm_seen(pc),
            (unsigned long long)tracker_->overflow_events(pc));
    }
  }
}

void Harness::report() const {
  const DramModel& dram = *dram_;
  printf("RH disturbance: largest count %llu (bound %llu there, %.4f of it), largest share of the bound %.4f, "
         "%llu above the bound%s\n",
         (unsigned long long)dram.max_disturbance(), (unsigned long long)dram.max_disturbance_bound(),
         dram.max_disturbance_bound() ? double(dram.max_disturbance()) / double(dram.max_disturbance_bound()) : 0.0,
         dram.max_disturbance_ratio(), (unsigned long long)dram.disturbance_violations(),
         dram.row_hammer().enable ? "" : ", not checked with RH_CTRL.EN clear");
  for (int pc = 0; pc < kNumPc; pc++) {
    printf("RH PC%d: %llu ACTs counted, RFM predicted %llu, seen %llu, overflow events %llu\n", pc,
           (unsigned long long)tracker_->activates_counted(pc), (unsigned long long)tracker_->rfm_predicted(pc),
           (unsigned long long)tracker_->rfm_seen(pc), (unsigned long long)tracker_->overflow_events(pc));
  }
  printf("RH checks: %llu register reads, %llu irq samples\n", (unsigned long long)tracker_->register_checks(),
         (unsigned long long)tracker_->irq_checks());
}

}  // namespace sbm
