#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "secded.h"

namespace sbm {
namespace {

// Drives a DramModel directly, without the controller, so that the checker itself can be shown
// to flag each rule.
class DramDriver {
 public:
  DramDriver(uint64_t seed, const Timing& timing, bool refresh_check) : model_(seed) {
    InitTable table{};
    table[0].last = true;   // empty table, refresh starts at tXS after CKE
    model_.configure(timing, RefreshConfig(), table);
    model_.set_refresh_check(refresh_check);
    model_.set_read_delay(0);
    model_.set_reporter([this](const std::string& text) { reports_.push_back(text); });

    out_.reset_n = false;
    run(2);
    out_.reset_n = true;
    out_.init_start = true;
    while (!in_.init_complete) run(1);
    out_.init_start = false;
    out_.cke = true;
    run(1 + (timing.xs + 3) / 4);
  }

  void run(unsigned cycles) {
    for (unsigned count = 0; count < cycles; count++) {
      model_.cycle(cycle_++, out_, in_);
      clear_commands();
    }
  }

  void row(int phase, uint8_t command, int bank, int addr = 0) {
    out_.row_cmd[phase] = command;
    out_.row_bank[phase] = uint8_t(bank);
    out_.row_addr[phase] = uint16_t(addr);
  }

  void column(int phase, uint8_t command, int bank, int col, bool ap = false) {
    out_.col_cmd[phase] = command;
    out_.col_bank[phase] = uint8_t(bank);
    out_.col_addr[phase] = uint8_t(col);
    out_.col_ap[phase] = ap;
  }

  // Write data of a WR placed at `phase` of the current cycle, driven when the cycles come
  void write_data_after(unsigned wl, int pc, int phase, const Block& data, uint32_t strobe) {
    write_lanes_after(wl, pc, phase, data, ~strobe);
  }

  // The mask lanes as driven, which carry check bits in ECC mode
  void write_lanes_after(unsigned wl, int pc, int phase, const Block& data, uint32_t lanes) {
    int64_t first = int64_t(cycle_) * 4 + phase + wl;
    for (int half = 0; half < 2; half++) {
      pending_.push_back({first + half, pc, half, data, lanes});
    }
  }

  // Runs until both halves of the next read of the pseudo-channel are in
  bool read_back(int pc, Block& data, uint32_t& lanes, bool& lanes_valid, unsigned max_cycles = 40) {
    int halves = 0;
    lanes = 0;
    lanes_valid = true;
    for (unsigned cycle = 0; cycle < max_cycles && halves < 2; cycle++) {
      run(1);
      for (int phase = 0; phase < kNumPhases && halves < 2; phase++) {
        if (!in_.rddata_valid[pc][phase]) continue;
        for (int byte = 0; byte < kPhaseBytes; byte++) data[halves * kPhaseBytes + byte] = in_.rddata[pc][phase][byte];
        lanes |= uint32_t(in_.rddata_ecc[pc][phase]) << (16 * halves);
        lanes_valid &= in_.rddata_ecc_valid[pc][phase];
        halves++;
      }
    }
    return halves == 2;
  }

  DfiOut& out() { return out_; }
  const DfiIn& in() const { return in_; }
  DramModel& model() { return model_; }
  uint64_t cycle() const { return cycle_; }
  const std::vector<std::string>& reports() const { return reports_; }

 private:
  struct DataPhase {
    int64_t ck;
    int pc;
    int half;
    Block data;
    uint32_t lanes;
  };

  void clear_commands() {
    for (int phase = 0; phase < kNumPhases; phase++) {
      out_.row_cmd[phase] = kRowNop;
      out_.col_cmd[phase] = kColNop;
      for (int pc = 0; pc < kNumPc; pc++) out_.wrdata_en[pc][phase] = false;
    }
    for (auto it = pending_.begin(); it != pending_.end();) {
      int64_t ck = it->ck;
      if (ck >= int64_t(cycle_) * 4 && ck < int64_t(cycle_) * 4 + 4) {
        int phase = int(ck % 4);
        out_.wrdata_en[it->pc][phase] = true;
        for (int byte = 0; byte < kPhaseBytes; byte++) {
          out_.wrdata[it->pc][phase][byte] = it->data[it->half * kPhaseBytes + byte];
        }
        out_.wrdata_mask[it->pc][phase] = uint16_t(it->lanes >> (16 * it->half));
        it = pending_.erase(it);
      } else {
        ++it;
      }
    }
  }

