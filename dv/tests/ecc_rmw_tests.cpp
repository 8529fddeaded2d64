#include <algorithm>
#include <array>
#include <map>
#include <set>
#include <vector>

#include "ecc_test.h"

namespace sbm {
namespace {

// Pages of one pseudo-channel away from a bank, for read streams that keep reads eligible
std::vector<std::array<int, 3>> other_pages(Draw& draw, int pc, int bank, size_t count) {
  std::vector<std::array<int, 3>> pages;
  while (pages.size() < count) {
    int other = int(draw.below(kNumBanks));
    if (other == bank) continue;
    pages.push_back({pc, other, kScrubRows + int(draw.below(kNumRows - kScrubRows))});
  }
  return pages;
}

int random_row(Draw& draw) { return kScrubRows + int(draw.below(kNumRows - kScrubRows)); }

// SAME-CYCLE WRITES
// Two ports write one block with W handshakes in the same cycle, so the writes can take both
// insert lanes of one cycle: full and partial in either lane, two partial writes, and two full
// writes. A third port reads the block after both B, and once more later.
class EccSameCycleWrites : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 96);
    write_blocks(h, blocks, draw);
    const bool kinds[4][2] = {{true, false}, {false, true}, {false, false}, {true, true}};
    for (size_t index = 0; index < blocks.size(); index++) {
      const bool* full = kinds[index % 4];
      int first = int(draw.below(kNumPorts));
      int second = (first + 1 + int(draw.below(kNumPorts - 1))) % kNumPorts;
      int reader = 0;
      while (reader == first || reader == second) reader++;
      uint64_t a = h.axi(first).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(),
                                            full[0] ? 0xffffffffu : partial_strobe(draw));
      uint64_t b = h.axi(second).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(),
                                             full[1] ? 0xffffffffu : partial_strobe(draw));
      wait_for(h, [&] { return responded(a) && responded(b); }, 5000, "two writes of one cycle");
      h.axi(reader).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
      cycles(h, draw.below(8));
    }
    settle(h, 100000, "writes of one cycle");
    read_blocks(h, blocks, 1);
  }
};
SBM_REGISTER_TEST("ecc_same_cycle_writes", EccSameCycleWrites);

// RMW ENTRIES HELD (E2)
// Eight partial writes of PC0 hold every RMW buffer entry below the high watermark while ports 1
// to 3 stream reads to other banks of PC0, so reads stay eligible and no idle or watermark batch
// starts. A ninth partial write waits at port 0 for an entry, and a read of its block issued after
// its B waits on it. Both must complete while the stream runs.
class EccRmwEntriesHeld : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    for (int round = 0; round < 6; round++) {
      std::vector<uint32_t> blocks = distinct_blocks(draw, 9, 0);
      write_blocks(h, blocks, draw);
      int bank = location_bank(location(blocks[8]));
      auto pages = other_pages(draw, 0, bank, 6);
      for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, page_reads(h.seed() * 131 + uint64_t(round * 7 + p), pages));
      cycles(h, 300);

      uint64_t ninth = 0;
      for (uint32_t addr : blocks) ninth = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), partial_strobe(draw));
      cycles(h, draw.below(12));
      uint64_t early = h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), blocks[8], 1);
      wait_for(h, [&] { return responded(ninth); }, 20000, "B of the ninth partial write under the read stream");
      uint64_t waiting = h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), blocks[8], 1);
      wait_for(h, [&] { return returned(early) && returned(waiting); }, 20000,
               "reads of the ninth partial write's block under the read stream");

      for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, nullptr);
      settle(h, 50000, "end of the read stream");
    }
  }
};
SBM_REGISTER_TEST("ecc_rmw_entries_held", EccRmwEntriesHeld);

