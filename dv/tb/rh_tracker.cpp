#include "rh_tracker.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "regs.h"

namespace sbm {

RowHammerTracker::RowHammerTracker() { reset(); }

void RowHammerTracker::set_reporter(Reporter error, Reporter note) {
  error_ = std::move(error);
  note_ = std::move(note);
}

void RowHammerTracker::error(uint64_t cycle, const char* format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  if (error_) {
    error_(cycle, buffer);
  } else {
    fprintf(stderr, "RH cycle %llu: %s\n", (unsigned long long)cycle, buffer);
  }
}

void RowHammerTracker::note(uint64_t cycle, const char* format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  if (note_) {
    note_(cycle, buffer);
  } else {
    printf("RH cycle %llu: %s\n", (unsigned long long)cycle, buffer);
  }
}

void RowHammerTracker::configure(const RowHammerConfig& config, const Timing& timing) {
  if (config.overflow_irq != config_.overflow_irq) irq_enables_.push_back(Change{last_cycle_, config.overflow_irq});
  config_ = config;
  timing_ = timing;
}

// Controller reset: tables, spillover counts, owed mitigations and the window all start again.
// Register reads still waiting for their check are resolved first, against the state before it.
void RowHammerTracker::reset() {
  resolve_reads(0, true);
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int bank = 0; bank < kNumBanks; bank++) {
      if (started_ && owed_[pc][bank] >= 0) {
        const Mitigation& owed = mitigations_[size_t(owed_[pc][bank])];
        note(last_cycle_, "PC%d bank %d row %d mitigation of the ACT in cycle %llu dropped by reset", pc, bank,
             owed.row, (unsigned long long)owed.act_cycle);
      }
      banks_[pc][bank] = Bank();
      owed_[pc][bank] = -1;
      last_act_[pc][bank] = 0;
    }
    activates_[pc] = 0;
    predicted_[pc] = 0;
    seen_[pc] = 0;
    overflow_count_[pc] = 0;
    status_[pc] = false;
    rfm_stamps_[pc].clear();
    overflow_stamps_[pc].clear();
    status_clears_[pc].clear();
  }
  mitigations_.clear();
  overflows_.clear();
  clears_.clear();
  freezes_.clear();
  irq_enables_.clear();
  irq_samples_.clear();
  started_ = false;
  window_ = 1;
}

// WINDOW
// Window k ends at the end of cycle E_k = ceil(k W tREFI / 4) - 1, counted from the first cycle
// with dfi_init_start high.

void RowHammerTracker::start(uint64_t cycle) {
  started_ = true;
  start_ = cycle;
  window_ = 1;
  unsigned fastest = std::min(timing_.wl, timing_.rl);
  delay_ = fastest >= 8 ? 2 : fastest >= 4 ? 3 : 4;
  window_ck_ = std::max<uint64_t>(1, uint64_t(config_.window) * timing_.refi);
}

uint64_t RowHammerTracker::window_end(uint64_t k) const { return start_ + (k * window_ck_ + 3) / 4 - 1; }

// Cycle c is in the first window k with c <= E_k, which is ceil(k W tREFI / 4) > c counted from
// cycle 0. An ACT chosen in cycle s counts in the window of s + 3.
uint64_t RowHammerTracker::window_of_cycle(uint64_t cycle) const {
  uint64_t offset = cycle > start_ ? cycle - start_ : 0;
  return 4 * offset / window_ck_ + 1;
}

uint64_t RowHammerTracker::window_of_search(uint64_t search_cycle) const { return window_of_cycle(search_cycle + 3); }

void RowHammerTracker::advance_window(uint64_t window) {
  if (window <= window_) return;
  for (auto& banks : banks_) {
    for (auto& bank : banks) bank = Bank();
  }
  window_ = window;
}

// TABLES

unsigned RowHammerTracker::estimate(int pc, int bank, int row) const {
  const Bank& state = banks_[pc][bank];
  auto found = state.rows.find(row);
  return found == state.rows.end() ? state.spillover : found->second;
}

int RowHammerTracker::owed_row(int pc, int bank) const {
  return owed_[pc][bank] < 0 ? -1 : mitigations_[size_t(owed_[pc][bank])].row;
}

