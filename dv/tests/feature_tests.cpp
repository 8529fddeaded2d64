#include <algorithm>
#include <iterator>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vsbm_top.h"
#include "signal.h"
#include "traffic.h"

namespace sbm {
namespace {

// LOCATION FROM THE MAP REGISTERS
// Written again here from the Address map section, so the test does not lean on the reference
// model alone for where a block lands.
struct MapSetting {
  uint8_t select[AddressMap::kFields];
  uint16_t hash[4];
  bool hash_enable;
};

uint32_t map_location(const MapSetting& map, uint32_t byte_address) {
  uint32_t block = (byte_address >> 5) & ((1u << 25) - 1);
  uint32_t field[AddressMap::kFields];
  for (int index = 0; index < AddressMap::kFields; index++) field[index] = (block >> map.select[index]) & 1u;
  uint32_t row = 0;
  for (int bit = 0; bit < 15; bit++) row |= field[10 + bit] << bit;
  uint32_t col = 0;
  for (int bit = 0; bit < 5; bit++) col |= field[5 + bit] << bit;

  // Bank bit i is ba[0], ba[1], bg[0], bg[1]
  uint32_t bank_bit[4] = {field[3], field[4], field[1], field[2]};
  uint32_t bank = 0;
  for (int i = 0; i < 4; i++) {
    uint32_t fold = map.hash_enable ? uint32_t(__builtin_popcount(row & map.hash[i]) & 1) : 0u;
    bank |= (bank_bit[i] ^ fold) << i;
  }
  return field[0] << 24 | bank << 20 | row << 5 | col;
}

MapSetting default_setting() {
  AddressMap defaults = AddressMap::defaults();
  MapSetting map;
  std::copy(defaults.select, defaults.select + AddressMap::kFields, map.select);
  std::copy(defaults.hash, defaults.hash + 4, map.hash);
  map.hash_enable = defaults.hash_enable;
  return map;
}

void program_map(Harness& h, const MapSetting& map) {
  for (int word = 0; word < 7; word++) {
    uint32_t value = 0;
    for (int slot = 0; slot < 4 && 4 * word + slot < AddressMap::kFields; slot++) {
      value |= uint32_t(map.select[4 * word + slot]) << (8 * slot);
    }
    h.apb_write_ok(reg::kMapSel + 4 * uint32_t(word), value);
  }
  for (int i = 0; i < 4; i++) h.apb_write_ok(reg::kMapHash + 4 * uint32_t(i), map.hash[i]);
  h.apb_write_ok(reg::kMapCtrl, map.hash_enable ? 1 : 0);
}

// ADDRESS MAP AND BANK HASH
// Each round programs a map before initialization: a random permutation with random hash masks,
// the same with HASH_EN clear, the default selects without the hash, and a permutation in which one
// column select repeats another so that pairs of blocks alias. Full writes to random blocks must be
// found in the DRAM store exactly where the map puts them, with nothing stored anywhere else, and a
// mix on those blocks is checked by the reference model.
class MapSelectHash : public CheckedTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    for (int round = 0; round < 4; round++) {
      if (round > 0) h.reset();
      traffic_.clear_sources();

      MapSetting map = default_setting();
      if (round != 2) {
        uint8_t order[AddressMap::kFields];
        for (int i = 0; i < AddressMap::kFields; i++) order[i] = uint8_t(i);
        for (int i = AddressMap::kFields - 1; i > 0; i--) std::swap(order[i], order[draw.below(uint64_t(i) + 1)]);
        std::copy(order, order + AddressMap::kFields, map.select);
        for (int i = 0; i < 4; i++) map.hash[i] = uint16_t(1 + draw.below(0x7fff));
      }
      map.hash_enable = round == 0 || round == 3;
      int unused_bit = -1;
      if (round == 3) {
        int field = 5 + int(draw.below(5));
        int other = 5 + (field - 5 + 1 + int(draw.below(4))) % 5;
        unused_bit = map.select[field];
        map.select[field] = map.select[other];
      }
      program_map(h, map);
      init(h);
      h.note("round %d: HASH_EN %d, hash 0x%04x 0x%04x 0x%04x 0x%04x%s", round, map.hash_enable, map.hash[0],
             map.hash[1], map.hash[2], map.hash[3], unused_bit >= 0 ? ", one column select repeated" : "");

      // Blocks with locations of their own
      std::vector<uint32_t> blocks;
      std::set<uint32_t> locations;
      while (blocks.size() < 64) {
        uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
        if (unused_bit >= 0) addr &= ~(1u << (unused_bit + 5));
        if (locations.insert(map_location(map, addr)).second) blocks.push_back(addr);
      }
      std::map<uint32_t, Block> expected;
      write_all(h, draw, blocks, expected, map);

      // Partners that differ only in the bit the map leaves out, written after the first set
      std::vector<uint32_t> partners;
      if (unused_bit >= 0) {
        for (size_t i = 0; i < 16; i++) partners.push_back(blocks[i] | 1u << (unused_bit + 5));
        write_all(h, draw, partners, expected, map);
      }
      cycles(h, 1500);

      for (const auto& entry : expected) {
        uint32_t location = entry.first;
        Block stored = h.dram().peek(location_pc(location), location_bank(location), location_row(location),
                                     location_col(location));
        expect(h, stored == entry.second, "round %d: pc %d bank %d row %d col %d holds other data than its last write",
               round, location_pc(location), location_bank(location), location_row(location), location_col(location));
      }
      for (uint32_t addr : blocks) {
        expect(h, ref_.map().location(addr) == map_location(map, addr),
               "round %d: the reference model puts 0x%08x elsewhere than the programmed map", round, addr);
      }
      expect(h, h.dram().blocks_stored() == expected.size(), "round %d: the DRAM holds %zu blocks, %zu were written",
             round, h.dram().blocks_stored(), expected.size());

      // Reads of every block and its partner, then a mix on them
      for (size_t i = 0; i < blocks.size(); i++) h.axi(int(i % kNumPorts)).read_incr(uint8_t(i), blocks[i], 1);
      for (size_t i = 0; i < partners.size(); i++) h.axi(int(i % kNumPorts)).read_incr(uint8_t(i), partners[i], 1);
      settle(h, 20000, "reads of the written blocks");
      MixShape shape;
      shape.pool = blocks;
      shape.pool.insert(shape.pool.end(), partners.begin(), partners.end());
      shape.count = 150;
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 8 + uint64_t(round), p, shape));
      settle(h, 50000, "mix on the written blocks");
    }
  }

  void write_all(Harness& h, Draw& draw, const std::vector<uint32_t>& blocks, std::map<uint32_t, Block>& expected,
                 const MapSetting& map) {
    for (size_t i = 0; i < blocks.size(); i++) {
      Block data = draw.block();
      h.axi(int(i % kNumPorts)).write_block(uint8_t(i), blocks[i], data);
      expected[map_location(map, blocks[i])] = data;
    }
    settle(h, 20000, "writes");
  }

  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("map_select_hash", MapSelectHash);

// ARBITRATION CLASSES AND WEIGHTS
// Every access of a round goes to one bank of one pseudo-channel, each at a row of its own, in
// closed mode. The bank serves one request per tRC, so the queue fills and then takes one new beat
// per freed entry. An ACT always goes to the oldest request of the bank, so the order of the ACT
// rows is the order in which the arbiter granted the beats. Rounds of reads test the read arbiter
// and rounds of writes, which only the idle trigger drains, the write arbiter.
//
// Ports of the lower classes start first and keep a backlog, and a port of a higher class joins
// once the queue is full. From then on the arbiter grants exactly one beat in each cycle in which
// it grants, so the lost cycles of every waiting port can be counted from the grant order. The
// counts before the queue filled are not seen and start as a range, which the first grants narrow.
// Each grant is checked against the age promotion rule. In the weight rounds all ports are of
// one class and the grants of the full queue must follow PORT_WEIGHT.
class ArbiterClassOrder : public CheckedTest {
  static constexpr int kFullQueue = 64;
  static constexpr int kPromoteAt = 8;        // lost cycles
  static constexpr int kGrantWithin = 11;     // granting cycles
  static constexpr uint64_t kFullAfter = 100; // cycles from the start of a round
  static constexpr uint64_t kSplitDelay = 16; // AR or W handshake to the beat waiting at the arbiter
  static constexpr uint64_t kFreeLead = 4;    // a freed entry can be granted before its ACT shows
  static constexpr uint64_t kGrantLag = 8;    // and at most this long after its column command

