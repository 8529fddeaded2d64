#include <algorithm>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "regs.h"

namespace sbm {
namespace {

// DRAM model and tracker prediction on their own, without the controller, so that each rule of
// refresh management is seen to be flagged.
class RhDriver {
 public:
  RhDriver(const Timing& timing, const RowHammerConfig& config) : model_(1) {
    InitTable table{};
    table[0].last = true;
    model_.configure(timing, RefreshConfig(), table);
    model_.configure_row_hammer(config);
    model_.set_refresh_check(false);
    model_.set_reporter([this](const std::string& text) { reports_.push_back(text); });
    out_.reset_n = false;
    run(2);
    out_.reset_n = true;
    out_.init_start = true;
    while (!in_.init_complete) run(1);
    out_.init_start = false;
    out_.cke = true;
    run(1 + (timing.xs + 3) / 4);
  }

  void run(unsigned cycles) {
    for (unsigned count = 0; count < cycles; count++) {
      model_.cycle(cycle_++, out_, in_);
      for (int phase = 0; phase < kNumPhases; phase++) out_.row_cmd[phase] = kRowNop;
    }
  }

  void row(int phase, uint8_t command, int bank, int addr = 0) {
    out_.row_cmd[phase] = command;
    out_.row_bank[phase] = uint8_t(bank);
    out_.row_addr[phase] = uint16_t(addr);
  }

  // ACT and PRE of one row of PC0, spaced by tRC
  void hammer(int bank, int row, const Timing& t) {
    this->row(0, kRowAct, bank, row);
    run(1 + t.ras / 4);
    this->row(0, kRowPre, bank);
    run(1 + std::max(t.rp, t.rc - t.ras) / 4);
  }

  DramModel& model() { return model_; }
  const std::vector<std::string>& reports() const { return reports_; }

 private:
  DramModel model_;
  DfiOut out_;
  DfiIn in_;
  uint64_t cycle_ = 0;
  std::vector<std::string> reports_;
};

class RhModelSelfTest : public Test {
 public:
  void start(Harness& h) override {
    dram_cases(h);
    disturbance_cases(h);
    tracker_cases(h);
    done_ = true;
  }
  bool done(Harness&) override { return done_; }

 private:
  struct Case {
    const char* rule;   // empty: no report
    std::function<void(RhDriver&, const Timing&)> run;
  };

  static Timing timing() {
    Timing t = Timing::defaults();
    t.rc = 100;   // above tRAS + tRP, so tRC can fail on its own
    t.rrd_s = 6;
    t.rrd_l = 6;
    t.faw = 40;
    return t;
  }

