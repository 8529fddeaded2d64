#include <algorithm>
#include <array>
#include <functional>
#include <string>
#include <map>
#include <set>
#include <vector>

#include "ecc_test.h"

namespace sbm {
namespace {

uint32_t location_address(uint32_t where) {
  return page_address(location_pc(where), location_bank(where), location_row(where), location_col(where));
}

int host_row(Draw& draw) { return kScrubRows + int(draw.below(kNumRows - kScrubRows)); }

// Pages outside the walk rows, for read streams
std::vector<std::array<int, 3>> host_pages(Draw& draw, int pc, size_t count) {
  std::vector<std::array<int, 3>> pages;
  for (size_t k = 0; k < count; k++) pages.push_back({pc < 0 ? int(k % kNumPc) : pc, int(draw.below(kNumBanks)), host_row(draw)});
  return pages;
}

class EccScrubTest : public EccTest {
 public:
  void on_dram_cmd(const DramCommand& command) override {
    EccTest::on_dram_cmd(command);
    if (command.op == DramOp::kPde) power_downs_++;
    if (command.op == DramOp::kSre) self_refreshes_++;
  }

 protected:
  void start_scrub(Harness& h, uint32_t interval, ScrubMode mode) {
    scrub_.mode = mode;
    set_scrub_interval(h, interval);
    interval_ = interval;
    wait_scrub_start(h, 20 * uint64_t(interval) + 2000);
  }

  // Cycle at which the scrub read of a step is expected on the DFI, from the last one seen
  uint64_t due(int pc, uint32_t step) const {
    uint32_t last = (scrub_.next_step[pc] + kScrubSteps - 1) % kScrubSteps;
    return scrub_.last_cycle[pc] + uint64_t((step + kScrubSteps - last) % kScrubSteps) * interval_;
  }

  uint64_t reads() const { return scrub_.reads[0] + scrub_.reads[1]; }

  uint32_t interval_ = 0;
  uint64_t power_downs_ = 0;
  uint64_t self_refreshes_ = 0;
};

// SCRUB MONITOR SELF-TEST
// DRAM reads and writes are fed straight into the scrub monitor, with no RTL involved: a walk in
// order passes, and so do reads reordered within the scrubs that can be queued at once. A skipped,
// repeated or far-ahead step, a walk that does not start at block 0, a block left unread when the
// walk stops, a stale or missing write-back and a write that no scrub explains are each reported
// exactly once.
class EccScrubWatchSelftest : public EccScrubTest {
 public:
  EccScrubWatchSelftest() { drain_at_end_ = false; }

  void on_scrub_fault(const std::string& text) override { faults_.push_back(text); }