int RowHammerTracker::owed_count() const {
  int count = 0;
  for (const auto& banks : owed_) {
    for (int index : banks) count += index >= 0;
  }
  return count;
}

// Only the rows above the spillover count are kept. An entry at S and a free entry look the same
// from outside, so the table is full exactly when every entry is above S.
void RowHammerTracker::activate(const DramCommand& command) {
  int pc = command.pc;
  int bank = command.bank;
  int row = command.row;
  uint64_t cycle = command.cycle;

  if (owed_[pc][bank] >= 0) {
    const Mitigation& owed = mitigations_[size_t(owed_[pc][bank])];
    error(cycle, "PC%d ACT to bank %d row %d while the mitigation of row %d (ACT in cycle %llu) is owed", pc, bank,
          row, owed.row, (unsigned long long)owed.act_cycle);
  }
  if (!config_.enable) return;
  if (!started_) {
    error(cycle, "PC%d ACT to bank %d before dfi_init_start rose", pc, bank);
    return;
  }
  // A bank takes no ACT while an ACT to it is still in the tracker, which only tRC below 16 CK shows
  uint64_t previous = last_act_[pc][bank];
  if (previous && cycle - previous < kActSpacing) {
    error(cycle, "PC%d ACT to bank %d %llu cycles after the ACT in cycle %llu, at least %llu expected", pc, bank,
          (unsigned long long)(cycle - previous), (unsigned long long)previous, (unsigned long long)kActSpacing);
  }
  last_act_[pc][bank] = cycle;

  uint64_t search = cycle - uint64_t(delay_);
  advance_window(window_of_search(search));
  activates_[pc]++;

  unsigned threshold = config_.threshold;
  Bank& state = banks_[pc][bank];
  auto found = state.rows.find(row);
  unsigned count = 0;
  if (found != state.rows.end()) {
    count = ++found->second;
  } else if (state.rows.size() < size_t(kEntries)) {
    count = state.spillover + 1;
    found = state.rows.emplace(row, count).first;
  } else {
    state.spillover++;
    if (state.spillover + 1 == threshold) {
      overflow_count_[pc]++;
      status_[pc] = true;
      overflows_.push_back(OverflowEvent{pc, bank, cycle});
      overflow_stamps_[pc].push_back(cycle);
      note(cycle, "PC%d bank %d spillover count reached %u, overflow", pc, bank, state.spillover);
    }
    for (auto entry = state.rows.begin(); entry != state.rows.end();) {
      entry = entry->second <= state.spillover ? state.rows.erase(entry) : std::next(entry);
    }
    return;
  }

  if (count < threshold) return;
  state.rows.erase(found);
  if (owed_[pc][bank] >= 0) error(cycle, "PC%d bank %d owes a second mitigation", pc, bank);
  Mitigation mitigation;
  mitigation.pc = pc;
  mitigation.bank = bank;
  mitigation.row = row;
  mitigation.act_cycle = cycle;
  owed_[pc][bank] = int(mitigations_.size());
  mitigations_.push_back(mitigation);
  predicted_[pc]++;
}

void RowHammerTracker::refresh_management(const DramCommand& command) {
  int pc = command.pc;
  int bank = command.bank;
  seen_[pc]++;
  rfm_stamps_[pc].push_back(command.cycle);
  int index = owed_[pc][bank];
  if (index < 0) {
    error(command.cycle, "PC%d RFM to bank %d row %d, but the bank owes no mitigation", pc, bank, command.row);
    return;
  }
  Mitigation& owed = mitigations_[size_t(index)];
  if (command.cycle - owed.act_cycle < kActSpacing) {
    error(command.cycle, "PC%d RFM to bank %d %llu cycles after its ACT, before the search that sees it owed", pc, bank,
          (unsigned long long)(command.cycle - owed.act_cycle));
  }
  if (owed.row != command.row) {
    error(command.cycle, "PC%d RFM to bank %d names row %d, the mitigation owed is of row %d (ACT in cycle %llu)",
          pc, bank, command.row, owed.row, (unsigned long long)owed.act_cycle);
  }
  owed.sent = true;
  owed.rfm_cycle = command.cycle;
  owed_[pc][bank] = -1;
}

