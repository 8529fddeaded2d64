#include <cstring>
#include <map>
#include <set>
#include <vector>

#include "harness.h"
#include "ref_model.h"
#include "regs.h"

namespace sbm {
namespace {

// COMMAND COUNTS FROM THE DFI
struct CommandCounter : Listener {
  uint64_t count[kNumPc][12] = {};
  uint64_t power[12] = {};
  void on_dram_cmd(const DramCommand& command) override {
    if (command.pc < 0) {
      power[int(command.op)]++;
    } else {
      count[command.pc][int(command.op)]++;
    }
  }
};

// INIT ONLY
// Reset, default init, then a quiet channel: only refresh and power-down may appear.
class InitOnly : public Test {
 public:
  void start(Harness& h) override {
    h.add_listener(&counter_);
    h.init();
    init_cycle_ = h.cycle();

    uint32_t status = h.apb_read(reg::kStatus);
    if ((status & (reg::kStatusInitStarted | reg::kStatusInitDone)) != (reg::kStatusInitStarted | reg::kStatusInitDone)) {
      h.error("STATUS 0x%x after init, expected INIT_STARTED and INIT_DONE", status);
    }
    if (!h.dram().initialized() || !h.dram().init_table_done()) h.error("DRAM model did not see the init table");
  }

  bool done(Harness& h) override { return h.cycle() >= init_cycle_ + kQuietCycles; }

  void finish(Harness& h) override {
    const Timing& t = h.timing();
    for (int pc = 0; pc < kNumPc; pc++) {
      uint64_t activates = counter_.count[pc][int(DramOp::kAct)];
      uint64_t columns = counter_.count[pc][int(DramOp::kRd)] + counter_.count[pc][int(DramOp::kWr)];
      if (activates || columns) {
        h.error("PC%d: %llu ACT and %llu column commands with no traffic", pc, (unsigned long long)activates,
                (unsigned long long)columns);
      }
      // Every interval owes one REFPB, and the debt may trail by the postponement limit
      uint64_t intervals = uint64_t(kQuietCycles) * 4 / (t.refi >> 4);
      uint64_t refreshes = counter_.count[pc][int(DramOp::kRefPb)];
      uint64_t limit = h.refresh().postpone_limit + 1;
      if (refreshes + limit < intervals || refreshes > intervals + h.refresh().pullin_limit + 2) {
        h.error("PC%d: %llu REFPB in %llu intervals", pc, (unsigned long long)refreshes,
                (unsigned long long)intervals);
      }
      h.note("PC%d: %llu REFPB, %llu REFAB, debt %lld now", pc, (unsigned long long)refreshes,
             (unsigned long long)counter_.count[pc][int(DramOp::kRefAb)], (long long)h.dram().refresh_debt(pc));
    }
    // Refresh work is not taken to be activity that keeps an idle channel out of power-down, so
    // 20 us of quiet with PD_ENABLE set and PD_IDLE at 256 must reach power-down at least once.
    if (counter_.power[int(DramOp::kPde)] == 0) {
      h.error("no power-down entry in %llu idle cycles (POWER.PD_ENABLE 1, PD_IDLE 256)",
              (unsigned long long)kQuietCycles);
    }
    h.note("power-down entries %llu, exits %llu, largest debt %lld", (unsigned long long)counter_.power[int(DramOp::kPde)],
           (unsigned long long)counter_.power[int(DramOp::kPdx)], (long long)h.dram().max_refresh_debt());
  }

  uint64_t budget() const override { return kQuietCycles + 20000; }

