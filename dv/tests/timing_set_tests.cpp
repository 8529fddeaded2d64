#include <algorithm>
#include <set>
#include <string>

#include "timing_draw.h"
#include "traffic.h"

namespace sbm {
namespace {

// SUPPORTED RANGES
// Each parameter's range of the default timing set table. tCCD_L, tRTW and tRFCab have bounds that
// depend on other parameters and are checked in timing_legal.
struct Range {
  unsigned low, high;
};
const Range kSupported[Timing::kCount] = {
    {1, 255}, {1, 255}, {1, 255}, {1, 255}, {1, 255}, {1, 255},  {1, 255},   {2, 255},
    {2, 255}, {0, 255}, {0, 255}, {1, 255}, {0, 255}, {2, 63},   {2, 31},    {0, 255},
    {1024, 65535}, {1, 1023}, {1, 1023}, {1, 255}, {1, 1023}, {1, 255}, {1, 255}};

unsigned rtw_floor(const Timing& t) { return t.rl + 2 > t.wl ? t.rl + 2 - t.wl : 0; }

std::string timing_legal(const Timing& t) {
  char text[160];
  for (int i = 0; i < Timing::kCount; i++) {
    if (t.at(i) < kSupported[i].low || t.at(i) > kSupported[i].high) {
      snprintf(text, sizeof text, "%s = %u outside %u to %u", Timing::name(i), t.at(i), kSupported[i].low,
               kSupported[i].high);
      return text;
    }
  }
  if (t.ccd_l < t.ccd_s) return "tCCD_L below tCCD_S";
  if (t.rtw < rtw_floor(t)) return "tRTW below RL + 2 - WL";
  if (t.rfc_ab > t.refi / 2) return "tRFCab above tREFI/2";
  return "";
}

std::string timing_text(const Timing& t) {
  std::string text;
  for (int i = 0; i < Timing::kCount; i++) {
    text += std::string(i ? " " : "") + Timing::name(i) + "=" + std::to_string(t.at(i));
  }
  return text;
}

// Command delay class of the specification (section Scheduling)
enum WlClass { kWlLong, kWlMid, kWlShort };
const char* const kWlClassName[3] = {"WL 8 CK or more", "WL 4 to 7 CK", "WL 2 or 3 CK"};
WlClass wl_class(unsigned wl) { return wl >= 8 ? kWlLong : wl >= 4 ? kWlMid : kWlShort; }

// REFRESH HEADROOM
// The specification states no relation between tREFI and the other parameters, yet a set in which
// closing and refreshing one bank takes longer than a refresh interval cannot keep the debt below
// POSTPONE_LIMIT while every bank holds hits. Drawn sets give each per-bank interval at least the
// worst turn of a bank (ACT, column, precharge point and tRP, or tRC, then the activate spacing and
// 8 cycles of pipeline), and an all-bank interval two such turns and tRFCab.
unsigned bank_turn(const Timing& t) {
  unsigned column_to_close = std::max(t.rtp, t.wl + 2 + t.wr);
  unsigned close = std::max({t.rc, t.ras + t.rp, t.rcd + column_to_close + t.rp});
  unsigned spacing = std::max({t.rrd_s, t.rrd_l, (t.faw + 3) / 4});
  return close + spacing + 32;
}

unsigned shortest_refi(const Timing& t, bool all_bank) {
  unsigned need = all_bank ? std::max(2 * bank_turn(t) + t.rfc_ab, 2 * t.rfc_ab) : 16 * bank_turn(t);
  return std::max(1024u, std::min(65535u, (need + 15) & ~15u));
}

// TIMING SET DRAW
// Every parameter is drawn at its low end, its high end or in between, with the latencies first so
// that tRTW can sit exactly on its floor. tREFI comes last, at the shortest interval with headroom
// or anywhere above it, and at least four times tRFCpb so a bank is refreshing a quarter of the
// time at most.
class TimingDraw {
 public:
  explicit TimingDraw(uint64_t seed) : draw_(seed * 0x9e3779b97f4a7c15ull + 0x7153) {}