  DramModel model_;
  DfiOut out_;
  DfiIn in_;
  uint64_t cycle_ = 0;
  std::vector<std::string> reports_;
  std::vector<DataPhase> pending_;
};

struct Case {
  const char* rule;     // expected rule, empty for a legal sequence
  std::function<void(DramDriver&, const Timing&)> body;
};

class DramSelfTest : public Test {
 public:
  void start(Harness& h) override {
    Timing timing = Timing::defaults();
    // Wider than the defaults so that tRC, tRRD_S, tCCD_S and tFAW can fail on their own
    timing.rc = 100;
    timing.rrd_s = 6;
    timing.ccd_s = 3;
    timing.faw = 40;

    const std::vector<Case> cases = {
        {"", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(1 + t.rcd / 4);
           d.column(0, kColRd, 0, 3);
           d.run(1 + t.ras / 4);
           d.row(0, kRowPre, 0);
           d.run(1 + t.rp / 4);
         }},
        {"bank state", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(1 + t.rc / 4);
           d.row(0, kRowAct, 0, 6);
           d.run(1);
         }},
        {"bank state", [](DramDriver& d, const Timing&) {
           d.column(0, kColRd, 2, 0);
           d.run(1);
         }},
        {"tRCD", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 1, 5);
           d.run(t.rcd / 4 - 1);
           d.column(0, kColWr, 1, 0);
           d.run(1);
         }},
        {"tRAS", [](DramDriver& d, const Timing& t) {
           d.row(2, kRowAct, 1, 5);
           d.run(t.rcd / 4 + 1);
           d.row(2, kRowPre, 1);
           d.run(1);
         }},
        {"tRRD_L", [](DramDriver& d, const Timing&) {
           d.row(0, kRowAct, 4, 5);
           d.run(1);
           d.row(0, kRowAct, 5, 5);
           d.run(1);
         }},
        {"tRRD_S", [](DramDriver& d, const Timing&) {
           d.row(0, kRowAct, 4, 5);
           d.run(1);
           d.row(0, kRowAct, 8, 5);
           d.run(1);
         }},
        {"tCCD_S", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(2);
           d.row(0, kRowAct, 4, 5);
           d.run(t.rcd / 4 + 1);
           d.column(0, kColRd, 0, 0);
           d.column(2, kColRd, 4, 0);
           d.run(1);
         }},
        {"tFAW", [](DramDriver& d, const Timing& t) {
           for (int bank = 0; bank < 5; bank++) {
             d.row(0, kRowAct, bank * 4 % 16 + bank / 4, 7);
             d.run((t.rrd_l + 3) / 4);
           }
         }},
        {"tCCD_L", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.rrd_l / 4 + 1);
           d.row(0, kRowAct, 1, 5);
           d.run(t.rcd / 4 + 1);
           d.column(0, kColRd, 0, 0);
           d.column(2, kColRd, 1, 0);
           d.run(1);
         }},
        {"tWTR_L", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.rcd / 4 + 1);
           d.column(0, kColWr, 0, 0);
           d.write_data_after(t.wl, 0, 0, Block{}, ~0u);
           d.run(1);
           d.run((t.wl + 2 + t.ccd_l) / 4 + 1);
           d.column(0, kColRd, 0, 1);
           d.run(t.rl / 4 + 2);
         }},
        {"tRTW", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.rcd / 4 + 1);
           d.column(0, kColRd, 0, 0);
           d.run(t.ccd_l / 4 + 1);
           d.column(0, kColWr, 0, 1);
           d.write_data_after(t.wl, 0, 0, Block{}, ~0u);
           d.run(t.rl / 4 + 3);
         }},
        {"tRTP", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.ras / 4 + 1);
           d.column(0, kColRd, 0, 0);
           d.run(1);
           d.row(0, kRowPre, 0);
           d.run(t.rl / 4 + 2);
         }},
        {"tWR", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.ras / 4 + 1);
           d.column(0, kColWr, 0, 0);
           d.write_data_after(t.wl, 0, 0, Block{}, ~0u);
           d.run((t.wl + 2) / 4 + 2);
           d.row(0, kRowPre, 0);
           d.run(1);
         }},
        {"tRP", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.ras / 4 + 1);
           d.row(0, kRowPre, 0);
           d.run(t.rp / 4 - 1);
           d.row(0, kRowAct, 0, 6);
           d.run(1);
         }},
        {"tRC", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.ras / 4 + 1);
           d.row(0, kRowPre, 0);
           d.run(t.rp / 4 + 1);
           d.row(0, kRowAct, 0, 6);
           d.run(1);
         }},
        {"bank state", [](DramDriver& d, const Timing&) {
           d.row(0, kRowAct, 3, 5);
           d.run(8);
           d.row(0, kRowRefPb, 3);
           d.run(1);
         }},
        {"bank state", [](DramDriver& d, const Timing&) {
           d.row(2, kRowAct, 3, 5);
           d.run(20);
           d.row(2, kRowRefAb, 0);
           d.run(1);
         }},
        {"tRFC", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowRefPb, 3);
           d.run(t.rfc_pb / 4 - 2);
           d.row(0, kRowAct, 3, 1);
           d.run(1);
         }},
        {"tRFCab", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowRefAb, 0);
           d.run(t.rfc_ab / 4 - 2);
           d.row(0, kRowAct, 3, 1);
           d.run(1);
         }},
        {"tMRD", [](DramDriver& d, const Timing&) {
           d.row(2, kRowMrs, 1, 0x12);
           d.run(1);
           d.row(2, kRowAct, 3, 1);
           d.run(1);
         }},
        {"cke", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowPde, 0);
           d.out().cke = false;
           d.run(1 + t.cke / 4);
           d.row(0, kRowAct, 0, 1);
           d.run(1);
         }},
        {"tCKE", [](DramDriver& d, const Timing&) {
           d.row(0, kRowPde, 0);
           d.out().cke = false;
           d.run(1);
           d.row(0, kRowPdx, 0);
           d.out().cke = true;
           d.run(1);
         }},
        {"tXP", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowPde, 0);
           d.out().cke = false;
           d.run(1 + t.cke / 4);
           d.row(0, kRowPdx, 0);
           d.out().cke = true;
           d.run(1);
           d.row(0, kRowAct, 0, 1);
           d.run(1);
         }},
        {"tXS", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowSre, 0);
           d.out().cke = false;
           d.run(1 + t.cke / 4);
           d.row(0, kRowSrx, 0);
           d.out().cke = true;
           d.run(1 + t.xp / 4);
           d.row(0, kRowAct, 0, 1);
           d.run(1);
         }},
        {"power entry", [](DramDriver& d, const Timing&) {
           d.row(0, kRowAct, 0, 1);
           d.run(30);
           d.row(0, kRowPde, 0);
           d.out().cke = false;
           d.run(1);
         }},
        {"phase", [](DramDriver& d, const Timing&) {
           d.row(1, kRowAct, 0, 1);
           d.run(1);
         }},
        {"WL", [](DramDriver& d, const Timing& t) {
           d.row(0, kRowAct, 0, 5);
           d.run(t.rcd / 4 + 1);
           d.column(0, kColWr, 0, 0);
           d.run(t.wl / 4 + 2);
         }},
        {"data bus", [](DramDriver& d, const Timing& t) {
           // A read 16 CK before a write puts both on the same data phases (tRTW is flagged too)
           d.row(0, kRowAct, 0, 5);
           d.run(2);
           d.row(0, kRowAct, 4, 5);
           d.run(t.rcd / 4 + 1);
           d.column(0, kColRd, 4, 0);
           d.run((t.rl - t.wl) / 4);
           d.column(0, kColWr, 0, 0);
           d.write_data_after(t.wl, 0, 0, Block{}, ~0u);
           d.run(t.rl / 4 + 2);
         }},
        {"refresh debt", [](DramDriver& d, const Timing& t) {
           d.model().set_refresh_check(true);
           d.run((t.refi >> 4) * 10 / 4 + 4);
         }},
        {"refresh round", [](DramDriver& d, const Timing& t) {
           d.model().set_refresh_check(true);
           d.row(0, kRowRefPb, 3);
           d.run(t.rfc_pb / 4 + 1);
           d.row(0, kRowRefPb, 3);
           d.run(1);
         }},
    };

    unsigned index = 0;
    for (const Case& test_case : cases) {
      DramDriver driver(h.seed() + index, timing, false);
      test_case.body(driver, timing);
      driver.run(40);
      const auto& counts = driver.model().rule_counts();
      std::string expected = test_case.rule;
      if (expected.empty()) {
        if (driver.model().violations()) {
          h.error("self-test case %u: legal sequence flagged: %s", index, driver.reports().front().c_str());
        }
      } else if (!counts.count(expected)) {
        h.error("self-test case %u: rule %s not flagged (%zu other reports)", index, expected.c_str(),
                driver.reports().size());
        for (const auto& text : driver.reports()) h.note("  %s", text.c_str());
      }
      index++;
    }
    data_path(h, timing);
    read_at_write_end(h);
    ecc_path(h, timing);
    h.note("DRAM model self-test ran %u cases", index);
  }

  // ECC mode: check bits stored and returned, flips, and the write checks flagging what they must
  void ecc_path(Harness& h, const Timing& timing) {
    DramDriver d(h.seed(), timing, false);
    auto fail = [&h](const char* what) { h.error("self-test ECC path: %s", what); };
    if (d.model().ecc_mode()) fail("ECC mode set before the mode register was written");
    d.row(0, kRowMrs, kEccModeRegister, 1 << kEccModeBit);
    d.run(timing.mrd / 4 + 1);
    if (!d.model().ecc_mode()) fail("MRS with the ECC mode bit did not enter ECC mode");

    const int bank = 5, row = 77, col = 3;
    Block data;
    for (int byte = 0; byte < kBlockBytes; byte++) data[size_t(byte)] = uint8_t(0x91 + 13 * byte);
    uint32_t checks = ecc_encode_block(data);
    d.row(0, kRowAct, bank, row);
    d.run(timing.rcd / 4 + 1);

    // A column never written reads zero data with zero check bits
    size_t reports = d.reports().size();
    Block seen{};
    uint32_t lanes = 0;
    bool valid = false;
    d.column(0, kColRd, bank, col + 1);
    if (!d.read_back(0, seen, lanes, valid) || seen != Block{} || lanes != 0 || !valid) {
      fail("an unwritten column does not read zero data and zero check bits");
    }

    // Each write is checked against the encoding of its data, then read back with its check bits
    auto write = [&](const Block& value, uint32_t driven) {
      d.run((timing.rl + 2 + timing.rtw) / 4 + 1);
      d.column(0, kColWr, bank, col);
      d.write_lanes_after(timing.wl, 0, 0, value, driven);
      d.run(1);
      d.run((timing.wl + 2 + timing.wtr_l) / 4 + 2);
    };
    auto read = [&](Block& value, uint32_t& driven) {
      d.column(0, kColRd, bank, col);
      bool ok = d.read_back(0, value, driven, valid);
      return ok && valid;
    };
    std::map<std::string, uint64_t> counted = d.model().rule_counts();
    auto flagged = [&](const char* rule) {
      const auto& now = d.model().rule_counts();
      auto found = now.find(rule);
      bool more = found != now.end() && found->second > counted[rule];
      counted = now;
      reports = d.reports().size();
      return more;
    };

    write(data, checks);
    if (d.reports().size() != reports) fail("a write with the encoding of its data was flagged");
    if (!read(seen, lanes) || seen != data || lanes != checks) fail("data or check bits not read back as written");

    Block flip_data{};
    flip_data[9] = 0x10;
    d.model().flip(0, bank, row, col, flip_data, 0x00200000u);
    if (!read(seen, lanes) || seen[9] != (data[9] ^ 0x10) || lanes != (checks ^ 0x00200000u)) {
      fail("flipped data and check bits not read back");
    }

    write(data, checks ^ 0x00000400u);
    if (!flagged("ECC check bits")) fail("a write with one wrong check bit was not flagged");

    d.model().expect_check_xor(0, 0x01010000u);
    write(data, checks ^ 0x01010000u);
    if (d.reports().size() != reports) fail("a write carrying the expected injected pattern was flagged");
    if (d.model().check_xor_pending(0)) fail("the injected pattern was not taken by the next write");
    d.model().expect_check_xor(0, 0x00000300u);
    write(data, checks);
    if (!flagged("ECC inject")) fail("a write without the expected injected pattern was not flagged");

    d.model().expect_poison(0, bank, row, col, 1u << 2);
    write(data, checks ^ (uint32_t(kEccPoison) << 16));
    if (d.reports().size() != reports) fail("a write poisoned as expected was flagged");
    write(data, checks);
    if (!flagged("ECC check bits")) fail("a write expected poisoned but carrying clean check bits was not flagged");
    d.model().expect_poison(0, bank, row, col, 0);

    // In ECC mode every byte is written, whatever the lanes carry
    Block other = data;
    other[0] ^= 0xff;
    other[31] ^= 0x0f;
    write(other, ecc_encode_block(other));
    if (!read(seen, lanes) || seen != other || lanes != ecc_encode_block(other)) {
      fail("a write in ECC mode did not write all 32 bytes and their check bits");
    }
    if (d.model().ecc_writes_checked() == 0) fail("no write was checked in ECC mode");

    // Leaving ECC mode returns no check bits
    d.run(timing.rtp / 4 + timing.rp / 4 + 20);
    d.row(0, kRowPrea, 0);
    d.run(timing.rp / 4 + 2);
    d.row(0, kRowMrs, kEccModeRegister, 0);
    d.run(timing.mrd / 4 + 1);
    if (d.model().ecc_mode()) fail("MRS without the ECC mode bit did not leave ECC mode");
    d.row(0, kRowAct, bank, row);
    d.run(timing.rcd / 4 + 1);
    d.column(0, kColRd, bank, col);
    if (!d.read_back(0, seen, lanes, valid) || valid) fail("check bits marked valid outside ECC mode");
    if (d.reports().size() != reports) {
      fail("unexpected report in the ECC path");
      for (size_t index = reports; index < d.reports().size(); index++) h.note("  %s", d.reports()[index].c_str());
    }
  }

  // A write then a read of the same column returns the written bytes under the mask
  void data_path(Harness& h, const Timing& timing) {
    DramDriver d(h.seed(), timing, false);
    Block data;
    for (int byte = 0; byte < kBlockBytes; byte++) data[byte] = uint8_t(0x40 + byte);
    uint32_t strobe = 0x0ff0f00fu;
    d.row(0, kRowAct, 6, 9);
    d.run(timing.rcd / 4 + 1);
    d.column(2, kColWr, 6, 7);
    d.write_data_after(timing.wl, 0, 2, data, strobe);
    d.run(1);
    d.run((timing.wl + 2 + timing.wtr_l) / 4 + 2);
    d.column(0, kColRd, 6, 7);
    Block seen{};
    int halves = 0;
    for (int cycle = 0; cycle < 40 && halves < 2; cycle++) {
      d.run(1);
      for (int phase = 0; phase < kNumPhases; phase++) {
        if (!d.in().rddata_valid[0][phase]) continue;
        for (int byte = 0; byte < kPhaseBytes; byte++) seen[halves * kPhaseBytes + byte] = d.in().rddata[0][phase][byte];
        halves++;
      }
    }
    for (int byte = 0; byte < kBlockBytes; byte++) {
      uint8_t expected = (strobe >> byte & 1) ? data[byte] : 0;
      if (halves != 2 || seen[byte] != expected) {
        h.error("self-test data path: byte %d read 0x%02x, expected 0x%02x (%d halves)", byte, seen[byte],
                expected, halves);
        break;
      }
    }
    if (d.model().violations()) h.error("self-test data path flagged: %s", d.reports().front().c_str());
  }

  // With tWTR 0 a RD may sit at the CK right after the last data phase of a write, in the same
  // cycle, and must return that write's data
  void read_at_write_end(Harness& h) {
    Timing timing = Timing::defaults();
    timing.wtr_s = 0;
    timing.wtr_l = 0;
    DramDriver d(h.seed(), timing, false);
    Block data;
    for (int byte = 0; byte < kBlockBytes; byte++) data[byte] = uint8_t(0xa5 ^ (7 * byte));
    d.row(0, kRowAct, 3, 12);
    d.run(timing.rcd / 4 + 1);
    d.column(0, kColWr, 3, 4);
    d.write_data_after(timing.wl, 0, 0, data, 0xffffffffu);
    d.run(1);
    int64_t end = int64_t(d.cycle() - 1) * 4 + timing.wl + 2;
    d.run(unsigned(end / 4) - unsigned(d.cycle()));
    if (end % 4 != 2 || d.cycle() * 4 + 2 != uint64_t(end)) {
      h.error("self-test read at write end: the RD cannot be placed in the cycle of the last data phase");
      return;
    }
    d.column(2, kColRd, 3, 4);
    Block seen{};
    uint32_t lanes = 0;
    bool valid = false;
    if (!d.read_back(0, seen, lanes, valid) || seen != data) {
      h.error("self-test read at write end: a RD in the cycle of the last write data phase missed that write");
    }
    if (d.model().violations()) h.error("self-test read at write end flagged: %s", d.reports().front().c_str());
  }

  bool done(Harness&) override { return true; }
};

