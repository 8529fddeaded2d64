#include <algorithm>
#include <set>

#include "traffic.h"

namespace sbm {
namespace {

// Single beats at random columns of one page
Source page_traffic(uint64_t seed, int pc, int bank, int row, double write, unsigned gap = 0) {
  auto draw = std::make_shared<Draw>(seed);
  return [=](Access& access) {
    uint32_t addr = page_address(pc, bank, row, int(draw->below(kNumCols)));
    uint8_t id = uint8_t(draw->below(kIdCount));
    bool is_write = write > 0 && double(draw->below(1000)) < write * 1000;
    access = is_write ? write_access(*draw, id, addr) : read_access(id, addr);
    access.gap = gap;
    return true;
  };
}

Source limited(Source source, uint64_t count) {
  auto left = std::make_shared<uint64_t>(count);
  return [=](Access& access) { return *left > 0 && (--*left, source(access)); };
}

// Counts row commands per bank and the cycle of the last power command
class CommandLog : public Listener {
 public:
  void on_reset(uint64_t) override { clear(); }
  void on_dram_cmd(const DramCommand& command) override {
    if (command.pc < 0) {
      if (command.op == DramOp::kSre) sre_cycle = command.cycle;
      if (command.op == DramOp::kSrx) srx_cycle = command.cycle;
      if (command.op == DramOp::kPde) pde++;
      if (command.op == DramOp::kPdx) pdx++;
      return;
    }
    if (command.op == DramOp::kAct) act[command.pc][command.bank]++;
    if (command.op == DramOp::kRefPb) refpb[command.pc][command.bank]++;
    if (command.op == DramOp::kRefAb) {
      refab[command.pc]++;
      refab_cycles[command.pc].push_back(command.cycle);
    }
  }
  void clear() {
    *this = CommandLog();
  }
  uint64_t act[kNumPc][kNumBanks] = {};
  uint64_t refpb[kNumPc][kNumBanks] = {};
  uint64_t refab[kNumPc] = {};
  std::vector<uint64_t> refab_cycles[kNumPc];
  uint64_t pde = 0, pdx = 0;
  uint64_t sre_cycle = 0, srx_cycle = 0;
};

class PolicyTest : public CheckedTest {
 protected:
  void start(Harness& h) override {
    h.add_listener(&log_);
    CheckedTest::start(h);
  }
  CommandLog log_;
};

// REFRESH MID-RUN
// All four ports keep hitting one page of PC0, with some writes, so the bank always has queued hits
// and its refresh must turn urgent, close the page and clear the hits. make test runs 8,000 cycles
// of hits, about five refresh rounds, and the _long test of make regress runs 24,000.
template <uint64_t kCycles>
class RefreshMidRun : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    traffic_.set_limits(16, 16);
    for (int p = 0; p < kNumPorts; p++) {
      traffic_.set_source(p, page_traffic(h.seed() * 8 + uint64_t(p), 0, bank, row, p == 3 ? 0.3 : 0.0));
    }
    cycles(h, kCycles);
    traffic_.stop();
    uint64_t rounds = kCycles * 4 / h.timing().refi;
    expect(h, log_.refpb[0][bank] + 1 >= rounds,
           "PC0 bank %d refreshed %llu times in %llu refresh rounds under continuous hits", bank,
           (unsigned long long)log_.refpb[0][bank], (unsigned long long)rounds);
    h.note("PC0 bank %d: %llu REFPB, %llu ACT", bank, (unsigned long long)log_.refpb[0][bank],
           (unsigned long long)log_.act[0][bank]);
  }
  uint64_t budget() const override { return 400000; }
};
using RefreshMidRunShort = RefreshMidRun<8000>;
using RefreshMidRunLong = RefreshMidRun<24000>;
SBM_REGISTER_TEST("refresh_mid_run", RefreshMidRunShort);
SBM_REGISTER_TEST("refresh_mid_run_long", RefreshMidRunLong);

// ALL-BANK REFRESH
// Streaming reads and a random mix in all-bank mode. The pseudo-channels must refresh in the same
// cycle, and the bus use of the window is reported.
class RefreshAllBank : public PolicyTest {
  void run(Harness& h) override {
    refresh_.all_bank = true;
    read_delay_ = 0;
    init(h);
    latency_.set_enabled(false);
    for (int p = 0; p < 2; p++) traffic_.set_source(p, streaming_reads(h.seed(), p));
    MixShape shape;
    for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
    cycles(h, 2000);
    dfi_.restart();
    cycles(h, 20000);
    double busy = double(dfi_.busy_phases()) / (2.0 * 4 * 20000);
    traffic_.stop();
    h.note("all-bank mode: %.1f%% of DFI data phases busy, REFAB PC0 %llu PC1 %llu", 100 * busy,
           (unsigned long long)log_.refab[0], (unsigned long long)log_.refab[1]);
    expect(h, log_.refab[0] > 0 && log_.refab_cycles[0] == log_.refab_cycles[1],
           "REFAB of the two pseudo-channels not in the same cycles (%zu and %zu commands)",
           log_.refab_cycles[0].size(), log_.refab_cycles[1].size());
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("refresh_all_bank", RefreshAllBank);

// DIRECTION SWITCH ON ONE PAGE
// 56 writes and 64 reads to one page arrive together, enough for a watermark write batch in the
// middle of the reads. Both queues hold hits at every switch, so the page must stay open.
class SwitchSplitPage : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    for (int round = 0; round < 10; round++) {
      int pc = int(draw.below(kNumPc));
      int bank = int(draw.below(kNumBanks));
      int row = int(draw.below(kNumRows));
      log_.clear();
      for (int p = 0; p < kNumPorts; p++) {
        bool writer = p < 2;
        traffic_.set_source(p, limited(page_traffic(h.seed() * 64 + uint64_t(round * 4 + p), pc, bank, row,
                                                    writer ? 1.0 : 0.0),
                                       writer ? 28 : 32));
      }
      settle(h, 20000, "round");
      expect(h, log_.act[pc][bank] <= 1 + log_.refpb[pc][bank],
             "round %d: PC%d bank %d opened %llu times for one page (%llu refreshes)", round, pc, bank,
             (unsigned long long)log_.act[pc][bank], (unsigned long long)log_.refpb[pc][bank]);
      cycles(h, 50);
    }
  }
};
SBM_REGISTER_TEST("switch_split_page", SwitchSplitPage);

