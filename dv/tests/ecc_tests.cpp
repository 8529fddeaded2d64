#include <algorithm>
#include <array>
#include <set>
#include <vector>

#include "ecc_test.h"

#include "../../sw/sbm_regs.h"

namespace sbm {
namespace {

// CODE SELF-TEST
class EccCodeSelftest : public Test {
 public:
  void start(Harness& h) override {
    unsigned faults = ecc_code_selftest([&h](const std::string& line) { h.note("%s", line.c_str()); });
    if (faults) h.error("SEC-DED self-test: %u faults", faults);
  }
  bool done(Harness&) override { return true; }
};
SBM_REGISTER_TEST("ecc_code_selftest", EccCodeSelftest);

// ERRORS MET BY HOST READS
// Every codeword bit of every word of a block, once on its own and twice paired with another bit,
// flipped in blocks spread over both pseudo-channels. Each block is read from a port other than
// the one that wrote it, and every beat is predicted by the reference model.
class EccErrorTest : public EccTest {
 protected:
  void run_cases(Harness& h, const std::vector<FlipCase>& cases, Draw& draw) {
    std::vector<uint32_t> blocks = distinct_blocks(draw, cases.size());
    write_blocks(h, blocks, draw);
    std::vector<Block> data_xor(cases.size());
    std::vector<uint32_t> check_xor(cases.size());
    for (size_t index = 0; index < cases.size(); index++) {
      flip_pattern(cases[index], data_xor[index], check_xor[index]);
      flip(h, blocks[index], data_xor[index], check_xor[index]);
    }
    clear_status(h);
    Mark from = mark(h);
    uint64_t reads = ref_.stats().reads;
    read_blocks(h, blocks, 1);
    expect(h, ref_.stats().reads - reads == cases.size(), "%llu of %zu reads checked",
           (unsigned long long)(ref_.stats().reads - reads), cases.size());
    check_counters(h, from, "host reads of flipped blocks");
    check_status(h, from, false, "host reads of flipped blocks");
    for (size_t index = 0; index < cases.size(); index++) unflip(h, blocks[index], data_xor[index], check_xor[index]);
    checked_ += cases.size();
  }

  size_t checked_ = 0;
};

class EccSingleErrors : public EccErrorTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<FlipCase> cases;
    for (int word = 0; word < kBlockWords; word++) {
      for (int bit = 0; bit < kCodewordBits; bit++) cases.push_back({word, bit, -1});
    }
    run_cases(h, cases, draw);
    h.note("single errors: %zu blocks read, one flipped bit each", checked_);
  }
};
SBM_REGISTER_TEST("ecc_single_errors", EccSingleErrors);

class EccDoubleErrors : public EccErrorTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<FlipCase> cases;
    for (int word = 0; word < kBlockWords; word++) {
      for (int bit = 0; bit < kCodewordBits; bit++) {
        cases.push_back({word, bit, (bit + 1) % kCodewordBits});
        cases.push_back({word, bit, (bit + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits});
      }
    }
    run_cases(h, cases, draw);
    h.note("double errors: %zu blocks read, two flipped bits each", checked_);
  }
};
SBM_REGISTER_TEST("ecc_double_errors", EccDoubleErrors);

// REPORTING, ONE READ AT A TIME
// Counters, sticky bits, the log and irq after single reads: the log keeps the first error until
// LOG_VALID is cleared, the status bits are write-1-to-clear, irq follows each enabled bit, and a
// beat with errors in two words logs the lower word.
class EccReporting : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 12);
    write_blocks(h, blocks, draw);
    uint32_t status = h.apb_read(reg::kEccStatus);
    expect(h, status == 0 && !h.irq(), "ECC_STATUS 0x%x and irq %d before any error", status, h.irq());

    // A CE, then a second CE that the log must not take
    Mark first = mark(h);
    read_one(h, blocks[0], {1, 17, -1});
    check_counters(h, first, "first CE");
    check_status(h, first, true, "first CE");
    expect(h, !h.irq(), "irq high with both interrupt enables clear");
    uint32_t log_addr = h.apb_read(reg::kEccLogAddr), log_info = h.apb_read(reg::kEccLogInfo);
    Mark second = mark(h);
    read_one(h, blocks[1], {3, 70, -1});
    check_counters(h, second, "second CE");
    expect(h, h.apb_read(reg::kEccLogAddr) == log_addr && h.apb_read(reg::kEccLogInfo) == log_info,
           "the log changed on a second error while LOG_VALID was set");

    // irq follows CE with its enable, one cycle after the write
    set_ctrl(h, reg::kEccCtrlEn | reg::kEccCtrlCeIrqEn);
    expect(h, h.irq(), "irq low with ECC_STATUS.CE and CE_IRQ_EN set");
    h.apb_write_ok(reg::kEccStatus, reg::kEccStatusUe | reg::kEccStatusLogValid);
    h.step(2);
    expect(h, h.irq() && (h.apb_read(reg::kEccStatus) & reg::kEccStatusCe), "writing 1 to UE and LOG_VALID cleared CE");
    h.apb_write_ok(reg::kEccStatus, 0);
    expect(h, h.apb_read(reg::kEccStatus) == reg::kEccStatusCe, "writing 0 to ECC_STATUS changed it");
    h.apb_write_ok(reg::kEccStatus, reg::kEccStatusCe);
    h.step(2);
    expect(h, !h.irq() && h.apb_read(reg::kEccStatus) == 0, "irq %d and ECC_STATUS 0x%x after clearing CE", h.irq(),
           h.apb_read(reg::kEccStatus));

    // A UE with only CE_IRQ_EN set leaves irq low until UE_IRQ_EN is set
    Mark third = mark(h);
    read_one(h, blocks[2], {0, 5, 66});
    check_counters(h, third, "UE");
    check_status(h, third, true, "UE");
    expect(h, !h.irq(), "irq high on a UE with only CE_IRQ_EN set");
    set_ctrl(h, reg::kEccCtrlEn | reg::kEccCtrlUeIrqEn);
    expect(h, h.irq(), "irq low with ECC_STATUS.UE and UE_IRQ_EN set");
    set_ctrl(h, reg::kEccCtrlEn);
    expect(h, !h.irq(), "irq high after UE_IRQ_EN was cleared");
    clear_status(h);

    // Errors in two words of one beat: both counted, the lower word logged
    Mark fourth = mark(h);
    FlipCase high{2, 40, 3};
    Block data_xor, extra;
    uint32_t check_xor, extra_check;
    flip_pattern(high, data_xor, check_xor);
    flip_pattern({0, 64 + 5, -1}, extra, extra_check);
    for (int byte = 0; byte < kBlockBytes; byte++) data_xor[size_t(byte)] ^= extra[size_t(byte)];
    check_xor ^= extra_check;
    flip(h, blocks[3], data_xor, check_xor);
    read_blocks(h, {blocks[3]}, 2);
    check_counters(h, fourth, "CE in word 0 and UE in word 2");
    check_status(h, fourth, true, "CE in word 0 and UE in word 2");
    unflip(h, blocks[3], data_xor, check_xor);

    // Every word of a block flipped once, read twice: eight errors, the log keeping the first
    clear_status(h);
    Mark fifth = mark(h);
    Block all{};
    for (int word = 0; word < kBlockWords; word++) all[size_t(8 * word + word)] = 0x80;
    flip(h, blocks[4], all, 0);
    read_blocks(h, {blocks[4]}, 0);
    read_blocks(h, {blocks[4]}, 3);
    check_counters(h, fifth, "a CE in every word, read twice");
    check_status(h, fifth, true, "a CE in every word, read twice");
    unflip(h, blocks[4], all, 0);

    // The same read once more after the flips are undone reports nothing
    clear_status(h);
    Mark sixth = mark(h);
    read_blocks(h, {blocks[4], blocks[0]}, 1);
    check_counters(h, sixth, "clean reads");
    check_status(h, sixth, true, "clean reads");
  }

  void read_one(Harness& h, uint32_t addr, const FlipCase& item) {
    Block data_xor;
    uint32_t check_xor;
    flip_pattern(item, data_xor, check_xor);
    flip(h, addr, data_xor, check_xor);
    read_blocks(h, {addr}, int(item.word));
    unflip(h, addr, data_xor, check_xor);
  }

  // A field changes in the cycle after the access phase, and irq one cycle after that
  void set_ctrl(Harness& h, uint32_t value) {
    h.apb_write_ok(reg::kEccCtrl, value);
    h.step(2);
  }
};
SBM_REGISTER_TEST("ecc_reporting", EccReporting);

