#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "traffic.h"

namespace sbm {
namespace {

constexpr uint64_t kBlockSpace = uint64_t(1) << 25;

// Low block-address bits, from a[0] up, that the map gives to pc and column
int page_span_bits(const AddressMap& map) {
  for (int span = 0;; span++) {
    bool taken = map.select[0] == span;
    for (int bit = 0; bit < 5; bit++) taken |= map.select[5 + bit] == span;
    if (!taken) return span;
  }
}

std::string bank_list(unsigned mask) {
  std::string text;
  for (int bank = 0; bank < kNumBanks; bank++) {
    if (!(mask >> bank & 1)) continue;
    text += (text.empty() ? "" : " ") + std::to_string(bank);
  }
  return text.empty() ? "none" : text;
}

// REFRESH AHEAD OF A STREAM
// Four ports stream 256-byte reads at consecutive addresses, as in target 1, but slow RREADY and
// gaps between bursts keep the queues nearly empty while the ports still hold read beats. Most owed
// banks are then wanted by no request, and the bank that each stream enters next follows from its
// accepted AR addresses and the map.
//
// The choice behind a REFPB on the DFI in cycle t is made by cycle t - D, after a pipeline the ports
// do not show, so each condition must hold over a window of kMargin cycles before that. The window
// reaches back to a recent command on the refreshed bank, because the target may have been chosen
// before the bank closed or while tRP or tRC ran. A bank is taken as ahead only when every AR of the
// port that a choice in the window may see names it and the port held read beats throughout, and as
// in group 1 only when no beat to it can have been pending or queued, no AR that may be seen names
// it, and it cannot still be refreshing. A refresh that may have been urgent is left unchecked,
// because an urgent target is kept from an earlier choice.
class RefreshAheadStream : public CheckedTest {
  struct Ahead {
    uint64_t cycle;        // AR handshake
    uint32_t address;
    unsigned pcs = 0;      // pseudo-channels in which the bank is ahead
    int bank = 0;
    int decoded_pc = 0;
    int unhashed_bank = 0;       // the same block decoded without the hash
    int default_span_bank = 0;   // a + 2^6 decoded, the span of the default map
    bool known = false;    // false for an error burst, which names no bank
  };

  struct Beat {
    uint64_t ar;
    uint64_t rd = 0;       // DFI cycle of its RD, 0 while none
  };

  struct Phase {
    const char* name;
    uint64_t cycles;
    double rready[kNumPorts];
    unsigned gap_low[kNumPorts];
    unsigned gap_high[kNumPorts];
  };

  static constexpr uint64_t kMargin = 10;          // cycles before the choice that the window covers
  static constexpr uint64_t kRecent = 30;          // a command on the bank this close widens the window
  static constexpr uint64_t kSettle = 200;         // cycles of traffic before the first check
  static constexpr uint64_t kMinimumChecked = 150;
  static constexpr size_t kHistory = 64;

  static constexpr Phase kPhases[3] = {
      {"slow RREADY", 12000, {0.3, 0.3, 0.3, 0.3}, {0, 0, 0, 0}, {0, 0, 0, 0}},
      {"sparse bursts", 12000, {1.0, 1.0, 1.0, 1.0}, {20, 20, 20, 20}, {60, 60, 60, 60}},
      {"mixed", 12000, {0.4, 1.0, 0.4, 0.7}, {0, 10, 0, 5}, {0, 40, 0, 30}},
  };