// BYPASS WITH THE OLDEST ENTRY IN ANOTHER BANK
// Ports 0 and 1 hit page X of bank b, port 2 hits page Z1 of bank c. Every 500 cycles port 3 reads
// bank c at row Z2 and then bank b at row Y, so the oldest entry waits in bank c while the count of
// the bank b conflict saturates.
class BypassOldestOtherBank : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    bypass_.set_limit(8);
    h.add_listener(&bypass_);
    Draw draw(h.seed());
    int b = int(draw.below(kNumBanks));
    int c = (b + 1 + int(draw.below(kNumBanks - 1))) % kNumBanks;
    int x = int(draw.below(kNumRows));
    int z1 = int(draw.below(kNumRows));
    traffic_.set_limits(16, 16);
    traffic_.set_source(0, page_traffic(h.seed() * 4, 0, b, x, 0));
    traffic_.set_source(1, page_traffic(h.seed() * 4 + 1, 0, b, x, 0));
    traffic_.set_source(2, page_traffic(h.seed() * 4 + 2, 0, c, z1, 0));
    auto victim_draw = std::make_shared<Draw>(h.seed() * 4 + 3);
    auto count = std::make_shared<int>(0);
    traffic_.set_source(3, [=](Access& access) {
      if (*count >= 80) return false;
      bool first = (*count)++ % 2 == 0;
      int row = int(victim_draw->below(kNumRows));
      if (row == (first ? z1 : x)) row = (row + 1) % kNumRows;
      access = read_access(uint8_t(*count % 64), page_address(0, first ? c : b, row, int(victim_draw->below(kNumCols))));
      access.gap = first ? 0 : 500;
      return true;
    });
    cycles(h, 21000);
    traffic_.stop();
    h.note("bypass: %llu port 3 reads checked, most bypasses %u (limit 8)", (unsigned long long)bypass_.checked(),
           bypass_.worst());
    expect(h, bypass_.checked() >= 60, "only %llu port 3 reads were matched to their RD",
           (unsigned long long)bypass_.checked());
  }
  BypassChecker bypass_;
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("bypass_oldest_other_bank", BypassOldestOtherBank);

// FULL WRITE QUEUE UNDER READ HITS
// Ports 0 and 1 write 512 blocks far faster than a write batch drains them while ports 2 and 3
// stream read hits to one page. Every block is read back at the end.
class WqFullReadHits : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    std::vector<uint32_t> pool;
    for (int i = 0; i < 512; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    MixShape writes;
    writes.pool = pool;
    writes.write = 1.0;
    writes.partial = 0.2;
    writes.max_len = 0;
    writes.count = 2500;
    traffic_.set_limits(32, 512);
    traffic_.set_source(0, mix(h.seed(), 0, writes));
    traffic_.set_source(1, mix(h.seed(), 1, writes));
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    traffic_.set_source(2, page_traffic(h.seed() * 4 + 2, 0, bank, row, 0));
    traffic_.set_source(3, page_traffic(h.seed() * 4 + 3, 0, bank, row, 0));
    cycles(h, 12000);
    traffic_.stop();
    settle(h, 50000, "writes under read hits");

    MixShape back;
    back.pool = pool;
    back.write = 0.0;
    back.max_len = 0;
    back.count = 256;
    traffic_.clear_sources();
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + 5, p, back));
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("wq_full_read_hits", WqFullReadHits);

// POWER-DOWN WITH PAGES OPEN
// Open mode leaves pages open after each burst of traffic, and the idle power-down must close them
// first. The last idle stretch is long enough that refresh must wake the channel.
class PdPagesOpen : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeOpen, 8));
    h.apb_write_ok(reg::kPower, reg::power(true, 32));
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = page_blocks(block_address(draw.below(uint64_t(1) << 25)));
    for (int i = 0; i < 3; i++) {
      for (uint32_t addr : page_blocks(block_address(draw.below(uint64_t(1) << 25)))) shape.pool.push_back(addr);
    }
    shape.count = 60;
    for (int round = 0; round < 6; round++) {
      uint64_t entries = log_.pde;
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round), p, shape));
      settle(h, 20000, "round");
      // Refresh may wake the channel at any time, so PD_ACTIVE is polled through the idle stretch
      int idle = round == 5 ? 6000 : 600;
      bool seen = false;
      for (int waited = 0; waited < idle; waited += 50) {
        cycles(h, 50);
        seen |= (h.apb_read(reg::kStatus) & reg::kStatusPdActive) != 0;
      }
      expect(h, log_.pde > entries, "round %d: no power-down entry in %d idle cycles", round, idle);
      expect(h, seen, "round %d: STATUS.PD_ACTIVE never set in %d idle cycles", round, idle);
    }
    h.note("power-down entries %llu, exits %llu", (unsigned long long)log_.pde, (unsigned long long)log_.pdx);
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("pd_pages_open", PdPagesOpen);