// CHECK-BIT INJECTION
// ECC_INJECT puts its pattern on the next write burst of its pseudo-channel, which the DRAM model
// is told to expect, and the next read of the block meets the planted error.
class EccInject : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 40);
    std::vector<uint32_t> pc_blocks[kNumPc];
    for (uint32_t addr : blocks) pc_blocks[location_pc(location(addr))].push_back(addr);
    write_blocks(h, blocks, draw);

    struct Case {
      uint8_t flip;
      int word;
      int pc;
    };
    const Case cases[] = {{0x01, 0, 0}, {0x80, 3, 1}, {0x24, 1, 0}, {0x03, 2, 1}, {0x40, 2, 0}, {0x81, 3, 0},
                          {0x10, 1, 1}, {0x0c, 0, 1}};
    size_t used[kNumPc] = {};
    for (const Case& item : cases) {
      if (used[item.pc] + 2 > pc_blocks[item.pc].size()) break;
      uint32_t target = pc_blocks[item.pc][used[item.pc]++];
      uint32_t other = pc_blocks[1 - item.pc][used[1 - item.pc]++];
      uint32_t pattern = uint32_t(item.flip) << (8 * item.word);

      // Armed, the register reads ARM until the burst has gone
      uint32_t value = reg::ecc_inject(item.flip, uint32_t(item.word), uint32_t(item.pc), true);
      h.apb_write_ok(reg::kEccInject, value);
      h.dram().expect_check_xor(item.pc, pattern);
      uint32_t armed = h.apb_read(reg::kEccInject);
      expect(h, armed == value, "ECC_INJECT reads 0x%08x after arming with 0x%08x", armed, value);

      // A write of the other pseudo-channel first takes nothing
      write_one(h, other, draw);
      expect(h, h.apb_read(reg::kEccInject) & reg::kEccInjectArm, "ARM cleared by a write of the other pseudo-channel");
      write_one(h, target, draw);
      expect(h, !h.dram().check_xor_pending(item.pc), "the armed pattern did not reach a write of PC%d", item.pc);
      uint32_t after = h.apb_read(reg::kEccInject);
      expect(h, !(after & reg::kEccInjectArm), "ARM still set after the burst (0x%08x)", after);

      // The next read meets the planted error
      Block none{};
      ref_.inject(location(target), none, pattern, h.cycle());
      clear_status(h);
      Mark from = mark(h);
      read_blocks(h, {target}, item.pc + 1);
      check_counters(h, from, "read of an injected block");
      check_status(h, from, true, "read of an injected block");
      ref_.clear_injection(location(target));
      write_one(h, target, draw);
    }

    // Disarmed before any write, the pattern goes nowhere
    h.apb_write_ok(reg::kEccInject, reg::ecc_inject(0x11, 1, 0, true));
    h.apb_write_ok(reg::kEccInject, reg::ecc_inject(0x11, 1, 0, false));
    expect(h, !(h.apb_read(reg::kEccInject) & reg::kEccInjectArm), "ARM set after a write with ARM clear");
    uint32_t target = pc_blocks[0][used[0]];
    write_one(h, target, draw);
    clear_status(h);
    Mark from = mark(h);
    read_blocks(h, {target}, 2);
    check_counters(h, from, "read after a disarmed injection");
    check_status(h, from, true, "read after a disarmed injection");
  }

  void write_one(Harness& h, uint32_t addr, Draw& draw) { write_blocks(h, {addr}, draw); }
};
SBM_REGISTER_TEST("ecc_inject", EccInject);