  Timing draw(WlClass wl_kind, bool all_bank) {
    Timing t = Timing::defaults();
    switch (wl_kind) {
      case kWlLong:
        t.wl = pick(8, 31);
        break;
      case kWlMid:
        t.wl = pick(4, 7);
        break;
      case kWlShort:
        t.wl = pick(2, 3);
        break;
    }
    switch (draw_.below(3)) {
      case 0:
        t.rl = 2 + unsigned(draw_.below(5));
        break;
      case 1:
        t.rl = 40 + unsigned(draw_.below(24));
        break;
      default:
        t.rl = 7 + unsigned(draw_.below(33));
        break;
    }
    t.rtw = rtw_floor(t) + (draw_.below(2) ? 0 : unsigned(draw_.below(24)));

    // Columns
    t.ccd_s = draw_.below(2) ? 2 : 2 + unsigned(draw_.below(7));
    switch (draw_.below(3)) {
      case 0:
        t.ccd_l = t.ccd_s;
        break;
      case 1:
        t.ccd_l = 255;
        break;
      default:
        t.ccd_l = t.ccd_s + unsigned(draw_.below(9));
        break;
    }
    t.wtr_s = pick(0, 255);
    t.wtr_l = pick(0, 255);
    t.rtp = pick(1, 255);
    t.wr = pick(0, 255);

    // Activates
    bool tight = draw_.below(2);
    t.rrd_s = tight ? 1 + unsigned(draw_.below(2)) : 6 + unsigned(draw_.below(27));
    t.rrd_l = tight ? t.rrd_s + unsigned(draw_.below(2)) : t.rrd_s + unsigned(draw_.below(17));
    t.faw = tight ? 1 + unsigned(draw_.below(4 * t.rrd_s)) : 4 * t.rrd_l + unsigned(draw_.below(64));
    t.faw = std::min(t.faw, 255u);
    t.rcd = draw_.below(2) ? 1 + unsigned(draw_.below(6)) : 20 + unsigned(draw_.below(236));
    t.rp = draw_.below(2) ? 1 + unsigned(draw_.below(8)) : 9 + unsigned(draw_.below(247));
    t.ras = draw_.below(2) ? 1 + unsigned(draw_.below(16)) : 17 + unsigned(draw_.below(239));
    unsigned cycle = std::min(255u, t.ras + t.rp);
    t.rc = draw_.below(4) ? cycle + unsigned(draw_.below(256 - cycle)) : 1 + unsigned(draw_.below(cycle));

    // Power and mode registers
    t.xp = pick(1, 255);
    t.cke = pick(1, 255);
    t.xs = pick(1, 1023);
    t.mrd = pick(1, 255);

    // Refresh
    t.rfc_pb = pick(1, 1023);
    t.rfc_ab = pick(1, 1023);
    unsigned shortest = shortest_refi(t, all_bank);
    t.refi = draw_.below(2) ? shortest : shortest + unsigned(draw_.below(65536 - shortest));
    t.refi = std::max(t.refi, 4 * t.rfc_pb);
    t.rfc_ab = std::min(t.rfc_ab, t.refi / 2);
    return t;
  }

  Draw& raw() { return draw_; }

 private:
  unsigned pick(unsigned low, unsigned high) {
    switch (draw_.below(3)) {
      case 0:
        return low;
      case 1:
        return high;
      default:
        return low + unsigned(draw_.below(high - low + 1));
    }
  }

  Draw draw_;
};

// Init table of the default sequence with its waits stretched to the set: tRP after PREA, tMRD after
// each MRS and tRFCab after each REFAB.
InitTable init_table_for(const Timing& t) {
  InitTable table = default_init_table();
  table[1].wait_ck = uint16_t(std::max(t.rp, 1u));
  for (int entry = 2; entry <= 5; entry++) table[entry].wait_ck = uint16_t(t.mrd);
  table[6].wait_ck = uint16_t(t.rfc_ab);
  table[7].wait_ck = uint16_t(t.rfc_ab);
  return table;
}

// WRITE DATA AGAINST ITS BEAT
// Every WR on the DFI is one OKAY write beat of the ports (ECC off). Its data and mask, as the DRAM
// model took them WL after the command, must be the beat's data under its strobe, limited to the
// beat's byte lanes. Beats of one port reach a block in W order, and a beat whose B came before
// another port's AW to the block reaches it first.
class WriteDataCheck : public Listener {
 public:
  void attach(Harness& h, const RefModel& ref) {
    harness_ = &h;
    ref_ = &ref;
  }
  uint64_t checked() const { return checked_; }
  uint64_t partial() const { return partial_; }
  uint64_t unstrobed() const { return unstrobed_; }
  size_t waiting() const { return waiting_; }

  void on_reset(uint64_t) override {
    beats_.clear();
    aw_cycle_.clear();
    b_cycle_.clear();
    waiting_ = 0;
  }

  void on_aw(uint64_t cycle, int, const AxiWriteBurst& burst) override { aw_cycle_[burst.serial] = cycle; }

