#include <algorithm>
#include <map>
#include <vector>

#include "ecc_test.h"

namespace sbm {
namespace {

// PAGE CLOSE AFTER THE LAST QUEUED HIT
// In adaptive mode a page must close by auto-precharge on its column, or by a PRE within
// 1 + HOLD cycles after the last queued hit to it has left. The queues cannot be seen, so every
// column without auto-precharge is given the latest cycle at which that hit can have left:
//
// - After a RD, the write that owes it (a scrub, or a partial write) completes once the old data
//   are in, which is after the last data phase of the RD on dfi_rddata.
// - After a WR, a write with no strobes waiting on it completes once the tag broadcast of the WR
//   releases its WAW wait, at the end of the cycle in which the WR was chosen.
//
// The specification gives no cycle for the completion itself. We allow it kCompletion cycles, the
// read-return share of an unloaded read with room to spare. The PRE is chosen from the cycle after
// the hold runs out, reaches the DFI after the command delay, and may lose kSlack cycles of row
// slots to refresh work. A later column to the bank takes over the deadline. The watch suits
// tests whose host reads issue as soon as their page is open, because a queued host hit may keep a
// page open for as long as it waits.
class PageCloseWatch : public Listener {
 public:
  static constexpr uint64_t kCompletion = 8;
  static constexpr uint64_t kSlack = 3;

  void attach(Harness& h) { harness_ = &h; }
  void set_hold(uint64_t hold) { hold_ = hold; }

  uint64_t columns_open() const { return columns_open_; }
  uint64_t closed_by_column() const { return closed_ap_; }
  uint64_t closed_by_precharge() const { return closed_pre_; }
  uint64_t late() const { return late_; }

  void on_reset(uint64_t) override {
    for (auto& pc : banks_) std::fill(pc, pc + kNumBanks, Bank());
  }

  void on_dram_cmd(const DramCommand& command) override {
    check(command.cycle);
    if (command.pc < 0) return;
    Bank& bank = banks_[command.pc][command.bank];
    switch (command.op) {
      case DramOp::kAct:
        bank = Bank();
        bank.open = true;
        bank.row = command.row;
        bank.activate = command.ck;
        break;
      case DramOp::kPre:
        close(bank);
        break;
      case DramOp::kPrea:
        for (Bank& each : banks_[command.pc]) close(each);
        break;
      case DramOp::kRd:
      case DramOp::kWr:
        column(bank, command);
        break;
      default:
        break;
    }
  }

  void check(uint64_t now) {
    for (int pc = 0; pc < kNumPc; pc++) {
      for (int index = 0; index < kNumBanks; index++) {
        Bank& bank = banks_[pc][index];
        if (!bank.waiting || bank.reported || now <= bank.deadline) continue;
        bank.reported = true;
        late_++;
        harness_->error("PC%d bank %d row %d still open at cycle %llu: %s col %d at cycle %llu had no auto-precharge, "
                        "the last queued hit of its page had left by cycle %llu, so a PRE was due on the DFI by cycle "
                        "%llu (HOLD %llu)",
                        pc, index, bank.row, (unsigned long long)now, dram_op_name(bank.column.op), bank.column.col,
                        (unsigned long long)bank.column.cycle, (unsigned long long)bank.gone,
                        (unsigned long long)bank.deadline, (unsigned long long)hold_);
      }
    }
  }

  // With no traffic left, every bank must be closed
  void expect_closed(uint64_t now, const char* what) {
    check(now);
    for (int pc = 0; pc < kNumPc; pc++) {
      for (int index = 0; index < kNumBanks; index++) {
        const Bank& bank = banks_[pc][index];
        if (!bank.open) continue;
        harness_->error("%s: PC%d bank %d row %d left open at cycle %llu, last column %s col %d at cycle %llu %s "
                        "auto-precharge",
                        what, pc, index, bank.row, (unsigned long long)now,
                        bank.column.cycle ? dram_op_name(bank.column.op) : "none", bank.column.col,
                        (unsigned long long)bank.column.cycle, bank.column.ap ? "with" : "without");
      }
    }
  }

 private:
  struct Bank {
    bool open = false;
    int row = -1;
    uint64_t activate = 0;     // CK
    bool waiting = false;      // a column without auto-precharge awaits its close
    bool reported = false;
    DramCommand column;
    uint64_t gone = 0;
    uint64_t deadline = 0;
  };

  void close(Bank& bank) {
    if (bank.open && bank.waiting) closed_pre_++;
    bank = Bank();
  }

  void column(Bank& bank, const DramCommand& command) {
    if (!bank.open) return;   // the DRAM model reports it
    if (command.ap) {
      if (bank.waiting) closed_ap_++;
      bank = Bank();
      return;
    }
    const Timing& timing = harness_->timing();
    uint64_t delay = command_delay(timing);
    uint64_t recovery = command.ck + (command.op == DramOp::kWr ? timing.wl + 2 + timing.wr : timing.rtp);
    recovery = std::max(recovery, bank.activate + timing.ras);
    if (command.op == DramOp::kRd) {
      uint64_t last_phase = command.ck + timing.rl + uint64_t(harness_->dram().read_delay()) + 1;
      bank.gone = last_phase / 4 + kCompletion;
    } else {
      bank.gone = command.cycle - delay + kCompletion;
    }
    bank.waiting = true;
    bank.reported = false;
    bank.column = command;
    bank.deadline = std::max(bank.gone + 1 + hold_ + delay, (recovery + 3) / 4) + kSlack;
    columns_open_++;
  }