// ENABLING (R28)
// ECC_CTRL.EN resets from ecc_enable, high and low, with initialization started by a register
// write and by init_auto_start. Before INIT_STARTED, EN can be written and the ECC mode bit of the
// init table follows it. After, a write that would change EN gets PSLVERR and leaves the register
// unchanged, while the interrupt enables stay writable. Each case then runs full writes and reads,
// and the DRAM must be in ECC mode exactly when EN is set.
class EccEnable : public EccTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool = distinct_blocks(draw, 24);
    MixShape shape;
    shape.pool = pool;
    shape.partial = 0;
    shape.count = 40;
    int round = 0;
    for (bool input : {false, true}) {
      for (bool auto_start : {false, true}) {
        for (bool write_en : {false, true}) {
          if (auto_start && write_en) continue;
          h.set_ecc_enable(input);
          h.set_init_auto_start(auto_start);
          h.reset(int(draw.below(8)) + 2);
          uint32_t ctrl = h.apb_read(reg::kEccCtrl);
          expect(h, ctrl == (input ? reg::kEccCtrlEn : 0), "ecc_enable %d: ECC_CTRL reads 0x%x after reset", input, ctrl);
          // The input is static: a change after reset leaves EN alone
          h.set_ecc_enable(!input);
          h.step(2);
          ctrl = h.apb_read(reg::kEccCtrl);
          expect(h, ctrl == (input ? reg::kEccCtrlEn : 0), "ecc_enable changed after reset: ECC_CTRL reads 0x%x", ctrl);
          h.set_ecc_enable(input);

          bool enabled = input;
          if (!auto_start) {
            uint32_t word0 = h.apb_read(reg::kInit + 8 * kEccInitEntry);
            expect(h, word0 == (input ? 0x10336u : 0x336u), "INIT[5] word 0 reads 0x%x with EN %d", word0, input);
            if (!input) {
              bool refused = h.apb_write(reg::kEccInject, reg::ecc_inject(1, 0, 0, true));
              expect(h, refused, "ECC_INJECT armed with EN clear without PSLVERR");
            }
            if (write_en) {
              enabled = !input;
              bool error = h.apb_write(reg::kEccCtrl, enabled ? reg::kEccCtrlEn : 0);
              expect(h, !error, "ECC_CTRL write before initialization gave PSLVERR");
              word0 = h.apb_read(reg::kInit + 8 * kEccInitEntry);
              expect(h, word0 == (enabled ? 0x10336u : 0x336u), "INIT[5] word 0 reads 0x%x after EN was written %d",
                     word0, enabled);
            }
            init(h);
          } else {
            h.wait_init_done();
          }
          ref_.set_ecc(enabled);
          expect(h, h.dram().ecc_mode() == enabled, "round %d: DRAM ECC mode %d with EN %d", round, h.dram().ecc_mode(),
                 enabled);

          // Locked EN, free interrupt enables
          uint32_t en = enabled ? reg::kEccCtrlEn : 0;
          bool refused = h.apb_write(reg::kEccCtrl, en ^ reg::kEccCtrlEn);
          uint32_t after = h.apb_read(reg::kEccCtrl);
          expect(h, refused && after == en, "round %d: ECC_CTRL write changing EN after INIT_STARTED: PSLVERR %d, reads 0x%x",
                 round, refused, after);
          bool error = h.apb_write(reg::kEccCtrl, en | reg::kEccCtrlCeIrqEn | reg::kEccCtrlUeIrqEn);
          after = h.apb_read(reg::kEccCtrl);
          expect(h, !error && after == (en | reg::kEccCtrlCeIrqEn | reg::kEccCtrlUeIrqEn),
                 "round %d: interrupt enables after INIT_STARTED: PSLVERR %d, reads 0x%x", round, error, after);
          h.apb_write_ok(reg::kEccCtrl, en);

          uint64_t checked = h.dram().ecc_writes_checked();
          for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round), p, shape));
          settle(h, 50000, "traffic after enabling");
          expect(h, (h.dram().ecc_writes_checked() > checked) == enabled, "round %d: %llu writes checked in ECC mode with EN %d",
                 round, (unsigned long long)(h.dram().ecc_writes_checked() - checked), enabled);
          round++;
        }
      }
    }
    h.set_init_auto_start(false);
  }
};
SBM_REGISTER_TEST("ecc_enable_input", EccEnable);

// REGISTER HEADER AND TABLE OF THE ECC REGISTERS
// Every ECC field but those of the patrol scrub is typed in from the register tables with its offset, bits, reset value and
// access. Reset values are read before initialization with ecc_enable low, writable fields are
// written and read back, read-only and unmapped addresses refuse writes, and the software header's
// offsets and masks are compared where it defines them.
class EccRegisterTable : public EccTest {
 public:
  EccRegisterTable() { ecc_input_ = false; drain_at_end_ = false; }