  void run(Harness& h) override {
    Block zero{};
    Block one{};
    one[9] = 0x04;
    auto read = [&](int pc, uint32_t step) {
      uint32_t where = scrub_location(pc, step);
      on_dram_data(h.cycle(), pc, location_bank(where), location_row(where), location_col(where), false, zero, 0);
    };
    auto write = [&](int pc, uint32_t step, const Block& data) {
      uint32_t where = scrub_location(pc, step);
      on_dram_data(h.cycle(), pc, location_bank(where), location_row(where), location_col(where), true, data, 0xffffffffu);
    };

    scrub_.mode = ScrubMode::kStrict;
    check(h, "walk in order on both pseudo-channels", 0, [&] {
      for (uint32_t step = 0; step < 600; step++) read(0, step);
      for (uint32_t step = 0; step < 100; step++) read(1, step);
    });
    check(h, "a step skipped", 1, [&] { read(0, 600 + kScrubQueued); });
    check(h, "a step read twice", 1, [&] {
      read(0, 600);
      read(0, 600);
    });
    check(h, "a lent block read off the walk", 0, [&] {
      scrub_.host.insert(scrub_location(0, 900));
      read(0, 900);
      write(0, 900, one);
    });
    check(h, "a clean block written", 1, [&] {
      read(0, 601);
      read(0, 602);
      write(0, 602, zero);
    });

    Block data_xor{};
    data_xor[9] = 0x04;
    check(h, "a CE written back corrected", 0, [&] {
      ref_.inject(scrub_location(0, 603), data_xor, 0, h.cycle());
      read(0, 603);
      write(0, 603, zero);
    });
    check(h, "a CE written back as read", 1, [&] {
      ref_.inject(scrub_location(0, 604), data_xor, 0, h.cycle());
      read(0, 604);
      write(0, 604, one);
    });
    check(h, "a CE never written back", 0, [&] {
      ref_.inject(scrub_location(0, 605), data_xor, 0, h.cycle());
      read(0, 605);
    });
    bool owed = scrub_.pending.count(scrub_location(0, 605)) > 0;
    expect(h, owed, "the write-back of a CE is not owed after its scrub read");
    scrub_.pending.clear();
    check(h, "a UE written back", 1, [&] {
      Block two = data_xor;
      two[10] = 0x01;
      ref_.inject(scrub_location(0, 606), two, 0, h.cycle());
      read(0, 606);
      write(0, 606, two);
    });

    // Reordered reads on PC1
    check(h, "reads reordered among the scrubs queued at once", 0, [&] {
      read(1, 100 + kScrubQueued - 1);
      for (uint32_t step = 100; step < 100 + kScrubQueued - 1; step++) read(1, step);
      read(1, 100 + kScrubQueued + 1);
      read(1, 100 + kScrubQueued);
    });
    uint32_t next = 100 + kScrubQueued + 2;
    expect(h, scrub_.next_step[1] == next && scrub_.early[1].empty(), "the walk of PC1 is at step %u with %zu steps read ahead, "
           "expected %u and none", scrub_.next_step[1], scrub_.early[1].size(), next);
    check(h, "a read as far ahead as the queued scrubs allow no more", 1, [&] {
      read(1, next + 1);
      read(1, next + kScrubQueued);
      read(1, next);
    });
    next += 2;
    check(h, "a step ahead read twice", 1, [&] {
      read(1, next + 2);
      read(1, next + 2);
      read(1, next);
      read(1, next + 1);
    });
    next += 3;
    check(h, "a step never read when the walk stops", 1, [&] {
      read(1, next + 1);
      read(1, next + 2);
      check_scrub_gaps("self-test");
    });
    next += 3;
    check(h, "the walk resumes after the gap", 0, [&] {
      read(1, next);
      check_scrub_gaps("self-test");
    });
    check(h, "a walk that starts past block 0 after reset", 1, [&] {
      scrub_.started[1] = false;
      scrub_.next_step[1] = 0;
      read(1, kScrubQueued);
    });
    check(h, "a walk that starts at block 0 out of order", 0, [&] {
      read(1, 1);
      read(1, 0);
      check_scrub_gaps("self-test");
    });

    scrub_.mode = ScrubMode::kLoose;
    check(h, "loose mode: a forwarded scrub leaves a gap, host reads pass", 0, [&] {
      read(0, 609);
      read(0, 2000);
      read(0, 610);
    });
    expect(h, scrub_.next_step[0] == 611, "loose mode follows the walk to step %u, expected 611", scrub_.next_step[0]);
    expect(h, ref_.scrubs(0) == 609 && ref_.scrub_write_backs(0) == 3,
           "the reference model counts %llu scrubs and %llu write-backs of PC0, expected 609 and 3",
           (unsigned long long)ref_.scrubs(0), (unsigned long long)ref_.scrub_write_backs(0));
    h.note("scrub monitor self-test: %d cases", cases_);
  }

 private:
  void check(Harness& h, const char* what, size_t expected, const std::function<void()>& body) {
    size_t before = faults_.size();
    body();
    size_t seen = faults_.size() - before;
    cases_++;
    expect(h, seen == expected, "%s: %zu faults reported, expected %zu%s%s", what, seen, expected, seen ? ", first: " : "",
           seen ? faults_[before].c_str() : "");
  }

  std::vector<std::string> faults_;
  int cases_ = 0;
};
SBM_REGISTER_TEST("ecc_scrub_watch_selftest", EccScrubWatchSelftest);

// WALK AND INTERVAL
// With no host traffic in the walk rows, every DRAM read there must be the next block of its
// pseudo-channel's walk, column fastest, then bank, then row. Scrub reads come one per
// SCRUB_INTERVAL cycles on each pseudo-channel, quiet and beside host traffic, the counters match
// the DFI, clean blocks are never written back, and an interval of 0 stops the walk.
class EccScrubWalk : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    ScrubMark from = scrub_mark(h);
    start_scrub(h, 8, ScrubMode::kStrict);
    h.note("walk starts at step %u on PC0 and %u on PC1", scrub_.first_step[0], scrub_.first_step[1]);