  Harness* harness_ = nullptr;
  uint64_t hold_ = reg::kPolicyHoldReset;
  Bank banks_[kNumPc][kNumBanks];
  uint64_t columns_open_ = 0;
  uint64_t closed_ap_ = 0;
  uint64_t closed_pre_ = 0;
  uint64_t late_ = 0;
};

class EccPageTest : public EccTest {
 public:
  void start(Harness& h) override {
    watch_.attach(h);
    h.add_listener(&watch_);
    EccTest::start(h);
  }

 protected:
  void stepped(Harness& h) override { watch_.check(h.cycle()); }

  // Power-down would close every page after PD_IDLE idle cycles and hide a page left open
  void setup(Harness& h, uint32_t hold) {
    init_ecc(h);
    h.apb_write_ok(reg::kPower, reg::power(false, 256));
    if (hold != reg::kPolicyHoldReset) h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, 8, hold));
    watch_.set_hold(hold);
  }

  void summary(Harness& h) {
    h.note("pages: %llu columns without auto-precharge, then %llu closed by auto-precharge and %llu by PRE, %llu late",
           (unsigned long long)watch_.columns_open(), (unsigned long long)watch_.closed_by_column(),
           (unsigned long long)watch_.closed_by_precharge(), (unsigned long long)watch_.late());
  }

  PageCloseWatch watch_;
};

// CLEAN SCRUB
// The scrub walks bank 0 row 0 of both pseudo-channels with no host traffic, first at an interval
// of 40 cycles for 600 cycles and then at 200 cycles, so that every scrub's page must have closed
// before the next scrub falls due. Nothing is flipped, so every scrub read is clean and its write
// completes without a DRAM access.
template <uint32_t kHold>
class EccScrubPageClose : public EccPageTest {
  void run(Harness& h) override {
    setup(h, kHold);
    scrub_.mode = ScrubMode::kStrict;
    run_scrub(h, 40, 600);
    run_scrub(h, 200, 2400);
    summary(h);
  }

  void run_scrub(Harness& h, uint32_t interval, uint64_t length) {
    char what[64];
    snprintf(what, sizeof what, "scrub at interval %u", interval);
    uint64_t before[kNumPc] = {scrub_.reads[0], scrub_.reads[1]};
    set_scrub_interval(h, interval);
    cycles(h, length);
    set_scrub_interval(h, 0);
    cycles(h, 300);
    watch_.expect_closed(h.cycle(), what);
    for (int pc = 0; pc < kNumPc; pc++) {
      uint64_t reads = scrub_.reads[pc] - before[pc];
      expect(h, reads >= length / interval / 2, "%s: %llu scrub reads on PC%d", what, (unsigned long long)reads, pc);
      h.note("%s: %llu scrub reads on PC%d, walk at bank %d row %d col %d", what, (unsigned long long)reads, pc,
             location_bank(scrub_location(pc, scrub_.next_step[pc])), location_row(scrub_location(pc, scrub_.next_step[pc])),
             location_col(scrub_location(pc, scrub_.next_step[pc])));
    }
  }
};

using EccScrubPageCloseHold = EccScrubPageClose<reg::kPolicyHoldReset>;
using EccScrubPageCloseNoHold = EccScrubPageClose<0>;
SBM_REGISTER_TEST("ecc_scrub_page_close", EccScrubPageCloseHold);
SBM_REGISTER_TEST("ecc_scrub_page_close_hold0", EccScrubPageCloseNoHold);

// WRITE WITH NO STROBES
// A full write and then a write with no strobes to the same block, from one port, to a closed
// bank. The second write waits for the first to issue, so it holds a hit on the page that the
// first one opens, and then completes without a DRAM access. In every other pair another port
// reads a second block of the page at the same time, so a RD also meets the queued writes. Each
// pair runs alone, and exactly one WR per written block may reach the DRAM.
template <uint32_t kHold>
class EccNoStrobePageClose : public EccPageTest {
  static constexpr int kTrials = 16;

  void run(Harness& h) override {
    setup(h, kHold);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, kTrials);
    for (int trial = 0; trial < kTrials; trial++) {
      AxiMaster& port = h.axi(trial % kNumPorts);
      uint8_t id = uint8_t(draw.below(kIdCount));
      port.write_block(id, blocks[size_t(trial)], draw.block());
      port.write_block(id, blocks[size_t(trial)], draw.block(), 0);
      if (trial % 2) {
        int col = (location_col(location(blocks[size_t(trial)])) + 1 + int(draw.below(kNumCols - 1))) % kNumCols;
        h.axi((trial + 1) % kNumPorts).read_incr(id, column_address(blocks[size_t(trial)], col), 1);
      }
      settle(h, 5000, "full write and write with no strobes");
      cycles(h, 200);
    }
    watch_.expect_closed(h.cycle(), "pairs of writes");
    summary(h);

    for (uint32_t addr : blocks) {
      unsigned count = writes_[location(addr)];
      expect(h, count == 1, "block 0x%08x: %u WR on the DFI for a full write and a write with no strobes", addr, count);
    }
    read_blocks(h, blocks, 1);
    cycles(h, 300);
    watch_.expect_closed(h.cycle(), "reads of the blocks");
  }

  void on_dram_cmd(const DramCommand& command) override {
    EccPageTest::on_dram_cmd(command);
    if (command.op != DramOp::kWr) return;
    writes_[uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(command.row) << 5 |
            uint32_t(command.col)]++;
  }

  std::map<uint32_t, unsigned> writes_;   // WR commands per location
};

using EccNoStrobePageCloseHold = EccNoStrobePageClose<reg::kPolicyHoldReset>;
using EccNoStrobePageCloseNoHold = EccNoStrobePageClose<0>;
SBM_REGISTER_TEST("ecc_no_strobe_page_close", EccNoStrobePageCloseHold);
SBM_REGISTER_TEST("ecc_no_strobe_page_close_hold0", EccNoStrobePageCloseNoHold);

}  // namespace
}  // namespace sbm