  struct Beat {
    int port;
    int rank;          // 0 normal, 1 high class, 2 urgent
    uint64_t ar = 0;
  };

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeClosed, 8));
    h.apb_write_ok(reg::kPower, reg::power(false, 256));

    for (int round = 0; round < 7; round++) {
      write_ = round >= 4;
      pc_ = int(draw.below(kNumPc));
      bank_ = int(draw.below(kNumBanks));
      beats_.clear();
      order_.clear();
      acts_.clear();
      columns_.clear();
      round_start_ = h.cycle();
      int ports[kNumPorts] = {0, 1, 2, 3};
      for (int i = kNumPorts - 1; i > 0; i--) std::swap(ports[i], ports[draw.below(uint64_t(i) + 1)]);
      uint32_t threshold = uint32_t(1 + draw.below(15));
      h.apb_write_ok(reg::kPortQos, threshold);
      uint32_t high_qos = threshold + uint32_t(draw.below(16 - threshold));
      uint32_t low_qos = uint32_t(draw.below(threshold));

      if (round != 3 && round != 6) {
        h.apb_write_ok(reg::kPortWeight, 0x1111);
        // Round 0: one urgent port joins three normal ones. Round 1: a high class port instead.
        // Round 2: a high class port joins, then an urgent one. Rounds 4 and 5 repeat rounds 0 and
        // 1 with writes. Round 6 repeats the weights of round 3 with writes.
        int late = ports[3];
        int second = ports[2];
        int normals = round == 2 ? 2 : 3;
        for (int i = 0; i < normals; i++) send(h, draw, ports[i], round == 2 ? 64 : 48, low_qos, 0);
        bool urgent = round == 0 || round == 4;
        if (urgent) h.set_port_urgent(1u << late);
        cycles(h, 120);
        if (round == 2) {
          send(h, draw, late, 24, high_qos, 1);
          cycles(h, 100);
          h.set_port_urgent(1u << second);
          send(h, draw, second, 24, low_qos, 2);
        } else {
          send(h, draw, late, 24, urgent ? low_qos : high_qos, urgent ? 2 : 1);
        }
        settle(h, 20000, "round");
        drained(h);
        h.set_port_urgent(0);
        check_promotion(h, round);
        if (round == 2) check_backlog(h, round, second);
        check_backlog(h, round, late);
      } else {
        unsigned weight[kNumPorts];
        uint32_t value = 0;
        for (int i = 0; i < kNumPorts; i++) {
          weight[ports[i]] = unsigned(i + 1);
          value |= uint32_t(i + 1) << (4 * ports[i]);
        }
        h.apb_write_ok(reg::kPortWeight, value);
        for (int p = 0; p < kNumPorts; p++) send(h, draw, p, 64, low_qos, 0);
        settle(h, 30000, "round");
        drained(h);
        check_weights(h, weight);
        h.apb_write_ok(reg::kPortWeight, 0x1111);
      }
      expect(h, order_.size() == beats_.size(), "round %d: %zu ACT matched to %zu accesses", round, order_.size(),
             beats_.size());
      cycles(h, 50);
    }
  }

  // A write has its B once it is queued, so the ports drain before the bank has served every beat
  void drained(Harness& h) {
    for (int i = 0; i < 20000 && columns_.size() < beats_.size(); i++) cycles(h, 1);
  }

  void send(Harness& h, Draw& draw, int port, int count, uint32_t qos, int rank) {
    for (int i = 0; i < count; i++) {
      int row = 0;
      do {
        row = int(draw.below(kNumRows));
      } while (beats_.count(row));
      beats_[row] = Beat{port, rank};
      AxiAddress address;
      address.id = uint8_t(draw.below(kIdCount));
      address.addr = page_address(pc_, bank_, row, int(draw.below(kNumCols)));
      address.qos = uint8_t(qos);
      if (write_) {
        AxiWriteBurst burst;
        burst.address = address;
        burst.data.push_back(draw.block());
        burst.strobe.push_back(0xffffffffu);
        h.axi(port).write(burst);
      } else {
        AxiReadBurst burst;
        burst.address = address;
        h.axi(port).read(burst);
      }
    }
  }

  // The late port must have met lower class beats still waiting after its last grant
  void check_backlog(Harness& h, int round, int port) {
    size_t last = 0;
    bool found = false;
    for (size_t i = 0; i < order_.size(); i++) {
      if (beats_[order_[i]].port == port) {
        last = i;
        found = true;
      }
    }
    if (!found) {
      h.error("round %d: no ACT for port %d", round, port);
      return;
    }
    int rank = beats_[order_[last]].rank;
    size_t lower_after = 0;
    for (size_t i = last + 1; i < order_.size(); i++) lower_after += beats_[order_[i]].rank < rank;
    expect(h, lower_after >= 16, "round %d: only %zu lower class beats were left after port %d, so its class was not "
           "tested against a backlog", round, lower_after, port);
  }

  // AGE PROMOTION
  enum class Waiting { kNo, kMaybe, kYes };

  // Grant k of a full queue reuses the entry of request k-64, so it falls between that request's
  // ACT and its column command, give or take the pipeline
  Waiting waiting_at(size_t k, int port, const std::vector<size_t>& granted, const std::vector<size_t>& total,
                     const uint64_t arrival[kNumPorts]) const {
    if (granted[port] >= total[port] || arrival[port] == UINT64_MAX) return Waiting::kNo;
    size_t freed = k - kFullQueue;
    uint64_t earliest = acts_[freed] > kFreeLead ? acts_[freed] - kFreeLead : 0;
    uint64_t latest = columns_[freed] + kGrantLag;
    if (earliest >= arrival[port] + kSplitDelay) return Waiting::kYes;
    if (latest < arrival[port]) return Waiting::kNo;
    return Waiting::kMaybe;
  }

  // Each port's lost count is kept as a range. A grant to a port that cannot be promoted must find
  // no waiting port of a higher class and none that is surely promoted, and it shows that every
  // waiting port is below the promotion count.
  void check_promotion(Harness& h, int round) {
    uint64_t settled = round_start_ + kFullAfter;
    size_t start = kFullQueue + size_t(std::count_if(acts_.begin(), acts_.end(),
                                                     [settled](uint64_t c) { return c < settled; }));
    if (columns_.size() != acts_.size() || order_.size() <= start) {
      h.error("round %d: %zu ACT and %zu column commands, no grant of a full queue to check", round, acts_.size(),
              columns_.size());
      return;
    }

    std::vector<size_t> total(kNumPorts, 0), granted(kNumPorts, 0);
    int rank[kNumPorts] = {};
    uint64_t arrival[kNumPorts];
    std::fill(arrival, arrival + kNumPorts, UINT64_MAX);
    for (const auto& [row, beat] : beats_) {
      total[beat.port]++;
      rank[beat.port] = beat.rank;
      arrival[beat.port] = std::min(arrival[beat.port], beat.ar);
    }

    // Ranges at the first checked grant
    int low[kNumPorts] = {}, high[kNumPorts] = {};
    long last_grant[kNumPorts] = {-1, -1, -1, -1};
    for (size_t k = 0; k < start; k++) {
      int port = beats_[order_[k]].port;
      granted[port]++;
      last_grant[port] = long(k);
    }
    for (int p = 0; p < kNumPorts; p++) high[p] = int(std::min<long>(kGrantWithin - 1, long(start) - last_grant[p] - 1));

    size_t class_checked = 0, promoted_grants = 0, violations = 0;
    std::string grants;
    for (size_t k = start; k < order_.size(); k++) {
      int granted_port = beats_[order_[k]].port;
      grants += char('0' + rank[granted_port]);
      Waiting state[kNumPorts];
      for (int p = 0; p < kNumPorts; p++) state[p] = waiting_at(k, p, granted, total, arrival);

      // Class order among ports that are not promoted
      if (high[granted_port] < kPromoteAt) {
        bool lower_waiting = false;
        for (int p = 0; p < kNumPorts; p++) {
          if (p == granted_port) continue;
          if (state[p] == Waiting::kYes && rank[p] > rank[granted_port] && violations++ < 4) {
            h.error("round %d: grant %zu went to port %d (class %d, %d to %d lost cycles) while port %d of class %d "
                    "waited", round, k, granted_port, rank[granted_port], low[granted_port], high[granted_port], p,
                    rank[p]);
          }
          if (state[p] == Waiting::kYes && low[p] >= kPromoteAt && violations++ < 4) {
            h.error("round %d: grant %zu went to port %d, which is not promoted, while port %d waited with %d lost "
                    "cycles", round, k, granted_port, p, low[p]);
          }
          if (state[p] == Waiting::kYes && rank[p] < rank[granted_port]) lower_waiting = true;
          high[p] = std::min(high[p], kPromoteAt - 1);
        }
        class_checked += lower_waiting;
      } else if (low[granted_port] >= kPromoteAt) {
        promoted_grants++;
      }

      // Lost cycles of this granting cycle
      for (int p = 0; p < kNumPorts; p++) {
        if (p == granted_port) {
          low[p] = high[p] = 0;
        } else if (state[p] == Waiting::kYes) {
          low[p]++;
          high[p]++;
          if (low[p] == kGrantWithin && violations++ < 4) {
            h.error("round %d: port %d (class %d) waited %d granting cycles without a grant, up to grant %zu", round,
                    p, rank[p], low[p], k);
          }
        } else if (state[p] == Waiting::kMaybe) {
          low[p] = 0;
          high[p]++;
        } else {
          low[p] = high[p] = 0;
        }
      }
      granted[granted_port]++;
    }

    h.note("round %d: classes in grant order from grant %zu: %s", round, start, grants.c_str());
    h.note("round %d: %zu grants checked against a waiting lower class, %zu grants to surely promoted ports", round,
           class_checked, promoted_grants);
    expect(h, violations == 0, "round %d: %zu grants broke the age promotion rule", round, violations);
    expect(h, class_checked >= 12, "round %d: only %zu grants met a waiting port of a lower class", round,
           class_checked);
    expect(h, promoted_grants >= 3, "round %d: only %zu grants went to surely promoted ports", round, promoted_grants);
  }

  // Grants of the full queue while every port still has beats waiting
  void check_weights(Harness& h, const unsigned weight[kNumPorts]) {
    const size_t window = 60;
    size_t begin = kFullQueue + 8;
    unsigned total_weight = 0;
    for (int p = 0; p < kNumPorts; p++) total_weight += weight[p];
    size_t count[kNumPorts] = {};
    size_t later[kNumPorts] = {};
    for (size_t i = begin; i < order_.size(); i++) {
      int port = beats_[order_[i]].port;
      (i < begin + window ? count : later)[port]++;
    }
    for (int p = 0; p < kNumPorts; p++) {
      double expected = double(window) * weight[p] / total_weight;
      const char* direction = write_ ? "write" : "read";
      h.note("%s weights: port %d weight %u, %zu of %zu grants (expected %.1f), %zu after the window", direction, p,
             weight[p], count[p], window, expected, later[p]);
      expect(h, std::abs(double(count[p]) - expected) <= weight[p] + 2.0,
             "%s port %d with weight %u took %zu of %zu grants of a full queue, expected %.1f", direction, p,
             weight[p], count[p], window, expected);
      expect(h, later[p] > 0, "%s port %d ran out of beats inside the weight window", direction, p);
    }
  }

  void on_ar(uint64_t cycle, int, const AxiReadBurst& burst) override { arrived(cycle, burst.address); }
  void on_w(uint64_t cycle, int, const AxiWriteBurst& burst, int) override { arrived(cycle, burst.address); }

  void arrived(uint64_t cycle, const AxiAddress& address) {
    uint32_t location = map_.location(address.addr);
    if (location_pc(location) != pc_ || location_bank(location) != bank_) return;
    auto found = beats_.find(location_row(location));
    if (found != beats_.end()) found->second.ar = cycle;
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc != pc_ || command.bank != bank_) return;
    if (command.op == DramOp::kAct && beats_.count(command.row)) {
      order_.push_back(command.row);
      acts_.push_back(command.cycle);
    }
    if ((command.op == DramOp::kRd || command.op == DramOp::kWr) && columns_.size() < acts_.size()) {
      columns_.push_back(command.cycle);
    }
  }

  AddressMap map_ = AddressMap::defaults();
  bool write_ = false;
  int pc_ = 0;
  int bank_ = 0;
  std::map<int, Beat> beats_;      // by row
  std::vector<int> order_;         // rows in ACT order
  std::vector<uint64_t> acts_;
  std::vector<uint64_t> columns_;
  uint64_t round_start_ = 0;
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("arb_class_order", ArbiterClassOrder);

