#include <algorithm>

#include "traffic.h"

namespace sbm {
namespace {

// BYPASS LIMIT LOWERED UNDER TRAFFIC
// Ports 0 to 2 keep single-beat read hits on page (PC0, bank b, row X) in every cycle, and port 3
// reads bank b at another row every 600 cycles. Once a port 3 read has been passed a few times,
// POLICY.BYPASS_LIMIT drops, at or below its count in most rounds and above it in the others, and
// is raised again 300 cycles later, or after 4 cycles in every fourth round, while the read still
// waits for its row. The bypass checker holds every bypass to the limit in force.
class BypassLimitChange : public CheckedTest {
  void run(Harness& h) override {
    // Hits to one bank then issue every third cycle, so a run of bypasses lasts well past the
    // command delay, in which the DFI still shows columns chosen under the old limit
    timing_.ccd_l = 12;
    h.add_listener(&bypass_);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    init(h);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));

    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, kHigh));
    bypass_.set_limit(kHigh);
    traffic_.set_limits(16, 16);
    for (int p = 0; p < 3; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p));
      traffic_.set_source(p, [=](Access& access) {
        access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, row, int(d->below(kNumCols))));
        return true;
      });
    }
    auto d = std::make_shared<Draw>(port_seed(h.seed(), 3));
    auto left = std::make_shared<int>(kRounds);
    traffic_.set_source(3, [=](Access& access) {
      if ((*left)-- <= 0) return false;
      int other = int(d->below(kNumRows - 1));
      if (other >= row) other++;
      access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, other, int(d->below(kNumCols))));
      access.gap = 600;
      return true;
    });

    unsigned lowered_below = 0, raised_live = 0;
    for (int round = 0; round < kRounds; round++) {
      unsigned trigger = 2 + unsigned(draw.below(5));
      bool triggered = false;
      for (int step = 0; step < 700 && !triggered; step++) {
        cycles(h, 1);
        triggered = bypass_.most_waiting() >= trigger;
      }
      if (!triggered) continue;

      // Most rounds drop the limit to or below the count, a few leave room above it
      unsigned count = bypass_.most_waiting();
      unsigned low = round % 4 == 3 ? std::min(kHigh - 1, count + 3) : 1 + unsigned(draw.below(count));
      lowered_below += low <= count;
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, low));

      // Some rounds raise the limit again while the read still waits for its row
      if (round % 4 == 1) {
        cycles(h, 4);
        raised_live += bypass_.most_waiting() >= low;
        h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, kHigh));
        cycles(h, 300);
        continue;
      }
      cycles(h, 300);
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, kHigh));
    }
    traffic_.stop();
    settle(h, 20000, "bypass rounds");

    h.note("lowered limit: %llu port 3 reads matched, %u lowerings at or below the count, %llu reads kept a count "
           "above a lowered limit, %u raises with a read at the old limit, %llu reads gained bypasses after a raise, "
           "most bypasses %u",
           (unsigned long long)bypass_.checked(), lowered_below, (unsigned long long)bypass_.held_above(), raised_live,
           (unsigned long long)bypass_.gained_after_raise(), bypass_.worst());
    expect(h, bypass_.checked() == uint64_t(kRounds), "%llu of %d port 3 reads matched to their RD",
           (unsigned long long)bypass_.checked(), kRounds);
    expect(h, bypass_.held_above() >= 8, "only %llu port 3 reads had a count at or above a lowered limit",
           (unsigned long long)bypass_.held_above());
    expect(h, raised_live >= 3, "the limit was raised over a waiting read in only %u rounds", raised_live);
  }

  static constexpr unsigned kHigh = 15;
  static constexpr int kRounds = 24;
  BypassChecker bypass_;
  uint64_t budget() const override { return 100000; }
};
SBM_REGISTER_TEST("bypass_limit_change", BypassLimitChange);

