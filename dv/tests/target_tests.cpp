#include "traffic.h"

namespace sbm {
namespace {

constexpr uint64_t kWarmUp = 2000;
constexpr uint64_t kWindow = 20000;
constexpr uint32_t kBypassLimitReset = 8;

// Shared by the four targets: default registers, D = 0, all ready signals high, and a warm-up
// counted from the first AR or AW handshake.
class TargetTest : public CheckedTest {
 public:
  TargetTest() { read_delay_ = 0; }

  void on_aw(uint64_t cycle, int, const AxiWriteBurst&) override { first_handshake(cycle); }
  void on_ar(uint64_t cycle, int, const AxiReadBurst&) override {
    first_handshake(cycle);
    last_ar_ = cycle;
  }
  uint64_t budget() const override { return 600000; }

  void on_dram_cmd(const DramCommand& command) override {
    CheckedTest::on_dram_cmd(command);
    if (command.op == DramOp::kRfm) rfms_++;
  }

 protected:
  struct Window {
    uint64_t busy = 0;
    uint64_t activates = 0;
    uint64_t read_beats = 0;
    uint64_t write_beats = 0;
    uint64_t beats() const { return read_beats + write_beats; }
  };

  void first_handshake(uint64_t cycle) {
    if (!first_) first_ = cycle;
  }

  // The cycle that holds T0 of the refresh schedule, from the DRAM model
  static int64_t refresh_start_cycle(Harness& h) { return h.dram().refresh_start(0) / kNumPhases; }

  // Traffic may start in the cycle after the STATUS read that returned INIT_DONE, which is the
  // cycle in which init() returns. +start_k=K holds the sources back so that the first handshake
  // falls K cycles after the cycle that holds T0. The first burst is handshaked in the cycle in
  // which its source is set.
  void start_at(Harness& h) {
    earliest_k_ = int64_t(h.cycle()) - refresh_start_cycle(h);
    if (!h.has_plusarg("start_k")) return;
    int64_t start = refresh_start_cycle(h) + std::stoll(h.plusarg("start_k"));
    while (int64_t(h.cycle()) < start) cycles(h, 1);
  }

  int64_t start_k_ = 0;
  int64_t earliest_k_ = 0;

  virtual void prepare(Harness& h) {
    write_map(h);
    map_ = ref_.map();
    init(h);
  }
  virtual void window_started(Harness& h) {}

  // Resets for every run after the first, sets the mode, runs warm-up and window. POLICY is
  // written before init, and only where it differs from its reset value, so that no register
  // access falls between INIT_DONE and the start.
  Window measure(Harness& h, uint32_t mode, unsigned bypass_limit, const std::function<Source(int)>& source) {
    if (runs_++ > 0) h.reset();
    traffic_.clear_sources();
    uint32_t policy = reg::policy(mode, bypass_limit);
    if (policy != reg::policy(reg::kModeAdaptive, kBypassLimitReset)) h.apb_write_ok(reg::kPolicy, policy);
    prepare(h);
    latency_.set_enabled(true);
    first_ = 0;
    start_at(h);
    for (int p = 0; p < kNumPorts; p++) traffic_.set_source(p, source(p));
    while (!first_ && h.cycle() < 1000000) cycles(h, 1);
    start_k_ = int64_t(first_) - refresh_start_cycle(h);
    h.note("traffic starts %lld cycles after the cycle that holds T0 (first handshake in cycle %llu), earliest "
           "start k = %lld", (long long)start_k_, (unsigned long long)first_, (long long)earliest_k_);
    if (h.has_plusarg("start_k")) {
      expect(h, start_k_ == std::stoll(h.plusarg("start_k")), "traffic started at k = %lld, +start_k asked for %s",
             (long long)start_k_, h.plusarg("start_k").c_str());
    }
    // Warm-up starts in the cycle after the handshake
    while (h.cycle() < first_ + 1 + kWarmUp) cycles(h, 1);

    Window window;
    uint64_t reads = traffic_.read_beats_done(), writes = traffic_.write_beats_done();
    dfi_.restart();
    latency_.restart();
    window_started(h);
    cycles(h, kWindow);
    window.busy = dfi_.busy_phases();
    window.activates = dfi_.activates();
    window.read_beats = traffic_.read_beats_done() - reads;
    window.write_beats = traffic_.write_beats_done() - writes;
    traffic_.stop();
    mitigations(h, mode == reg::kModeClosed ? "closed mode" : mode == reg::kModeOpen ? "open mode" : "adaptive mode");
    return window;
  }