void RowHammerTracker::command(const DramCommand& command) {
  if (command.op == DramOp::kAct) activate(command);
  if (command.op == DramOp::kRfm) refresh_management(command);
}

// CYCLE

void RowHammerTracker::cycle(uint64_t cycle, bool init_start, bool irq, bool irq_other_possible) {
  last_cycle_ = cycle;
  if (init_start && !started_) start(cycle);
  resolve_reads(cycle, false);

  // irq follows RH_STATUS and OVF_IRQ_EN one cycle later. A sample is checked kSlack cycles late,
  // once every event that can explain it has been seen.
  irq_samples_.push_back(IrqSample{cycle, irq, irq_other_possible});
  while (!irq_samples_.empty() && irq_samples_.front().cycle + kSlack < cycle) {
    IrqSample sample = irq_samples_.front();
    irq_samples_.pop_front();
    bool enable = false;
    bool changing = false;
    for (const auto& change : irq_enables_) {
      if (change.cycle + 3 < sample.cycle) {
        enable = change.value;
      } else if (change.cycle <= sample.cycle + 1) {
        changing = true;
      }
    }
    bool certain = false;
    bool possible = false;
    for (int pc = 0; pc < kNumPc; pc++) {
      bool pc_certain, pc_possible;
      status_range(pc, sample.cycle - 1, pc_certain, pc_possible);
      certain |= pc_certain;
      possible |= pc_possible;
    }
    irq_checks_++;
    if (enable && !changing && certain && !sample.irq) {
      error(sample.cycle, "irq low with RH_CTRL.OVF_IRQ_EN and RH_STATUS.OVERFLOW set");
    }
    if (sample.irq && !sample.other_possible && !((enable || changing) && possible)) {
      error(sample.cycle, "irq high with no enabled overflow and no ECC interrupt enabled");
    }
  }
}

// REGISTERS
// Every event carries the DFI cycle of its command (the triggering ACT for an overflow). A read is
// checked against the range of values that the visibility of each event allows. A clearing write
// in cycle w takes effect in w + 1, so an event stays when it is visible only after w and is lost
// when it is visible only up to w.

void RowHammerTracker::register_write(uint64_t cycle, uint32_t addr, uint32_t data) {
  if (addr == reg::kCtrl) {
    if (data & reg::kCtrlCntClear) clears_.push_back(cycle + 1);
    bool freeze = data & reg::kCtrlCntFreeze;
    bool frozen = !freezes_.empty() && freezes_.back().to == ~uint64_t(0);
    if (freeze && !frozen) freezes_.push_back(Interval{cycle + 1, ~uint64_t(0)});
    if (!freeze && frozen) freezes_.back().to = cycle + 1;
  }
  if (addr == reg::kRhStatus) {
    for (int pc = 0; pc < kNumPc; pc++) {
      if (!(data >> pc & 1)) continue;
      status_clears_[pc].push_back(cycle);
      status_[pc] = false;
    }
  }
}

void RowHammerTracker::register_read(uint64_t cycle, uint32_t addr, uint32_t data) {
  bool counter = addr >= reg::kCntRfm && addr < reg::kCntRfm + 8 * kNumPc;
  if (addr == reg::kRhStatus || counter) reads_.push_back(Read{cycle, addr, data});
}

void RowHammerTracker::resolve_reads(uint64_t now, bool all) {
  while (!reads_.empty() && (all || reads_.front().cycle + kSlack < now)) {
    check_read(reads_.front());
    reads_.pop_front();
  }
}

// A counter clear lands in the cycle after the write and loses the events counted in that cycle
bool RowHammerTracker::frozen_certainly(uint64_t stamp, Visibility visible) const {
  for (const auto& interval : freezes_) {
    bool open = interval.to == ~uint64_t(0);
    if (stamp >= interval.from + visible.early && (open || stamp + visible.late < interval.to)) return true;
  }
  return false;
}

bool RowHammerTracker::frozen_possibly(uint64_t stamp, Visibility visible) const {
  for (const auto& interval : freezes_) {
    bool open = interval.to == ~uint64_t(0);
    if (stamp + visible.late >= interval.from && (open || stamp <= interval.to + visible.early)) return true;
  }
  return false;
}

