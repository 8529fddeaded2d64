#include <algorithm>
#include <map>
#include <set>

#include "traffic.h"

namespace sbm {
namespace {

uint64_t row_key(int pc, int bank, int row) { return uint64_t(pc) << 20 | uint64_t(bank) << 15 | uint64_t(row); }

// Single reads that visit the rows in turn, at random columns
Source row_reads(uint64_t seed, int pc, int bank, const std::vector<int>& rows, uint64_t count, unsigned gap = 0) {
  auto draw = std::make_shared<Draw>(seed);
  auto sent = std::make_shared<uint64_t>(0);
  return [=](Access& access) {
    if (count && *sent >= count) return false;
    int row = rows[(*sent)++ % rows.size()];
    access = read_access(uint8_t(draw->below(kIdCount)), page_address(pc, bank, row, int(draw->below(kNumCols))));
    access.gap = gap;
    return true;
  };
}

// ROW COMMAND LOG
// Row commands and columns per row as seen on the DFI. The counts since reset restart at every
// reset, the lists keep the whole run.
class RowLog : public Listener {
 public:
  struct Entry {
    uint64_t cycle;
    int pc, bank, row;
  };

  void on_reset(uint64_t) override {
    for (auto& pc : open_) std::fill(pc, pc + kNumBanks, -1);
    for (int pc = 0; pc < kNumPc; pc++) rfm_since_reset[pc] = 0;
  }

  void on_dram_cmd(const DramCommand& command) override {
    if (command.pc < 0) {
      if (command.op == DramOp::kPde) pde.push_back(command.cycle);
      if (command.op == DramOp::kSre) sre.push_back(command.cycle);
      return;
    }
    int* open = open_[command.pc];
    switch (command.op) {
      case DramOp::kAct:
        open[command.bank] = command.row;
        acts[row_key(command.pc, command.bank, command.row)]++;
        activates[command.pc]++;
        act_list.push_back({command.cycle, command.pc, command.bank, command.row});
        break;
      case DramOp::kRfm:
        rfms.push_back({command.cycle, command.pc, command.bank, command.row});
        rfm_since_reset[command.pc]++;
        break;
      case DramOp::kRefPb:
        refreshes.push_back({command.cycle, command.pc, command.bank, -1});
        break;
      case DramOp::kPre:
        open[command.bank] = -1;
        break;
      case DramOp::kRefAb:
        refabs[command.pc]++;
        std::fill(open, open + kNumBanks, -1);
        break;
      case DramOp::kPrea:
        std::fill(open, open + kNumBanks, -1);
        break;
      case DramOp::kRd:
      case DramOp::kWr:
        if (open[command.bank] >= 0) columns[row_key(command.pc, command.bank, open[command.bank])]++;
        if (command.ap) open[command.bank] = -1;
        break;
      default:
        break;
    }
  }

  uint64_t act_count(int pc, int bank, int row) const {
    auto found = acts.find(row_key(pc, bank, row));
    return found == acts.end() ? 0 : found->second;
  }
  uint64_t column_count(int pc, int bank, int row) const {
    auto found = columns.find(row_key(pc, bank, row));
    return found == columns.end() ? 0 : found->second;
  }
  uint64_t rfm_count(int pc) const {
    return uint64_t(std::count_if(rfms.begin(), rfms.end(), [pc](const Entry& e) { return e.pc == pc; }));
  }

  std::map<uint64_t, uint64_t> acts;
  std::map<uint64_t, uint64_t> columns;
  std::vector<Entry> act_list;
  std::vector<Entry> rfms;
  std::vector<Entry> refreshes;
  std::vector<uint64_t> pde, sre;
  uint64_t activates[kNumPc] = {};
  uint64_t rfm_since_reset[kNumPc] = {};
  uint64_t refabs[kNumPc] = {};

 private:
  int open_[kNumPc][kNumBanks];
};

// ROW-HAMMER TEST BASE
// The harness replays every ACT on the DFI through its own tracker and flags any RFM, ACT to an owed
// bank, counter, status bit or irq that differs from its prediction, and the DRAM model flags any
// row disturbed past the bound of the specification. The tests add what each case must show.
class RowHammerTest : public CheckedTest {
 public:
  void start(Harness& h) override {
    h.add_listener(&log_);
    log_.on_reset(h.cycle());
    CheckedTest::start(h);
  }

  void finish(Harness& h) override {
    CheckedTest::finish(h);
    const DramModel& dram = h.dram();
    h.note("row hammer: T %u, W %u, tRFM %u, EN %d; ACT %llu and %llu, RFM %llu and %llu (predicted %llu and %llu), "
           "overflow events %llu and %llu",
           h.row_hammer().threshold, h.row_hammer().window, h.row_hammer().rfm, int(h.row_hammer().enable),
           (unsigned long long)log_.activates[0], (unsigned long long)log_.activates[1],
           (unsigned long long)log_.rfm_count(0), (unsigned long long)log_.rfm_count(1),
           (unsigned long long)h.rh().rfm_predicted(0), (unsigned long long)h.rh().rfm_predicted(1),
           (unsigned long long)h.rh().overflow_events(0), (unsigned long long)h.rh().overflow_events(1));
    h.note("row disturbance: largest count %llu against a bound of %llu there, largest share of the bound %.3f",
           (unsigned long long)dram.max_disturbance(), (unsigned long long)dram.max_disturbance_bound(),
           dram.max_disturbance_ratio());
    expect(h, dram.disturbance_violations() == 0, "%llu rows disturbed past the bound",
           (unsigned long long)dram.disturbance_violations());
  }

 protected:
  // Reads are checked, where a test enables it, against the bound with mitigations of the programmed
  // values, which holds while T and W meet the sizing rule
  void init_rh(Harness& h) {
    h.set_row_hammer(rh_);
    init(h);
    uint64_t bound = mitigation_latency_bound(h.timing(), h.row_hammer().rfm, false);
    latency_.set_bound(bound + uint64_t(h.dram().read_delay() + 3) / 4);
  }

  void mode(Harness& h, uint32_t page_mode, unsigned bypass_limit = 8, unsigned hold = reg::kPolicyHoldReset) {
    h.apb_write_ok(reg::kPolicy, reg::policy(page_mode, bypass_limit, hold));
  }

