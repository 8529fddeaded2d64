#include <algorithm>
#include <map>
#include <string>

#include "traffic.h"

namespace sbm {
namespace {

uint32_t column_location(const DramCommand& command, int row) {
  return uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 | uint32_t(command.col);
}

// Cover counts of one stretch of a test
class CoverDelta {
 public:
  CoverDelta(Harness& h, const char* name) : harness_(h), name_(name), start_(h.cover_count(name)) {}
  uint64_t count() const { return harness_.cover_count(name_) - start_; }

 private:
  Harness& harness_;
  const char* name_;
  uint64_t start_;
};

// DUAL COLUMNS UNDER STREAMING
// Every port writes two 8 KB streams, waits until every write has reached the DFI, then reads
// each stream eight times with 256-byte bursts, alternating the streams so picks are not always
// the oldest entries. Both pseudo-channels then often take two columns a cycle, so queue entries
// pop between pick and issue in back-to-back cycles. Every block must be read by exactly one RD
// per read beat, which catches a lost request whose neighbour was issued twice.
class PipeStreamDualColumn : public CheckedTest {
  static constexpr int kStreams = 2;
  static constexpr int kBursts = 32;     // 256-byte bursts per stream
  static constexpr int kPasses = 8;
  static constexpr uint64_t kMinPairs = 1500;

  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    dfi_.on_column = [this](const DramCommand& command, int row) { column(command, row); };

    // Streams, 4 KB aligned and apart from each other
    std::vector<uint32_t> bases;
    while (bases.size() < size_t(kNumPorts * kStreams)) {
      uint32_t base = uint32_t(draw.below((kBytes >> 13) - 1)) << 13;
      bool clash = false;
      for (uint32_t other : bases) clash |= other == base;
      if (!clash) bases.push_back(base);
    }

    // Preload
    uint64_t write_beats = 0;
    for (int p = 0; p < kNumPorts; p++) {
      std::vector<Access> list;
      for (int burst = 0; burst < kBursts; burst++) {
        for (int stream = 0; stream < kStreams; stream++) {
          uint32_t addr = bases[size_t(p * kStreams + stream)] + uint32_t(burst) * 256;
          list.push_back(write_access(draw, uint8_t(burst % 4), addr, 7));
          write_beats += 8;
        }
      }
      traffic_.set_source(p, script(list));
    }
    settle(h, 50000, "preload");
    for (int i = 0; i < 20000 && writes_seen_ < write_beats; i++) cycles(h, 1);
    expect(h, writes_seen_ == write_beats, "%llu of %llu preload writes reached the DFI",
           (unsigned long long)writes_seen_, (unsigned long long)write_beats);

    // Read passes
    AddressMap map = AddressMap::defaults();
    uint64_t read_beats = 0;
    for (int p = 0; p < kNumPorts; p++) {
      std::vector<Access> list;
      for (int pass = 0; pass < kPasses; pass++) {
        for (int burst = 0; burst < kBursts; burst++) {
          for (int stream = 0; stream < kStreams; stream++) {
            uint32_t addr = bases[size_t(p * kStreams + stream)] + uint32_t(burst) * 256;
            list.push_back(read_access(uint8_t((burst * kStreams + stream) % 8), addr, 7));
            for (uint32_t beat = 0; beat < 8; beat++) expected_[map.location(addr + 32 * beat)]++;
            read_beats += 8;
          }
        }
      }
      traffic_.set_source(p, script(list));
    }
    reads_seen_ = 0;
    pairs_ = 0;
    traffic_.set_limits(128, 128);
    CoverDelta dual(h, "dual_column_consecutive");
    settle(h, 50000, "read passes");