// LIMIT LOWERED OVER A BYPASS IN ITS LAST CYCLE
// Ports 0 to 2 keep hits on page (PC0, bank b, row X) in every cycle, and port 3 reads another
// row of bank b every 400 cycles. While such a read is passed, POLICY.BYPASS_LIMIT is lowered to
// near its count, so the hit chosen in the access phase of the write is still held to the old
// limit. Rounds in which that last hit passes the read at or above the new limit, or takes it to
// exactly the new limit, must occur, and the checker holds every bypass to the limit in force.
class BypassLimitLastCycle : public CheckedTest {
  void run(Harness& h) override {
    h.add_listener(&bypass_);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    auto checker = dfi_.on_column;
    dfi_.on_column = [this, checker](const DramCommand& command, int row) {
      unsigned before = bypass_.most_waiting();
      checker(command, row);
      if (!lowered_ || command.cycle != written_ + delay_ || bypass_.most_waiting() != before + 1) return;
      if (before >= lowered_) over_++;
      if (before + 1 == lowered_) reaching_++;
    };
    init(h);
    delay_ = command_delay(h.timing());
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));

    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, kHigh));
    bypass_.set_limit(kHigh);
    traffic_.set_limits(16, 16);
    for (int p = 0; p < 3; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p));
      traffic_.set_source(p, [=](Access& access) {
        access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, row, int(d->below(kNumCols))));
        return true;
      });
    }
    auto d = std::make_shared<Draw>(port_seed(h.seed(), 3));
    auto left = std::make_shared<int>(kRounds);
    traffic_.set_source(3, [=](Access& access) {
      if ((*left)-- <= 0) return false;
      int other = int(d->below(kNumRows - 1));
      if (other >= row) other++;
      access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, other, int(d->below(kNumCols))));
      access.gap = 400;
      return true;
    });

    // About three bypasses are chosen but not yet on the DFI when the write starts, so the new
    // limit lands below, on and above the count that the last hit under the old limit leaves.
    int lowerings = 0;
    for (int round = 0; round < kRounds; round++) {
      unsigned trigger = 2 + unsigned(draw.below(5));
      bool triggered = false;
      for (int step = 0; step < 500 && !triggered; step++) {
        cycles(h, 1);
        triggered = bypass_.most_waiting() >= trigger;
      }
      if (!triggered) continue;
      uint64_t checked = bypass_.checked();
      unsigned limit = bypass_.most_waiting() + 2 + unsigned(draw.below(3));
      lowered_ = limit;
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, limit));
      lowerings++;
      for (int step = 0; step < 400 && bypass_.checked() == checked; step++) cycles(h, 1);
      lowered_ = 0;
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, kHigh));
    }
    traffic_.stop();
    settle(h, 20000, "bypass rounds");

    h.note("limit lowered over a waiting read %d times: %u hits chosen in the access phase passed the read at or "
           "above the new limit, %u took it to exactly the new limit, most bypasses %u",
           lowerings, over_, reaching_, bypass_.worst());
    expect(h, bypass_.checked() == uint64_t(kRounds), "%llu of %d port 3 reads matched to their RD",
           (unsigned long long)bypass_.checked(), kRounds);
    expect(h, over_ >= 3, "only %u hits in the last cycle of the old limit passed a read at or above the new one",
           over_);
    expect(h, reaching_ >= 3, "only %u hits in the last cycle of the old limit took a read to the new one",
           reaching_);
  }

  void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t, bool slverr) override {
    if (write && !slverr && (addr & 0xffc) == reg::kPolicy) written_ = cycle;
  }

  static constexpr unsigned kHigh = 15;
  static constexpr int kRounds = 40;
  BypassChecker bypass_;
  uint64_t delay_ = 2;
  uint64_t written_ = 0;
  unsigned lowered_ = 0;
  unsigned over_ = 0;
  unsigned reaching_ = 0;
  uint64_t budget() const override { return 100000; }
};
SBM_REGISTER_TEST("bypass_limit_last_cycle", BypassLimitLastCycle);