  // Drains the ports, then runs until 200 cycles pass with no ACT and no mitigation is owed. Writes
  // get their B from the queue, so they can still open rows after the ports are idle.
  void finish_hammer(Harness& h, const char* what) {
    settle(h, 200000, what);
    for (int tries = 0; tries < 50; tries++) {
      uint64_t acts = log_.act_list.size();
      cycles(h, 200);
      if (log_.act_list.size() == acts && h.rh().owed_count() == 0) break;
    }
    expect(h, h.wait_mitigations(4000), "%s: a mitigation is still owed 4000 cycles after the ports drained", what);
    cycles(h, 16);
  }

  // CNT_RFM and CNT_RH_OVERFLOW of a quiet channel against the DFI and the prediction
  void check_counters(Harness& h) {
    for (int pc = 0; pc < kNumPc; pc++) {
      uint32_t rfm = h.apb_read(reg::cnt_rfm(pc));
      uint32_t overflow = h.apb_read(reg::cnt_rh_overflow(pc));
      expect(h, rfm == uint32_t(log_.rfm_since_reset[pc]), "CNT_RFM[%d] reads %u, %llu RFMs on the DFI since reset",
             pc, rfm, (unsigned long long)log_.rfm_since_reset[pc]);
      expect(h, overflow == uint32_t(h.rh().overflow_events(pc)), "CNT_RH_OVERFLOW[%d] reads %u, predicted %llu", pc,
             overflow, (unsigned long long)h.rh().overflow_events(pc));
    }
  }

  // Every RFM must name a row of the set
  void expect_rows(Harness& h, const std::set<uint64_t>& rows, const char* what) {
    for (const auto& rfm : log_.rfms) {
      expect(h, rows.count(row_key(rfm.pc, rfm.bank, rfm.row)) > 0, "%s: RFM at cycle %llu names pc %d bank %d row %d",
             what, (unsigned long long)rfm.cycle, rfm.pc, rfm.bank, rfm.row);
    }
  }

  // Runs until a new window has started, so that a hammer phase has the whole window
  void next_window(Harness& h) {
    const RowHammerTracker& tracker = h.rh();
    uint64_t current = tracker.window_of_cycle(h.cycle());
    uint64_t end = tracker.window_end(current);
    if (h.cycle() <= end) cycles(h, end - h.cycle() + 1);
  }

  uint64_t window_left(Harness& h) const {
    const RowHammerTracker& tracker = h.rh();
    uint64_t end = tracker.window_end(tracker.window_of_cycle(h.cycle()));
    return end > h.cycle() ? end - h.cycle() : 0;
  }

  // Closed mode, so that every read opens its row
  void hammer(Harness& h, int pc, int bank, const std::vector<int>& rows, uint64_t reads, unsigned ports = kNumPorts) {
    for (unsigned p = 0; p < ports; p++) {
      uint64_t share = reads / ports + (p < reads % ports ? 1 : 0);
      std::vector<int> turned(rows.begin(), rows.end());
      std::rotate(turned.begin(), turned.begin() + (p * rows.size() / ports) % rows.size(), turned.end());
      traffic_.set_source(int(p), row_reads(port_seed(h.seed(), int(p)) + rows.size() * 7 + uint64_t(bank), pc, bank,
                                            turned, share));
    }
  }

  RowHammerConfig rh_;
  RowLog log_;
};

// SINGLE-SIDED HAMMERING
// Four ports read one row of PC0 bank b in closed mode, so each read is an ACT, over about two
// windows of 2 tREFI. Every RFM must name that row, and CNT_RFM must count each one in time.
class RhSingleSided : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 16;
    rh_.window = 2;
    init_rh(h);
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = 2 + int(draw.below(kNumRows - 4));
    hammer(h, 0, bank, {row}, 320);

    // CNT_RFM is read all through the hammer, so the harness checks when each RFM is counted
    uint64_t reads = 0;
    while (!traffic_.exhausted() || !h.all_masters_idle()) {
      cycles(h, 1);
      h.apb_read(reg::cnt_rfm(0));
      reads++;
    }
    finish_hammer(h, "single-sided");
    h.note("CNT_RFM[0] read %llu times during the hammer", (unsigned long long)reads);

    uint64_t acts = log_.act_count(0, bank, row);
    h.note("row %d of bank %d: %llu ACT, %llu RFM", row, bank, (unsigned long long)acts,
           (unsigned long long)log_.rfm_count(0));
    expect(h, acts >= 320, "only %llu ACTs to the hammered row", (unsigned long long)acts);
    expect(h, log_.rfm_count(0) >= acts / (2 * rh_.threshold), "%llu RFMs for %llu ACTs at T %u",
           (unsigned long long)log_.rfm_count(0), (unsigned long long)acts, rh_.threshold);
    expect(h, log_.rfm_count(0) == h.rh().rfm_predicted(0), "%llu RFMs on PC0, %llu predicted",
           (unsigned long long)log_.rfm_count(0), (unsigned long long)h.rh().rfm_predicted(0));
    expect_rows(h, {row_key(0, bank, row)}, "single-sided");
    check_counters(h);
  }
};
SBM_REGISTER_TEST("rh_single_sided", RhSingleSided);

// DOUBLE-SIDED HAMMERING AND ROWS TWO APART
// PC0 bank b takes rows r - 1 and r + 1 in turn, around the victim r. PC1 bank c takes rows s and
// s + 2 in turn, so that s + 1 sits between two aggressors and s - 1 and s + 3 are at distance 1
// and 2 of them. The DRAM model holds every row within the radius to its bound.
class RhDoubleSided : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 12;
    rh_.window = 3;
    init_rh(h);
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int other = int(draw.below(kNumBanks));
    int row = 2 + int(draw.below(kNumRows - 6));
    int apart = 2 + int(draw.below(kNumRows - 6));
    std::vector<int> sides = {row - 1, row + 1};
    std::vector<int> spaced = {apart, apart + 2};
    for (int p = 0; p < 2; p++) traffic_.set_source(p, row_reads(port_seed(h.seed(), p), 0, bank, sides, 160));
    for (int p = 2; p < 4; p++) traffic_.set_source(p, row_reads(port_seed(h.seed(), p), 1, other, spaced, 160));
    finish_hammer(h, "double-sided");

    for (int side : sides) {
      h.note("PC0 bank %d row %d: %llu ACT", bank, side, (unsigned long long)log_.act_count(0, bank, side));
    }
    for (int side : spaced) {
      h.note("PC1 bank %d row %d: %llu ACT", other, side, (unsigned long long)log_.act_count(1, other, side));
    }
    expect(h, log_.rfm_count(0) >= 4 && log_.rfm_count(1) >= 4, "RFMs: %llu on PC0, %llu on PC1, want at least 4 each",
           (unsigned long long)log_.rfm_count(0), (unsigned long long)log_.rfm_count(1));
    expect_rows(h, {row_key(0, bank, row - 1), row_key(0, bank, row + 1), row_key(1, other, apart),
                    row_key(1, other, apart + 2)}, "double-sided");
    check_counters(h);
  }
};
SBM_REGISTER_TEST("rh_double_sided", RhDoubleSided);