    // Quiet
    check_rate(h, 8, 4000, "quiet");

    // Beside traffic outside the walk rows, at a longer interval
    set_scrub_interval(h, 50);
    interval_ = 50;
    MixShape shape;
    shape.pool = distinct_blocks(draw, 64);
    shape.partial = 0.4;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + 3, p, shape));
    cycles(h, 500);
    check_rate(h, 50, 8000, "beside host traffic");
    traffic_.stop();
    settle(h, 50000, "host traffic");

    stop_scrub_and_count(h, from, "walk");
    uint64_t stopped = reads();
    cycles(h, 4000);
    expect(h, reads() == stopped, "%llu scrub reads after SCRUB_INTERVAL was set to 0", (unsigned long long)(reads() - stopped));
    uint32_t steps = (scrub_.next_step[0] + kScrubSteps - scrub_.first_step[0]) % kScrubSteps;
    h.note("walk: %llu scrub reads, PC0 walked %u steps to bank %d row %d col %d", (unsigned long long)stopped, steps,
           location_bank(scrub_location(0, scrub_.next_step[0])), location_row(scrub_location(0, scrub_.next_step[0])),
           location_col(scrub_location(0, scrub_.next_step[0])));
  }

  // While no scrub waits kScrubOwed intervals, the scrubs taken in a window of W cycles at one
  // interval number from floor(W / interval) - kScrubOwed to ceil(W / interval) + kScrubOwed. A
  // taken scrub holds an RMW buffer entry until its read has issued, so up to kScrubQueued taken
  // scrubs are still unread at either end of the window. Reads reach the DFI a fixed delay after
  // they issue, which moves the window without changing its length. The scrubs read in the window
  // also cannot outnumber those that can have fallen due since its start. Both windows here keep
  // every wait far below kScrubOwed intervals, with the host traffic outside the walk rows.
  void check_rate(Harness& h, uint32_t interval, uint64_t window, const char* what) {
    uint64_t before[kNumPc] = {scrub_.reads[0], scrub_.reads[1]};
    uint64_t owed = most_due(h.cycle());
    cycles(h, window);
    uint64_t due = most_due(h.cycle());
    uint64_t least = window / interval - kScrubOwed - kScrubQueued;
    uint64_t limit = (window + interval - 1) / interval + kScrubOwed + kScrubQueued;
    for (int pc = 0; pc < kNumPc; pc++) {
      uint64_t count = scrub_.reads[pc] - before[pc];
      uint64_t most = due > before[pc] ? std::min(limit, due - before[pc]) : 0;
      expect(h, count >= least && count <= most,
             "%s: %llu scrub reads of PC%d in %llu cycles at SCRUB_INTERVAL %u, expected %llu to %llu", what,
             (unsigned long long)count, pc, (unsigned long long)window, interval, (unsigned long long)least,
             (unsigned long long)most);
      h.note("%s: PC%d read %llu blocks, at most %lld scrubs were due and unread at the start and %llu fell due in the window",
             what, pc, (unsigned long long)count, (long long)(owed - before[pc]), (unsigned long long)(due - owed));
    }
  }
};
SBM_REGISTER_TEST("ecc_scrub_walk", EccScrubWalk);

