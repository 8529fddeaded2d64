#include <algorithm>
#include <deque>
#include <map>
#include <set>

#include "traffic.h"

namespace sbm {
namespace {

// Unloaded page-hit read, AR handshake to first R beat, from the stage table of the specification:
// AR to RD 6 with the two-beat front end and the direct command path, RD to R 8 with the return
// cut-through
constexpr uint64_t kUnloadedHit = 14;

uint32_t page_of(uint32_t location) { return location & ~uint32_t(kNumCols - 1); }

uint32_t column_location(const DramCommand& command) {
  return uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(command.row) << 5 | uint32_t(command.col);
}

Source script(std::vector<Access> accesses) {
  auto list = std::make_shared<std::deque<Access>>(accesses.begin(), accesses.end());
  return [list](Access& access) {
    if (list->empty()) return false;
    access = list->front();
    list->pop_front();
    return true;
  };
}

// 256-byte aligned bursts at random pages, each from an ID of its own port
Source random_bursts(uint64_t seed, unsigned gap, unsigned ids = 4) {
  auto draw = std::make_shared<Draw>(seed);
  return [=](Access& access) {
    uint32_t addr = uint32_t(draw->below(kBytes >> 8)) << 8;
    access = read_access(uint8_t(draw->below(ids)), addr, 7);
    access.gap = gap;
    return true;
  };
}

// HELD PAGES
// Follows every access from its AR or W handshake to its column on the DFI, and the hold of every
// bank. In adaptive mode a column without auto-precharge needs another access to its page, queued
// or pending, so one with no other access of its page outstanding is an error. A bank held by such
// a column must see another column, or close, by the cycle in which the PRE of its run-out hold
// reaches the DFI. By default this is only checked when no access of the page is outstanding,
// because a queued hit ends the hold and may keep the page open as long as it waits. A test whose
// held banks take no other traffic makes them strict, so a held page must close in time even while
// its pending beat waits at the port.
class HoldChecker : public Listener {
 public:
  // The hold of a column chosen in cycle c runs out in cycle c + 1 + HOLD, and its PRE is chosen
  // from then on and driven after the command delay. The slack covers the row phase of PC1 and a
  // row slot taken by refresh work or by the PRE of another bank whose hold ran out in the same
  // cycle. The command delay is 4 cycles at most (2 with the direct command path and the default
  // WL), and only the deadlines after a POLICY write depend on it, so the larger value is taken.
  static constexpr uint64_t kCommandDelay = 4;
  static constexpr uint64_t kSlack = 3;

  // A refresh that closed a held bank follows the close within tRAS and tRP of the default set
  static constexpr uint64_t kRefreshAfterClose = 24;

  struct Held {
    bool active = false;
    int row = -1;
    uint64_t column = 0;      // DFI cycle of the column that started the hold
    uint64_t deadline = 0;    // last DFI cycle for its PRE
    bool reported = false;
  };

  void attach(Harness& h) { harness_ = &h; }
  uint64_t hold() const { return hold_; }
  void set_strict(int pc, int bank, bool strict) { strict_[pc][bank] = strict; }
  void set_strict_all(bool strict) {
    for (auto& pc : strict_) std::fill(pc, pc + kNumBanks, strict);
  }

  bool any_held() const {
    for (const auto& pc : held_) {
      for (const Held& bank : pc) {
        if (bank.active) return true;
      }
    }
    return false;
  }
  bool held(int pc, int bank) const { return held_[pc][bank].active; }

  uint64_t holds() const { return holds_; }
  uint64_t closed_by_precharge() const { return closed_pre_; }    // held bank closed by PRE or PREA
  uint64_t closed_for_refresh() const { return closed_refresh_; }  // held bank closed, then refreshed
  uint64_t closed_by_column() const { return closed_ap_; }
  uint64_t longest() const { return longest_; }                    // column to close of a held bank

  // Called by tests once per cycle, and by every event, so a late close is seen however the clock
  // was run
  void check(uint64_t now) {
    for (int pc = 0; pc < kNumPc; pc++) {
      for (int bank = 0; bank < kNumBanks; bank++) {
        Held& held = held_[pc][bank];
        if (!held.active || held.reported || now <= held.deadline) continue;
        uint32_t page = uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(held.row) << 5;
        if (!strict_[pc][bank] && outstanding(page)) continue;
        held.reported = true;
        harness_->error("pc %d bank %d row %d still open at cycle %llu after a column without auto-precharge at cycle "
                        "%llu, its hold must have closed it by cycle %llu (HOLD %llu)%s",
                        pc, bank, held.row, (unsigned long long)now, (unsigned long long)held.column,
                        (unsigned long long)held.deadline, (unsigned long long)hold_,
                        outstanding(page) ? ", an access of the page is waiting" : ", no access of the page is outstanding");
      }
    }
  }

  void on_reset(uint64_t cycle) override {
    accesses_.clear();
    for (int pc = 0; pc < kNumPc; pc++) {
      std::fill(held_[pc], held_[pc] + kNumBanks, Held());
      std::fill(after_pre_[pc], after_pre_[pc] + kNumBanks, false);
    }
    mode_ = reg::kModeAdaptive;
    hold_ = reg::kPolicyHoldReset;
    changed_ = cycle;
  }