// MANY-SIDED HAMMERING
// 80 aggressors two rows apart in PC0 bank b, more than the 64 entries of its table, with eight of
// them taken three times as often. Inside the sizing rule (T 8, W 4 tREFI, at most 330 ACTs per
// window against 455 for an overflow) the spillover count grows but no overflow may be flagged.
// Outside it (T 4, W 10 tREFI, from about 200 ACTs on the spillover count can reach 3) the overflow
// flag, CNT_RH_OVERFLOW and irq must follow the prediction, and RH_STATUS clears by a write of 1. A
// short tRFM there keeps the RFMs before the overflow from pushing it past the window.
template <bool kOutside>
class RhManySided : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = kOutside ? 4 : 8;
    rh_.window = kOutside ? 10 : 4;
    rh_.rfm = kOutside ? 60 : rh_.rfm;
    rh_.overflow_irq = true;
    init_rh(h);
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int base = int(draw.below(kNumRows - 200));
    std::vector<int> rows;
    std::set<uint64_t> keys;
    for (int k = 0; k < 80; k++) {
      rows.push_back(base + 2 * k);
      keys.insert(row_key(0, bank, base + 2 * k));
    }
    std::vector<int> pass = rows;
    for (int k = 0; k < 8; k++) {
      pass.push_back(rows[size_t(10 * k)]);
      pass.push_back(rows[size_t(10 * k)]);
    }
    uint64_t reads = kOutside ? 360 : 480;
    hammer(h, 0, bank, pass, reads);

    unsigned most_spillover = 0;
    bool irq_seen = false;
    while (!traffic_.exhausted() || !h.all_masters_idle()) {
      cycles(h, 1);
      most_spillover = std::max(most_spillover, h.rh().spillover(0, bank));
      irq_seen |= h.irq();
    }
    finish_hammer(h, "many-sided");

    uint32_t status = h.apb_read(reg::kRhStatus);
    h.note("%zu aggressors: %llu ACT, %llu RFM, largest spillover count %u, overflow events %llu, RH_STATUS 0x%x, irq %s",
           rows.size(), (unsigned long long)log_.activates[0], (unsigned long long)log_.rfm_count(0), most_spillover,
           (unsigned long long)h.rh().overflow_events(0), status, irq_seen ? "seen" : "never seen");
    expect_rows(h, keys, "many-sided");
    check_counters(h);
    if (!kOutside) {
      expect(h, most_spillover >= 2, "largest spillover count %u, the table never overflowed", most_spillover);
      expect(h, h.rh().overflow_events(0) == 0 && status == 0 && !irq_seen,
             "inside the sizing rule: %llu overflow events, RH_STATUS 0x%x, irq %d",
             (unsigned long long)h.rh().overflow_events(0), status, int(irq_seen));
      expect(h, log_.rfm_count(0) > 0, "no RFM for the rows taken three times as often");
      return;
    }
    expect(h, h.rh().overflow_events(0) >= 1, "outside the sizing rule no overflow was predicted");
    expect(h, (status & reg::kRhStatusOverflow) == 1, "RH_STATUS reads 0x%x after the overflow, expected 0x1", status);
    expect(h, irq_seen && h.irq(), "irq %s with OVF_IRQ_EN set and the overflow flag up",
           irq_seen ? "fell again" : "never rose");
    expect(h, log_.rfm_count(0) >= 20, "only %llu RFMs after the overflow", (unsigned long long)log_.rfm_count(0));

    // Write 1 clears the flag and drops irq, OVF_IRQ_EN alone masks it
    h.apb_write_ok(reg::kRhStatus, 1);
    cycles(h, 2);
    status = h.apb_read(reg::kRhStatus);
    expect(h, status == 0 && !h.irq(), "after a write of 1: RH_STATUS 0x%x, irq %d", status, int(h.irq()));
    expect(h, h.apb_read(reg::cnt_rh_overflow(0)) == uint32_t(h.rh().overflow_events(0)),
           "CNT_RH_OVERFLOW[0] changed when the flag was cleared");
  }
  uint64_t budget() const override { return 300000; }
};
using RhManySidedInside = RhManySided<false>;
using RhManySidedOutside = RhManySided<true>;
SBM_REGISTER_TEST("rh_many_sided", RhManySidedInside);
SBM_REGISTER_TEST("rh_many_sided_overflow", RhManySidedOutside);

// AGGRESSORS IN RANDOM TRAFFIC
// Every port sends the random mix of the functional tests, and one access in four is a read of one
// of three aggressor rows of PC0 bank b or two of PC1 bank c, in adaptive mode. Rows of the mix can
// owe mitigations too, but every aggressor bank must get RFMs for its own rows.
class RhHiddenAggressors : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 16;
    rh_.window = 4;
    init_rh(h);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int other = int(draw.below(kNumBanks));
    std::vector<uint32_t> aggressors;
    std::vector<std::pair<int, int>> rows;
    for (int k = 0; k < 5; k++) {
      int pc = k < 3 ? 0 : 1;
      int row = int(draw.below(kNumRows));
      rows.push_back({pc, row});
      aggressors.push_back(page_address(pc, pc ? other : bank, row, 0));
    }
    MixShape shape;
    shape.count = 600;
    shape.max_len = 3;
    for (int p = 0; p < kNumPorts; p++) {
      auto random = mix(h.seed(), p, shape);
      auto pick = std::make_shared<Draw>(port_seed(h.seed(), p) + 5);
      traffic_.set_source(p, [=](Access& access) {
        if (!pick->one_in(4)) return random(access);
        uint32_t addr = column_address(aggressors[pick->below(aggressors.size())], int(pick->below(kNumCols)));
        access = read_access(uint8_t(pick->below(kIdCount)), addr);
        return true;
      });
    }
    finish_hammer(h, "hidden aggressors");

    uint64_t hits[kNumPc] = {};
    for (const auto& rfm : log_.rfms) {
      for (const auto& row : rows) {
        if (rfm.pc == row.first && rfm.bank == (row.first ? other : bank) && rfm.row == row.second) hits[rfm.pc]++;
      }
    }
    h.note("RFMs naming an aggressor: %llu on PC0, %llu on PC1, of %llu and %llu", (unsigned long long)hits[0],
           (unsigned long long)hits[1], (unsigned long long)log_.rfm_count(0), (unsigned long long)log_.rfm_count(1));
    expect(h, hits[0] > 0 && hits[1] > 0, "aggressors in random traffic got %llu and %llu RFMs",
           (unsigned long long)hits[0], (unsigned long long)hits[1]);
    check_counters(h);
  }
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("rh_hidden_aggressors", RhHiddenAggressors);