// HITS AND A CONFLICT
// Ports 0 to 2 keep 16 reads each on random columns of one page of PC0, and every period port 3
// reads the same bank at another row. Ports 0 to 2 queue nothing for 12 cycles after port 3 queues
// its read, so the hits that follow have their AR at least 8 cycles after it and are younger in
// the queue, while the hits queued before keep the page open over the pause.
class HitsAndConflict {
 public:
  void start(Harness& h, uint64_t seed, int bank, int row, uint64_t period, int victims) {
    draw_ = std::make_unique<Draw>(seed);
    bank_ = bank;
    row_ = row;
    period_ = period;
    left_ = victims;
    next_ = h.cycle() + period / 2;
    pause_until_ = 0;
    active_ = true;
  }
  void stop() { active_ = false; }
  bool victims_left() const { return left_ > 0; }

  void tick(Harness& h) {
    if (!active_) return;
    if (left_ > 0 && h.cycle() >= next_) {
      int other = int(draw_->below(kNumRows));
      if (other == row_) other = (other + 1) % kNumRows;
      h.axi(3).read_incr(uint8_t(draw_->below(kIdCount)), page_address(0, bank_, other, int(draw_->below(kNumCols))), 1);
      pause_until_ = h.cycle() + 12;
      next_ += period_;
      left_--;
    }
    if (h.cycle() < pause_until_) return;
    for (int p = 0; p < 3; p++) {
      while (h.axi(p).reads_outstanding() + h.axi(p).reads_waiting() < 16) {
        h.axi(p).read_incr(uint8_t(draw_->below(kIdCount)), page_address(0, bank_, row_, int(draw_->below(kNumCols))), 1);
      }
    }
  }

 private:
  std::unique_ptr<Draw> draw_;
  int bank_ = 0;
  int row_ = 0;
  uint64_t period_ = 0;
  int left_ = 0;
  uint64_t next_ = 0;
  uint64_t pause_until_ = 0;
  bool active_ = false;
};

// BYPASS AND DISABLE COUNTERS
// Hits and a conflict every 600 cycles as above, at BYPASS_LIMIT 2 and 6. The counters are cleared
// on an idle channel and read once it is idle again. A RD of a beat whose AR came at least 8 cycles
// after a waiting port 3 read bypasses it, so the cycles of such RDs bound CNT_BYPASS from below,
// and the cycles with a column to the bank while a port 3 read waits bound it from above. Port 3
// reads are the only requests another hit can pass, so CNT_DISABLE lies between the number of them
// seen bypassed BYPASS_LIMIT times and the number of them. ACT, hit and bus counts must match the
// DFI exactly. Each round has 12 port 3 reads in make test and 24 in the _long test of make
// regress.
template <int kVictims>
class CounterBypassDisable : public CheckedTest {
  struct Victim {
    uint64_t ar;
    uint32_t location;
    unsigned count = 0;
    bool served = false;
  };

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    const unsigned limits[2] = {2, 6};
    for (int round = 0; round < 2; round++) {
      unsigned limit = limits[round];
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, limit));
      bank_ = int(draw.below(kNumBanks));
      int row = int(draw.below(kNumRows));
      h.apb_write_ok(reg::kCtrl, reg::kCtrlCntClear);
      clear();
      counting_ = true;

      driver_.start(h, h.seed() * 16 + uint64_t(round), bank_, row, 600, kVictims);
      while (driver_.victims_left()) cycles(h, 1);
      cycles(h, 600);
      driver_.stop();
      settle(h, 20000, "traffic");
      cycles(h, 300);
      counting_ = false;
      compare(h, round, limit);
    }
  }

  void stepped(Harness& h) override { driver_.tick(h); }

  void clear() {
    outstanding_.clear();
    victims_.clear();
    sure_.clear();
    possible_.clear();
    for (int pc = 0; pc < kNumPc; pc++) {
      busy_[pc] = 0;
      for (int bank = 0; bank < kNumBanks; bank++) {
        act_[pc][bank] = hit_[pc][bank] = 0;
      }
    }
  }

  void compare(Harness& h, int round, unsigned limit) {
    for (int pc = 0; pc < kNumPc; pc++) {
      for (int bank = 0; bank < kNumBanks; bank++) {
        uint32_t offset = 64 * uint32_t(pc) + 4 * uint32_t(bank);
        uint32_t act = h.apb_read(reg::kCntAct + offset);
        uint32_t hit = h.apb_read(reg::kCntHit + offset);
        expect(h, act == act_[pc][bank], "round %d: CNT_ACT[%d][%d] reads %u, %llu ACT on the DFI", round, pc, bank,
               act, (unsigned long long)act_[pc][bank]);
        expect(h, hit == hit_[pc][bank], "round %d: CNT_HIT[%d][%d] reads %u, %llu hits on the DFI", round, pc, bank,
               hit, (unsigned long long)hit_[pc][bank]);
      }
      uint32_t busy = h.apb_read(reg::kCntBusy + 16 * uint32_t(pc));
      expect(h, busy == busy_[pc], "round %d: CNT_BUSY[%d] reads %u, %llu data phases on the DFI", round, pc, busy,
             (unsigned long long)busy_[pc]);
    }

    uint32_t bypass = h.apb_read(reg::kCntBypass);
    uint32_t disable = h.apb_read(reg::kCntDisable);
    size_t limited = size_t(std::count_if(victims_.begin(), victims_.end(),
                                          [limit](const Victim& v) { return v.count >= limit; }));
    unsigned worst = 0;
    for (const auto& v : victims_) worst = std::max(worst, v.count);
    h.note("round %d, limit %u: CNT_BYPASS %u (DFI %zu to %zu), CNT_DISABLE %u (DFI %zu to %zu), most bypasses seen %u",
           round, limit, bypass, sure_.size(), possible_.size(), disable, limited, victims_.size(), worst);
    expect(h, bypass >= sure_.size() && bypass <= possible_.size(),
           "round %d: CNT_BYPASS[0] reads %u, the DFI shows %zu cycles with a bypass and %zu cycles that could have one",
           round, bypass, sure_.size(), possible_.size());
    expect(h, disable >= limited && disable <= victims_.size(),
           "round %d: CNT_DISABLE[0] reads %u, %zu reads were seen bypassed %u times and %zu could be bypassed", round,
           disable, limited, limit, victims_.size());
    expect(h, sure_.size() >= 10 && limited >= 1, "round %d: only %zu bypass cycles and %zu limited reads, the "
           "counters were not exercised", round, sure_.size(), limited);
    uint32_t bypass_other = h.apb_read(reg::kCntBypass + 16);
    uint32_t disable_other = h.apb_read(reg::kCntDisable + 16);
    expect(h, bypass_other == 0 && disable_other == 0,
           "round %d: CNT_BYPASS[1] %u and CNT_DISABLE[1] %u with no traffic in PC1", round, bypass_other, disable_other);
    for (const auto& v : victims_) {
      expect(h, v.served, "round %d: a port 3 read with AR at cycle %llu got no RD", round, (unsigned long long)v.ar);
    }
  }

  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override {
    if (!counting_) return;
    uint32_t location = map_.location(burst.address.addr);
    outstanding_[location].push_back(cycle);
    if (port == 3) victims_.push_back(Victim{cycle, location});
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc < 0) return;
    int pc = command.pc, bank = command.bank;
    if (command.op == DramOp::kAct) {
      open_row_[pc][bank] = command.row;
      first_[pc][bank] = true;
      if (counting_) act_[pc][bank]++;
      return;
    }
    if (command.op != DramOp::kRd && command.op != DramOp::kWr) return;
    bool first = first_[pc][bank];
    first_[pc][bank] = false;
    if (!counting_) return;
    busy_[pc] += 2;
    if (!first) hit_[pc][bank]++;
    if (pc != 0 || bank != bank_ || command.op != DramOp::kRd) return;

    int row = open_row_[pc][bank];
    for (const auto& v : victims_) {
      if (!v.served) possible_.insert(command.cycle);
    }
    uint32_t location = uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(row) << 5 | uint32_t(command.col);
    auto found = outstanding_.find(location);
    if (found == outstanding_.end() || found->second.empty()) return;
    uint64_t ar = found->second.front();
    found->second.pop_front();
    for (auto& v : victims_) {
      if (v.served) continue;
      if (location_row(v.location) != row && ar >= v.ar + 8) {
        v.count++;
        sure_.insert(command.cycle);
      }
    }
    for (auto& v : victims_) {
      if (!v.served && v.location == location && v.ar == ar) v.served = true;
    }
  }

  HitsAndConflict driver_;
  AddressMap map_ = AddressMap::defaults();
  bool counting_ = false;
  int bank_ = 0;
  std::map<uint32_t, std::deque<uint64_t>> outstanding_;
  std::vector<Victim> victims_;
  std::set<uint64_t> sure_;
  std::set<uint64_t> possible_;
  int open_row_[kNumPc][kNumBanks] = {};
  bool first_[kNumPc][kNumBanks] = {};
  uint64_t act_[kNumPc][kNumBanks] = {};
  uint64_t hit_[kNumPc][kNumBanks] = {};
  uint64_t busy_[kNumPc] = {};
  uint64_t budget() const override { return 400000; }
};
using CounterBypassDisableShort = CounterBypassDisable<12>;
using CounterBypassDisableLong = CounterBypassDisable<24>;
SBM_REGISTER_TEST("counters_bypass", CounterBypassDisableShort);
SBM_REGISTER_TEST("counters_bypass_long", CounterBypassDisableLong);