  void run(Harness& h) override {
    struct Field {
      const char* name;
      uint32_t offset;
      unsigned lsb, width;
      uint32_t reset;
      bool writable;
    };
    const Field fields[] = {
        {"ECC_CTRL.EN", 0x240, 0, 1, 0, true},          {"ECC_CTRL.CE_IRQ_EN", 0x240, 4, 1, 0, true},
        {"ECC_CTRL.UE_IRQ_EN", 0x240, 5, 1, 0, true},   {"ECC_STATUS.CE", 0x244, 0, 1, 0, false},
        {"ECC_STATUS.UE", 0x244, 1, 1, 0, false},       {"ECC_STATUS.LOG_VALID", 0x244, 2, 1, 0, false},
        {"ECC_LOG_ADDR.COL", 0x248, 0, 5, 0, false},    {"ECC_LOG_ADDR.BANK", 0x248, 8, 4, 0, false},
        {"ECC_LOG_ADDR.ROW", 0x248, 16, 15, 0, false},  {"ECC_LOG_ADDR.PC", 0x248, 31, 1, 0, false},
        {"ECC_LOG_INFO.SYNDROME", 0x24c, 0, 8, 0, false}, {"ECC_LOG_INFO.WORD", 0x24c, 8, 2, 0, false},
        {"ECC_LOG_INFO.UE", 0x24c, 12, 1, 0, false},    {"ECC_LOG_INFO.SOURCE", 0x24c, 16, 2, 0, false},
        {"ECC_INJECT.FLIP", 0x250, 0, 8, 0, true},      {"ECC_INJECT.WORD", 0x250, 8, 2, 0, true},
        {"ECC_INJECT.PC", 0x250, 12, 1, 0, true},       {"ECC_INJECT.ARM", 0x250, 16, 1, 0, false},
    };
    auto bits = [](unsigned lsb, unsigned width) { return uint32_t(((uint64_t(1) << width) - 1) << lsb); };
    std::set<uint32_t> offsets;
    for (const Field& field : fields) offsets.insert(field.offset);
    auto used = [&](uint32_t offset, bool writable_only) {
      uint32_t mask = 0;
      for (const Field& field : fields) {
        if (field.offset == offset && (field.writable || !writable_only)) mask |= bits(field.lsb, field.width);
      }
      return mask;
    };

    // Reset values and reserved bits, before initialization
    for (const Field& field : fields) {
      uint32_t data = 0;
      bool error = h.apb_read(field.offset, data);
      uint32_t value = (data & bits(field.lsb, field.width)) >> field.lsb;
      expect(h, !error && value == field.reset, "%s after reset reads %u (register 0x%08x, PSLVERR %d), expected %u",
             field.name, value, data, error, field.reset);
    }
    for (uint32_t offset : offsets) {
      uint32_t data = h.apb_read(offset);
      expect(h, (data & ~used(offset, false)) == 0, "register 0x%03x reads 0x%08x with reserved bits set", offset, data);
    }
    for (uint32_t c = 0; c < kNumPc; c++) {
      for (uint32_t offset : {reg::kCntEccCe, reg::kCntEccUe}) {
        uint32_t data = 0;
        expect(h, !h.apb_read(offset + 16 * c, data), "counter at 0x%03x: read gave PSLVERR", offset + 16 * c);
        expect(h, data == 0, "counter at 0x%03x reads %u before any traffic", offset + 16 * c, data);
        uint32_t before = data;
        bool error = h.apb_write(offset + 16 * c, 0x1234);
        h.apb_read(offset + 16 * c, data);
        expect(h, error && data == before, "counter at 0x%03x: write gave PSLVERR %d and left %u", offset + 16 * c,
               error, data);
      }
    }

    // Writable fields, all bits then reserved bits too, then back to reset
    const std::pair<uint32_t, uint32_t> writes[] = {
        {0x240, 0x00000031u}, {0x240, 0xffffffcfu}, {0x250, 0x000012a5u}, {0x250, 0xfffefcffu},
    };
    for (const auto& write : writes) {
      bool error = h.apb_write(write.first, write.second);
      uint32_t data = h.apb_read(write.first);
      uint32_t want = write.second & used(write.first, true);
      expect(h, !error && data == want, "0x%03x: wrote 0x%08x (PSLVERR %d), reads 0x%08x, expected 0x%08x", write.first,
             write.second, error, data, want);
    }
    for (uint32_t offset : {0x240u, 0x250u}) h.apb_write_ok(offset, 0);

    // ECC_STATUS is write-1-to-clear, the log is read-only, and the next two words are unmapped
    h.apb_write_ok(reg::kEccStatus, 0xffffffffu);
    expect(h, h.apb_read(reg::kEccStatus) == 0, "ECC_STATUS set by a write");
    for (uint32_t offset : {reg::kEccLogAddr, reg::kEccLogInfo}) {
      expect(h, h.apb_write(offset, 0xffffffffu), "write to read-only 0x%03x without PSLVERR", offset);
      expect(h, h.apb_read(offset) == 0, "read-only 0x%03x changed by a write", offset);
    }
    for (uint32_t offset : {0x258u, 0x25cu}) {
      uint32_t data = 1;
      expect(h, h.apb_read(offset, data) && data == 0, "unmapped 0x%03x: read gave data 0x%x without PSLVERR", offset, data);
      expect(h, h.apb_write(offset, 1), "unmapped 0x%03x: write without PSLVERR", offset);
    }

#ifdef SBM_ECC_CTRL
    const std::pair<uint32_t, uint32_t> header[] = {
        {SBM_ECC_CTRL, 0x240},        {SBM_ECC_STATUS, 0x244},     {SBM_ECC_LOG_ADDR, 0x248},
        {SBM_ECC_LOG_INFO, 0x24c},    {SBM_ECC_INJECT, 0x250},     {SBM_SCRUB_INTERVAL, 0x254},
        {SBM_CNT_ECC_CE(0), 0x260},   {SBM_CNT_ECC_UE(0), 0x264},  {SBM_CNT_SCRUB(0), 0x268},
        {SBM_CNT_SCRUB_WB(0), 0x26c}, {SBM_CNT_ECC_CE(1), 0x270},  {SBM_CNT_SCRUB_WB(1), 0x27c},
    };
    for (const auto& entry : header) {
      expect(h, entry.first == entry.second, "header offset 0x%03x, register table 0x%03x", entry.first, entry.second);
    }
    const std::pair<const char*, std::pair<uint32_t, uint32_t>> masks[] = {
        {"ECC_CTRL.EN", {SBM_ECC_CTRL_EN, bits(0, 1)}},
        {"ECC_CTRL.CE_IRQ_EN", {SBM_ECC_CTRL_CE_IRQ_EN, bits(4, 1)}},
        {"ECC_CTRL.UE_IRQ_EN", {SBM_ECC_CTRL_UE_IRQ_EN, bits(5, 1)}},
        {"ECC_STATUS.CE", {SBM_ECC_STATUS_CE, bits(0, 1)}},
        {"ECC_STATUS.UE", {SBM_ECC_STATUS_UE, bits(1, 1)}},
        {"ECC_STATUS.LOG_VALID", {SBM_ECC_STATUS_LOG_VALID, bits(2, 1)}},
        {"ECC_LOG_ADDR.COL", {SBM_ECC_LOG_COL_MASK, bits(0, 5)}},
        {"ECC_LOG_ADDR.BANK", {SBM_ECC_LOG_BANK_MASK, bits(8, 4)}},
        {"ECC_LOG_ADDR.ROW", {SBM_ECC_LOG_ROW_MASK, bits(16, 15)}},
        {"ECC_LOG_ADDR.PC", {SBM_ECC_LOG_PC, bits(31, 1)}},
        {"ECC_LOG_INFO.SYNDROME", {SBM_ECC_LOG_SYNDROME_MASK, bits(0, 8)}},
        {"ECC_LOG_INFO.WORD", {SBM_ECC_LOG_WORD_MASK, bits(8, 2)}},
        {"ECC_LOG_INFO.UE", {SBM_ECC_LOG_UE, bits(12, 1)}},
        {"ECC_LOG_INFO.SOURCE", {SBM_ECC_LOG_SOURCE_MASK, bits(16, 2)}},
        {"ECC_INJECT.FLIP", {SBM_ECC_INJECT_FLIP_MASK, bits(0, 8)}},
        {"ECC_INJECT.WORD", {SBM_ECC_INJECT_WORD_MASK, bits(8, 2)}},
        {"ECC_INJECT.PC", {SBM_ECC_INJECT_PC, bits(12, 1)}},
        {"ECC_INJECT.ARM", {SBM_ECC_INJECT_ARM, bits(16, 1)}},
        {"SCRUB_INTERVAL.INTERVAL", {SBM_SCRUB_INTERVAL_MASK, bits(0, 24)}},
        {"log sources host, RMW, scrub", {SBM_ECC_SOURCE_HOST | SBM_ECC_SOURCE_RMW << 4 | SBM_ECC_SOURCE_SCRUB << 8, 0x210}},
        {"ECC mode register and bit", {SBM_MR_ECC_MODE_MR << 4 | SBM_MR_ECC_MODE_BIT, 0x31}},
    };
    for (const auto& entry : masks) {
      expect(h, entry.second.first == entry.second.second, "%s: header 0x%08x, register table 0x%08x", entry.first,
             entry.second.first, entry.second.second);
    }
#else
    h.error("the register header defines no ECC registers (SBM_ECC_CTRL and the rest), so it cannot be compared");
#endif
    h.note("ECC register table: %zu fields checked", sizeof fields / sizeof fields[0]);
  }
};
SBM_REGISTER_TEST("ecc_reg_header", EccRegisterTable);

