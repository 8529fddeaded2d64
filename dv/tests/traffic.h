#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "ref_model.h"
#include "regs.h"

namespace sbm {

// ACCESSES AND SOURCES
struct Access {
  bool write = false;
  AxiAddress address;
  std::vector<Block> data;
  std::vector<uint32_t> strobe;
  unsigned gap = 0;   // cycles before the port draws its next access
};

// Returns false once the port has nothing more to send
using Source = std::function<bool(Access& access)>;

// Draws as the targets define them: the next 64-bit output modulo N
class Draw {
 public:
  explicit Draw(uint64_t seed) : rng_(seed) {}
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }
  bool one_in(uint64_t n) { return below(n) == 0; }
  Block block();
  uint32_t strobe();   // full, empty or random partial

 private:
  std::mt19937_64 rng_;
};

uint64_t port_seed(uint64_t seed, int port);   // 16 x seed + p

// Cycles from the choice of a command to the DFI, set by the smaller of WL and RL
uint64_t command_delay(const Timing& timing);

constexpr uint32_t kBytes = 1u << 30;
inline uint32_t block_address(uint64_t block) { return uint32_t(block << 5) & (kBytes - 1); }

Access read_access(uint8_t id, uint32_t addr, uint8_t len = 0, uint8_t burst = kBurstIncr, uint8_t size = 5);
Access write_access(Draw& draw, uint8_t id, uint32_t addr, uint8_t len = 0, uint32_t strobe = 0xffffffffu,
                    uint8_t burst = kBurstIncr, uint8_t size = 5);

// Workloads of the performance targets
Source streaming_reads(uint64_t seed, int port);
Source uniform_reads(uint64_t seed, int port);
Source locality_mix(uint64_t seed, int port, const AddressMap& map = AddressMap::defaults());

// Functional workloads
struct MixShape {
  double write = 0.5;          // share of writes
  double partial = 0.3;        // share of writes with partial strobes
  unsigned max_len = 3;        // AxLEN drawn in 0 to max_len
  double narrow = 0.0;         // share of narrow bursts
  double wrap_fixed = 0.0;     // share of WRAP and FIXED bursts
  double errors = 0.0;         // share of bursts with an error address or shape
  std::vector<uint32_t> pool;  // block addresses to draw from, empty for the whole 1 GiB
  unsigned ids = 64;
  uint64_t count = 0;          // accesses per port, 0 for no end
};
Source mix(uint64_t seed, int port, const MixShape& shape);

// Pages under the default map, built from its selects
std::vector<uint32_t> page_blocks(uint32_t any_address);
uint32_t page_address(int pc, int bank, int row, int col);   // default map, hash on
uint32_t column_address(uint32_t any_address, int col, const AddressMap& map = AddressMap::defaults());

// TRAFFIC DRIVER
// Queues accesses into the masters while the port stays under its outstanding-beat limits, counted
// from queueing to the last R beat or the B.
class Traffic : public Listener {
 public:
  void set_source(int port, Source source);
  void clear_sources();
  void set_limits(unsigned read_beats, unsigned write_beats);
  void set_error_share(double share, uint64_t seed);   // bursts turned into error bursts
  void stop();                     // ends every source, keeps what is queued in the masters
  void tick(Harness& h);
  bool exhausted() const;

  uint64_t read_beats_done() const { return read_beats_done_; }
  uint64_t write_beats_done() const { return write_beats_done_; }

  void on_reset(uint64_t cycle) override;
  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override;
  void on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst* burst) override;

 private:
  struct Port {
    Source source;
    bool ended = false;
    bool holding = false;
    Access held;
    unsigned read_beats = 0;
    unsigned write_beats = 0;
    uint64_t resume = 0;
  };
  void make_error(Access& access);

  Port ports_[kNumPorts];
  double error_share_ = 0.0;
  std::unique_ptr<Draw> error_draw_;
  unsigned read_limit_ = 32;
  unsigned write_limit_ = 32;
  uint64_t read_beats_done_ = 0;
  uint64_t write_beats_done_ = 0;
};

// MONITORS
// Read latency from AR to R per beat against the bound of the specification
class LatencyMonitor : public Listener {
 public:
  void set_bound(uint64_t cycles) { bound_ = cycles; }
  void set_enabled(bool enabled) { enabled_ = enabled; }
  void set_allowed(bool allowed) { allowed_ = allowed; }   // false where the bound's assumptions fail
  void attach(Harness& h) { harness_ = &h; }
  uint64_t worst() const { return worst_; }
  uint64_t beats() const { return beats_; }
  uint64_t last() const { return last_; }
  void restart() { window_sum_ = window_beats_ = 0; }
  double window_mean() const { return window_beats_ ? double(window_sum_) / double(window_beats_) : 0; }