// ACTIVITY AND POWER COMMANDS SEEN AT THE PORTS AND THE DFI
class ActivityLog : public Listener {
 public:
  void on_reset(uint64_t) override { *this = ActivityLog(); }
  void on_aw(uint64_t cycle, int, const AxiWriteBurst&) override { touch(cycle); }
  void on_w(uint64_t cycle, int, const AxiWriteBurst&, int) override { touch(cycle); }
  void on_b(uint64_t cycle, int, uint8_t, uint8_t, const AxiWriteBurst*) override { touch(cycle); }
  void on_ar(uint64_t cycle, int, const AxiReadBurst&) override { touch(cycle); }
  void on_r(uint64_t cycle, int, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst*, int) override {
    touch(cycle);
  }
  void on_dram_cmd(const DramCommand& command) override {
    if (command.op == DramOp::kRd || command.op == DramOp::kWr) touch(command.cycle);
    if (command.op == DramOp::kPde) pde.push_back(command.cycle);
    if (command.op == DramOp::kPdx) pdx.push_back(command.cycle);
    if (command.op == DramOp::kRefAb) last_refab = command.cycle;
  }
  void touch(uint64_t cycle) { last_activity = std::max(last_activity, cycle); }

  uint64_t last_activity = 0;
  uint64_t last_refab = 0;
  std::vector<uint64_t> pde;
  std::vector<uint64_t> pdx;
};

// IDLE COUNT BEFORE POWER-DOWN
// After a burst of traffic the first PDE must come PD_IDLE cycles after the last port handshake or
// column, plus at most the close of the open pages and one refresh in progress. With PD_ENABLE
// clear a long idle stretch must not power down, and setting PD_ENABLE afterwards must start the
// entry at once, because the idle cycles were counted meanwhile.
class PdIdleEntry : public CheckedTest {
  static constexpr uint64_t kEntrySlack = 130;   // tRFCpb, tRP and the command pipeline

  void start(Harness& h) override {
    h.add_listener(&log_);
    CheckedTest::start(h);
  }

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    std::vector<uint32_t> pool;
    for (int i = 0; i < 48; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    MixShape shape;
    shape.pool = pool;
    shape.count = 30;
    const uint32_t idles[4] = {24, uint32_t(40 + draw.below(200)), 600, uint32_t(1 + draw.below(8))};
    for (int round = 0; round < 4; round++) {
      uint32_t idle = idles[round];
      h.apb_write_ok(reg::kPower, reg::power(true, idle));
      burst(h, shape, round);
      auto entered = [this] { return !log_.pde.empty() && log_.pde.back() > log_.last_activity; };
      for (uint64_t i = 0; i < idle + kEntrySlack + 200 && !entered(); i++) cycles(h, 1);
      uint64_t last = log_.last_activity;
      if (!entered()) {
        h.error("PD_IDLE %u: no PDE within %llu cycles of the last activity", idle,
                (unsigned long long)(h.cycle() - last));
        continue;
      }
      uint64_t pde = *std::upper_bound(log_.pde.begin(), log_.pde.end(), last);
      size_t exits = log_.pdx.size();
      uint32_t status = h.apb_read(reg::kStatus);
      h.note("PD_IDLE %u: PDE %llu cycles after the last activity", idle, (unsigned long long)(pde - last));
      expect(h, pde + 3 >= last + idle, "PD_IDLE %u: PDE %llu cycles after the last activity", idle,
             (unsigned long long)(pde - last));
      expect(h, pde <= last + idle + kEntrySlack, "PD_IDLE %u: PDE %llu cycles after the last activity", idle,
             (unsigned long long)(pde - last));
      expect(h, log_.pdx.size() > exits || (status & reg::kStatusPdActive),
             "PD_IDLE %u: STATUS 0x%x after PDE, PD_ACTIVE clear", idle, status);
    }

    // Disabled, then enabled on a channel that has been idle long enough
    h.apb_write_ok(reg::kPower, reg::power(false, 64));
    burst(h, shape, 9);
    size_t entries = log_.pde.size();
    cycles(h, 3000);
    expect(h, log_.pde.size() == entries, "%zu PDE in 3,000 idle cycles with PD_ENABLE clear",
           log_.pde.size() - entries);
    uint32_t status = h.apb_read(reg::kStatus);
    expect(h, !(status & reg::kStatusPdActive), "STATUS 0x%x with PD_ENABLE clear", status);
    h.apb_write_ok(reg::kPower, reg::power(true, 64));
    uint64_t enabled = h.cycle() - 1;
    for (uint64_t i = 0; i < kEntrySlack + 100 && log_.pde.size() == entries; i++) cycles(h, 1);
    expect(h, log_.pde.size() > entries && log_.pde[entries] <= enabled + kEntrySlack,
           "PD_ENABLE set after 3,000 idle cycles: %s", log_.pde.size() > entries ? "PDE late" : "no PDE");
    if (log_.pde.size() > entries) {
      h.note("PDE %llu cycles after PD_ENABLE was set on an idle channel", (unsigned long long)(log_.pde[entries] - enabled));
    }

    // An access in power-down wakes the channel
    h.axi(int(draw.below(kNumPorts))).read_incr(1, pool[0], 1);
    settle(h, 2000, "read in power-down");
    expect(h, log_.pdx.size() > 0, "no PDX after an access in power-down");
  }

  void burst(Harness& h, const MixShape& shape, int salt) {
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 16 + uint64_t(salt), p, shape));
    settle(h, 20000, "burst");
  }

  ActivityLog log_;
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("pd_idle_entry", PdIdleEntry);

// RESET IN POWER STATES AND DURING INITIALIZATION
// Reset lands in power-down, during power-down entry and exit, during the init handshake with the
// PHY and during the init table. In the first cycle after each reset the test reads STATUS and
// raises a read and a write on every port. No AXI transfer may be accepted before the new init
// table has run with its last wait, and blocks written before the reset read zero.
class ResetPowerInit : public CheckedTest {
  void start(Harness& h) override {
    h.add_listener(&log_);
    CheckedTest::start(h);
  }

  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool;
    for (int i = 0; i < 32; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    MixShape shape;
    shape.pool = pool;
    shape.count = 40;
    init(h);

    const char* cases[5] = {"in power-down", "during power-down entry", "during power-down exit",
                            "during the PHY init handshake", "during the init table"};
    for (int round = 0; round < 10; round++) {
      int which = round % 5;
      if (which <= 2) {
        h.apb_write_ok(reg::kPower, reg::power(true, 16));
        for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 32 + uint64_t(round), p, shape));
        settle(h, 20000, "traffic");
        if (which == 1) {
          cycles(h, 14 + draw.below(8));
        } else {
          bool asleep = h.wait_until([&h] { return h.dram().in_power_down(); }, 2000);
          expect(h, asleep, "round %d: no power-down within 2,000 cycles with PD_IDLE 16", round);
          cycles(h, draw.below(40));
          if (which == 2) {
            h.axi(int(draw.below(kNumPorts))).read_incr(2, pool[draw.below(pool.size())], 1);
            cycles(h, 1 + draw.below(6));
          }
        }
      } else {
        h.start_init();
        if (which == 3) {
          cycles(h, 1 + draw.below(6));
        } else {
          h.wait_until([&h] { return h.dram().initialized(); }, 2000);
          cycles(h, draw.below(h.timing().xs / 4 + 300));
        }
      }
      bool powered_down = h.dram().in_power_down();
      reset_and_access(h, draw, pool, round, cases[which]);
      if (which == 0) expect(h, powered_down, "round %d: the reset did not land in power-down", round);

      // Rounds 3 and 4 start their init themselves, after the reset that follows
      if (which == 2 || which == 3) continue;
      bool automatic = draw.below(2) != 0;
      h.set_init_auto_start(automatic);
      if (automatic) {
        if (!h.wait_init_done()) throw TestAbort{"initialization after reset did not complete"};
      } else {
        init(h);
      }
      h.set_init_auto_start(false);
      settle(h, 20000, "accesses of the first cycle after reset");
      expect(h, first_handshake_ >= log_.last_refab + kTableTail,
             "round %d: AXI transfer accepted at cycle %llu, the last init REFAB was at cycle %llu", round,
             (unsigned long long)first_handshake_, (unsigned long long)log_.last_refab);
    }

    MixShape reads = shape;
    reads.write = 0.2;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 32 + 99, p, reads));
  }

  void reset_and_access(Harness& h, Draw& draw, const std::vector<uint32_t>& pool, int round, const char* where) {
    h.note("round %d: reset %s", round, where);
    traffic_.clear_sources();
    h.reset(int(draw.below(12)) + 1);
    uint64_t released = h.cycle();
    first_handshake_ = ~uint64_t(0);
    for (int p = 0; p < kNumPorts; p++) {
      h.axi(p).read_incr(uint8_t(p), pool[draw.below(pool.size())], 1);
      h.axi(p).write_block(uint8_t(p + 8), pool[draw.below(pool.size())], draw.block());
    }
    uint32_t status = 0xffffffffu;
    bool error = h.apb_read(reg::kStatus, status);
    expect(h, !error && status == 0 && h.cycle() == released + 2,
           "round %d: STATUS read in the first cycle after reset gave 0x%x, PSLVERR %d, in %llu cycles", round, status,
           error, (unsigned long long)(h.cycle() - released));
    cycles(h, 100 + draw.below(200));
    expect(h, first_handshake_ == ~uint64_t(0), "round %d: AXI transfer accepted at cycle %llu before initialization",
           round, (unsigned long long)first_handshake_);
  }

  void on_aw(uint64_t cycle, int, const AxiWriteBurst&) override { handshake(cycle); }
  void on_w(uint64_t cycle, int, const AxiWriteBurst&, int) override { handshake(cycle); }
  void on_ar(uint64_t cycle, int, const AxiReadBurst&) override { handshake(cycle); }
  void handshake(uint64_t cycle) { first_handshake_ = std::min(first_handshake_, cycle); }

  // The default table ends with a REFAB and its wait of 504 CK
  static constexpr uint64_t kTableTail = 504 / 4 - 1;
  ActivityLog log_;
  uint64_t first_handshake_ = 0;
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("reset_power_init", ResetPowerInit);