// ERRORS MET BY SCRUB READS
// Every codeword bit of every word flipped once, and paired with another bit, and a CE in one word
// beside a UE in another, in written blocks that the walk reaches later. A scrub read with a CE
// writes the corrected block back with valid check bits, and poisons a UE word beside it. A clean
// or UE-only read writes nothing. Later host reads show the write-backs.
class EccScrubErrors : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<std::vector<FlipCase>> cases;
    for (int word = 0; word < kBlockWords; word++) {
      for (int bit = 0; bit < kCodewordBits; bit++) {
        cases.push_back({{word, bit, -1}});
        cases.push_back({{word, bit, (bit + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits}});
      }
    }
    for (int k = 0; k < 16; k++) {
      int ue = int(draw.below(kBlockWords));
      int ce = (ue + 1 + int(draw.below(kBlockWords - 1))) % kBlockWords;
      int bit = int(draw.below(kCodewordBits));
      cases.push_back({{ue, bit, (bit + 1) % kCodewordBits}, {ce, int(draw.below(kCodewordBits)), -1}});
    }

    start_scrub(h, 16, ScrubMode::kStrict);
    uint32_t first[kNumPc];
    for (int pc = 0; pc < kNumPc; pc++) first[pc] = scrub_.next_step[pc] + 400;
    std::vector<uint32_t> blocks;
    for (size_t index = 0; index < cases.size(); index++) {
      int pc = int(index % kNumPc);
      uint32_t where = scrub_location(pc, first[pc] + uint32_t(index / kNumPc));
      blocks.push_back(location_address(where));
      scrub_.host.insert(where);
    }
    write_blocks(h, blocks, draw);
    scrub_.host.clear();
    expect(h, scrub_.next_step[0] < first[0] && scrub_.next_step[1] < first[1], "the walk reached the blocks before they were written");
    for (size_t index = 0; index < cases.size(); index++) {
      Block data_xor{};
      uint32_t check_xor = 0;
      for (const FlipCase& item : cases[index]) {
        Block one;
        uint32_t one_check;
        flip_pattern(item, one, one_check);
        for (int byte = 0; byte < kBlockBytes; byte++) data_xor[size_t(byte)] ^= one[size_t(byte)];
        check_xor ^= one_check;
      }
      flip(h, blocks[index], data_xor, check_xor);
    }

    clear_status(h);
    Mark errors = mark(h);
    ScrubMark from = scrub_mark(h);
    uint64_t events = scrub_.events;
    for (int pc = 0; pc < kNumPc; pc++) wait_scrub_past(h, pc, first[pc] + uint32_t(cases.size() / kNumPc), 40000);
    stop_scrub_and_count(h, from, "scrub of flipped blocks");
    check_counters(h, errors, "scrub reads of flipped blocks");
    check_status(h, errors, true, "scrub reads of flipped blocks");
    h.note("scrub errors: %zu blocks, %llu errors, %llu write-backs", blocks.size(),
           (unsigned long long)(scrub_.events - events),
           (unsigned long long)(ref_.scrub_write_backs(0) + ref_.scrub_write_backs(1)));

    // Corrected blocks read clean, uncorrectable ones SLVERR with a poisoned word beside a CE
    scrub_.mode = ScrubMode::kOff;
    clear_status(h);
    Mark reads = mark(h);
    read_blocks(h, blocks, 1);
    check_counters(h, reads, "host reads after the scrub");
    check_status(h, reads, false, "host reads after the scrub");
  }

  uint64_t budget() const override { return 400000; }
};
SBM_REGISTER_TEST("ecc_scrub_errors", EccScrubErrors);