// RAW BATCH FOR AN UNISSUABLE WRITE (E2)
// A partial write P to bank b is queued behind older reads of other rows of b, so its RMW read
// waits in the read queue, and a read of P's block issued after P's B waits on P. A write batch
// started for that read would find no issuable write, and the RMW read needs a read batch.
class EccRawBatchUnissuable : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    for (int round = 0; round < 12; round++) {
      int pc = int(draw.below(kNumPc));
      int bank = int(draw.below(kNumBanks));
      std::vector<std::array<int, 3>> misses;
      for (int k = 0; k < 8; k++) misses.push_back({pc, bank, random_row(draw)});
      bool stream = round % 2 == 1;
      for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, page_reads(h.seed() * 17 + uint64_t(round * 5 + p), misses));
      cycles(h, 40 + draw.below(60));

      uint32_t target = page_address(pc, bank, random_row(draw), int(draw.below(kNumCols)));
      uint64_t write = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), target, draw.block(), partial_strobe(draw));
      wait_for(h, [&] { return responded(write); }, 20000, "B of the partial write");
      uint64_t read = h.axi(1).read_incr(uint8_t(draw.below(kIdCount)), target, 1);
      if (!stream) {
        for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, nullptr);
      }
      wait_for(h, [&] { return returned(read); }, 20000, "read waiting on a partial write whose RMW read is queued");
      for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, nullptr);
      settle(h, 50000, "end of the round");
    }
  }
};
SBM_REGISTER_TEST("ecc_raw_batch_unissuable", EccRawBatchUnissuable);

// BYPASS LIMIT ON A READ WAITING FOR A PARTIAL WRITE (E3)
// Ports 1 and 2 keep 16 reads each on one page of bank b of PC0. Port 0 writes a block of b at
// another row with a partial strobe and reads it back after the B, so the read waits on the write
// while hits take it to the bypass limit. Port 3 reads the same row now and then.
class EccBypassLimitPartial : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    latency_.set_enabled(true);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, 8));
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = random_row(draw);
    traffic_.set_limits(16, 16);
    for (int p = 1; p < 3; p++) traffic_.set_source(p, page_reads(h.seed() * 29 + uint64_t(p), {{0, bank, row}}));
    cycles(h, 500);
    for (int round = 0; round < 40; round++) {
      int other = random_row(draw);
      if (other == row) continue;
      uint32_t target = page_address(0, bank, other, int(draw.below(kNumCols)));
      uint64_t write = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), target, draw.block(), partial_strobe(draw));
      if (round % 3 == 0) h.axi(3).read_incr(uint8_t(draw.below(kIdCount)), target, 1);
      wait_for(h, [&] { return responded(write); }, 20000, "B of the partial write under page hits");
      uint64_t read = h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), target, 1);
      wait_for(h, [&] { return returned(read); }, 20000, "read waiting on a partial write under page hits");
      cycles(h, draw.below(200));
    }
    traffic_.stop();
  }
};
SBM_REGISTER_TEST("ecc_bypass_limit_partial", EccBypassLimitPartial);

// FULL WRITE, PARTIAL WRITE AND READS OF ONE BLOCK UNDER A READ STREAM (M1)
// Port 0 writes block X in full and then partially, back to back, so the partial write's WAW wait
// names the full one. Port 1 reads X after the partial write's B. Ports 2 and 3 stream reads to
// other banks of X's pseudo-channel, so only a RAW batch that takes the full write can serve X.
class EccRawWawChain : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    for (int round = 0; round < 24; round++) {
      int pc = int(draw.below(kNumPc));
      int bank = int(draw.below(kNumBanks));
      auto pages = other_pages(draw, pc, bank, 6);
      for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, page_reads(h.seed() * 37 + uint64_t(round * 5 + p), pages));
      cycles(h, 200);
      uint32_t target = page_address(pc, bank, random_row(draw), int(draw.below(kNumCols)));
      uint8_t id = uint8_t(draw.below(kIdCount));
      h.axi(0).write_block(id, target, draw.block());
      uint64_t partial = h.axi(0).write_block(uint8_t(round % 2 ? id : draw.below(kIdCount)), target, draw.block(), partial_strobe(draw));
      wait_for(h, [&] { return responded(partial); }, 20000, "B of the partial write");
      std::vector<uint64_t> reads;
      for (int k = 0; k < 3; k++) reads.push_back(h.axi(1).read_incr(uint8_t(draw.below(kIdCount)), target, 1));
      wait_for(h, [&] { return std::all_of(reads.begin(), reads.end(), [&](uint64_t s) { return returned(s); }); }, 20000,
               "reads waiting on a partial write behind a full one, under a read stream");
      for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, nullptr);
      settle(h, 50000, "end of the round");
    }
  }
};
SBM_REGISTER_TEST("ecc_raw_waw_chain", EccRawWawChain);

