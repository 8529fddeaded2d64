#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_master.h"
#include "axi_master.h"
#include "dram_model.h"
#include "rh_tracker.h"
#include "types.h"

class Vsbm_top;
class VerilatedContext;
class VerilatedVcdC;

namespace sbm {

// LISTENERS
// Every callback carries the cycle in which the handshake or command happened. A response that
// matches no outstanding burst is still reported, with a null burst pointer, after the master has
// flagged it.
struct Listener {
  virtual ~Listener() = default;
  virtual void on_reset(uint64_t cycle) {}
  virtual void on_init_done(uint64_t cycle) {}
  virtual void on_aw(uint64_t cycle, int port, const AxiWriteBurst& burst) {}
  virtual void on_w(uint64_t cycle, int port, const AxiWriteBurst& burst, int beat) {}
  virtual void on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst* burst) {}
  virtual void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) {}
  virtual void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
                    const AxiReadBurst* burst, int beat) {}
  virtual void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) {}
  virtual void on_dram_cmd(const DramCommand& command) {}
  // Data as stored or returned by the DRAM model, reported when the last data phase passes.
  virtual void on_dram_data(uint64_t cycle, int pc, int bank, int row, int col, bool write,
                            const Block& data, uint32_t mask) {}
};

class Harness;
class CoverMonitor;

// TESTS
class Test {
 public:
  virtual ~Test() = default;
  virtual void start(Harness& h);      // after the first reset, default is h.init()
  virtual void tick(Harness& h) {}     // once per cycle before the cycle is driven
  virtual bool done(Harness& h) = 0;
  virtual void finish(Harness& h) {}   // end-of-test checks
  virtual uint64_t budget() const { return 200000; }  // cycles, the watchdog fails the test past it
};

using TestFactory = std::function<std::unique_ptr<Test>()>;

class TestRegistry {
 public:
  static bool add(const std::string& name, TestFactory factory);
  static std::unique_ptr<Test> create(const std::string& name);
  static std::vector<std::string> names();
};

#define SBM_REGISTER_TEST(name, type) \
  static const bool sbm_registered_##type = ::sbm::TestRegistry::add(name, [] { return std::make_unique<type>(); })

// Thrown by the harness to end a test early (watchdog, error limit).
struct TestAbort {
  std::string reason;
};

// HARNESS
class Harness {
 public:
  Harness(uint64_t seed, const std::string& test_name, int argc, char** argv);
  ~Harness();

  // Clock
  uint64_t cycle() const { return cycle_; }
  void step(int cycles = 1);
  bool wait_until(const std::function<bool()>& condition, uint64_t max_cycles);
  bool wait_idle(uint64_t max_cycles);   // every master idle and the DRAM model has no data in flight
  void set_budget(uint64_t cycles);       // watchdog limit counted from now

  // Reset: rst_n low for the given cycles with random inputs, masters flushed, returns in the first
  // cycle after reset. A negative count picks a random length.
  void reset(int cycles = -1);
  uint64_t reset_release_cycle() const { return first_cycle_after_reset_; }

  // Initialization: program the timing set and refresh rules, start init, wait for INIT_DONE.
  // The DRAM model checks against the set the registers hold, as reset and written over APB.
  void init();
  void init(const Timing& timing, const RefreshConfig& refresh);
  void program_timing(const Timing& timing);
  void program_refresh(const RefreshConfig& refresh);
  void program_init_table(const InitTable& table);
  void start_init();                      // CTRL.INIT_START
  bool wait_init_done(uint64_t max_cycles = 20000);
  const Timing& timing() const { return timing_; }
  const RefreshConfig& refresh() const { return refresh_; }
  const InitTable& init_table() const { return init_table_; }

  // Row-hammer registers. set_row_hammer keeps a wanted set that every init() writes, after each
  // reset too, where it differs from what the registers hold. program_row_hammer writes it now.
  void set_row_hammer(const RowHammerConfig& config) {
    rh_wanted_ = config;
    mitigations_expected_ = true;
  }
  // Without this (or set_row_hammer) any mitigation or overflow fails the test at its end
  void set_mitigations_expected(bool value) { mitigations_expected_ = value; }
  void program_row_hammer(const RowHammerConfig& config);
  const RowHammerConfig& row_hammer() const { return rh_; }   // as reset and written since
  const RowHammerConfig& row_hammer_wanted() const { return rh_wanted_; }