    // Exactly one RD per read beat and block
    uint64_t missing = 0, extra = 0;
    for (const auto& entry : expected_) {
      auto found = seen_.find(entry.first);
      uint64_t got = found == seen_.end() ? 0 : found->second;
      if (got < entry.second) missing += entry.second - got;
      if (got > entry.second && extra++ < 4) {
        h.error("block pc %d bank %d row %d col %d read by %llu RDs for %llu read beats", location_pc(entry.first),
                location_bank(entry.first), location_row(entry.first), location_col(entry.first),
                (unsigned long long)got, (unsigned long long)entry.second);
      }
    }
    for (const auto& entry : seen_) {
      if (!expected_.count(entry.first)) extra += entry.second;
    }
    expect(h, missing == 0 && extra == 0 && reads_seen_ == read_beats,
           "%llu RDs for %llu read beats (%llu missing, %llu extra)", (unsigned long long)reads_seen_,
           (unsigned long long)read_beats, (unsigned long long)missing, (unsigned long long)extra);

    h.note("read passes: %llu RDs, %llu cycle pairs with two columns of one pseudo-channel in each",
           (unsigned long long)reads_seen_, (unsigned long long)pairs_);
    expect(h, pairs_ >= kMinPairs && dual.count() >= kMinPairs,
           "only %llu cycle pairs (cover %llu) with two columns of one pseudo-channel in each, want %llu",
           (unsigned long long)pairs_, (unsigned long long)dual.count(), (unsigned long long)kMinPairs);
  }

  void column(const DramCommand& command, int row) {
    if (command.op == DramOp::kWr) {
      writes_seen_++;
      return;
    }
    reads_seen_++;
    seen_[column_location(command, row)]++;
    int pc = command.pc;
    if (command.cycle != cycle_[pc]) {
      if (count_[pc] == 2) last_dual_[pc] = cycle_[pc];
      cycle_[pc] = command.cycle;
      count_[pc] = 0;
    }
    if (++count_[pc] == 2 && last_dual_[pc] + 1 == command.cycle) pairs_++;
  }

  static Source script(std::vector<Access> accesses) {
    auto list = std::make_shared<std::deque<Access>>(accesses.begin(), accesses.end());
    return [list](Access& access) {
      if (list->empty()) return false;
      access = list->front();
      list->pop_front();
      return true;
    };
  }

  std::map<uint32_t, uint64_t> expected_;
  std::map<uint32_t, uint64_t> seen_;
  uint64_t writes_seen_ = 0;
  uint64_t reads_seen_ = 0;
  uint64_t pairs_ = 0;
  uint64_t cycle_[kNumPc] = {};
  unsigned count_[kNumPc] = {};
  uint64_t last_dual_[kNumPc] = {};
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("pipe_stream_dual_column", PipeStreamDualColumn);

// REFRESH AGAINST WAITING ACTIVATES
// Random single-beat reads from every port keep an ACT waiting on most banks, while refresh runs
// with a short tREFI, so refresh requests land in every cycle of the pick and issue of nearby
// commands. PULLIN_LIMIT is 0, so the controller may refresh only while the refresh is due, and
// the test counts REF commands against the schedule itself: one refresh more than the intervals
// since T0 (plus the one the controller may count early) is a doubled refresh.
template <bool kAllBank>
class PipeRefreshAct : public CheckedTest {
  static constexpr uint64_t kRun = 30000;

  void run(Harness& h) override {
    refresh_.all_bank = kAllBank;
    refresh_.pullin_limit = 0;
    timing_.refi = 2048;
    h.add_listener(&schedule_);
    schedule_.harness = &h;
    init(h);
    schedule_.start();

    CoverDelta waiting(h, "refresh_with_waiting_read");
    CoverDelta prompt(h, "act_after_refresh");
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, uniform_reads(h.seed() * 5 + 3, p));
    cycles(h, kRun);
    traffic_.stop();
    settle(h, 50000, "random reads");

