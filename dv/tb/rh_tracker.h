#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "types.h"

namespace sbm {

// A mitigation predicted from the ACTs on the DFI. Cycles are harness cycles, as on the DFI.
struct Mitigation {
  int pc = 0;
  int bank = 0;
  int row = 0;
  uint64_t act_cycle = 0;    // ACT that brought the row to RH_THRESHOLD
  uint64_t rfm_cycle = 0;    // its RFM on the DFI
  bool sent = false;
};

struct OverflowEvent {
  int pc = 0;
  int bank = 0;
  uint64_t act_cycle = 0;    // ACT that brought the spillover count to RH_THRESHOLD - 1
};

// ROW-HAMMER TRACKER PREDICTION
// Replays the ACTs seen on the DFI through the per-bank tables of the specification and checks every
// RFM, the ACT block of an owed bank, RH_STATUS, the RH counters and the overflow term of irq.
class RowHammerTracker {
 public:
  using Reporter = std::function<void(uint64_t cycle, const std::string& text)>;

  static constexpr int kEntries = 64;
  // An event is visible in the registers from kEarly cycles before its command is on the DFI to
  // kLate cycles after it. An RFM is counted before it leaves, like an ACT, and an overflow is shown
  // at most 6 cycles after its ACT, or one cycle before it with a command delay of 4.
  struct Visibility {
    uint64_t early;
    uint64_t late;
  };
  static constexpr Visibility kRfmVisible = {4, 2};
  static constexpr Visibility kOverflowVisible = {1, 6};
  static constexpr uint64_t kSlack = 8;   // cycles after which a read or irq sample is checked
  static constexpr uint64_t kActSpacing = 4;   // cycles from an ACT to the next ACT or its RFM, same bank

  RowHammerTracker();

  void set_reporter(Reporter error, Reporter note);
  void configure(const RowHammerConfig& config, const Timing& timing);   // as the registers hold
  void reset();                                      // controller reset
  void cycle(uint64_t cycle, bool init_start, bool irq, bool irq_other_possible);
  void command(const DramCommand& command);
  void register_write(uint64_t cycle, uint32_t addr, uint32_t data);   // accepted writes only
  void register_read(uint64_t cycle, uint32_t addr, uint32_t data);
  void finish(uint64_t cycle);                       // end-of-test checks and summary

  // Window of the specification, in harness cycles
  bool started() const { return started_; }
  uint64_t start_cycle() const { return start_; }    // window cycle 0
  int command_delay() const { return delay_; }       // D
  uint64_t window_end(uint64_t k) const;             // last cycle of window k >= 1
  uint64_t window_of_cycle(uint64_t cycle) const;           // window whose cycles include this one
  uint64_t window_of_search(uint64_t search_cycle) const;   // window an ACT chosen in this cycle counts in
  uint64_t window() const { return window_; }        // window of the last ACT counted

  // Table state
  unsigned spillover(int pc, int bank) const { return banks_[pc][bank].spillover; }
  unsigned estimate(int pc, int bank, int row) const;
  const std::map<int, unsigned>& tracked(int pc, int bank) const { return banks_[pc][bank].rows; }   // counts above S

  // Predictions and observations since reset
  uint64_t activates_counted(int pc) const { return activates_[pc]; }
  uint64_t rfm_predicted(int pc) const { return predicted_[pc]; }
  uint64_t rfm_seen(int pc) const { return seen_[pc]; }
  uint64_t overflow_events(int pc) const { return overflow_count_[pc]; }
  bool owes(int pc, int bank) const { return owed_[pc][bank] >= 0; }
  int owed_row(int pc, int bank) const;              // -1 when nothing is owed
  int owed_count() const;
  const std::vector<Mitigation>& mitigations() const { return mitigations_; }
  const std::vector<OverflowEvent>& overflows() const { return overflows_; }
  bool overflow_status(int pc) const { return status_[pc]; }   // RH_STATUS.OVERFLOW[pc] after the last event seen
  bool irq_term() const { return config_.overflow_irq && (status_[0] || status_[1]); }
  uint64_t register_checks() const { return register_checks_; }
  uint64_t irq_checks() const { return irq_checks_; }

 private:
  struct Bank {
    std::map<int, unsigned> rows;   // rows whose count is above the spillover count
    unsigned spillover = 0;
  };

  struct Read {
    uint64_t cycle;
    uint32_t addr;
    uint32_t data;
  };

  struct Interval {
    uint64_t from;
    uint64_t to;   // open while frozen
  };

  void error(uint64_t cycle, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void note(uint64_t cycle, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void start(uint64_t cycle);
  void advance_window(uint64_t window);
  void activate(const DramCommand& command);
  void refresh_management(const DramCommand& command);
  void resolve_reads(uint64_t now, bool all);
  void check_read(const Read& read);
  void counter_range(const std::vector<uint64_t>& stamps, Visibility visible, uint64_t read_cycle, uint64_t& low,
                     uint64_t& high) const;
  void status_range(int pc, uint64_t read_cycle, bool& certain, bool& possible) const;
  bool frozen_certainly(uint64_t stamp, Visibility visible) const;
  bool frozen_possibly(uint64_t stamp, Visibility visible) const;

  Reporter error_;
  Reporter note_;
  RowHammerConfig config_;
  Timing timing_{};

  bool started_ = false;
  uint64_t start_ = 0;
  int delay_ = 2;
  uint64_t window_ck_ = 1;               // W * tREFI
  uint64_t window_ = 1;
  uint64_t last_cycle_ = 0;

  Bank banks_[kNumPc][kNumBanks];
  int owed_[kNumPc][kNumBanks];          // index into mitigations_, -1 when none
  uint64_t last_act_[kNumPc][kNumBanks];
  uint64_t activates_[kNumPc] = {};
  uint64_t predicted_[kNumPc] = {};
  uint64_t seen_[kNumPc] = {};
  uint64_t overflow_count_[kNumPc] = {};
  bool status_[kNumPc] = {};
  std::vector<Mitigation> mitigations_;
  std::vector<OverflowEvent> overflows_;

  // Register prediction with the DFI cycle of each event as its stamp
  std::vector<uint64_t> rfm_stamps_[kNumPc];
  std::vector<uint64_t> overflow_stamps_[kNumPc];
  std::vector<uint64_t> clears_;                 // CTRL.CNT_CLEAR writes
  std::vector<Interval> freezes_;                // CTRL.CNT_FREEZE set
  std::vector<uint64_t> status_clears_[kNumPc];  // RH_STATUS writes of 1
  struct Change {
    uint64_t cycle;
    bool value;
  };
  std::vector<Change> irq_enables_;              // OVF_IRQ_EN changes since reset
  std::deque<Read> reads_;
  struct IrqSample {
    uint64_t cycle;
    bool irq;
    bool other_possible;
  };
  std::deque<IrqSample> irq_samples_;
  uint64_t register_checks_ = 0;
  uint64_t irq_checks_ = 0;
};

}  // namespace sbm
