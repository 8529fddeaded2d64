#include <set>

#include "ref_selftest.h"
#include "traffic.h"

namespace sbm {
namespace {

Source script(std::vector<Access> accesses) {
  auto list = std::make_shared<std::deque<Access>>(accesses.begin(), accesses.end());
  return [list](Access& access) {
    if (list->empty()) return false;
    access = list->front();
    list->pop_front();
    return true;
  };
}

std::vector<uint32_t> random_pool(Draw& draw, size_t count) {
  std::vector<uint32_t> pool;
  for (size_t i = 0; i < count; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
  return pool;
}

// REFERENCE MODEL SELF-TEST
class RefModelSelftest : public Test {
 public:
  void start(Harness& h) override {
    unsigned wrong = ref_model_selftest([&h](const std::string& line) { h.note("%s", line.c_str()); });
    if (wrong) h.error("reference model self-test: %u cases judged wrongly", wrong);
  }
  bool done(Harness&) override { return true; }
};
SBM_REGISTER_TEST("ref_model_selftest", RefModelSelftest);

// STREAMING
// Each port writes 256-byte bursts along its own stream and reads back a burst it wrote earlier,
// sometimes before that burst's B.
class Streaming : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    for (int p = 0; p < kNumPorts; p++) {
      auto draw = std::make_shared<Draw>(port_seed(h.seed(), p));
      uint32_t base = uint32_t(draw->below(kBytes >> 12)) << 12;
      auto n = std::make_shared<uint64_t>(0);
      traffic_.set_source(p, [=](Access& access) {
        uint64_t k = (*n)++;
        if (k >= 800) return false;
        uint64_t burst = k / 2;
        if (k % 2 == 0) {
          access = write_access(*draw, uint8_t(burst % 4), uint32_t((base + burst * 256) % kBytes), 7);
        } else {
          uint64_t back = burst - std::min<uint64_t>(burst, draw->below(4));
          access = read_access(uint8_t(4 + back % 4), uint32_t((base + back * 256) % kBytes), 7);
        }
        return true;
      });
    }
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("streaming", Streaming);

// LOCALITY
class Locality : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    for (int p = 0; p < kNumPorts; p++) {
      auto source = locality_mix(h.seed(), p);
      auto left = std::make_shared<int>(3000);
      traffic_.set_source(p, [=](Access& access) { return (*left)-- > 0 && source(access); });
    }
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("locality", Locality);

// RANDOM MIX
// Half the traffic goes to a pool of 64 blocks that every port shares, so reads and writes of all
// ports meet, the other half anywhere in the channel.
class RandomMix : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    MixShape shared;
    shared.pool = random_pool(draw, 64);
    shared.count = 700;
    shared.max_len = 3;
    MixShape anywhere;
    anywhere.count = 700;
    anywhere.max_len = 7;
    anywhere.partial = 0.2;
    for (int p = 0; p < kNumPorts; p++) {
      auto first = mix(h.seed(), p, shared);
      auto second = mix(h.seed() + 1000, p, anywhere);
      auto toggle = std::make_shared<bool>(false);
      traffic_.set_source(p, [=](Access& access) {
        *toggle = !*toggle;
        if (*toggle ? first(access) : second(access)) return true;
        return (*toggle ? second(access) : first(access));
      });
    }
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("random_mix", RandomMix);

// QUALITY OF SERVICE AND URGENCY
// The random mix on a shared pool with AxQOS drawn per burst, port_urgent bits changing every few
// hundred cycles, and PORT_QOS and PORT_WEIGHT rewritten under traffic. Arbitration only orders
// beats of different ports, so data, responses and DRAM rules are checked as in any mix.
class QosUrgentMix : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = random_pool(draw, 64);
    shape.count = 600;
    shape.max_len = 3;
    for (int p = 0; p < kNumPorts; p++) {
      auto source = mix(h.seed() * 3, p, shape);
      auto qos = std::make_shared<Draw>(h.seed() * 3 + uint64_t(p) + 100);
      traffic_.set_source(p, [=](Access& access) {
        if (!source(access)) return false;
        access.address.qos = uint8_t(qos->below(16));
        return true;
      });
    }
    while (!traffic_.exhausted() || !h.all_masters_idle()) {
      h.set_port_urgent(unsigned(draw.below(16)));
      if (draw.one_in(4)) {
        uint32_t weights = 0;
        for (int p = 0; p < kNumPorts; p++) weights |= uint32_t(1 + draw.below(15)) << (4 * p);
        h.apb_write_ok(reg::kPortWeight, weights);
        h.apb_write_ok(reg::kPortQos, uint32_t(draw.below(16)));
      }
      cycles(h, 100 + draw.below(400));
      if (h.cycle() > 300000) break;
    }
    h.set_port_urgent(0);
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("qos_urgent_mix", QosUrgentMix);

// READ AFTER WRITE
// Full and partial writes to blocks of a few pages, each followed by reads of the same block from
// every port, first right behind the write and then after its B.
class RawForward : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    for (int round = 0; round < 24; round++) {
      uint32_t page = block_address(draw.below(uint64_t(1) << 25));
      std::vector<uint32_t> blocks = page_blocks(page);
      std::vector<Access> per_port[kNumPorts];
      for (int i = 0; i < 8; i++) {
        uint32_t addr = blocks[draw.below(blocks.size())];
        int writer = int(draw.below(kNumPorts));
        uint32_t strobe = draw.below(2) ? 0xffffffffu : draw.strobe();
        per_port[writer].push_back(write_access(draw, uint8_t(draw.below(kIdCount)), addr, 0, strobe));
        for (int p = 0; p < kNumPorts; p++) per_port[p].push_back(read_access(uint8_t(draw.below(kIdCount)), addr));
      }
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, script(per_port[p]));
      settle(h, 20000, "round");
      for (int p = 0; p < kNumPorts; p++) {
        std::vector<Access> again;
        for (const Access& access : per_port[p]) {
          if (!access.write) again.push_back(access);
        }
        traffic_.set_source(p, script(again));
      }
      settle(h, 20000, "reads after B");
    }
  }
};
SBM_REGISTER_TEST("raw_forward", RawForward);