    uint64_t intervals = (h.cycle() * 4 - schedule_.t0) / schedule_.interval;
    h.note("%s refresh: REF PC0 %llu PC1 %llu in %llu intervals, %llu with a read waiting on the bank, %llu ACT as "
           "soon as tRFC allowed", kAllBank ? "all-bank" : "per-bank", (unsigned long long)schedule_.refreshes[0],
           (unsigned long long)schedule_.refreshes[1], (unsigned long long)intervals,
           (unsigned long long)waiting.count(), (unsigned long long)prompt.count());
    uint64_t lowest = intervals > h.refresh().postpone_limit + 1 ? intervals - h.refresh().postpone_limit - 1 : 0;
    for (int pc = 0; pc < kNumPc; pc++) {
      expect(h, schedule_.refreshes[pc] >= lowest && schedule_.refreshes[pc] <= intervals + 1,
             "PC%d issued %llu refreshes in %llu intervals", pc, (unsigned long long)schedule_.refreshes[pc],
             (unsigned long long)intervals);
    }
    uint64_t want = kAllBank ? 40 : 200;
    expect(h, waiting.count() >= want, "only %llu refreshes with a read of the bank waiting, want %llu",
           (unsigned long long)waiting.count(), (unsigned long long)want);
    expect(h, prompt.count() >= want / 4, "only %llu ACTs as soon as tRFC allowed after a refresh, want %llu",
           (unsigned long long)prompt.count(), (unsigned long long)(want / 4));
  }

  // REF commands against the schedule, and ACTs against tRFC
  struct Schedule : public Listener {
    void start() {
      const InitTable& table = harness->init_table();
      uint64_t wait = 0;
      for (const InitEntry& entry : table) {
        wait = entry.command == kRowNop ? wait + entry.wait_ck : entry.wait_ck;
        if (entry.last) break;
      }
      t0 = last_init_ck + wait;
      interval = kAllBank ? harness->timing().refi : harness->timing().refi >> 4;
      running = true;
    }
    void on_reset(uint64_t) override {
      running = false;
      last_init_ck = 0;
      refreshes[0] = refreshes[1] = 0;
      for (auto& pc : ready) std::fill(pc, pc + kNumBanks, 0);
    }
    void on_dram_cmd(const DramCommand& command) override {
      if (command.pc < 0) return;
      if (!harness->dram().init_table_done()) {
        last_init_ck = std::max(last_init_ck, command.ck);
        return;
      }
      if (!running) return;
      int pc = command.pc;
      const Timing& timing = harness->timing();
      if (command.op == DramOp::kRefPb || command.op == DramOp::kRefAb) {
        refreshes[pc]++;
        uint64_t due = command.ck >= t0 ? (command.ck - t0) / interval : 0;
        if (refreshes[pc] > due + 1) {
          harness->error("PC%d: refresh %llu at CK %llu with only %llu intervals since T0 (CK %llu)", pc,
                         (unsigned long long)refreshes[pc], (unsigned long long)command.ck,
                         (unsigned long long)due, (unsigned long long)t0);
        }
        bool all = command.op == DramOp::kRefAb;
        uint64_t until = command.ck + (all ? timing.rfc_ab : timing.rfc_pb);
        for (int bank = 0; bank < kNumBanks; bank++) {
          if (!all && bank != command.bank) continue;
          if (ready[pc][bank] > command.ck) {
            harness->error("PC%d bank %d: %s at CK %llu inside the tRFC of the refresh before (until CK %llu)", pc,
                           bank, dram_op_name(command.op), (unsigned long long)command.ck,
                           (unsigned long long)ready[pc][bank]);
          }
          ready[pc][bank] = until;
        }
      }
      if (command.op == DramOp::kAct && ready[pc][command.bank] > command.ck) {
        harness->error("PC%d bank %d: ACT at CK %llu inside tRFC (until CK %llu)", pc, command.bank,
                       (unsigned long long)command.ck, (unsigned long long)ready[pc][command.bank]);
      }
    }
    Harness* harness = nullptr;
    bool running = false;
    uint64_t last_init_ck = 0;
    uint64_t t0 = 0;
    uint64_t interval = 1;
    uint64_t refreshes[kNumPc] = {};
    uint64_t ready[kNumPc][kNumBanks] = {};
  };
  Schedule schedule_;
  uint64_t budget() const override { return 200000; }
};
using PipeRefreshActPerBank = PipeRefreshAct<false>;
using PipeRefreshActAllBank = PipeRefreshAct<true>;
SBM_REGISTER_TEST("pipe_refresh_act_per_bank", PipeRefreshActPerBank);
SBM_REGISTER_TEST("pipe_refresh_act_all_bank", PipeRefreshActAllBank);

// COLUMN RIGHT AFTER ITS ACT
// With tRCD at most one cycle, the column of a request that opened a bank may go in the cycle
// after the ACT. Random reads and writes, each to a new row, then keep such pairs coming. The run
// is repeated for several tRCD values, and the first column after every ACT is checked against the
// row the ACT opened through the data of every read.
class PipeActColumnNextCycle : public CheckedTest {
  void run(Harness& h) override {
    const unsigned values[3] = {4, 1, 6};
    for (int index = 0; index < 3; index++) {
      if (index > 0) h.reset();
      timing_ = Timing::defaults();
      timing_.rcd = values[index];
      traffic_.clear_sources();
      init(h);
      dfi_.on_column = [this](const DramCommand& command, int) { column(command); };
      for (auto& pc : act_cycle_) std::fill(pc, pc + kNumBanks, 0);
      std::fill(gaps_, gaps_ + 8, 0);

      CoverDelta next(h, "act_column_next_cycle");
      MixShape shape;
      shape.write = 0.4;
      shape.partial = 0.2;
      shape.max_len = 1;
      shape.count = 900;
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 11 + uint64_t(index), p, shape));
      settle(h, 50000, "random traffic");