// READ QUEUE FULL OF READS WAITING ON PARTIAL WRITES (M6)
// One to eight partial writes of one pseudo-channel, then every port sends 32 reads of their
// blocks a few cycles after the last W, so host reads fill the read queue and wait on the writes,
// whose RMW reads must still enter.
class EccRmwReadQueueFull : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    for (int round = 0; round < 12; round++) {
      int pc = round % kNumPc;
      size_t count = 1 + draw.below(8);
      std::vector<uint32_t> blocks = distinct_blocks(draw, count, pc);
      write_blocks(h, blocks, draw);
      for (size_t k = 0; k < count; k++) {
        h.axi(int(k % kNumPorts)).write_block(uint8_t(draw.below(kIdCount)), blocks[k], draw.block(), partial_strobe(draw));
      }
      cycles(h, 2 + draw.below(6));
      for (int p = 0; p < kNumPorts; p++) {
        for (int k = 0; k < 32; k++) h.axi(p).read_incr(uint8_t(draw.below(kIdCount)), blocks[draw.below(count)], 1);
      }
      settle(h, 50000, "reads filling the read queue behind partial writes");
    }
  }
};
SBM_REGISTER_TEST("ecc_rmw_read_queue_full", EccRmwReadQueueFull);

// WRITE INSERTED IN THE CYCLE ITS MATCH ISSUES (M9, M10)
// Port 0 writes block X, and port 1 writes X again 0 to 47 cycles later, on a quiet channel, so the
// second write and its RMW read are inserted in, just before and just after the cycle in which
// the first write issues. The first write is full or partial, the second partial, full or without
// strobes. Port 2 then reads X after both B.
class EccRmwWriteIssueSameCycle : public EccTest {
 public:
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    dfi_.on_column = [this](const DramCommand& command, int row) {
      if (command.op != DramOp::kWr) return;
      uint32_t where = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 | uint32_t(command.col);
      if (where == target_ && !first_write_) first_write_ = command.cycle;
    };
    std::map<int64_t, unsigned> offsets;
    for (int variant = 0; variant < 6; variant++) {
      for (int delay = 0; delay < 48; delay++) {
        uint32_t addr = distinct_blocks(draw, 1)[0];
        write_blocks(h, {addr}, draw);
        target_ = location(addr);
        first_write_ = 0;
        uint32_t first = variant < 3 ? 0xffffffffu : partial_strobe(draw);
        uint32_t second = variant % 3 == 0 ? partial_strobe(draw) : variant % 3 == 1 ? 0xffffffffu : 0;
        uint64_t a = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), first);
        cycles(h, uint64_t(delay));
        uint64_t b = h.axi(1).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), second);
        uint64_t second_at = h.cycle();
        wait_for(h, [&] { return responded(a) && responded(b); }, 5000, "two writes of one block");
        h.axi(2).read_incr(uint8_t(draw.below(kIdCount)), addr, 1);
        settle(h, 20000, "writes of one block around an issue");
        if (first_write_) offsets[int64_t(first_write_) - int64_t(second_at)]++;
      }
    }
    // The sweep must place the second write both well before and well after the first one's WR
    int64_t lowest = offsets.empty() ? 0 : offsets.begin()->first;
    int64_t highest = offsets.empty() ? 0 : offsets.rbegin()->first;
    h.note("second write's W handshake to the first write's WR on the DFI: %lld to %lld cycles over %zu offsets",
           (long long)lowest, (long long)highest, offsets.size());
    expect(h, lowest <= 0 && highest >= 12, "the sweep spans %lld to %lld cycles from the second W to the first WR",
           (long long)lowest, (long long)highest);
  }

 private:
  uint32_t target_ = 0;
  uint64_t first_write_ = 0;
};
SBM_REGISTER_TEST("ecc_rmw_write_issue_same_cycle", EccRmwWriteIssueSameCycle);