// WRITE AFTER WRITE ACROSS PORTS
// Every port writes the same 16 blocks with full and partial strobes while all ports read them.
// Every 200 accesses the ports stop until their B returned, so B order pins the write order.
class WawCrossPort : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = random_pool(draw, 16);
    shape.write = 0.6;
    shape.partial = 0.5;
    shape.max_len = 0;
    shape.count = 200;
    for (int round = 0; round < 5; round++) {
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round) * 7, p, shape));
      settle(h, 50000, "round");
    }
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("waw_cross_port", WawCrossPort);

// PARTIAL WRITES IN ORDER
// Port 0 writes two blocks with partial strobes only, each write a new byte pattern, while the
// other ports read them all the time, so every read shows a byte merge of a prefix of port 0's writes.
class RawPartialOrder : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape writes;
    writes.pool = random_pool(draw, 2);
    writes.write = 1.0;
    writes.partial = 1.0;
    writes.max_len = 0;
    writes.count = 600;
    MixShape reads = writes;
    reads.write = 0.0;
    reads.count = 800;
    traffic_.set_source(0, mix(h.seed(), 0, writes));
    for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, reads));
  }
};
SBM_REGISTER_TEST("raw_partial_order", RawPartialOrder);

// SAME-ID READ MONOTONIC
// A partial write makes the first read of a block wait for the DRAM; a full write then offers the
// second read of the same ID a forward, and a third write lands while the first read still waits.
class SameIdReadMonotonic : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    for (int round = 0; round < 40; round++) {
      std::vector<Access> writer, reader, other;
      std::vector<uint32_t> blocks = page_blocks(block_address(draw.below(uint64_t(1) << 25)));
      for (int i = 0; i < 4; i++) {
        uint32_t addr = blocks[draw.below(blocks.size())];
        uint8_t id = uint8_t(draw.below(kIdCount));
        writer.push_back(write_access(draw, 1, addr, 0, draw.strobe() | 1u));
        reader.push_back(read_access(id, addr));
        writer.push_back(write_access(draw, 2, addr));
        reader.push_back(read_access(id, addr));
        writer.push_back(write_access(draw, 3, addr));
        reader.push_back(read_access(id, addr));
        other.push_back(read_access(uint8_t(draw.below(kIdCount)), addr));
      }
      traffic_.set_source(0, script(writer));
      traffic_.set_source(1, script(reader));
      traffic_.set_source(2, script(other));
      settle(h, 20000, "round");
    }
  }
};
SBM_REGISTER_TEST("same_id_read_monotonic", SameIdReadMonotonic);