// SCRUB REGISTERS
// SCRUB_INTERVAL resets to 0 and holds 24 bits, and the scrub counters read zero before any traffic
// and refuse writes
class EccScrubRegisters : public EccTest {
 public:
  EccScrubRegisters() { ecc_input_ = false; drain_at_end_ = false; }

  void run(Harness& h) override {
    uint32_t data = 1;
    bool error = h.apb_read(reg::kScrubInterval, data);
    expect(h, !error && data == 0, "SCRUB_INTERVAL after reset reads 0x%x (PSLVERR %d)", data, error);
    for (uint32_t value : {0x00a5a5a5u, 0xff5a5a5au}) {
      error = h.apb_write(reg::kScrubInterval, value);
      bool read_error = h.apb_read(reg::kScrubInterval, data);
      expect(h, !error && !read_error && data == (value & 0xffffffu),
             "SCRUB_INTERVAL: wrote 0x%08x (PSLVERR %d), read 0x%08x (PSLVERR %d), expected 0x%08x", value, error, data,
             read_error, value & 0xffffffu);
    }
    error = h.apb_write(reg::kScrubInterval, 0);
    expect(h, !error && h.apb_read(reg::kScrubInterval) == 0, "SCRUB_INTERVAL not restored to 0 (PSLVERR %d)", error);
    for (uint32_t c = 0; c < kNumPc; c++) {
      for (uint32_t offset : {reg::kCntScrub, reg::kCntScrubWb}) {
        error = h.apb_read(offset + 16 * c, data);
        expect(h, !error && data == 0, "counter at 0x%03x reads %u before any traffic (PSLVERR %d)", offset + 16 * c,
               data, error);
        error = h.apb_write(offset + 16 * c, 0x1234);
        expect(h, error, "counter at 0x%03x: write without PSLVERR", offset + 16 * c);
      }
    }
  }
};
SBM_REGISTER_TEST("ecc_scrub_registers", EccScrubRegisters);

// FULL WRITES THEN READS
// Bursts of full beats from every port on random data, then reads of every block from other
// ports. The DRAM model checks the check bits of every write, and the reference model the data.
class EccWriteRead : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> bases = distinct_blocks(draw, 192);
    std::vector<std::pair<uint32_t, uint8_t>> bursts;
    for (size_t index = 0; index < bases.size(); index++) {
      uint32_t addr = bases[index];
      uint8_t len = uint8_t(draw.below(4));
      uint32_t room = (0x1000 - (addr & 0xfff)) / kBlockBytes;
      len = uint8_t(std::min<uint32_t>(len, room - 1));
      std::vector<Block> data;
      for (unsigned beat = 0; beat <= len; beat++) data.push_back(draw.block());
      h.axi(int(index % kNumPorts)).write_incr(uint8_t(draw.below(kIdCount)), addr, data);
      bursts.push_back({addr, len});
    }
    settle(h, 100000, "writes");
    for (size_t index = 0; index < bursts.size(); index++) {
      int port = int((index + 1 + draw.below(kNumPorts - 1)) % kNumPorts);
      h.axi(port).read_incr(uint8_t(draw.below(kIdCount)), bursts[index].first, bursts[index].second + 1u);
    }
    settle(h, 100000, "reads");
    // Reads forwarded from the write queue can finish before every write has reached the DRAM
    uint64_t beats = 0;
    for (const auto& burst : bursts) beats += burst.second + 1u;
    uint64_t end = h.cycle() + 20000;
    while (h.dram().ecc_writes_checked() < beats && h.cycle() < end) cycles(h, 1);
    expect(h, h.dram().ecc_mode(), "the DRAM is not in ECC mode after initialization with ECC_CTRL.EN set");
    expect(h, h.dram().ecc_writes_checked() >= beats, "%llu writes checked in ECC mode, %llu beats written",
           (unsigned long long)h.dram().ecc_writes_checked(), (unsigned long long)beats);
    expect(h, ref_.stats().reads == beats, "%llu read beats checked, %llu expected",
           (unsigned long long)ref_.stats().reads, (unsigned long long)beats);
    h.note("full writes then reads: %llu beats, %llu writes checked in ECC mode", (unsigned long long)beats,
           (unsigned long long)h.dram().ecc_writes_checked());
  }
};
SBM_REGISTER_TEST("ecc_write_read", EccWriteRead);

// RANDOM MIX WITH ECC
// Full-size writes with every strobe set, and reads, in INCR, WRAP and FIXED bursts, on a pool that every port shares and anywhere in the
// channel, as in the random mix without ECC. Now and then a port reads one of a few blocks that
// were written at the start and carry a flipped bit or two; traffic never writes those.
class EccRandomMix : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    prepare_flipped(h, draw);

    MixShape shared;
    shared.pool = pool_of(draw, 64);
    shared.count = 600;
    shared.partial = 0;
    MixShape anywhere;
    anywhere.count = 600;
    anywhere.max_len = 7;
    anywhere.partial = 0;
    anywhere.wrap_fixed = 0.1;
    for (int p = 0; p < kNumPorts; p++) {
      auto first = mix(h.seed(), p, shared);
      auto second = mix(h.seed() + 1000, p, anywhere);
      auto toggle = std::make_shared<bool>(false);
      auto pick = std::make_shared<Draw>(port_seed(h.seed(), p) + 7);
      traffic_.set_source(p, [=](Access& access) {
        if (!flipped_.empty() && pick->one_in(16)) {
          access = read_access(uint8_t(pick->below(kIdCount)), flipped_[pick->below(flipped_.size())]);
          return true;
        }
        for (int tries = 0; tries < 8; tries++) {
          *toggle = !*toggle;
          if (!(*toggle ? first(access) : second(access)) && !(*toggle ? second(access) : first(access))) return false;
          if (!touches_flipped(access)) return true;
        }
        return false;
      });
    }
  }

  std::vector<uint32_t> pool_of(Draw& draw, size_t count) {
    std::vector<uint32_t> pool;
    while (pool.size() < count) {
      uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
      if (!flipped_locations_.count(location(addr))) pool.push_back(addr);
    }
    return pool;
  }

  void prepare_flipped(Harness& h, Draw& draw) {
    flipped_ = distinct_blocks(draw, 8);
    write_blocks(h, flipped_, draw);
    for (size_t index = 0; index < flipped_.size(); index++) {
      FlipCase item{int(draw.below(kBlockWords)), int(draw.below(kCodewordBits)), -1};
      if (index % 2) item.second = (item.first + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits;
      Block data_xor;
      uint32_t check_xor;
      flip_pattern(item, data_xor, check_xor);
      flip(h, flipped_[index], data_xor, check_xor);
      flipped_locations_.insert(location(flipped_[index]));
    }
  }

  bool touches_flipped(const Access& access) const {
    if (!access.write) return false;
    for (unsigned beat = 0; beat <= access.address.len; beat++) {
      if (flipped_locations_.count(location(beat_address(access.address, beat)))) return true;
    }
    return false;
  }

  uint64_t budget() const override { return 400000; }

  std::vector<uint32_t> flipped_;
  std::set<uint32_t> flipped_locations_;
};
SBM_REGISTER_TEST("ecc_random_mix", EccRandomMix);

