#include <algorithm>
#include <deque>
#include <memory>
#include <string>

#include "timing_draw.h"
#include "traffic.h"

namespace sbm {
namespace {

const char* const kModeName[3] = {"closed", "adaptive", "open"};

// Reads, and writes at the given share, to random columns of rows first to first + 2 in random banks
// of both pseudo-channels
Source adjacent_rows(uint64_t seed, int first, uint64_t count, unsigned write_percent) {
  auto draw = std::make_shared<Draw>(seed);
  auto sent = std::make_shared<uint64_t>(0);
  return [=](Access& access) {
    if (count && *sent >= count) return false;
    (*sent)++;
    int pc = int(draw->below(kNumPc));
    int bank = int(draw->below(kNumBanks));
    int row = first + int(draw->below(3));
    uint32_t addr = page_address(pc, bank, row, int(draw->below(kNumCols)));
    uint8_t id = uint8_t(draw->below(kIdCount));
    bool write = write_percent && draw->below(100) < write_percent;
    access = write ? write_access(*draw, id, addr) : read_access(id, addr);
    return true;
  };
}

// REFRESH AND MITIGATION WATCH
// Keeps the recent row commands of each pseudo-channel. The first time the DRAM model's debt of a
// pseudo-channel passes POSTPONE_LIMIT, and when a run ends early, it prints the refreshes and RFMs
// of the time before, with the banks still owed in the round.
class DebtWatch : public Listener {
 public:
  void on_reset(uint64_t) override {
    for (int pc = 0; pc < kNumPc; pc++) {
      history_[pc].clear();
      reported_[pc] = false;
      std::fill(last_op_[pc], last_op_[pc] + kNumBanks, DramOp::kPre);
    }
  }

  void on_dram_cmd(const DramCommand& command) override {
    if (command.pc < 0) return;
    int pc = command.pc;
    DramOp op = command.op;
    if (op == DramOp::kRd || op == DramOp::kWr || op == DramOp::kMrs) return;
    history_[pc].push_back({command.ck, op, command.bank, command.row});
    if (history_[pc].size() > kHistory) history_[pc].pop_front();

    if (op == DramOp::kRfm) rfms[pc]++;
    if (op == DramOp::kRefAb) refreshes[pc]++;
    if (op == DramOp::kRefPb) {
      refreshes[pc]++;
      behind_rfm[pc] += last_op_[pc][command.bank] == DramOp::kRfm;
    }
    if (op == DramOp::kPrea || op == DramOp::kRefAb) {
      std::fill(last_op_[pc], last_op_[pc] + kNumBanks, op);
    } else {
      last_op_[pc][command.bank] = op;
    }
  }

  // Once per cycle, after the step
  void sample(Harness& h) {
    const DramModel& dram = h.dram();
    for (int pc = 0; pc < kNumPc; pc++) {
      if (reported_[pc] || !dram.refresh_running(pc)) continue;
      if (dram.refresh_debt(pc) <= int64_t(dram.refresh().postpone_limit)) continue;
      reported_[pc] = true;
      dump(h, pc);
    }
  }