  void on_reset(uint64_t cycle) override { pending_.clear(); }
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;
  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override;

 private:
  Harness* harness_ = nullptr;
  std::map<uint64_t, uint64_t> pending_;   // burst serial -> AR cycle
  uint64_t bound_ = 0;
  bool enabled_ = true;
  bool allowed_ = true;
  uint64_t worst_ = 0;
  uint64_t beats_ = 0;
  uint64_t last_ = 0;
  uint64_t window_sum_ = 0;
  uint64_t window_beats_ = 0;
};

// DFI data phases, activates and open rows, seen at the DFI
class DfiMonitor : public Listener {
 public:
  void sample(Harness& h);                  // once per cycle from the test, before the step
  uint64_t busy_phases() const { return busy_; }
  uint64_t activates() const { return activates_; }
  uint64_t columns() const { return columns_; }
  uint64_t auto_precharges() const { return auto_precharges_; }
  void restart() { busy_ = activates_ = columns_ = auto_precharges_ = 0; }
  std::function<void(const DramCommand& command, int row)> on_column;   // row the column reads or writes

  void on_reset(uint64_t cycle) override;
  void on_dram_cmd(const DramCommand& command) override;

 private:
  uint64_t busy_ = 0;
  uint64_t activates_ = 0;
  uint64_t columns_ = 0;
  uint64_t auto_precharges_ = 0;
  uint8_t write_phases_previous_ = 0;
  int open_row_[kNumPc][kNumBanks];
};

// Streaming read path: the loaded mean latency over every beat that 85% needs under the cap of 32
// beats per port, and the reset value of the page hold
constexpr double kStreamBudget = 33.5;
constexpr uint64_t kHoldDefault = reg::kPolicyHoldReset;

// IDLE COLUMN SLOTS
// A pseudo-channel has two column slots per cycle, and each slot without a RD or WR is given one
// cause from what the ports and the DFI show. A read beat counts as queued once the unloaded delay
// from its split to its RD has passed, with each port splitting up to two beats per cycle, one per
// pseudo-channel. Causes are taken in the order of the enum, so a slot counts as a bank-group
// conflict only if some queued read had its bank open and past tRCD.
class IdleAccount : public Listener {
 public:
  enum Cause { kNoRead, kWrite, kRefresh, kNotOpen, kRcd, kGroup, kSamePort, kOther, kCauses };
  static const char* cause_name(int cause);

  void attach(Harness& h) { harness_ = &h; }
  void set_queue_delay(uint64_t cycles) { queue_delay_ = cycles; }
  void set_map(const AddressMap& map) { map_ = map; }
  void set_enabled(bool enabled) { enabled_ = enabled; }
  void restart();
  void close_cycle(uint64_t cycle);   // once the commands of that cycle are in
  uint64_t idle(int pc, int cause) const { return idle_[pc][cause]; }
  uint64_t columns(int pc) const { return columns_[pc]; }
  uint64_t cycles() const { return cycles_; }
  uint64_t unmatched() const { return unmatched_; }
  uint64_t reopened() const { return reopened_; }   // ACTs to the row last closed in their bank
  uint64_t last_read_cycle() const { return last_read_cycle_; }

  // A reopening ACT is inside a pair when its first RD and the last RD before the close belong to
  // one port and one aligned 512-byte pair of bursts, and across pairs otherwise.
  uint64_t reopened_in_pair() const { return reopened_pair_; }
  uint64_t reopened_across() const { return reopened_across_; }

  // Explicit PREs, split by what follows them on their bank: a REFPB, or an ACT (or nothing). The
  // gap is counted from the bank's last column, so a held page shows as a gap of at least its hold.
  void set_hold(uint64_t cycles) { hold_ = cycles; }
  uint64_t precharges_refresh() const { return pre_refresh_; }
  uint64_t precharges_other() const { return pre_other_; }
  uint64_t precharges_held() const { return pre_held_; }   // other PREs at least the hold after the column
  double precharge_gap_mean() const { return pre_other_ ? double(pre_gap_sum_) / double(pre_other_) : 0; }

  void on_reset(uint64_t cycle) override;
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;
  void on_dram_cmd(const DramCommand& command) override;
  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override;