// ERRORS MET BY RMW READS
// Every codeword bit of every word flipped once, and paired with another bit, in written blocks,
// then a partial write of each block. A corrected word is merged and written clean, an
// uncorrectable word that the strobe does not cover is written poisoned, and one that it covers is
// written clean. The counters and the log must show the RMW reads as the source, and reads of the
// blocks must then give what the merged and poisoned words decode to.
class EccRmwErrors : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<FlipCase> cases;
    for (int word = 0; word < kBlockWords; word++) {
      for (int bit = 0; bit < kCodewordBits; bit++) {
        cases.push_back({word, bit, -1});
        cases.push_back({word, bit, (bit + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits});
      }
    }
    std::vector<uint32_t> blocks = distinct_blocks(draw, cases.size());
    write_blocks(h, blocks, draw);
    std::vector<uint32_t> strobes;
    for (size_t index = 0; index < cases.size(); index++) {
      Block data_xor;
      uint32_t check_xor;
      flip_pattern(cases[index], data_xor, check_xor);
      flip(h, blocks[index], data_xor, check_xor);
      uint32_t word_bytes = 0xffu << (8 * cases[index].word);
      uint32_t strobe = partial_strobe(draw);
      switch (index % 3) {
        case 0:
          strobe |= word_bytes;
          break;
        case 1:
          strobe &= ~word_bytes;
          break;
        default:
          strobe = (strobe & ~word_bytes) | (word_bytes & (0x01010101u << draw.below(8)));
          break;
      }
      if (strobe == 0xffffffffu) strobe &= ~(0xffu << (8 * ((cases[index].word + 1) % kBlockWords)));
      if (strobe == 0) strobe = 0xffu << (8 * ((cases[index].word + 2) % kBlockWords));
      strobes.push_back(strobe);
    }
    clear_status(h);
    Mark writes = mark(h);
    for (size_t index = 0; index < blocks.size(); index++) {
      written_.erase(location(blocks[index]));
      h.axi(int(index % kNumPorts)).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), strobes[index]);
    }
    settle(h, 100000, "partial writes over flipped bits");
    wait_for(h, [&] { return std::all_of(blocks.begin(), blocks.end(), [&](uint32_t a) { return written_.count(location(a)) > 0; }); },
             20000, "partial writes reaching the DRAM");
    while (h.dram().data_in_flight()) cycles(h, 1);
    check_counters(h, writes, "RMW reads of flipped blocks");
    check_status(h, writes, false, "RMW reads of flipped blocks");
    size_t poisoned = 0;
    for (uint32_t addr : blocks) poisoned += ref_.poisoned(location(addr)) != 0;

    clear_status(h);
    Mark reads = mark(h);
    read_blocks(h, blocks, 1);
    check_counters(h, reads, "reads after the partial writes");
    check_status(h, reads, false, "reads after the partial writes");
    h.note("RMW errors: %zu blocks, %zu written with a poisoned word", blocks.size(), poisoned);
    expect(h, poisoned > 0 && poisoned < blocks.size(), "%zu of %zu blocks poisoned", poisoned, blocks.size());
  }
};
SBM_REGISTER_TEST("ecc_rmw_errors", EccRmwErrors);

// WRITE QUEUE FULL WITH PARTIAL WRITES WAITING
// The high watermark is set at the queue size, so writes pile up while reads stream. Every port
// writes a shared pool of PC0 blocks, half of the writes partial, and reads it, so the write queue
// fills with full writes, every RMW entry is held and partial writes wait at the ports.
class EccWriteQueueFullPartial : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    h.apb_write_ok(reg::kWatermark, reg::watermark(56, 64));
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = distinct_blocks(draw, 96, 0);
    shape.write = 0.7;
    shape.partial = 0.5;
    shape.max_len = 0;
    shape.count = 700;
    traffic_.set_limits(32, 64);
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + 5, p, shape));
    settle(h, 150000, "writes filling the write queue");
    for (size_t index = 0; index < shape.pool.size(); index++) {
      h.axi(int(index % kNumPorts)).read_incr(uint8_t(draw.below(kIdCount)), shape.pool[index], 1);
    }
  }
};
SBM_REGISTER_TEST("ecc_wq_full_partial", EccWriteQueueFullPartial);