  void dram_cases(Harness& h) {
    RowHammerConfig config;
    const std::vector<Case> cases = {
        {"", [](RhDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 100);
           d.run(1 + t.ras / 4);
           d.row(0, kRowPre, 0);
           d.run(1 + (t.rc - t.ras) / 4);
           d.row(0, kRowRfm, 0, 100);
           d.run(1 + 230 / 4);
           d.row(0, kRowAct, 0, 101);
           d.run(1);
         }},
        {"bank state", [](RhDriver& d, const Timing& t) {
           d.row(2, kRowAct, 3, 100);
           d.run(1 + t.rc / 4);
           d.row(2, kRowRfm, 3, 100);
           d.run(1);
         }},
        {"tRC", [](RhDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 100);
           d.run(1 + t.ras / 4);
           d.row(0, kRowPre, 0);
           d.run(1 + t.rp / 4);
           d.row(0, kRowRfm, 0, 100);
           d.run(1);
         }},
        {"tRP", [](RhDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 100);
           d.run(1 + t.rc / 4);
           d.row(0, kRowPre, 0);
           d.run(1);
           d.row(0, kRowRfm, 0, 100);
           d.run(1);
         }},
        {"tRFM", [](RhDriver& d, const Timing&) {
           d.row(0, kRowRfm, 0, 100);
           d.run(230 / 4 - 1);
           d.row(0, kRowAct, 0, 100);
           d.run(1);
         }},
        {"tRFM", [](RhDriver& d, const Timing&) {
           d.row(2, kRowRfm, 9, 100);
           d.run(230 / 4 - 1);
           d.row(2, kRowRefPb, 9);
           d.run(1);
         }},
        {"tRRD_L", [](RhDriver& d, const Timing&) {
           d.row(0, kRowRfm, 4, 7);
           d.run(1);
           d.row(0, kRowAct, 5, 7);
           d.run(1);
         }},
        {"tRRD_S", [](RhDriver& d, const Timing&) {
           d.row(0, kRowAct, 4, 7);
           d.run(1);
           d.row(0, kRowRfm, 8, 7);
           d.run(1);
         }},
        {"tFAW", [](RhDriver& d, const Timing& t) {
           for (int bank = 0; bank < 4; bank++) {
             d.row(0, bank % 2 ? kRowRfm : kRowAct, bank * 4, 7);
             d.run(1 + t.rrd_s / 4);
           }
           d.row(0, kRowRfm, 1, 7);
           d.run(1);
         }},
        {"encoding", [](RhDriver& d, const Timing&) {
           d.row(0, 12, 0, 7);
           d.run(1);
         }},
    };
    Timing t = timing();
    for (const auto& test_case : cases) {
      RhDriver driver(t, config);
      test_case.run(driver, t);
      std::string rule = test_case.rule;
      const auto& reports = driver.reports();
      bool flagged = false;
      for (const auto& text : reports) flagged |= text.find(" " + rule + " violated") != std::string::npos;
      if (rule.empty() ? !reports.empty() : !flagged) {
        h.error("DRAM model, case '%s': %zu reports, first '%s'", rule.empty() ? "legal RFM" : rule.c_str(),
                reports.size(), reports.empty() ? "" : reports.front().c_str());
      }
    }
  }

  // With T = 2 a victim may take 4 ((T - 1) 2 + 1) = 12 neighbour ACTs in its first window
  void disturbance_cases(Harness& h) {
    Timing t = timing();
    RowHammerConfig config;
    config.threshold = 2;

    RhDriver over(t, config);
    for (int count = 0; count < 12; count++) over.hammer(0, 10, t);
    if (!over.reports().empty()) h.error("disturbance: flagged at 12 ACTs: %s", over.reports().front().c_str());
    if (over.model().disturbance(0, 0, 11) != 12 || over.model().disturbance(0, 0, 8) != 12 ||
        over.model().disturbance(0, 0, 13) != 0 || over.model().disturbance(0, 0, 10) != 0) {
      h.error("disturbance: counts %llu %llu %llu %llu around row 10, expected 12 12 0 0",
              (unsigned long long)over.model().disturbance(0, 0, 8), (unsigned long long)over.model().disturbance(0, 0, 11),
              (unsigned long long)over.model().disturbance(0, 0, 13), (unsigned long long)over.model().disturbance(0, 0, 10));
    }
    over.hammer(0, 10, t);
    if (over.model().disturbance_violations() != 4) {
      h.error("disturbance: %llu rows flagged at 13 ACTs, expected 4",
              (unsigned long long)over.model().disturbance_violations());
    }

    // RFM of a neighbour within the radius clears the victim, one outside does not
    RhDriver mitigated(t, config);
    for (int count = 0; count < 12; count++) mitigated.hammer(1, 10, t);
    mitigated.row(0, kRowRfm, 1, 13);
    mitigated.run(1 + 230 / 4);
    mitigated.hammer(1, 10, t);
    if (mitigated.model().disturbance(0, 1, 11) != 1 || mitigated.model().disturbance(0, 1, 8) != 13) {
      h.error("RFM of row 13: rows 11 and 8 have %llu and %llu, expected 1 and 13",
              (unsigned long long)mitigated.model().disturbance(0, 1, 11),
              (unsigned long long)mitigated.model().disturbance(0, 1, 8));
    }

    // The refresh counter takes four rows per refresh of the bank, REFAB included
    RhDriver counter(t, config);
    counter.hammer(2, 2, t);
    counter.row(0, kRowRefPb, 2);
    counter.run(1 + t.rfc_pb / 4);
    if (counter.model().disturbance(0, 2, 3) != 0 || counter.model().disturbance(0, 2, 4) != 1 ||
        counter.model().refresh_counter(0, 2) != 4 || counter.model().refresh_counter(0, 3) != 0) {
      h.error("refresh counter: row 3 count %llu, row 4 count %llu, counters %d %d, expected 0 1 4 0",
              (unsigned long long)counter.model().disturbance(0, 2, 3),
              (unsigned long long)counter.model().disturbance(0, 2, 4), counter.model().refresh_counter(0, 2),
              counter.model().refresh_counter(0, 3));
    }
    counter.row(0, kRowRefAb, 0);
    counter.run(1 + t.rfc_ab / 4);
    if (counter.model().disturbance(0, 2, 4) != 0 || counter.model().refresh_counter(0, 3) != 4) {
      h.error("REFAB: row 4 count %llu, bank 3 counter %d, expected 0 and 4",
              (unsigned long long)counter.model().disturbance(0, 2, 4), counter.model().refresh_counter(0, 3));
    }

    // Bound: K(e) counts the windows an interval of e CK can touch
    uint64_t window_ck = 4 * (uint64_t(config.window) * t.refi / 4);
    if (over.model().disturbance_bound(0) != 12 || over.model().disturbance_bound(int64_t(window_ck) - 1) != 12 ||
        over.model().disturbance_bound(int64_t(window_ck)) != 16) {
      h.error("B(e) with T = 2: %llu %llu %llu, expected 12 12 16", (unsigned long long)over.model().disturbance_bound(0),
              (unsigned long long)over.model().disturbance_bound(int64_t(window_ck) - 1),
              (unsigned long long)over.model().disturbance_bound(int64_t(window_ck)));
    }
  }

  // TRACKER

  struct Replay {
    RowHammerTracker tracker;
    std::vector<std::string> errors;
    uint64_t cycle = 100;

    Replay(unsigned threshold, unsigned window) {
      tracker.set_reporter([this](uint64_t, const std::string& text) { errors.push_back(text); },
                           [](uint64_t, const std::string&) {});
      RowHammerConfig config;
      config.threshold = threshold;
      config.window = window;
      tracker.configure(config, Timing::defaults());
      tracker.cycle(cycle, true, false, false);
    }

    // Commands to one bank at least four cycles apart, or in the given cycle
    void command(DramOp op, int pc, int bank, int row, uint64_t at = 0) {
      cycle = at ? at : cycle + 4;
      DramCommand command;
      command.cycle = cycle;
      command.ck = 4 * cycle;
      command.pc = pc;
      command.op = op;
      command.bank = bank;
      command.row = row;
      tracker.command(command);
    }
  };

  void expect(Harness& h, bool condition, const char* what) {
    if (!condition) h.error("tracker: %s", what);
  }

  void tracker_cases(Harness& h) {
    // Threshold, mitigation and the block of the owed bank
    Replay owed(4, 8192);
    for (int count = 0; count < 3; count++) owed.command(DramOp::kAct, 0, 0, 7);
    expect(h, owed.tracker.estimate(0, 0, 7) == 3 && !owed.tracker.owes(0, 0), "row 7 at 3 after three ACTs");
    owed.command(DramOp::kAct, 0, 0, 7);
    expect(h, owed.tracker.owes(0, 0) && owed.tracker.owed_row(0, 0) == 7 && owed.tracker.estimate(0, 0, 7) == 0,
           "fourth ACT owes row 7 and sets it back to S");
    expect(h, owed.errors.empty(), "no error before the ACT to the owed bank");
    owed.command(DramOp::kAct, 0, 0, 9);
    expect(h, owed.errors.size() == 1, "ACT to the owed bank flagged");
    owed.command(DramOp::kRfm, 0, 0, 7);
    expect(h, !owed.tracker.owes(0, 0) && owed.errors.size() == 1, "RFM of row 7 settles the bank");
    owed.command(DramOp::kRfm, 0, 0, 7);
    expect(h, owed.errors.size() == 2, "RFM with nothing owed flagged");
    for (int count = 0; count < 4; count++) owed.command(DramOp::kAct, 1, 5, 3);
    owed.command(DramOp::kRfm, 1, 5, 4);
    expect(h, owed.errors.size() == 3, "RFM naming the wrong row flagged");
    expect(h, owed.tracker.rfm_predicted(0) == 1 && owed.tracker.rfm_seen(0) == 2 && owed.tracker.rfm_predicted(1) == 1,
           "RFM counts per PC");

    // Spillover: a full table raises S, and S = T - 1 is an overflow
    Replay spill(4, 8192);
    for (int level = 1; level <= 3; level++) {
      for (int row = 0; row < RowHammerTracker::kEntries; row++) spill.command(DramOp::kAct, 0, 2, 1000 * level + row);
      expect(h, spill.tracker.tracked(0, 2).size() == size_t(RowHammerTracker::kEntries), "table full above S");
      spill.command(DramOp::kAct, 0, 2, 9999);
      expect(h, spill.tracker.spillover(0, 2) == unsigned(level), "S raised by the ACT to a new row");
      expect(h, spill.tracker.tracked(0, 2).empty(), "every entry at S after the raise");
    }
    expect(h, spill.tracker.overflow_events(0) == 1 && spill.tracker.overflow_status(0) && !spill.tracker.overflow_status(1),
           "overflow when S reaches T - 1");
    spill.command(DramOp::kAct, 0, 2, 5555);
    expect(h, spill.tracker.owes(0, 2) && spill.tracker.owed_row(0, 2) == 5555, "at S = T - 1 a new row owes at once");
    expect(h, spill.errors.empty(), "no error in the spillover replay");

    // Window end: an ACT chosen at E_1 - 3 counts in window 1, one chosen at E_1 - 2 in window 2
    Replay window(8, 1);
    uint64_t end = window.tracker.window_end(1);
    uint64_t delay = uint64_t(window.tracker.command_delay());
    expect(h, end == 100 + (5616 + 3) / 4 - 1 && delay == 2, "E_1 and D of the default set");
    expect(h, window.tracker.window_of_cycle(end) == 1 && window.tracker.window_of_cycle(end + 1) == 2 &&
                  window.tracker.window_of_search(end - 3) == 1 && window.tracker.window_of_search(end - 2) == 2,
           "windows of the cycles around E_1");
    for (int count = 0; count < 2; count++) window.command(DramOp::kAct, 1, 1, 40);
    window.command(DramOp::kAct, 1, 1, 40, end - 3 + delay);
    expect(h, window.tracker.estimate(1, 1, 40) == 3 && window.tracker.window() == 1, "ACT chosen at E_1 - 3 in window 1");
    window.command(DramOp::kAct, 1, 2, 40, end - 2 + delay);
    expect(h, window.tracker.estimate(1, 1, 40) == 0 && window.tracker.estimate(1, 2, 40) == 1 &&
                  window.tracker.window() == 2,
           "ACT chosen at E_1 - 2 in window 2, on cleared tables");
    expect(h, window.errors.empty(), "no error in the window replay");

    // Two ACTs to one bank, and an ACT and its RFM, are at least four cycles apart
    Replay spacing(2, 8192);
    spacing.command(DramOp::kAct, 0, 3, 1);
    spacing.command(DramOp::kAct, 0, 3, 1, spacing.cycle + 3);
    expect(h, spacing.errors.size() == 1 && spacing.tracker.owes(0, 3), "ACT three cycles after an ACT flagged");
    spacing.command(DramOp::kRfm, 0, 3, 1, spacing.cycle + 3);
    expect(h, spacing.errors.size() == 2, "RFM three cycles after its ACT flagged");

    // Register reads
    Replay registers(4, 8192);
    for (int count = 0; count < 4; count++) registers.command(DramOp::kAct, 0, 0, 7);
    registers.command(DramOp::kRfm, 0, 0, 7);
    uint64_t rfm_cycle = registers.cycle;
    registers.tracker.register_read(rfm_cycle + 20, reg::cnt_rfm(0), 1);
    registers.tracker.register_read(rfm_cycle + 20, reg::cnt_rfm(1), 0);
    registers.tracker.register_read(rfm_cycle + 20, reg::kRhStatus, 0);
    registers.tracker.register_read(rfm_cycle + 20, reg::cnt_rh_overflow(0), 0);
    registers.tracker.register_read(rfm_cycle + 20, reg::cnt_rfm(0), 2);
    registers.tracker.register_read(rfm_cycle + 20, reg::kRhStatus, 1);
    registers.tracker.register_write(rfm_cycle + 30, reg::kCtrl, reg::kCtrlCntClear);
    registers.tracker.register_read(rfm_cycle + 50, reg::cnt_rfm(0), 1);
    registers.tracker.finish(rfm_cycle + 60);
    expect(h, registers.errors.size() == 3 && registers.tracker.register_checks() == 7,
           "two wrong reads and a read after CNT_CLEAR flagged, four right ones passed");

    // Owed at the end
    Replay late(4, 8192);
    for (int count = 0; count < 4; count++) late.command(DramOp::kAct, 0, 0, 7);
    late.tracker.finish(late.cycle + 10);
    expect(h, late.errors.empty(), "mitigation owed just before the end is not an error");
    late.tracker.finish(late.cycle + 10000);
    expect(h, late.errors.size() == 1, "mitigation never sent is an error");
  }

  bool done_ = false;
};

SBM_REGISTER_TEST("rh_model_selftest", RhModelSelfTest);

}  // namespace
}  // namespace sbm