  void on_ar(uint64_t cycle, int, const AxiReadBurst& burst) override {
    check(cycle);
    if (expected_response(burst.address) != kRespOkay) return;
    for (unsigned beat = 0; beat <= burst.address.len; beat++) {
      accesses_[map_.location(beat_address(burst.address, beat))].reads.push_back(key(burst.serial, beat));
    }
  }

  void on_w(uint64_t cycle, int, const AxiWriteBurst& burst, int beat) override {
    check(cycle);
    if (expected_response(burst.address) != kRespOkay) return;
    accesses_[map_.location(beat_address(burst.address, unsigned(beat)))].writes++;
  }

  // An R beat consumes one RD of its block where one is pending, and none when it was forwarded.
  // The RDs of a block may belong to other beats than the ones that return first, so the count of
  // unissued beats that this gives can only be too high, never too low.
  void on_r(uint64_t cycle, int, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst* burst, int beat) override {
    check(cycle);
    if (!burst || expected_response(burst->address) != kRespOkay) return;
    uint32_t location = map_.location(beat_address(burst->address, unsigned(beat)));
    auto entry = accesses_.find(location);
    if (entry == accesses_.end()) return;
    Accesses& counts = entry->second;
    auto found = std::find(counts.reads.begin(), counts.reads.end(), key(burst->serial, unsigned(beat)));
    if (found == counts.reads.end()) return;
    counts.reads.erase(found);
    if (counts.issued) counts.issued--;
    if (counts.reads.empty() && counts.writes == 0) accesses_.erase(entry);
  }

  // A write is in force from the cycle after its access phase. Leaving adaptive mode ends every
  // hold at once, and a new HOLD moves the end of each hold.
  void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override {
    if (!write || slverr || (addr & 0xffc) != reg::kPolicy) return;
    uint32_t mode = data & 3;
    uint64_t hold = reg::policy_hold(data);
    uint64_t force = cycle + 1;
    if (mode == mode_ && hold == hold_) return;
    mode_ = mode;
    hold_ = hold;
    changed_ = force;
    for (auto& pc : held_) {
      for (Held& held : pc) {
        if (!held.active) continue;
        uint64_t end = mode == reg::kModeAdaptive ? std::max(force, held.column - kCommandDelay + 1 + hold) : force;
        held.deadline = std::min(held.deadline, end + kCommandDelay + kSlack);
      }
    }
  }

  void on_dram_cmd(const DramCommand& command) override {
    check(command.cycle);
    if (command.pc < 0) return;
    int pc = command.pc;
    switch (command.op) {
      case DramOp::kAct:
        after_pre_[pc][command.bank] = false;
        break;
      case DramOp::kPre:
        close(pc, command.bank, true, command.cycle);
        break;
      case DramOp::kPrea:
        for (int bank = 0; bank < kNumBanks; bank++) close(pc, bank, true, command.cycle);
        break;
      case DramOp::kRefPb:
        if (after_pre_[pc][command.bank] && command.cycle <= closed_at_[pc][command.bank] + kRefreshAfterClose) {
          closed_refresh_++;
        }
        after_pre_[pc][command.bank] = false;
        close(pc, command.bank, false, command.cycle);
        break;
      case DramOp::kRefAb:
        for (int bank = 0; bank < kNumBanks; bank++) {
          if (after_pre_[pc][bank] && command.cycle <= closed_at_[pc][bank] + kRefreshAfterClose) closed_refresh_++;
          after_pre_[pc][bank] = false;
          close(pc, bank, false, command.cycle);
        }
        break;
      case DramOp::kRd:
      case DramOp::kWr:
        column(command);
        break;
      default:
        break;
    }
  }

 private:
  struct Accesses {
    std::deque<uint64_t> reads;   // read beats without R, in AR order
    unsigned issued = 0;          // RDs seen for them
    unsigned writes = 0;          // write beats without WR
  };

  static uint64_t key(uint64_t serial, unsigned beat) { return serial << 8 | beat; }

  bool outstanding(uint32_t page) const {
    for (auto entry = accesses_.lower_bound(page); entry != accesses_.end() && entry->first < page + kNumCols; ++entry) {
      const Accesses& counts = entry->second;
      if (counts.writes || counts.reads.size() > counts.issued) return true;
    }
    return false;
  }

  void close(int pc, int bank, bool precharge, uint64_t cycle) {
    Held& held = held_[pc][bank];
    if (held.active) {
      longest_ = std::max(longest_, cycle - held.column);
      if (precharge) {
        closed_pre_++;
        after_pre_[pc][bank] = true;
        closed_at_[pc][bank] = cycle;
      }
    }
    held = Held();
  }