  // SETUP AND TRAFFIC
  void run(Harness& h) override {
    write_map(h);
    map_ = ref_.map();
    span_ = page_span_bits(map_);
    both_pcs_ = map_.select[0] < span_;
    init(h);
    delay_ = command_delay(timing_);
    urgent_ = std::max(1u, refresh_.postpone_limit - 1);
    h.note("map: page span 2^%d blocks, pc select a[%u] %s it, so a port names its next bank in %s", span_,
           unsigned(map_.select[0]), both_pcs_ ? "below" : "above",
           both_pcs_ ? "both pseudo-channels" : "the pseudo-channel of the decoded address");

    auto gaps = std::make_shared<Draw>(h.seed() * 0x9e3779b97f4a7c15ull + 5);
    for (int p = 0; p < kNumPorts; p++) {
      Draw draw(port_seed(h.seed(), p));
      uint32_t base = uint32_t(draw.below(kBytes >> 12)) << 12;
      auto burst = std::make_shared<uint64_t>(0);
      traffic_.set_source(p, [=](Access& access) {
        uint64_t n = (*burst)++;
        access = read_access(uint8_t(n % 4), uint32_t((base + n * 256) % kBytes), 7);
        unsigned low = gap_low_[p], high = gap_high_[p];
        access.gap = low + unsigned(gaps->below(high - low + 1));
        return true;
      });
    }

    started_ = h.cycle();
    for (const Phase& phase : kPhases) {
      for (int p = 0; p < kNumPorts; p++) {
        h.axi(p).knobs().rready = phase.rready[p];
        gap_low_[p] = phase.gap_low[p];
        gap_high_[p] = phase.gap_high[p];
      }
      uint64_t checked = checked_;
      uint64_t refreshes = refreshes_;
      cycles(h, phase.cycles);
      h.note("%s: %llu REFPBs, %llu choices checked", phase.name, (unsigned long long)(refreshes_ - refreshes),
             (unsigned long long)(checked_ - checked));
    }
    traffic_.stop();
    for (int p = 0; p < kNumPorts; p++) h.axi(p).knobs().rready = 1.0;
    started_ = 0;
  }

  // PORTS
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override {
    held_[port] += unsigned(burst.address.len) + 1;

    Ahead ahead;
    ahead.cycle = cycle;
    ahead.address = burst.address.addr;
    uint64_t next = (uint64_t(burst.address.addr >> 5) + (uint64_t(1) << span_)) & (kBlockSpace - 1);
    ahead.known = expected_response(burst.address) == kRespOkay;
    if (ahead.known) {
      uint32_t location = map_.location(uint32_t(next << 5));
      ahead.bank = location_bank(location);
      ahead.decoded_pc = location_pc(location);
      ahead.pcs = both_pcs_ ? 3u : 1u << ahead.decoded_pc;
      if (location_row(location) != location_row(map_.location(burst.address.addr))) row_crossings_++;
      AddressMap unhashed = map_;
      unhashed.hash_enable = false;
      ahead.unhashed_bank = location_bank(unhashed.location(uint32_t(next << 5)));
      uint64_t default_next = (uint64_t(burst.address.addr >> 5) + 64) & (kBlockSpace - 1);
      ahead.default_span_bank = location_bank(map_.location(uint32_t(default_next << 5)));
    }
    aheads_[port].push_back(ahead);
    if (aheads_[port].size() > kHistory) aheads_[port].pop_front();

    for (unsigned beat = 0; beat <= burst.address.len; beat++) {
      uint32_t location = map_.location(beat_address(burst.address, beat));
      auto record = std::make_shared<Beat>(Beat{cycle});
      waiting_[location].push_back(record);
      beats_[location_pc(location)][location_bank(location)].push_back(record);
    }
  }

  void on_r(uint64_t cycle, int port, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst*, int) override {
    if (held_[port] && --held_[port] == 0) {
      emptied_[port].push_back(cycle);
      if (emptied_[port].size() > kHistory) emptied_[port].pop_front();
    }
  }

  void stepped(Harness& h) override {
    for (int pc = 0; pc < kNumPc; pc++) max_debt_[pc] = std::max(max_debt_[pc], h.dram().refresh_debt(pc));
    if (h.cycle() % 256) return;
    auto done = [&](const std::shared_ptr<Beat>& beat) { return beat->rd && beat->rd + 200 < h.cycle(); };
    for (auto& channel : beats_) {
      for (auto& list : channel) list.erase(std::remove_if(list.begin(), list.end(), done), list.end());
    }
  }