  void dump(Harness& h, int pc) const {
    const DramModel& dram = h.dram();
    const Timing& timing = dram.timing();
    int64_t interval = dram.refresh().all_bank ? int64_t(timing.refi) : int64_t(timing.refi >> 4);
    int64_t now = int64_t(h.cycle()) * 4;
    std::string owed;
    for (int bank = 0; bank < kNumBanks; bank++) {
      if (!(dram.refresh_round(pc) >> bank & 1)) owed += " " + std::to_string(bank);
    }
    h.note("PC%d: debt %lld at CK %lld, POSTPONE_LIMIT %u, T0 at CK %lld, %lld refreshes counted, banks owed in the "
           "round:%s",
           pc, (long long)dram.refresh_debt(pc), (long long)now, dram.refresh().postpone_limit,
           (long long)dram.refresh_start(pc), (long long)dram.refreshes_counted(pc),
           dram.refresh().all_bank ? " (all-bank mode)" : owed.c_str());

    // Refreshes and RFMs of the last limit + 1 intervals and one tRFM, with the ACTs and PREs of the
    // banks still owed
    int64_t from = now - int64_t(dram.refresh().postpone_limit + 1) * interval - int64_t(dram.row_hammer().rfm);
    unsigned acts = 0;
    for (const Entry& entry : history_[pc]) {
      if (int64_t(entry.ck) < from) continue;
      bool owed_bank = !dram.refresh().all_bank && !(dram.refresh_round(pc) >> entry.bank & 1);
      if (entry.op == DramOp::kAct) acts++;
      if ((entry.op == DramOp::kAct || entry.op == DramOp::kPre) && !owed_bank) continue;
      bool named = entry.op == DramOp::kRfm || entry.op == DramOp::kAct;
      h.note("PC%d CK %llu %s bank %d%s", pc, (unsigned long long)entry.ck, dram_op_name(entry.op), entry.bank,
             named ? (" row " + std::to_string(entry.row)).c_str() : "");
    }
    h.note("PC%d: %u ACTs from CK %lld on", pc, acts, (long long)std::max<int64_t>(from, 0));
  }

  void dump_all(Harness& h) const {
    for (int pc = 0; pc < kNumPc; pc++) {
      if (h.dram().refresh_running(pc)) dump(h, pc);
    }
  }

  uint64_t rfms[kNumPc] = {};
  uint64_t refreshes[kNumPc] = {};
  uint64_t behind_rfm[kNumPc] = {};   // REFPBs whose bank's last row command was an RFM

 private:
  struct Entry {
    uint64_t ck;
    DramOp op;
    int bank, row;
  };
  static constexpr size_t kHistory = 1024;

  std::deque<Entry> history_[kNumPc];
  DramOp last_op_[kNumPc][kNumBanks];
  bool reported_[kNumPc] = {};
};

// REFRESH DEBT TEST BASE
// Hammer-heavy traffic with mitigations owed around the refreshes. The DRAM model holds the debt of
// each pseudo-channel to POSTPONE_LIMIT at every CK, with the reference model, the DRAM rules and the
// harness's row-hammer prediction checked as in every test.
class RefreshDebtTest : public CheckedTest {
 public:
  void start(Harness& h) override {
    h.add_listener(&watch_);
    watch_.on_reset(h.cycle());
    CheckedTest::start(h);
  }

  void finish(Harness& h) override {
    CheckedTest::finish(h);
    h.note("RFMs %llu and %llu, refreshes %llu and %llu, REFPBs right after an RFM of their bank %llu and %llu, "
           "largest debt %lld",
           (unsigned long long)watch_.rfms[0], (unsigned long long)watch_.rfms[1],
           (unsigned long long)watch_.refreshes[0], (unsigned long long)watch_.refreshes[1],
           (unsigned long long)watch_.behind_rfm[0], (unsigned long long)watch_.behind_rfm[1],
           (long long)h.dram().max_refresh_debt());
    expect(h, h.dram().max_refresh_debt() <= int64_t(refresh_.postpone_limit), "refresh debt reached %lld, limit %u",
           (long long)h.dram().max_refresh_debt(), refresh_.postpone_limit);
  }

 protected:
  virtual void body(Harness& h) = 0;

  void run(Harness& h) override {
    try {
      body(h);
    } catch (const TestAbort&) {
      watch_.dump_all(h);
      throw;
    }
  }

  void stepped(Harness& h) override { watch_.sample(h); }

  static int64_t interval(const Timing& timing, bool all_bank) {
    return all_bank ? int64_t(timing.refi) : int64_t(timing.refi >> 4);
  }

  // tRFM + tFAW + 16 CK against the time an urgent refresh has before the debt passes the limit
  static int64_t room(const Timing& timing, const RefreshConfig& refresh) {
    return (refresh.postpone_limit > 1 ? 2 : 1) * interval(timing, refresh.all_bank);
  }
  static int64_t need(const Timing& timing, unsigned rfm) { return int64_t(rfm) + timing.faw + 16; }

