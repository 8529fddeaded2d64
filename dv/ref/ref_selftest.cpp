#include "ref_selftest.h"

#include <memory>

#include "ref_model.h"

namespace sbm {

namespace {

constexpr uint32_t kAll = 0xffffffffu;

Block pattern(uint8_t seed) {
  Block block;
  for (int byte = 0; byte < kBlockBytes; byte++) block[byte] = uint8_t(seed * 37 + byte * 11 + 1);
  return block;
}

Block merge(Block under, const Block& over, uint32_t strobe) {
  for (int byte = 0; byte < kBlockBytes; byte++) {
    if ((strobe >> byte) & 1) under[byte] = over[byte];
  }
  return under;
}

// Feeds handshakes straight into a fresh model, one cycle apart unless told otherwise
class Bench {
 public:
  Bench() : model_([this](const std::string& text) { messages.push_back(text); }) {}

  AxiWriteBurst write(int port, uint8_t id, uint32_t addr, const std::vector<Block>& data, uint32_t strobe = kAll,
                      uint8_t burst_type = kBurstIncr, uint8_t size = 5) {
    AxiWriteBurst burst;
    burst.serial = serial_++;
    burst.address.id = id;
    burst.address.addr = addr;
    burst.address.len = uint8_t(data.size() - 1);
    burst.address.size = size;
    burst.address.burst = burst_type;
    burst.data = data;
    burst.strobe.assign(data.size(), strobe);
    model_.on_aw(cycle++, port, burst);
    for (size_t beat = 0; beat < data.size(); beat++) model_.on_w(cycle++, port, burst, int(beat));
    return burst;
  }

  void b(int port, const AxiWriteBurst& burst, uint8_t resp = kRespOkay) {
    model_.on_b(cycle++, port, burst.address.id, resp, &burst);
  }

  AxiReadBurst ar(int port, uint8_t id, uint32_t addr, uint8_t len = 0, uint8_t burst_type = kBurstIncr,
                  uint8_t size = 5) {
    AxiReadBurst burst;
    burst.serial = serial_++;
    burst.address.id = id;
    burst.address.addr = addr;
    burst.address.len = len;
    burst.address.size = size;
    burst.address.burst = burst_type;
    model_.on_ar(cycle++, port, burst);
    return burst;
  }

  void r(int port, uint8_t id, const Block& data, bool last = true, uint8_t resp = kRespOkay) {
    model_.on_r(cycle++, port, id, data, resp, last, nullptr, 0);
  }

  RefModel& model() { return model_; }

  std::vector<std::string> messages;
  uint64_t cycle = 100;