  // DFI
  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc < 0) return;
    int pc = command.pc;
    switch (command.op) {
      case DramOp::kAct:
        open_row_[pc][command.bank] = command.row;
        last_command_[pc][command.bank] = command.cycle;
        break;
      case DramOp::kRd: {
        last_command_[pc][command.bank] = command.cycle;
        uint32_t location = uint32_t(pc) << 24 | uint32_t(command.bank) << 20 |
                            uint32_t(open_row_[pc][command.bank]) << 5 | uint32_t(command.col);
        auto found = waiting_.find(location);
        if (found == waiting_.end()) {
          unmatched_++;
          break;
        }
        found->second.front()->rd = command.cycle;
        found->second.pop_front();
        if (found->second.empty()) waiting_.erase(found);
        break;
      }
      case DramOp::kWr:
      case DramOp::kPre:
        last_command_[pc][command.bank] = command.cycle;
        break;
      case DramOp::kPrea:
        for (auto& last : last_command_[pc]) last = command.cycle;
        break;
      case DramOp::kRfm:
        rfms_++;
        busy_until_[pc][command.bank] = command.cycle + (timing_rfm() + 3) / 4 + 3;
        break;
      case DramOp::kRefPb:
        check_refresh(command);
        last_command_[pc][command.bank] = command.cycle;
        busy_until_[pc][command.bank] = command.cycle + (timing_.rfc_pb + 3) / 4 + 3;
        max_debt_[pc] = harness().dram().refresh_debt(pc);
        break;
      default:
        break;
    }
  }

  unsigned timing_rfm() { return harness().row_hammer().rfm; }

  // CHOICE CHECK
  void check_refresh(const DramCommand& command) {
    Harness& h = harness();
    int pc = command.pc;
    int bank = command.bank;
    if (!started_ || command.cycle < started_ + kSettle || !h.dram().refresh_running(pc)) return;
    refreshes_++;

    // The model has counted this REFPB already, and a full round starts again at zero
    uint16_t round = h.dram().refresh_round(pc);
    unsigned owed = (round ? ~unsigned(round) & 0xffffu : 0u) | 1u << bank;

    int64_t debt = std::max(max_debt_[pc], h.dram().refresh_debt(pc) + 1);
    if (debt + 1 >= int64_t(urgent_)) {
      possibly_urgent_++;
      return;
    }

    uint64_t last = command.cycle - delay_;
    uint64_t first = last - kMargin;
    uint64_t previous = last_command_[pc][bank];
    if (previous && command.cycle - previous <= kRecent) first = std::min(first, previous - delay_ - 2);

    unsigned ahead = 0, group1 = 0;
    int ahead_port[kNumBanks];
    bool other_pc = false, hashed = false, spanned = false;
    for (int b = 0; b < kNumBanks; b++) {
      if (!(owed >> b & 1)) continue;
      ahead_port[b] = certainly_ahead(pc, b, first, last);
      if (ahead_port[b] >= 0) {
        ahead |= 1u << b;
        const Ahead& named = named_at(ahead_port[b], last - 3);
        other_pc |= named.decoded_pc != pc;
        hashed |= named.unhashed_bank != b;
        spanned |= named.default_span_bank != b;
      }
      if (busy_until_[pc][b] < first && !possibly_wanted(pc, b, first, last) && !possibly_ahead(pc, b, first, last)) {
        group1 |= 1u << b;
      }
    }
    if (!group1) return;
    with_group1_++;

    if (ahead) {
      checked_++;
      checked_pc_[pc]++;
      if (other_pc) checked_other_pc_++;
      if (hashed) checked_hashed_++;
      if (spanned) checked_spanned_++;
    }
    if (ahead >> bank & 1) {
      violations_++;
      const Ahead& named = named_at(ahead_port[bank], last - 3);
      if (violations_ <= 10) {
        h.error("REFPB to PC%d bank %d in cycle %llu: the bank was ahead of port %d (AR of 0x%08x in cycle %llu, "
                "decoded in PC%d) from cycle %llu to %llu, while owed banks %s were not busy, had no queued hits, "
                "were wanted by no request and were ahead of no port (group 1)",
                pc, bank, (unsigned long long)command.cycle, ahead_port[bank], named.address,
                (unsigned long long)named.cycle, named.decoded_pc, (unsigned long long)first,
                (unsigned long long)last, bank_list(group1).c_str());
      }
    }
    uint64_t wanted_since = 0;
    if (certainly_wanted(pc, bank, first, last, wanted_since)) {
      wanted_violations_++;
      if (wanted_violations_ <= 10) {
        h.error("REFPB to PC%d bank %d in cycle %llu: a read beat to the bank, accepted in cycle %llu, had no RD by "
                "then, while owed banks %s were in group 1 from cycle %llu to %llu",
                pc, bank, (unsigned long long)command.cycle, (unsigned long long)wanted_since,
                bank_list(group1).c_str(), (unsigned long long)first, (unsigned long long)last);
      }
    }
  }