// SELF-REFRESH UNDER TRAFFIC
// Every port streams reads and writes when SR_REQ is set. SRE must follow within the bound, the
// channel stays in self-refresh for several refresh intervals and traffic resumes after the exit.
class SrUnderTraffic : public PolicyTest {
 protected:
  void enter_and_leave(Harness& h, uint64_t stay) {
    h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
    uint64_t requested = h.cycle() - 1;
    log_.sre_cycle = 0;
    for (uint64_t i = 0; i < kSelfRefreshBound + 200 && !log_.sre_cycle; i++) cycles(h, 1);
    expect(h, log_.sre_cycle && log_.sre_cycle - requested <= kSelfRefreshBound,
           "SRE %s %llu cycles after the SR_REQ write (bound %llu)", log_.sre_cycle ? "placed" : "not placed in",
           (unsigned long long)(log_.sre_cycle ? log_.sre_cycle - requested : kSelfRefreshBound + 200),
           (unsigned long long)kSelfRefreshBound);
    if (log_.sre_cycle) h.note("SRE %llu cycles after SR_REQ", (unsigned long long)(log_.sre_cycle - requested));
    uint32_t status = h.apb_read(reg::kStatus);
    expect(h, (status & reg::kStatusSrActive) != 0, "STATUS 0x%x in self-refresh, SR_ACTIVE not set", status);
    cycles(h, stay);
    h.apb_write_ok(reg::kCtrl, 0);
    cycles(h, 400);
    expect(h, log_.srx_cycle > log_.sre_cycle, "no SRX after SR_REQ was cleared");
    status = h.apb_read(reg::kStatus);
    expect(h, (status & reg::kStatusSrActive) == 0, "STATUS 0x%x after exit, SR_ACTIVE still set", status);
  }

  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    for (int p = 0; p < 2; p++) traffic_.set_source(p, streaming_reads(h.seed(), p));
    MixShape shape;
    shape.pool.clear();
    for (int i = 0; i < 256; i++) shape.pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    shape.max_len = 7;
    for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
    cycles(h, 4000);
    enter_and_leave(h, 8000);
    cycles(h, 3000);
    enter_and_leave(h, 1000);
    cycles(h, 2000);
    traffic_.stop();
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("sr_under_traffic", SrUnderTraffic);

// SELF-REFRESH WITH READS WAITING ON PARTIAL WRITES
class SrDrain : public SrUnderTraffic {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    for (int round = 0; round < 6; round++) {
      for (int p = 0; p < kNumPorts; p++) {
        std::vector<Access> list;
        for (int i = 0; i < 6; i++) {
          uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
          list.push_back(write_access(draw, uint8_t(draw.below(kIdCount)), addr, 0, draw.strobe() & 0x7fffffffu));
          list.push_back(read_access(uint8_t(draw.below(kIdCount)), addr));
        }
        auto queue = std::make_shared<std::deque<Access>>(list.begin(), list.end());
        traffic_.set_source(p, [queue](Access& access) {
          if (queue->empty()) return false;
          access = queue->front();
          queue->pop_front();
          return true;
        });
      }
      // The first round requests self-refresh while the pairs are still in the ports, later rounds
      // once they have reached the queues
      cycles(h, 6 + 6 * uint64_t(round));
      enter_and_leave(h, 300);
      settle(h, 20000, "after self-refresh");
    }

    // Reads that wait on partial writes inside the queues. Streaming reads keep a read eligible, so
    // the partial writes stay queued after their B. The reads of their blocks then follow, and
    // SR_REQ comes a few cycles after the last of those AR handshakes.
    for (int round = 0; round < 4; round++) {
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, streaming_reads(h.seed() * 16 + uint64_t(round), p));
      cycles(h, 200);
      std::vector<std::pair<int, uint32_t>> blocks;
      for (int p = 0; p < kNumPorts; p++) {
        for (int i = 0; i < 4; i++) {
          uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
          h.axi(p).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), draw.strobe() & 0x7fffffffu);
          blocks.push_back({p, addr});
        }
      }
      auto written = [&h] {
        for (int p = 0; p < kNumPorts; p++) {
          if (h.axi(p).writes_waiting() || h.axi(p).writes_outstanding()) return false;
        }
        return true;
      };
      for (int i = 0; i < 2000 && !written(); i++) cycles(h, 1);
      traffic_.stop();
      for (const auto& block : blocks) h.axi(block.first).read_incr(uint8_t(draw.below(kIdCount)), block.second, 1);
      auto requested = [&h] {
        for (int p = 0; p < kNumPorts; p++) {
          if (h.axi(p).reads_waiting()) return false;
        }
        return true;
      };
      for (int i = 0; i < 2000 && !requested(); i++) cycles(h, 1);
      cycles(h, 4 + 2 * uint64_t(round));
      enter_and_leave(h, 300);
      settle(h, 20000, "after self-refresh");
    }
  }
};
SBM_REGISTER_TEST("sr_drain", SrDrain);

// SELF-REFRESH REQUESTED AGAIN RIGHT AFTER AN EXIT
// A random mix runs on every port while SR_REQ is set, cleared once SRE is placed, and set again
// 0 to 199 cycles after the SRX, mostly while the exit still waits tXS. Every request must reach SRE
// within the bound, and the DRAM model checks the refresh debt in between.
class SrRequestAfterExit : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    shape.max_len = 3;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
    cycles(h, 2000);

    for (int round = 0; round < 8; round++) {
      log_.sre_cycle = 0;
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      uint64_t requested = h.cycle() - 1;
      for (uint64_t i = 0; i < kSelfRefreshBound + 200 && !log_.sre_cycle; i++) cycles(h, 1);
      if (!log_.sre_cycle || log_.sre_cycle - requested > kSelfRefreshBound) {
        h.error("round %d: SR_REQ written at cycle %llu, SRE %s (bound %llu cycles)", round,
                (unsigned long long)requested, log_.sre_cycle ? "late" : "not placed",
                (unsigned long long)kSelfRefreshBound);
        throw TestAbort{"self-refresh entry"};
      }
      cycles(h, 50 + draw.below(400));

      log_.srx_cycle = 0;
      h.apb_write_ok(reg::kCtrl, 0);
      for (int i = 0; i < 400 && !log_.srx_cycle; i++) cycles(h, 1);
      expect(h, log_.srx_cycle != 0, "round %d: no SRX within 400 cycles of clearing SR_REQ", round);
      uint64_t delay = draw.below(200);
      h.note("round %d: SRE %llu cycles after SR_REQ, SR_REQ again %llu cycles after SRX", round,
             (unsigned long long)(log_.sre_cycle - requested), (unsigned long long)delay);
      cycles(h, delay);
    }
    cycles(h, 3000);
    traffic_.stop();
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("sr_request_after_exit", SrRequestAfterExit);