// SCRUB OF A POISONED WORD
// Partial writes over blocks with a UE in a word they do not cover write it poisoned, and reads
// get SLVERR. The scrub then reads the poisoned word as a UE and writes nothing back, unless a
// later single-bit flip in another word of the block makes it write the block back, with the
// poisoned word poisoned again.
class EccScrubPoisoned : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    start_scrub(h, 64, ScrubMode::kStrict);
    const size_t kBlocks = 24;
    uint32_t first[kNumPc];
    for (int pc = 0; pc < kNumPc; pc++) first[pc] = scrub_.next_step[pc] + 150;
    std::vector<uint32_t> blocks;
    std::vector<int> words;
    for (size_t index = 0; index < kBlocks; index++) {
      int pc = int(index % kNumPc);
      uint32_t where = scrub_location(pc, first[pc] + uint32_t(index / kNumPc));
      blocks.push_back(location_address(where));
      scrub_.host.insert(where);
    }
    write_blocks(h, blocks, draw);
    for (size_t index = 0; index < kBlocks; index++) {
      int word = int(draw.below(kBlockWords));
      words.push_back(word);
      int bit = int(draw.below(kCodewordBits));
      Block data_xor;
      uint32_t check_xor;
      flip_pattern({word, bit, (bit + 7) % kCodewordBits}, data_xor, check_xor);
      flip(h, blocks[index], data_xor, check_xor);
    }
    for (uint32_t addr : blocks) written_.erase(location(addr));
    for (size_t index = 0; index < kBlocks; index++) {
      uint32_t strobe = partial_strobe(draw) & ~(0xffu << (8 * words[index]));
      strobe |= 0x10u << (8 * words[index]);
      h.axi(int(index % kNumPorts)).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), strobe);
    }
    settle(h, 50000, "partial writes over UE words");
    wait_for(h, [&] { return std::all_of(blocks.begin(), blocks.end(), [&](uint32_t a) { return written_.count(location(a)) > 0; }); },
             20000, "partial writes reaching the DRAM");
    while (h.dram().data_in_flight()) cycles(h, 1);
    size_t poisoned = 0;
    for (uint32_t addr : blocks) poisoned += ref_.poisoned(location(addr)) != 0;
    expect(h, poisoned == kBlocks, "%zu of %zu partial writes over a UE word poisoned it", poisoned, kBlocks);
    read_blocks(h, blocks, 2);

    // A CE beside the poisoned word in every third block
    for (size_t index = 0; index < kBlocks; index += 3) {
      Block data_xor;
      uint32_t check_xor;
      flip_pattern({(words[index] + 1) % kBlockWords, int(draw.below(kCodewordBits)), -1}, data_xor, check_xor);
      flip(h, blocks[index], data_xor, check_xor);
    }
    // A beat with a CE beside the poisoned word is SLVERR with the CE word corrected
    read_blocks(h, blocks, 1);
    scrub_.host.clear();
    clear_status(h);
    Mark errors = mark(h);
    ScrubMark from = scrub_mark(h);
    for (int pc = 0; pc < kNumPc; pc++) wait_scrub_past(h, pc, first[pc] + uint32_t(kBlocks / kNumPc), 40000);
    stop_scrub_and_count(h, from, "scrub of poisoned blocks");
    check_counters(h, errors, "scrub reads of poisoned blocks");
    check_status(h, errors, true, "scrub reads of poisoned blocks");

    scrub_.mode = ScrubMode::kOff;
    read_blocks(h, blocks, 3);
    for (uint32_t addr : blocks) {
      expect(h, ref_.poisoned(location(addr)) != 0, "block 0x%08x is no longer poisoned after the scrub", addr);
    }
  }
};
SBM_REGISTER_TEST("ecc_scrub_poisoned", EccScrubPoisoned);

// SCRUB BEHIND A QUEUED FULL WRITE (E1)
// Reads stream to other blocks of both pseudo-channels, so writes stay queued. Port 0 writes block
// X of the walk in full shortly before or after its scrub falls due, port 1 reads X after that B,
// port 0 writes X partially and port 1 reads X again after the partial write's B. The scrub must
// stay invisible: no read returns data from before the full write.
class EccScrubBehindFullWrite : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    for (int p = 2; p < kNumPorts; p++) traffic_.set_source(p, page_reads(h.seed() * 53 + uint64_t(p), host_pages(draw, -1, 8)));
    start_scrub(h, 300, ScrubMode::kLoose);
    dfi_.on_column = [this](const DramCommand& command, int row) {
      uint32_t where = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 | uint32_t(command.col);
      if (command.op == DramOp::kWr && where == target_ && !full_issued_) full_issued_ = command.cycle;
    };
    unsigned between = 0, trials = 0;
    for (int trial = 0; trial < 32; trial++) {
      int pc = trial % kNumPc;
      uint32_t step = scrub_.next_step[pc] + 2;
      uint32_t where = scrub_location(pc, step);
      uint32_t addr = location_address(where);
      scrub_.host.insert(where);
      int64_t lead = -20 + int64_t(trial * 37 % 100);
      uint64_t when = due(pc, step);
      while (int64_t(h.cycle()) < int64_t(when) - lead) cycles(h, 1);

      target_ = where;
      full_issued_ = 0;
      uint64_t sent = h.cycle();
      uint64_t full = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block());
      wait_for(h, [&] { return responded(full); }, 20000, "B of the full write");
      uint64_t read = h.axi(1).read_incr(uint8_t(draw.below(kIdCount)), addr, 1);
      uint64_t partial = h.axi(0).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), partial_strobe(draw));
      wait_for(h, [&] { return responded(partial) && returned(read); }, 20000, "read and partial write behind the full write");
      uint64_t again = h.axi(1).read_incr(uint8_t(draw.below(kIdCount)), addr, 1);
      wait_for(h, [&] { return returned(again); }, 20000, "read after the partial write");

      // The scrub of X falls due between the reads of its neighbours in the walk
      uint64_t end = h.cycle() + 4 * interval_;
      while (!scrub_.seen.count(scrub_location(pc, step + 1)) && h.cycle() < end) cycles(h, 1);
      auto before = scrub_.seen.find(scrub_location(pc, step - 1));
      auto after = scrub_.seen.find(scrub_location(pc, step + 1));
      if (before != scrub_.seen.end() && after != scrub_.seen.end() && full_issued_) {
        trials++;
        uint64_t estimate = (before->second + after->second) / 2;
        if (estimate > sent + 8 && estimate + 4 < full_issued_) between++;
      }
    }
    traffic_.stop();
    settle(h, 50000, "end of the read stream");
    h.note("the scrub fell due between the full write's W and its WR in %u of %u trials with both neighbours seen",
           between, trials);
    expect(h, between > 0, "no trial placed the scrub between the full write's W and its WR (%u trials)", trials);
  }

  uint64_t budget() const override { return 400000; }

  uint32_t target_ = 0;
  uint64_t full_issued_ = 0;
};
SBM_REGISTER_TEST("ecc_scrub_behind_full_write", EccScrubBehindFullWrite);