  // The last AR of a port at or before a cycle
  const Ahead& named_at(int port, uint64_t cycle) const {
    const auto& list = aheads_[port];
    for (auto entry = list.rbegin(); entry != list.rend(); ++entry) {
      if (entry->cycle <= cycle) return *entry;
    }
    return list.front();
  }

  // The port that names the bank to every choice in the window and held read beats throughout, or
  // -1. A choice in cycle c sees the bank of the last AR up to c - 3. One cycle either way is
  // allowed, so every AR from the one in force at first - 1 to the last one up to last - 2 must
  // name the bank.
  int certainly_ahead(int pc, int bank, uint64_t first, uint64_t last) const {
    for (int port = 0; port < kNumPorts; port++) {
      const auto& list = aheads_[port];
      bool names = false;
      uint64_t since = 0;
      for (auto entry = list.rbegin(); entry != list.rend(); ++entry) {
        if (entry->cycle + 2 > last) continue;
        names = entry->known && entry->pcs >> pc & 1 && entry->bank == bank;
        since = entry->cycle;
        if (!names || entry->cycle + 4 <= first) break;
      }
      if (!names || since + 4 > first) continue;
      bool emptied = std::any_of(emptied_[port].begin(), emptied_[port].end(),
                                 [&](uint64_t cycle) { return cycle >= since && cycle <= last + 1; });
      if (!emptied) return port;
    }
    return -1;
  }

  // Any AR that may be seen in the window names the bank, or is an error burst
  bool possibly_ahead(int pc, int bank, uint64_t first, uint64_t last) const {
    for (int port = 0; port < kNumPorts; port++) {
      const auto& list = aheads_[port];
      for (auto entry = list.rbegin(); entry != list.rend(); ++entry) {
        if (entry->cycle > last) continue;
        if (!entry->known || (entry->pcs >> pc & 1 && entry->bank == bank)) return true;
        if (entry->cycle + 4 < first) break;
      }
    }
    return false;
  }

  // A beat to the bank accepted by the end of the window whose RD is not well before its start
  bool possibly_wanted(int pc, int bank, uint64_t first, uint64_t last) const {
    for (const auto& beat : beats_[pc][bank]) {
      if (beat->ar <= last + 1 && (!beat->rd || beat->rd + 2 >= first)) return true;
    }
    return false;
  }

  // A beat to the bank accepted before the window whose RD was chosen after it
  bool certainly_wanted(int pc, int bank, uint64_t first, uint64_t last, uint64_t& since) const {
    for (const auto& beat : beats_[pc][bank]) {
      if (beat->ar + 3 <= first && (!beat->rd || beat->rd >= last + delay_ + 2)) {
        since = beat->ar;
        return true;
      }
    }
    return false;
  }