  void on_b(uint64_t cycle, int, uint8_t, uint8_t, const AxiWriteBurst* burst) override {
    if (burst) b_cycle_[burst->serial] = cycle;
  }

  void on_w(uint64_t cycle, int port, const AxiWriteBurst& burst, int beat) override {
    if (expected_response(burst.address) != kRespOkay) return;
    uint32_t addr = beat_address(burst.address, unsigned(beat));
    unsigned bytes = 1u << burst.address.size;
    uint32_t lanes = bytes >= 32 ? 0xffffffffu : ((1u << bytes) - 1) << (addr & 31 & ~(bytes - 1));
    Beat entry;
    entry.port = port;
    entry.serial = burst.serial;
    entry.data = burst.data[size_t(beat)];
    entry.strobe = burst.strobe[size_t(beat)] & lanes;
    entry.w = cycle;
    beats_[ref_->map().location(addr)].push_back(entry);
    waiting_++;
  }

  void on_dram_data(uint64_t cycle, int pc, int bank, int row, int col, bool write, const Block& data,
                    uint32_t mask) override {
    if (!write) return;
    uint32_t location = uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(row) << 5 | uint32_t(col);
    auto found = beats_.find(location);
    if (found == beats_.end() || found->second.empty()) {
      harness_->error("WR data at pc %d bank %d row %d col %d (cycle %llu) belongs to no write beat of the ports", pc,
                      bank, row, col, (unsigned long long)cycle);
      return;
    }
    std::deque<Beat>& queue = found->second;

    // The oldest beat of each port is a candidate
    bool seen_port[kNumPorts] = {};
    for (auto it = queue.begin(); it != queue.end(); ++it) {
      if (seen_port[it->port]) continue;
      seen_port[it->port] = true;
      if (!matches(*it, data, mask)) continue;
      for (const Beat& other : queue) {
        if (other.port == it->port || !b_cycle_.count(other.serial) || !aw_cycle_.count(it->serial)) continue;
        if (b_cycle_[other.serial] < aw_cycle_[it->serial]) {
          harness_->error("WR at pc %d bank %d row %d col %d (cycle %llu) carries the beat of port %d, W cycle %llu, "
                          "ahead of port %d's beat whose B came before its AW",
                          pc, bank, row, col, (unsigned long long)cycle, it->port, (unsigned long long)it->w,
                          other.port);
          break;
        }
      }
      checked_++;
      if (it->strobe == 0) {
        unstrobed_++;
      } else if (it->strobe != 0xffffffffu) {
        partial_++;
      }
      queue.erase(it);
      waiting_--;
      if (queue.empty()) beats_.erase(found);
      return;
    }

    const Beat& oldest = queue.front();
    harness_->error("WR at pc %d bank %d row %d col %d (cycle %llu) wrote mask 0x%08x data %s, which is the oldest "
                    "beat of no port (%zu beats wait, oldest from port %d, W cycle %llu, strobe 0x%08x data %s)",
                    pc, bank, row, col, (unsigned long long)cycle, mask, block_text(data).c_str(), queue.size(),
                    oldest.port, (unsigned long long)oldest.w, oldest.strobe, block_text(oldest.data).c_str());
  }

  // Beats that never reached the DRAM
  void report_waiting() const {
    for (const auto& entry : beats_) {
      for (const Beat& beat : entry.second) {
        harness_->error("write beat of port %d (W cycle %llu) to pc %d bank %d row %d col %d never reached the DFI",
                        beat.port, (unsigned long long)beat.w, location_pc(entry.first), location_bank(entry.first),
                        location_row(entry.first), location_col(entry.first));
        return;
      }
    }
  }

 private:
  struct Beat {
    int port = 0;
    uint64_t serial = 0;
    Block data{};
    uint32_t strobe = 0;
    uint64_t w = 0;
  };

  static bool matches(const Beat& beat, const Block& data, uint32_t mask) {
    if (beat.strobe != mask) return false;
    for (int byte = 0; byte < kBlockBytes; byte++) {
      if ((mask >> byte & 1) && beat.data[size_t(byte)] != data[size_t(byte)]) return false;
    }
    return true;
  }