// SCRUB WAITING FOR AN RMW ENTRY (M2)
// Port 0 leaves eight partial writes in PC0, which hold every RMW entry below the high watermark,
// while ports 1 to 3 stream reads to PC0. The due scrub of PC0 waits for an entry, and the walk
// must keep its pace.
class EccScrubRmwStarved : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    ScrubMark from = scrub_mark(h);
    start_scrub(h, 32, ScrubMode::kStrict);
    for (int round = 0; round < 3; round++) {
      auto pages = host_pages(draw, 0, 6);
      for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, page_reads(h.seed() * 61 + uint64_t(round * 5 + p), pages));
      cycles(h, 300);
      for (uint32_t addr : distinct_blocks(draw, 8, 0)) {
        h.axi(0).write_block(uint8_t(draw.below(kIdCount)), addr, draw.block(), partial_strobe(draw));
      }
      uint64_t before = scrub_.reads[0];
      cycles(h, 6000);
      uint64_t count = scrub_.reads[0] - before;
      expect(h, count >= 6000 / 32 / 2, "round %d: %llu scrub reads of PC0 in 6,000 cycles at SCRUB_INTERVAL 32 with every RMW "
             "entry held by partial writes", round, (unsigned long long)count);
      for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, nullptr);
      settle(h, 50000, "end of the read stream");
    }
    stop_scrub_and_count(h, from, "scrub beside held RMW entries");
  }
};
SBM_REGISTER_TEST("ecc_scrub_rmw_starved", EccScrubRmwStarved);

// READS WAITING ON A SCRUB THAT FINDS A UE (M12)
// Block X of the walk holds a UE, and every port reads X around the time its scrub falls due, with
// no write queued anywhere. The scrub completes without a write, the reads that waited on it get
// SLVERR, and nothing is written.
class EccScrubUeReadWaits : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    start_scrub(h, 200, ScrubMode::kLoose);
    clear_status(h);
    Mark errors = mark(h);
    ScrubMark from = scrub_mark(h);
    written_.clear();
    for (int trial = 0; trial < 24; trial++) {
      int pc = trial % kNumPc;
      uint32_t step = scrub_.next_step[pc] + 2;
      uint32_t where = scrub_location(pc, step);
      uint32_t addr = location_address(where);
      int bit = int(draw.below(kCodewordBits));
      Block data_xor;
      uint32_t check_xor;
      flip_pattern({int(draw.below(kBlockWords)), bit, (bit + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits}, data_xor,
                   check_xor);
      flip(h, addr, data_xor, check_xor);
      int64_t offset = -4 + int64_t(trial * 7 % 36);
      while (int64_t(h.cycle()) < int64_t(due(pc, step)) + offset) cycles(h, 1);
      std::vector<uint64_t> reads;
      for (int p = 0; p < kNumPorts; p++) {
        reads.push_back(h.axi(p).read_incr(uint8_t(draw.below(kIdCount)), addr, 1));
        cycles(h, draw.below(3));
      }
      wait_for(h, [&] { return std::all_of(reads.begin(), reads.end(), [&](uint64_t s) { return returned(s); }); }, 20000,
               "reads of a block whose scrub finds a UE");
    }
    cycles(h, 2 * interval_);
    set_scrub_interval(h, 0);
    cycles(h, 500);
    check_counters(h, errors, "scrub and host reads of UE blocks");
    uint32_t write_backs = scrub_counter(h, reg::kCntScrubWb) + scrub_counter(h, reg::kCntScrubWb + 16) -
                           from.write_backs[0] - from.write_backs[1];
    expect(h, write_backs == 0 && written_.empty(), "%u scrub write-backs and %zu blocks written with only UE blocks scrubbed",
           write_backs, written_.size());
  }
};
SBM_REGISTER_TEST("ecc_scrub_ue_read_waits", EccScrubUeReadWaits);

