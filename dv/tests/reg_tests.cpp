#include "traffic.h"

namespace sbm {
namespace {

class RegisterTest : public CheckedTest {
 protected:
  void expect_value(Harness& h, uint32_t addr, uint32_t value) {
    uint32_t data = 0;
    bool error = h.apb_read(addr, data);
    expect(h, !error && data == value, "register 0x%03x reads 0x%08x (PSLVERR %d), expected 0x%08x", addr, data, error,
           value);
  }

  // A rejected write must leave the register as it was
  void expect_rejected(Harness& h, uint32_t addr, uint32_t data) {
    uint32_t before = 0;
    h.apb_read(addr, before);
    bool error = h.apb_write(addr, data);
    expect(h, error, "write of 0x%08x to 0x%03x accepted, expected PSLVERR", data, addr);
    if (addr >= reg::kCntCycleLo) return;   // counters move on their own
    uint32_t after = 0;
    h.apb_read(addr, after);
    expect(h, after == before, "rejected write of 0x%08x changed 0x%03x from 0x%08x to 0x%08x", data, addr, before,
           after);
  }

  void expect_written(Harness& h, uint32_t addr, uint32_t data, uint32_t readback) {
    bool error = h.apb_write(addr, data);
    expect(h, !error, "write of 0x%08x to 0x%03x gave PSLVERR", data, addr);
    expect_value(h, addr, readback);
  }
};

// REGISTER ACCESS
// Value rules, reserved bits, read-only and unmapped addresses, all before initialization, then the
// W1 and counter behaviour after it.
class RegAccess : public RegisterTest {
  void run(Harness& h) override {
    // Value rules
    expect_rejected(h, reg::kPolicy, reg::policy(3, 8));
    expect_rejected(h, reg::kPolicy, reg::policy(1, 0));
    expect_written(h, reg::kPolicy, 0xfffffff2u, 0x00003ff2u);
    expect_written(h, reg::kPolicy, reg::policy(1, 8), reg::policy(1, 8));
    expect_rejected(h, reg::kWatermark, reg::watermark(48, 48));
    expect_rejected(h, reg::kWatermark, reg::watermark(50, 48));
    expect_rejected(h, reg::kWatermark, reg::watermark(16, 65));
    expect_written(h, reg::kWatermark, reg::watermark(10, 64) | 0xffff8080u, reg::watermark(10, 64));
    expect_written(h, reg::kWatermark, reg::watermark(16, 48), reg::watermark(16, 48));
    expect_rejected(h, reg::kBatch, reg::batch(0, 32));
    expect_rejected(h, reg::kBatch, reg::batch(16, 0));
    expect_rejected(h, reg::kBatch, reg::batch(65, 32));
    expect_rejected(h, reg::kBatch, reg::batch(16, 65));
    expect_written(h, reg::kBatch, reg::batch(64, 64), reg::batch(64, 64));
    expect_written(h, reg::kBatch, reg::batch(16, 32), reg::batch(16, 32));
    for (int port = 0; port < kNumPorts; port++) expect_rejected(h, reg::kPortWeight, 0x1111u & ~(0xfu << (4 * port)));
    expect_written(h, reg::kPortWeight, 0xffff59afu, 0x000059afu);
    expect_written(h, reg::kPortWeight, 0x1111, 0x1111);
    expect_written(h, reg::kPortQos, 0xffffffffu, 0xf);
    expect_written(h, reg::kPortQos, 8, 8);
    expect_rejected(h, reg::kRefresh, reg::refresh(false, 0, 4));
    expect_rejected(h, reg::kRefresh, reg::refresh(false, 17, 4));
    expect_rejected(h, reg::kRefresh, reg::refresh(false, 8, 17));
    expect_written(h, reg::kRefresh, reg::refresh(true, 16, 16) | 0xffe0e0feu, reg::refresh(true, 16, 16));
    expect_written(h, reg::kRefresh, reg::refresh(false, 8, 4), reg::refresh(false, 8, 4));
    expect_written(h, reg::kPower, 0xffffffffu, 0xffff0001u);
    expect_written(h, reg::kPower, reg::power(true, 256), reg::power(true, 256));

    // Timing fields drop their higher bits
    Timing defaults = Timing::defaults();
    for (int i = 0; i < Timing::kCount; i++) {
      uint32_t addr = reg::kTiming + 4 * uint32_t(i);
      expect_written(h, addr, 0xffffffffu, (1u << reg::kTimingWidth[i]) - 1);
      expect_written(h, addr, defaults.at(i), defaults.at(i));
    }

    // Map selects above 24 are rejected, reserved bits ignored
    expect_rejected(h, reg::kMapSel, 0x08190100u);
    expect_rejected(h, reg::kMapSel + 24, 0x19);
    expect_written(h, reg::kMapSel, 0xe8e2e1e0u, 0x08020100u);
    expect_written(h, reg::kMapHash + 8, 0xffffffffu, 0x7fff);
    expect_written(h, reg::kMapHash + 8, 0x4444, 0x4444);
    expect_written(h, reg::kMapCtrl, 0xfffffffeu, 0);
    expect_written(h, reg::kMapCtrl, 1, 1);

    // Init table entries past the default LAST entry
    for (uint32_t command : {1u, 2u, 4u, 7u, 9u, 15u}) expect_rejected(h, reg::kInit + 8 * 12, command);
    expect_written(h, reg::kInit + 8 * 12, 0xffff1f36u, 0x7fff1f36u);
    expect_written(h, reg::kInit + 8 * 12 + 4, 0xffffffffu, 0xffff);
    expect_written(h, reg::kInit + 8 * 12, 0, 0);
    expect_written(h, reg::kInit + 8 * 12 + 4, 0, 0);

    // Read-only registers
    expect_rejected(h, reg::kId, 0);
    expect_rejected(h, reg::kStatus, 0xf);
    expect_rejected(h, reg::kCntCycleLo, 0);
    expect_rejected(h, reg::kCntAct + 4, 0);
    expect_rejected(h, reg::kCntHit + 64 + 60, 0);
    expect_rejected(h, reg::kCntHoldPre, 0);
    expect_rejected(h, reg::kCntHoldPre + 16, 0);

    // Unmapped addresses
    for (uint32_t addr : {0x00cu, 0x02cu, 0x03cu, 0x0a0u, 0x0bcu, 0x0dcu, 0x0f4u, 0x0fcu, 0x180u, 0x1fcu, 0x208u,
                          0x20cu, 0x230u, 0x23cu, 0x2a0u, 0x3fcu, 0x480u, 0x4fcu, 0x580u, 0xffcu}) {
      uint32_t data = 0xdeadbeefu;
      bool error = h.apb_read(addr, data);
      expect(h, error && data == 0, "read of unmapped 0x%03x: PSLVERR %d, data 0x%x", addr, error, data);
      expect(h, h.apb_write(addr, 0xffffffffu), "write to unmapped 0x%03x accepted", addr);
    }

    // Address bits 1 to 0 are ignored
    expect_written(h, reg::kPortQos | 3, 5, 5);
    expect_value(h, reg::kPortQos | 1, 5);
    expect_written(h, reg::kPortQos, 8, 8);

    // CTRL before initialization
    expect_written(h, reg::kCtrl, reg::kCtrlCntFreeze | reg::kCtrlCntClear, reg::kCtrlCntFreeze);
    h.apb_write_ok(reg::kCtrl, 0);
    uint64_t counting_from = h.cycle();
    expect_value(h, reg::kCtrl, 0);
    expect_value(h, reg::kStatus, 0);

    // Initialization, then INIT_START again has no effect
    init(h);
    expect_value(h, reg::kStatus, reg::kStatusInitStarted | reg::kStatusInitDone);
    expect_written(h, reg::kCtrl, reg::kCtrlInitStart, 0);
    expect_value(h, reg::kStatus, reg::kStatusInitStarted | reg::kStatusInitDone);

    // Cycle counter, its high half captured with the low half, clear and freeze
    uint32_t low = h.apb_read(reg::kCntCycleLo);
    uint64_t since = h.cycle() - 1 - counting_from;
    uint32_t high = h.apb_read(reg::kCntCycleHi);
    expect(h, high == 0 && low + 4 >= since && low <= since + 4,
           "CNT_CYCLE reads 0x%08x_%08x, %llu cycles after the freeze ended", high, low, (unsigned long long)since);
    h.apb_write_ok(reg::kCtrl, reg::kCtrlCntClear);
    low = h.apb_read(reg::kCntCycleLo);
    expect(h, low < 8, "CNT_CYCLE_LO reads %u right after CNT_CLEAR", low);
    h.apb_write_ok(reg::kCtrl, reg::kCtrlCntFreeze);
    uint32_t frozen = h.apb_read(reg::kCntCycleLo);
    h.step(50);
    expect_value(h, reg::kCntCycleLo, frozen);
    h.apb_write_ok(reg::kCtrl, 0);
    h.step(50);
    low = h.apb_read(reg::kCntCycleLo);
    expect(h, low > frozen + 40, "CNT_CYCLE_LO reads %u after the freeze ended, %u while frozen", low, frozen);
  }
};
SBM_REGISTER_TEST("reg_access", RegAccess);

// LOCKED REGISTERS AFTER INIT START
// A permuted map with its own hash and a changed timing set are programmed, then every locked
// register must refuse writes. Traffic checks the map through the reference model and through the
// DRAM store.
class RegLockAfterInit : public RegisterTest {
  void run(Harness& h) override {
    const uint32_t map_sel[7] = {0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x18};
    for (int k = 0; k < 7; k++) h.apb_write_ok(reg::kMapSel + 4 * uint32_t(k), map_sel[k]);
    const uint32_t hash[4] = {0x0421, 0x1842, 0x2184, 0x4308};
    for (int i = 0; i < 4; i++) h.apb_write_ok(reg::kMapHash + 4 * uint32_t(i), hash[i]);
    timing_.rcd = 22;
    timing_.rp = 21;
    timing_.rc = 70;
    init(h);

    for (int i = 0; i < Timing::kCount; i++) expect_rejected(h, reg::kTiming + 4 * uint32_t(i), timing_.at(i) + 1);
    for (int k = 0; k < 7; k++) expect_rejected(h, reg::kMapSel + 4 * uint32_t(k), 0);
    for (int i = 0; i < 4; i++) expect_rejected(h, reg::kMapHash + 4 * uint32_t(i), 0);
    expect_rejected(h, reg::kMapCtrl, 0);
    for (int e = 0; e < kInitEntries; e++) {
      expect_rejected(h, reg::kInit + 8 * uint32_t(e), 0x33);
      expect_rejected(h, reg::kInit + 8 * uint32_t(e) + 4, 7);
    }
    expect_value(h, reg::kTiming, 22);
    expect_value(h, reg::kMapSel + 4, map_sel[1]);

    Draw draw(h.seed());
    MixShape shape;
    for (int i = 0; i < 64; i++) shape.pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
    shape.count = 300;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
    settle(h, 100000, "traffic");

    // Full writes, then the DRAM store must hold them where the map puts them
    std::vector<std::pair<uint32_t, Block>> written;
    for (int i = 0; i < 8; i++) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
      Block data = draw.block();
      written.push_back({addr, data});
      h.axi(i % kNumPorts).write_block(uint8_t(i), addr, data);
    }
    settle(h, 20000, "writes");
    cycles(h, 2000);
    for (const auto& entry : written) {
      uint32_t location = ref_.map().location(entry.first);
      Block stored = h.dram().peek(location_pc(location), location_bank(location), location_row(location),
                                   location_col(location));
      expect(h, stored == entry.second, "write to 0x%08x not found at pc %d bank %d row %d col %d of the DRAM",
             entry.first, location_pc(location), location_bank(location), location_row(location),
             location_col(location));
    }
  }
};
SBM_REGISTER_TEST("reg_lock_after_init", RegLockAfterInit);

// EVENT COUNTERS
// Cleared while the channel is idle, then page-local and random traffic in adaptive mode, and read
// once the channel is idle again, so every counted command has reached the DFI. A frozen stretch of
// traffic must leave every counter as it was, and counting resumes after the freeze.
class Counters : public RegisterTest {
  struct Tally {
    uint64_t act[kNumPc][kNumBanks] = {};
    uint64_t hit[kNumPc][kNumBanks] = {};
    uint64_t busy[kNumPc] = {};
  };