  // H0 of the specification, the wait of an urgent refresh that must fit in one interval
  static int64_t urgent_wait(const Timing& t) {
    int64_t column_to_close = std::max<int64_t>(t.rtp, int64_t(t.wl) + 2 + t.wr);
    int64_t close = std::max<int64_t>({t.rc, int64_t(t.ras) + t.rp, int64_t(t.rcd) + t.ccd_l + column_to_close + t.rp});
    return close + std::max(t.rrd_s, t.rrd_l) + t.faw + 16;
  }

  void start_case(Harness& h, uint32_t page_mode) {
    h.note("tREFI %u (interval %lld CK), tFAW %u, tRFM %u: %lld CK needed of %lld; POSTPONE_LIMIT %u, PULLIN_LIMIT %u, "
           "%s refresh, T %u, W %u, %s mode",
           timing_.refi, (long long)interval(timing_, refresh_.all_bank), timing_.faw, rh_.rfm,
           (long long)need(timing_, rh_.rfm), (long long)room(timing_, refresh_), refresh_.postpone_limit,
           refresh_.pullin_limit, refresh_.all_bank ? "all-bank" : "per-bank", rh_.threshold, rh_.window,
           kModeName[page_mode]);
    if (need(timing_, rh_.rfm) > room(timing_, refresh_)) {
      h.error("the case is outside the condition of the specification");
      throw TestAbort{"case outside the specified condition"};
    }
    h.set_row_hammer(rh_);
    init(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(page_mode, 8));
    h.apb_write_ok(reg::kPower, reg::power(false, 256));
    traffic_.set_limits(24, 24);
  }

  // Drains the ports, waits for the owed mitigations, then gives the refresh schedule four more
  // intervals with the queues empty
  void finish_case(Harness& h) {
    settle(h, 200000, "end of traffic");
    for (int tries = 0; tries < 100 && h.rh().owed_count(); tries++) cycles(h, 100);
    expect(h, h.rh().owed_count() == 0, "%d mitigations still owed 10,000 cycles after the ports drained",
           h.rh().owed_count());
    cycles(h, uint64_t(4 * interval(timing_, refresh_.all_bank) / 4) + 16);
  }

  DebtWatch watch_;
  RowHammerConfig rh_;
};

// RFMS AHEAD OF URGENT REFRESHES
// tREFI 4096 (I = 256 CK), tRFM 456, T 2, W 4, per-bank refresh with POSTPONE_LIMIT 2 and no
// pull-in, so every due refresh is urgent. tRFM + tFAW + 16 = 496 CK fits in 2 x I = 512 CK. In
// closed mode each port keeps up to 24 single reads outstanding, 600 each, to random columns of
// rows r to r + 2 in random banks of both pseudo-channels, so nearly every bank owes an RFM when its
// refresh turns urgent.
class RhRefreshDebtRfm : public RefreshDebtTest {
  void body(Harness& h) override {
    timing_.refi = 4096;
    refresh_.all_bank = false;
    refresh_.postpone_limit = 2;
    refresh_.pullin_limit = 0;
    rh_.threshold = 2;
    rh_.window = 4;
    rh_.rfm = 456;
    start_case(h, reg::kModeClosed);

    Draw draw(h.seed());
    int first = int(draw.below(kNumRows - 2));
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, adjacent_rows(port_seed(h.seed(), p), first, 600, 0));
    finish_case(h);