// READS GET THEIR TURN BETWEEN WRITE BATCHES
// Port 0 fills the write queue with full writes, ports 1 and 2 add partial writes to a shared pool
// that their own reads wait on, and port 3 reads blocks that are never written, so its reads are
// eligible from queue entry to their RD. Writes stay in the lower half of the channel and the other
// reads in the upper half or the pool, so no read is ever forwarded and the read count of a batch is
// exactly its RDs on the DFI.
//
// The testbench cannot see queue entry, so a port 3 read r counts as eligible at a batch change only
// when the specification guarantees it was queued by then. The ports hold at most 63 reads in all,
// so the read queue always has a free entry and r enters by AR(r) + 8. A column x entered its queue
// at AR(x) + 2 (W(x) + 2 for a write) at the earliest. Commands reach the DFI a fixed number of
// cycles after they are chosen, so a column x seen up to the last column of the ending batch, in
// either pseudo-channel, was chosen before the batch changed. So r was queued at the change whenever
// AR(r) + 8 <= AR(x) + 2 for such an x, taking for AR(x) the oldest outstanding beat of its block,
// which can only make AR(x) smaller. Writes of the other pseudo-channel are left out.
class BatchReadTurn : public PolicyTest {
  static constexpr uint64_t kHalf = uint64_t(1) << 24;   // blocks in half of the channel
  static constexpr unsigned kMinReadBatch = 16;
  static constexpr unsigned kMaxWriteBatch = 32;

  void run(Harness& h) override {
    init(h);
    dfi_.on_column = [this, &h](const DramCommand& command, int row) { column(h, command, row); };
    Draw draw(h.seed());
    std::vector<uint32_t> pool;
    for (int i = 0; i < 64; i++) pool.push_back(block_address(draw.below(kHalf)));
    traffic_.set_limits(21, 64);

    auto fill = std::make_shared<Draw>(h.seed() * 5);
    traffic_.set_source(0, [=](Access& access) {
      access = write_access(*fill, uint8_t(fill->below(kIdCount)), block_address(fill->below(kHalf)));
      return true;
    });
    for (int p = 1; p < 3; p++) {
      auto draw_port = std::make_shared<Draw>(h.seed() * 5 + uint64_t(p));
      traffic_.set_source(p, [=](Access& access) {
        uint32_t addr = pool[draw_port->below(pool.size())];
        uint8_t id = uint8_t(draw_port->below(kIdCount));
        switch (draw_port->below(3)) {
          case 0:
            access = write_access(*draw_port, id, addr, 0, draw_port->strobe() & 0x7fffffffu);
            break;
          case 1:
            access = read_access(id, addr);
            break;
          default:
            access = read_access(id, block_address(kHalf + draw_port->below(kHalf)));
            break;
        }
        return true;
      });
    }
    auto reads = std::make_shared<Draw>(h.seed() * 5 + 3);
    traffic_.set_source(3, [=](Access& access) {
      access = read_access(uint8_t(reads->below(kIdCount)), block_address(kHalf + reads->below(kHalf)));
      return true;
    });

    cycles(h, 15000);
    active_ = false;
    traffic_.stop();
    for (int pc = 0; pc < kNumPc; pc++) {
      h.note("PC%d: %llu write batches, shortest read batch between them %llu reads, longest write batch %llu", pc,
             (unsigned long long)batches_[pc], (unsigned long long)shortest_[pc], (unsigned long long)longest_[pc]);
    }
    expect(h, batches_[0] + batches_[1] >= 4, "only %llu write batches seen", (unsigned long long)(batches_[0] + batches_[1]));

    // Without a write batch that starts while a port 3 read is known to be eligible, the read guard
    // would go unchecked
    for (int pc = 0; pc < kNumPc; pc++) {
      h.note("PC%d: %llu write batches started with a port 3 read known eligible, %llu reached MAX_WRITE_BATCH with one",
             pc, (unsigned long long)guarded_[pc], (unsigned long long)capped_[pc]);
    }
    expect(h, guarded_[0] + guarded_[1] > 0, "no write batch started while a port 3 read was known to be eligible");
  }

  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override {
    uint32_t location = map_.location(burst.address.addr);
    reads_[location].push_back(cycle);
    if (port == 3) waiting_[location].push_back(cycle);
  }

  void on_w(uint64_t cycle, int, const AxiWriteBurst& burst, int) override {
    writes_[map_.location(burst.address.addr)].push_back(cycle);
  }

  // Oldest outstanding handshake of the block, removed as its command issues
  static uint64_t take(std::map<uint32_t, std::deque<uint64_t>>& outstanding, uint32_t location) {
    auto found = outstanding.find(location);
    if (found == outstanding.end()) return 0;
    uint64_t cycle = found->second.front();
    found->second.pop_front();
    if (found->second.empty()) outstanding.erase(found);
    return cycle;
  }

  // Port 3 reads of the pseudo-channel that were surely queued before a column whose own handshake
  // was at cycle latest, and have not issued
  size_t eligible(int pc, uint64_t latest, uint64_t& oldest) const {
    size_t count = 0;
    oldest = ~uint64_t(0);
    for (const auto& entry : waiting_) {
      if (location_pc(entry.first) != pc) continue;
      for (uint64_t ar : entry.second) {
        if (ar + 8 > latest + 2) continue;
        count++;
        oldest = std::min(oldest, ar);
      }
    }
    return count;
  }