// HITS TO AN OPEN AGGRESSOR PAGE
// Four ports read random columns of one row in adaptive mode, then of another row in open mode.
// Refresh alone closes the page, so the row sees a handful of ACTs and thousands of columns. Only
// ACTs count, so at T 8 no RFM may appear.
class RhOpenPageHits : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 8;
    rh_.window = 8;
    init_rh(h);
    Draw draw(h.seed());
    uint32_t modes[2] = {reg::kModeAdaptive, reg::kModeOpen};
    for (uint32_t page_mode : modes) {
      mode(h, page_mode);
      int bank = int(draw.below(kNumBanks));
      int row = int(draw.below(kNumRows));
      traffic_.set_limits(16, 16);
      for (int p = 0; p < kNumPorts; p++) {
        traffic_.set_source(p, row_reads(port_seed(h.seed(), p) + page_mode, 0, bank, {row}, 600));
      }
      finish_hammer(h, "open page hits");
      uint64_t acts = log_.act_count(0, bank, row);
      uint64_t columns = log_.column_count(0, bank, row);
      h.note("mode %u, row %d of bank %d: %llu columns, %llu ACT", page_mode, row, bank,
             (unsigned long long)columns, (unsigned long long)acts);
      expect(h, columns >= 2400 && acts < rh_.threshold, "mode %u: %llu columns and %llu ACTs, the case is not met",
             page_mode, (unsigned long long)columns, (unsigned long long)acts);
    }
    expect(h, log_.rfms.empty(), "%zu RFMs for a row with fewer ACTs than T", log_.rfms.size());
    check_counters(h);
  }
};
SBM_REGISTER_TEST("rh_open_page_hits", RhOpenPageHits);

// TIMING AND REFRESH MEETING A MITIGATION
// tRRD_S and tRRD_L at 1 CK, T 2, two rows in each of the 16 banks of both pseudo-channels, so
// mitigations are owed on most banks while their per-bank refreshes fall due. A REFPB and an RFM of
// one bank then come close, and the DRAM model checks tRFM, tRFCpb and every activate rule. With
// kUrgent, POSTPONE_LIMIT 1 and a short tREFI make every due refresh urgent at once. tRFM is then
// 80 CK, so that tRFM + tFAW + 16 CK fits in the per-bank interval of 128 CK, where the debt bound
// is specified.
template <bool kUrgent>
class RhRefreshMeeting : public RowHammerTest {
  void run(Harness& h) override {
    timing_.rrd_s = 1;
    timing_.rrd_l = 1;
    if (kUrgent) {
      refresh_.postpone_limit = 1;
      refresh_.pullin_limit = 0;
      timing_.refi = 2048;
      rh_.rfm = 80;
    }
    rh_.threshold = 2;
    rh_.window = kUrgent ? 8 : 3;
    init_rh(h);
    mode(h, reg::kModeClosed);
    for (int p = 0; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p));
      int pc = p % kNumPc;
      int first = int(d->below(kNumRows / 2)) * 2;
      auto left = std::make_shared<int>(500);
      traffic_.set_source(p, [=](Access& access) {
        if ((*left)-- <= 0) return false;
        int bank = int(d->below(kNumBanks));
        int row = first + 4 * int(d->below(2)) + bank;
        access = read_access(uint8_t(d->below(kIdCount)), page_address(pc, bank, row, int(d->below(kNumCols))));
        return true;
      });
    }
    finish_hammer(h, "refresh meeting");

    // REFPB and RFM of one bank with no ACT between them
    uint64_t met = 0;
    std::map<uint64_t, int> last;   // bank key -> 1 RFM, 2 REFPB, 0 ACT
    std::vector<RowLog::Entry> all;
    for (const auto& e : log_.act_list) all.push_back({e.cycle * 4, e.pc, e.bank, 0});
    for (const auto& e : log_.rfms) all.push_back({e.cycle * 4 + 1, e.pc, e.bank, 1});
    for (const auto& e : log_.refreshes) all.push_back({e.cycle * 4 + 2, e.pc, e.bank, 2});
    std::sort(all.begin(), all.end(), [](const RowLog::Entry& a, const RowLog::Entry& b) { return a.cycle < b.cycle; });
    for (const auto& e : all) {
      uint64_t bank = row_key(e.pc, e.bank, 0);
      if (e.row && last[bank] && last[bank] != e.row) met++;
      last[bank] = e.row;
    }
    h.note("%llu RFMs, %zu REFPBs, %llu times an RFM and a REFPB of one bank followed each other",
           (unsigned long long)log_.rfms.size(), log_.refreshes.size(), (unsigned long long)met);
    expect(h, log_.rfms.size() >= 200, "only %zu RFMs", log_.rfms.size());
    expect(h, met >= 5, "an RFM and a REFPB of one bank met only %llu times", (unsigned long long)met);
    expect(h, h.dram().max_refresh_debt() <= int64_t(refresh_.postpone_limit), "refresh debt reached %lld",
           (long long)h.dram().max_refresh_debt());
    check_counters(h);
  }
  uint64_t budget() const override { return 300000; }
};
using RhTimingMinimum = RhRefreshMeeting<false>;
using RhRefreshUrgent = RhRefreshMeeting<true>;
SBM_REGISTER_TEST("rh_rrd_minimum_refresh", RhTimingMinimum);
SBM_REGISTER_TEST("rh_refresh_urgent", RhRefreshUrgent);