  void column(const DramCommand& command) {
    int pc = command.pc;
    bool write = command.op == DramOp::kWr;
    uint32_t location = column_location(command);
    auto entry = accesses_.find(location);
    if (entry != accesses_.end()) {
      if (!write) {
        entry->second.issued++;
      } else if (entry->second.writes) {
        entry->second.writes--;
        if (entry->second.reads.empty() && entry->second.writes == 0) accesses_.erase(entry);
      }
    }

    Held& held = held_[pc][command.bank];
    if (command.ap) {
      if (held.active) {
        closed_ap_++;
        after_pre_[pc][command.bank] = true;
        closed_at_[pc][command.bank] = command.cycle;
        longest_ = std::max(longest_, command.cycle - held.column);
      }
      held = Held();
      return;
    }
    held = Held();

    // The column was chosen kCommandDelay cycles before the DFI shows it. Around a POLICY write the
    // rule in force at the choice is not known exactly, so such columns are left alone.
    if (command.cycle < changed_ + kCommandDelay + 1 || mode_ != reg::kModeAdaptive) return;
    if (!outstanding(page_of(location))) {
      harness_->error("%s to pc %d bank %d row %d col %d at cycle %llu without auto-precharge, with no other access "
                      "of its page outstanding",
                      write ? "WR" : "RD", pc, command.bank, command.row, command.col,
                      (unsigned long long)command.cycle);
    }
    if (hold_ == 0) return;
    const Timing& timing = harness_->timing();
    uint64_t recovery = ((write ? timing.wl + 2 + timing.wr : timing.rtp) + 3) / 4;
    holds_++;
    held.active = true;
    held.row = command.row;
    held.column = command.cycle;
    held.deadline = command.cycle + std::max<uint64_t>(1 + hold_, recovery) + kSlack;
  }

  Harness* harness_ = nullptr;
  AddressMap map_ = AddressMap::defaults();
  uint64_t hold_ = reg::kPolicyHoldReset;
  uint32_t mode_ = reg::kModeAdaptive;
  uint64_t changed_ = 0;                     // first cycle of the last POLICY change
  std::map<uint32_t, Accesses> accesses_;    // by location
  Held held_[kNumPc][kNumBanks];
  bool after_pre_[kNumPc][kNumBanks] = {};   // held bank closed, no ACT since
  uint64_t closed_at_[kNumPc][kNumBanks] = {};
  bool strict_[kNumPc][kNumBanks] = {};
  uint64_t holds_ = 0;
  uint64_t closed_pre_ = 0;
  uint64_t closed_refresh_ = 0;
  uint64_t closed_ap_ = 0;
  uint64_t longest_ = 0;
};

// Commands of one stretch of a test, per pseudo-channel and bank
class CommandTrace : public Listener {
 public:
  void on_reset(uint64_t) override { commands.clear(); }
  void on_dram_cmd(const DramCommand& command) override {
    if (recording) commands.push_back(command);
  }
  void start() {
    commands.clear();
    recording = true;
  }
  bool recording = false;
  std::vector<DramCommand> commands;
};

class StreamTest : public CheckedTest {
 protected:
  void start(Harness& h) override {
    hold_.attach(h);
    h.add_listener(&hold_);
    h.add_listener(&trace_);
    hold_.on_reset(h.cycle());
    CheckedTest::start(h);
  }

  void stepped(Harness& h) override { hold_.check(h.cycle()); }

  void finish(Harness& h) override {
    h.note("held pages: %llu holds, %llu closed by PRE or PREA (%llu of them for refresh), %llu ended by a column "
           "with auto-precharge, longest %llu cycles from column to close, HOLD %llu",
           (unsigned long long)hold_.holds(), (unsigned long long)hold_.closed_by_precharge(),
           (unsigned long long)hold_.closed_for_refresh(), (unsigned long long)hold_.closed_by_column(),
           (unsigned long long)hold_.longest(), (unsigned long long)hold_.hold());
    CheckedTest::finish(h);
  }

  // A test whose case did not occur cannot pass, because it then checked nothing of the case
  void reached(Harness& h, uint64_t count, uint64_t wanted, const char* what) {
    h.note("%s: %llu (want at least %llu)", what, (unsigned long long)count, (unsigned long long)wanted);
    expect(h, count >= wanted, "case not reached: %s %llu times, want at least %llu", what,
           (unsigned long long)count, (unsigned long long)wanted);
  }