  Harness* harness_ = nullptr;
  const RefModel* ref_ = nullptr;
  std::map<uint32_t, std::deque<Beat>> beats_;
  std::map<uint64_t, uint64_t> aw_cycle_;
  std::map<uint64_t, uint64_t> b_cycle_;
  size_t waiting_ = 0;
  uint64_t checked_ = 0;
  uint64_t partial_ = 0;
  uint64_t unstrobed_ = 0;
};

// TIMING SET TEST
// Programs a set and its init table, checks that the registers and the DRAM model hold it, and
// counts what the DFI shows of it. Every run ends with every write beat seen on the DFI.
class TimingSetTest : public CheckedTest {
 public:
  void start(Harness& h) override {
    writes_.attach(h, ref_);
    h.add_listener(&writes_);
    CheckedTest::start(h);
  }

  void finish(Harness& h) override {
    CheckedTest::finish(h);
    h.note("write data: %llu WRs checked against their beats (%llu partial, %llu without strobes)",
           (unsigned long long)writes_.checked(), (unsigned long long)writes_.partial(),
           (unsigned long long)writes_.unstrobed());
  }

 protected:
  struct Seen {
    uint64_t reads = 0, writes = 0, to_read = 0, to_write = 0, refreshes = 0;
    uint64_t power_downs = 0, self_refreshes = 0;
    uint64_t adjacent_writes = 0;   // WR data right after the previous WR data of the pseudo-channel
    uint64_t closest_read = ~uint64_t(0);   // CK from end of write data to the next RD
  };

  void program(Harness& h, const Timing& set, bool all_bank) {
    std::string illegal = timing_legal(set);
    if (!illegal.empty()) {
      h.error("timing set outside the specification: %s", illegal.c_str());
      throw TestAbort{"illegal timing set"};
    }
    timing_ = set;
    refresh_.all_bank = all_bank;
    h.program_init_table(init_table_for(set));
    h.note("timing set (%s, %s refresh): %s", kWlClassName[wl_class(set.wl)], all_bank ? "all-bank" : "per-bank",
           timing_text(set).c_str());
    init(h);
    for (int i = 0; i < Timing::kCount; i++) {
      uint32_t value = h.apb_read(reg::kTiming + 4 * uint32_t(i));
      expect(h, value == set.at(i), "TIMING[%d] (%s) reads %u, %u was written", i, Timing::name(i), value, set.at(i));
      expect(h, h.dram().timing().at(i) == set.at(i), "the DRAM model checks %s against %u, %u was written",
             Timing::name(i), h.dram().timing().at(i), set.at(i));
    }
    expect(h, h.dram().refresh().all_bank == all_bank, "the DRAM model checks the wrong refresh mode");
  }

  // Waits until every write beat has reached the DFI
  void flush_writes(Harness& h, uint64_t max_cycles) {
    settle(h, 400000, "end of traffic");
    uint64_t end = h.cycle() + max_cycles;
    while (writes_.waiting() && h.cycle() < end) cycles(h, 1);
    if (writes_.waiting()) writes_.report_waiting();
  }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.pc < 0) {
      if (command.op == DramOp::kPde) seen_.power_downs++;
      if (command.op == DramOp::kSre) seen_.self_refreshes++;
      return;
    }
    const Timing& t = harness().timing();
    int pc = command.pc;
    switch (command.op) {
      case DramOp::kRefPb:
      case DramOp::kRefAb:
        seen_.refreshes++;
        break;
      case DramOp::kRd:
        seen_.reads++;
        if (last_column_[pc] == 2) seen_.to_read++;
        if (last_write_end_[pc] > 0 && command.ck >= last_write_end_[pc]) {
          seen_.closest_read = std::min<uint64_t>(seen_.closest_read, command.ck - last_write_end_[pc]);
        }
        last_column_[pc] = 1;
        break;
      case DramOp::kWr:
        seen_.writes++;
        if (last_column_[pc] == 1) seen_.to_write++;
        if (last_write_end_[pc] > 0 && command.ck + t.wl == last_write_end_[pc]) seen_.adjacent_writes++;
        last_write_end_[pc] = command.ck + t.wl + 2;
        last_column_[pc] = 2;
        break;
      default:
        break;
    }
  }

  void on_reset(uint64_t cycle) override {
    CheckedTest::on_reset(cycle);
    for (int pc = 0; pc < kNumPc; pc++) {
      last_column_[pc] = 0;
      last_write_end_[pc] = 0;
    }
  }