// ALL-BANK REFRESH MODE
// The random rows of the refresh meeting on both pseudo-channels, with T 2 and REFRESH.ALL_BANK set.
// RFM stays per bank, both pseudo-channels still refresh in the same cycle (the DRAM model checks
// it), and the debt stays within its limit while mitigations are owed around every REFAB.
class RhAllBank : public RowHammerTest {
  void run(Harness& h) override {
    refresh_.all_bank = true;
    timing_.refi = 2048;
    rh_.threshold = 2;
    rh_.window = 3;
    init_rh(h);
    mode(h, reg::kModeClosed);
    for (int p = 0; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p));
      int pc = p % kNumPc;
      int first = int(d->below(kNumRows / 2)) * 2;
      auto left = std::make_shared<int>(500);
      traffic_.set_source(p, [=](Access& access) {
        if ((*left)-- <= 0) return false;
        int bank = int(d->below(kNumBanks));
        int row = first + 4 * int(d->below(2)) + bank;
        access = read_access(uint8_t(d->below(kIdCount)), page_address(pc, bank, row, int(d->below(kNumCols))));
        return true;
      });
    }
    finish_hammer(h, "all-bank refresh");
    h.note("all-bank mode: %llu and %llu RFMs, %llu and %llu REFABs", (unsigned long long)log_.rfm_count(0),
           (unsigned long long)log_.rfm_count(1), (unsigned long long)log_.refabs[0],
           (unsigned long long)log_.refabs[1]);
    for (int pc = 0; pc < kNumPc; pc++) {
      expect(h, log_.rfm_count(pc) >= 100, "PC%d: only %llu RFMs", pc, (unsigned long long)log_.rfm_count(pc));
      expect(h, log_.refabs[pc] >= 4, "PC%d: only %llu REFABs", pc, (unsigned long long)log_.refabs[pc]);
    }
    expect(h, log_.refreshes.empty(), "%zu REFPBs in all-bank mode", log_.refreshes.size());
    expect(h, h.dram().max_refresh_debt() <= int64_t(refresh_.postpone_limit), "refresh debt reached %lld",
           (long long)h.dram().max_refresh_debt());
    check_counters(h);
  }
};
SBM_REGISTER_TEST("rh_all_bank", RhAllBank);

// MITIGATION ON A PAGE KEPT OPEN
// Row r of PC0 bank b is taken to T - 1 ACTs in closed mode early in a window. Then, in adaptive
// mode with the longest hold, three ports send 60 reads each to random columns of r, so queued hits
// and pending beats would keep the page open for about 180 cycles. The next ACT of r owes a
// mitigation, which must close the page, with the RFM soon after that ACT.
//
// With kLimited the hammered row is q = r + 2 instead, and BYPASS_LIMIT is 1. Once the hits of r
// flow, port 3 reads q, a hit passes it and the bank becomes bypass-limited, which CNT_DISABLE
// shows. The ACT of q that follows owes the mitigation while the bank is still limited, so the
// close may take the page before the column of that read, which then needs another ACT.
template <bool kLimited>
class RhOpenPageMitigation : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 6;
    rh_.window = 4;
    init_rh(h);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int closes = 0;
    int limited = 0;
    if (kLimited) {
      h.add_listener(&bypass_);
      bypass_.attach(h, dfi_);
      bypass_.watch_port(3);
      bypass_.set_limit(1);
    }
    for (int round = 0; round < kRounds; round++) {
      if (window_left(h) < 2500) next_window(h);
      int open = 4 + int(draw.below(kNumRows - 8));
      int row = kLimited ? open + 2 : open;
      mode(h, reg::kModeClosed);
      hammer(h, 0, bank, {row}, rh_.threshold - 1, 3);
      settle(h, 20000, "hammer to T - 1");
      size_t before = h.rh().mitigations().size();

      mode(h, reg::kModeAdaptive, kLimited ? 1 : 8, 63);
      uint32_t disabled = h.apb_read(reg::kCntDisable);
      for (int p = 0; p < kNumPorts; p++) {
        auto d = std::make_shared<Draw>(port_seed(h.seed(), p) + uint64_t(round) * 31);
        auto left = std::make_shared<int>(p == 3 ? (kLimited ? 1 : 0) : 60);
        int target = p == 3 ? row : open;
        if (p == 3 && kLimited) cycles(h, 30);
        traffic_.set_source(p, [=](Access& access) {
          if ((*left)-- <= 0) return false;
          access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, target, int(d->below(kNumCols))));
          return true;
        });
      }
      settle(h, 40000, "stream to the hammered row");
      limited += h.apb_read(reg::kCntDisable) != disabled;
      h.wait_mitigations(4000);

      const auto& list = h.rh().mitigations();
      bool found = false;
      for (size_t k = before; k < list.size(); k++) {
        const Mitigation& m = list[k];
        if (m.pc != 0 || m.bank != bank || m.row != row) continue;
        found = true;
        uint64_t wait = m.sent ? m.rfm_cycle - m.act_cycle : ~uint64_t(0);
        expect(h, m.sent && wait <= kCloseBound, "round %d: RFM of row %d %llu cycles after its ACT, bound %llu",
               round, row, (unsigned long long)wait, (unsigned long long)kCloseBound);
        if (m.sent && wait <= kCloseBound) closes++;
        break;
      }
      expect(h, found, "round %d: no mitigation of row %d predicted after %u ACTs", round, row, rh_.threshold);
    }
    h.note("%d of %d pages kept open by a stream closed for their mitigation", closes, kRounds);
    if (kLimited) {
      h.note("port 3 reads checked for bypasses: %llu, most %u", (unsigned long long)bypass_.checked(), bypass_.worst());
      expect(h, bypass_.checked() == uint64_t(kRounds), "%llu of %d port 3 reads matched to their RD",
             (unsigned long long)bypass_.checked(), kRounds);
      expect(h, limited >= kRounds / 2, "CNT_DISABLE shows the bank bypass-limited in only %d of %d rounds", limited,
             kRounds);
    }
    check_counters(h);
  }

  // The RFM follows its ACT by tRC (17 cycles) when the page closes at once. An urgent refresh of
  // the bank may go first and add tRFCpb (58 cycles), and 90 cycles still stays far below the time
  // that the stream would keep the page open.
  static constexpr uint64_t kCloseBound = 90;
  static constexpr int kRounds = 8;
  BypassChecker bypass_;
  uint64_t budget() const override { return 300000; }
};
using RhHeldPage = RhOpenPageMitigation<false>;
using RhBypassLimited = RhOpenPageMitigation<true>;
SBM_REGISTER_TEST("rh_held_page", RhHeldPage);
SBM_REGISTER_TEST("rh_bypass_limited", RhBypassLimited);