  void column(Harness& h, const DramCommand& command, int row) {
    int pc = command.pc;
    if (row < 0) return;
    uint32_t location = uint32_t(pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 | uint32_t(command.col);
    bool write = command.op == DramOp::kWr;
    uint64_t handshake = take(write ? writes_ : reads_, location);
    if (!write) take(waiting_, location);
    if (!active_) return;

    uint64_t oldest = 0;
    if (write) {
      if (!in_write_[pc]) {
        size_t ready = read_seen_[pc] ? eligible(pc, latest_[pc], oldest) : 0;
        if (ready > 0) guarded_[pc]++;
        if (reads_in_batch_[pc] < kMinReadBatch && ready > 0) {
          h.error("PC%d: write batch %llu started at cycle %llu after %llu reads of the read batch (MIN_READ_BATCH "
                  "16) while %zu port 3 reads were queued and eligible, the oldest with AR at cycle %llu",
                  pc, (unsigned long long)batches_[pc] + 1, (unsigned long long)command.cycle,
                  (unsigned long long)reads_in_batch_[pc], ready, (unsigned long long)oldest);
        }
        if (batches_[pc] > 0) shortest_[pc] = std::min(shortest_[pc], reads_in_batch_[pc]);
        batches_[pc]++;
        in_write_[pc] = true;
        writes_in_batch_[pc] = 0;
        latest_[pc] = 0;
      }
      if (writes_in_batch_[pc] + 1 == kMaxWriteBatch &&
          eligible(pc, std::max({latest_[pc], handshake, read_handshakes_}), oldest) > 0) {
        capped_[pc]++;
      }
      if (writes_in_batch_[pc] == kMaxWriteBatch) {
        size_t ready = eligible(pc, latest_[pc], oldest);
        if (ready > 0) {
          h.error("PC%d: write batch %llu issued a write past MAX_WRITE_BATCH (32) at cycle %llu while %zu port 3 "
                  "reads were queued and eligible, the oldest with AR at cycle %llu",
                  pc, (unsigned long long)batches_[pc], (unsigned long long)command.cycle, ready,
                  (unsigned long long)oldest);
        }
      }
      writes_in_batch_[pc]++;
      longest_[pc] = std::max(longest_[pc], writes_in_batch_[pc]);
    } else {
      if (in_write_[pc] || !read_seen_[pc]) {
        reads_in_batch_[pc] = 0;
        latest_[pc] = 0;
      }
      in_write_[pc] = false;
      read_seen_[pc] = true;
      reads_in_batch_[pc]++;
    }
    if (!write) read_handshakes_ = std::max(read_handshakes_, handshake);
    latest_[pc] = std::max({latest_[pc], handshake, read_handshakes_});
  }

  AddressMap map_ = AddressMap::defaults();
  std::map<uint32_t, std::deque<uint64_t>> reads_;     // AR cycles of outstanding read beats
  std::map<uint32_t, std::deque<uint64_t>> writes_;    // W cycles of write beats not yet issued
  std::map<uint32_t, std::deque<uint64_t>> waiting_;   // AR cycles of port 3 reads without an RD
  bool active_ = true;
  bool in_write_[kNumPc] = {};
  bool read_seen_[kNumPc] = {};
  uint64_t latest_[kNumPc] = {};          // latest handshake among the columns up to the current one
  uint64_t read_handshakes_ = 0;          // latest AR among the RDs of both pseudo-channels
  uint64_t reads_in_batch_[kNumPc] = {};
  uint64_t writes_in_batch_[kNumPc] = {};
  uint64_t batches_[kNumPc] = {};
  uint64_t shortest_[kNumPc] = {~uint64_t(0), ~uint64_t(0)};
  uint64_t longest_[kNumPc] = {};
  uint64_t guarded_[kNumPc] = {};         // write batches that began with a known eligible read
  uint64_t capped_[kNumPc] = {};          // write batches that reached MAX_WRITE_BATCH with one
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("batch_read_turn", BatchReadTurn);

// WRITE-SATURATED QUEUE WITH SPARSE READS
// Traffic runs for 8,000 cycles in make test and 20,000 in the _long test of make regress.
template <uint64_t kCycles>
class WriteSaturatedSparseReads : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    MixShape fill;
    fill.write = 1.0;
    fill.partial = 0.0;
    fill.max_len = 3;
    for (int p = 0; p < 3; p++) traffic_.set_source(p, mix(h.seed(), p, fill));
    auto draw = std::make_shared<Draw>(h.seed() * 3);
    traffic_.set_source(3, [=](Access& access) {
      access = read_access(uint8_t(draw->below(kIdCount)), block_address(draw->below(uint64_t(1) << 25)));
      access.gap = 200;
      return true;
    });
    cycles(h, kCycles);
    traffic_.stop();
  }
  uint64_t budget() const override { return 400000; }
};
using WriteSaturatedSparseReadsShort = WriteSaturatedSparseReads<8000>;
using WriteSaturatedSparseReadsLong = WriteSaturatedSparseReads<20000>;
SBM_REGISTER_TEST("write_saturated_sparse_reads", WriteSaturatedSparseReadsShort);
SBM_REGISTER_TEST("write_saturated_sparse_reads_long", WriteSaturatedSparseReadsLong);

// RUNS ENDING WHILE NEW HITS ARRIVE
// Short runs of two to six accesses to eight pages in four banks, with gaps of up to 40 cycles, so
// runs often end in the cycle a new request for the same page arrives.
// Traffic runs for 8,000 cycles in make test and 20,000 in the _long test of make regress.
template <uint64_t kCycles>
class RunEndNewHits : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    std::vector<std::array<int, 3>> pages;
    for (int i = 0; i < 8; i++) pages.push_back({int(draw.below(kNumPc)), int(i % 4) * 4 + int(draw.below(4)),
                                                int(draw.below(kNumRows))});
    for (int p = 0; p < kNumPorts; p++) {
      auto state = std::make_shared<std::pair<Draw, int>>(Draw(h.seed() * 17 + uint64_t(p)), 0);
      auto page = std::make_shared<size_t>(0);
      traffic_.set_source(p, [=](Access& access) {
        Draw& d = state->first;
        if (state->second == 0) {
          *page = d.below(pages.size());
          state->second = 2 + int(d.below(5));
        }
        const auto& target = pages[*page];
        uint32_t addr = page_address(target[0], target[1], target[2], int(d.below(kNumCols)));
        uint8_t id = uint8_t(d.below(kIdCount));
        access = d.below(4) ? read_access(id, addr) : write_access(d, id, addr);
        access.gap = --state->second == 0 ? unsigned(d.below(41)) : 0;
        return true;
      });
    }
    cycles(h, kCycles);
    traffic_.stop();
  }
  uint64_t budget() const override { return 400000; }
};
using RunEndNewHitsShort = RunEndNewHits<8000>;
using RunEndNewHitsLong = RunEndNewHits<20000>;
SBM_REGISTER_TEST("run_end_new_hits", RunEndNewHitsShort);
SBM_REGISTER_TEST("run_end_new_hits_long", RunEndNewHitsLong);