// ERRORS
// DECERR and SLVERR bursts among normal traffic, and exclusive accesses that must get OKAY.
class AxiErrors : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = random_pool(draw, 32);
    shape.errors = 0.3;
    shape.max_len = 7;
    shape.count = 400;
    for (int p = 0; p < kNumPorts; p++) {
      auto source = mix(h.seed(), p, shape);
      auto draw_lock = std::make_shared<Draw>(h.seed() * 31 + uint64_t(p));
      traffic_.set_source(p, [=](Access& access) {
        if (!source(access)) return false;
        access.address.lock = draw_lock->below(4) == 0;
        return true;
      });
    }
  }
};
SBM_REGISTER_TEST("axi_errors", AxiErrors);

// BACKPRESSURE
// Random gaps on every valid and ready, then a stretch with RREADY and BREADY almost always low so
// the return buffers and queues fill.
class Backpressure : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    AxiKnobs gaps;
    gaps.aw_valid = 0.5;
    gaps.w_valid = 0.4;
    gaps.ar_valid = 0.5;
    gaps.bready = 0.3;
    gaps.rready = 0.3;
    knobs(h, gaps);
    traffic_.set_limits(128, 128);
    MixShape shape;
    shape.pool = random_pool(draw, 128);
    shape.max_len = 7;
    shape.count = 600;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
    cycles(h, 4000);

    AxiKnobs stuck = gaps;
    stuck.bready = 0.01;
    stuck.rready = 0.01;
    knobs(h, stuck);
    cycles(h, 4000);
    knobs(h, gaps);
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("backpressure", Backpressure);

// BURST SHAPES
// INCR, WRAP and FIXED bursts of every size up to 16 beats, narrow beats with their AXI lanes and
// partial strobes, on two pages so beats of one burst meet.
class AxiBursts : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = page_blocks(block_address(draw.below(uint64_t(1) << 25)));
    for (uint32_t addr : page_blocks(block_address(draw.below(uint64_t(1) << 25)))) shape.pool.push_back(addr);
    shape.narrow = 0.5;
    shape.wrap_fixed = 0.5;
    shape.max_len = 15;
    shape.partial = 0.4;
    shape.count = 500;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("axi_bursts", AxiBursts);

// LONG NARROW BURSTS
// INCR bursts of 129 to 256 narrow beats, so one burst needs more return slots of a pseudo-channel
// than a port holds.
class NarrowLongBursts : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    traffic_.set_limits(512, 512);
    for (int p = 0; p < kNumPorts; p++) {
      auto draw = std::make_shared<Draw>(h.seed() * 13 + uint64_t(p));
      auto left = std::make_shared<int>(12);
      traffic_.set_source(p, [=](Access& access) {
        if ((*left)-- <= 0) return false;
        uint8_t size = uint8_t(draw->below(3));
        uint8_t len = uint8_t(128 + draw->below(128));
        uint32_t addr = uint32_t(draw->below(kBytes >> 12)) << 12;
        uint8_t id = uint8_t(draw->below(kIdCount));
        if (draw->below(2)) {
          access = read_access(id, addr, len, kBurstIncr, size);
        } else {
          access = write_access(*draw, id, addr, len, 0xffffffffu, kBurstIncr, size);
          for (unsigned beat = 0; beat <= len; beat++) {
            uint32_t bytes = 1u << size;
            uint32_t lane = beat_address(access.address, beat) & 31;
            access.strobe[beat] = uint32_t(((uint64_t(1) << bytes) - 1) << lane);
          }
        }
        return true;
      });
    }
  }
};
SBM_REGISTER_TEST("narrow_long_bursts", NarrowLongBursts);

// RETURN PARTITION FULL
// Port 0 holds RREADY low until its PC0 return partition is full of single beats of many IDs, then
// asks for two-beat bursts whose first beat is in PC1 and whose second is in PC0.
class RrPartitionFull : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    AxiKnobs held;
    held.rready = 0.0;
    h.axi(0).knobs() = held;
    traffic_.set_limits(1024, 64);

    std::vector<Access> port0;
    for (int i = 0; i < 80; i++) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25) & ~uint64_t(1));   // PC0 blocks
      port0.push_back(read_access(uint8_t(i % 48), addr));
    }
    for (int i = 0; i < 8; i++) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25) | 1);               // PC1 then PC0
      port0.push_back(read_access(uint8_t(48 + i), addr, 1));
    }
    traffic_.set_source(0, script(port0));
    MixShape others;
    others.count = 300;
    for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, others));
    cycles(h, 3000);

    AxiKnobs open;
    open.rready = 0.5;
    h.axi(0).knobs() = open;
  }
};
SBM_REGISTER_TEST("rr_partition_full", RrPartitionFull);