  HoldChecker hold_;
  CommandTrace trace_;
};

// LONE BURSTS
// The controller is idle before each access. A single beat to a closed bank must close with
// auto-precharge, with no hold and no PRE. A 256-byte burst gives four beats to one page in each
// pseudo-channel, and its later beats are queued or pending while the earlier ones issue, so each
// page opens once and only its last column carries auto-precharge.
class StreamLoneBurst : public StreamTest {
  static constexpr int kTrials = 48;

  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    int single_ok = 0, burst_ok = 0, skipped = 0;
    for (int trial = 0; trial < kTrials; trial++) {
      bool burst = trial % 2 == 1;
      int port = int(draw.below(kNumPorts));
      uint32_t addr = burst ? uint32_t(draw.below(kBytes >> 8)) << 8 : block_address(draw.below(uint64_t(1) << 25));
      trace_.start();
      h.axi(port).read_incr(uint8_t(draw.below(kIdCount)), addr, burst ? 8 : 1);
      settle(h, 2000, "lone access");
      cycles(h, 40);
      trace_.recording = false;

      // Expected pages and columns, from the map
      std::map<uint32_t, int> columns;   // page -> RD count expected
      for (unsigned beat = 0; beat < (burst ? 8u : 1u); beat++) columns[page_of(ref_.map().location(addr + 32 * beat))]++;

      bool refreshed = false;
      std::map<uint32_t, std::vector<DramCommand>> per_page;
      for (const DramCommand& command : trace_.commands) {
        if (command.pc < 0) continue;
        for (const auto& page : columns) {
          if (location_pc(page.first) != command.pc || location_bank(page.first) != command.bank) continue;
          if (command.op == DramOp::kRefPb || command.op == DramOp::kRefAb || command.op == DramOp::kPrea) {
            refreshed = true;
          }
          per_page[page.first].push_back(command);
        }
      }
      if (refreshed) {
        skipped++;
        continue;
      }
      bool good = true;
      for (const auto& page : columns) {
        unsigned activates = 0, precharges = 0, reads = 0, closing = 0;
        bool last_ap = false;
        for (const DramCommand& command : per_page[page.first]) {
          if (command.op == DramOp::kAct) activates++;
          if (command.op == DramOp::kPre) precharges++;
          if (command.op == DramOp::kRd) {
            reads++;
            closing += command.ap;
            last_ap = command.ap;
          }
        }
        bool ok = activates == 1 && precharges == 0 && reads == unsigned(page.second) && closing == 1 && last_ap;
        if (!ok) {
          h.error("trial %d, %s at 0x%08x from port %d: pc %d bank %d row %d saw %u ACT, %u PRE, %u RD (want %d), "
                  "%u with auto-precharge, last %s; want one ACT, no PRE and auto-precharge on the last RD only",
                  trial, burst ? "256-byte burst" : "single beat", addr, port, location_pc(page.first),
                  location_bank(page.first), location_row(page.first), activates, precharges, reads, page.second,
                  closing, last_ap ? "with" : "without");
        }
        good &= ok;
      }
      if (good) (burst ? burst_ok : single_ok)++;
    }
    h.note("lone accesses: %d single beats and %d bursts as expected, %d trials skipped because their bank was "
           "refreshed or precharged by PREA meanwhile", single_ok, burst_ok, skipped);
    expect(h, skipped <= kTrials / 4, "%d of %d trials skipped for refresh", skipped, kTrials);
  }
};
SBM_REGISTER_TEST("stream_lone_burst", StreamLoneBurst);

// HOLD AT A FULL READ QUEUE
// Ports 1 to 3 fill the PC0 read queue with single beats to many rows of one bank, which drain
// one activate at a time. Port 0 sends one 256-byte burst at a time to pages of other banks, so
// a beat of its burst often waits at the full queue while the column before it has left the page
// open. The held page must then close within the hold, and the test must not deadlock.
class StreamHoldQueueFull : public StreamTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    int slow_bank = int(draw.below(kNumBanks));
    hold_.set_strict_all(true);
    hold_.set_strict(0, slow_bank, false);
    traffic_.set_limits(64, 64);
    for (int p = 1; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p));
      traffic_.set_source(p, [=](Access& access) {
        access = read_access(uint8_t(d->below(kIdCount)), page_address(0, slow_bank, int(d->below(kNumRows)),
                                                                        int(d->below(kNumCols))));
        return true;
      });
    }
    // Port 0 waits for each burst to return before the next, so each one meets the full queue alone
    Draw d(port_seed(h.seed(), 0));
    uint64_t closed = hold_.closed_by_precharge();
    for (int burst = 0; burst < 30; burst++) {
      uint32_t addr = 0;
      do {
        addr = uint32_t(d.below(kBytes >> 8)) << 8;
      } while (location_bank(ref_.map().location(addr)) == slow_bank);
      h.axi(0).read_incr(uint8_t(d.below(4)), addr, 8);
      for (int i = 0; i < 5000 && h.axi(0).reads_outstanding() + h.axi(0).reads_waiting(); i++) cycles(h, 1);
      cycles(h, d.below(100));
    }
    uint64_t expired = hold_.closed_by_precharge() - closed;
    traffic_.stop();
    settle(h, 40000, "queue-full run");
    reached(h, expired, 3, "held pages closed by PRE while the queue was full");
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("stream_hold_queue_full", StreamHoldQueueFull);

// BYPASS LIMIT DURING A HOLD
// Port 0 sends one 256-byte burst at a time to one page of PC0 bank b (and its PC1 half), so the
// page is held between its beats. Port 3 reads another row of bank b every few hundred cycles,
// often while the page is held. With BYPASS_LIMIT 1 the younger beats of port 0 may pass each
// port 3 read at most once, and the bank must then close for it.
class StreamHoldBypassLimit : public StreamTest {
  static constexpr int kVictims = 120;