  void run(Harness& h) override {
    init(h);
    Draw draw(h.seed());
    MixShape shape;
    for (int page = 0; page < 6; page++) {
      for (uint32_t addr : page_blocks(block_address(draw.below(uint64_t(1) << 25)))) shape.pool.push_back(addr);
    }
    shape.count = 300;
    run_traffic(h, shape, 1);

    h.apb_write_ok(reg::kCtrl, reg::kCtrlCntClear);
    tally_ = Tally();
    compare(h, "after CNT_CLEAR");
    run_traffic(h, shape, 2);
    compare(h, "after traffic");
    for (int pc = 0; pc < kNumPc; pc++) {
      uint64_t hits = 0;
      for (int bank = 0; bank < kNumBanks; bank++) hits += tally_.hit[pc][bank];
      uint32_t bypasses = h.apb_read(reg::kCntBypass + 16 * uint32_t(pc));
      uint32_t disables = h.apb_read(reg::kCntDisable + 16 * uint32_t(pc));
      h.note("PC%d: %llu hits, CNT_BYPASS %u, CNT_DISABLE %u", pc, (unsigned long long)hits, bypasses, disables);
      expect(h, bypasses <= hits, "PC%d: CNT_BYPASS %u above the %llu page hits on the DFI", pc, bypasses,
             (unsigned long long)hits);
    }

    h.apb_write_ok(reg::kCtrl, reg::kCtrlCntFreeze);
    Tally frozen = tally_;
    run_traffic(h, shape, 3);
    tally_ = frozen;
    compare(h, "after traffic with CNT_FREEZE set");
    h.apb_write_ok(reg::kCtrl, 0);
    run_traffic(h, shape, 4);
    compare(h, "after the freeze ended");

    h.apb_write_ok(reg::kCtrl, reg::kCtrlCntClear);
    tally_ = Tally();
    compare(h, "after the second CNT_CLEAR");
  }