// FORWARD SLOT REUSE
// Port 0 keeps rewriting eight blocks with full strobes while port 1 writes anywhere and ports 2
// and 3 read the eight blocks, so forwards race with writes that issue and slots that are handed to
// new writes.
class FwdSlotReuse : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    std::vector<uint32_t> pool = random_pool(draw, 8);
    MixShape writes;
    writes.pool = pool;
    writes.write = 1.0;
    writes.partial = 0.1;
    writes.max_len = 0;
    writes.count = 1500;
    MixShape reads = writes;
    reads.write = 0.0;
    traffic_.set_limits(32, 64);
    MixShape anywhere = writes;
    anywhere.pool.clear();
    traffic_.set_source(0, mix(h.seed(), 0, writes));
    traffic_.set_source(1, mix(h.seed(), 1, anywhere));
    traffic_.set_source(2, mix(h.seed(), 2, reads));
    traffic_.set_source(3, mix(h.seed(), 3, reads));
  }
  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("fwd_slot_reuse", FwdSlotReuse);

// FORWARD CREDITS AT RL 63
// RL at its largest (tRTW raised to RL + 2 - WL), then reads forwarded back to back behind DRAM
// reads of other blocks.
class FwdCreditLongRl : public CheckedTest {
  void run(Harness& h) override {
    timing_.rl = 63;
    timing_.rtw = timing_.rl + 2 - timing_.wl;
    init(h);
    Draw draw(h.seed());
    std::vector<uint32_t> pool = random_pool(draw, 16);
    MixShape writes;
    writes.pool = pool;
    writes.write = 1.0;
    writes.partial = 0.0;
    writes.max_len = 0;
    writes.count = 1200;
    MixShape reads = writes;
    reads.write = 0.0;
    reads.count = 2000;
    MixShape far;
    far.write = 0.0;
    far.count = 600;
    traffic_.set_limits(64, 64);
    traffic_.set_source(0, mix(h.seed(), 0, writes));
    traffic_.set_source(1, mix(h.seed(), 1, reads));
    traffic_.set_source(2, mix(h.seed(), 2, reads));
    traffic_.set_source(3, mix(h.seed(), 3, far));
    settle(h, 200000, "random forwards");
    bursts(h, draw);
  }

  // Port 3 keeps one or two row-miss reads of PC0 eligible, so writes stay queued and every
  // forward waits behind DRAM data for about RL. Port 0 writes 36 blocks of PC0 with full strobes,
  // and once their B has returned ports 1 and 2 read them all at one beat per cycle each. That is
  // two forwards per cycle from two ports, more than the buffer takes before the DRAM data returns,
  // so the credit count must stop the forwards in consecutive cycles of two.
  void bursts(Harness& h, Draw& draw) {
    static constexpr int kRounds = 12;
    static constexpr int kBlocks = 36;
    AddressMap map = AddressMap::defaults();
    auto active = std::make_shared<bool>(false);
    auto far = std::make_shared<Draw>(h.seed() * 17 + 5);
    Source misses = [active, far](Access& access) {
      if (!*active) return false;
      access = read_access(uint8_t(far->below(kIdCount)), block_address(far->below(uint64_t(1) << 25) & ~uint64_t(1)));
      access.gap = 1;
      return true;
    };
    traffic_.clear_sources();
    dfi_.on_column = [this](const DramCommand& command, int row) {
      if (command.op != DramOp::kRd || row < 0) return;
      uint32_t location = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 |
                          uint32_t(command.col);
      if (pool_.count(location)) {
        pool_reads_++;
      } else if (window_) {
        other_reads_++;
      }
    };

    unsigned reached = 0;
    for (int round = 0; round < kRounds; round++) {
      *active = true;
      traffic_.set_source(3, misses);
      pool_.clear();
      pool_reads_ = 0;
      other_reads_ = 0;
      std::vector<uint32_t> blocks;
      while (blocks.size() < size_t(kBlocks)) {
        uint32_t addr = block_address(draw.below(uint64_t(1) << 25) & ~uint64_t(1));
        if (pool_.insert(map.location(addr)).second) blocks.push_back(addr);
      }
      cycles(h, 20);
      for (uint32_t addr : blocks) h.axi(0).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block());
      for (int i = 0; i < 2000 && !h.axi(0).idle(); i++) cycles(h, 1);
      cycles(h, draw.below(3));

      uint64_t start = h.cycle();
      window_ = true;
      for (int i = 0; i < kBlocks; i++) h.axi(1 + i % 2).read_incr(uint8_t(draw.below(kIdCount)), blocks[size_t(i)], 1);
      for (int i = 0; i < 4000 && !(h.axi(1).idle() && h.axi(2).idle()); i++) {
        cycles(h, 1);
        if (h.cycle() == start + 24) window_ = false;
      }
      uint64_t took = h.cycle() - start;
      window_ = false;
      *active = false;
      settle(h, 20000, "forward burst");
      cycles(h, 300);

      uint64_t forwarded = uint64_t(kBlocks) - std::min<uint64_t>(pool_reads_, kBlocks);
      h.note("forward burst %d: %llu of %d reads forwarded, %llu other RDs of PC0 in their first 24 cycles, done in %llu "
             "cycles", round, (unsigned long long)forwarded, kBlocks, (unsigned long long)other_reads_,
             (unsigned long long)took);
      if (forwarded >= 32 && other_reads_ >= 4) reached++;
    }
    // Resets and back-pressure of the disturbed variant can break up a burst, so only the plain
    // test must reach the condition.
    if (disturbances_ == 0) {
      expect(h, reached >= kRounds / 2, "only %u of %d bursts forwarded at least 32 reads behind DRAM reads", reached,
             kRounds);
    }
  }

  std::set<uint32_t> pool_;
  uint64_t pool_reads_ = 0;
  uint64_t other_reads_ = 0;
  bool window_ = false;
  uint64_t budget() const override { return 600000; }
};
SBM_REGISTER_TEST("fwd_credit_long_rl", FwdCreditLongRl);