  // Mean read beats per port in the window: before the queue, queued, and issued but not on R
  double waiting(int stage) const { return cycles_ ? double(waiting_[stage]) / double(cycles_ * kNumPorts) : 0; }

 private:
  struct Beat {
    uint64_t visible;
    int port;
    uint32_t addr;
  };
  struct Column {
    bool valid = false;
    bool write = false;
    int group = 0;
    int port = -1;
  };
  struct BankState {
    int row = -1;
    int last_row = -1;
    int64_t activate = 0;
    int64_t refresh_end = 0;
    int last_port = -1;             // beat of the last RD
    uint32_t last_addr = 0;
    uint64_t last_column = 0;
    bool reopening = false;         // ACT to last_row, waiting for its first RD
    int closed_port = -1;           // beat of the last RD before the close
    uint32_t closed_addr = 0;
    bool precharge_open = false;    // explicit PRE not yet followed by a row command
    uint64_t precharge_gap = 0;
  };
  void advance(uint64_t cycle);
  void close_row(BankState& bank);
  void settle_precharge(BankState& bank, bool refresh);
  int classify(int pc, int slot, uint64_t cycle) const;

  Harness* harness_ = nullptr;
  AddressMap map_ = AddressMap::defaults();
  std::map<uint32_t, std::deque<Beat>> pending_[kNumPc];   // by location, oldest first
  uint64_t split_free_[kNumPorts] = {};
  BankState banks_[kNumPc][kNumBanks];
  Column slots_[kNumPc][2];
  Column previous_[kNumPc][2];
  uint64_t slot_cycle_ = 0;
  int64_t last_write_ck_[kNumPc] = {};
  uint64_t queue_delay_ = 0;
  bool enabled_ = false;
  uint64_t idle_[kNumPc][kCauses] = {};
  uint64_t columns_[kNumPc] = {};
  uint64_t cycles_ = 0;
  uint64_t unmatched_ = 0;
  uint64_t reopened_ = 0;
  uint64_t reopened_pair_ = 0;
  uint64_t reopened_across_ = 0;
  uint64_t hold_ = 0;
  uint64_t pre_refresh_ = 0;
  uint64_t pre_other_ = 0;
  uint64_t pre_held_ = 0;
  uint64_t pre_gap_sum_ = 0;
  uint64_t last_read_cycle_ = 0;
  int64_t issued_ = 0;          // RD seen, R not yet
  uint64_t waiting_[3] = {};
};

// BYPASS COUNT
// Each read beat of the watched port counts the RD commands to its bank at another row that issue
// before its own RD and belong to beats whose AR came at least 8 cycles after its own. RDs are
// matched to the oldest outstanding beat of their block, so the count is the smallest one the DFI
// allows. Only read-only workloads can be matched this way, because a forwarded read issues no RD.
//
// Every counted bypass must find the beat below the limit in force when the column was chosen, so
// a beat may keep a count above a lowered limit but gains nothing more, and a raised limit applies
// at once. A column on the DFI in cycle c was chosen in cycle c - D, with D the command delay of the
// programmed WL and RL.
class BypassChecker : public Listener {
 public:
  void attach(Harness& h, DfiMonitor& dfi);
  void set_limit(unsigned limit) { limits_.assign(1, {0, limit}); }
  void watch_port(int port) { watched_ = port; }
  unsigned worst() const { return worst_; }
  uint64_t checked() const { return checked_; }
  unsigned most_waiting() const;        // largest count among beats not yet issued
  uint64_t held_above() const { return held_above_; }
  uint64_t gained_after_raise() const { return gained_after_raise_; }

  void on_reset(uint64_t cycle) override;
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;
  void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override;

 private:
  struct Beat {
    uint64_t ar;
    int port;
    uint64_t serial;
    unsigned count;
    bool above = false;     // count reached a lowered limit when it was written
    unsigned raised = 0;    // count when the limit was last raised
  };
  void column(const DramCommand& command, int row);
  unsigned limit_at(uint64_t cycle) const;

  Harness* harness_ = nullptr;
  AddressMap map_ = AddressMap::defaults();
  std::unordered_map<uint32_t, std::deque<Beat>> outstanding_;
  std::vector<std::pair<uint32_t, Beat>> victims_;
  std::vector<std::pair<uint64_t, unsigned>> limits_{{0, 8}};   // first cycle in force, limit
  int watched_ = 3;
  unsigned worst_ = 0;
  uint64_t checked_ = 0;
  uint64_t held_above_ = 0;
  uint64_t gained_after_raise_ = 0;
};