    for (int pc = 0; pc < kNumPc; pc++) {
      expect(h, watch_.rfms[pc] >= 100 && watch_.refreshes[pc] >= 32, "PC%d: %llu RFMs and %llu REFPBs, the case is not met",
             pc, (unsigned long long)watch_.rfms[pc], (unsigned long long)watch_.refreshes[pc]);
    }
  }
};
SBM_REGISTER_TEST("rh_refresh_debt_rfm", RhRefreshDebtRfm);

// REFRESH DEBT SWEEP
// Each seed draws a timing set as timing_set_random does (command delay class by seed modulo 3,
// all-bank refresh on one seed in four), then POSTPONE_LIMIT (1 and 2 as often as all others), a
// pull-in limit of 0 to 4, T 2 to 4, a window of 32,768 CK or up to 7 tREFI longer, and the page
// mode. tRFM is the largest value
// that the condition of the specification allows on half the seeds, and smaller otherwise. Where
// the drawn interval leaves less than 64 CK of tRFM, or is shorter than the wait H0 of an urgent
// refresh, tREFI is raised to the first multiple of 16 that is neither. Four ports send reads and one write in five to rows r to r + 2 in random banks of both
// pseudo-channels for three per-bank rounds or eight all-bank intervals, at least 15,000 cycles and
// at most 60,000.
class RhRefreshDebtSweep : public RefreshDebtTest {
  void body(Harness& h) override {
    Draw pick(h.seed() * 0x2545f4914f6cdd1dull + 0x0de7);
    refresh_.all_bank = pick.below(4) == 0;
    Timing set = draw_timing_set(h.seed(), int(h.seed() % 3), refresh_.all_bank);
    switch (pick.below(3)) {
      case 0:
        refresh_.postpone_limit = 1;
        break;
      case 1:
        refresh_.postpone_limit = 2;
        break;
      default:
        refresh_.postpone_limit = 1 + unsigned(pick.below(16));
        break;
    }
    refresh_.pullin_limit = unsigned(pick.below(5));

    unsigned periods = refresh_.postpone_limit > 1 ? 2 : 1;
    int64_t lowest = int64_t(set.faw) + 16 + kLeastRfm;
    while (room(set, refresh_) < lowest || interval(set, refresh_.all_bank) < urgent_wait(set)) {
      set.refi += refresh_.all_bank ? 1 : 16;
    }
    std::string fault = timing_set_fault(set);
    if (!fault.empty()) {
      h.error("timing set outside the specification: %s", fault.c_str());
      throw TestAbort{"illegal timing set"};
    }
    unsigned most = unsigned(std::min<int64_t>(1023, room(set, refresh_) - set.faw - 16));
    rh_.rfm = pick.below(2) ? most : 1 + unsigned(pick.below(most));
    rh_.threshold = 2 + unsigned(pick.below(3));
    rh_.window = unsigned((kLeastWindow + set.refi - 1) / set.refi + pick.below(8));
    uint32_t page_mode = uint32_t(pick.below(3));

    timing_ = set;
    if (set.rl <= 6) read_delay_ = 0;
    if (read_delay_ >= 0) h.dram().set_read_delay(read_delay_);
    h.program_init_table(init_table_for_set(set));
    h.note("timing set (%u periods of I for the urgent refresh): %s", periods, timing_set_text(set).c_str());
    start_case(h, page_mode);

    int64_t span = refresh_.all_bank ? 8 * int64_t(set.refi) : 48 * interval(set, false);
    uint64_t length = uint64_t(std::clamp<int64_t>(span / 4, 15000, 60000));
    int first = int(pick.below(kNumRows - 2));
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, adjacent_rows(port_seed(h.seed(), p), first, 0, 20));
    cycles(h, length);
    traffic_.stop();
    finish_case(h);

    uint64_t least_refreshes = refresh_.all_bank ? 2 : 16;
    for (int pc = 0; pc < kNumPc; pc++) {
      expect(h, watch_.rfms[pc] >= 20 && watch_.refreshes[pc] >= least_refreshes,
             "PC%d: %llu RFMs and %llu refreshes, the case is not met", pc, (unsigned long long)watch_.rfms[pc],
             (unsigned long long)watch_.refreshes[pc]);
    }
  }

  static constexpr int64_t kLeastRfm = 64;
  static constexpr unsigned kLeastWindow = 32768;   // CK, so rows reach T within a window in open mode too
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("rh_refresh_debt_sweep", RhRefreshDebtSweep);

}  // namespace
}  // namespace sbm