// REFRESH LIMITS
// Postponement and pull-in limits at their ends and in all-bank mode. Page traffic on eight banks
// of each pseudo-channel keeps hits queued, so refresh is postponed, and the DRAM model checks the
// debt at every CK. An idle stretch with power-down off must then pull refresh in to the limit.
// Each round has 6,000 cycles of traffic in make test, about 68 per-bank intervals, and 12,000 in
// the _long test of make regress.
template <uint64_t kTraffic>
class RefreshLimits : public CheckedTest {
  void run(Harness& h) override {
    struct Setting {
      bool all_bank;
      unsigned postpone, pullin;
    };
    const Setting settings[4] = {{false, 1, 16}, {false, 16, 1}, {true, 3, 2}, {true, 16, 16}};
    Draw draw(h.seed());
    for (int round = 0; round < 4; round++) {
      const Setting& s = settings[round];
      if (round > 0) h.reset();
      traffic_.clear_sources();
      refresh_.all_bank = s.all_bank;
      refresh_.postpone_limit = s.postpone;
      refresh_.pullin_limit = s.pullin;
      init(h);
      h.apb_write_ok(reg::kPower, reg::power(false, 256));

      tracking_ = true;
      highest_ = -100;
      for (int p = 0; p < kNumPorts; p++) {
        auto d = std::make_shared<Draw>(h.seed() * 64 + uint64_t(round * 4 + p));
        std::vector<std::array<int, 3>> pages;
        for (int i = 0; i < 4; i++) pages.push_back({i % 2, int(d->below(kNumBanks)), int(d->below(kNumRows))});
        traffic_.set_source(p, [=](Access& access) {
          const auto& page = pages[d->below(pages.size())];
          uint32_t addr = page_address(page[0], page[1], page[2], int(d->below(kNumCols)));
          uint8_t id = uint8_t(d->below(kIdCount));
          access = d->below(5) ? read_access(id, addr) : write_access(*d, id, addr);
          return true;
        });
      }
      cycles(h, kTraffic);
      traffic_.stop();
      settle(h, 20000, "traffic");
      tracking_ = false;
      int64_t busy_high = highest_;

      // Idle with power-down off
      uint64_t quiet = s.all_bank ? 6000 : 3000;
      int64_t lowest[kNumPc] = {0, 0};
      for (uint64_t i = 0; i < quiet; i++) {
        cycles(h, 1);
        for (int pc = 0; pc < kNumPc; pc++) lowest[pc] = std::min(lowest[pc], h.dram().refresh_debt(pc));
      }
      h.note("%s refresh, POSTPONE_LIMIT %u, PULLIN_LIMIT %u: largest debt %lld under traffic, idle debt "
             "down to %lld and %lld", s.all_bank ? "all-bank" : "per-bank", s.postpone, s.pullin, (long long)busy_high,
             (long long)lowest[0], (long long)lowest[1]);
      for (int pc = 0; pc < kNumPc; pc++) {
        expect(h, lowest[pc] <= -int64_t(s.pullin), "round %d: PC%d debt never below %lld while idle, PULLIN_LIMIT %u",
               round, pc, (long long)lowest[pc], s.pullin);
      }
      expect(h, busy_high <= int64_t(s.postpone), "round %d: debt %lld above POSTPONE_LIMIT %u", round,
             (long long)busy_high, s.postpone);
    }
  }

  void stepped(Harness& h) override {
    if (!tracking_) return;
    for (int pc = 0; pc < kNumPc; pc++) highest_ = std::max(highest_, h.dram().refresh_debt(pc));
  }

  bool tracking_ = false;
  int64_t highest_ = 0;
  uint64_t budget() const override { return 400000; }
};
using RefreshLimitsShort = RefreshLimits<6000>;
using RefreshLimitsLong = RefreshLimits<12000>;
SBM_REGISTER_TEST("refresh_limits", RefreshLimitsShort);
SBM_REGISTER_TEST("refresh_limits_long", RefreshLimitsLong);

// INIT TABLE WITHOUT A LAST ENTRY
// All 16 entries are used and none has LAST, so the table must stop after entry 15. The MRS
// entries go to one pseudo-channel or to both.
class InitTableNoLast : public CheckedTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    InitTable table{};
    int entry = 0;
    auto set = [&table, &entry](uint8_t command, uint8_t pc_mask, uint8_t bank, uint16_t addr, uint16_t wait_ck) {
      table[entry].command = command;
      table[entry].pc_mask = pc_mask;
      table[entry].bank = bank;
      table[entry].addr = addr;
      table[entry].wait_ck = wait_ck;
      entry++;
    };
    set(kRowNop, 3, 0, 0, 8);
    set(kRowPrea, 3, 0, 0, 20);
    // The ECC mode bit of MR3 must equal ECC_CTRL.EN, which is clear here
    for (int i = 0; i < 11; i++) {
      uint8_t mask = uint8_t(1 + draw.below(3));
      uint8_t bank = uint8_t(draw.below(16));
      uint16_t addr = uint16_t(draw.below(0x8000));
      if (bank == kEccModeRegister) addr &= uint16_t(~(1u << kEccModeBit));
      set(kRowMrs, mask, bank, addr, uint16_t(12 + draw.below(8)));
    }
    set(kRowRefAb, 3, 0, 0, 504);
    set(kRowRefAb, 3, 0, 0, 504);
    set(kRowNop, 0, 0, 0, uint16_t(1 + draw.below(64)));
    h.program_init_table(table);
    init(h);
    expect(h, h.dram().init_table_done(), "the DRAM model did not see the whole table");
    MixShape shape;
    shape.count = 80;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
  }
};
SBM_REGISTER_TEST("init_table_no_last", InitTableNoLast);

// INIT TABLE WITH EMPTY PSEUDO-CHANNEL MASKS
// PREA, REFAB and MRS entries with PC_MASK 0 sit between ordinary entries, two of them back to
// back, and the LAST entry is one of them. Such an entry places nothing and only waits. The DFI is
// read in every cycle of the table, and each placed entry must come no earlier than the waits of
// every entry since the one placed before it. Accesses offered before INIT_START must not be taken
// before the last wait ends.
class InitEmptyMask : public CheckedTest {
  struct Placed {
    int entry;
    uint64_t wait_after;   // CK from this entry to the next placed one, or to the end of the table
  };

  static bool places(const InitEntry& e) { return e.command != kRowNop && (e.pc_mask & 3) != 0; }

  static const char* command_name(unsigned code) {
    switch (code) {
      case kRowNop: return "NOP";
      case kRowAct: return "ACT";
      case kRowPre: return "PRE";
      case kRowPrea: return "PREA";
      case kRowRefPb: return "REFPB";
      case kRowRefAb: return "REFAB";
      case kRowMrs: return "MRS";
      default: return "a power command";
    }
  }