// READ CONFLICT ON A PAGE HELD BY WRITE HITS
// Port 0 reads page X of bank b now and then, port 1 queues a few writes to X, port 2 reads bank b
// at other rows and port 3 keeps other banks busy with reads. Port 2 must not starve.
// Traffic runs for 8,000 cycles in make test and 20,000 in the _long test of make regress.
template <uint64_t kCycles>
class AdaptivePreOtherHit : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    int pc = int(draw.below(kNumPc));
    int b = int(draw.below(kNumBanks));
    int x = int(draw.below(kNumRows));
    traffic_.set_source(0, page_traffic(h.seed() * 4, pc, b, x, 0.0, 40));
    traffic_.set_source(1, page_traffic(h.seed() * 4 + 1, pc, b, x, 1.0, 30));
    auto conflict = std::make_shared<Draw>(h.seed() * 4 + 2);
    traffic_.set_source(2, [=](Access& access) {
      int row = int(conflict->below(kNumRows));
      if (row == x) row = (row + 1) % kNumRows;
      access = read_access(uint8_t(conflict->below(kIdCount)), page_address(pc, b, row, int(conflict->below(kNumCols))));
      access.gap = 100;
      return true;
    });
    MixShape reads;
    reads.write = 0.0;
    reads.max_len = 0;
    traffic_.set_source(3, mix(h.seed(), 3, reads));
    cycles(h, kCycles);
    traffic_.stop();
  }
  uint64_t budget() const override { return 400000; }
};
using AdaptivePreOtherHitShort = AdaptivePreOtherHit<8000>;
using AdaptivePreOtherHitLong = AdaptivePreOtherHit<20000>;
SBM_REGISTER_TEST("adaptive_pre_other_hit", AdaptivePreOtherHitShort);
SBM_REGISTER_TEST("adaptive_pre_other_hit_long", AdaptivePreOtherHitLong);

// READ CONFLICT WITH ONLY WRITE HITS QUEUED
// Eight writes to page X of bank b sit in the write queue below every batch trigger, because port
// 3 keeps reads of another bank eligible. Port 0 opens X with four reads, then port 2 reads bank b
// at row Y. Once no read hit to b is left, the PRE of b must take a free row slot of the pseudo-
// channel as soon as tRAS and tRTP allow, although the write queue still hits X.
class PreConflictWriteHits : public PolicyTest {
  static constexpr uint64_t kSlack = 12;   // free row slots allowed for the command pipeline

  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    h.add_listener(&watch_);
    Draw draw(h.seed());
    unsigned reached = 0;
    for (int round = 0; round < 8; round++) {
      int pc = int(draw.below(kNumPc));
      int bank = int(draw.below(kNumBanks));
      int busy_bank = (((bank >> 2) + 1 + int(draw.below(3))) % 4) * 4 + int(draw.below(4));
      int x = int(draw.below(kNumRows));
      int y = (x + 1 + int(draw.below(kNumRows - 1))) % kNumRows;
      int busy_rows[2] = {int(draw.below(kNumRows)), int(draw.below(kNumRows))};

      auto other = std::make_shared<Draw>(h.seed() * 11 + uint64_t(round));
      traffic_.set_limits(32, 32);
      traffic_.set_source(3, [=](Access& access) {
        int row = busy_rows[other->below(2)];
        access = read_access(uint8_t(other->below(kIdCount)), page_address(pc, busy_bank, row, int(other->below(kNumCols))));
        return true;
      });
      cycles(h, 300);

      watch_.arm(pc, bank);
      for (int col = 16; col < 24; col++) h.axi(1).write_block(uint8_t(col), page_address(pc, bank, x, col), draw.block());
      if (!wait(h, [&h] { return h.axi(1).idle(); }, 2000, "writes to X")) return;
      cycles(h, 20);
      for (int col = 0; col < 4; col++) h.axi(0).read_incr(uint8_t(col), page_address(pc, bank, x, col), 1);
      if (!wait(h, [&h] { return h.axi(0).idle(); }, 2000, "reads of X")) return;
      cycles(h, 20);

      watch_.conflict_ar = 0;
      h.axi(2).read_incr(7, page_address(pc, bank, y, int(draw.below(kNumCols))), 1);
      if (!wait(h, [&h] { return h.axi(2).idle(); }, 12000, "read of Y")) return;
      traffic_.stop();
      settle(h, 20000, "round end");

      const RowWatch& w = watch_;
      if (w.wrote || w.open_row != -1 || w.opened_row != x || !w.conflict_ar || !w.closed) {
        h.note("round %d: page X not held by write hits alone when the conflict arrived, not checked", round);
        continue;
      }
      reached++;
      uint64_t start = std::max({w.conflict_ar + 8, w.last_read + (h.timing().rtp + 3) / 4,
                                 w.opened + (h.timing().ras + 3) / 4}) + 1;
      uint64_t free_slots = 0;
      for (uint64_t cycle = start; cycle < w.closed; cycle++) free_slots += !w.row_cycles.count(cycle);
      h.note("round %d: PC%d bank %d closed %llu cycles after the conflict AR, %llu free row slots after tRAS and "
             "tRTP", round, pc, bank, (unsigned long long)(w.closed - w.conflict_ar), (unsigned long long)free_slots);
      expect(h, free_slots <= kSlack,
             "round %d: PC%d bank %d stayed open at row %d for %llu free row slots while a read of row %d waited and "
             "only write hits held the page", round, pc, bank, x, (unsigned long long)free_slots, y);
    }
    expect(h, reached >= 4, "only %u of 8 rounds reached a page held by write hits alone", reached);
  }

  bool wait(Harness& h, const std::function<bool()>& condition, uint64_t max_cycles, const char* what) {
    for (uint64_t i = 0; i < max_cycles; i++) {
      if (condition()) return true;
      cycles(h, 1);
    }
    h.error("%s did not complete in %llu cycles", what, (unsigned long long)max_cycles);
    return false;
  }

  void on_ar(uint64_t cycle, int port, const AxiReadBurst&) override {
    if (port == 2) watch_.conflict_ar = cycle;
  }

  // Row commands of one pseudo-channel and the state of one bank
  struct RowWatch : public Listener {
    void arm(int pc_value, int bank_value) {
      *this = RowWatch();
      pc = pc_value;
      bank = bank_value;
    }
    void on_dram_cmd(const DramCommand& command) override {
      if (command.pc != pc) return;
      bool row = command.op != DramOp::kRd && command.op != DramOp::kWr;
      if (row) row_cycles.insert(command.cycle);
      bool all = command.op == DramOp::kPrea || command.op == DramOp::kRefAb;
      if (!all && command.bank != bank) return;
      switch (command.op) {
        case DramOp::kAct:
          if (!closed) {
            open_row = command.row;
            opened_row = command.row;
            opened = command.cycle;
          }
          break;
        case DramOp::kRd:
        case DramOp::kWr:
          if (open_row < 0) break;
          wrote |= command.op == DramOp::kWr;
          if (command.op == DramOp::kRd) last_read = command.cycle;
          if (command.ap) close(command.cycle);
          break;
        default:
          if (row && open_row >= 0) close(command.cycle);
          break;
      }
    }
    void close(uint64_t cycle) {
      open_row = -1;
      if (conflict_ar && !closed) closed = cycle;
    }
    int pc = -1, bank = -1;
    int open_row = -1, opened_row = -1;
    uint64_t opened = 0, last_read = 0, conflict_ar = 0, closed = 0;
    bool wrote = false;
    std::set<uint64_t> row_cycles;
  };
  RowWatch watch_;
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("pre_conflict_write_hits", PreConflictWriteHits);