  // The workloads run with the row-hammer protection at its reset values, where none of them comes
  // near the threshold
  void mitigations(Harness& h, const char* run) {
    const RowHammerConfig& config = h.row_hammer();
    uint32_t counted[kNumPc];
    for (int pc = 0; pc < kNumPc; pc++) counted[pc] = h.apb_read(reg::cnt_rfm(pc));
    h.note("row-hammer protection %s (T %u, W %u): %llu RFMs on the DFI in the %s run, CNT_RFM %u and %u, "
           "required 0", config.enable ? "on" : "off", config.threshold, config.window,
           (unsigned long long)(rfms_ - rfms_before_), run, counted[0], counted[1]);
    expect(h, config.enable && config.threshold == reg::kRhThresholdReset && config.window == reg::kRhWindowReset,
           "the %s run did not have the protection at its reset values", run);
    expect(h, rfms_ == rfms_before_ && counted[0] == 0 && counted[1] == 0,
           "the %s run sent %llu RFMs (CNT_RFM %u and %u), required 0", run,
           (unsigned long long)(rfms_ - rfms_before_), counted[0], counted[1]);
    rfms_before_ = rfms_;
  }

  uint64_t first_ = 0;
  uint64_t last_ar_ = 0;
  int runs_ = 0;
  uint64_t rfms_ = 0;
  uint64_t rfms_before_ = 0;
  AddressMap map_ = AddressMap::defaults();
};

// TARGET 1: STREAMING READS
// Single reads before the streaming run measure the unloaded latency of a page miss and a page hit.
// The idle column slots of the window are accounted from the ports and the DFI only.
class PerfStream : public TargetTest {
  struct Single {
    uint64_t ar = 0;
    uint64_t to_column = 0;   // AR handshake to the RD on the DFI
    uint64_t total = 0;       // AR handshake to the R handshake
  };