 private:
  static constexpr uint64_t kQuietCycles = 7200;   // 20 us
  CommandCounter counter_;
  uint64_t init_cycle_ = 0;
};

SBM_REGISTER_TEST("init_only", InitOnly);

// REGISTER RESET VALUES
class RegisterReset : public Test {
 public:
  void start(Harness& h) override {
    // APB is ready in the first cycle after reset
    if (h.cycle() != h.reset_release_cycle()) h.error("test did not start in the first cycle after reset");
    expect(h, reg::kId, reg::kIdValue);
    expect(h, reg::kCtrl, 0);
    expect(h, reg::kStatus, 0);
    expect(h, reg::kPolicy, reg::policy(reg::kModeAdaptive, 8));
    expect(h, reg::kWatermark, reg::watermark(16, 48));
    expect(h, reg::kBatch, reg::batch(16, 32));
    expect(h, reg::kPortWeight, 0x1111);
    expect(h, reg::kPortQos, 8);
    expect(h, reg::kRefresh, reg::refresh(false, 8, 4));
    expect(h, reg::kPower, reg::power(true, 256));
    Timing defaults = Timing::defaults();
    for (int index = 0; index < Timing::kCount; index++) expect(h, reg::kTiming + 4 * index, defaults.at(index));
    expect(h, reg::kTimingRfm, RowHammerConfig::defaults().rfm);
    AddressMap map = AddressMap::defaults();
    for (int word = 0; word < 7; word++) {
      uint32_t value = 0;
      for (int slot = 0; slot < 4 && 4 * word + slot < AddressMap::kFields; slot++) {
        value |= uint32_t(map.select[4 * word + slot]) << (8 * slot);
      }
      expect(h, reg::kMapSel + 4 * word, value);
    }
    for (int index = 0; index < 4; index++) expect(h, reg::kMapHash + 4 * index, map.hash[index]);
    expect(h, reg::kMapCtrl, map.hash_enable ? 1 : 0);
    const uint32_t init_word0[8] = {0x30, 0x33, 0x36, 0x136, 0x236, 0x336, 0x35, 0x1035};
    const uint32_t init_word1[8] = {16, 20, 12, 12, 12, 12, 504, 504};
    for (int entry = 0; entry < kInitEntries; entry++) {
      expect(h, reg::kInit + 8 * entry, entry < 8 ? init_word0[entry] : 0);
      expect(h, reg::kInit + 8 * entry + 4, entry < 8 ? init_word1[entry] : 0);
    }

    // Unmapped addresses give PSLVERR and read 0
    for (uint32_t addr : {0x00cu, 0x0a0u, 0x0bcu, 0x230u, 0x23cu, 0x2a0u, 0xffcu}) {
      uint32_t data = 0;
      if (!h.apb_read(addr, data)) h.error("read of unmapped 0x%03x without PSLVERR", addr);
      if (data) h.error("read of unmapped 0x%03x returned 0x%x", addr, data);
    }
    if (!h.apb_write(reg::kId, 0)) h.error("write to the read-only ID without PSLVERR");
    if (!h.apb_write(reg::kWatermark, reg::watermark(48, 48))) h.error("WQ_LOW = WQ_HIGH accepted");
    expect(h, reg::kWatermark, reg::watermark(16, 48));

    // Locked registers after INIT_STARTED
    h.init();
    if (!h.apb_write(reg::kTiming, 33)) h.error("TIMING[0] written after init start without PSLVERR");
    expect(h, reg::kTiming, defaults.at(0));
    if (!h.apb_write(reg::kMapCtrl, map.hash_enable ? 0 : 1)) {
      h.error("MAP_CTRL written after init start without PSLVERR");
    }
    expect(h, reg::kMapCtrl, map.hash_enable ? 1 : 0);
  }

  void expect(Harness& h, uint32_t addr, uint32_t value) {
    uint32_t data = 0;
    if (h.apb_read(addr, data)) {
      h.error("read of 0x%03x: PSLVERR", addr);
    } else if (data != value) {
      h.error("register 0x%03x reads 0x%08x, expected 0x%08x", addr, data, value);
    }
  }

  bool done(Harness&) override { return true; }
};

SBM_REGISTER_TEST("reg_reset", RegisterReset);

// SINGLE WRITE THEN READ
// One full block written, its B awaited, then read back on the same port.
class SingleWriteRead : public Test, public Listener {
 public:
  void start(Harness& h) override {
    h.add_listener(this);
    h.init();
    port_ = int(h.random(kNumPorts));
    address_ = uint32_t(h.random(1u << 25)) << 5;
    for (auto& byte : data_) byte = uint8_t(h.rng()());
    h.axi(port_).write_block(uint8_t(h.random(kIdCount)), address_, data_);
    h.note("port %d writes block 0x%08x", port_, address_);
  }

  void tick(Harness& h) override {
    if (b_seen_ && !read_queued_) {
      h.axi(port_).read_incr(uint8_t(h.random(kIdCount)), address_, 1);
      read_queued_ = true;
    }
  }