// PARTIAL WRITE THEN READ, WRITE QUEUE LOW
// A lone partial write with a read of its block right behind it, so the only write batch trigger
// is the waiting read.
class RawPartialLowQueue : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    for (int round = 0; round < 40; round++) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
      int writer = int(draw.below(kNumPorts));
      int reader = int(draw.below(kNumPorts));
      traffic_.clear_sources();
      traffic_.set_source(writer, script({write_access(draw, uint8_t(draw.below(kIdCount)), addr, 0, draw.strobe() | 1u)}));
      if (reader == writer) {
        traffic_.set_source(writer, script({write_access(draw, 5, addr, 0, 0x0000ff00u), read_access(9, addr)}));
      } else {
        cycles(h, draw.below(4));
        traffic_.set_source(reader, script({read_access(uint8_t(draw.below(kIdCount)), addr)}));
      }
      settle(h, 12000, "read behind a lone partial write");
      cycles(h, draw.below(300));
    }
  }
};
SBM_REGISTER_TEST("raw_partial_low_queue", RawPartialLowQueue);

// FULL WRITE BEHIND AN OLDER READ OF THE BLOCK
// Read R1 of block X waits in the read queue behind older row misses of its bank. A full write W
// to X then returns its B, and read R2 of X follows. R1 is still unissued, so R2 may not be
// forwarded and waits for W. Ports 1 to 3 keep reads of three banks eligible all the time and
// nothing else writes, so only the RAW trigger can start the write batch that W needs.
class RawFullBehindOlderRead : public CheckedTest {
  void run(Harness& h) override {
    init(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    AddressMap map = AddressMap::defaults();

    // Block and banks
    int pc = int(draw.below(kNumPc));
    int banks[3];
    banks[0] = int(draw.below(kNumBanks));
    do banks[1] = int(draw.below(kNumBanks)); while (banks[1] == banks[0]);
    do banks[2] = int(draw.below(kNumBanks)); while (banks[2] == banks[0] || banks[2] == banks[1]);
    int row = int(draw.below(kNumRows));
    uint32_t block = page_address(pc, banks[0], row, int(draw.below(kNumCols)));
    target_ = map.location(block);
    dfi_.on_column = [this](const DramCommand& command, int open_row) {
      if (open_row < 0) return;
      uint32_t location = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(open_row) << 5 |
                          uint32_t(command.col);
      if (location != target_) return;
      if (command.op == DramOp::kRd) reads_.push_back(command.cycle);
      if (command.op == DramOp::kWr) writes_.push_back(command.cycle);
    };

    // Older value of X in the DRAM
    h.axi(0).write_block(4, block, draw.block());
    settle(h, 4000, "first write of the block");
    for (int i = 0; i < 4000 && writes_.empty(); i++) cycles(h, 1);
    expect(h, writes_.size() == 1, "first write of the block did not reach the DRAM");
    reads_.clear();
    writes_.clear();

    // Row misses on three banks
    traffic_.set_limits(16, 16);
    for (int p = 1; p < kNumPorts; p++) {
      auto d = std::make_shared<Draw>(h.seed() * 11 + uint64_t(p));
      int bank = banks[p - 1];
      traffic_.set_source(p, [=](Access& access) {
        int other = int(d->below(kNumRows));
        if (other == row) other ^= 1;
        access = read_access(uint8_t(d->below(kIdCount)), page_address(pc, bank, other, int(d->below(kNumCols))));
        return true;
      });
    }
    cycles(h, 400);

    // R1, then W once R1 is queued, then R2 after W's B
    first_read_ = h.axi(0).read_incr(1, block, 1);
    for (int i = 0; i < 200 && !first_ar_; i++) cycles(h, 1);
    cycles(h, 10);
    write_ = h.axi(0).write_block(2, block, draw.block());
    for (int i = 0; i < 400 && !write_b_; i++) cycles(h, 1);
    expect(h, write_b_ != 0, "no B for the full write within 400 cycles");
    second_read_ = h.axi(0).read_incr(3, block, 1);

    // Steady reads while R2 waits
    uint64_t bound = kLatencyBound + uint64_t(h.dram().read_delay() + 3) / 4;
    for (uint64_t i = 0; i < bound + 200 && !second_r_; i++) cycles(h, 1);
    traffic_.stop();
    settle(h, 40000, "reads after the stream");

    // Case created
    expect(h, first_ar_ && write_b_ && second_ar_ && first_ar_ < write_b_ && write_b_ < second_ar_,
           "AR of R1 (cycle %llu), B of W (cycle %llu) and AR of R2 (cycle %llu) out of order",
           (unsigned long long)first_ar_, (unsigned long long)write_b_, (unsigned long long)second_ar_);
    expect(h, !reads_.empty() && reads_.front() > second_ar_ + 8,
           "R1 was not waiting unissued when R2 entered: first RD of the block at cycle %llu, AR of R2 at cycle %llu",
           reads_.empty() ? 0ull : (unsigned long long)reads_.front(), (unsigned long long)second_ar_);

    // R2 waited for W and read the DRAM
    expect(h, reads_.size() == 2 && writes_.size() == 1 && writes_.front() < reads_.back(),
           "expected RD, WR and RD of the block with the last RD after the WR, saw %zu RD and %zu WR",
           reads_.size(), writes_.size());
    uint64_t latency = second_r_ ? second_r_ - second_ar_ : h.cycle() - second_ar_;
    expect(h, second_r_ && latency <= bound, "R2 took %llu cycles from AR with reads eligible throughout, bound %llu",
           (unsigned long long)latency, (unsigned long long)bound);
    h.note("R1 AR %llu, W B %llu, R2 AR %llu, RDs of the block %zu (first at %llu), WR at %llu, R2 latency %llu",
           (unsigned long long)first_ar_, (unsigned long long)write_b_, (unsigned long long)second_ar_, reads_.size(),
           reads_.empty() ? 0ull : (unsigned long long)reads_.front(),
           writes_.empty() ? 0ull : (unsigned long long)writes_.front(), (unsigned long long)latency);
  }

  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override {
    if (port != 0) return;
    if (burst.serial == first_read_) first_ar_ = cycle;
    if (burst.serial == second_read_) second_ar_ = cycle;
  }
  void on_b(uint64_t cycle, int port, uint8_t, uint8_t, const AxiWriteBurst* burst) override {
    if (port == 0 && burst && burst->serial == write_) write_b_ = cycle;
  }
  void on_r(uint64_t cycle, int port, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst* burst,
            int) override {
    if (port == 0 && burst && burst->serial == second_read_) second_r_ = cycle;
  }

  uint32_t target_ = 0;
  std::vector<uint64_t> reads_;
  std::vector<uint64_t> writes_;
  uint64_t first_read_ = 0;
  uint64_t second_read_ = 0;
  uint64_t write_ = 0;
  uint64_t first_ar_ = 0;
  uint64_t second_ar_ = 0;
  uint64_t write_b_ = 0;
  uint64_t second_r_ = 0;
};
SBM_REGISTER_TEST("raw_full_behind_older_read", RawFullBehindOlderRead);

// RESET WITH AN ACCESS IN THE FIRST CYCLE
// Resets the controller, then reads STATUS on the APB and raises a read and a write on every port
// in the first cycle after the reset. The AXI requests must wait for a new initialization, which
// expect_none_accepted() checks later.
class ResetTest : public CheckedTest {
 protected:
  uint32_t reset_with_first_access(Harness& h, Draw& draw, const std::vector<uint32_t>& pool) {
    h.reset(int(draw.below(12)) + 1);
    uint64_t released = h.cycle();
    traffic_.clear_sources();
    for (int p = 0; p < kNumPorts; p++) {
      h.axi(p).read_incr(uint8_t(p), pool[draw.below(pool.size())], 1);
      h.axi(p).write_block(uint8_t(p + 8), pool[draw.below(pool.size())], draw.block());
    }
    handshakes_ = accepted();
    uint32_t status = 0xffffffffu;
    bool error = h.apb_read(reg::kStatus, status);
    expect(h, h.cycle() == released + 2, "APB read in the first cycle after reset took %llu cycles",
           (unsigned long long)(h.cycle() - released));
    expect(h, !error, "STATUS read after reset gave PSLVERR");
    return status;
  }