  void run(Harness& h) override {
    h.add_listener(&account_);
    account_.attach(h);
    prepare(h);
    unloaded(h);
    runs_ = 1;
    account_.set_queue_delay(hit_.to_column);
    account_.set_hold(hold_);

    uint64_t seed = h.seed();
    Window window = measure(h, reg::kModeAdaptive, 8, [seed](int p) { return streaming_reads(seed, p); });
    account_.set_enabled(false);

    double busy = double(window.busy) / (kNumPc * kNumPhases * double(kWindow));
    h.note("target 1, streaming reads: %.2f%% of DFI data phases busy (%llu of %llu), required at least 85%%",
           100 * busy, (unsigned long long)window.busy, (unsigned long long)(kNumPc * kNumPhases * kWindow));
    expect(h, busy >= 0.85, "target 1 missed: %.2f%% of DFI data phases busy, required at least 85%%", 100 * busy);

    // Latency against the budget of 32 beats per port at 0.85 beats per cycle
    h.note("unloaded read latency, AR handshake to first R beat: page miss %llu cycles (RD after %llu), page hit "
           "%llu cycles (RD after %llu)",
           (unsigned long long)miss_.total, (unsigned long long)miss_.to_column, (unsigned long long)hit_.total,
           (unsigned long long)hit_.to_column);
    h.note("loaded read latency in the window, AR to R handshake over every beat: mean %.1f cycles over %llu beats, "
           "budget %.1f cycles",
           latency_.window_mean(), (unsigned long long)window.read_beats, kStreamBudget);
    h.note("read beats per port, mean in the window: %.1f before the queue, %.1f queued, %.1f after RD and not yet "
           "on R", account_.waiting(0), account_.waiting(1), account_.waiting(2));
    h.note("queue entry is not seen at the ports, so a beat counts as queued from its split cycle plus the unloaded "
           "page-hit delay from AR to RD (%llu cycles), with up to two beats of a burst split per port and cycle, one "
           "per pseudo-channel", (unsigned long long)hit_.to_column);
    h.note("activates in the window: %llu, %.1f columns per activate, %llu reopen the row last closed in their bank "
           "(%llu inside a pair of bursts, %llu across pairs)",
           (unsigned long long)window.activates,
           double(account_.columns(0) + account_.columns(1)) / double(std::max<uint64_t>(window.activates, 1)),
           (unsigned long long)account_.reopened(), (unsigned long long)account_.reopened_in_pair(),
           (unsigned long long)account_.reopened_across());
    uint64_t hold_precharges = 0;
    for (int pc = 0; pc < kNumPc; pc++) hold_precharges += h.apb_read(reg::kCntHoldPre + 16 * pc);
    h.note("PREs from expired holds since reset, CNT_HOLD_PRE of both pseudo-channels: %llu (warm-up and window, "
           "read just after the window)", (unsigned long long)hold_precharges);
    h.note("explicit PREs in the window seen on the DFI: %llu before a refresh of their bank, %llu others, %llu of them "
           "at least HOLD (%llu cycles) after the bank's last column, mean gap %.1f cycles",
           (unsigned long long)account_.precharges_refresh(), (unsigned long long)account_.precharges_other(),
           (unsigned long long)account_.precharges_held(), (unsigned long long)hold_, account_.precharge_gap_mean());

    // Column rate and idle slots per pseudo-channel
    for (int pc = 0; pc < kNumPc; pc++) {
      double rate = double(account_.columns(pc)) / double(std::max<uint64_t>(account_.cycles(), 1));
      h.note("pc%d: %.3f column commands per cycle over %llu cycles, required at least 1.7", pc, rate,
             (unsigned long long)account_.cycles());
      expect(h, rate >= 1.7, "pc%d: %.3f column commands per cycle, required at least 1.7", pc, rate);
      uint64_t slots = 2 * account_.cycles();
      for (int cause = 0; cause < IdleAccount::kCauses; cause++) {
        uint64_t idle = account_.idle(pc, cause);
        h.note("pc%d idle data phases, %-24s %6llu (%.2f%%)", pc, IdleAccount::cause_name(cause),
               (unsigned long long)(2 * idle), 100.0 * double(idle) / double(std::max<uint64_t>(slots, 1)));
      }
    }
    expect(h, account_.unmatched() == 0, "%llu RD commands matched no outstanding read beat",
           (unsigned long long)account_.unmatched());

    uint32_t counted = h.apb_read(reg::kCntBusy) + h.apb_read(reg::kCntBusy + 16);
    h.note("cross-check: CNT_BUSY of both pseudo-channels reads %u phases since reset", counted);
  }

  // Misses are taken in closed mode, one read at a time, and the fastest of four counts, because a
  // refresh pulled in while the controller idles can hold a bank. The hit is taken in open mode and
  // sent once the RD of a first read to its page is on the DFI, so no refresh can close the page.
  void unloaded(Harness& h) {
    Draw draw(port_seed(h.seed(), kNumPorts));
    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeClosed, 8));
    for (uint8_t id = 0; id < 4; id++) {
      uint64_t activates = dfi_.activates();
      Single miss = send_read(h, id, block_address(draw.below(uint64_t(1) << 25)));
      expect(h, dfi_.activates() == activates + 1, "page miss read gave %llu activates",
             (unsigned long long)(dfi_.activates() - activates));
      wait_return(h, id);
      miss.total = return_[id] - miss.ar;
      if (id == 0 || miss.total < miss_.total) miss_ = miss;
    }