  // APB, blocking: each call runs the clock until the transfer completes
  bool apb_write(uint32_t addr, uint32_t data);          // returns PSLVERR
  bool apb_read(uint32_t addr, uint32_t& data);          // returns PSLVERR
  uint32_t apb_read(uint32_t addr);                      // PSLVERR is an error
  void apb_write_ok(uint32_t addr, uint32_t data);       // PSLVERR is an error

  // Masters and model
  AxiMaster& axi(int port) { return *masters_[port]; }
  DramModel& dram() { return *dram_; }
  RowHammerTracker& rh() { return *tracker_; }
  const RowHammerTracker& rh() const { return *tracker_; }
  bool wait_mitigations(uint64_t max_cycles);   // until no mitigation is owed
  bool all_masters_idle() const;

  // Inputs outside the masters
  void set_port_urgent(unsigned mask) { port_urgent_ = mask; }
  void set_init_auto_start(bool value) { init_auto_start_ = value; }
  // ecc_enable is held at this value in and out of reset, and low unless a test sets it
  void set_ecc_enable(bool value) { ecc_enable_ = value; }
  bool ecc_enable() const { return ecc_enable_; }
  bool ecc_en() const { return ecc_en_; }   // ECC_CTRL.EN as reset and written since
  bool irq();

  // End-of-test checks of the harness itself, called after Test::finish, and the summary lines
  void finish();
  void report() const;

  // Test-plan cover points, written with +cover_file=PATH
  bool write_cover(const std::string& path) const;
  uint64_t cover_count(const std::string& name) const;

  // Listeners are called in the order they were added
  void add_listener(Listener* listener) { listeners_.push_back(listener); }
  const std::vector<Listener*>& listeners() const { return listeners_; }

  // Test support
  std::mt19937_64& rng() { return rng_; }
  uint64_t random(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double probability);
  uint64_t seed() const { return seed_; }
  const std::string& test_name() const { return test_name_; }
  std::string plusarg(const std::string& name) const;  // "+name=value", empty when absent
  bool has_plusarg(const std::string& name) const;
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  unsigned errors() const { return errors_; }
  bool failed() const { return errors_ > 0; }

  // Raw top-level access for directed checks
  Vsbm_top& top() { return *top_; }

 private:
  bool default_table() const;
  void follow_ecc_bit();
  void follow_register_write(uint32_t addr, uint32_t data);
  bool follow_row_hammer_write(uint32_t addr, uint32_t data);
  void configure_models();
  void drive_reset_inputs();
  void drive_inputs();
  void check_reset_outputs();
  void sample_outputs();
  void clock_edge();
  void trace_dump();

  uint64_t seed_;
  std::string test_name_;
  std::vector<std::string> args_;
  std::mt19937_64 rng_;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsbm_top> top_;
  VerilatedVcdC* trace_ = nullptr;   // owned, only with tracing built in
  uint64_t trace_start_ = 0;
  uint64_t trace_stop_ = 0;

  std::vector<std::unique_ptr<AxiMaster>> masters_;
  std::unique_ptr<ApbMaster> apb_;
  std::unique_ptr<DramModel> dram_;
  std::unique_ptr<CoverMonitor> cover_;
  std::unique_ptr<RowHammerTracker> tracker_;
  std::vector<Listener*> listeners_;

  Timing timing_;
  RefreshConfig refresh_;
  InitTable init_table_;
  RowHammerConfig rh_;
  RowHammerConfig rh_wanted_;
  uint64_t cycle_ = 0;
  uint64_t budget_end_ = 0;
  uint64_t first_cycle_after_reset_ = 0;
  bool in_reset_ = true;          // rst_n low or the synchronizer not yet released
  bool rst_n_ = false;
  unsigned release_count_ = 0;
  bool init_done_seen_ = false;
  bool init_started_ = false;     // CTRL.INIT_START accepted or init_auto_start seen since reset
  unsigned port_urgent_ = 0;
  bool init_auto_start_ = false;
  bool ecc_enable_ = false;
  bool ecc_en_ = false;
  bool ecc_irq_enabled_ = false;  // an ECC interrupt enable written since reset
  bool mitigations_expected_ = false;
  unsigned errors_ = 0;
  unsigned error_limit_ = 50;
  uint64_t assertion_errors_ = 0;
};

}  // namespace sbm