// SCRUB RACING HOST ACCESSES TO ITS BLOCK
// Around the due time of the scrub of block X, ports write X in full, partially and with no
// strobes, and read it, in random order and spacing. The scrub is invisible at the ports, never
// writes a clean block back and loses no write.
class EccScrubRace : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    start_scrub(h, 120, ScrubMode::kLoose);
    std::vector<uint32_t> blocks;
    std::map<uint32_t, unsigned> host_writes;
    for (int trial = 0; trial < 60; trial++) {
      int pc = trial % kNumPc;
      uint32_t step = scrub_.next_step[pc] + 2;
      uint32_t where = scrub_location(pc, step);
      uint32_t addr = location_address(where);
      scrub_.host.insert(where);
      blocks.push_back(addr);
      int64_t offset = -40 + int64_t(draw.below(80));
      while (int64_t(h.cycle()) < int64_t(due(pc, step)) + offset) cycles(h, 1);
      int accesses = 2 + int(draw.below(6));
      for (int k = 0; k < accesses; k++) {
        int port = int(draw.below(kNumPorts));
        uint8_t id = uint8_t(draw.below(kIdCount));
        switch (draw.below(4)) {
          case 0:
            h.axi(port).write_block(id, addr, draw.block());
            host_writes[where]++;
            break;
          case 1:
            h.axi(port).write_block(id, addr, draw.block(), partial_strobe(draw));
            host_writes[where]++;
            break;
          case 2:
            h.axi(port).write_block(id, addr, draw.block(), 0);
            break;
          default:
            h.axi(port).read_incr(id, addr, 1);
            break;
        }
        cycles(h, draw.below(6));
      }
    }
    settle(h, 50000, "accesses racing the scrub");
    cycles(h, 3 * interval_);
    uint32_t write_backs = scrub_counter(h, reg::kCntScrubWb) + scrub_counter(h, reg::kCntScrubWb + 16);
    expect(h, write_backs == 0, "%u scrub write-backs with every block clean", write_backs);
    for (const auto& entry : dram_writes_) {
      expect(h, entry.second <= host_writes[entry.first], "pc %d bank %d row %d col %d written %u times by %u host writes",
             location_pc(entry.first), location_bank(entry.first), location_row(entry.first), location_col(entry.first),
             entry.second, host_writes[entry.first]);
    }
    set_scrub_interval(h, 0);
    scrub_.mode = ScrubMode::kOff;
    read_blocks(h, blocks, 0);
    read_blocks(h, blocks, 2);
  }

  void on_dram_data(uint64_t cycle, int pc, int bank, int row, int col, bool write, const Block& data, uint32_t mask) override {
    EccScrubTest::on_dram_data(cycle, pc, bank, row, col, write, data, mask);
    if (write && row < kScrubRows) dram_writes_[uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(row) << 5 | uint32_t(col)]++;
  }

  std::map<uint32_t, unsigned> dram_writes_;
};
SBM_REGISTER_TEST("ecc_scrub_race", EccScrubRace);