  void run_traffic(Harness& h, const MixShape& shape, uint64_t salt) {
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 8 + salt, p, shape));
    settle(h, 50000, "traffic");
    cycles(h, 300);
  }

  void compare(Harness& h, const char* when) {
    for (int pc = 0; pc < kNumPc; pc++) {
      for (int bank = 0; bank < kNumBanks; bank++) {
        uint32_t offset = 64 * uint32_t(pc) + 4 * uint32_t(bank);
        uint32_t act = h.apb_read(reg::kCntAct + offset);
        uint32_t hit = h.apb_read(reg::kCntHit + offset);
        expect(h, act == uint32_t(tally_.act[pc][bank]), "%s: CNT_ACT[%d][%d] reads %u, %llu ACT on the DFI", when, pc,
               bank, act, (unsigned long long)tally_.act[pc][bank]);
        expect(h, hit == uint32_t(tally_.hit[pc][bank]), "%s: CNT_HIT[%d][%d] reads %u, %llu hits on the DFI", when, pc,
               bank, hit, (unsigned long long)tally_.hit[pc][bank]);
      }
      uint32_t busy = h.apb_read(reg::kCntBusy + 16 * uint32_t(pc));
      expect(h, busy == uint32_t(tally_.busy[pc]), "%s: CNT_BUSY[%d] reads %u, %llu column data phases on the DFI", when,
             pc, busy, (unsigned long long)tally_.busy[pc]);
    }
  }

  void on_dram_cmd(const DramCommand& command) override {
    if (command.pc < 0) return;
    int pc = command.pc;
    switch (command.op) {
      case DramOp::kAct:
        tally_.act[pc][command.bank]++;
        first_done_[pc][command.bank] = false;
        break;
      case DramOp::kRd:
      case DramOp::kWr:
        tally_.busy[pc] += 2;
        if (first_done_[pc][command.bank]) tally_.hit[pc][command.bank]++;
        first_done_[pc][command.bank] = true;
        break;
      default:
        break;
    }
  }

  Tally tally_;
  bool first_done_[kNumPc][kNumBanks] = {};
};
SBM_REGISTER_TEST("counters", Counters);