// POWER STATES WITH A MITIGATION OWED
// A row is taken to T - 1 ACTs, then one more read of it goes in and, right after its AR,
// self-refresh is requested (kSelfRefresh) or power-down enabled with an idle count of 4. SRE or
// PDE must follow the RFM that the last ACT owes, SRE within the bound with the protection on.
template <bool kSelfRefresh>
class RhPowerOwed : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 8;
    rh_.window = 4;
    init_rh(h);
    mode(h, reg::kModeClosed);
    h.apb_write_ok(reg::kPower, reg::power(false, 4));
    Draw draw(h.seed());
    int owed = 0;
    for (int round = 0; round < kRounds; round++) {
      if (window_left(h) < 1500) next_window(h);
      int bank = int(draw.below(kNumBanks));
      int row = 4 + int(draw.below(kNumRows - 8));
      hammer(h, 0, bank, {row}, rh_.threshold - 1, 1);
      settle(h, 20000, "hammer to T - 1");

      size_t before = h.rh().mitigations().size();
      size_t entries = kSelfRefresh ? log_.sre.size() : log_.pde.size();
      uint64_t accepted = h.axi(0).ar_count();
      h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, bank, row, int(draw.below(kNumCols))), 1);
      for (int i = 0; i < 100 && h.axi(0).ar_count() == accepted; i++) cycles(h, 1);
      if (kSelfRefresh) {
        h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      } else {
        h.apb_write_ok(reg::kPower, reg::power(true, 4));
      }
      uint64_t requested = h.cycle() - 1;
      for (uint64_t i = 0; i < kSelfRefreshMitigationBound && (kSelfRefresh ? log_.sre.size() : log_.pde.size()) == entries; i++) {
        cycles(h, 1);
      }
      bool entered = (kSelfRefresh ? log_.sre.size() : log_.pde.size()) > entries;
      expect(h, entered, "round %d: no %s", round, kSelfRefresh ? "SRE" : "PDE");
      uint64_t entry = entered ? (kSelfRefresh ? log_.sre.back() : log_.pde.back()) : h.cycle();
      if (kSelfRefresh) h.note("round %d: SRE %llu cycles after SR_REQ", round, (unsigned long long)(entry - requested));
      const auto& list = h.rh().mitigations();
      for (size_t k = before; k < list.size(); k++) {
        owed++;
        expect(h, list[k].sent && list[k].rfm_cycle < entry, "round %d: %s at cycle %llu before the RFM of row %d",
               round, kSelfRefresh ? "SRE" : "PDE", (unsigned long long)entry, list[k].row);
      }
      cycles(h, 40);
      if (kSelfRefresh) {
        h.apb_write_ok(reg::kCtrl, 0);
        cycles(h, 400);
      } else {
        h.apb_write_ok(reg::kPower, reg::power(false, 4));
        h.axi(1).read_incr(0, page_address(1, 0, round, 0), 1);
        settle(h, 2000, "power-down exit");
      }
    }
    h.note("%d of %d rounds owed a mitigation when %s was requested", owed, kRounds,
           kSelfRefresh ? "self-refresh" : "power-down");
    expect(h, owed >= kRounds / 2, "only %d rounds owed a mitigation at the request", owed);
  }
  static constexpr int kRounds = 8;
  uint64_t budget() const override { return 200000; }
};
using RhSelfRefreshOwed = RhPowerOwed<true>;
using RhPowerDownOwed = RhPowerOwed<false>;
SBM_REGISTER_TEST("rh_self_refresh_owed", RhSelfRefreshOwed);
SBM_REGISTER_TEST("rh_power_down_owed", RhPowerDownOwed);

// MITIGATIONS AHEAD OF A READ
// Early in a window port 0 takes 20 rows of PC0 bank 0 to T - 1 ACTs each, all of them tracked. It
// then queues one read of each and, behind them, a read X of another row of bank 0. Each of those 20
// ACTs owes a mitigation, so X waits for 20 closes and RFMs. T 10 and W 6 tREFI meet the sizing rule,
// and every read of the run is checked against the bound for them.
class RhMitigationsAhead : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 10;
    rh_.window = 6;
    init_rh(h);
    latency_.set_enabled(true);
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    int base = 2 + int(draw.below(kNumRows - 200));
    std::vector<int> rows;
    for (int k = 0; k < kRows; k++) rows.push_back(base + 5 * k);
    traffic_.set_source(0, row_reads(port_seed(h.seed(), 0), 0, 0, rows, rows.size() * (rh_.threshold - 1)));
    settle(h, 40000, "rows to T - 1");
    cycles(h, 20);

    const RowHammerTracker& tracker = h.rh();
    for (int row : rows) {
      expect(h, log_.act_count(0, 0, row) == rh_.threshold - 1 && tracker.estimate(0, 0, row) == rh_.threshold - 1,
             "row %d: %llu ACTs, estimate %u, want T - 1", row, (unsigned long long)log_.act_count(0, 0, row),
             tracker.estimate(0, 0, row));
    }
    expect(h, tracker.window_of_cycle(h.cycle()) == 1 && window_left(h) > 2500 && log_.rfms.empty(),
           "the case is not met: window %llu with %llu cycles left, %zu RFMs so far",
           (unsigned long long)tracker.window_of_cycle(h.cycle()), (unsigned long long)window_left(h), log_.rfms.size());

    int x = base + 5 * kRows + 3;
    for (int row : rows) h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, 0, row, int(draw.below(kNumCols))), 1);
    h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, 0, x, int(draw.below(kNumCols))), 1);
    finish_hammer(h, "reads behind owed mitigations");

    uint64_t x_act = 0;
    for (const auto& act : log_.act_list) {
      if (act.pc == 0 && act.bank == 0 && act.row == x) x_act = act.cycle;
    }
    uint64_t ahead = 0;
    for (const auto& rfm : log_.rfms) ahead += rfm.pc == 0 && rfm.bank == 0 && rfm.cycle < x_act;
    h.note("read X waited for %llu RFMs of its bank, its latency %llu cycles, worst read %llu cycles against a bound "
           "of %llu", (unsigned long long)ahead, (unsigned long long)latency_.last(),
           (unsigned long long)latency_.worst(), (unsigned long long)mitigation_latency_bound(h.timing(), h.row_hammer().rfm, false));
    expect(h, x_act != 0 && ahead == uint64_t(kRows), "read X opened its row after %llu of %d RFMs",
           (unsigned long long)ahead, kRows);
    expect(h, latency_.beats() == rows.size() * rh_.threshold + 1, "%llu read beats checked against the bound",
           (unsigned long long)latency_.beats());
    check_counters(h);
  }
  static constexpr int kRows = 20;
};
SBM_REGISTER_TEST("rh_mitigations_ahead", RhMitigationsAhead);