  void report_seen(Harness& h) {
    h.note("DFI: %llu RD, %llu WR, %llu read-to-write and %llu write-to-read switches, %llu refreshes, %llu "
           "power-downs, %llu self-refreshes, %llu WRs with data right behind the last, closest RD %lld CK after "
           "write data",
           (unsigned long long)seen_.reads, (unsigned long long)seen_.writes, (unsigned long long)seen_.to_write,
           (unsigned long long)seen_.to_read, (unsigned long long)seen_.refreshes,
           (unsigned long long)seen_.power_downs, (unsigned long long)seen_.self_refreshes,
           (unsigned long long)seen_.adjacent_writes,
           seen_.closest_read == ~uint64_t(0) ? -1ll : (long long)seen_.closest_read);
    total_.reads += seen_.reads;
    total_.writes += seen_.writes;
    total_.to_read += seen_.to_read;
    total_.to_write += seen_.to_write;
    total_.refreshes += seen_.refreshes;
    total_.power_downs += seen_.power_downs;
    total_.self_refreshes += seen_.self_refreshes;
    total_.adjacent_writes += seen_.adjacent_writes;
    total_.closest_read = std::min(total_.closest_read, seen_.closest_read);
    seen_ = Seen();
  }

  WriteDataCheck writes_;
  Seen seen_;    // since the last report
  Seen total_;
  int last_column_[kNumPc] = {};
  uint64_t last_write_end_[kNumPc] = {};
};

// Blocks of a few pages, for hits, and single blocks anywhere
std::vector<uint32_t> page_pool(Draw& draw, int pages, int singles) {
  std::vector<uint32_t> pool;
  for (int page = 0; page < pages; page++) {
    for (uint32_t addr : page_blocks(block_address(draw.below(uint64_t(1) << 25)))) pool.push_back(addr);
  }
  for (int i = 0; i < singles; i++) pool.push_back(block_address(draw.below(uint64_t(1) << 25)));
  return pool;
}

// PROGRAMMED TIMING SET, RANDOM
// Each seed draws a set from the supported ranges (command delay class by seed modulo 3, all-bank
// refresh on one seed in four) and runs mixed reads and writes on pages and anywhere, with
// POLICY.MODE stepping through closed, adaptive and open under traffic, an idle stretch long
// enough for power-down, and one self-refresh. PHY delay D is drawn per reset, and is 0 when RL is
// at its low end.
class TimingSetRandom : public TimingSetTest {
  void run(Harness& h) override {
    TimingDraw draw(h.seed());
    WlClass kind = WlClass(h.seed() % 3);
    bool all_bank = draw.raw().below(4) == 0;
    Timing set = draw.draw(kind, all_bank);
    if (set.rl <= 6) read_delay_ = 0;
    if (read_delay_ >= 0) h.dram().set_read_delay(read_delay_);
    program(h, set, all_bank);
    h.apb_write_ok(reg::kPower, reg::power(true, uint32_t(32 + draw.raw().below(225))));

    Draw& d = draw.raw();
    std::vector<uint32_t> pool = page_pool(d, 6, 32);
    start_traffic(h, pool, 1);
    traffic_with_modes(h, d, 9000);

    // Idle until power-down, then traffic wakes the channel
    traffic_.stop();
    settle(h, 400000, "first stretch");
    uint64_t power_downs = seen_.power_downs;
    for (int i = 0; i < 400 && seen_.power_downs == power_downs; i++) cycles(h, 10);
    expect(h, seen_.power_downs > power_downs, "no power-down within 4,000 idle cycles, PD_IDLE at most 256");

    start_traffic(h, pool, 2);
    traffic_with_modes(h, d, 3000);
    self_refresh(h, d);
    traffic_with_modes(h, d, 6000);
    traffic_.stop();
    flush_writes(h, 100000);

    report_seen(h);
    expect(h, total_.reads > 100 && total_.writes > 100, "only %llu RD and %llu WR on the DFI",
           (unsigned long long)total_.reads, (unsigned long long)total_.writes);
    expect(h, total_.to_read > 0 && total_.to_write > 0, "no direction switch in one pseudo-channel");
    expect(h, total_.refreshes > 0, "no refresh after initialization");
    expect(h, total_.self_refreshes > 0, "no SRE on the DFI");
    expect(h, modes_seen_ == 7, "POLICY.MODE did not take all three values (mask 0x%x)", modes_seen_);
    expect(h, ref_.stats().reads > 200, "only %llu read beats checked", (unsigned long long)ref_.stats().reads);
    expect(h, writes_.checked() > 100, "only %llu WRs checked", (unsigned long long)writes_.checked());
  }

