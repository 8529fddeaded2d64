#pragma once

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "secded.h"
#include "traffic.h"

namespace sbm {

constexpr uint64_t kEccLatencyBound = 22400;

// Rows that the scrub tests keep for the walk, below which host traffic stays out of their blocks
constexpr int kScrubRows = 8;

// Scrubs of one pseudo-channel that can be queued at once, one per RMW buffer entry
constexpr uint32_t kScrubQueued = 8;

// Due scrubs that one pseudo-channel can owe
constexpr uint32_t kScrubOwed = 16;

// Longest command delay, from the choice of a column to its command on the DFI
constexpr uint64_t kMaxCommandDelay = 4;

// ECC TEST BASE
// Runs from a reset with ecc_enable high. Blocks are written in full and the test waits until
// their data is in the DRAM before it flips stored bits, so that every later read of them comes
// from the DRAM and meets the flips.
class EccTest : public CheckedTest {
 public:
  void start(Harness& h) override {
    h.set_ecc_enable(ecc_input_);
    h.reset();
    ref_.set_ecc(ecc_input_);
    // The DRAM model expects the poison pattern exactly in the words the reference model poisons
    ref_.set_poison_hook([&h](uint32_t where, unsigned words) {
      h.dram().expect_poison(location_pc(where), location_bank(where), location_row(where), location_col(where), words);
    });
    CheckedTest::start(h);
  }

  // The bound with ECC on counts RMW reads and scrub writes, and is checked where its assumptions hold
  void init_ecc(Harness& h) {
    init(h);
    uint64_t bound = mitigation_bound_ ? mitigation_latency_bound(timing_, h.row_hammer().rfm, true) : kEccLatencyBound;
    latency_.set_bound(bound + uint64_t(h.dram().read_delay() + 3) / 4);
  }