using EccRandomMixStress = Disturbed<EccRandomMix, kResets | kErrors | kBackpressure | kRegisterWrites>;
SBM_REGISTER_TEST("ecc_random_mix_stress", EccRandomMixStress);

// RESET IN MID-TRAFFIC WITH ECC
// Three resets land in full-write and read traffic with ecc_enable high, the last two with
// initialization started by a register write and by init_auto_start. In the first cycle after
// each reset the test starts an APB read and raises an AXI read and write on every port, which
// wait for INIT_DONE and must then run with ECC on. Data written before a reset reads back as zero.
class EccResetMidTraffic : public EccTest {
  void run(Harness& h) override {
    Draw draw(h.seed());
    std::vector<uint32_t> pool = distinct_blocks(draw, 32);
    MixShape shape;
    shape.pool = pool;
    shape.max_len = 3;
    shape.partial = 0;
    for (int round = 0; round < 3; round++) {
      if (round == 0) {
        init_ecc(h);
      } else if (round == 1) {
        h.start_init();
        h.wait_init_done();
      } else {
        h.wait_init_done();
      }
      expect(h, h.dram().ecc_mode(), "round %d: the DRAM is not in ECC mode after initialization", round);
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + uint64_t(round), p, shape));
      cycles(h, 1500 + draw.below(1500));

      if (round == 1) h.set_init_auto_start(true);
      h.reset(int(draw.below(12)) + 1);
      uint64_t released = h.cycle();
      traffic_.clear_sources();
      for (int p = 0; p < kNumPorts; p++) {
        h.axi(p).read_incr(uint8_t(p), pool[draw.below(pool.size())], 1);
        h.axi(p).write_block(uint8_t(p + 8), pool[draw.below(pool.size())], draw.block());
      }
      uint64_t handshakes = accepted(h);
      uint32_t status = 0xffffffffu;
      bool error = h.apb_read(reg::kStatus, status);
      expect(h, h.cycle() == released + 2, "APB read in the first cycle after reset took %llu cycles",
             (unsigned long long)(h.cycle() - released));
      expect(h, !error && (status & reg::kStatusInitDone) == 0, "STATUS after reset reads 0x%x (PSLVERR %d)", status,
             error);
      cycles(h, 200);
      expect(h, accepted(h) == handshakes, "round %d: AXI handshakes accepted before initialization", round);
    }
    h.set_init_auto_start(false);
    h.wait_init_done();
    expect(h, h.dram().ecc_mode(), "the DRAM is not in ECC mode after the last initialization");
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() + 99, p, shape));
    cycles(h, 2000);
    for (int p = 0; p < kNumPorts; p++) {
      MixShape reads = shape;
      reads.write = 0;
      reads.count = 64;
      traffic_.set_source(p, mix(h.seed() + 77, p, reads));
    }
  }

  uint64_t accepted(Harness& h) {
    uint64_t count = 0;
    for (int p = 0; p < kNumPorts; p++) count += h.axi(p).aw_count() + h.axi(p).w_count() + h.axi(p).ar_count();
    return count;
  }
};
SBM_REGISTER_TEST("ecc_reset_mid_traffic", EccResetMidTraffic);

// A partial write, then reads of its block from the other ports, some sent before its B
class EccPartialWriteRead : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 64);
    write_blocks(h, blocks, draw);
    for (size_t index = 0; index < blocks.size(); index++) {
      int writer = int(index % kNumPorts);
      h.axi(writer).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), partial_strobe(draw));
      for (int other = 1; other < kNumPorts; other++) {
        if (index % 2 == 0) cycles(h, draw.below(40));
        h.axi((writer + other) % kNumPorts).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
      }
    }
    settle(h, 100000, "partial writes and reads");
    for (size_t index = 0; index < blocks.size(); index++) {
      h.axi(int((index + 2) % kNumPorts)).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
    }
  }
};
SBM_REGISTER_TEST("ecc_partial_write_read", EccPartialWriteRead);

// Two and three partial writes to one block from different ports, with reads between them, and a
// full write behind a partial one
class EccPartialRace : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 24);
    write_blocks(h, blocks, draw);
    for (int round = 0; round < 48; round++) {
      uint32_t block = blocks[draw.below(blocks.size())];
      int writers = 2 + int(draw.below(2));
      int first = int(draw.below(kNumPorts));
      for (int k = 0; k < writers; k++) {
        h.axi((first + k) % kNumPorts).write_block(uint8_t(draw.below(kIdCount)), block, draw.block(), partial_strobe(draw));
        h.axi((first + writers) % kNumPorts).read_incr(uint8_t(draw.below(kIdCount)), block, 1);
        cycles(h, draw.below(12));
      }
      if (round % 3 == 0) {
        h.axi(first).write_block(uint8_t(draw.below(kIdCount)), block, draw.block());
        h.axi((first + 1) % kNumPorts).read_incr(uint8_t(draw.below(kIdCount)), block, 1);
      }
      cycles(h, draw.below(30));
    }
    settle(h, 100000, "partial writes racing");
    for (size_t index = 0; index < blocks.size(); index++) {
      h.axi(int(index % kNumPorts)).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
    }
  }
};
SBM_REGISTER_TEST("ecc_partial_same_block", EccPartialRace);