  void run(Harness& h) override {
    Draw draw(h.seed());
    int entry = 0;
    auto set = [this, &entry](uint8_t command, uint8_t pc_mask, uint8_t bank, uint16_t addr, uint16_t wait_ck) {
      table_[entry].command = command;
      table_[entry].pc_mask = pc_mask;
      table_[entry].bank = bank;
      table_[entry].addr = addr;
      table_[entry].wait_ck = wait_ck;
      entry++;
    };
    auto gap = [&draw] { return uint16_t(8 + draw.below(300)); };
    auto mode = [&draw] { return uint8_t(draw.below(16)); };
    auto opcode = [&draw] { return uint16_t(draw.below(0x8000)); };

    // Waits of empty entries are drawn and need not be whole cycles, and one of them is zero
    set(kRowNop, 3, 0, 0, 16);
    set(kRowPrea, 3, 0, 0, 20);
    set(kRowRefAb, 0, 0, 0, gap());
    set(kRowMrs, 3, mode(), opcode(), 12);
    set(kRowPrea, 0, 0, 0, gap());
    set(kRowMrs, 1, mode(), opcode(), uint16_t(12 + draw.below(8)));
    set(kRowMrs, 0, mode(), opcode(), gap());
    set(kRowRefAb, 0, 0, 0, gap());
    set(kRowMrs, 3, mode(), opcode(), 16);
    set(kRowRefAb, 3, 0, 0, 504);
    set(kRowMrs, 0, mode(), opcode(), gap());
    set(kRowRefAb, 3, 0, 0, 504);
    set(kRowPrea, 0, 0, 0, uint16_t(64 + draw.below(200)));
    table_[entry - 1].last = true;
    set(kRowMrs, 3, mode(), opcode(), 12);
    const int empty[5] = {2, 4, 6, 7, 10};
    table_[empty[draw.below(5)]].wait_ck = 0;
    h.program_init_table(table_);

    // Expected placements and the waits between them
    lead_ = 0;
    for (int index = 0; index < kInitEntries; index++) {
      const InitEntry& e = table_[index];
      if (places(e)) {
        placed_.push_back({index, e.wait_ck});
      } else if (placed_.empty()) {
        lead_ += e.wait_ck;
      } else {
        placed_.back().wait_after += e.wait_ck;
      }
      if (e.last) break;
    }

    // Accesses waiting at every port from before the start
    std::vector<uint32_t> pool;
    for (int i = 0; i < 16; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    for (int p = 0; p < kNumPorts; p++) {
      h.axi(p).write_block(uint8_t(p), pool[draw.below(pool.size())], draw.block());
      h.axi(p).read_incr(uint8_t(p + 8), pool[draw.below(pool.size())], 1);
    }

    h.start_init();
    uint64_t limit = h.cycle() + 20000;
    for (;;) {
      if (next_ == placed_.size() && h.cycle() + 2 >= done_cycle()) break;
      if (h.cycle() >= limit) {
        h.error("init entry %d not placed within 20,000 cycles of INIT_START",
                next_ < placed_.size() ? placed_[next_].entry : -1);
        throw TestAbort{"initialization did not complete"};
      }
      sample_dfi(h);
      cycles(h, 1);
    }
    watching_ = true;

    // STATUS read in the cycle before the last wait ends
    if (h.cycle() + 2 == done_cycle()) {
      uint32_t status = 0;
      bool error = h.apb_read(reg::kStatus, status);
      expect(h, !error && status == reg::kStatusInitStarted,
             "STATUS reads 0x%x in cycle %llu, before the last wait ends at CK %llu", status,
             (unsigned long long)(h.cycle() - 1), (unsigned long long)end_ck_);
    }
    if (!h.wait_init_done()) throw TestAbort{"initialization did not complete"};
    expect(h, h.dram().init_table_done(), "the DRAM model did not see the whole table");
    uint32_t status = 0;
    bool error = h.apb_read(reg::kStatus, status);
    expect(h, !error && status == (reg::kStatusInitStarted | reg::kStatusInitDone), "STATUS reads 0x%x after init",
           status);
    h.note("table of %zu placed entries ended at CK %llu, first AXI handshake in cycle %llu", placed_.size(),
           (unsigned long long)end_ck_, (unsigned long long)first_handshake_);

    MixShape shape;
    shape.pool = pool;
    shape.count = 100;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 8 + 3, p, shape));
  }

  // The first cycle with a CK at or past the end of the last wait
  uint64_t done_cycle() const { return end_ck_ / 4; }

  void sample_dfi(Harness& h) {
    Vsbm_top& top = h.top();
    uint64_t cycle = h.cycle();
    if (top.dfi_cke && !cke_seen_) {
      cke_seen_ = true;
      earliest_ck_ = 4 * cycle + h.timing().xs + lead_;
    }
    unsigned command[kNumPhases];
    bool any = false;
    for (int phase = 0; phase < kNumPhases; phase++) {
      command[phase] = unsigned(get_field(top.dfi_row_cmd, 4u * unsigned(phase), 4));
      any |= command[phase] != kRowNop;
      if (get_field(top.dfi_col_cmd, 2u * unsigned(phase), 2) != kColNop) {
        h.error("column command at phase %d during the init table", phase);
      }
    }
    if (!any) return;

    if (next_ >= placed_.size()) {
      for (int phase = 0; phase < kNumPhases; phase++) {
        if (command[phase] == kRowNop) continue;
        h.error("%s at phase %d after the last placed init entry", command_name(command[phase]), phase);
      }
      return;
    }
    if (!cke_seen_) {
      h.error("init command before dfi_cke rose");
      earliest_ck_ = 0;
    }

    const Placed& step = placed_[next_];
    const InitEntry& e = table_[step.entry];
    for (int phase = 0; phase < kNumPhases; phase++) {
      bool slot = (phase == 0 && (e.pc_mask & 1)) || (phase == 2 && (e.pc_mask & 2));
      unsigned want = slot ? e.command : unsigned(kRowNop);
      if (command[phase] != want) {
        h.error("init entry %d expects %s at phase %d, the DFI carries %s", step.entry, command_name(want), phase,
                command_name(command[phase]));
        continue;
      }
      if (!slot || e.command != kRowMrs) continue;
      unsigned bank = unsigned(get_field(top.dfi_row_bank, 4u * unsigned(phase), 4));
      unsigned addr = unsigned(get_field(top.dfi_row_addr, 15u * unsigned(phase), 15));
      if (bank != e.bank || addr != e.addr) {
        h.error("init entry %d expects MR%u opcode 0x%04x at phase %d, the DFI carries MR%u opcode 0x%04x", step.entry,
                unsigned(e.bank), unsigned(e.addr), phase, bank, addr);
      }
    }

    uint64_t first_ck = 4 * cycle + ((e.pc_mask & 1) ? 0 : 2);
    if (first_ck < earliest_ck_) {
      h.error("init entry %d at CK %llu, %llu CK early for the waits since the entry placed before it", step.entry,
              (unsigned long long)first_ck, (unsigned long long)(earliest_ck_ - first_ck));
    }
    earliest_ck_ = first_ck + step.wait_after;
    end_ck_ = earliest_ck_;
    next_++;
  }

  // Past the cycles read at the DFI, nothing may come before the last wait ends, and no MRS at all
  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (!watching_) return;
    if (command.cycle < done_cycle() || command.op == DramOp::kMrs) {
      harness().error("%s on PC%d after the last placed init entry, the table ends at CK %llu",
                      dram_op_name(command.op), command.pc, (unsigned long long)end_ck_);
    }
  }

  void on_aw(uint64_t cycle, int, const AxiWriteBurst&) override { handshake(cycle); }
  void on_w(uint64_t cycle, int, const AxiWriteBurst&, int) override { handshake(cycle); }
  void on_ar(uint64_t cycle, int, const AxiReadBurst&) override { handshake(cycle); }
  void handshake(uint64_t cycle) {
    if (first_handshake_ == ~uint64_t(0) && (next_ < placed_.size() || cycle < done_cycle())) {
      harness().error("AXI transfer accepted in cycle %llu, before the last init wait ends at CK %llu",
                      (unsigned long long)cycle, (unsigned long long)end_ck_);
    }
    first_handshake_ = std::min(first_handshake_, cycle);
  }

  InitTable table_{};
  std::vector<Placed> placed_;
  uint64_t lead_ = 0;             // CK of the entries before the first placed one
  size_t next_ = 0;               // next placed entry expected on the DFI
  bool cke_seen_ = false;
  uint64_t earliest_ck_ = 0;
  uint64_t end_ck_ = 0;
  bool watching_ = false;
  uint64_t first_handshake_ = ~uint64_t(0);
};
SBM_REGISTER_TEST("init_empty_mask", InitEmptyMask);

// WRITE BATCH WATERMARKS
// Ports 2 and 3 keep 64 reads queued on one bank of PC0, so a read is always eligible and the idle
// trigger never fires. Port 0 adds one full write to other banks of PC0 every 25 cycles, to
// blocks that no read touches, so only the watermark can start a write batch. MIN_READ_BATCH is 1
// and MAX_WRITE_BATCH 64. A write beat is in its queue from at most 8 cycles after its W handshake
// until its WR, which bounds the queue level at every WR: at the first WR of a batch at least
// WQ_HIGH writes may be queued, at every WR more than WQ_LOW, and after the last WR of a batch no
// more than WQ_LOW. WATERMARK is rewritten once under traffic, and batches near the write are not
// checked.
class WatermarkBatch : public CheckedTest {
  struct Levels {
    uint32_t low, high;
  };

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    h.apb_write_ok(reg::kBatch, reg::batch(1, 64));
    levels_ = Levels{4, 20};
    h.apb_write_ok(reg::kWatermark, reg::watermark(levels_.low, levels_.high));
    read_bank_ = int(draw.below(kNumBanks));
    checking_ = true;

    for (int p = 2; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(h.seed() * 8 + uint64_t(p));
      int bank = read_bank_;
      traffic_.set_source(p, [=](Access& access) {
        access = read_access(uint8_t(d->below(kIdCount)),
                             page_address(0, bank, int(d->below(kNumRows)), int(d->below(kNumCols))));
        return true;
      });
    }
    auto d = std::make_shared<Draw>(h.seed() * 8);
    int avoid = read_bank_;
    traffic_.set_source(0, [=](Access& access) {
      int bank = int(d->below(kNumBanks - 1));
      if (bank >= avoid) bank++;
      access = write_access(*d, uint8_t(d->below(kIdCount)),
                            page_address(0, bank, int(d->below(kNumRows)), int(d->below(kNumCols))));
      access.gap = 25;
      return true;
    });

    cycles(h, 8000);
    Levels next{uint32_t(8 + draw.below(8)), uint32_t(30 + draw.below(10))};
    h.apb_write_ok(reg::kWatermark, reg::watermark(next.low, next.high));
    changed_ = h.cycle() - 1;
    previous_ = levels_;
    levels_ = next;
    cycles(h, 10000);
    traffic_.stop();
    checking_ = false;
    settle(h, 40000, "end of traffic");

    h.note("watermarks %u/%u then %u/%u: %llu write batches checked, %llu skipped near the change, %llu WR",
           previous_.low, previous_.high, levels_.low, levels_.high, (unsigned long long)checked_,
           (unsigned long long)skipped_, (unsigned long long)writes_issued_);
    expect(h, checked_ >= 8, "only %llu write batches could be checked", (unsigned long long)checked_);
  }

  uint64_t handshakes_before(uint64_t cycle) const {
    return uint64_t(std::lower_bound(w_cycles_.begin(), w_cycles_.end(), cycle) - w_cycles_.begin());
  }

  Levels levels_at(uint64_t cycle) const { return changed_ && cycle <= changed_ ? previous_ : levels_; }
  bool near_change(uint64_t from, uint64_t to) const {
    return changed_ && from <= changed_ + 30 && to + 30 >= changed_;
  }

  void on_w(uint64_t cycle, int port, const AxiWriteBurst&, int) override {
    if (port == 0) w_cycles_.push_back(cycle);
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc != 0) return;
    if (command.op == DramOp::kRd) {
      if (in_batch_) end_batch();
      in_batch_ = false;
      return;
    }
    if (command.op != DramOp::kWr) return;

    // Queue level at most, before the columns of this cycle
    if (command.cycle != write_cycle_) {
      write_cycle_ = command.cycle;
      writes_before_ = writes_issued_;
    }
    uint64_t upper = handshakes_before(command.cycle) - writes_before_;
    if (!in_batch_) {
      in_batch_ = true;
      batch_start_ = command.cycle;
      start_upper_ = upper;
      low_violation_ = 0;
    }
    if (upper <= levels_at(command.cycle).low && !low_violation_) low_violation_ = command.cycle;
    writes_issued_++;
    last_write_ = command.cycle;
  }

  void end_batch() {
    if (!checking_ || batch_start_ < 2000) return;
    if (near_change(batch_start_, last_write_)) {
      skipped_++;
      return;
    }
    checked_++;
    Levels levels = levels_at(batch_start_);
    uint64_t handshaked = last_write_ >= 11 ? handshakes_before(last_write_ - 11) : 0;
    uint64_t lower_after = handshaked > writes_issued_ ? handshaked - writes_issued_ : 0;
    if (start_upper_ < levels.high) {
      harness().error("write batch at cycle %llu started with at most %llu writes queued, WQ_HIGH %u and reads eligible",
                      (unsigned long long)batch_start_, (unsigned long long)start_upper_, levels.high);
    }
    if (low_violation_) {
      harness().error("write batch from cycle %llu issued a WR at cycle %llu with at most %u writes queued, WQ_LOW %u",
                      (unsigned long long)batch_start_, (unsigned long long)low_violation_, levels.low, levels.low);
    }
    if (lower_after > levels.low) {
      harness().error("write batch from cycle %llu ended at cycle %llu with at least %llu writes queued, WQ_LOW %u",
                      (unsigned long long)batch_start_, (unsigned long long)last_write_,
                      (unsigned long long)lower_after, levels.low);
    }
  }

  bool checking_ = false;
  int read_bank_ = 0;
  Levels levels_{16, 48};
  Levels previous_{16, 48};
  uint64_t changed_ = 0;
  std::vector<uint64_t> w_cycles_;
  uint64_t writes_issued_ = 0;
  uint64_t writes_before_ = 0;
  uint64_t write_cycle_ = 0;
  bool in_batch_ = false;
  uint64_t batch_start_ = 0;
  uint64_t start_upper_ = 0;
  uint64_t low_violation_ = 0;
  uint64_t last_write_ = 0;
  uint64_t checked_ = 0;
  uint64_t skipped_ = 0;
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("watermark_batch", WatermarkBatch);