      h.note("tRCD %u CK: first column after its ACT in cycle +1: %llu, +2: %llu, +3: %llu, later: %llu",
             values[index], (unsigned long long)gaps_[1], (unsigned long long)gaps_[2],
             (unsigned long long)gaps_[3], (unsigned long long)(gaps_[4] + gaps_[5] + gaps_[6] + gaps_[7]));
      // tRCD 6 leaves the next cycle only to slot 1 of PC0
      uint64_t want = values[index] <= 4 ? 1000 : 500;
      expect(h, next.count() >= want, "tRCD %u CK: only %llu columns in the cycle after their ACT, want %llu",
             values[index], (unsigned long long)next.count(), (unsigned long long)want);
    }
  }

  void on_dram_cmd(const DramCommand& command) override {
    if (command.pc >= 0 && command.op == DramOp::kAct) act_cycle_[command.pc][command.bank] = command.cycle;
  }

  void column(const DramCommand& command) {
    uint64_t& act = act_cycle_[command.pc][command.bank];
    if (!act) return;
    gaps_[std::min<uint64_t>(command.cycle - act, 7)]++;
    act = 0;
  }

  uint64_t act_cycle_[kNumPc][kNumBanks] = {};
  uint64_t gaps_[8] = {};
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("pipe_act_column_next_cycle", PipeActColumnNextCycle);

