#include <set>
#include <vector>

#include "traffic.h"

namespace sbm {
namespace {

enum class LastPattern { kEarly, kAll, kNone };

const char* pattern_name(LastPattern pattern) {
  switch (pattern) {
    case LastPattern::kEarly:
      return "high on the first and the last beat";
    case LastPattern::kAll:
      return "high on every beat";
    default:
      return "low on every beat";
  }
}

AxiWriteBurst patterned_burst(Draw& draw, LastPattern pattern, uint8_t id, uint32_t addr, uint8_t len, bool partial) {
  AxiWriteBurst burst;
  burst.address.id = id;
  burst.address.addr = addr;
  burst.address.len = len;
  burst.address.size = 5;
  burst.address.burst = kBurstIncr;
  unsigned beats = unsigned(len) + 1;
  for (unsigned beat = 0; beat < beats; beat++) {
    burst.data.push_back(draw.block());
    burst.strobe.push_back(partial ? draw.strobe() : 0xffffffffu);
  }
  burst.last_override = true;
  burst.last_pattern.assign(beats, pattern == LastPattern::kAll);
  if (pattern == LastPattern::kEarly) {
    burst.last_pattern.front() = true;
    burst.last_pattern.back() = true;
  }
  return burst;
}

// WLAST IS NOT CHECKED
// Port 0 drives WLAST in a pattern of its own, and the port must still count the beats by AWLEN.
// Every port checks that WREADY stays low until the AW of the burst of its next W beat has been
// accepted. The lone burst is the case as filed, with no other traffic. The later bursts follow
// each other on port 0, with their AWs held back at random so that W waits for them, while the
// other ports read and write the same pages.
template <LastPattern kPattern>
class AxiWlast : public CheckedTest {
  static constexpr uint64_t kResponseWait = 600;
  static constexpr int kBursts = 24;

  void run(Harness& h) override {
    Draw draw(h.seed());
    init(h);
    for (int p = 0; p < kNumPorts; p++) h.axi(p).knobs().wready_check = true;

    // Lone burst
    AxiMaster& port = h.axi(0);
    port.knobs().w_before_aw = false;
    uint32_t lone = block_address(draw.below(uint64_t(1) << 25)) & ~0x7fu;
    port.write(patterned_burst(draw, kPattern, 5, lone, 3, false));
    uint64_t start = h.cycle();
    uint64_t responses = port.b_count();
    uint64_t beats = port.w_count();
    while (port.b_count() == responses && h.cycle() < start + kResponseWait) cycles(h, 1);
    if (port.b_count() == responses) {
      h.error("port 0: no B within %llu cycles for the INCR burst of AxLEN 3 at 0x%08x with WLAST %s, %llu of its 4 W "
              "beats accepted, the last at cycle %llu",
              (unsigned long long)kResponseWait, lone, pattern_name(kPattern),
              (unsigned long long)(port.w_count() - beats), (unsigned long long)last_w_);
      ref_.check_drained();
      throw TestAbort{"hang"};
    }
    h.axi(1).read_incr(9, lone, 4);
    settle(h, 5000, "lone burst");

    // Back to back beside other ports
    std::vector<uint32_t> pages;
    for (int k = 0; k < 4; k++) pages.push_back(block_address(draw.below(uint64_t(1) << 25)) & ~0xfffu);
    std::set<uint32_t> written;
    port.knobs().w_before_aw = true;
    port.knobs().aw_valid = 0.3;
    for (int k = 0; k < kBursts; k++) {
      uint8_t len = uint8_t(draw.below(8));
      uint32_t offset = uint32_t(draw.below(128 - len)) << 5;
      uint32_t addr = pages[draw.below(pages.size())] + offset;
      port.write(patterned_burst(draw, kPattern, uint8_t(draw.below(kIdCount)), addr, len, draw.one_in(4)));
      for (unsigned beat = 0; beat <= len; beat++) written.insert(addr + 32 * beat);
    }
    MixShape shape;
    shape.write = 0.4;
    shape.count = 40;
    for (uint32_t page : pages) {
      for (int col = 0; col < 8; col++) shape.pool.push_back(page + (uint32_t(draw.below(128)) << 5));
    }
    for (int p = 1; p < kNumPorts; p++) traffic_.set_source(p, mix(h.seed(), p, shape));
    settle(h, 20000, "back-to-back bursts");
    expect(h, port.b_count() == responses + 1 + kBursts, "port 0: %llu B responses for %d bursts",
           (unsigned long long)(port.b_count() - responses), 1 + kBursts);

    // Read back
    int index = 0;
    for (uint32_t addr : written) {
      h.axi(index % kNumPorts).read_incr(uint8_t(index % kIdCount), addr, 1);
      index++;
    }
    settle(h, 20000, "reads of the written blocks");
    h.note("port 0: %d bursts with WLAST %s, %zu blocks read back", 1 + kBursts, pattern_name(kPattern), written.size());
  }

  void on_w(uint64_t cycle, int port, const AxiWriteBurst&, int) override {
    if (port == 0) last_w_ = cycle;
  }

  uint64_t last_w_ = 0;
};

using AxiWlastEarly = AxiWlast<LastPattern::kEarly>;
using AxiWlastAll = AxiWlast<LastPattern::kAll>;
using AxiWlastNone = AxiWlast<LastPattern::kNone>;
SBM_REGISTER_TEST("axi_wlast_early", AxiWlastEarly);
SBM_REGISTER_TEST("axi_wlast_all", AxiWlastAll);
SBM_REGISTER_TEST("axi_wlast_none", AxiWlastNone);

}  // namespace
}  // namespace sbm