  void run(Harness& h) override {
    h.add_listener(&bypass_);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    init(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, 1));
    bypass_.set_limit(1);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    uint32_t base = page_address(0, bank, row, 0) & ~uint32_t(0xff);
    traffic_.set_limits(8, 8);

    auto d0 = std::make_shared<Draw>(port_seed(h.seed(), 0));
    traffic_.set_source(0, [=](Access& access) {
      access = read_access(uint8_t(d0->below(4)), base, 7);
      return true;
    });
    auto d3 = std::make_shared<Draw>(port_seed(h.seed(), 3));
    auto left = std::make_shared<int>(kVictims);
    traffic_.set_source(3, [=](Access& access) {
      if ((*left)-- <= 0) return false;
      int other = int(d3->below(kNumRows - 1));
      if (other >= row) other++;
      access = read_access(uint8_t(d3->below(kIdCount)), page_address(0, bank, other, int(d3->below(kNumCols))));
      access.gap = 75 + unsigned(d3->below(75));
      return true;
    });

    uint64_t during_hold = 0;
    uint64_t accepted = h.axi(3).ar_count();
    for (int i = 0; i < kVictims * 150 + 2000; i++) {
      cycles(h, 1);
      if (h.axi(3).ar_count() != accepted) {
        accepted = h.axi(3).ar_count();
        if (hold_.held(0, bank)) during_hold++;
      }
    }
    traffic_.stop();
    settle(h, 20000, "bypass run");
    h.note("port 3 reads: %llu matched to their RD, most younger hits before one %u (limit 1)",
           (unsigned long long)bypass_.checked(), bypass_.worst());
    expect(h, bypass_.checked() >= kVictims - 10, "only %llu port 3 reads matched to their RD",
           (unsigned long long)bypass_.checked());
    reached(h, during_hold, 5, "port 3 reads accepted while bank b was held");
  }

  BypassChecker bypass_;
};
SBM_REGISTER_TEST("stream_hold_bypass_limit", StreamHoldBypassLimit);

// REFRESH URGENT DURING A HOLD
// POSTPONE_LIMIT 1 makes every due refresh urgent at once, PULLIN_LIMIT 0 keeps refresh from being
// pulled in while the queues are empty, and a short tREFI brings a refresh to some bank every 32
// cycles, while four ports stream one burst at a time to random pages. Urgent refreshes then land
// on held banks, which must close for them by PRE or by the auto-precharge of their next column,
// and the debt must stay in bounds.
class StreamHoldRefreshUrgent : public StreamTest {
  void run(Harness& h) override {
    refresh_.postpone_limit = 1;
    refresh_.pullin_limit = 0;
    timing_.refi = 2048;
    init(h);
    traffic_.set_limits(8, 8);
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, random_bursts(port_seed(h.seed(), p), 0));
    cycles(h, 20000);
    uint64_t refreshed = hold_.closed_for_refresh();
    traffic_.stop();
    settle(h, 20000, "refresh run");
    h.note("largest refresh debt seen by the DRAM model: %lld", (long long)h.dram().max_refresh_debt());
    reached(h, refreshed, 3, "held banks closed and then refreshed before their next ACT");
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("stream_hold_refresh_urgent", StreamHoldRefreshUrgent);

// MODE SWITCHED WHILE A BANK IS HELD
// Two ports stream one burst at a time while POLICY.MODE changes at random, often in the cycles
// after a column left a page held. The run ends in closed mode, where every held page must still
// close within its hold.
class StreamHoldModeSwitch : public StreamTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    traffic_.set_limits(8, 8);
    for (int p = 0; p < 2; p++) traffic_.set_source(p, random_bursts(port_seed(h.seed(), p), 0));
    uint64_t switched_held = 0;
    uint64_t next = h.cycle() + 50;
    uint64_t end = h.cycle() + 16000;
    uint32_t mode = reg::kModeAdaptive;
    while (h.cycle() < end && switched_held < 200) {
      cycles(h, 1);
      if (h.cycle() < next) continue;
      if (mode == reg::kModeAdaptive) {
        // Leave adaptive mode only while a page is held
        if (!hold_.any_held()) continue;
        mode = draw.below(2) ? reg::kModeClosed : reg::kModeOpen;
        switched_held++;
      } else {
        mode = draw.below(4) ? reg::kModeAdaptive : reg::kModeClosed + reg::kModeOpen - mode;
      }
      h.apb_write_ok(reg::kPolicy, reg::policy(mode, 8));
      next = h.cycle() + 20 + draw.below(200);
    }
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeClosed, 8));
    traffic_.stop();
    settle(h, 20000, "mode switch run");
    reached(h, switched_held, 40, "mode switches while a bank was held");
  }
};
SBM_REGISTER_TEST("stream_hold_mode_switch", StreamHoldModeSwitch);