// NEW HIT BEHIND AN AUTO-PRECHARGE
// Port 0 sends one access to a closed page, and port 1 a second access to the same page d cycles
// later. For small d the second access finds the page open and keeps it open, for large d the
// first column closes the page with auto-precharge and the second access must open it again. The
// sweep over d crosses the cycle in which the second request arrives between the pick and the
// issue of the closing column, which must not give it a column on the closing bank.
class PipeApCloseNewHit : public CheckedTest {
  static constexpr int kOffsets = 24;

  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    dfi_.on_column = [this](const DramCommand& command, int row) { column(command, row); };
    CoverDelta reopened(h, "ap_close_new_hit");
    AddressMap map = AddressMap::defaults();
    unsigned transitions = 0;
    for (int kind = 0; kind < 4; kind++) {
      bool first_write = kind & 1;
      bool second_write = kind & 2;
      const char* name = kind == 0 ? "read, read" : kind == 1 ? "write, read" : kind == 2 ? "read, write" : "write, write";
      int previous = -1;
      unsigned shared = 0, closed = 0;
      for (int offset = 0; offset < kOffsets; offset++) {
        int pc = int(draw.below(kNumPc));
        int bank = int(draw.below(kNumBanks));
        int row = int(draw.below(kNumRows));
        int first_col = int(draw.below(kNumCols));
        int second_col = (first_col + 1 + int(draw.below(kNumCols - 1))) % kNumCols;
        uint32_t first = page_address(pc, bank, row, first_col);
        uint32_t second = page_address(pc, bank, row, second_col);
        watch_ = Watch();
        watch_.pc = pc;
        watch_.bank = bank;
        watch_.location[0] = map.location(first);
        watch_.location[1] = map.location(second);

        if (first_write) {
          h.axi(0).write_block(1, first, draw.block());
        } else {
          h.axi(0).read_incr(1, first, 1);
        }
        cycles(h, uint64_t(offset));
        if (second_write) {
          h.axi(1).write_block(2, second, draw.block());
        } else {
          h.axi(1).read_incr(2, second, 1);
        }
        settle(h, 4000, "access pair");
        for (int i = 0; i < 4000 && !(watch_.cycle[0] && watch_.cycle[1]); i++) cycles(h, 1);
        cycles(h, 40);

        if (!watch_.cycle[0] || !watch_.cycle[1]) {
          h.error("%s, offset %d: a column of the pair was not seen on the DFI", name, offset);
          continue;
        }
        // The second access may overtake the first one at a direction change
        int early = watch_.cycle[0] < watch_.cycle[1] ? 0 : 1;
        uint64_t from = watch_.cycle[early], to = watch_.cycle[1 - early];
        bool act_between = false;
        for (uint64_t act : watch_.acts) act_between |= act > from && act < to;
        int outcome = watch_.ap[early] ? 1 : 0;
        if (outcome && !act_between) {
          h.error("%s, offset %d: PC%d bank %d closed by auto-precharge at cycle %llu, then the other column of the "
                  "page at cycle %llu had no ACT", name, offset, pc, bank, (unsigned long long)from,
                  (unsigned long long)to);
        }
        shared += !outcome;
        closed += outcome;
        if (previous == 0 && outcome == 1) transitions++;
        previous = outcome;
      }
      h.note("%s: page kept open for the second access at %u offsets, closed and reopened at %u", name, shared, closed);
      expect(h, shared > 0 && closed > 0, "%s: the sweep did not cross from a shared page to a reopened one", name);
    }
    expect(h, transitions >= 4, "only %u sweeps crossed from a shared page to a reopened one", transitions);
    expect(h, reopened.count() >= 1, "no read arrived just before the auto-precharge of its page");
  }

  void on_dram_cmd(const DramCommand& command) override {
    if (command.op == DramOp::kAct && command.pc == watch_.pc && command.bank == watch_.bank) {
      watch_.acts.push_back(command.cycle);
    }
  }

  void column(const DramCommand& command, int row) {
    if (row < 0) return;
    uint32_t location = column_location(command, row);
    for (int index = 0; index < 2; index++) {
      if (location != watch_.location[index] || watch_.cycle[index]) continue;
      watch_.cycle[index] = command.cycle;
      watch_.ap[index] = command.ap;
    }
  }

  struct Watch {
    int pc = -1, bank = -1;
    uint32_t location[2] = {};
    uint64_t cycle[2] = {};
    bool ap[2] = {};
    std::vector<uint64_t> acts;
  };
  Watch watch_;
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("pipe_ap_close_new_hit", PipeApCloseNewHit);