  void expect_none_accepted(Harness& h) {
    expect(h, accepted() == handshakes_, "AXI handshakes accepted before initialization");
  }

 private:
  uint64_t accepted() {
    uint64_t count = 0;
    for (int p = 0; p < kNumPorts; p++) {
      count += harness().axi(p).aw_count() + harness().axi(p).w_count() + harness().axi(p).ar_count();
    }
    return count;
  }

  uint64_t handshakes_ = 0;
};

// RESET IN MID-TRAFFIC
// Reset lands in mid-traffic three times. In the first cycle after reset the test starts an APB
// read and raises AXI requests, which must wait for INIT_DONE. Data written before a reset reads
// back as zero.
class ResetMidTraffic : public ResetTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool = random_pool(draw, 32);
    MixShape shape;
    shape.pool = pool;
    shape.max_len = 3;
    for (int round = 0; round < 3; round++) {
      if (round == 2) h.set_init_auto_start(true);
      if (round == 0) {
        init(h);
      } else if (round == 1) {
        h.start_init();
        h.wait_init_done();
      } else {
        h.wait_init_done();
      }
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round), p, shape));
      cycles(h, 1500 + draw.below(1500));

      uint32_t status = reset_with_first_access(h, draw, pool);
      expect(h, (status & reg::kStatusInitDone) == 0, "STATUS after reset reads 0x%x", status);
      cycles(h, 200);
      expect_none_accepted(h);
    }
    h.set_init_auto_start(false);
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + 99, p, shape));
    cycles(h, 2000);
    for (int p = 0; p < kNumPorts; p++) {
      MixShape reads = shape;
      reads.write = 0;
      reads.count = 64;
      traffic_.set_source(p, mix(h.seed() + 77, p, reads));
    }
  }
};
SBM_REGISTER_TEST("reset_mid_traffic", ResetMidTraffic);