// The read of a partial write meets a flipped bit or two in its block. A corrected word is merged
// and written back clean. A word with a UE that the write does not fully cover is written poisoned,
// and every later read of the block gets SLVERR with the merged data; a later full write heals it.
class EccPartialOverErrors : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 32);
    write_blocks(h, blocks, draw);
    std::vector<uint32_t> strobes;
    for (size_t index = 0; index < blocks.size(); index++) {
      FlipCase item{int(draw.below(kBlockWords)), int(draw.below(kCodewordBits)), -1};
      if (index % 2) item.second = (item.first + 1 + int(draw.below(kCodewordBits - 1))) % kCodewordBits;
      Block data_xor;
      uint32_t check_xor;
      flip_pattern(item, data_xor, check_xor);
      flip(h, blocks[index], data_xor, check_xor);

      // Half the writes leave the flipped word partly unwritten
      uint32_t strobe = partial_strobe(draw);
      uint32_t word_bytes = 0xffu << (8 * item.word);
      strobe = index % 4 < 2 ? (strobe & ~word_bytes) | (word_bytes & 0x5au << (8 * item.word)) : strobe | word_bytes;
      if (strobe == 0xffffffffu) strobe &= ~(1u << (8 * ((item.word + 1) % kBlockWords)));
      strobes.push_back(strobe);
      uint32_t where = location(blocks[index]);
      h.dram().expect_poison(location_pc(where), location_bank(where), location_row(where), location_col(where),
                             ref_.poison_words(where, strobe));
    }

    // A write can reach the DRAM before the ports drain, so the record is cleared before they are sent
    for (uint32_t addr : blocks) written_.erase(location(addr));
    for (size_t index = 0; index < blocks.size(); index++) {
      h.axi(int(index % kNumPorts)).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), strobes[index]);
    }
    settle(h, 100000, "partial writes over flipped bits");
    wait_written(h, blocks);
    read_blocks(h, blocks, 1);
    read_blocks(h, blocks, 2);

    // A full write clears the poison
    for (size_t index = 0; index < blocks.size(); index++) {
      uint32_t where = location(blocks[index]);
      h.dram().expect_poison(location_pc(where), location_bank(where), location_row(where), location_col(where), 0);
    }
    write_blocks(h, blocks, draw);
    read_blocks(h, blocks, 3);
  }

  void wait_written(Harness& h, const std::vector<uint32_t>& blocks) {
    uint64_t end = h.cycle() + 20000;
    auto all_in = [&] {
      return std::all_of(blocks.begin(), blocks.end(), [&](uint32_t addr) { return written_.count(location(addr)) > 0; });
    };
    while (!all_in() && h.cycle() < end) cycles(h, 1);
    expect(h, all_in(), "partial writes did not reach the DRAM within 20,000 cycles");
  }
};
SBM_REGISTER_TEST("ecc_poison_word", EccPartialOverErrors);

// A write with no strobe set completes with OKAY and no DRAM access, between a full write and a
// read of its block. Then, while reads stream to other blocks so that writes stay queued, a full
// write F and a write with no strobes N from one port are followed by a read of the block after
// N's B and a partial write behind it: the read must see F, so N may complete only after F has
// issued (E1).
class EccNoStrobeWrite : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 32);
    write_blocks(h, blocks, draw);
    for (uint32_t addr : blocks) written_.erase(location(addr));
    for (size_t index = 0; index < blocks.size(); index++) {
      int port = int(index % kNumPorts);
      h.axi(port).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), 0);
      if (index % 2) h.axi((port + 1) % kNumPorts).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
    }
    settle(h, 100000, "writes without strobes");
    cycles(h, 2000);
    size_t touched = 0;
    for (uint32_t addr : blocks) touched += written_.count(location(addr));
    expect(h, touched == 0, "%zu writes without strobes reached the DRAM", touched);

    // Behind a queued full write, from the same port and from another one
    std::vector<std::array<int, 3>> pages;
    for (int k = 0; k < 8; k++) pages.push_back({k % kNumPc, int(draw.below(kNumBanks)), kScrubRows + int(draw.below(kNumRows - kScrubRows))});
    traffic_.set_source(3, page_reads(h.seed() * 71, pages));
    for (size_t index = 0; index < blocks.size(); index++) {
      int port = int(index % 3);
      int other = index % 2 ? port : (port + 1) % 3;
      h.axi(port).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block());
      cycles(h, draw.below(3));
      uint64_t empty = h.axi(other).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), 0);
      uint64_t end = h.cycle() + 20000;
      while (!responded(empty) && h.cycle() < end) cycles(h, 1);
      cycles(h, draw.below(4));
      h.axi((port + 2) % 3).read_incr(uint8_t(draw.below(kIdCount)), blocks[index], 1);
      h.axi(port).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), partial_strobe(draw));
      cycles(h, draw.below(20));
    }
    traffic_.set_source(3, nullptr);
    settle(h, 100000, "writes without strobes behind full writes");
    read_blocks(h, blocks, 1);
  }
};
SBM_REGISTER_TEST("ecc_no_strobe_between", EccNoStrobeWrite);

// A full write behind a partial write to its block, from the same port and from another port after
// the partial write's B, must land after it
class EccWawPartialFull : public EccTest {
  void run(Harness& h) override {
    init_ecc(h);
    Draw draw(h.seed());
    std::vector<uint32_t> blocks = distinct_blocks(draw, 32);
    write_blocks(h, blocks, draw);
    for (size_t index = 0; index < blocks.size(); index++) {
      int port = int(index % kNumPorts);
      h.axi(port).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block(), partial_strobe(draw));
      if (index % 2) settle(h, 20000, "partial write");
      int second = index % 2 ? (port + 1) % kNumPorts : port;
      h.axi(second).write_block(uint8_t(draw.below(kIdCount)), blocks[index], draw.block());
    }
    settle(h, 100000, "full writes behind partial ones");
    read_blocks(h, blocks, 2);
  }
};
SBM_REGISTER_TEST("ecc_waw_partial_full", EccWawPartialFull);

// TARGET WORKLOADS WITH ECC
// The four workloads of the performance targets run with ECC on, under the common conditions of
// the targets. The targets are set for ECC off, so these runs check data and print their figures
// beside the targets without judging them.
constexpr uint64_t kWarmUp = 2000;
constexpr uint64_t kWindow = 20000;