// REFRESH PULL-IN
// Power-down is off, so an idle channel keeps pulling refresh in until its debt reaches
// -PULLIN_LIMIT, counted by the DRAM model as that or one less. The DRAM model flags anything
// further. A second run with PULLIN_LIMIT 0 must pull nothing in.
class RefreshPullin : public PolicyTest {
  void run(Harness& h) override {
    const unsigned limits[2] = {6, 0};
    for (int index = 0; index < 2; index++) {
      unsigned limit = limits[index];
      if (index > 0) h.reset();
      refresh_.pullin_limit = limit;
      traffic_.clear_sources();
      init(h);
      h.apb_write_ok(reg::kPower, reg::power(false, 256));
      MixShape shape;
      shape.count = 100;
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(index), p, shape));
      settle(h, 50000, "traffic");

      // The first interval boundaries of the stretch may still see refreshes that traffic postponed
      cycles(h, 2000);
      int64_t lowest[kNumPc] = {0, 0};
      int64_t highest[kNumPc] = {-100, -100};
      for (int cycle = 0; cycle < 3000; cycle++) {
        cycles(h, 1);
        for (int pc = 0; pc < kNumPc; pc++) {
          lowest[pc] = std::min(lowest[pc], h.dram().refresh_debt(pc));
          highest[pc] = std::max(highest[pc], h.dram().refresh_debt(pc));
        }
      }
      for (int pc = 0; pc < kNumPc; pc++) {
        h.note("PULLIN_LIMIT %u: PC%d debt between %lld and %lld while idle", limit, pc, (long long)lowest[pc],
               (long long)highest[pc]);
        expect(h, lowest[pc] <= -int64_t(limit), "PULLIN_LIMIT %u: PC%d debt never below %lld in 3,000 idle cycles",
               limit, pc, (long long)lowest[pc]);
        expect(h, highest[pc] <= 1 - int64_t(limit),
               "PULLIN_LIMIT %u: PC%d debt reached %lld in an idle stretch, so refresh was not pulled in again",
               limit, pc, (long long)highest[pc]);
      }
    }
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("refresh_pullin", RefreshPullin);