// SCRUB AND POWER STATES
// With power-down after 64 idle cycles and a scrub every 1,500 cycles, the channel powers down
// between scrubs and each due scrub wakes it. Then, with partial writes, reads and a fast scrub in
// flight, self-refresh is requested: it is entered within the bound with ECC on, no scrub read is
// placed while it lasts, and the walk resumes where it stopped after the exit.
class EccScrubPower : public EccScrubTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    ScrubMark from = scrub_mark(h);
    h.apb_write_ok(reg::kPower, reg::power(true, 64));
    start_scrub(h, 1500, ScrubMode::kStrict);
    uint64_t downs = power_downs_, before = reads();
    cycles(h, 15000);
    uint64_t count = reads() - before;
    expect(h, count >= 2 * 8 && count <= 2 * 12, "%llu scrub reads in 15,000 cycles at SCRUB_INTERVAL 1,500 with power-down",
           (unsigned long long)count);
    expect(h, power_downs_ - downs >= 8, "%llu power-down entries between scrubs", (unsigned long long)(power_downs_ - downs));
    h.apb_write_ok(reg::kPower, reg::power(false, 256));

    set_scrub_interval(h, 16);
    interval_ = 16;
    MixShape shape;
    shape.pool = distinct_blocks(draw, 64);
    shape.partial = 0.5;
    shape.count = 200;
    for (int round = 0; round < 3; round++) {
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round) * 5, p, shape));
      cycles(h, 300 + draw.below(300));
      uint64_t requested = h.cycle();
      uint64_t entries = self_refreshes_;
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      wait_for(h, [&] { return self_refreshes_ > entries; }, kSelfRefreshBound + 84, "self-refresh entry with ECC on");
      h.note("round %d: SRE %llu cycles after SR_REQ", round, (unsigned long long)(h.cycle() - requested));
      uint64_t paused = reads();
      cycles(h, 2000);
      expect(h, reads() == paused, "%llu scrub reads in self-refresh", (unsigned long long)(reads() - paused));
      h.apb_write_ok(reg::kCtrl, 0);
      wait_for(h, [&] { return reads() > paused + 20; }, 5000, "scrub reads after self-refresh exit");
      settle(h, 50000, "traffic around self-refresh");
    }
    stop_scrub_and_count(h, from, "scrub with power states");
  }
};
SBM_REGISTER_TEST("ecc_scrub_power", EccScrubPower);

// RESET IN MID-SCRUB
// The reset lands while scrub reads and host traffic run. SCRUB_INTERVAL reads 0 in the first
// cycle after reset, where each port also raises a read and a partial write, and no scrub read
// follows until software sets the interval again, when the walk starts anew.
class EccResetMidScrub : public EccScrubTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool = distinct_blocks(draw, 32);
    MixShape shape;
    shape.pool = pool;
    shape.partial = 0.5;
    for (int round = 0; round < 3; round++) {
      if (round == 0) {
        init_ecc(h);
      } else {
        h.start_init();
        h.wait_init_done();
        settle(h, 20000, "accesses of the first cycle after reset");
        uint64_t quiet = reads();
        cycles(h, 3000);
        expect(h, reads() == quiet && !scrub_.started[0] && !scrub_.started[1], "round %d: %llu scrub reads after reset",
               round, (unsigned long long)(reads() - quiet));
      }
      start_scrub(h, 8 + 8 * uint32_t(round), ScrubMode::kStrict);
      h.note("round %d: walk starts at step %u on PC0 and %u on PC1", round, scrub_.first_step[0], scrub_.first_step[1]);
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round) * 9, p, shape));
      cycles(h, 500 + draw.below(2000));

      h.reset(int(draw.below(12)) + 1);
      uint64_t released = h.cycle();
      traffic_.clear_sources();
      for (int p = 0; p < kNumPorts; p++) {
        h.axi(p).read_incr(uint8_t(p), pool[draw.below(pool.size())], 1);
        h.axi(p).write_block(uint8_t(p + 8), pool[draw.below(pool.size())], draw.block(), partial_strobe(draw));
      }
      uint32_t interval = 0xffffffffu;
      bool error = h.apb_read(reg::kScrubInterval, interval);
      expect(h, h.cycle() == released + 2 && !error && interval == 0,
             "SCRUB_INTERVAL in the first cycle after reset reads 0x%x (PSLVERR %d, %llu cycles)", interval, error,
             (unsigned long long)(h.cycle() - released));
    }
    h.start_init();
    h.wait_init_done();
    settle(h, 20000, "accesses of the first cycle after the last reset");
    read_blocks(h, pool, 1);
  }
};
SBM_REGISTER_TEST("ecc_reset_mid_scrub", EccResetMidScrub);

}  // namespace
}  // namespace sbm