class EccWorkload : public EccTest {
 public:
  EccWorkload() { read_delay_ = 0; }
  void on_aw(uint64_t cycle, int, const AxiWriteBurst&) override {
    if (!first_) first_ = cycle;
  }
  void on_ar(uint64_t cycle, int, const AxiReadBurst&) override {
    if (!first_) first_ = cycle;
  }
  uint64_t budget() const override { return 600000; }

 protected:
  struct Window {
    uint64_t busy = 0;
    uint64_t activates = 0;
    uint64_t read_beats = 0;
    uint64_t write_beats = 0;
    uint64_t beats() const { return read_beats + write_beats; }
  };

  Window measure(Harness& h, uint32_t mode, const std::function<Source(int)>& source) {
    if (runs_++ > 0) h.reset();
    traffic_.clear_sources();
    init_ecc(h);
    latency_.set_enabled(true);
    h.apb_write_ok(reg::kPolicy, reg::policy(mode, 8));
    first_ = 0;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, source(p));
    while (!first_ && h.cycle() < 1000000) cycles(h, 1);
    while (h.cycle() < first_ + kWarmUp) cycles(h, 1);

    Window window;
    uint64_t reads = traffic_.read_beats_done(), writes = traffic_.write_beats_done();
    dfi_.restart();
    cycles(h, kWindow);
    window.busy = dfi_.busy_phases();
    window.activates = dfi_.activates();
    window.read_beats = traffic_.read_beats_done() - reads;
    window.write_beats = traffic_.write_beats_done() - writes;
    traffic_.stop();
    expect(h, h.dram().ecc_mode(), "the DRAM is not in ECC mode");
    return window;
  }

  uint64_t first_ = 0;
  int runs_ = 0;
};

class EccPerfStream : public EccWorkload {
  void run(Harness& h) override {
    uint64_t seed = h.seed();
    Window window = measure(h, reg::kModeAdaptive, [seed](int p) { return streaming_reads(seed, p); });
    double busy = double(window.busy) / (kNumPc * kNumPhases * double(kWindow));
    h.note("streaming reads with ECC on: %.2f%% of DFI data phases busy (target 1 with ECC off: at least 85%%), "
           "%llu read beats, mean latency %.1f cycles",
           100 * busy, (unsigned long long)window.read_beats, latency_.window_mean());
    expect(h, window.read_beats > 0, "no read beat completed in the window");
  }
};
SBM_REGISTER_TEST("ecc_perf_stream", EccPerfStream);

class EccPerfLocality : public EccWorkload {
  void run(Harness& h) override {
    uint64_t seed = h.seed();
    auto source = [seed](int p) { return locality_mix(seed, p); };
    Window closed = measure(h, reg::kModeClosed, source);
    Window adaptive = measure(h, reg::kModeAdaptive, source);
    double closed_rate = double(closed.activates) / double(std::max<uint64_t>(closed.beats(), 1));
    double adaptive_rate = double(adaptive.activates) / double(std::max<uint64_t>(adaptive.beats(), 1));
    double throughput = double(adaptive.beats()) / double(std::max<uint64_t>(closed.beats(), 1));
    h.note("locality mix with ECC on: activates per beat %.1f%% of closed mode (target 2 with ECC off: at most "
           "40%%), throughput %.3f times closed mode (target 2 with ECC off: at least 1.3); closed %llu beats, "
           "adaptive %llu beats",
           100 * adaptive_rate / std::max(closed_rate, 1e-9), throughput, (unsigned long long)closed.beats(),
           (unsigned long long)adaptive.beats());
    expect(h, closed.write_beats > 0 && adaptive.write_beats > 0, "no write beat completed in a window");
  }
};
SBM_REGISTER_TEST("ecc_perf_locality", EccPerfLocality);

class EccPerfRandom : public EccWorkload {
  void run(Harness& h) override {
    uint64_t seed = h.seed();
    auto source = [seed](int p) { return uniform_reads(seed, p); };
    Window closed = measure(h, reg::kModeClosed, source);
    Window adaptive = measure(h, reg::kModeAdaptive, source);
    double ratio = double(adaptive.read_beats) / double(std::max<uint64_t>(closed.read_beats, 1));
    h.note("uniform random reads with ECC on: adaptive %llu beats, closed %llu beats, ratio %.2f%% (target 3 with "
           "ECC off: at least 97%%)",
           (unsigned long long)adaptive.read_beats, (unsigned long long)closed.read_beats, 100 * ratio);
  }
};
SBM_REGISTER_TEST("ecc_perf_random", EccPerfRandom);

// Ports 0 to 2 keep 16 reads each on one page of bank b, port 3 reads bank b at another row every
// 1,000 cycles, 50 times, at BYPASS_LIMIT 8.
class EccBypassLimit : public EccWorkload {
  void run(Harness& h) override {
    h.add_listener(&bypass_);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    bypass_.set_limit(8);
    init_ecc(h);
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, 8));
    latency_.set_enabled(true);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    traffic_.set_limits(16, 16);
    for (int p = 0; p < 3; p++) {
      auto d = std::make_shared<Draw>(port_seed(h.seed(), p) + 8000);
      traffic_.set_source(p, [=](Access& access) {
        access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, row, int(d->below(kNumCols))));
        return true;
      });
    }
    auto d = std::make_shared<Draw>(port_seed(h.seed(), 3) + 8000);
    auto left = std::make_shared<int>(50);
    traffic_.set_source(3, [=](Access& access) {
      if ((*left)-- <= 0) return false;
      int other = int(d->below(kNumRows - 1));
      if (other >= row) other++;
      access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, other, int(d->below(kNumCols))));
      access.gap = 1000;
      return true;
    });
    cycles(h, 50 * 1000 + 500);
    traffic_.stop();
    settle(h, 20000, "bypass run");
    h.note("bypass workload with ECC on, BYPASS_LIMIT 8: %llu port 3 reads, most younger hits before one of them %u "
           "(target 4 with ECC off: at most 8), worst latency %llu cycles (bound with ECC on: %llu)",
           (unsigned long long)bypass_.checked(), bypass_.worst(), (unsigned long long)latency_.worst(),
           (unsigned long long)kEccLatencyBound);
    expect(h, bypass_.checked() == 50, "%llu of 50 port 3 reads matched to their RD",
           (unsigned long long)bypass_.checked());
  }

  BypassChecker bypass_;
};
SBM_REGISTER_TEST("ecc_bypass_limit_8", EccBypassLimit);

}  // namespace
}  // namespace sbm