SBM_REGISTER_TEST("dram_selftest", DramSelfTest);

}  // namespace
}  // namespace sbm

namespace sbm {
namespace {

// CHECKER IN THE LOOP
// The controller runs the default set while the model is told tRCD is 8 CK longer, so every column
// after an ACT must be flagged. The reports are captured here instead of failing the run.
class DramCheckerInLoop : public Test, public Listener {
 public:
  void start(Harness& h) override {
    h.add_listener(this);
    h.init();
    Timing stricter = h.timing();
    stricter.rcd += 8;
    h.dram().configure(stricter, h.refresh(), h.init_table());
    h.dram().set_reporter([this](const std::string& text) {
      if (text.find("tRCD") != std::string::npos) flagged_++;
    });
    address_ = uint32_t(h.random(1u << 25)) << 5;
    Block data{};
    h.axi(0).write_block(1, address_, data);
  }

  // The read is sent only once the WR is on the DFI. A read queued earlier is served first, and the
  // WR then comes too late after its ACT to be flagged.
  void tick(Harness& h) override {
    if (b_seen_ && write_placed_ && !read_queued_) {
      h.axi(0).read_incr(2, address_ ^ (1u << 20), 1);
      read_queued_ = true;
    }
  }

  void on_b(uint64_t, int, uint8_t, uint8_t, const AxiWriteBurst*) override { b_seen_ = true; }
  void on_r(uint64_t, int, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst*, int) override { r_seen_ = true; }

  bool done(Harness& h) override { return r_seen_ && h.all_masters_idle() && !h.dram().data_in_flight(); }

  void finish(Harness& h) override {
    if (columns_ == 0) h.error("no column command reached the DRAM model");
    if (flagged_ < columns_) h.error("%u of %u columns flagged for tRCD", flagged_, columns_);
  }

  void on_dram_cmd(const DramCommand& command) override {
    if (command.op == DramOp::kRd || command.op == DramOp::kWr) columns_++;
    if (command.op == DramOp::kWr) write_placed_ = true;
  }

  uint64_t budget() const override { return 20000; }

 private:
  uint32_t address_ = 0;
  bool b_seen_ = false;
  bool write_placed_ = false;
  bool read_queued_ = false;
  bool r_seen_ = false;
  unsigned columns_ = 0;
  unsigned flagged_ = 0;
};

SBM_REGISTER_TEST("dram_checker_in_loop", DramCheckerInLoop);

}  // namespace
}  // namespace sbm