  void on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst* burst) override {
    b_seen_ = true;
    b_resp_ = resp;
  }

  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override {
    r_seen_ = true;
    r_resp_ = resp;
    r_data_ = data;
  }

  bool done(Harness& h) override { return r_seen_ && h.all_masters_idle(); }

  void finish(Harness& h) override {
    if (b_resp_ != kRespOkay) h.error("BRESP %u, expected OKAY", b_resp_);
    if (r_resp_ != kRespOkay) h.error("RRESP %u, expected OKAY", r_resp_);
    for (int byte = 0; byte < kBlockBytes; byte++) {
      if (r_data_[byte] != data_[byte]) {
        h.error("read byte %d = 0x%02x, written 0x%02x", byte, r_data_[byte], data_[byte]);
        break;
      }
    }
  }

  uint64_t budget() const override { return 20000; }

 private:
  int port_ = 0;
  uint32_t address_ = 0;
  Block data_{};
  bool b_seen_ = false;
  bool read_queued_ = false;
  bool r_seen_ = false;
  uint8_t b_resp_ = 0xff;
  uint8_t r_resp_ = 0xff;
  Block r_data_{};
};

SBM_REGISTER_TEST("single_write_read", SingleWriteRead);

// IDLE POWER-DOWN
// PD_IDLE set short, a quiet channel must power down; a write and a read arriving in power-down
// wake it and complete with the written data.
class PowerDownIdle : public Test, public Listener {
 public:
  void start(Harness& h) override {
    harness_ = &h;
    h.add_listener(this);
    h.add_listener(&counter_);
    h.init();
    h.apb_write_ok(reg::kPower, reg::power(true, 16));
    give_up_ = h.cycle() + 4000;
  }

  void tick(Harness& h) override {
    if (!queued_ && h.dram().in_power_down()) {
      if (!(h.apb_read(reg::kStatus) & reg::kStatusPdActive)) h.error("STATUS.PD_ACTIVE clear in power-down");
      port_ = int(h.random(kNumPorts));
      address_ = uint32_t(h.random(1u << 25)) << 5;
      for (auto& byte : data_) byte = uint8_t(h.rng()());
      h.axi(port_).write_block(uint8_t(h.random(kIdCount)), address_, data_);
      queued_ = true;
    }
    if (b_seen_ && !read_queued_) {
      h.axi(port_).read_incr(uint8_t(h.random(kIdCount)), address_, 1);
      read_queued_ = true;
    }
  }

  void on_b(uint64_t, int, uint8_t, uint8_t resp, const AxiWriteBurst*) override {
    b_seen_ = true;
    if (resp != kRespOkay) harness_->error("BRESP %u", resp);
  }

  void on_r(uint64_t, int, uint8_t, const Block& data, uint8_t resp, bool, const AxiReadBurst*, int) override {
    r_seen_ = true;
    if (resp != kRespOkay) harness_->error("RRESP %u", resp);
    if (data != data_) harness_->error("read after power-down exit returned other data");
  }

  bool done(Harness& h) override { return (r_seen_ && h.all_masters_idle()) || (!queued_ && h.cycle() > give_up_); }

  void finish(Harness& h) override {
    if (!queued_) h.error("no power-down within 4000 quiet cycles with PD_IDLE 16");
    uint64_t entries = counter_.power[int(DramOp::kPde)];
    uint64_t exits = counter_.power[int(DramOp::kPdx)];
    if (entries == 0 || exits == 0) h.error("power-down entries %llu, exits %llu", (unsigned long long)entries,
                                            (unsigned long long)exits);
  }

  uint64_t budget() const override { return 20000; }