// RAISED LIMIT RELEASING A WAITING HIT
// Open mode with tRAS at 255 CK keeps page (PC0, bank b, row X) open for 64 cycles after each ACT,
// because the PRE that a bypass-limited bank needs in open mode must wait for tRAS. Right after each
// ACT of row X, port 3 reads another row of bank b, with the hit ports paused for 8 cycles on each
// side of its AR so that every later hit is a visible bypass. Once the read has been passed
// BYPASS_LIMIT times, the bank is limited but still open with hits waiting, and the limit is raised.
// The waiting hits must then pass the read again before its RD, up to the new limit.
class BypassLimitRaiseRelease : public CheckedTest {
  void run(Harness& h) override {
    timing_.ras = 255;
    h.add_listener(&bypass_);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    init(h);
    Draw draw(h.seed());
    bank_ = int(draw.below(kNumBanks));
    row_ = int(draw.below(kNumRows));
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeOpen, kLow));
    bypass_.set_limit(kLow);

    bool paused = false;
    auto feed = [&] {
      for (int p = 0; p < 3 && !paused; p++) {
        if (h.axi(p).reads_outstanding() + h.axi(p).reads_waiting() >= kOutstanding) continue;
        h.axi(p).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, bank_, row_, int(draw.below(kNumCols))), 1);
      }
    };
    auto run_for = [&](uint64_t count) {
      for (uint64_t i = 0; i < count; i++) {
        feed();
        cycles(h, 1);
      }
    };

    int raised = 0;
    activated_ = false;
    for (int round = 0; round < kRounds; round++) {
      for (int i = 0; i < 2000 && !activated_; i++) run_for(1);
      if (!activated_) break;
      activated_ = false;

      // Victim read with no hit AR within 8 cycles of its own
      paused = true;
      for (int i = 0; i < 100 && h.axi(0).reads_waiting() + h.axi(1).reads_waiting() + h.axi(2).reads_waiting(); i++) {
        cycles(h, 1);
      }
      cycles(h, kQuiet);
      int other = int(draw.below(kNumRows - 1));
      if (other >= row_) other++;
      uint64_t accepted = h.axi(3).ar_count();
      uint64_t checked = bypass_.checked();
      h.axi(3).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, bank_, other, int(draw.below(kNumCols))), 1);
      for (int i = 0; i < 100 && h.axi(3).ar_count() == accepted; i++) cycles(h, 1);
      cycles(h, kQuiet);
      paused = false;

      bool limited = false;
      for (int i = 0; i < 200 && !limited && bypass_.checked() == checked; i++) {
        run_for(1);
        limited = bypass_.most_waiting() >= kLow;
      }
      if (limited) {
        h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeOpen, kHigh));
        raised++;
      }
      for (int i = 0; i < 2000 && bypass_.checked() == checked; i++) run_for(1);
      expect(h, bypass_.checked() == checked + 1, "round %d: port 3 read not matched to its RD", round);
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeOpen, kLow));
    }
    settle(h, 20000, "raise rounds");

    h.note("limit raised from %u to %u over a limited bank %d times, %llu port 3 reads passed again after the raise, "
           "most bypasses %u", kLow, kHigh, raised, (unsigned long long)bypass_.gained_after_raise(), bypass_.worst());
    expect(h, raised >= kRounds / 2, "the bank was limited with the page open in only %d of %d rounds", raised,
           kRounds);
    expect(h, bypass_.gained_after_raise() >= uint64_t(kRounds / 2),
           "a raised limit released waiting hits over only %llu port 3 reads",
           (unsigned long long)bypass_.gained_after_raise());
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.op == DramOp::kAct && command.pc == 0 && command.bank == bank_ && command.row == row_) activated_ = true;
  }

  static constexpr unsigned kLow = 2;
  static constexpr unsigned kHigh = 12;
  static constexpr int kRounds = 20;
  static constexpr uint64_t kQuiet = 8;
  static constexpr unsigned kOutstanding = 4;
  BypassChecker bypass_;
  int bank_ = 0;
  int row_ = 0;
  bool activated_ = false;
  uint64_t budget() const override { return 100000; }
};
SBM_REGISTER_TEST("bypass_limit_raise_release", BypassLimitRaiseRelease);

}  // namespace
}  // namespace sbm