// WINDOW END IN MID-HAMMER
// One row in each of eight banks of both pseudo-channels is hammered over about four windows of 1 tREFI,
// so ACTs are chosen in the last cycles of windows, where they count in the next one. Mitigations
// still owed at a window end must survive it.
class RhWindowEnd : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 8;
    rh_.window = 1;
    init_rh(h);
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    for (int p = 0; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p));
      int pc = p % kNumPc;
      int row = int(draw.below(kNumRows));
      auto left = std::make_shared<int>(1000);
      traffic_.set_source(p, [=](Access& access) {
        if ((*left)-- <= 0) return false;
        int bank = (p / kNumPc) * 4 + int(d->below(4));
        access = read_access(uint8_t(d->below(kIdCount)), page_address(pc, bank, row, int(d->below(kNumCols))));
        return true;
      });
    }
    finish_hammer(h, "window end");

    // ACTs chosen in the last three cycles of a window, which count in the next one
    const RowHammerTracker& tracker = h.rh();
    uint64_t late = 0, owed_over = 0, windows = 0;
    uint64_t delay = uint64_t(tracker.command_delay());
    for (const auto& act : log_.act_list) {
      if (act.cycle < delay) continue;
      uint64_t search = act.cycle - delay;
      uint64_t counted = tracker.window_of_search(search);
      if (counted >= 2 && search <= tracker.window_end(counted - 1)) late++;
    }
    for (const Mitigation& m : tracker.mitigations()) {
      if (m.sent && tracker.window_of_search(m.act_cycle - delay) != tracker.window_of_search(m.rfm_cycle - delay)) {
        owed_over++;
      }
    }
    windows = tracker.window_of_cycle(h.cycle());
    h.note("%llu windows, %llu ACTs chosen in the last three cycles of a window, %llu mitigations sent in the window "
           "after their ACT", (unsigned long long)windows, (unsigned long long)late, (unsigned long long)owed_over);
    expect(h, windows >= 3, "the hammer crossed only %llu windows", (unsigned long long)windows);
    expect(h, late >= 2, "only %llu ACTs chosen in the last three cycles of a window", (unsigned long long)late);
    expect(h, log_.rfms.size() >= 20, "only %zu RFMs", log_.rfms.size());
    check_counters(h);
  }
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("rh_window_end", RhWindowEnd);

// RESET IN MID-HAMMER
// Two rows are hammered when reset comes, three times, twice with a mitigation owed. In the first
// cycle after each reset every port raises a read and a write and STATUS is read. The AXI requests
// wait for the new initialization, and after it the tables, the spillover counts, the owed
// mitigations and the counters start from zero, which the prediction of the harness assumes.
class RhResetMidHammer : public RowHammerTest {
  void run(Harness& h) override {
    rh_.threshold = 6;
    rh_.window = 4;
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    std::vector<int> rows = {int(draw.below(kNumRows)), int(draw.below(kNumRows))};
    for (int round = 0; round < 4; round++) {
      init_rh(h);
      mode(h, reg::kModeClosed);
      for (int p = 0; p < 2; p++) traffic_.set_source(p, row_reads(port_seed(h.seed(), p) + uint64_t(round), 0, bank, rows, 0));
      for (int p = 2; p < kNumPorts; p++) {
        traffic_.set_source(p, row_reads(port_seed(h.seed(), p) + uint64_t(round), 1, bank, rows, 0));
      }
      if (round == 3) {
        cycles(h, 1500);
        break;
      }
      // The first two resets wait for a mitigation to be owed, the last one lands anywhere
      uint64_t until = h.cycle() + 300 + draw.below(1500);
      while (h.cycle() < until || (round < 2 && h.rh().owed_count() == 0 && h.cycle() < until + 2000)) cycles(h, 1);
      bool owed_at_reset = h.rh().owed_count() > 0;
      if (round < 2) expect(h, owed_at_reset, "round %d: no mitigation owed within 2000 cycles", round);
      uint64_t before = log_.rfms.size();

      h.reset(int(draw.below(12)) + 1);
      uint64_t released = h.cycle();
      traffic_.clear_sources();
      uint64_t handshakes = accepted(h);
      for (int p = 0; p < kNumPorts; p++) {
        h.axi(p).read_incr(uint8_t(p), page_address(p % kNumPc, bank, rows[0], p), 1);
        h.axi(p).write_block(uint8_t(p + 8), page_address(p % kNumPc, bank, rows[1], p), draw.block());
      }
      uint32_t status = 0xffffffffu;
      bool error = h.apb_read(reg::kStatus, status);
      expect(h, h.cycle() == released + 2 && !error && status == 0,
             "round %d: STATUS read in the first cycle after reset: 0x%x, PSLVERR %d, %llu cycles", round, status,
             int(error), (unsigned long long)(h.cycle() - released));
      cycles(h, 100);
      expect(h, accepted(h) == handshakes, "round %d: AXI handshakes accepted before initialization", round);
      h.note("round %d: reset with %s owed after %llu RFMs", round, owed_at_reset ? "a mitigation" : "nothing",
             (unsigned long long)before);
      for (int pc = 0; pc < kNumPc; pc++) {
        expect(h, h.apb_read(reg::cnt_rfm(pc)) == 0, "round %d: CNT_RFM[%d] not cleared by reset", round, pc);
      }
    }
    traffic_.stop();
    finish_hammer(h, "after the last reset");
    expect(h, log_.rfm_since_reset[0] > 0 && log_.rfm_since_reset[1] > 0,
           "no RFM after the last reset: %llu and %llu", (unsigned long long)log_.rfm_since_reset[0],
           (unsigned long long)log_.rfm_since_reset[1]);
    check_counters(h);
  }

  uint64_t accepted(Harness& h) {
    uint64_t count = 0;
    for (int p = 0; p < kNumPorts; p++) count += h.axi(p).aw_count() + h.axi(p).w_count() + h.axi(p).ar_count();
    return count;
  }
  uint64_t budget() const override { return 300000; }
};
SBM_REGISTER_TEST("rh_reset_mid_hammer", RhResetMidHammer);