    h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeOpen, 8));
    uint32_t addr = block_address(draw.below(uint64_t(1) << 25));
    int col = location_col(map_.location(addr));
    send_read(h, 4, addr);
    uint64_t activates = dfi_.activates();
    hit_ = send_read(h, 5, column_address(addr, (col + 1) % kNumCols, map_));
    wait_return(h, 5);
    hit_.total = return_[5] - hit_.ar;
    expect(h, dfi_.activates() == activates, "page hit read gave an activate");
    cycles(h, 50);
  }

  void wait_return(Harness& h, uint8_t id) {
    uint64_t end = h.cycle() + 1000;
    while (!return_[id] && h.cycle() < end) cycles(h, 1);
    expect(h, return_[id] != 0, "unloaded read %u did not return", id);
  }

  // Sends one read from port 0 and returns once its RD is on the DFI
  Single send_read(Harness& h, uint8_t id, uint32_t addr) {
    uint64_t column = account_.last_read_cycle();
    AxiReadBurst burst;
    burst.address = read_access(id, addr).address;
    h.axi(0).read(burst);
    uint64_t end = h.cycle() + 1000;
    while (account_.last_read_cycle() == column && h.cycle() < end) cycles(h, 1);
    expect(h, account_.last_read_cycle() != column, "unloaded read %u gave no RD", id);
    Single single;
    single.ar = last_ar_;
    single.to_column = account_.last_read_cycle() - last_ar_;
    return single;
  }

  void on_r(uint64_t cycle, int, uint8_t id, const Block&, uint8_t, bool, const AxiReadBurst*, int) override {
    if (id < 6 && !return_[id] && !runs_) return_[id] = cycle;
  }

  void prepare(Harness& h) override {
    TargetTest::prepare(h);
    account_.set_map(map_);
  }

  // A register access runs the clock without the sources, so the counters are read only after the
  // window
  void window_started(Harness& h) override {
    account_.restart();
    account_.set_enabled(true);
  }

  void stepped(Harness& h) override { account_.close_cycle(h.cycle() - 1); }

  IdleAccount account_;
  uint64_t hold_ = kHoldDefault;
  uint64_t return_[6] = {};
  Single miss_;
  Single hit_;
};
SBM_REGISTER_TEST("perf_stream", PerfStream);

// TARGET 2: TEMPORAL-LOCALITY MIX
class PerfLocality : public TargetTest {
  void run(Harness& h) override {
    uint64_t seed = h.seed();
    auto source = [seed, this](int p) { return locality_mix(seed, p, map_); };
    Window closed = measure(h, reg::kModeClosed, 8, source);
    Window adaptive = measure(h, reg::kModeAdaptive, 8, source);
    double closed_rate = double(closed.activates) / double(std::max<uint64_t>(closed.beats(), 1));
    double adaptive_rate = double(adaptive.activates) / double(std::max<uint64_t>(adaptive.beats(), 1));
    double activate_ratio = adaptive_rate / closed_rate;
    double throughput = double(adaptive.beats()) / double(std::max<uint64_t>(closed.beats(), 1));
    h.note("closed mode: %llu beats, %llu ACT; adaptive mode: %llu beats, %llu ACT",
           (unsigned long long)closed.beats(), (unsigned long long)closed.activates,
           (unsigned long long)adaptive.beats(), (unsigned long long)adaptive.activates);
    h.note("target 2, locality mix: activates per beat %.1f%% of closed mode (required at most 40%%), "
           "throughput %.3f times closed mode (required at least 1.3)",
           100 * activate_ratio, throughput);
    expect(h, activate_ratio <= 0.40, "target 2 missed: activates per beat %.1f%% of closed mode, required at most 40%%",
           100 * activate_ratio);
    expect(h, throughput >= 1.3, "target 2 missed: throughput %.3f times closed mode, required at least 1.3",
           throughput);
  }
};
SBM_REGISTER_TEST("perf_locality", PerfLocality);

// TARGET 3: UNIFORM RANDOM READS
class PerfRandom : public TargetTest {
  void run(Harness& h) override {
    uint64_t seed = h.seed();
    auto source = [seed](int p) { return uniform_reads(seed, p); };
    Window closed = measure(h, reg::kModeClosed, 8, source);
    Window adaptive = measure(h, reg::kModeAdaptive, 8, source);
    double ratio = double(adaptive.read_beats) / double(std::max<uint64_t>(closed.read_beats, 1));
    h.note("target 3, uniform random reads: adaptive %llu beats, closed %llu beats, ratio %.2f%% (required at "
           "least 97%%)",
           (unsigned long long)adaptive.read_beats, (unsigned long long)closed.read_beats, 100 * ratio);
    expect(h, ratio >= 0.97, "target 3 missed: adaptive mode returns %.2f%% of the read beats of closed mode, "
           "required at least 97%%", 100 * ratio);
  }
};
SBM_REGISTER_TEST("perf_random", PerfRandom);