// BYPASS LIMIT LOWERED UNDER TRAFFIC
// Hits and a conflict every 150 cycles as above. POLICY.BYPASS_LIMIT switches between 15 and 2
// every 1,500 to 2,500 cycles, and each drop waits until a port 3 read has been seen bypassed three
// to six times. A port 3 read seen bypassed twice when the limit drops must not be bypassed again
// once the write has had its cycle, and a port 3 read whose AR follows the drop may be bypassed at
// most twice.
// Bypasses are counted from the DFI as in the counter test, so the count is the smallest one the
// DFI allows.
class BypassLimitLowered : public CheckedTest {
  static constexpr unsigned kHigh = 15;
  static constexpr unsigned kLow = 2;
  static constexpr uint64_t kPipeline = 6;   // cycles from a POLICY write to the first RD chosen after it

  struct Victim {
    uint64_t ar;
    uint32_t location;
    unsigned count = 0;
    unsigned at_drop = 0;      // seen when the limit last dropped
    bool pending_drop = false; // waiting when the limit last dropped
    bool served = false;
  };

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, kHigh));
    bank_ = int(draw.below(kNumBanks));
    driver_.start(h, h.seed() * 16, bank_, int(draw.below(kNumRows)), 150, 1000);

    for (int change = 0; change < 12; change++) {
      cycles(h, 1500 + draw.below(1000));

      // A drop lands while a port 3 read is being bypassed
      if (limit_ == kHigh) {
        unsigned wanted = kLow + 1 + unsigned(draw.below(4));
        for (int i = 0; i < 5000; i++) {
          if (!victims_.empty() && !victims_.back().served && victims_.back().count >= wanted) break;
          cycles(h, 1);
        }
      }
      limit_ = limit_ == kHigh ? kLow : kHigh;
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, limit_));
      changed_ = h.cycle() - 1;
      for (size_t i = 0; i < victims_.size(); i++) {
        Victim& v = victims_[i];
        if (limit_ == kLow) {
          v.pending_drop = !v.served;
          v.at_drop = v.count;
        } else if (!v.served) {
          limits_[i] = kHigh;   // the raised limit applies to the rest of its wait
        }
      }
    }
    cycles(h, 2000);
    driver_.stop();
    settle(h, 20000, "traffic");
    h.note("%llu port 3 reads checked against a lowered limit, %llu waiting at a drop, most bypasses %u",
           (unsigned long long)checked_after_, (unsigned long long)checked_waiting_, worst_);
    expect(h, checked_after_ >= 10 && checked_waiting_ >= 1,
           "only %llu reads after a drop and %llu reads waiting at one with two bypasses were checked",
           (unsigned long long)checked_after_, (unsigned long long)checked_waiting_);
  }

  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override {
    uint32_t location = map_.location(burst.address.addr);
    outstanding_[location].push_back(cycle);
    if (port != 3) return;
    Victim v{cycle, location};
    v.pending_drop = false;
    victims_.push_back(v);
    limits_.push_back(limit_ == kLow && cycle > changed_ + 2 ? kLow : kHigh);
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc != 0 || command.bank != bank_) return;
    if (command.op == DramOp::kAct) open_row_ = command.row;
    if (command.op != DramOp::kRd) return;
    uint32_t location = uint32_t(0) << 24 | uint32_t(bank_) << 20 | uint32_t(open_row_) << 5 | uint32_t(command.col);
    auto found = outstanding_.find(location);
    if (found == outstanding_.end() || found->second.empty()) return;
    uint64_t ar = found->second.front();
    found->second.pop_front();
    for (size_t i = 0; i < victims_.size(); i++) {
      Victim& v = victims_[i];
      if (v.served) continue;
      if (v.location == location && v.ar == ar) {
        v.served = true;
        finish_victim(v, limits_[i]);
        continue;
      }
      if (location_row(v.location) == open_row_ || ar < v.ar + 8) continue;
      v.count++;
      worst_ = std::max(worst_, v.count);
      bool after_drop = limit_ == kLow && command.cycle > changed_ + kPipeline;
      if (after_drop && v.pending_drop && v.at_drop >= kLow) {
        harness().error("port 3 read with AR at cycle %llu was bypassed at cycle %llu after BYPASS_LIMIT dropped to "
                        "%u at cycle %llu, with %u bypasses seen before the drop",
                        (unsigned long long)v.ar, (unsigned long long)command.cycle, kLow,
                        (unsigned long long)changed_, v.at_drop);
      }
    }
  }

  void finish_victim(const Victim& v, unsigned limit) {
    if (v.pending_drop && v.at_drop >= kLow) checked_waiting_++;
    if (limit != kLow) return;
    checked_after_++;
    if (v.count > kLow) {
      harness().error("port 3 read with AR at cycle %llu, after BYPASS_LIMIT dropped to %u, was bypassed %u times",
                      (unsigned long long)v.ar, kLow, v.count);
    }
  }

  void stepped(Harness& h) override { driver_.tick(h); }

  HitsAndConflict driver_;
  AddressMap map_ = AddressMap::defaults();
  int bank_ = 0;
  int open_row_ = -1;
  unsigned limit_ = kHigh;
  uint64_t changed_ = 0;
  std::map<uint32_t, std::deque<uint64_t>> outstanding_;
  std::vector<Victim> victims_;
  std::vector<unsigned> limits_;
  uint64_t checked_after_ = 0;
  uint64_t checked_waiting_ = 0;
  unsigned worst_ = 0;
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("bypass_limit_lowered", BypassLimitLowered);

// WRITES WITH NO STROBE
// Each of 16 blocks gets a full write and, after its B, a write whose strobes are all zero, from
// another port. Both must reach the DFI as their own WR, the second with every mask bit set, and
// the block must read back as the full write left it.
class ZeroStrobeWrite : public CheckedTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    std::vector<uint32_t> blocks;
    std::set<uint32_t> locations;
    while (blocks.size() < 16) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
      if (locations.insert(map_.location(addr)).second) blocks.push_back(addr);
    }
    for (size_t i = 0; i < blocks.size(); i++) h.axi(int(i % kNumPorts)).write_block(uint8_t(i), blocks[i], draw.block());
    settle(h, 20000, "full writes");
    for (size_t i = 0; i < blocks.size(); i++) {
      h.axi(int((i + 1) % kNumPorts)).write_block(uint8_t(i), blocks[i], draw.block(), 0);
    }
    settle(h, 20000, "writes with no strobe");
    cycles(h, 1500);

    for (uint32_t addr : blocks) {
      uint32_t location = map_.location(addr);
      const auto& masks = writes_[location];
      bool expected = masks.size() == 2 && masks[0] == 0xffffffffu && masks[1] == 0;
      expect(h, expected, "block 0x%08x: %zu WR on the DFI, written byte masks 0x%08x then 0x%08x, expected a full "
             "write and then a write of no byte", addr, masks.size(), masks.empty() ? 0u : masks[0],
             masks.size() < 2 ? 0u : masks[1]);
    }
    for (size_t i = 0; i < blocks.size(); i++) h.axi(int((i + 2) % kNumPorts)).read_incr(uint8_t(i), blocks[i], 1);
  }

  void on_dram_data(uint64_t, int pc, int bank, int row, int col, bool write, const Block&, uint32_t mask) override {
    if (!write) return;
    uint32_t location = uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(row) << 5 | uint32_t(col);
    writes_[location].push_back(mask);
  }

  AddressMap map_ = AddressMap::defaults();
  std::map<uint32_t, std::vector<uint32_t>> writes_;   // written byte masks per location, in DFI order
};
SBM_REGISTER_TEST("zero_strobe_write", ZeroStrobeWrite);