  void start_traffic(Harness& h, const std::vector<uint32_t>& pool, uint64_t salt) {
    MixShape local;
    local.pool = pool;
    local.max_len = 3;
    local.partial = 0.3;
    MixShape anywhere;
    anywhere.max_len = 7;
    anywhere.partial = 0.2;
    anywhere.write = 0.4;
    traffic_.clear_sources();
    for (int p = 0; p < kNumPorts; p++) {
      auto first = mix(h.seed() * 4 + salt, p, local);
      auto second = mix(h.seed() * 4 + salt + 1000, p, anywhere);
      auto toggle = std::make_shared<unsigned>(0);
      traffic_.set_source(p, [=](Access& access) {
        // Three of four accesses go to the pages, so hits and direction switches meet on them
        return ++*toggle % 4 ? first(access) : second(access);
      });
    }
  }

  // POLICY is rewritten every 500 to 2,000 cycles. The mode steps through closed, adaptive and open,
  // and the bypass limit and hold are drawn anew.
  void traffic_with_modes(Harness& h, Draw& d, uint64_t length) {
    uint64_t end = h.cycle() + length;
    while (h.cycle() < end) {
      uint32_t mode = next_mode_++ % 3;
      modes_seen_ |= 1u << mode;
      h.apb_write_ok(reg::kPolicy, reg::policy(mode, uint32_t(1 + d.below(15)), uint32_t(d.below(64))));
      cycles(h, std::min<uint64_t>(500 + d.below(1500), end > h.cycle() ? end - h.cycle() : 0));
    }
  }

  // SR_REQ under traffic, held until SR_ACTIVE and then for a while longer
  void self_refresh(Harness& h, Draw& d) {
    h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
    bool entered = false;
    for (int i = 0; i < 2000 && !entered; i++) {
      cycles(h, 20);
      entered = h.apb_read(reg::kStatus) & reg::kStatusSrActive;
    }
    expect(h, entered, "no self-refresh within 40,000 cycles of SR_REQ");
    cycles(h, 50 + d.below(400));
    h.apb_write_ok(reg::kCtrl, 0);
  }

  unsigned next_mode_ = 0;
  unsigned modes_seen_ = 0;
  uint64_t budget() const override { return 600000; }
};
SBM_REGISTER_TEST("timing_set_random", TimingSetRandom);

// COMMAND DELAY CLASSES
// Three sets per class: the highest WL of the class with a long RL, then the lowest WL with a middle
// RL, then the lowest WL with RL 2 and PHY delay 0, the earliest that read data can come back. Each
// set has tRTW on its floor and tWTR at 0, so write and read data may follow each other as closely
// as the pins allow. The short class puts every other parameter near its minimum with tREFI at 1,024
// in its last two sets. Traffic per set: 256-byte write bursts with every kind of strobe on all
// ports, then reads and writes alternating on a few pages, then every written block read back. Every
// WR's data and mask is checked against its beat, and its data phases against WL.
template <WlClass kKind>
class TimingWl : public TimingSetTest {
  void run(Harness& h) override {
    for (int index = 0; index < 3; index++) {
      if (index > 0) h.reset();
      read_delay_ = index == 2 ? 0 : -1;
      h.dram().set_read_delay(read_delay_);
      Timing set = directed_set(index);
      program(h, set, false);
      h.note("PHY delay D = %d CK", h.dram().read_delay());
      expect(h, wl_class(set.wl) == kKind, "set %d has WL %u outside its class", index, set.wl);
      traffic_.clear_sources();
      Draw d(h.seed() * 31 + uint64_t(index));
      written_.clear();
      write_bursts(h, d);
      alternate(h, d);
      read_back(h, d);
      flush_writes(h, 50000);
      report_seen(h);
    }
    expect(h, total_.to_read > 0 && total_.to_write > 0, "no direction switch in one pseudo-channel");
    expect(h, writes_.partial() > 0 && writes_.unstrobed() > 0, "partial and unstrobed writes not both seen");
    expect(h, writes_.checked() >= 1000, "only %llu WRs checked", (unsigned long long)writes_.checked());
  }

  Timing directed_set(int index) {
    const unsigned high_wl[3] = {31, 7, 3};
    const unsigned low_wl[3] = {8, 4, 2};
    const unsigned rl[3][2] = {{63, 10}, {24, 6}, {5, 4}};
    Timing t = Timing::defaults();
    t.wl = index ? low_wl[kKind] : high_wl[kKind];
    t.rl = index == 2 ? 2 : rl[kKind][index];
    t.rtw = rtw_floor(t);
    t.wtr_s = 0;
    t.wtr_l = 0;
    t.ccd_s = 2;
    t.ccd_l = index ? 2 : 4;
    if (kKind == kWlShort && index > 0) {
      t.rcd = 3;
      t.rp = 3;
      t.ras = 8;
      t.rc = 11;
      t.rrd_s = 1;
      t.rrd_l = 2;
      t.faw = 8;
      t.rtp = 1;
      t.wr = 0;
      t.refi = 1024;
      t.rfc_ab = 120;
      t.rfc_pb = 40;
      t.xp = 1;
      t.xs = 40;
      t.cke = 1;
      t.mrd = 1;
    }
    return t;
  }