// TARGET 4: BYPASS LIMIT AND LATENCY
// Ports 0 to 2 keep 16 single-beat reads each on random columns of page (PC0, bank b, row X).
// Every 1,000 cycles port 3 reads bank b at another row, kReads times, and then kVictims times
// with the hits paused around each read. Target 4 runs 50 and 40 at limit 8. The other limits run
// 15 and 20 in make test, with the checks unchanged, and 50 and 40 as the _long tests of make
// regress.
template <unsigned kLimit, int kReads = 50, int kVictims = 40>
class BypassLimit : public TargetTest {
  void run(Harness& h) override {
    h.add_listener(&bypass_);
    bypass_.attach(h, dfi_);
    bypass_.watch_port(3);
    Draw draw(h.seed());
    int bank = int(draw.below(kNumBanks));
    int row = int(draw.below(kNumRows));
    for (unsigned limit : {kLimit}) {
      if (runs_++ > 0) h.reset();
      traffic_.clear_sources();
      init(h);
      h.apb_write_ok(reg::kPolicy, reg::policy(reg::kModeAdaptive, limit));
      // The bound of the specification counts 8 younger hits, so it holds only up to that limit
      latency_.set_enabled(limit <= 8);
      bypass_.set_limit(limit);
      uint64_t checked = bypass_.checked();
      uint64_t consecutive = h.cover_count("bypass_consecutive_hits");
      uint64_t waiting = h.cover_count("bypass_limit_hits_waiting");
      traffic_.set_limits(16, 16);
      for (int p = 0; p < 3; p++) {
        auto d = std::make_shared<Draw>(port_seed(h.seed(), p) + limit * 1000);
        traffic_.set_source(p, [=](Access& access) {
          access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, row, int(d->below(kNumCols))));
          return true;
        });
      }
      auto d = std::make_shared<Draw>(port_seed(h.seed(), 3) + limit * 1000);
      auto left = std::make_shared<int>(kReads);
      traffic_.set_source(3, [=](Access& access) {
        if ((*left)-- <= 0) return false;
        int other = int(d->below(kNumRows - 1));
        if (other >= row) other++;
        access = read_access(uint8_t(d->below(kIdCount)), page_address(0, bank, other, int(d->below(kNumCols))));
        access.gap = 1000;
        return true;
      });
      cycles(h, kReads * 1000 + 500);
      traffic_.stop();
      settle(h, 20000, "bypass run");
      uint64_t matched = bypass_.checked() - checked;
      h.note("target 4, BYPASS_LIMIT %u: %llu port 3 reads, most younger hits before one of them %u (required at "
             "most %u), worst latency so far %llu cycles",
             limit, (unsigned long long)matched, bypass_.worst(), limit, (unsigned long long)latency_.worst());
      expect(h, matched == uint64_t(kReads), "limit %u: %llu of %d port 3 reads matched to their RD", limit,
             (unsigned long long)matched, kReads);