  // Data of one pseudo-channel and direction come in the order of their columns on the DFI
  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc < 0 || (command.op != DramOp::kRd && command.op != DramOp::kWr)) return;
    columns_[command.pc][command.op == DramOp::kWr].push_back(command);
    last_column_[command.pc] = command.cycle;
    column_count_[command.pc]++;
  }

  void on_dram_data(uint64_t cycle, int pc, int bank, int row, int col, bool write, const Block& data,
                    uint32_t) override {
    uint32_t where = uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(row) << 5 | uint32_t(col);
    if (write) written_.insert(where);
    uint64_t issued = cycle;   // data fed in directly carry no column
    std::deque<DramCommand>& columns = columns_[pc][write];
    if (!columns.empty()) {
      const DramCommand& column = columns.front();
      if (column.bank != bank || column.col != col) {
        harness().error("DRAM data of pc %d bank %d col %d follow the column of bank %d col %d", pc, bank, col, column.bank,
                        column.col);
      }
      issued = column.cycle;
      columns.pop_front();
    }
    if (scrub_.mode != ScrubMode::kOff) watch_scrub(cycle, issued, where, write, data);
  }

  void on_reset(uint64_t cycle) override {
    CheckedTest::on_reset(cycle);
    for (auto& channel : columns_) {
      for (auto& columns : channel) columns.clear();
    }
    written_.clear();
    ScrubMode mode = scrub_.mode;
    scrub_ = ScrubWatch();
    scrub_.mode = mode;
  }

 protected:
  uint32_t location(uint32_t addr) const { return ref_.map().location(addr); }

  void flip(Harness& h, uint32_t addr, const Block& data_xor, uint32_t check_xor) {
    uint32_t where = location(addr);
    h.dram().flip(location_pc(where), location_bank(where), location_row(where), location_col(where), data_xor,
                  check_xor);
    ref_.inject(where, data_xor, check_xor, h.cycle());
  }

  void unflip(Harness& h, uint32_t addr, const Block& data_xor, uint32_t check_xor) {
    uint32_t where = location(addr);
    h.dram().flip(location_pc(where), location_bank(where), location_row(where), location_col(where), data_xor,
                  check_xor);
    ref_.clear_injection(where);
  }

  // One full beat per block, the ports taking the blocks in turn, then until every block is in
  // the DRAM
  void write_blocks(Harness& h, const std::vector<uint32_t>& addresses, Draw& draw) {
    std::set<uint32_t> wanted;
    for (size_t index = 0; index < addresses.size(); index++) {
      h.axi(int(index % kNumPorts)).write_block(uint8_t(index % kIdCount), addresses[index], draw.block());
      uint32_t where = location(addresses[index]);
      written_.erase(where);
      wanted.insert(where);
    }
    settle(h, 100000, "writes of the blocks");
    uint64_t end = h.cycle() + 20000;
    auto all_in = [&] {
      return std::all_of(wanted.begin(), wanted.end(), [&](uint32_t where) { return written_.count(where) > 0; });
    };
    while (!all_in() && h.cycle() < end) cycles(h, 1);
    expect(h, all_in(), "written blocks did not reach the DRAM within 20,000 cycles");
    while (h.dram().data_in_flight()) cycles(h, 1);
  }

  void read_blocks(Harness& h, const std::vector<uint32_t>& addresses, int first_port = 0) {
    for (size_t index = 0; index < addresses.size(); index++) {
      h.axi(int((index + size_t(first_port)) % kNumPorts)).read_incr(uint8_t(index % kIdCount), addresses[index], 1);
    }
    settle(h, 100000, "reads of the blocks");
  }

  // Blocks at distinct DRAM locations on both pseudo-channels, or on one, outside the rows that
  // the scrub tests keep for the walk
  std::vector<uint32_t> distinct_blocks(Draw& draw, size_t count, int pc = -1) {
    std::vector<uint32_t> addresses;
    std::set<uint32_t> seen;
    while (addresses.size() < count) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
      uint32_t where = location(addr);
      if (location_row(where) < kScrubRows || (pc >= 0 && location_pc(where) != pc)) continue;
      if (seen.insert(where).second) addresses.push_back(addr);
    }
    return addresses;
  }

  // HANDSHAKES SEEN
  void on_b(uint64_t, int, uint8_t, uint8_t, const AxiWriteBurst* burst) override {
    if (burst) responded_.insert(burst->serial);
  }
  void on_r(uint64_t, int, uint8_t, const Block&, uint8_t, bool last, const AxiReadBurst* burst, int) override {
    if (burst && last) returned_.insert(burst->serial);
  }

  // Runs until the condition holds, and ends the test as a hang otherwise
  bool wait_for(Harness& h, const std::function<bool()>& condition, uint64_t max_cycles, const char* what) {
    uint64_t end = h.cycle() + max_cycles;
    while (!condition() && h.cycle() < end) cycles(h, 1);
    bool held = condition();
    expect(h, held, "%s: not done within %llu cycles", what, (unsigned long long)max_cycles);
    if (!held) throw TestAbort{"hang"};
    return held;
  }
  bool responded(uint64_t serial) const { return responded_.count(serial) > 0; }
  bool returned(uint64_t serial) const { return returned_.count(serial) > 0; }

  // Endless single-beat reads of random columns of the given pages, with IDs of their own
  static Source page_reads(uint64_t seed, const std::vector<std::array<int, 3>>& pages) {
    auto draw = std::make_shared<Draw>(seed);
    return [=](Access& access) {
      const auto& page = pages[draw->below(pages.size())];
      access = read_access(uint8_t(draw->below(kIdCount)), page_address(page[0], page[1], page[2], int(draw->below(kNumCols))));
      return true;
    };
  }

  // ERROR REPORTING
  // Counters, sticky bits, log and irq against the errors the reference model found since the
  // last mark. With `exact` set, the errors were found one read at a time, so the log must hold
  // the first of them.
  struct Mark {
    uint32_t ce[kNumPc];
    uint32_t ue[kNumPc];
    uint64_t ref_ce[kNumPc];
    uint64_t ref_ue[kNumPc];
    size_t events;
  };

  Mark mark(Harness& h) {
    Mark m;
    for (int pc = 0; pc < kNumPc; pc++) {
      m.ce[pc] = h.apb_read(reg::kCntEccCe + 16 * uint32_t(pc));
      m.ue[pc] = h.apb_read(reg::kCntEccUe + 16 * uint32_t(pc));
      m.ref_ce[pc] = ref_.corrected(pc);
      m.ref_ue[pc] = ref_.uncorrectable(pc);
    }
    m.events = ref_.ecc_events().size();
    return m;
  }

  void check_counters(Harness& h, const Mark& from, const char* what) {
    cycles(h, kReportDelay);
    for (int pc = 0; pc < kNumPc; pc++) {
      uint32_t ce = h.apb_read(reg::kCntEccCe + 16 * uint32_t(pc)) - from.ce[pc];
      uint32_t ue = h.apb_read(reg::kCntEccUe + 16 * uint32_t(pc)) - from.ue[pc];
      uint64_t want_ce = ref_.corrected(pc) - from.ref_ce[pc];
      uint64_t want_ue = ref_.uncorrectable(pc) - from.ref_ue[pc];
      expect(h, ce == want_ce && ue == want_ue, "%s: CNT_ECC_CE[%d] rose by %u and CNT_ECC_UE[%d] by %u, expected %llu and %llu",
             what, pc, ce, pc, ue, (unsigned long long)want_ce, (unsigned long long)want_ue);
    }
  }

  // ECC_STATUS and the log after the errors since `from`, when STATUS and the log were clear there
  void check_status(Harness& h, const Mark& from, bool exact, const char* what) {
    cycles(h, kReportDelay);
    std::vector<RefModel::EccEvent> events(ref_.ecc_events().begin() + long(from.events), ref_.ecc_events().end());
    bool any_ce = false, any_ue = false;
    for (const auto& event : events) (event.uncorrectable ? any_ue : any_ce) = true;
    uint32_t status = h.apb_read(reg::kEccStatus);
    uint32_t want = (any_ce ? reg::kEccStatusCe : 0) | (any_ue ? reg::kEccStatusUe : 0) |
                    (events.empty() ? 0 : reg::kEccStatusLogValid);
    expect(h, status == want, "%s: ECC_STATUS 0x%x, expected 0x%x after %zu errors", what, status, want, events.size());
    if (events.empty() || !(status & reg::kEccStatusLogValid)) return;
    uint32_t addr = h.apb_read(reg::kEccLogAddr);
    uint32_t info = h.apb_read(reg::kEccLogInfo);
    auto matches = [&](const RefModel::EccEvent& event) {
      return reg::ecc_log_pc(addr) == location_pc(event.location) && reg::ecc_log_bank(addr) == location_bank(event.location) &&
             reg::ecc_log_row(addr) == location_row(event.location) && reg::ecc_log_col(addr) == location_col(event.location) &&
             reg::ecc_log_word(info) == event.word && reg::ecc_log_syndrome(info) == event.syndrome &&
             reg::ecc_log_ue(info) == event.uncorrectable && reg::ecc_log_source(info) == uint32_t(event.source) &&
             (addr & 0x0000f0e0u) == 0 && (info & 0xfffcec00u) == 0;
    };
    bool found = exact ? matches(events.front()) : std::any_of(events.begin(), events.end(), matches);
    const auto& first = events.front();
    expect(h, found,
           "%s: log pc %d bank %d row %d col %d word %d syndrome 0x%02x UE %d source %d (0x%08x 0x%08x), %s pc %d bank %d "
           "row %d col %d word %d syndrome 0x%02x UE %d source %d",
           what, reg::ecc_log_pc(addr), reg::ecc_log_bank(addr), reg::ecc_log_row(addr), reg::ecc_log_col(addr),
           reg::ecc_log_word(info), reg::ecc_log_syndrome(info), reg::ecc_log_ue(info), reg::ecc_log_source(info), addr,
           info, exact ? "expected" : "matching none of the errors, the first being", location_pc(first.location),
           location_bank(first.location), location_row(first.location), location_col(first.location), first.word,
           first.syndrome, first.uncorrectable, first.source);
  }

  void clear_status(Harness& h) {
    h.apb_write_ok(reg::kEccStatus, reg::kEccStatusCe | reg::kEccStatusUe | reg::kEccStatusLogValid);
  }

  // Reporting follows an error by at most 6 cycles after its data, which is before its R
  static constexpr uint64_t kReportDelay = 8;

  // PATROL SCRUB
  // While watched, a DRAM read of a block that a pseudo-channel's walk has still to read is taken
  // as its scrub read, and the reference model predicts its errors and write-back. In strict mode
  // every read or write of a block below row kScrubRows must be the scrub's, except blocks that the
  // test lends to the host. Scrub reads queued together can reach the DFI out of walk order, but
  // every block is read once, no block is read before its scrub can have fallen due, and no block
  // is left behind when the walk stops.
  // Loose mode lets host accesses to any block pass and only follows the walk.
  enum class ScrubMode { kOff, kStrict, kLoose };

  struct ScrubWatch {
    ScrubMode mode = ScrubMode::kOff;
    bool started[kNumPc] = {};
    uint32_t first_step[kNumPc] = {};
    uint32_t next_step[kNumPc] = {};
    uint64_t reads[kNumPc] = {};
    uint64_t write_backs[kNumPc] = {};
    uint64_t first_cycle[kNumPc] = {};
    uint64_t last_cycle[kNumPc] = {};
    std::set<uint32_t> early[kNumPc];   // steps read ahead of next_step in strict mode
    uint32_t lead[kNumPc] = {};         // most steps a read came ahead of next_step
    std::vector<std::pair<uint64_t, uint32_t>> intervals;   // SCRUB_INTERVAL writes since reset
    uint64_t events = 0;   // errors the scrub reads found
    std::map<uint32_t, RefModel::ScrubOutcome> pending;   // write-backs owed, by location
    std::map<uint32_t, uint64_t> pending_read;            // DFI cycle of the read that owes each
    std::vector<std::pair<uint64_t, bool>> read_log[kNumPc];         // DFI cycle, write-back owed
    std::vector<std::pair<uint64_t, uint64_t>> write_back_log[kNumPc];   // DFI cycle, that of its read
    std::set<uint32_t> host;   // blocks the host may access, never taken as the walk's
    std::map<uint32_t, uint64_t> seen;   // cycle of each scrub read, by location
  };

  bool scrub_region(uint32_t where) const { return location_row(where) < kScrubRows; }

  // The issue cycle is that of the column on the DFI
  void watch_scrub(uint64_t cycle, uint64_t issued, uint32_t where, bool write, const Block& data) {
    int pc = location_pc(where);
    bool strict = scrub_.mode == ScrubMode::kStrict && scrub_region(where) && !scrub_.host.count(where);
    if (write) {
      auto owed = scrub_.pending.find(where);
      if (owed != scrub_.pending.end()) {
        scrub_.write_backs[pc]++;
        if (data != owed->second.image) {
          scrub_fault("scrub write-back of pc %d bank %d row %d col %d writes %s, expected %s", pc, location_bank(where),
                      location_row(where), location_col(where), block_text(data).c_str(),
                      block_text(owed->second.image).c_str());
        }
        scrub_.write_back_log[pc].push_back({issued, scrub_.pending_read[where]});
        scrub_.pending.erase(owed);
        scrub_.pending_read.erase(where);
      } else if (strict) {
        scrub_fault("write to pc %d bank %d row %d col %d, which no host write and no scrub write-back explains", pc,
                    location_bank(where), location_row(where), location_col(where));
      }
      return;
    }
    if (scrub_.mode == ScrubMode::kStrict) {
      if (scrub_region(where)) watch_walk_read(cycle, issued, where);
      return;
    }

    // Loose mode takes a read a little ahead of the walk as a scrub read too, because a scrub whose
    // old data was forwarded from a queued write reads nothing
    uint32_t ahead = (scrub_step(where) + kScrubSteps - scrub_.next_step[pc]) % kScrubSteps;
    bool next = !scrub_.host.count(where) && (scrub_.started[pc] ? ahead < 64 : scrub_region(where));
    if (!next) return;
    if (!scrub_.started[pc]) {
      scrub_.started[pc] = true;
      scrub_.first_step[pc] = scrub_step(where);
      scrub_.first_cycle[pc] = cycle;
    }
    scrub_.next_step[pc] = (scrub_step(where) + 1) % kScrubSteps;
    take_scrub_read(cycle, issued, where);
  }

  // The walk starts at next_step, which is block 0 after reset and where the walk stopped after a
  // pause
  void watch_walk_read(uint64_t cycle, uint64_t issued, uint32_t where) {
    int pc = location_pc(where);
    uint32_t step = scrub_step(where);
    uint32_t next = scrub_.next_step[pc];
    uint32_t ahead = (step + kScrubSteps - next) % kScrubSteps;
    std::set<uint32_t>& early = scrub_.early[pc];
    if (!walk_reachable(step, ahead, issued) || early.count(step)) {
      if (scrub_.host.count(where)) return;
      uint32_t behind = kScrubSteps - ahead;
      uint32_t walked = (next + kScrubSteps - scrub_.first_step[pc]) % kScrubSteps;
      bool again = early.count(step) || (scrub_.started[pc] && behind <= walked);
      uint32_t expected = scrub_location(pc, next);
      scrub_fault("DRAM read of pc %d bank %d row %d col %d %s, whose first block not yet read is bank %d row %d col %d",
                  pc, location_bank(where), location_row(where), location_col(where),
                  again ? "reads a block of the scrub walk twice in one pass" : "is off the scrub walk",
                  location_bank(expected), location_row(expected), location_col(expected));
      return;
    }
    if (!scrub_.started[pc]) {
      scrub_.started[pc] = true;
      scrub_.first_step[pc] = next;
      scrub_.first_cycle[pc] = cycle;
    }
    if (ahead == 0) {
      next = (next + 1) % kScrubSteps;
      while (early.erase(next)) next = (next + 1) % kScrubSteps;
      scrub_.next_step[pc] = next;
    } else {
      early.insert(step);
      scrub_.lead[pc] = std::max(scrub_.lead[pc], ahead);
    }
    take_scrub_read(cycle, issued, where);
  }

  // A read fewer than kScrubQueued steps ahead of the first block not yet read is always allowed.
  // Further ahead, the walk must have taken every step up to it since reset, where it starts at
  // block 0, so those scrubs must have fallen due by the read.
  bool walk_reachable(uint32_t step, uint32_t ahead, uint64_t issued) const {
    return ahead < kScrubQueued || uint64_t(step) < most_due(issued);
  }

  void take_scrub_read(uint64_t cycle, uint64_t issued, uint32_t where) {
    int pc = location_pc(where);
    scrub_.reads[pc]++;
    scrub_.last_cycle[pc] = cycle;
    scrub_.seen[where] = cycle;
    RefModel::ScrubOutcome outcome = ref_.scrub(where, cycle);
    scrub_.events += outcome.events.size();
    scrub_.read_log[pc].push_back({issued, outcome.write_back});
    if (!outcome.write_back) return;
    scrub_.pending[where] = outcome;
    scrub_.pending_read[where] = issued;
  }

  // A block that later scrub reads passed must have been read by the time the walk has stopped.
  // The walk then goes on past the gap, so a missing block is reported once.
  void check_scrub_gaps(const char* what) {
    for (int pc = 0; pc < kNumPc; pc++) {
      std::set<uint32_t>& early = scrub_.early[pc];
      if (early.empty()) continue;
      uint32_t next = scrub_.next_step[pc];
      uint32_t last = 0;
      for (uint32_t step : early) last = std::max(last, (step + kScrubSteps - next) % kScrubSteps);
      uint32_t missing = scrub_location(pc, next);
      scrub_fault("%s: block bank %d row %d col %d of the scrub walk of PC%d was never read, while %zu later blocks were", what,
                  location_bank(missing), location_row(missing), location_col(missing), pc, early.size());
      scrub_.next_step[pc] = (next + last + 1) % kScrubSteps;
      early.clear();
    }
  }

  void scrub_fault(const char* format_string, ...) __attribute__((format(printf, 2, 3))) {
    char text[512];
    va_list args;
    va_start(args, format_string);
    vsnprintf(text, sizeof text, format_string, args);
    va_end(args);
    scrub_faults_++;
    on_scrub_fault(text);
  }
  virtual void on_scrub_fault(const std::string& text) { harness().error("%s", text.c_str()); }

  // A scrub register that answers PSLVERR ends the test, because nothing after it could be judged
  void set_scrub_interval(Harness& h, uint32_t interval) {
    scrub_.intervals.push_back({h.cycle(), interval});
    if (!h.apb_write(reg::kScrubInterval, interval)) return;
    h.error("APB write of 0x%08x to SCRUB_INTERVAL gave PSLVERR", interval);
    throw TestAbort{"scrub registers"};
  }

  uint32_t scrub_counter(Harness& h, uint32_t addr) {
    uint32_t data = 0;
    if (!h.apb_read(addr, data)) return data;
    h.error("APB read of scrub counter 0x%03x gave PSLVERR", addr);
    throw TestAbort{"scrub registers"};
  }

  // Most scrubs of one pseudo-channel that can have fallen due by the given cycle, each one interval
  // after the one before, or after the scrub was turned on. A write of SCRUB_INTERVAL is taken from
  // the cycle its transfer began, which can only raise the figure.
  uint64_t most_due(uint64_t until) const {
    uint64_t count = 0;
    uint64_t last = 0;
    uint32_t interval = 0;
    const auto& writes = scrub_.intervals;
    for (size_t k = 0; k < writes.size() && writes[k].first <= until; k++) {
      uint64_t from = writes[k].first;
      uint64_t end = k + 1 < writes.size() ? std::min(writes[k + 1].first, until + 1) : until + 1;
      if (interval == 0) last = from;
      interval = writes[k].second;
      if (interval == 0) continue;
      for (uint64_t due = std::max(last + interval, from); due < end; due += interval) {
        count++;
        last = due;
      }
    }
    return count;
  }

  // Waits for the first scrub read of both pseudo-channels
  void wait_scrub_start(Harness& h, uint64_t max_cycles) {
    uint64_t end = h.cycle() + max_cycles;
    while (!(scrub_.started[0] && scrub_.started[1]) && h.cycle() < end) cycles(h, 1);
    expect(h, scrub_.started[0] && scrub_.started[1], "no scrub read on PC0 (%d) or PC1 (%d) within %llu cycles",
           scrub_.started[0], scrub_.started[1], (unsigned long long)max_cycles);
    if (!scrub_.started[0] || !scrub_.started[1]) throw TestAbort{"no scrub"};
  }

  // Waits until the walk of a pseudo-channel has passed the given step
  void wait_scrub_past(Harness& h, int pc, uint32_t step, uint64_t max_cycles) {
    uint64_t end = h.cycle() + max_cycles;
    auto passed = [&] { return scrub_.started[pc] && scrub_.next_step[pc] - scrub_.first_step[pc] > step - scrub_.first_step[pc]; };
    while (!passed() && h.cycle() < end) cycles(h, 1);
    expect(h, passed(), "the scrub walk of PC%d did not pass step %u within %llu cycles (next step %u)", pc, step,
           (unsigned long long)max_cycles, scrub_.next_step[pc]);
    if (!passed()) throw TestAbort{"scrub stopped"};
  }

  // Stops the scrub, lets every owed write-back land and compares the scrub counters with the
  // reads and write-backs seen at the DFI since `from`. A mark holds the counters and, for each
  // pseudo-channel, the cycle from which columns on the DFI were not yet counted.
  struct ScrubMark {
    uint32_t scrubs[kNumPc];
    uint32_t write_backs[kNumPc];
    uint64_t cut[kNumPc];
  };

  // The counters count a column when it is issued, at most the command delay before it is on the
  // DFI. They are read again when a column of the pseudo-channel is on the DFI within a few cycles of
  // the reads, where either outcome would be allowed.
  ScrubMark scrub_mark(Harness& h) {
    ScrubMark m;
    for (int pc = 0; pc < kNumPc; pc++) {
      uint64_t end = h.cycle() + 20000;
      for (;;) {
        while (h.cycle() < last_column_[pc] + 4 && h.cycle() < end) cycles(h, 1);
        uint64_t cut = h.cycle();
        uint64_t columns = column_count_[pc];
        m.scrubs[pc] = scrub_counter(h, reg::kCntScrub + 16 * uint32_t(pc));
        m.write_backs[pc] = scrub_counter(h, reg::kCntScrubWb + 16 * uint32_t(pc));
        cycles(h, kMaxCommandDelay + 2);
        if (column_count_[pc] == columns) {
          m.cut[pc] = cut;
          break;
        }
        if (h.cycle() >= end) {
          h.error("no quiet cycles on PC%d to read the scrub counters in 20,000 cycles", pc);
          throw TestAbort{"scrub counters"};
        }
      }
    }
    return m;
  }

  void stop_scrub_and_count(Harness& h, const ScrubMark& from, const char* what) {
    set_scrub_interval(h, 0);
    uint64_t end = h.cycle() + 5000;
    while ((!scrub_.pending.empty() || h.dram().data_in_flight()) && h.cycle() < end) cycles(h, 1);
    cycles(h, 200);
    expect(h, scrub_.pending.empty(), "%s: %zu scrub write-backs predicted and not seen", what, scrub_.pending.size());
    check_scrub_gaps(what);
    ScrubMark to = scrub_mark(h);
    for (int pc = 0; pc < kNumPc; pc++) {
      auto inside = [&](uint64_t cycle) { return cycle >= from.cut[pc] && cycle < to.cut[pc]; };
      uint64_t reads = 0, predicted = 0, issued = 0, seen = 0;
      for (const auto& read : scrub_.read_log[pc]) {
        reads += inside(read.first);
        predicted += inside(read.first) && read.second;
      }
      for (const auto& write_back : scrub_.write_back_log[pc]) {
        issued += inside(write_back.first);
        seen += inside(write_back.second);
      }
      uint32_t scrubs = to.scrubs[pc] - from.scrubs[pc];
      uint32_t write_backs = to.write_backs[pc] - from.write_backs[pc];
      expect(h, scrubs == reads, "%s: CNT_SCRUB[%d] rose by %u, %llu scrub reads seen on the DFI", what, pc, scrubs,
             (unsigned long long)reads);
      expect(h, write_backs == issued, "%s: CNT_SCRUB_WB[%d] rose by %u, %llu scrub write-backs seen on the DFI", what, pc,
             write_backs, (unsigned long long)issued);
      expect(h, seen == predicted, "%s: %llu write-backs seen of the scrub reads of PC%d, %llu predicted", what,
             (unsigned long long)seen, pc, (unsigned long long)predicted);
    }
  }

  bool ecc_input_ = true;
  std::set<uint32_t> written_;   // locations written in the DRAM since the last reset
  ScrubWatch scrub_;
  uint64_t scrub_faults_ = 0;
  std::deque<DramCommand> columns_[kNumPc][2];   // columns whose data have not passed, reads then writes
  uint64_t last_column_[kNumPc] = {};
  uint64_t column_count_[kNumPc] = {};
  std::set<uint64_t> responded_;   // write bursts with their B
  std::set<uint64_t> returned_;    // read bursts with their last R
};

// Flip patterns of one codeword bit or of two, by word
struct FlipCase {
  int word;
  int first;
  int second;   // -1 for a single flip
};

inline void flip_pattern(const FlipCase& item, Block& data_xor, uint32_t& check_xor) {
  data_xor = Block{};
  check_xor = 0;
  for (int bit : {item.first, item.second}) {
    if (bit < 0) continue;
    if (bit < kWordDataBits) {
      data_xor[size_t(8 * item.word + bit / 8)] ^= uint8_t(1u << (bit % 8));
    } else {
      check_xor ^= 1u << (8 * item.word + bit - kWordDataBits);
    }
  }
}

// PARTIAL WRITES UNDER ECC
// A write whose strobes are neither all set nor all clear needs the old data of its block, which
// the controller reads and merges before it writes the block with new check bits.
inline uint32_t partial_strobe(Draw& draw) {
  for (;;) {
    uint32_t strobe = draw.strobe();
    if (strobe != 0 && strobe != 0xffffffffu) return strobe;
  }
}


}  // namespace sbm
