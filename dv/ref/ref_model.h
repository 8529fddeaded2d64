#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "harness.h"

namespace sbm {

// ADDRESS MAP
// A location packs {pc, bank, row, col} the way the DRAM model keys its store.
struct AddressMap {
  static constexpr int kFields = 25;
  uint8_t select[kFields];
  uint16_t hash[4];
  bool hash_enable = true;

  static AddressMap defaults();
  uint32_t location(uint32_t byte_address) const;
  bool apply_register(uint32_t addr, uint32_t data);  // false when addr is not a map register
};

inline int location_pc(uint32_t location) { return int(location >> 24) & 1; }
inline int location_bank(uint32_t location) { return int(location >> 20) & 15; }
inline int location_row(uint32_t location) { return int(location >> 5) & 0x7fff; }
inline int location_col(uint32_t location) { return int(location) & 31; }

// AXI RULES
uint8_t expected_response(const AxiAddress& address);
uint32_t beat_address(const AxiAddress& address, unsigned beat);
std::string block_text(const Block& block);

// REFERENCE MODEL
class RefModel : public Listener {
 public:
  using Reporter = std::function<void(const std::string& text)>;

  struct Stats {
    uint64_t writes = 0;          // OKAY write beats
    uint64_t reads = 0;           // OKAY read beats checked
    uint64_t error_beats = 0;     // error read beats checked
    uint64_t b_responses = 0;
    uint64_t failures = 0;
    size_t most_orders = 1;       // largest number of write orders kept for one block
  };

  explicit RefModel(Reporter reporter = nullptr) : reporter_(std::move(reporter)) { clear(); }
  void set_reporter(Reporter reporter) { reporter_ = std::move(reporter); }

  void on_reset(uint64_t cycle) override;
  void on_aw(uint64_t cycle, int port, const AxiWriteBurst& burst) override;
  void on_w(uint64_t cycle, int port, const AxiWriteBurst& burst, int beat) override;
  void on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst* burst) override;
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;
  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override;
  void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override;

  // Reports the oldest burst of each port still waiting for B or R
  void check_drained();

  const Stats& stats() const { return stats_; }
  const std::vector<std::string>& first_failures() const { return first_failures_; }
  const AddressMap& map() const { return map_; }
  std::string summary() const;

 private:
  static constexpr uint64_t kNone = ~uint64_t(0);

  struct WriteBeat {
    int port = 0;
    uint32_t location = 0;
    Block data{};
    uint32_t strobe = 0;
    uint64_t aw = kNone, w = kNone, b = kNone;
    std::vector<uint64_t> before;   // writes that must precede this one
  };

  // One possible state of a block's write order. Writes in a layer form one observed step whose
  // inner order is still open, and pending writes come after every layer.
  struct Layer {
    std::vector<uint64_t> writes;
    Block value{};
  };
  struct Order {
    Block base{};
    uint64_t base_position = 0;
    std::vector<Layer> layers;
    std::vector<uint64_t> pending;
    std::map<unsigned, uint64_t> seen;  // port * 64 + id -> position last observed
  };

  struct ReadWait {
    int port;
    uint8_t id;
    uint64_t ar;
  };
  struct BlockState {
    std::vector<Order> orders;
    std::vector<uint64_t> writes;     // every write still live in some order
    std::vector<ReadWait> reads;      // read beats between AR and R
    std::deque<WriteBeat> recent;     // last writes, settled or not, for failure reports
  };

  struct WriteBurstState {
    uint64_t serial = 0;
    AxiAddress address;
    uint8_t resp = 0;
    uint64_t aw = 0;
    unsigned w_done = 0;
    std::vector<uint64_t> beats;
  };
  struct ReadBurstState {
    uint64_t serial = 0;
    AxiAddress address;
    uint8_t resp = 0;
    uint64_t ar = 0;
    unsigned r_done = 0;
  };
  struct Port {
    std::deque<WriteBurstState> writes;   // AW order
    std::deque<ReadBurstState> reads;     // AR order
    bool in_burst = false;                // a burst has started on R and not ended
    uint64_t burst_serial = 0;
    std::unordered_map<uint32_t, uint64_t> last_write;   // location -> last write beat by W order
  };

  struct Observation {
    int port;
    uint8_t id;
    uint64_t ar, r;
    const Block* seen;
  };

  void clear();
  void fail(const std::string& text);
  std::string history(uint32_t location) const;

  bool observe(uint32_t location, const Observation& read, bool commit);
  void expand(const BlockState& state, const Order& order, const Observation& read,
              std::vector<Order>& out, bool& overflow) const;
  bool peel(const Block& from, const Block& to, const std::vector<uint64_t>& set) const;
  void subsets(const std::vector<uint64_t>& set, const std::vector<bool>& required,
               const std::vector<bool>& allowed, const std::function<void(const std::vector<uint64_t>&,
                                                                          const std::vector<uint64_t>&)>& visit,
               bool& overflow) const;
  void compact(uint32_t location, uint64_t now);
  void deduplicate(std::vector<Order>& orders) const;
  std::vector<Block> candidates(const BlockState& state, uint64_t r) const;

  Reporter reporter_;
  AddressMap map_;
  Port ports_[kNumPorts];
  std::unordered_map<uint32_t, BlockState> blocks_;
  std::unordered_map<uint64_t, WriteBeat> writes_;
  uint64_t next_write_ = 1;
  Stats stats_;
  std::vector<std::string> first_failures_;   // kept for the end-of-test summary
  // Past these the model cannot check a block and reports it
  size_t order_limit_ = 4096;
  size_t subset_limit_ = 1u << 16;
};

}  // namespace sbm