      h.note("limit %u: %llu bypassing hits in the cycle after a hit to the bank, %llu counts reaching the limit with "
             "a younger hit waiting", limit, (unsigned long long)(h.cover_count("bypass_consecutive_hits") - consecutive),
             (unsigned long long)(h.cover_count("bypass_limit_hits_waiting") - waiting));
      bypass_ = BypassChecker();
      bypass_.attach(h, dfi_);
      bypass_.watch_port(3);
      bypass_.set_limit(limit);
      separated(h, bank, row, limit);
      mitigations(h, "bypass limit");
    }
  }

  // The target workload sends hits in every cycle, so the testbench cannot tell hits that entered
  // the queue just after a port 3 read from those just before it. Here the hit ports pause for 8
  // cycles on each side of every port 3 AR, so the hits queued before it issue first and the
  // younger ones that follow are all visible bypasses. They issue one per cycle, and the test
  // checks that runs of hits to the bank in consecutive cycles cross the limit while younger hits
  // wait, which is where a count one cycle late would let one bypass too many through.
  void separated(Harness& h, int bank, int row, unsigned limit) {
    static constexpr uint64_t kPeriod = 300;
    static constexpr uint64_t kQuiet = 8;
    static constexpr unsigned kOutstanding = 20;   // per hit port, so the queue of 64 never fills
    Draw draw(h.seed() * 3 + limit);
    traffic_.clear_sources();
    uint64_t checked = bypass_.checked();
    uint64_t consecutive = h.cover_count("bypass_consecutive_hits");
    uint64_t waiting = h.cover_count("bypass_limit_hits_waiting");
    auto feed = [&] {
      for (int p = 0; p < 3; p++) {
        if (h.axi(p).reads_outstanding() + h.axi(p).reads_waiting() >= kOutstanding) continue;
        h.axi(p).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, bank, row, int(draw.below(kNumCols))), 1);
      }
    };
    for (int victim = 0; victim < kVictims; victim++) {
      uint64_t due = h.cycle() + kPeriod;
      while (h.cycle() < due) {
        feed();
        cycles(h, 1);
      }
      for (int i = 0; i < 100 && h.axi(0).reads_waiting() + h.axi(1).reads_waiting() + h.axi(2).reads_waiting(); i++) {
        cycles(h, 1);
      }
      cycles(h, kQuiet);
      int other = int(draw.below(kNumRows - 1));
      if (other >= row) other++;
      uint64_t accepted = h.axi(3).ar_count();
      h.axi(3).read_incr(uint8_t(draw.below(kIdCount)), page_address(0, bank, other, int(draw.below(kNumCols))), 1);
      for (int i = 0; i < 100 && h.axi(3).ar_count() == accepted; i++) cycles(h, 1);
      cycles(h, kQuiet);
    }
    settle(h, 20000, "separated bypass run");

    uint64_t matched = bypass_.checked() - checked;
    consecutive = h.cover_count("bypass_consecutive_hits") - consecutive;
    waiting = h.cover_count("bypass_limit_hits_waiting") - waiting;
    h.note("limit %u, separated hits: %llu port 3 reads, most younger hits before one of them %u, %llu bypassing hits "
           "in the cycle after a hit to the bank, %llu counts reaching the limit with a younger hit waiting", limit,
           (unsigned long long)matched, bypass_.worst(), (unsigned long long)consecutive, (unsigned long long)waiting);
    expect(h, matched == uint64_t(kVictims), "limit %u: %llu of %d port 3 reads matched to their RD", limit,
           (unsigned long long)matched, kVictims);
    expect(h, consecutive >= kVictims / 2 && waiting >= kVictims / 2,
           "limit %u: %llu bypassing hits right after a hit and %llu limits reached with a hit waiting, want %d each",
           limit, (unsigned long long)consecutive, (unsigned long long)waiting, kVictims / 2);
  }

  BypassChecker bypass_;
};
using BypassLimit1 = BypassLimit<1, 15, 20>;
using BypassLimit4 = BypassLimit<4, 15, 20>;
using BypassLimit8 = BypassLimit<8>;
using BypassLimit15 = BypassLimit<15, 15, 20>;
using BypassLimit1Long = BypassLimit<1>;
using BypassLimit4Long = BypassLimit<4>;
using BypassLimit15Long = BypassLimit<15>;
SBM_REGISTER_TEST("bypass_limit_1", BypassLimit1);
SBM_REGISTER_TEST("bypass_limit_4", BypassLimit4);
SBM_REGISTER_TEST("bypass_limit_8", BypassLimit8);
SBM_REGISTER_TEST("bypass_limit_15", BypassLimit15);
SBM_REGISTER_TEST("bypass_limit_1_long", BypassLimit1Long);
SBM_REGISTER_TEST("bypass_limit_4_long", BypassLimit4Long);
SBM_REGISTER_TEST("bypass_limit_15_long", BypassLimit15Long);

}  // namespace
}  // namespace sbm