// REGISTERS
// Reset values, refused values before initialization, and the lock after INIT_START: a write that
// would change RH_CTRL.EN, or any write of RH_THRESHOLD, RH_WINDOW or tRFM, gets PSLVERR and leaves
// the value. OVF_IRQ_EN and RH_STATUS stay writable. A short hammer then shows that the values
// accepted before the lock are the ones in force.
class RhRegisters : public RowHammerTest {
  void run(Harness& h) override {
    struct Reset {
      uint32_t addr, value;
    };
    for (Reset r : {Reset{reg::kRhCtrl, 1}, Reset{reg::kRhThreshold, 10500}, Reset{reg::kRhWindow, 8192},
                    Reset{reg::kTimingRfm, 230}, Reset{reg::kRhStatus, 0}, Reset{reg::cnt_rfm(0), 0},
                    Reset{reg::cnt_rfm(1), 0}, Reset{reg::cnt_rh_overflow(0), 0}, Reset{reg::cnt_rh_overflow(1), 0}}) {
      uint32_t value = h.apb_read(r.addr);
      expect(h, value == r.value, "0x%03x reads 0x%x after reset, expected 0x%x", r.addr, value, r.value);
    }

    // Refused and accepted values before initialization
    refused(h, reg::kRhThreshold, {0, 1, 16384, 0xffffffffu});
    accepted(h, reg::kRhThreshold, {2, 16383, 5});
    refused(h, reg::kRhWindow, {0, 65536, 0x80000000u});
    accepted(h, reg::kRhWindow, {1, 65535, 3});
    accepted(h, reg::kTimingRfm, {1023, 90});
    accepted(h, reg::kRhCtrl, {0, reg::rh_ctrl(true, true), reg::rh_ctrl(true, false)});
    for (uint32_t addr : {0x2a0u, 0x2a4u, 0x3fcu}) {
      uint32_t data = 1;
      expect(h, h.apb_read(addr, data) && data == 0, "read of unmapped 0x%03x: no PSLVERR or 0x%x", addr, data);
      expect(h, h.apb_write(addr, 1), "write of unmapped 0x%03x accepted", addr);
    }
    for (int pc = 0; pc < kNumPc; pc++) {
      expect(h, h.apb_write(reg::cnt_rfm(pc), 5) && h.apb_write(reg::cnt_rh_overflow(pc), 5),
             "write of a PC%d row-hammer counter accepted", pc);
    }

    rh_.threshold = 5;
    rh_.window = 3;
    rh_.rfm = 90;
    h.set_row_hammer(rh_);
    h.start_init();

    // Locked from INIT_STARTED on, before INIT_DONE too
    refused(h, reg::kRhThreshold, {3, 5, 100});
    refused(h, reg::kRhWindow, {1, 3, 8192});
    refused(h, reg::kTimingRfm, {40, 90});
    refused(h, reg::kRhCtrl, {0, reg::rh_ctrl(false, true)});
    if (!h.wait_init_done()) throw TestAbort{"initialization did not complete"};
    refused(h, reg::kRhThreshold, {2});
    refused(h, reg::kRhCtrl, {0});
    accepted(h, reg::kRhCtrl, {reg::rh_ctrl(true, true), reg::rh_ctrl(true, false)});
    accepted(h, reg::kRhStatus, {0, 1, 3});

    // The accepted set is in force: T 5 gives RFMs, with tRFM 90 checked by the DRAM model
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    hammer(h, 1, bank, {row}, 40);
    finish_hammer(h, "hammer after the lock");
    expect(h, log_.rfm_count(1) >= 4, "%llu RFMs for 40 ACTs at T 5", (unsigned long long)log_.rfm_count(1));
    check_counters(h);
  }

  void refused(Harness& h, uint32_t addr, std::initializer_list<uint32_t> values) {
    uint32_t held = h.apb_read(addr);
    for (uint32_t value : values) {
      bool slverr = h.apb_write(addr, value);
      uint32_t now = h.apb_read(addr);
      expect(h, slverr && now == held, "write of 0x%x to 0x%03x: PSLVERR %d, reads 0x%x, held 0x%x", value, addr,
             int(slverr), now, held);
    }
  }

  void accepted(Harness& h, uint32_t addr, std::initializer_list<uint32_t> values) {
    for (uint32_t value : values) {
      bool slverr = h.apb_write(addr, value);
      uint32_t now = h.apb_read(addr);
      uint32_t want = addr == reg::kRhStatus ? 0 : value;
      expect(h, !slverr && now == want, "write of 0x%x to 0x%03x: PSLVERR %d, reads 0x%x", value, addr, int(slverr), now);
    }
  }
};
SBM_REGISTER_TEST("rh_registers", RhRegisters);

// PROTECTION OFF
// With RH_CTRL.EN clear before initialization, single-sided hammering at T 4 and 80 aggressors that
// would overflow the table give no RFM, no overflow and no irq, and every counter stays zero.
class RhDisabled : public RowHammerTest {
  void run(Harness& h) override {
    rh_.enable = false;
    rh_.threshold = 4;
    rh_.window = 6;
    rh_.overflow_irq = true;
    init_rh(h);
    mode(h, reg::kModeClosed);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    hammer(h, 0, bank, {row}, 200);
    settle(h, 40000, "single-sided");
    std::vector<int> rows;
    int base = int(draw.below(kNumRows - 200));
    for (int k = 0; k < 80; k++) rows.push_back(base + 2 * k);
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, row_reads(port_seed(h.seed(), p) + 3, 1, bank, rows, 80));
    bool irq_seen = false;
    while (!traffic_.exhausted() || !h.all_masters_idle()) {
      cycles(h, 1);
      irq_seen |= h.irq();
    }
    cycles(h, 100);
    h.note("protection off: %llu and %llu ACTs, %zu RFMs", (unsigned long long)log_.activates[0],
           (unsigned long long)log_.activates[1], log_.rfms.size());
    expect(h, log_.act_count(0, bank, row) >= 200 && log_.activates[1] >= 320, "hammer incomplete: %llu and %llu ACTs",
           (unsigned long long)log_.act_count(0, bank, row), (unsigned long long)log_.activates[1]);
    expect(h, log_.rfms.empty() && !irq_seen, "%zu RFMs, irq %d with RH_CTRL.EN clear", log_.rfms.size(), int(irq_seen));
    for (int pc = 0; pc < kNumPc; pc++) {
      expect(h, h.apb_read(reg::cnt_rfm(pc)) == 0 && h.apb_read(reg::cnt_rh_overflow(pc)) == 0,
             "PC%d row-hammer counters not zero with RH_CTRL.EN clear", pc);
    }
    expect(h, h.apb_read(reg::kRhStatus) == 0, "RH_STATUS not zero with RH_CTRL.EN clear");
  }
};
SBM_REGISTER_TEST("rh_disabled", RhDisabled);

}  // namespace
}  // namespace sbm