 private:
  Harness* harness_ = nullptr;
  CommandCounter counter_;
  int port_ = 0;
  uint32_t address_ = 0;
  Block data_{};
  uint64_t give_up_ = 0;
  bool queued_ = false;
  bool b_seen_ = false;
  bool read_queued_ = false;
  bool r_seen_ = false;
};

SBM_REGISTER_TEST("power_down_idle", PowerDownIdle);

// RESET IN MID-TRAFFIC, ACCESS IN THE FIRST CYCLE AFTER
// Random traffic on every port, a reset at a random cycle, then accesses offered in the first cycle
// after reset, with the second init started by init_auto_start. After the reset every write goes to
// a block of its own and is read back on its port once its B has arrived, and the blocks read in the
// first cycle were never written since the reset, so they must read zero.
class ResetFirstAccess : public Test, public Listener {
 public:
  void start(Harness& h) override {
    harness_ = &h;
    h.add_listener(this);
    h.init();
    for (int port = 0; port < kNumPorts; port++) {
      h.axi(port).knobs().bready = 0.7;
      h.axi(port).knobs().rready = 0.7;
      for (int count = 0; count < 24; count++) {
        uint32_t address = 0x01230000u + uint32_t(h.random(16)) * 32 + uint32_t(port) * 0x100000u;
        if (h.chance(0.5)) {
          queue_write(h, port, address);
        } else {
          h.axi(port).read_incr(uint8_t(h.random(kIdCount)), address, 1);
        }
      }
    }
    reset_at_ = h.cycle() + 200 + h.random(800);
  }

  void tick(Harness& h) override {
    if (!after_reset_ && h.cycle() >= reset_at_) {
      h.note("reset with %llu B and %llu R beats seen", (unsigned long long)b_total_,
             (unsigned long long)r_total_);
      h.reset();
      after_reset_ = true;
      first_cycle_ = h.cycle();
      h.set_init_auto_start(true);
      for (int port = 0; port < kNumPorts; port++) {
        uint64_t serial = h.axi(port).read_incr(uint8_t(h.random(kIdCount)), fresh_address(h, port), 1);
        expected_[serial] = Block{};
        for (int count = 0; count < 8; count++) queue_write(h, port, fresh_address(h, port));
      }
    }
    for (const auto& readback : readbacks_) {
      uint64_t serial = h.axi(readback.port).read_incr(uint8_t(h.random(kIdCount)), readback.address, 1);
      expected_[serial] = readback.data;
    }
    readbacks_.clear();
  }

  bool done(Harness& h) override { return after_reset_ && h.all_masters_idle() && expected_.empty(); }

  void finish(Harness& h) override {
    if (checked_ != kNumPorts * 9) h.error("%llu reads checked after reset, expected %d", (unsigned long long)checked_, kNumPorts * 9);
    if (harness_->cycle() <= first_cycle_) h.error("no cycle after reset");
  }

  void on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst* burst) override {
    b_total_++;
    if (!after_reset_ || !burst) return;
    if (resp != kRespOkay) harness_->error("port %d: BRESP %u after reset", port, resp);
    readbacks_.push_back({port, burst->address.addr, burst->data[0]});
  }

  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override {
    r_total_++;
    if (!after_reset_ || !burst) return;
    auto found = expected_.find(burst->serial);
    if (found == expected_.end()) return;
    checked_++;
    if (resp != kRespOkay) harness_->error("port %d: RRESP %u for 0x%08x", port, resp, burst->address.addr);
    for (int byte = 0; byte < kBlockBytes; byte++) {
      if (data[byte] != found->second[byte]) {
        harness_->error("port %d: read of 0x%08x byte %d = 0x%02x, expected 0x%02x", port, burst->address.addr,
                        byte, data[byte], found->second[byte]);
        break;
      }
    }
    expected_.erase(found);
  }

  uint64_t budget() const override { return 60000; }

 private:
  struct Readback {
    int port;
    uint32_t address;
    Block data;
  };

  // Every port draws from its own 256 MiB quarter, so fresh blocks never meet
  uint32_t fresh_address(Harness& h, int port) {
    uint32_t address = 0;
    do {
      address = (uint32_t(port) << 28) | uint32_t(h.random(1u << 23)) << 5;
    } while (!used_.insert(address).second);
    return address;
  }

  void queue_write(Harness& h, int port, uint32_t address) {
    Block data;
    for (auto& byte : data) byte = uint8_t(h.rng()());
    h.axi(port).write_block(uint8_t(h.random(kIdCount)), address, data);
  }

  Harness* harness_ = nullptr;
  bool after_reset_ = false;
  uint64_t reset_at_ = 0;
  uint64_t first_cycle_ = 0;
  std::set<uint32_t> used_;
  std::vector<Readback> readbacks_;
  std::map<uint64_t, Block> expected_;
  uint64_t b_total_ = 0;
  uint64_t r_total_ = 0;
  uint64_t checked_ = 0;
};

SBM_REGISTER_TEST("reset_first_access", ResetFirstAccess);

}  // namespace
}  // namespace sbm