// SELF-REFRESH REQUEST EDGES
// SR_REQ written before INIT_START must take effect once INIT_DONE is set, with AXI requests
// raised meanwhile completing after the exit. Under traffic, SR_REQ set and cleared again two to
// six cycles later must still complete the entry within the bound and then exit, because the
// request was seen.
class SrRequestEdges : public CheckedTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool;
    for (int i = 0; i < 64; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));

    // INIT_START is written together with SR_REQ, which a write of INIT_START alone would clear
    h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
    cycles(h, 20);
    h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq | reg::kCtrlInitStart);
    if (!h.wait_init_done()) throw TestAbort{"initialization did not complete"};
    uint64_t done = h.cycle();
    bool entered = h.wait_until([this] { return sre_ > 0; }, kSelfRefreshBound);
    expect(h, entered, "SR_REQ written before INIT_START: no SRE within %llu cycles of INIT_DONE",
           (unsigned long long)kSelfRefreshBound);
    expect(h, first_sre_after_init(), "SRE at cycle %llu, before the wait of the last init entry at cycle %llu ended",
           (unsigned long long)sre_, (unsigned long long)table_end_);
    uint32_t status = h.apb_read(reg::kStatus);
    expect(h, (status & reg::kStatusSrActive) != 0, "STATUS 0x%x in self-refresh requested before init", status);
    h.note("SR_REQ before init: SRE %llu cycles after INIT_DONE was seen", (unsigned long long)(sre_ - std::min(sre_, done)));
    for (int p = 0; p < kNumPorts; p++) {
      h.axi(p).write_block(uint8_t(p), pool[draw.below(pool.size())], draw.block());
      h.axi(p).read_incr(uint8_t(p + 4), pool[draw.below(pool.size())], 1);
    }
    cycles(h, 300);
    h.apb_write_ok(reg::kCtrl, 0);
    settle(h, 5000, "accesses raised in self-refresh");
    expect(h, srx_ > sre_, "no SRX after SR_REQ was cleared");

    MixShape shape;
    shape.pool = pool;
    shape.max_len = 3;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 4, p, shape));
    for (int round = 0; round < 7; round++) {
      cycles(h, 1000 + draw.below(1000));
      uint64_t entries = sre_count_;
      uint64_t exits = srx_count_;
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      uint64_t requested = h.cycle() - 1;
      cycles(h, draw.below(5));
      h.apb_write_ok(reg::kCtrl, 0);
      for (uint64_t i = 0; i < kSelfRefreshBound + 500 && srx_count_ == exits; i++) cycles(h, 1);
      expect(h, sre_count_ > entries && sre_ - requested <= kSelfRefreshBound,
             "round %d: SR_REQ held for a few cycles: %s", round, sre_count_ > entries ? "SRE late" : "no SRE");
      expect(h, srx_count_ > exits, "round %d: no SRX after a short SR_REQ", round);
      if (sre_count_ > entries) {
        h.note("round %d: SRE %llu cycles after a short SR_REQ, SRX %llu cycles after SRE", round,
               (unsigned long long)(sre_ - requested), (unsigned long long)(srx_ - sre_));
      }
    }
    traffic_.stop();
  }

  // The default table ends with a REFAB and its wait of 504 CK, and INIT_DONE follows that wait
  bool first_sre_after_init() const { return sre_ + 1 >= table_end_ + 504 / 4; }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.op == DramOp::kRefAb || command.op == DramOp::kMrs) table_end_ = std::max(table_end_, command.cycle);
    if (command.op == DramOp::kSre) {
      sre_ = command.cycle;
      sre_count_++;
    }
    if (command.op == DramOp::kSrx) {
      srx_ = command.cycle;
      srx_count_++;
    }
  }

  uint64_t table_end_ = 0;
  uint64_t sre_ = 0;
  uint64_t srx_ = 0;
  uint64_t sre_count_ = 0;
  uint64_t srx_count_ = 0;
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("sr_request_edges", SrRequestEdges);

// EVENTS IN THE CYCLE OF A COUNTER CLEAR
// Every counted event lands a fixed number of cycles before its command shows on the DFI, and a
// clear drops what was counted before and in its own cycle. That number is not given, so the test
// keeps every offset that explains the counts after one clear and requires one offset to explain
// every clear of the run, for the ACT, hit and busy counters alike.
class CountersClearCycle : public CheckedTest {
  static constexpr int kMaxOffset = 32;

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, 8));
    std::vector<uint32_t> pool;
    for (int i = 0; i < 96; i++) {
      uint32_t base = block_address(draw.below(uint64_t(1) << 25));
      for (int col = 0; col < 4; col++) pool.push_back(column_address(base, int(draw.below(kNumCols))));
    }
    MixShape shape;
    shape.pool = pool;
    shape.max_len = 1;

    std::set<int> common;
    for (int offset = 0; offset <= kMaxOffset; offset++) common.insert(offset);
    for (int round = 0; round < 8; round++) {
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 32 + uint64_t(round), p, shape));
      cycles(h, 200 + draw.below(400));
      h.apb_write_ok(reg::kCtrl, reg::kCtrlCntClear);
      uint64_t clear = h.cycle() - 1;
      cycles(h, 100 + draw.below(800));
      traffic_.stop();
      settle(h, 20000, "traffic after a clear");
      cycles(h, 200);

      uint64_t counted[3] = {0, 0, 0};
      for (int pc = 0; pc < kNumPc; pc++) {
        for (int bank = 0; bank < kNumBanks; bank++) {
          counted[0] += h.apb_read(reg::kCntAct + 64 * uint32_t(pc) + 4 * uint32_t(bank));
          counted[1] += h.apb_read(reg::kCntHit + 64 * uint32_t(pc) + 4 * uint32_t(bank));
        }
        counted[2] += h.apb_read(reg::kCntBusy + 16 * uint32_t(pc));
      }

      static const char* const kNames[3] = {"CNT_ACT", "CNT_HIT", "CNT_BUSY"};
      for (int kind = 0; kind < 3; kind++) {
        std::set<int> fits;
        for (int offset = 0; offset <= kMaxOffset; offset++) {
          if (events_after(kind, clear + 1 + uint64_t(offset)) == counted[kind]) fits.insert(offset);
        }
        h.note("round %d: %s sums to %llu, %zu events on the DFI from the clear on, offsets that fit: %s", round,
               kNames[kind], (unsigned long long)counted[kind], size_t(events_after(kind, clear)),
               describe(fits).c_str());
        expect(h, !fits.empty(), "round %d: no offset up to %d cycles explains %s after a clear", round, kMaxOffset,
               kNames[kind]);
        std::set<int> kept;
        std::set_intersection(common.begin(), common.end(), fits.begin(), fits.end(),
                              std::inserter(kept, kept.begin()));
        common = kept;
      }
      expect(h, events_after(0, clear) > 0 && events_after(1, clear) > 0, "round %d: no ACT or no hit after the clear",
             round);
    }
    h.note("offsets that explain every clear: %s", describe(common).c_str());
    expect(h, !common.empty(), "no single offset explains the counters after every clear");
  }

  // Events whose command shows on the DFI at or after the cycle
  uint64_t events_after(int kind, uint64_t cycle) const {
    const std::vector<uint64_t>& list = events_[kind];
    return uint64_t(list.end() - std::lower_bound(list.begin(), list.end(), cycle));
  }

  static std::string describe(const std::set<int>& offsets) {
    std::string text;
    for (int offset : offsets) text += (text.empty() ? "" : " ") + std::to_string(offset);
    return text.empty() ? "none" : text;
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc < 0) return;
    if (command.op == DramOp::kAct) {
      events_[0].push_back(command.cycle);
      opened_[command.pc][command.bank] = true;
    }
    if (command.op == DramOp::kRd || command.op == DramOp::kWr) {
      if (!opened_[command.pc][command.bank]) events_[1].push_back(command.cycle);
      opened_[command.pc][command.bank] = false;
      events_[2].push_back(command.cycle);
      events_[2].push_back(command.cycle);
    }
  }

  std::vector<uint64_t> events_[3];   // ACT, hit, busy phase
  bool opened_[kNumPc][kNumBanks] = {};
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("counters_clear_cycle", CountersClearCycle);

// NO POWER-DOWN WHILE SELF-REFRESH IS REQUESTED
// SR_REQ is written around the moment the idle count would place PDE, sometimes after it, and
// under traffic, and held for a while in self-refresh. A PDE already on its way may still show in
// the first cycles after the write. From then until SR_REQ is cleared no PDE may come.
class PdBlockedBySrRequest : public CheckedTest {
  static constexpr uint64_t kSelfRefreshBound = 3000;
  static constexpr uint64_t kCommandDelay = 4;

  void start(Harness& h) override {
    h.add_listener(&log_);
    CheckedTest::start(h);
  }

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    std::vector<uint32_t> pool;
    for (int i = 0; i < 48; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    MixShape shape;
    shape.pool = pool;
    shape.count = 20;
    int before_pde = 0, in_power_down = 0;
    for (int round = 0; round < 9; round++) {
      uint32_t idle = uint32_t(8 + draw.below(120));
      h.apb_write_ok(reg::kPower, reg::power(true, idle));
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 16 + uint64_t(round), p, shape));
      bool loaded = round % 3 == 2;
      if (loaded) {
        cycles(h, 50 + draw.below(200));
      } else {
        settle(h, 20000, "burst");
        cycles(h, idle + draw.below(120));
      }

      size_t entries = log_.pde.size();
      size_t self_refreshes = sre_.size();
      bool powered_down = !log_.pde.empty() && (log_.pdx.empty() || log_.pdx.back() < log_.pde.back());
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      uint64_t requested = h.cycle() - 1;
      for (uint64_t i = 0; i < kSelfRefreshBound && sre_.size() == self_refreshes; i++) cycles(h, 1);
      expect(h, sre_.size() > self_refreshes && sre_.back() <= requested + kSelfRefreshBound,
             "round %d: no SRE within %llu cycles of SR_REQ", round, (unsigned long long)kSelfRefreshBound);
      cycles(h, idle + 200 + draw.below(800));
      h.apb_write_ok(reg::kCtrl, 0);
      uint64_t cleared = h.cycle() - 1;

      size_t inside = 0;
      for (size_t i = entries; i < log_.pde.size(); i++) {
        inside += log_.pde[i] > requested + kCommandDelay && log_.pde[i] <= cleared;
      }
      expect(h, inside == 0, "round %d: %zu PDE while SR_REQ was set (PD_IDLE %u)", round, inside, idle);
      if (!loaded) (powered_down ? in_power_down : before_pde)++;
      h.note("round %d: PD_IDLE %u, SR_REQ %s, SRE %llu cycles after it", round, idle,
             loaded ? "under traffic" : powered_down ? "in power-down" : "while idle",
             (unsigned long long)(sre_.size() > self_refreshes ? sre_.back() - requested : 0));
      for (uint64_t i = 0; i < 2000 && srx_.size() < sre_.size(); i++) cycles(h, 1);
      settle(h, 20000, "traffic after self-refresh");
      expect(h, srx_.size() == sre_.size(), "round %d: %zu SRE and %zu SRX", round, sre_.size(), srx_.size());
    }
    h.note("SR_REQ written %d times before a PDE of the idle channel and %d times in power-down", before_pde,
           in_power_down);
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.op == DramOp::kSre) sre_.push_back(command.cycle);
    if (command.op == DramOp::kSrx) srx_.push_back(command.cycle);
  }

  ActivityLog log_;
  std::vector<uint64_t> sre_;
  std::vector<uint64_t> srx_;
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("pd_blocked_by_sr_request", PdBlockedBySrRequest);

}  // namespace
}  // namespace sbm