// POWER-DOWN EXIT
// PD_IDLE 16. After each quiet stretch that reached power-down, one port writes or reads a block,
// which must complete with its data after a PDX. A last stretch with no traffic at all must be
// ended by refresh reaching the urgent level, which wakes the channel for its refresh.
class PdExitTraffic : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    h.apb_write_ok(reg::kPower, reg::power(true, 16));
    Draw draw(h.seed());
    std::vector<uint32_t> blocks;
    for (int i = 0; i < 8; i++) blocks.push_back(block_address(draw.below(uint64_t(1) << 25)));
    for (int round = 0; round < 12; round++) {
      uint64_t entries = log_.pde;
      cycles(h, 400);
      expect(h, log_.pde > entries, "round %d: no power-down entry in 400 quiet cycles with PD_IDLE 16", round);
      uint64_t exits = log_.pdx;
      bool asleep = log_.pde > log_.pdx;
      int port = int(draw.below(kNumPorts));
      uint32_t addr = blocks[draw.below(blocks.size())];
      if (round % 2 == 0) {
        h.axi(port).write_block(uint8_t(round), addr, draw.block(), draw.below(2) ? 0xffffffffu : draw.strobe());
      } else {
        h.axi(port).read_incr(uint8_t(round), addr, 1);
      }
      settle(h, 2000, "access in power-down");
      expect(h, !asleep || log_.pdx > exits, "round %d: access in power-down completed without a PDX", round);
    }

    // Refresh wakes an idle channel once its debt reaches the urgent level
    uint64_t exits = log_.pdx;
    uint64_t refreshes = total_refreshes();
    cycles(h, 4000);
    h.note("quiet stretch: %llu PDX, %llu REFPB", (unsigned long long)(log_.pdx - exits),
           (unsigned long long)(total_refreshes() - refreshes));
    expect(h, log_.pdx > exits && total_refreshes() > refreshes,
           "no PDX and refresh in 4,000 quiet cycles in power-down (%llu PDX, %llu REFPB)",
           (unsigned long long)(log_.pdx - exits), (unsigned long long)(total_refreshes() - refreshes));
  }

  uint64_t total_refreshes() const {
    uint64_t total = 0;
    for (int pc = 0; pc < kNumPc; pc++) {
      for (int bank = 0; bank < kNumBanks; bank++) total += log_.refpb[pc][bank];
    }
    return total;
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("pd_exit_traffic", PdExitTraffic);

// POLICY MODES
// The same locality traffic in closed, open and adaptive mode, checking the auto-precharge bit of
// every column.
class PolicyModes : public PolicyTest {
  void run(Harness& h) override {
    const uint32_t modes[3] = {reg::kModeClosed, reg::kModeOpen, reg::kModeAdaptive};
    for (int index = 0; index < 3; index++) {
      if (index > 0) h.reset();
      init(h);
      h.apb_write_ok(reg::kPolicy, reg::policy(modes[index], 8));
      traffic_.clear_sources();
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, limited(locality_mix(h.seed(), p), 600));
      dfi_.on_column = [&h, mode = modes[index], shown = 0](const DramCommand& command, int row) mutable {
        if (mode == reg::kModeOpen && command.ap && shown++ < 3) {
          h.note("open mode: %s with auto-precharge at cycle %llu phase %d, PC%d bank %d row %d col %d",
                 dram_op_name(command.op), (unsigned long long)command.cycle, command.phase, command.pc,
                 command.bank, row, command.col);
        }
      };
      dfi_.restart();
      settle(h, 50000, "round");
      uint64_t columns = dfi_.columns(), ap = dfi_.auto_precharges();
      h.note("mode %u: %llu columns, %llu with auto-precharge, %llu ACT", modes[index], (unsigned long long)columns,
             (unsigned long long)ap, (unsigned long long)dfi_.activates());
      if (modes[index] == reg::kModeClosed) expect(h, ap == columns, "closed mode: %llu of %llu columns without auto-precharge", (unsigned long long)(columns - ap), (unsigned long long)columns);
      if (modes[index] == reg::kModeOpen) expect(h, ap == 0, "open mode: %llu columns with auto-precharge", (unsigned long long)ap);
      if (modes[index] == reg::kModeAdaptive) expect(h, ap > 0 && ap < columns, "adaptive mode: %llu of %llu columns with auto-precharge", (unsigned long long)ap, (unsigned long long)columns);
    }
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("policy_modes", PolicyModes);

// MODE CHANGES UNDER TRAFFIC
// The locality mix runs on all ports while POLICY.MODE and BYPASS_LIMIT are rewritten every 600 to
// 1,200 cycles. The DFI cannot show when a column was chosen, but a column whose block has no read
// accepted (AR) or write beat accepted (W) before the latest POLICY write was chosen after it, so
// its auto-precharge follows the new mode: always in closed mode, never in open mode. Handshakes of
// a block are matched to its columns oldest first, and a forwarded read leaves its AR behind, which
// can only make the check skip a column.
class PolicyModeSwitch : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    dfi_.on_column = [this, &h](const DramCommand& command, int row) { column(h, command, row); };
    Draw draw(h.seed());
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, locality_mix(h.seed() * 7, p));
    const uint32_t modes[3] = {reg::kModeClosed, reg::kModeAdaptive, reg::kModeOpen};
    for (int change = 0; change < 16; change++) {
      uint32_t mode = modes[(mode_index_ + 1 + draw.below(2)) % 3];
      mode_index_ = mode == reg::kModeClosed ? 0 : mode == reg::kModeAdaptive ? 1 : 2;
      h.apb_write_ok(reg::kPolicy, reg::policy(mode, uint32_t(1 + draw.below(15))));
      mode_ = mode;
      changed_ = h.cycle() - 1;
      cycles(h, 600 + draw.below(600));
    }
    traffic_.stop();
    settle(h, 50000, "end of traffic");
    h.note("columns chosen after the latest mode change: %llu in closed mode, %llu in open mode",
           (unsigned long long)checked_[0], (unsigned long long)checked_[2]);
    expect(h, checked_[0] > 0 && checked_[2] > 0, "no column could be tied to a closed-mode and an open-mode window");
  }

  void on_ar(uint64_t cycle, int, const AxiReadBurst& burst) override {
    if (expected_response(burst.address) != kRespOkay) return;
    reads_[map_.location(burst.address.addr)].insert(cycle);
  }
  void on_w(uint64_t cycle, int, const AxiWriteBurst& burst, int) override {
    if (expected_response(burst.address) != kRespOkay) return;
    writes_[map_.location(burst.address.addr)].insert(cycle);
  }

  void column(Harness& h, const DramCommand& command, int row) {
    if (row < 0) return;
    uint32_t location = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 |
                        uint32_t(command.col);
    auto& handshakes = command.op == DramOp::kRd ? reads_ : writes_;
    auto found = handshakes.find(location);
    if (found == handshakes.end() || found->second.empty()) return;
    uint64_t oldest = *found->second.begin();
    found->second.erase(found->second.begin());
    if (oldest < changed_ || mode_ == reg::kModeAdaptive) return;
    checked_[mode_index_]++;
    if (mode_ == reg::kModeClosed && !command.ap) {
      h.error("closed mode since cycle %llu: %s PC%d bank %d row %d col %d at cycle %llu without auto-precharge",
              (unsigned long long)changed_, dram_op_name(command.op), command.pc, command.bank, row, command.col,
              (unsigned long long)command.cycle);
    }
    if (mode_ == reg::kModeOpen && command.ap) {
      h.error("open mode since cycle %llu: %s PC%d bank %d row %d col %d at cycle %llu with auto-precharge",
              (unsigned long long)changed_, dram_op_name(command.op), command.pc, command.bank, row, command.col,
              (unsigned long long)command.cycle);
    }
  }

  AddressMap map_ = AddressMap::defaults();
  std::map<uint32_t, std::multiset<uint64_t>> reads_;
  std::map<uint32_t, std::multiset<uint64_t>> writes_;
  uint32_t mode_ = reg::kModeAdaptive;
  int mode_index_ = 1;
  uint64_t changed_ = 0;
  uint64_t checked_[3] = {};
  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("policy_mode_switch", PolicyModeSwitch);

// WORST-CASE LATENCY
// Reads and writes of every port to random rows of one bank.
class LatencyWorst : public PolicyTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    int pc = int(draw.below(kNumPc));
    int bank = int(draw.below(kNumBanks));
    for (int p = 0; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(h.seed() * 9 + uint64_t(p));
      traffic_.set_source(p, [=](Access& access) {
        uint32_t addr = page_address(pc, bank, int(d->below(kNumRows)), int(d->below(kNumCols)));
        uint8_t id = uint8_t(d->below(kIdCount));
        access = d->below(3) ? read_access(id, addr) : write_access(*d, id, addr);
        return true;
      });
    }
    cycles(h, 20000);
    traffic_.stop();
    h.note("one-bank traffic: worst read latency %llu cycles (bound %llu)", (unsigned long long)latency_.worst(),
           (unsigned long long)kLatencyBound);
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("latency_worst", LatencyWorst);

}  // namespace
}  // namespace sbm
