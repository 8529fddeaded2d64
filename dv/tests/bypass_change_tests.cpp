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

}  // namespace
}  // namespace sbm