// SELF-REFRESH REQUESTED WITH A HELD BANK
// SR_REQ is written in the cycle after a column left a page held, while two ports stream. SRE
// must follow within the self-refresh bound with every bank closed, and the traffic must resume
// after the exit.
class StreamHoldSelfRefresh : public StreamTest {
  void run(Harness& h) override {
    init(h);
    traffic_.set_limits(8, 8);
    for (int p = 0; p < 2; p++) traffic_.set_source(p, random_bursts(port_seed(h.seed(), p), 0));
    MixShape shape;
    shape.count = 0;
    shape.max_len = 3;
    traffic_.set_source(2, mix(h.seed(), 2, shape));
    uint64_t requested_held = 0;
    for (int round = 0; round < 6; round++) {
      cycles(h, 500);
      for (int i = 0; i < 2000 && !hold_.any_held(); i++) cycles(h, 1);
      if (!hold_.any_held()) continue;
      requested_held++;
      uint64_t requested = h.cycle();
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      uint64_t waited = 0;
      while (!h.dram().in_self_refresh() && waited++ < kSelfRefreshBound + 200) cycles(h, 1);
      expect(h, h.dram().in_self_refresh() && h.cycle() - requested <= kSelfRefreshBound + 2,
             "round %d: SRE %llu cycles after SR_REQ written with a bank held (bound %llu)", round,
             (unsigned long long)(h.cycle() - requested), (unsigned long long)kSelfRefreshBound);
      cycles(h, 300);
      h.apb_write_ok(reg::kCtrl, 0);
    }
    traffic_.stop();
    settle(h, 20000, "self-refresh run");
    reached(h, requested_held, 4, "SR_REQ written with a bank held");
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("stream_hold_self_refresh", StreamHoldSelfRefresh);

// POWER-DOWN REQUESTED WITH A HELD BANK
// A channel with a pending beat is not idle, so power-down can only be requested while a page is
// held, not entered. Two ports stream one burst at a time with PD_ENABLE clear. As soon as a page is
// held, the sources stop and PD_ENABLE is set with an idle count of 4, so the entry follows the
// last beats of the held page. Every trial must reach power-down with every bank closed, which the
// DRAM model checks, and leave it when the next trial starts.
class StreamHoldPowerDown : public StreamTest {
  static constexpr int kTrials = 20;
  static constexpr uint64_t kEntryWait = 2000;   // a liveness limit, not a figure of the specification

  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    traffic_.set_limits(8, 8);
    uint64_t requested_held = 0, entered = 0;
    for (int trial = 0; trial < kTrials; trial++) {
      h.apb_write_ok(reg::kPower, reg::power(false, 4));
      for (int p = 0; p < 2; p++) traffic_.set_source(p, random_bursts(port_seed(h.seed(), p) + uint64_t(trial) * 97, 0));
      cycles(h, 200 + draw.below(400));
      for (int i = 0; i < 2000 && !hold_.any_held(); i++) cycles(h, 1);
      bool held = hold_.any_held();
      traffic_.stop();
      h.apb_write_ok(reg::kPower, reg::power(true, 4));
      if (held) requested_held++;
      for (uint64_t i = 0; i < kEntryWait && !h.dram().in_power_down(); i++) cycles(h, 1);
      bool down = h.dram().in_power_down();
      expect(h, down, "trial %d: no power-down entry within %llu cycles of PD_ENABLE", trial,
             (unsigned long long)kEntryWait);
      if (down) entered++;
      cycles(h, 50);
    }
    h.apb_write_ok(reg::kPower, reg::power(true, 256));
    h.note("power-down entries %llu of %d trials", (unsigned long long)entered, kTrials);
    reached(h, requested_held, kTrials / 2, "PD_ENABLE written with a page held");
  }
};
SBM_REGISTER_TEST("stream_hold_power_down", StreamHoldPowerDown);

// RESET IN MID-BURST
// Four ports stream, so every front end holds pending-page tags, when the reset comes. In the first
// cycle after it every port offers a read and a write, which must wait for the new
// initialization. A lone burst to a page that was streamed before the reset then opens each of
// its pages once, so no tag from before the reset is left.
class StreamResetTags : public StreamTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    for (int round = 0; round < 3; round++) {
      if (round == 0) {
        init(h);
      } else {
        h.set_init_auto_start(round == 2);
        if (round == 1) h.start_init();
        if (!h.wait_init_done()) throw TestAbort{"initialization after reset did not complete"};
      }
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, streaming_reads(h.seed() + uint64_t(round), p));
      cycles(h, 1000 + draw.below(1000));
      streamed_ = last_ar_;
      h.reset(int(draw.below(8)) + 1);
      traffic_.clear_sources();
      uint64_t accepted = handshakes(h);
      for (int p = 0; p < kNumPorts; p++) {
        uint32_t addr = uint32_t(draw.below(kBytes >> 8)) << 8;
        h.axi(p).read_incr(uint8_t(p), addr, 8);
        h.axi(p).write_block(uint8_t(p + 8), addr + 0x1000, draw.block());
      }
      uint32_t status = 0xffffffffu;
      bool error = h.apb_read(reg::kStatus, status);
      expect(h, !error && (status & reg::kStatusInitDone) == 0, "STATUS after reset reads 0x%x", status);
      cycles(h, 100);
      expect(h, handshakes(h) == accepted, "AXI handshakes accepted before initialization");
    }
    h.set_init_auto_start(false);
    settle(h, 20000, "first accesses after reset");

    // A write sends its B from the queue, so queued writes are given time to reach the DRAM
    cycles(h, 500);

    // Lone burst after the last reset, to the last burst that port 0 streamed before it
    trace_.start();
    uint32_t addr = streamed_;
    h.axi(0).read_incr(1, addr, 8);
    settle(h, 2000, "lone burst after reset");
    cycles(h, 40);
    trace_.recording = false;
    unsigned activates[kNumPc] = {};
    for (const DramCommand& command : trace_.commands) {
      if (command.op == DramOp::kAct && command.pc >= 0) activates[command.pc]++;
    }
    h.note("lone burst after reset: %u and %u ACT in PC0 and PC1", activates[0], activates[1]);
    expect(h, activates[0] <= 1 && activates[1] <= 1, "lone burst after reset gave %u and %u ACT", activates[0],
           activates[1]);
  }

  void on_ar(uint64_t, int port, const AxiReadBurst& burst) override {
    if (port == 0) last_ar_ = burst.address.addr;
  }

  uint32_t last_ar_ = 0;
  uint32_t streamed_ = 0;

  uint64_t handshakes(Harness& h) {
    uint64_t count = 0;
    for (int p = 0; p < kNumPorts; p++) count += h.axi(p).aw_count() + h.axi(p).w_count() + h.axi(p).ar_count();
    return count;
  }
};
SBM_REGISTER_TEST("stream_reset_tags", StreamResetTags);