// RESET IN SELF-REFRESH AND DURING SR ENTRY
// Reset lands once while the channel sits in self-refresh and once while the SR_REQ drain is still
// running under traffic. In the first cycle after each reset the test reads STATUS and raises a
// read and a write on every port, which must wait for the new initialization. Reads of blocks
// written before the reset return zero.
class ResetSelfRefresh : public ResetTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool = random_pool(draw, 64);
    MixShape shape;
    shape.pool = pool;
    shape.max_len = 3;
    init(h);

    for (int round = 0; round < 2; round++) {
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 4 + uint64_t(round), p, shape));
      cycles(h, 1000 + draw.below(1000));
      if (round == 0) {
        traffic_.stop();
        settle(h, 20000, "traffic before SR_REQ");
      }
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      if (round == 0) {
        bool entered = h.wait_until([&h] { return h.dram().in_self_refresh(); }, kSelfRefreshBound + 200);
        expect(h, entered, "no SRE within %llu cycles of SR_REQ on an idle channel", (unsigned long long)kSelfRefreshBound);
        cycles(h, 200 + draw.below(2000));
      } else {
        cycles(h, 2 + draw.below(40));
      }

      uint32_t status = reset_with_first_access(h, draw, pool);
      expect(h, status == 0, "STATUS after reset reads 0x%x, expected 0", status);
      expect(h, !h.dram().in_self_refresh(), "DRAM model still in self-refresh after reset");
      cycles(h, 100);
      expect_none_accepted(h);
      h.start_init();
      if (!h.wait_init_done()) throw TestAbort{"initialization after reset did not complete"};
      settle(h, 20000, "accesses of the first cycle after reset");
    }

    for (int p = 0; p < kNumPorts; p++) {
      MixShape reads = shape;
      reads.write = 0.3;
      reads.count = 64;
      traffic_.set_source(p, mix(h.seed() + 55, p, reads));
    }
  }

  uint64_t budget() const override { return 200000; }
};
SBM_REGISTER_TEST("reset_self_refresh", ResetSelfRefresh);