  void finish(Harness& h) override {
    CheckedTest::finish(h);
    h.note("refresh choices: %llu REFPBs while the streams ran, %llu not checked as possibly urgent, %llu with an "
           "owed bank certainly in group 1", (unsigned long long)refreshes_, (unsigned long long)possibly_urgent_,
           (unsigned long long)with_group1_);
    h.note("checked choices, with an owed bank certainly ahead of a port and another certainly in group 1: %llu "
           "(PC0 %llu, PC1 %llu, %llu with the ahead bank named from the other pseudo-channel), required at least %llu",
           (unsigned long long)checked_, (unsigned long long)checked_pc_[0], (unsigned long long)checked_pc_[1],
           (unsigned long long)checked_other_pc_, (unsigned long long)kMinimumChecked);
    h.note("ahead banks decoded in the next row of their stream: %llu; checked choices with an ahead bank that "
           "differs without the hash: %llu, that differs for a span of 2^6 blocks: %llu",
           (unsigned long long)row_crossings_, (unsigned long long)checked_hashed_,
           (unsigned long long)checked_spanned_);
    h.note("REFPBs to a bank ahead of a port while a group 1 bank was owed: %llu, to a wanted bank: %llu",
           (unsigned long long)violations_, (unsigned long long)wanted_violations_);
    expect(h, checked_ >= kMinimumChecked, "only %llu refresh choices checked, required at least %llu",
           (unsigned long long)checked_, (unsigned long long)kMinimumChecked);
    if (both_pcs_) {
      expect(h, checked_other_pc_ >= kMinimumChecked / 4,
             "only %llu checked choices had a bank named from the other pseudo-channel, required at least %llu",
             (unsigned long long)checked_other_pc_, (unsigned long long)(kMinimumChecked / 4));
    }
    expect(h, violations_ == 0, "%llu REFPBs went to a bank ahead of a port while a group 1 bank was owed",
           (unsigned long long)violations_);
    expect(h, wanted_violations_ == 0, "%llu REFPBs went to a wanted bank while a group 1 bank was owed",
           (unsigned long long)wanted_violations_);
    expect(h, unmatched_ == 0, "%llu RD commands matched no outstanding read beat", (unsigned long long)unmatched_);
    expect(h, rfms_ == 0, "%llu RFMs on the DFI, required none", (unsigned long long)rfms_);
  }

  uint64_t budget() const override { return 400000; }

  AddressMap map_ = AddressMap::defaults();
  int span_ = 0;
  bool both_pcs_ = false;
  uint64_t delay_ = 2;
  unsigned urgent_ = 7;
  uint64_t started_ = 0;
  unsigned gap_low_[kNumPorts] = {};
  unsigned gap_high_[kNumPorts] = {};

  std::deque<Ahead> aheads_[kNumPorts];
  std::deque<uint64_t> emptied_[kNumPorts];   // R handshakes that left the port without read beats
  unsigned held_[kNumPorts] = {};
  std::map<uint32_t, std::deque<std::shared_ptr<Beat>>> waiting_;   // by location, no RD yet
  std::vector<std::shared_ptr<Beat>> beats_[kNumPc][kNumBanks];
  int open_row_[kNumPc][kNumBanks] = {};
  uint64_t last_command_[kNumPc][kNumBanks] = {};
  uint64_t busy_until_[kNumPc][kNumBanks] = {};
  int64_t max_debt_[kNumPc] = {};

  uint64_t refreshes_ = 0;
  uint64_t possibly_urgent_ = 0;
  uint64_t with_group1_ = 0;
  uint64_t checked_ = 0;
  uint64_t checked_pc_[kNumPc] = {};
  uint64_t checked_other_pc_ = 0;
  uint64_t checked_hashed_ = 0;
  uint64_t checked_spanned_ = 0;
  uint64_t violations_ = 0;
  uint64_t wanted_violations_ = 0;
  uint64_t row_crossings_ = 0;
  uint64_t unmatched_ = 0;
  uint64_t rfms_ = 0;
};
SBM_REGISTER_TEST("refresh_ahead_stream", RefreshAheadStream);

}  // namespace
}  // namespace sbm