// CUT-THROUGH ORDER
// Port 0 reads bursts of one to eight beats, so consecutive beats of one ID alternate between the
// pseudo-channels, while its RREADY changes at random and the other ports stream. The reference
// model checks data, per-ID order and that no burst is interleaved. The several-ID variant draws
// IDs from eight.
template <unsigned kIds>
class StreamCutThrough : public StreamTest {
  void run(Harness& h) override {
    this->init(h);
    Draw draw(h.seed());
    auto d = std::make_shared<Draw>(port_seed(h.seed(), 0) + kIds);
    std::vector<uint32_t> pool;
    for (int i = 0; i < 48; i++) pool.push_back(uint32_t(draw.below(kBytes >> 8)) << 8);
    this->traffic_.set_source(0, [=](Access& access) {
      uint32_t addr = pool[d->below(pool.size())] + uint32_t(d->below(8)) * 32;
      uint8_t len = uint8_t(d->below(8));
      access = read_access(uint8_t(d->below(kIds)), addr, len);
      if (d->below(8) == 0) {
        access = write_access(*d, uint8_t(d->below(kIdCount)), addr, 0);
      }
      return true;
    });
    for (int p = 1; p < kNumPorts; p++) this->traffic_.set_source(p, streaming_reads(h.seed(), p));
    for (int stretch = 0; stretch < 40; stretch++) {
      h.axi(0).knobs().rready = draw.below(4) == 0 ? 1.0 : 0.2 + double(draw.below(80)) / 100.0;
      for (int p = 1; p < kNumPorts; p++) h.axi(p).knobs().rready = draw.below(2) ? 1.0 : 0.7;
      this->cycles(h, 100 + draw.below(200));
    }
    this->traffic_.stop();
  }
};
using StreamCutThroughOneId = StreamCutThrough<1>;
using StreamCutThroughIds = StreamCutThrough<8>;
SBM_REGISTER_TEST("stream_cut_through_one_id", StreamCutThroughOneId);
SBM_REGISTER_TEST("stream_cut_through_ids", StreamCutThroughIds);

// PARTITION FULL UNDER A TWO-PC BURST
// Port 0 fills its PC1 return partition with single beats to many rows of one PC1 bank, which
// drain slowly, and then reads two-beat bursts whose first beat is in PC0 and whose second is in
// PC1. The first beat returns quickly, but its burst may start on R only once the second beat
// holds a slot, so the older PC1 beats of other IDs must not be blocked behind it. Run once with
// RREADY high and once with it low until the partition is full.
class StreamPartitionTwoPc : public StreamTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    traffic_.set_limits(1024, 64);
    for (int round = 0; round < 2; round++) {
      h.axi(0).knobs().rready = round == 0 ? 1.0 : 0.0;
      std::vector<Access> port0;
      for (int i = 0; i < 72; i++) {
        port0.push_back(read_access(uint8_t(i % 40), page_address(1, bank, int(draw.below(kNumRows)),
                                                                    int(draw.below(kNumCols)))));
      }
      for (int i = 0; i < 8; i++) {
        uint32_t addr = block_address(draw.below(uint64_t(1) << 25) & ~uint64_t(1));   // PC0 then PC1
        port0.push_back(read_access(uint8_t(48 + i), addr, 1));
      }
      traffic_.set_source(0, script(port0));
      cycles(h, round == 0 ? 200 : 1500);
      h.axi(0).knobs().rready = round == 0 ? 1.0 : 0.6;
      settle(h, 40000, "partition round");
    }
  }
};
SBM_REGISTER_TEST("stream_partition_two_pc", StreamPartitionTwoPc);