// DISTURBED VARIANTS
// The random tests again with every disturbance that each lacks of its own: resets in mid-traffic,
// error bursts, back-pressure and register writes under traffic.
constexpr unsigned kAllDisturbances = kResets | kErrors | kBackpressure | kRegisterWrites;

using RandomMixStress = Disturbed<RandomMix, kAllDisturbances>;
SBM_REGISTER_TEST("random_mix_stress", RandomMixStress);

using BackpressureStress = Disturbed<Backpressure, kResets | kErrors | kRegisterWrites>;
SBM_REGISTER_TEST("backpressure_stress", BackpressureStress);

using QosUrgentMixStress = Disturbed<QosUrgentMix, kAllDisturbances>;
SBM_REGISTER_TEST("qos_urgent_mix_stress", QosUrgentMixStress);

using AxiErrorsStress = Disturbed<AxiErrors, kResets | kBackpressure | kRegisterWrites>;
SBM_REGISTER_TEST("axi_errors_stress", AxiErrorsStress);

using StreamingStress = Disturbed<Streaming, kAllDisturbances>;
SBM_REGISTER_TEST("streaming_stress", StreamingStress);

using LocalityStress = Disturbed<Locality, kAllDisturbances>;
SBM_REGISTER_TEST("locality_stress", LocalityStress);

using RawForwardStress = Disturbed<RawForward, kAllDisturbances>;
SBM_REGISTER_TEST("raw_forward_stress", RawForwardStress);

using WawCrossPortStress = Disturbed<WawCrossPort, kAllDisturbances>;
SBM_REGISTER_TEST("waw_cross_port_stress", WawCrossPortStress);

using RawPartialOrderStress = Disturbed<RawPartialOrder, kAllDisturbances>;
SBM_REGISTER_TEST("raw_partial_order_stress", RawPartialOrderStress);

using SameIdReadMonotonicStress = Disturbed<SameIdReadMonotonic, kAllDisturbances>;
SBM_REGISTER_TEST("same_id_read_monotonic_stress", SameIdReadMonotonicStress);

using AxiBurstsStress = Disturbed<AxiBursts, kAllDisturbances>;
SBM_REGISTER_TEST("axi_bursts_stress", AxiBurstsStress);

using FwdSlotReuseStress = Disturbed<FwdSlotReuse, kAllDisturbances>;
SBM_REGISTER_TEST("fwd_slot_reuse_stress", FwdSlotReuseStress);

// A reset loads the default timing set, so the initialization after it programs RL 63 again
using FwdCreditLongRlStress = Disturbed<FwdCreditLongRl, kAllDisturbances>;
SBM_REGISTER_TEST("fwd_credit_long_rl_stress", FwdCreditLongRlStress);

// Resets of its own only, because a reset of the disturbances could open the ports while the test
// checks that nothing is accepted before initialization.
using ResetMidTrafficStress = Disturbed<ResetMidTraffic, kErrors | kBackpressure | kRegisterWrites>;
SBM_REGISTER_TEST("reset_mid_traffic_stress", ResetMidTrafficStress);

// ROW-HAMMER VARIANTS
// T 4 and a window of 2 tREFI meet the sizing rule, and the rows of the shared pools still reach T,
// so mitigations meet every kind of traffic, the disturbances included.
using RhRandomMix = RowHammered<RandomMix, 4, 2>;
SBM_REGISTER_TEST("rh_random_mix", RhRandomMix);

using RhRandomMixStress = RowHammered<RandomMixStress, 4, 2>;
SBM_REGISTER_TEST("rh_random_mix_stress", RhRandomMixStress);

using RhBackpressureStress = RowHammered<BackpressureStress, 4, 2>;
SBM_REGISTER_TEST("rh_backpressure_stress", RhBackpressureStress);

using RhLocalityStress = RowHammered<LocalityStress, 4, 2>;
SBM_REGISTER_TEST("rh_locality_stress", RhLocalityStress);

using RhQosUrgentMixStress = RowHammered<QosUrgentMixStress, 4, 2>;
SBM_REGISTER_TEST("rh_qos_urgent_mix_stress", RhQosUrgentMixStress);

}  // namespace
}  // namespace sbm