// PROGRAMMED INIT TABLE
// A table with other mode-register opcodes, per-pseudo-channel entries, a NOP wait in the middle
// and LAST at entry 9 runs once from CTRL.INIT_START and, after a reset, once from init_auto_start
// raised after the table was written. The DRAM model checks every entry and its wait, and traffic
// checks that the ports open afterwards.
class InitCustomTable : public RegisterTest {
  void run(Harness& h) override {
    InitTable table{};
    auto set = [&table](int entry, uint8_t command, uint8_t pc_mask, uint8_t bank, uint16_t addr, uint16_t wait_ck) {
      table[entry].command = command;
      table[entry].pc_mask = pc_mask;
      table[entry].bank = bank;
      table[entry].addr = addr;
      table[entry].wait_ck = wait_ck;
    };
    set(0, kRowNop, 0, 0, 0, 40);
    set(1, kRowPrea, 3, 0, 0, 24);
    set(2, kRowMrs, 3, 0, 0x1234, 12);
    set(3, kRowMrs, 1, 1, 0x0abc, 16);
    set(4, kRowMrs, 2, 1, 0x0abd, 12);
    set(5, kRowNop, 0, 0, 0, 100);
    set(6, kRowMrs, 3, 15, 0x7fff, 20);
    set(7, kRowRefAb, 3, 0, 0, 504);
    set(8, kRowRefAb, 3, 0, 0, 510);
    set(9, kRowNop, 0, 0, 0, 30);
    table[9].last = true;
    set(10, kRowMrs, 3, 2, 0x5555, 12);

    Draw draw(h.seed());
    MixShape shape;
    shape.count = 100;
    for (int round = 0; round < 2; round++) {
      if (round == 1) {
        h.reset();
        expect_value(h, reg::kStatus, 0);
      }
      h.program_init_table(table);
      for (int entry = 0; entry < kInitEntries; entry++) {
        const InitEntry& e = table[entry];
        uint32_t word0 = e.command | uint32_t(e.pc_mask) << 4 | uint32_t(e.bank) << 8 | uint32_t(e.last) << 12 |
                         uint32_t(e.addr) << 16;
        expect_value(h, reg::kInit + 8 * uint32_t(entry), word0);
        expect_value(h, reg::kInit + 8 * uint32_t(entry) + 4, e.wait_ck);
      }
      if (round == 0) {
        init(h);
      } else {
        h.set_init_auto_start(true);
        if (!h.wait_init_done()) throw TestAbort{"initialization did not complete"};
        h.set_init_auto_start(false);
      }
      expect(h, h.dram().init_table_done(), "round %d: the DRAM model did not see the whole table", round);
      expect_value(h, reg::kStatus, reg::kStatusInitStarted | reg::kStatusInitDone);
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round), p, shape));
      settle(h, 50000, "traffic after init");
    }
  }
};
SBM_REGISTER_TEST("init_custom_table", InitCustomTable);

}  // namespace
}  // namespace sbm
