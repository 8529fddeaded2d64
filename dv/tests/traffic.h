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

constexpr uint32_t kBytes = 1u << 30;
inline uint32_t block_address(uint64_t block) { return uint32_t(block << 5) & (kBytes - 1); }

Access read_access(uint8_t id, uint32_t addr, uint8_t len = 0, uint8_t burst = kBurstIncr, uint8_t size = 5);
Access write_access(Draw& draw, uint8_t id, uint32_t addr, uint8_t len = 0, uint32_t strobe = 0xffffffffu,
                    uint8_t burst = kBurstIncr, uint8_t size = 5);

// Workloads of the performance targets
Source streaming_reads(uint64_t seed, int port);
Source uniform_reads(uint64_t seed, int port);
Source locality_mix(uint64_t seed, int port);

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

// Blocks of one DRAM page under the default map
std::vector<uint32_t> page_blocks(uint32_t any_address);
uint32_t page_address(int pc, int bank, int row, int col);   // default map, hash on

// TRAFFIC DRIVER
// Queues accesses into the masters while the port stays under its outstanding-beat limits, counted
// from queueing to the last R beat or the B.
class Traffic : public Listener {
 public:
  void set_source(int port, Source source);
  void clear_sources();
  void set_limits(unsigned read_beats, unsigned write_beats);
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
  Port ports_[kNumPorts];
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
  void attach(Harness& h) { harness_ = &h; }
  uint64_t worst() const { return worst_; }
  uint64_t beats() const { return beats_; }

  void on_reset(uint64_t cycle) override { pending_.clear(); }
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;
  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override;

 private:
  Harness* harness_ = nullptr;
  std::map<uint64_t, uint64_t> pending_;   // burst serial -> AR cycle
  uint64_t bound_ = 0;
  bool enabled_ = true;
  uint64_t worst_ = 0;
  uint64_t beats_ = 0;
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

// BYPASS COUNT
// Each read beat of the watched port counts the RD commands to its bank at another row that issue
// before its own RD and belong to beats whose AR came at least 8 cycles after its own. RDs are
// matched to the oldest outstanding beat of their block, so the count is the smallest one the DFI
// allows. Only read-only workloads can be matched this way, because a forwarded read issues no RD.
class BypassChecker : public Listener {
 public:
  void attach(Harness& h, DfiMonitor& dfi);
  void set_limit(unsigned limit) { limit_ = limit; }
  void watch_port(int port) { watched_ = port; }
  unsigned worst() const { return worst_; }
  uint64_t checked() const { return checked_; }

  void on_reset(uint64_t cycle) override;
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;

 private:
  struct Beat {
    uint64_t ar;
    int port;
    uint64_t serial;
    unsigned count;
  };
  void column(const DramCommand& command, int row);

  Harness* harness_ = nullptr;
  AddressMap map_ = AddressMap::defaults();
  std::unordered_map<uint32_t, std::deque<Beat>> outstanding_;
  std::vector<std::pair<uint32_t, Beat>> victims_;
  unsigned limit_ = 8;
  int watched_ = 3;
  unsigned worst_ = 0;
  uint64_t checked_ = 0;
};

// CHECKED TEST
// Every test built on this runs with the reference model and the DRAM model checks on, and ends by
// draining the ports and checking that every burst got its response.
class CheckedTest : public Test, public Listener {
 public:
  void start(Harness& h) override;
  bool done(Harness&) override { return true; }
  void finish(Harness& h) override;

 protected:
  virtual void run(Harness& h) = 0;

  void cycles(Harness& h, uint64_t count);     // runs the traffic and the monitors
  bool drain(Harness& h, uint64_t max_cycles); // until every source ended and every master is idle
  void settle(Harness& h, uint64_t max_cycles, const char* what);   // drain, or end the test as a hang
  void init(Harness& h) { h.init(timing_, refresh_); }
  void knobs(Harness& h, const AxiKnobs& knobs);
  void expect(Harness& h, bool condition, const char* format, ...) __attribute__((format(printf, 4, 5)));
  Harness& harness() { return *harness_; }

  RefModel ref_;
  Traffic traffic_;
  LatencyMonitor latency_;
  DfiMonitor dfi_;
  Timing timing_ = Timing::defaults();
  RefreshConfig refresh_ = RefreshConfig::defaults();
  int read_delay_ = -1;          // PHY delay D, negative for a random one per reset
  bool drain_at_end_ = true;

 private:
  Harness* harness_ = nullptr;
};

// Latency bound of the specification, checked where its assumptions hold
constexpr uint64_t kLatencyBound = 10046;
constexpr uint64_t kSelfRefreshBound = 3000;

}  // namespace sbm