// SPLITTING OF WRAP, NARROW AND ERROR BURSTS
// Every port sends WRAP, FIXED, narrow and error bursts of up to 16 beats among INCR bursts, reads
// and writes over a small pool of pages, with random back-pressure. The reference model checks
// every beat's data and response.
class StreamSplitShapes : public StreamTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    for (int i = 0; i < 6; i++) {
      for (uint32_t addr : page_blocks(block_address(draw.below(uint64_t(1) << 25)))) shape.pool.push_back(addr);
    }
    shape.write = 0.4;
    shape.max_len = 15;
    shape.narrow = 0.3;
    shape.wrap_fixed = 0.4;
    shape.errors = 0.1;
    shape.ids = 8;
    shape.count = 250;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 5 + 3, p, shape));
    for (int stretch = 0; stretch < 20 && !traffic_.exhausted(); stretch++) {
      for (int p = 0; p < kNumPorts; p++) {
        AxiKnobs& knobs = h.axi(p).knobs();
        knobs = AxiKnobs();
        if (draw.below(2)) {
          knobs.rready = 0.3 + double(draw.below(70)) / 100.0;
          knobs.bready = 0.3 + double(draw.below(70)) / 100.0;
          knobs.ar_valid = 0.5 + double(draw.below(50)) / 100.0;
          knobs.w_valid = 0.5 + double(draw.below(50)) / 100.0;
        }
      }
      cycles(h, 400);
    }
  }
};
SBM_REGISTER_TEST("stream_split_shapes", StreamSplitShapes);

// DIRECT COMMAND PATH
// Reads and writes with full and partial strobes over a few pages, in all three modes, with PHY
// delay 0, so row commands, columns of both slots, write data and forwarded reads follow each
// other closely. The DRAM model checks every timing rule and the write-data placement, and the
// reference model every read. An unloaded page miss and page hit are then timed against the
// stage table.
class StreamDirectPath : public StreamTest {
 public:
  StreamDirectPath() { read_delay_ = 0; }

 private:
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    for (int i = 0; i < 4; i++) {
      for (uint32_t addr : page_blocks(block_address(draw.below(uint64_t(1) << 25)))) shape.pool.push_back(addr);
    }
    shape.write = 0.4;
    shape.partial = 0.3;
    shape.max_len = 7;
    shape.count = 150;
    for (uint32_t mode : {reg::kModeAdaptive, reg::kModeClosed, reg::kModeOpen}) {
      h.apb_write_ok(reg::kPolicy, reg::policy(mode, 8));
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 7 + mode, p, shape));
      settle(h, 40000, "mode run");
    }

    // Unloaded latencies, AR handshake to the first R beat. A miss is timed in closed mode on fresh
    // blocks, and a hit in open mode on a page that a first read opened.
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeClosed, 8));
    uint64_t miss = ~uint64_t(0);
    for (int attempt = 0; attempt < 4; attempt++) {
      miss = std::min(miss, timed_read(h, 0, block_address(draw.below(uint64_t(1) << 25))));
    }
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeOpen, 8));
    uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
    timed_read(h, 1, addr);
    uint64_t hit = ~uint64_t(0);
    for (int attempt = 0; attempt < 4; attempt++) {
      int col = (location_col(ref_.map().location(addr)) + 1 + attempt) % kNumCols;
      hit = std::min(hit, timed_read(h, 2, column_address(addr, col)));
    }
    h.note("unloaded read, AR to first R: page miss %llu cycles, page hit %llu cycles (stage table %llu)",
           (unsigned long long)miss, (unsigned long long)hit, (unsigned long long)kUnloadedHit);
    expect(h, hit == kUnloadedHit, "unloaded page hit took %llu cycles, the stage table gives %llu",
           (unsigned long long)hit, (unsigned long long)kUnloadedHit);
  }

  // A refresh can hold the bank, so the caller takes the fastest of several reads
  uint64_t timed_read(Harness& h, uint8_t id, uint32_t addr) {
    ar_ = r_ = 0;
    timing_read_ = true;
    h.axi(0).read_incr(id, addr, 1);
    for (int i = 0; i < 2000 && !r_; i++) cycles(h, 1);
    timing_read_ = false;
    expect(h, ar_ && r_, "unloaded read to 0x%08x did not complete", addr);
    cycles(h, 30);
    return ar_ && r_ ? r_ - ar_ : ~uint64_t(0);
  }

  void on_ar(uint64_t cycle, int port, const AxiReadBurst&) override {
    if (timing_read_ && port == 0 && !ar_) ar_ = cycle;
  }
  void on_r(uint64_t cycle, int port, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst*, int) override {
    if (timing_read_ && port == 0 && !r_) r_ = cycle;
  }

  bool timing_read_ = false;
  uint64_t ar_ = 0;
  uint64_t r_ = 0;
};
SBM_REGISTER_TEST("stream_direct_path", StreamDirectPath);

}  // namespace
}  // namespace sbm