  // Each port writes 256-byte bursts along its own stretch, so WRs of all four bank groups follow
  // each other
  void write_bursts(Harness& h, Draw& d) {
    for (int p = 0; p < kNumPorts; p++) {
      uint32_t base = uint32_t(d.below(kBytes >> 12)) << 12;
      for (int burst = 0; burst < 24; burst++) {
        uint32_t addr = (base + uint32_t(burst) * 256) % kBytes;
        std::vector<Block> data;
        for (int beat = 0; beat < 8; beat++) data.push_back(d.block());
        AxiWriteBurst write;
        write.address.id = uint8_t(d.below(kIdCount));
        write.address.addr = addr;
        write.address.len = 7;
        write.data = data;
        for (int beat = 0; beat < 8; beat++) write.strobe.push_back(burst % 3 ? 0xffffffffu : d.strobe());
        h.axi(p).write(write);
        for (int beat = 0; beat < 8; beat++) written_.push_back(addr + 32 * uint32_t(beat));
      }
    }
    settle(h, 100000, "write bursts");
  }

  // Reads and writes of a few pages, so batches switch direction on open pages
  void alternate(Harness& h, Draw& d) {
    std::vector<uint32_t> pool = page_pool(d, 3, 0);
    MixShape shape;
    shape.pool = pool;
    shape.max_len = 1;
    shape.partial = 0.3;
    shape.count = 300;
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 7 + uint64_t(d.below(1000)), p, shape));
    settle(h, 200000, "alternating reads and writes");
    for (uint32_t addr : pool) written_.push_back(addr);
  }

  void read_back(Harness& h, Draw& d) {
    for (size_t i = 0; i < written_.size(); i++) {
      h.axi(int(i % kNumPorts)).read_incr(uint8_t(d.below(kIdCount)), written_[i], 1);
    }
    settle(h, 200000, "read back");
  }

  std::vector<uint32_t> written_;
  uint64_t budget() const override { return 600000; }
};
using TimingWlLong = TimingWl<kWlLong>;
using TimingWlMid = TimingWl<kWlMid>;
using TimingWlShort = TimingWl<kWlShort>;
SBM_REGISTER_TEST("timing_wl_long", TimingWlLong);
SBM_REGISTER_TEST("timing_wl_mid", TimingWlMid);
SBM_REGISTER_TEST("timing_wl_short", TimingWlShort);