// RMW BUFFER FULL
// Every port sends 24 partial writes to distinct blocks of one pseudo-channel as fast as the
// port takes them, so partial writes wait at the ports for RMW entries, and reads each block after
// its B from another port. Half the rounds run with random valid and ready gaps.
class EccRmwBufferFull : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    for (int round = 0; round < 4; round++) {
      AxiKnobs knobs;
      if (round % 2) {
        knobs.w_valid = 0.7;
        knobs.bready = 0.5;
        knobs.rready = 0.5;
      }
      this->knobs(h, knobs);
      int pc = round % kNumPc;
      std::vector<uint32_t> blocks = distinct_blocks(draw, 96, pc);
      write_blocks(h, blocks, draw);
      std::vector<uint64_t> writes;
      for (size_t index = 0; index < blocks.size(); index++) {
        writes.push_back(h.axi(int(index % kNumPorts)).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(),
                                                                   partial_strobe(draw)));
      }
      std::vector<bool> read(blocks.size(), false);
      size_t left = blocks.size();
      uint64_t end = h.cycle() + 50000;
      while (left && h.cycle() < end) {
        for (size_t index = 0; index < blocks.size(); index++) {
          if (read[index] || !responded(writes[index])) continue;
          h.axi(int((index + 1) % kNumPorts)).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
          read[index] = true;
          left--;
        }
        cycles(h, 1);
      }
      expect(h, left == 0, "round %d: %zu partial writes got no B within 50,000 cycles", round, left);
      settle(h, 50000, "reads behind the partial writes");
    }
    knobs(h, AxiKnobs());
  }
};
SBM_REGISTER_TEST("ecc_rmw_buffer_full", EccRmwBufferFull);

// ECC_CTRL UNDER RMW TRAFFIC
// While partial and full writes and reads run, writes of ECC_CTRL that would clear EN get PSLVERR
// and leave it set, and the interrupt enables change freely. The DRAM stays in ECC mode and every
// write is still checked.
class EccCtrlLocked : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    MixShape shape;
    shape.pool = distinct_blocks(draw, 48);
    shape.partial = 0.5;
    shape.count = 300;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + 11, p, shape));
    uint64_t checked = h.dram().ecc_writes_checked();
    for (int k = 0; k < 12; k++) {
      cycles(h, 100 + draw.below(400));
      uint32_t enables = uint32_t(draw.below(4)) << 4;
      bool refused = h.apb_write(reg::kEccCtrl, enables);
      uint32_t ctrl = h.apb_read(reg::kEccCtrl);
      expect(h, refused && (ctrl & reg::kEccCtrlEn), "ECC_CTRL write clearing EN under traffic: PSLVERR %d, reads 0x%x",
             refused, ctrl);
      bool error = h.apb_write(reg::kEccCtrl, reg::kEccCtrlEn | enables);
      ctrl = h.apb_read(reg::kEccCtrl);
      expect(h, !error && ctrl == (reg::kEccCtrlEn | enables), "ECC_CTRL interrupt enables 0x%x under traffic: PSLVERR %d, reads 0x%x",
             enables, error, ctrl);
    }
    settle(h, 100000, "traffic with ECC_CTRL writes");
    expect(h, h.dram().ecc_mode() && h.dram().ecc_writes_checked() > checked, "ECC mode %d, %llu writes checked",
           h.dram().ecc_mode(), (unsigned long long)(h.dram().ecc_writes_checked() - checked));
    h.apb_write_ok(reg::kEccCtrl, reg::kEccCtrlEn);
  }
};
SBM_REGISTER_TEST("ecc_ctrl_locked_traffic", EccCtrlLocked);