void RowHammerTracker::counter_range(const std::vector<uint64_t>& stamps, Visibility visible, uint64_t read_cycle,
                                     uint64_t& low, uint64_t& high) const {
  bool cleared = false;
  uint64_t clear = 0;
  for (uint64_t at : clears_) {
    if (at <= read_cycle) {
      clear = at;
      cleared = true;
    }
  }
  low = 0;
  high = 0;
  for (uint64_t stamp : stamps) {
    bool kept_certainly = !cleared || stamp > clear + visible.early;
    bool kept_possibly = !cleared || stamp + visible.late > clear;
    if (stamp + visible.late <= read_cycle && kept_certainly && !frozen_possibly(stamp, visible)) low++;
    if (stamp <= read_cycle + visible.early && kept_possibly && !frozen_certainly(stamp, visible)) high++;
  }
}

void RowHammerTracker::status_range(int pc, uint64_t read_cycle, bool& certain, bool& possible) const {
  const Visibility visible = kOverflowVisible;
  bool cleared = false;
  uint64_t clear = 0;
  for (uint64_t write : status_clears_[pc]) {
    if (write < read_cycle) {
      clear = write;
      cleared = true;
    }
  }
  certain = false;
  possible = false;
  for (uint64_t stamp : overflow_stamps_[pc]) {
    if (stamp + visible.late <= read_cycle && (!cleared || stamp > clear + visible.early)) certain = true;
    if (stamp <= read_cycle + visible.early && (!cleared || stamp + visible.late > clear)) possible = true;
  }
}

void RowHammerTracker::check_read(const Read& read) {
  register_checks_++;
  if (read.addr == reg::kRhStatus) {
    if (read.data & ~reg::kRhStatusOverflow) {
      error(read.cycle, "RH_STATUS read 0x%08x, reserved bits set", read.data);
    }
    for (int pc = 0; pc < kNumPc; pc++) {
      bool certain, possible;
      status_range(pc, read.cycle, certain, possible);
      bool seen = read.data >> pc & 1;
      if (seen == certain || seen == possible) continue;
      error(read.cycle, "RH_STATUS.OVERFLOW[%d] read %d, predicted %d (%llu overflow events of PC%d)", pc, seen,
            certain, (unsigned long long)overflow_stamps_[pc].size(), pc);
    }
    return;
  }
  int pc = int((read.addr - reg::kCntRfm) / 8);
  bool rfm = (read.addr - reg::kCntRfm) % 8 == 0;
  uint64_t low, high;
  if (rfm) {
    counter_range(rfm_stamps_[pc], kRfmVisible, read.cycle, low, high);
  } else {
    counter_range(overflow_stamps_[pc], kOverflowVisible, read.cycle, low, high);
  }
  if (read.data < low || read.data > high) {
    error(read.cycle, "%s[%d] read %u, predicted %llu%s%llu", rfm ? "CNT_RFM" : "CNT_RH_OVERFLOW", pc, read.data,
          (unsigned long long)low, low == high ? "" : " to ", low == high ? 0ull : (unsigned long long)high);
  }
}

// END OF TEST
// A mitigation may still be owed when the test ends within the time that its PRE, an urgent refresh
// ahead of it and the RFM need.

void RowHammerTracker::finish(uint64_t cycle) {
  resolve_reads(cycle, true);
  unsigned grace_ck = std::max(timing_.rc, timing_.ras + timing_.rp) + timing_.wl + 2 + timing_.wr + timing_.rfc_ab +
                      2 * timing_.faw;
  uint64_t grace = grace_ck / 4 + 4 * uint64_t(delay_) + 16;
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int bank = 0; bank < kNumBanks; bank++) {
      if (owed_[pc][bank] < 0) continue;
      const Mitigation& owed = mitigations_[size_t(owed_[pc][bank])];
      if (owed.act_cycle + grace >= cycle) {
        note(cycle, "PC%d bank %d row %d mitigation still owed at the end, ACT %llu cycles ago", pc, bank, owed.row,
             (unsigned long long)(cycle - owed.act_cycle));
      } else {
        error(cycle, "PC%d bank %d row %d mitigation owed since the ACT in cycle %llu was never sent", pc, bank,
              owed.row, (unsigned long long)owed.act_cycle);
      }
    }
  }
}

}  // namespace sbm