// TIMING REGISTERS LOCKED FROM INIT START
// A set is programmed, then every timing register is written with a value that would loosen the
// controller (1, or the floor of its range) in the access right after CTRL.INIT_START, while
// initialization runs. Every write must give PSLVERR and leave the register as programmed. After
// INIT_DONE the same holds for values with bits above the field, the value already held, and after
// a self-refresh. Traffic then runs, and the DRAM model checks it against the programmed set, which
// a write that took effect inside the controller would break. After a reset the registers read
// their reset values, accept writes again, and lock when init_auto_start starts initialization.
class TimingLockWindow : public TimingSetTest {
  void run(Harness& h) override {
    TimingDraw draw(h.seed());
    Draw& d = draw.raw();
    for (int round = 0; round < 2; round++) {
      if (round == 1) {
        h.reset();
        Timing defaults = Timing::defaults();
        for (int i = 0; i < Timing::kCount; i++) {
          uint32_t value = h.apb_read(reg::kTiming + 4 * uint32_t(i));
          expect(h, value == defaults.at(i), "after reset TIMING[%d] reads %u, reset value %u", i, value,
                 defaults.at(i));
        }
      }
      Timing set = draw.draw(WlClass(d.below(3)), false);
      timing_ = set;
      InitTable table = init_table_for(set);
      table[0].wait_ck = 4000;   // keeps initialization running through the writes below
      h.program_init_table(table);
      h.program_timing(set);
      h.note("timing set: %s", timing_text(set).c_str());

      // Writes in the access right after the start
      if (round == 0) {
        h.start_init();
      } else {
        h.set_init_auto_start(true);
        h.step();
        h.set_init_auto_start(false);
      }
      for (int i = 0; i < Timing::kCount; i++) refuse(h, i, loosened(set, i), set.at(i), "during initialization");
      uint32_t status = h.apb_read(reg::kStatus);
      expect(h, (status & reg::kStatusInitStarted) && !(status & reg::kStatusInitDone),
             "STATUS reads 0x%x after the writes, so they did not fall inside initialization", status);
      if (!h.wait_init_done()) throw TestAbort{"initialization did not complete"};

      // After INIT_DONE
      for (int i = 0; i < Timing::kCount; i++) {
        refuse(h, i, set.at(i), set.at(i), "after INIT_DONE, value already held");
        refuse(h, i, set.at(i) | 0xffffffffu << reg::kTimingWidth[i], set.at(i), "after INIT_DONE, bits above the field");
        refuse(h, i, loosened(set, i), set.at(i), "after INIT_DONE");
      }
      check_held(h, set);

      // Traffic, a self-refresh, and the registers still locked after it
      MixShape shape;
      shape.pool = page_pool(d, 4, 32);
      shape.count = 60;
      for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed() * 5 + uint64_t(round), p, shape));
      cycles(h, 600);
      h.apb_write_ok(reg::kCtrl, reg::kCtrlSrReq);
      bool entered = false;
      for (int i = 0; i < 2000 && !entered; i++) {
        cycles(h, 20);
        entered = h.apb_read(reg::kStatus) & reg::kStatusSrActive;
      }
      expect(h, entered, "no self-refresh within 40,000 cycles of SR_REQ");
      for (int i = 0; i < Timing::kCount; i++) refuse(h, i, loosened(set, i), set.at(i), "in self-refresh");
      h.apb_write_ok(reg::kCtrl, 0);
      cycles(h, 200);
      for (int i = 0; i < Timing::kCount; i++) refuse(h, i, loosened(set, i), set.at(i), "after self-refresh");
      check_held(h, set);
      flush_writes(h, 50000);
      report_seen(h);
    }
    expect(h, ref_.stats().reads > 100, "only %llu read beats checked", (unsigned long long)ref_.stats().reads);
  }

  // The value that would let the controller issue earliest, or any other value where the set already
  // holds the floor
  static uint32_t loosened(const Timing& set, int i) {
    Timing floor = set;
    unsigned low = kSupported[i].low;
    if (i == 8) low = set.ccd_s;
    if (i == 15) low = rtw_floor(set);
    floor.at(i) = set.at(i) == low ? low + 1 : low;
    return floor.at(i);
  }

  // The write comes first, so the one right after INIT_START is in the next access
  void refuse(Harness& h, int i, uint32_t data, uint32_t held, const char* when) {
    uint32_t addr = reg::kTiming + 4 * uint32_t(i);
    bool error = h.apb_write(addr, data);
    uint32_t after = h.apb_read(addr);
    expect(h, error, "%s: write of 0x%x to TIMING[%d] (%s) accepted, expected PSLVERR", when, data, i, Timing::name(i));
    expect(h, after == held, "%s: refused write of 0x%x left TIMING[%d] (%s) at %u, %u was programmed", when, data, i,
           Timing::name(i), after, held);
    refused_++;
  }

  void check_held(Harness& h, const Timing& set) {
    for (int i = 0; i < Timing::kCount; i++) {
      uint32_t value = h.apb_read(reg::kTiming + 4 * uint32_t(i));
      expect(h, value == set.at(i), "TIMING[%d] (%s) reads %u, %u was programmed", i, Timing::name(i), value,
             set.at(i));
      expect(h, h.dram().timing().at(i) == set.at(i), "the DRAM model checks %s against %u, %u was programmed",
             Timing::name(i), h.dram().timing().at(i), set.at(i));
    }
  }

  void finish(Harness& h) override {
    TimingSetTest::finish(h);
    h.note("%u timing register writes refused", refused_);
  }

  unsigned refused_ = 0;
  uint64_t budget() const override { return 600000; }
};
SBM_REGISTER_TEST("timing_lock_window", TimingLockWindow);

}  // namespace

// DRAWS FOR OTHER TESTS

Timing draw_timing_set(uint64_t seed, int delay_class, bool all_bank) {
  TimingDraw draw(seed);
  return draw.draw(WlClass(delay_class), all_bank);
}

std::string timing_set_fault(const Timing& timing) { return timing_legal(timing); }

std::string timing_set_text(const Timing& timing) { return timing_text(timing); }

InitTable init_table_for_set(const Timing& timing) { return init_table_for(timing); }

}  // namespace sbm