// RESET IN MID-RMW
// Partial writes and reads run on a shared pool, and the reset lands 0 to 30 cycles after a
// partial write's W handshake, so RMW reads and merges are in flight. In the first cycle after
// reset each port raises a partial write and a read, which must wait for INIT_DONE and then run
// with ECC on. Initialization restarts by register write, then by init_auto_start.
class EccResetMidRmw : public EccTest {
 public:
  void on_w(uint64_t cycle, int, const AxiWriteBurst& burst, int beat) override {
    if (burst.strobe[size_t(beat)] != 0 && burst.strobe[size_t(beat)] != 0xffffffffu) last_partial_ = cycle;
  }

  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool = distinct_blocks(draw, 32);
    MixShape shape;
    shape.pool = pool;
    shape.partial = 0.6;
    for (int round = 0; round < 4; round++) {
      if (round == 0) {
        init_ecc(h);
      } else if (round % 2) {
        h.start_init();
        h.wait_init_done();
      } else {
        h.wait_init_done();
      }
      expect(h, h.dram().ecc_mode(), "round %d: the DRAM is not in ECC mode after initialization", round);
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round) * 3, p, shape));
      cycles(h, 800 + draw.below(1500));
      uint64_t mark = last_partial_;
      while (last_partial_ == mark) cycles(h, 1);
      cycles(h, draw.below(31));

      h.set_init_auto_start(round % 2 == 1);
      h.reset(int(draw.below(12)) + 1);
      traffic_.clear_sources();
      for (int p = 0; p < kNumPorts; p++) {
        h.axi(p).write_block(uint8_t(p + 8), pool[draw.below(pool.size())], draw.block(), partial_strobe(draw));
        h.axi(p).read_incr(uint8_t(p), pool[draw.below(pool.size())], 1);
      }
      uint32_t status = 0xffffffffu;
      bool error = h.apb_read(reg::kStatus, status);
      expect(h, !error && (status & reg::kStatusInitDone) == 0, "STATUS after reset reads 0x%x (PSLVERR %d)", status, error);
    }
    h.set_init_auto_start(false);
    h.wait_init_done();
    settle(h, 20000, "accesses of the first cycle after reset");
    read_blocks(h, pool, 2);
  }

 private:
  uint64_t last_partial_ = 0;
};
SBM_REGISTER_TEST("ecc_reset_mid_rmw", EccResetMidRmw);

// REFRESH URGENT ON A BANK WITH AN RMW READ
// Refresh may be postponed once only, ports 1 to 3 keep bank b of PC0 busy with hits to one row,
// and port 0 writes other rows of b partially and reads them back, so RMW reads wait on b when
// its refresh turns urgent. The DRAM model checks the refresh debt throughout.
class EccRefreshUrgentRmw : public EccTest {
  void run(Harness& h) override {
    refresh_.postpone_limit = 1;
    init_ecc(h);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = random_row(draw);
    for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, page_reads(h.seed() * 43 + uint64_t(p), {{0, bank, row}}));
    for (int k = 0; k < 80; k++) {
      uint32_t target = page_address(0, bank, random_row(draw), int(draw.below(kNumCols)));
      uint64_t write = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), target, draw.block(), partial_strobe(draw));
      wait_for(h, [&] { return responded(write); }, 20000, "B of a partial write to the busy bank");
      h.axi(0).read_incr(uint8_t(draw.below(kIdCount)), target, 1);
      cycles(h, 50 + draw.below(200));
    }
    traffic_.stop();
    h.note("refresh debt between %lld and %lld", (long long)h.dram().min_refresh_debt(), (long long)h.dram().max_refresh_debt());
  }
};
SBM_REGISTER_TEST("ecc_refresh_urgent_rmw", EccRefreshUrgentRmw);