 private:
  RefModel model_;
  uint64_t serial_ = 1;
};

struct Case {
  const char* name;
  bool flagged;      // the model must report a failure
  void (*run)(Bench& bench);
};

const uint32_t kX = 0x00012340;
const uint32_t kY = 0x00456780;

const Case kCases[] = {
    {"read after B sees the write", false,
     [](Bench& t) {
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(1));
     }},
    {"wrong read value", true,
     [](Bench& t) {
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(9));
     }},
    {"read after B returns the old value", true,
     [](Bench& t) {
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       t.ar(1, 2, kX);
       t.r(1, 2, Block{});
     }},
    {"same-ID responses reordered", true,
     [](Bench& t) {
       auto wx = t.write(0, 1, kX, {pattern(1)});
       auto wy = t.write(0, 1, kY, {pattern(2)});
       t.b(0, wx);
       t.b(0, wy);
       t.ar(2, 5, kX);
       t.ar(2, 5, kY);
       t.r(2, 5, pattern(2));
       t.r(2, 5, pattern(1));
     }},
    {"different IDs return in any order", false,
     [](Bench& t) {
       auto wx = t.write(0, 1, kX, {pattern(1)});
       auto wy = t.write(0, 1, kY, {pattern(2)});
       t.b(0, wx);
       t.b(0, wy);
       t.ar(2, 5, kX);
       t.ar(2, 6, kY);
       t.r(2, 6, pattern(2));
       t.r(2, 5, pattern(1));
     }},
    {"read before B may miss the write", false,
     [](Bench& t) {
       t.ar(2, 3, kX);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.r(2, 3, Block{});
       t.b(0, w);
     }},
    {"read never sees a write whose W follows its R", true,
     [](Bench& t) {
       t.ar(2, 3, kX);
       t.cycle += 5;
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.cycle -= 1;   // R in the cycle of the W beat
       t.r(2, 3, pattern(1));
       t.b(0, w);
     }},
    {"unordered writes of two ports, either order and older prefixes for other IDs", false,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(1, 1, kX, {pattern(2)});
       t.ar(2, 0, kX);
       t.ar(3, 1, kX);
       t.r(2, 0, pattern(1));
       t.r(3, 1, Block{});
       t.b(0, a);
       t.b(1, b);
       t.ar(2, 7, kX);
       t.r(2, 7, pattern(2));
       t.ar(3, 8, kX);
       t.r(3, 8, pattern(2));
     }},
    {"one write order for every read", true,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(1, 1, kX, {pattern(2)});
       t.b(0, a);
       t.b(1, b);
       t.ar(2, 7, kX);
       t.r(2, 7, pattern(2));
       t.ar(3, 8, kX);
       t.r(3, 8, pattern(1));
     }},
    {"same port and ID never go back", true,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(1, 1, kX, {pattern(2)});
       t.ar(2, 0, kX);
       t.ar(2, 0, kX);
       t.ar(2, 0, kX);
       t.r(2, 0, pattern(1));
       t.r(2, 0, pattern(2));
       t.r(2, 0, pattern(1));
       t.b(0, a);
       t.b(1, b);
     }},
    {"same port, other ID may go back", false,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(1, 1, kX, {pattern(2)});
       t.ar(2, 0, kX);
       t.ar(2, 1, kX);
       t.r(2, 0, pattern(2));
       t.r(2, 1, pattern(1));
       t.b(0, a);
       t.b(1, b);
     }},
    {"writes of one port keep W order", true,
     [](Bench& t) {
       t.write(0, 1, kX, {pattern(1)}, 0x0000ffffu);
       t.write(0, 2, kX, {pattern(2)}, 0xffff0000u);
       t.ar(3, 4, kX);
       t.r(3, 4, merge(Block{}, pattern(2), 0xffff0000u));
     }},
    {"partial writes merge by byte", false,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(0, 2, kX, {pattern(2)}, 0x00ff00f0u);
       t.b(0, a);
       t.b(0, b);
       t.ar(1, 4, kX);
       t.r(1, 4, merge(pattern(1), pattern(2), 0x00ff00f0u));
     }},
    {"partial write read as a full write", true,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(0, 2, kX, {pattern(2)}, 0x00ff00f0u);
       t.b(0, a);
       t.b(0, b);
       t.ar(1, 4, kX);
       t.r(1, 4, pattern(2));
     }},
    {"B orders writes across ports", true,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       t.b(0, a);
       auto b = t.write(1, 1, kX, {pattern(2)});
       t.b(1, b);
       t.ar(2, 4, kX);
       t.r(2, 4, pattern(1));
     }},
    {"DECERR read returns zero data", false,
     [](Bench& t) {
       t.ar(0, 1, 0x40000000u, 1);
       t.r(0, 1, Block{}, false, kRespDecErr);
       t.r(0, 1, Block{}, true, kRespDecErr);
     }},
    {"DECERR read with data", true,
     [](Bench& t) {
       t.ar(0, 1, 0x80000000u);
       t.r(0, 1, pattern(3), true, kRespDecErr);
     }},
    {"SLVERR read answered OKAY", true,
     [](Bench& t) {
       t.ar(0, 1, kX, 2, kBurstWrap);
       t.r(0, 1, Block{}, false, kRespOkay);
       t.r(0, 1, Block{}, false, kRespOkay);
       t.r(0, 1, Block{}, true, kRespOkay);
     }},
    {"error write writes nothing", false,
     [](Bench& t) {
       auto w = t.write(0, 1, kX, {pattern(1)}, kAll, 3);
       t.b(0, w, kRespSlvErr);
       t.ar(1, 2, kX);
       t.r(1, 2, Block{});
     }},
    {"B out of AW order", true,
     [](Bench& t) {
       auto a = t.write(0, 1, kX, {pattern(1)});
       auto b = t.write(0, 2, kY, {pattern(2)});
       t.b(0, b);
       t.b(0, a);
     }},
    {"R bursts interleaved", true,
     [](Bench& t) {
       t.ar(0, 1, kX, 1);
       t.ar(0, 2, kY, 1);
       t.r(0, 1, Block{}, false);
       t.r(0, 2, Block{}, false);
       t.r(0, 1, Block{}, true);
       t.r(0, 2, Block{}, true);
     }},
    {"RLAST on the wrong beat", true,
     [](Bench& t) {
       t.ar(0, 1, kX, 1);
       t.r(0, 1, Block{}, true);
       t.r(0, 1, Block{}, true);
     }},
    {"WRAP burst beat order", false,
     [](Bench& t) {
       auto w = t.write(0, 1, 0x1040, {pattern(1), pattern(2), pattern(3), pattern(4)}, kAll, kBurstWrap);
       t.b(0, w);
       t.ar(1, 2, 0x1000, 3);
       t.r(1, 2, pattern(3), false);
       t.r(1, 2, pattern(4), false);
       t.r(1, 2, pattern(1), false);
       t.r(1, 2, pattern(2), true);
     }},
    {"WRAP burst read as INCR", true,
     [](Bench& t) {
       auto w = t.write(0, 1, 0x1040, {pattern(1), pattern(2), pattern(3), pattern(4)}, kAll, kBurstWrap);
       t.b(0, w);
       t.ar(1, 2, 0x1000, 3);
       t.r(1, 2, pattern(1), false);
       t.r(1, 2, pattern(2), false);
       t.r(1, 2, pattern(3), false);
       t.r(1, 2, pattern(4), true);
     }},
    {"FIXED burst, the last beat wins", true,
     [](Bench& t) {
       auto w = t.write(0, 1, kX, {pattern(1), pattern(2), pattern(3)}, kAll, kBurstFixed);
       t.b(0, w);
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(1));
     }},
    {"narrow INCR beats share one block", false,
     [](Bench& t) {
       auto w = t.write(0, 1, kX, {pattern(1), pattern(2)}, 0x000000f0u, kBurstIncr, 2);
       t.b(0, w);
       t.ar(1, 2, kX);
       t.r(1, 2, merge(Block{}, pattern(2), 0x000000f0u));
     }},
};

}  // namespace

unsigned ref_model_selftest(const std::function<void(const std::string&)>& print) {
  unsigned failed = 0;
  for (const Case& item : kCases) {
    auto bench = std::make_unique<Bench>();
    item.run(*bench);
    bool flagged = !bench->messages.empty();
    bool ok = flagged == item.flagged;
    if (!ok) failed++;
    print(std::string(ok ? "ok     " : "WRONG  ") + item.name + (flagged ? " (flagged)" : " (accepted)"));
    if (!ok || flagged) {
      for (const auto& message : bench->messages) print("       " + message);
    }
  }
  return failed;
}

}  // namespace sbm