// READ RELEASED BY ITS PARTIAL WRITE
// Streaming reads on ports 2 and 3 keep a read eligible, so partial writes from port 0 or 1 stay
// queued after their B. Reads of their blocks then wait on them, the write batch issues the
// writes, and the reads must go as soon as the turnaround allows, after their writes. Rounds write
// one to four blocks of one page, so one batch can release several reads at once.
class PipeRawRelease : public CheckedTest {
  static constexpr int kRounds = 60;

  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    dfi_.on_column = [this](const DramCommand& command, int row) { column(command, row); };
    CoverDelta released(h, "raw_partial_release_at_once");
    unsigned quick = 0, checked = 0;
    for (int round = 0; round < kRounds; round++) {
      int pc = int(draw.below(kNumPc));
      int bank = int(draw.below(kNumBanks));
      int row = int(draw.below(kNumRows));
      int blocks = round % 3 == 0 ? 1 : 1 + int(draw.below(4));
      watch_.clear();
      std::vector<uint32_t> addresses;
      for (int i = 0; i < blocks; i++) {
        uint32_t addr = page_address(pc, bank, row, int(draw.below(kNumCols)));
        if (std::find(addresses.begin(), addresses.end(), addr) != addresses.end()) continue;
        addresses.push_back(addr);
        watch_[map_.location(addr)] = Pair();
      }

      for (int p = 2; p < kNumPorts; p++) {
        traffic_.set_source(p, limited(streaming_reads(h.seed() * 100 + uint64_t(round), p), 24));
      }
      cycles(h, 30);
      int writer = int(draw.below(2));
      int reader = draw.below(3) ? 1 - writer : writer;
      for (uint32_t addr : addresses) {
        h.axi(writer).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), (draw.strobe() & ~1u) | 2u);
      }
      for (int i = 0; i < 200 && h.axi(writer).writes_outstanding() + h.axi(writer).writes_waiting(); i++) cycles(h, 1);
      cycles(h, draw.below(3));
      for (uint32_t addr : addresses) h.axi(reader).read_incr(uint8_t(draw.below(kIdCount)), addr, 1);
      settle(h, 12000, "reads behind partial writes");
      cycles(h, 20 + draw.below(100));

      // The reads of a round go after the last write of their batch
      uint64_t turnaround = (h.timing().wl + 2 + h.timing().wtr_l + 3) / 4;
      uint64_t last_write = 0;
      for (const auto& entry : watch_) last_write = std::max(last_write, entry.second.write);
      for (const auto& entry : watch_) {
        const Pair& pair = entry.second;
        if (!pair.write || !pair.read) {
          h.error("round %d: block pc %d bank %d row %d col %d: WR at cycle %llu, RD at cycle %llu", round,
                  location_pc(entry.first), location_bank(entry.first), location_row(entry.first),
                  location_col(entry.first), (unsigned long long)pair.write, (unsigned long long)pair.read);
          continue;
        }
        checked++;
        if (pair.read < pair.write) {
          h.error("round %d: RD of a block at cycle %llu before the partial WR at %llu that its AR followed", round,
                  (unsigned long long)pair.read, (unsigned long long)pair.write);
        }
        if (pair.read <= last_write + turnaround + 2) quick++;
        gaps_[std::min<uint64_t>(pair.read - std::min(pair.read, last_write), 15)]++;
      }
    }
    h.note("%u reads behind partial writes, %u issued within the turnaround plus two cycles of the last write (cover "
           "%llu)", checked, quick, (unsigned long long)released.count());
    std::string text;
    for (uint64_t gap : gaps_) text += " " + std::to_string(gap);
    h.note("cycles from the last write of the batch to the read, 0 to 15:%s", text.c_str());
    expect(h, quick >= checked / 2 && released.count() >= 20,
           "only %u of %u reads went right after their partial write (cover %llu)", quick, checked,
           (unsigned long long)released.count());
  }

  void column(const DramCommand& command, int row) {
    if (row < 0) return;
    auto found = watch_.find(column_location(command, row));
    if (found == watch_.end()) return;
    uint64_t& cycle = command.op == DramOp::kWr ? found->second.write : found->second.read;
    if (!cycle) cycle = command.cycle;
  }

  static Source limited(Source source, uint64_t count) {
    auto left = std::make_shared<uint64_t>(count);
    return [=](Access& access) { return *left > 0 && (--*left, source(access)); };
  }

  struct Pair {
    uint64_t write = 0;
    uint64_t read = 0;
  };
  AddressMap map_ = AddressMap::defaults();
  std::map<uint32_t, Pair> watch_;
  uint64_t gaps_[16] = {};
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("pipe_raw_release", PipeRawRelease);

}  // namespace
}  // namespace sbm
