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
    expect_written(h, reg::kPolicy, 0xfffffff2u, 0x000000f2u);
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

    // Unmapped addresses
    for (uint32_t addr : {0x00cu, 0x02cu, 0x03cu, 0x09cu, 0x0bcu, 0x0dcu, 0x0f4u, 0x0fcu, 0x180u, 0x1fcu, 0x208u,
                          0x20cu, 0x21cu, 0x22cu, 0x230u, 0x3fcu, 0x480u, 0x4fcu, 0x580u, 0xffcu}) {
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

}  // namespace
}  // namespace sbm