// RANDOM MIX WITH PARTIAL WRITES
// Full and partial writes, narrow, WRAP and FIXED bursts and reads on a shared pool and anywhere.
// A few read-only blocks carry flipped bits. In the scrub variant the patrol scrub walks blocks of
// the pool while the ports use them. Every read is checked against the latency bound with ECC on,
// where its assumptions hold.
class EccRmwRandomMix : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    latency_.set_enabled(true);
    Draw draw(h.seed());
    flipped_ = distinct_blocks(draw, 8);
    write_blocks(h, flipped_, draw);
    for (size_t index = 0; index < flipped_.size(); index++) {
      FlipCase item{int(draw.below(kBlockWords)), int(draw.below(kCodewordBits)), -1};
      if (index % 2) item.second = (item.first + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits;
      Block data_xor;
      uint32_t check_xor;
      flip_pattern(item, data_xor, check_xor);
      flip(h, flipped_[index], data_xor, check_xor);
    }

    // The pool has blocks on the first rows of the walk, which the scrub meets while ports use them
    MixShape shared;
    for (uint32_t where : distinct_blocks(draw, 48)) shared.pool.push_back(where);
    for (int k = 0; k < 16; k++) {
      int pc = k % kNumPc;
      uint32_t addr = page_address(pc, int(draw.below(kNumBanks)), 0, int(draw.below(kNumCols)));
      shared.pool.push_back(addr);
      scrub_.host.insert(location(addr));
    }
    shared.count = 500;
    shared.partial = 0.4;
    shared.narrow = 0.1;
    shared.wrap_fixed = 0.1;
    MixShape anywhere = shared;
    anywhere.pool.clear();
    anywhere.max_len = 7;
    if (scrub_interval_) {
      scrub_.mode = ScrubMode::kLoose;
      set_scrub_interval(h, scrub_interval_);
    }
    for (int p = 0; p < kNumPorts; p++) {
      auto first = mix(h.seed(), p, shared);
      auto second = mix(h.seed() + 1000, p, anywhere);
      auto toggle = std::make_shared<bool>(false);
      auto pick = std::make_shared<Draw>(port_seed(h.seed(), p) + 9);
      auto flipped = flipped_;
      std::set<uint32_t> avoid;
      for (uint32_t addr : flipped_) avoid.insert(location(addr));
      AddressMap map = ref_.map();
      traffic_.set_source(p, [=](Access& access) {
        if (pick->one_in(20)) {
          access = read_access(uint8_t(pick->below(kIdCount)), flipped[pick->below(flipped.size())]);
          return true;
        }
        for (int tries = 0; tries < 8; tries++) {
          *toggle = !*toggle;
          if (!(*toggle ? first(access) : second(access)) && !(*toggle ? second(access) : first(access))) return false;
          bool touches = false;
          for (unsigned beat = 0; beat <= access.address.len && access.write; beat++) {
            touches |= avoid.count(map.location(beat_address(access.address, beat))) > 0;
          }
          if (!touches) return true;
        }
        return false;
      });
    }
    settle(h, 300000, "random mix");
    if (scrub_interval_) {
      h.note("scrub reads followed on the DFI: %llu on PC0, %llu on PC1", (unsigned long long)scrub_.reads[0],
             (unsigned long long)scrub_.reads[1]);
      set_scrub_interval(h, 0);
    }
  }

  uint64_t budget() const override { return 500000; }

 protected:
  uint32_t scrub_interval_ = 0;
  std::vector<uint32_t> flipped_;
};
SBM_REGISTER_TEST("ecc_rmw_random_mix", EccRmwRandomMix);

using EccRmwRandomMixStress = Disturbed<EccRmwRandomMix, kResets | kErrors | kBackpressure | kRegisterWrites>;
SBM_REGISTER_TEST("ecc_rmw_random_mix_stress", EccRmwRandomMixStress);

class EccScrubRandomMix : public EccRmwRandomMix {
 public:
  EccScrubRandomMix() { scrub_interval_ = 40; }
};
SBM_REGISTER_TEST("ecc_scrub_random_mix", EccScrubRandomMix);

// Row-hammer variants, with RMW reads, scrubs and their ACTs counted like host ACTs
using RhEccScrubRandomMix = RowHammered<EccScrubRandomMix, 4, 2>;
SBM_REGISTER_TEST("rh_ecc_scrub_random_mix", RhEccScrubRandomMix);

using RhEccRmwRandomMixStress = RowHammered<EccRmwRandomMixStress, 4, 2>;
SBM_REGISTER_TEST("rh_ecc_rmw_random_mix_stress", RhEccRmwRandomMixStress);

}  // namespace
}  // namespace sbm
