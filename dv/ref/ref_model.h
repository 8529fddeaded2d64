#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "harness.h"
#include "secded.h"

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

// PATROL SCRUB WALK
// Step s of a pseudo-channel's walk: the column counts fastest, then the bank, then the row
constexpr uint32_t kScrubSteps = 32u * 16u * 32768u;
inline uint32_t scrub_location(int pc, uint32_t step) {
  step %= kScrubSteps;
  return uint32_t(pc) << 24 | (step >> 5 & 15) << 20 | (step >> 9) << 5 | (step & 31);
}
inline uint32_t scrub_step(uint32_t location) {
  return uint32_t(location_row(location)) << 9 | uint32_t(location_bank(location)) << 5 | uint32_t(location_col(location));
}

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
    size_t most_states = 1;       // largest number of open states kept for one block
    size_t most_live = 0;         // largest number of unsettled writes of one block
    size_t most_visited = 0;      // largest number of states one check visited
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

  // ECC
  // With ECC on, bits flipped in the DRAM copy of a block decide each read beat of it: a word with
  // one flipped bit reads corrected (CE), a word with two reads as an uncorrectable error (UE) and
  // makes the beat SLVERR. Each word of a SLVERR beat is what the decoder gives it: a UE word as
  // stored, flips included, a CE word corrected and a clean word as stored. Flips are injected only
  // into a block with no write in flight. A full write clears them. A partial write merges over the
  // old data as its read-modify-write read finds it: corrected words and words it covers become
  // clean, and a word with a UE that it does not cover is written poisoned, reading as a UE from
  // then on. A scrub read finds the errors of a block the same way, and writes the block back
  // corrected, poisoning its UE words, when a word has a CE. A write or an injection while reads of
  // the block are in flight is a fault of the test.
  enum EccSource : int { kSourceHost = 0, kSourceRmw = 1, kSourceScrub = 2 };
  struct EccEvent {
    uint64_t cycle = 0;   // R handshake of the beat, or the DRAM data of the scrub, that found it
    uint32_t location = 0;
    int word = 0;
    uint8_t syndrome = 0;
    bool uncorrectable = false;
    int source = kSourceHost;
  };
  struct ScrubOutcome {
    std::vector<EccEvent> events;
    bool write_back = false;
    unsigned poisoned = 0;   // words written back with the poison pattern
    Block image{};           // data of the write-back
  };
  using PoisonHook = std::function<void(uint32_t location, unsigned words)>;

  void set_ecc(bool enabled) { ecc_ = enabled; }
  bool ecc() const { return ecc_; }
  void inject(uint32_t location, const Block& data_xor, uint32_t check_xor, uint64_t cycle);
  void clear_injection(uint32_t location) { set_flips(location, nullptr); }
  bool injected(uint32_t location) const { return flips_.count(location) > 0; }
  // Outcome of each word of a block read from the DRAM, from its flips alone
  std::vector<EccEvent> word_errors(uint32_t location) const;
  // Words that a write with this strobe will write poisoned
  unsigned poison_words(uint32_t location, uint32_t strobe) const;
  unsigned poisoned(uint32_t location) const;
  // Called whenever the words that the DRAM must hold poisoned change for a block
  void set_poison_hook(PoisonHook hook) { poison_hook_ = std::move(hook); }

  // A scrub read of the block whose data came from the DRAM in this cycle
  ScrubOutcome scrub(uint32_t location, uint64_t cycle);
  uint64_t scrubs(int pc) const { return scrubs_[pc]; }
  uint64_t scrub_write_backs(int pc) const { return scrub_write_backs_[pc]; }

  uint64_t corrected(int pc) const { return corrected_[pc]; }
  uint64_t uncorrectable(int pc) const { return uncorrectable_[pc]; }
  const std::vector<EccEvent>& ecc_events() const { return ecc_events_; }
  void clear_ecc_events() { ecc_events_.clear(); }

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

  // A returned read whose place in the write order is still open
  struct SeenRead {
    int port = 0;
    uint8_t id = 0;
    uint64_t ar = 0, r = 0;
    Block value{};
    uint64_t after = 0;   // earlier read of the same port and ID on this block, 0 for none
  };

  // One possible state of a block: the live writes already in the order, the value they leave and
  // the returned reads that still need a later point of the order
  struct Frontier {
    std::vector<uint64_t> included;   // sorted write serials
    Block value{};
    std::vector<uint64_t> waiting;    // sorted read serials
  };

  struct ReadWait {
    int port;
    uint8_t id;
    uint64_t ar;
  };
  struct BlockState {
    std::vector<Frontier> frontiers;
    std::vector<uint64_t> writes;                  // live writes, in W order
    std::unordered_map<uint64_t, SeenRead> seen;   // reads waiting in some frontier
    std::map<unsigned, uint64_t> last_read;        // port * 64 + id -> its last returned read
    std::vector<ReadWait> reads;                   // read beats between AR and R
    std::deque<WriteBeat> recent;                  // last writes, settled or not, for failure reports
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

  struct Search;

  void clear();
  void fail(const std::string& text);
  std::string history(uint32_t location) const;

  bool observe(uint32_t location, const Observation& read, bool commit);
  void compact(uint32_t location, uint64_t now);
  std::vector<Block> candidates(const BlockState& state, uint64_t r) const;

  struct Flips {
    Block data{};        // stored data XOR the value the write order gives
    uint32_t check = 0;  // stored check bits XOR the encoding of the stored data
    unsigned poisoned = 0;
  };
  void merge_flips(uint32_t location, uint32_t strobe, uint64_t cycle, int source);
  void set_flips(uint32_t location, const Flips* flips);
  void count_event(EccEvent event, uint64_t cycle, int source);
  bool check_ecc_beat(int port, uint8_t id, unsigned beat, uint32_t location, const Block& data, uint8_t resp,
                      uint64_t cycle);

  bool ecc_ = false;
  std::unordered_map<uint32_t, Flips> flips_;
  uint64_t corrected_[kNumPc] = {};
  uint64_t uncorrectable_[kNumPc] = {};
  std::vector<EccEvent> ecc_events_;
  uint64_t scrubs_[kNumPc] = {};
  uint64_t scrub_write_backs_[kNumPc] = {};
  PoisonHook poison_hook_;

  Reporter reporter_;
  AddressMap map_;
  Port ports_[kNumPorts];
  std::unordered_map<uint32_t, BlockState> blocks_;
  std::unordered_map<uint64_t, WriteBeat> writes_;
  uint64_t next_write_ = 1;
  uint64_t next_read_ = 1;
  Stats stats_;
  std::vector<std::string> first_failures_;   // kept for the end-of-test summary
  // A check that visits more states than this reports the read as undecided. Compaction past its
  // limit is put off, which loses nothing.
  size_t search_limit_ = 1u << 18;
  size_t compact_limit_ = 1u << 14;
};

}  // namespace sbm