// DISTURBANCES
// A test variant switches these on. They draw from a generator of their own, so the sources of a
// seed draw the same accesses as in the plain test, and only their timing and responses change.
constexpr unsigned kResets = 1u << 0;          // resets in mid-traffic, then a new initialization
constexpr unsigned kErrors = 1u << 1;          // SLVERR and DECERR bursts among the traffic
constexpr unsigned kBackpressure = 1u << 2;    // random valid and ready gaps, changed now and then
constexpr unsigned kRegisterWrites = 1u << 3;  // registers writable at any time, port_urgent, SR_REQ

// CHECKED TEST
// Every test built on this runs with the reference model and the DRAM model checks on, and ends by
// draining the ports and checking that every burst got its response.
class CheckedTest : public Test, public Listener {
 public:
  void start(Harness& h) override;
  bool done(Harness&) override { return true; }
  void finish(Harness& h) override;
  void on_reset(uint64_t cycle) override;   // CTRL returns to zero
  void on_dram_cmd(const DramCommand& command) override;

 protected:
  virtual void run(Harness& h) = 0;
  virtual void stepped(Harness& h) {}         // after every cycle that cycles() runs

  void cycles(Harness& h, uint64_t count);     // runs the traffic and the monitors
  bool drain(Harness& h, uint64_t max_cycles); // until every source ended and every master is idle
  void settle(Harness& h, uint64_t max_cycles, const char* what);   // drain, or end the test as a hang
  void init(Harness& h) { h.init(timing_, refresh_); }
  void knobs(Harness& h, const AxiKnobs& knobs);
  void write_map(Harness& h);   // +map_sel, +map_hash and +map_ctrl words in hex, before init
  void expect(Harness& h, bool condition, const char* format, ...) __attribute__((format(printf, 4, 5)));
  Harness& harness() { return *harness_; }

  unsigned disturbances_ = 0;   // kResets, kErrors, kBackpressure, kRegisterWrites
  RefModel ref_;
  Traffic traffic_;
  LatencyMonitor latency_;
  DfiMonitor dfi_;
  Timing timing_ = Timing::defaults();
  RefreshConfig refresh_ = RefreshConfig::defaults();
  int read_delay_ = -1;          // PHY delay D, negative for a random one per reset
  bool mitigation_bound_ = false;   // reads checked against the bound with mitigations
  bool drain_at_end_ = true;

 private:
  void disturb(Harness& h);
  void random_knobs(Harness& h);
  void random_register(Harness& h);
  void rejected_write(Harness& h);
  void random_reset(Harness& h);

  Harness* harness_ = nullptr;
  std::unique_ptr<Draw> disturb_draw_;
  uint64_t next_knobs_ = 0;
  uint64_t next_register_ = 0;
  uint64_t next_reset_ = 0;
  unsigned resets_left_ = 0;
  uint32_t ctrl_ = 0;            // CTRL as last written, SR_REQ and CNT_FREEZE
  uint64_t sr_release_ = 0;      // cycle at which SR_REQ is cleared, 0 while it is clear
  struct {
    unsigned resets, knobs, writes, rejected, self_refresh;
  } disturbed_ = {};
};

// Test variant with disturbances on top of those the test has of its own
template <class Base, unsigned kDisturbances>
class Disturbed : public Base {
 public:
  Disturbed() { this->disturbances_ = kDisturbances; }
};

// Test variant with the row-hammer protection at a small threshold and window, so that mitigations
// meet the traffic of the test. Every initialization of the test, after its resets too, programs them.
template <class Base, unsigned kThreshold, unsigned kWindow>
class RowHammered : public Base {
 public:
  void start(Harness& h) override {
    RowHammerConfig config;
    config.threshold = kThreshold;
    config.window = kWindow;
    h.set_row_hammer(config);
    this->mitigation_bound_ = true;
    Base::start(h);
  }
};

// Latency bound of the specification, checked where its assumptions hold
constexpr uint64_t kLatencyBound = 14673;
constexpr uint64_t kSelfRefreshBound = 4200;
constexpr uint64_t kSelfRefreshMitigationBound = 19200;

// Read latency bound with the row-hammer protection on, for a timing set and tRFM, with T and W
// inside the sizing rule. At the reset values it is 66,330 cycles, or 100,891 with ECC on.
uint64_t mitigation_latency_bound(const Timing& timing, unsigned rfm, bool ecc);

}  // namespace sbm
