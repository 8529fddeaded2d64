#include "ref_selftest.h"

#include <algorithm>
#include <initializer_list>
#include <map>
#include <memory>
#include <random>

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

// ECC: flips of data bits of one word of kX, stored after its write has settled
void flip_bits(Bench& t, std::initializer_list<int> block_bits) {
  Block data{};
  for (int bit : block_bits) data[size_t(bit / 8)] ^= uint8_t(1u << (bit % 8));
  t.model().inject(t.model().map().location(kX), data, 0, t.cycle++);
}

Block with_bits(Block block, std::initializer_list<int> block_bits) {
  for (int bit : block_bits) block[size_t(bit / 8)] ^= uint8_t(1u << (bit % 8));
  return block;
}

void expect_scrub(Bench& t, const RefModel::ScrubOutcome& outcome, bool write_back, unsigned poisoned,
                  const Block& image) {
  if (outcome.write_back != write_back || outcome.poisoned != poisoned || outcome.image != image) {
    t.messages.push_back("scrub: write-back " + std::to_string(outcome.write_back) + " poisoned " +
                         std::to_string(outcome.poisoned) + " image " + block_text(outcome.image));
  }
}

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
    {"ECC: a word with one flipped bit reads corrected", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {70});
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(1));
     }},
    {"ECC: a word with one flipped bit read uncorrected", true,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {70});
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {70}));
     }},
    {"ECC: a word with two flipped bits reads SLVERR with the data as stored", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {130, 191});
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {130, 191}), true, kRespSlvErr);
     }},
    {"ECC: a word with two flipped bits reads OKAY", true,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {130, 191});
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {130, 191}));
     }},
    {"ECC: SLVERR with the uncorrectable word corrected", true,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {130, 131});
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(1), true, kRespSlvErr);
     }},
    {"ECC: a partial write beside an uncorrectable word leaves it poisoned", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {3, 60});
       auto p = t.write(2, 1, kX, {pattern(2)}, 0x0000ff0fu);
       t.b(2, p);
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(merge(pattern(1), pattern(2), 0x0000ff0fu), {60}), true, kRespSlvErr);
     }},
    {"ECC: a poisoned word reads OKAY", true,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {3, 60});
       auto p = t.write(2, 1, kX, {pattern(2)}, 0x0000ff0fu);
       t.b(2, p);
       t.ar(1, 2, kX);
       t.r(1, 2, merge(pattern(1), pattern(2), 0x0000ff0fu));
     }},
    {"ECC: a partial write that covers the uncorrectable word heals it", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {3, 60});
       auto p = t.write(2, 1, kX, {pattern(2)}, 0x00ff00ffu);
       t.b(2, p);
       t.ar(1, 2, kX);
       t.r(1, 2, merge(pattern(1), pattern(2), 0x00ff00ffu));
     }},
    {"ECC: a partial write over a corrected word writes it back clean", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {200});
       auto p = t.write(2, 1, kX, {pattern(2)}, 0x0000000fu);
       t.b(2, p);
       t.ar(1, 2, kX);
       t.r(1, 2, merge(pattern(1), pattern(2), 0x0000000fu));
       t.ar(3, 2, kX);
       t.r(3, 2, merge(pattern(1), pattern(2), 0x0000000fu));
     }},
    {"ECC: a full write clears the flips", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {3, 60});
       auto f = t.write(2, 1, kX, {pattern(2)});
       t.b(2, f);
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(2));
     }},
    {"ECC: SLVERR beat with its CE word corrected and its UE word as stored", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {3, 60, 200});
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {3, 60}), true, kRespSlvErr);
     }},
    {"ECC: SLVERR beat with its CE word as stored", true,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {3, 60, 200});
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {3, 60, 200}), true, kRespSlvErr);
     }},
    {"ECC: a scrub writes a corrected block back and later reads are clean", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {200});
       uint32_t where = t.model().map().location(kX);
       RefModel::ScrubOutcome outcome = t.model().scrub(where, t.cycle++);
       expect_scrub(t, outcome, true, 0, pattern(1));
       t.ar(1, 2, kX);
       t.r(1, 2, pattern(1));
       if (t.model().injected(where)) t.messages.push_back("flips left after the write-back");
       outcome = t.model().scrub(where, t.cycle++);
       expect_scrub(t, outcome, false, 0, Block{});
     }},
    {"ECC: a scrub leaves an uncorrectable block in place", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {130, 131});
       uint32_t where = t.model().map().location(kX);
       expect_scrub(t, t.model().scrub(where, t.cycle++), false, 0, Block{});
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {130, 131}), true, kRespSlvErr);
     }},
    {"ECC: a scrub poisons the UE word of a block it writes back", false,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {130, 131, 5});
       uint32_t where = t.model().map().location(kX);
       expect_scrub(t, t.model().scrub(where, t.cycle++), true, 1u << 2, with_bits(pattern(1), {130, 131}));
       if (t.model().poisoned(where) != 1u << 2) t.messages.push_back("word 2 not poisoned after the write-back");
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {130, 131}), true, kRespSlvErr);
       expect_scrub(t, t.model().scrub(where, t.cycle++), false, 0, Block{});
     }},
    {"ECC: a poisoned word read OKAY after a scrub", true,
     [](Bench& t) {
       t.model().set_ecc(true);
       auto w = t.write(0, 1, kX, {pattern(1)});
       t.b(0, w);
       flip_bits(t, {130, 131, 5});
       t.model().scrub(t.model().map().location(kX), t.cycle++);
       t.ar(1, 2, kX);
       t.r(1, 2, with_bits(pattern(1), {130, 131}));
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

// CROSS-CHECK AGAINST ENUMERATION
// Random handshake timelines on one block. A hidden memory lands each write between its W and
// its B and samples each read between its AR and its R, which gives outcomes that the ordering
// rules allow. Some reads then get another value. The verdict of the model must match a search of
// every write order and every prefix of it, written straight from the rules.

struct TimedWrite {
  int port;
  uint64_t aw, w, b, land;
  uint32_t strobe;
  Block data;
};

struct TimedRead {
  int port;
  uint8_t id;
  uint64_t ar, r, sample;
  Block value;
};

struct Timeline {
  std::vector<TimedWrite> writes;
  std::vector<TimedRead> reads;
};

Block after_landing(const std::vector<TimedWrite>& writes, uint64_t time) {
  std::vector<size_t> order;
  for (size_t i = 0; i < writes.size(); i++) {
    if (writes[i].land <= time) order.push_back(i);
  }
  std::sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    return writes[a].land != writes[b].land ? writes[a].land < writes[b].land : a < b;
  });
  Block value{};
  for (size_t i : order) value = merge(value, writes[i].data, writes[i].strobe);
  return value;
}

// Events of one raw time share a cycle and reach the model in random order, as handshakes of one
// cycle do in the harness. The hidden memory compares raw times strictly, so its outcomes stay allowed.
Timeline random_timeline(std::mt19937& rng, int write_count, int read_count, int writer_ports, bool hold_b) {
  auto below = [&](uint64_t n) { return uint64_t(rng() % n); };
  const uint32_t strobes[] = {kAll, kAll, 0x0000ffffu, 0xffff0000u, 0x00ff00ffu, 0x0f0f0f0fu, 0x000000f0u};
  Timeline line;
  uint64_t span = uint64_t(write_count) * 4 + 20;
  std::vector<TimedWrite> per_port[kNumPorts];
  for (int k = 0; k < write_count; k++) {
    TimedWrite write{};
    write.port = int(below(uint64_t(writer_ports)));
    write.aw = below(span);
    write.strobe = strobes[below(sizeof strobes / sizeof strobes[0])];
    write.data = pattern(uint8_t(k + 1));
    per_port[write.port].push_back(write);
  }
  uint64_t last_event = 0;
  for (auto& writes : per_port) {
    std::sort(writes.begin(), writes.end(), [](const TimedWrite& a, const TimedWrite& b) { return a.aw < b.aw; });
    for (size_t i = 0; i < writes.size(); i++) {
      TimedWrite& write = writes[i];
      if (i) write.aw = std::max(write.aw, writes[i - 1].aw + 1);
      write.w = write.aw + 1 + below(3);
      if (i) write.w = std::max(write.w, writes[i - 1].w + 1);
      write.land = write.w + below(4);
      if (i) write.land = std::max(write.land, writes[i - 1].land + 1);
      write.b = write.land + 1 + below(4);
      if (i) write.b = std::max(write.b, writes[i - 1].b + 1);
      last_event = std::max(last_event, write.b);
    }
  }
  std::map<unsigned, std::vector<TimedRead>> chains;
  for (int k = 0; k < read_count; k++) {
    TimedRead read{};
    read.port = int(below(kNumPorts));
    read.id = uint8_t(below(2));
    read.ar = below(span + 10);
    chains[unsigned(read.port) * kIdCount + read.id].push_back(read);
  }
  for (auto& entry : chains) {
    auto& chain = entry.second;
    std::sort(chain.begin(), chain.end(), [](const TimedRead& a, const TimedRead& b) { return a.ar < b.ar; });
    for (size_t i = 0; i < chain.size(); i++) {
      TimedRead& read = chain[i];
      read.r = read.ar + 1 + below(14);
      if (i) read.r = std::max(read.r, chain[i - 1].r + 1);
      read.sample = read.ar + below(read.r - read.ar);
      if (i) read.sample = std::max(read.sample, chain[i - 1].sample);
      last_event = std::max(last_event, read.r);
    }
    line.reads.insert(line.reads.end(), chain.begin(), chain.end());
  }

  // Held responses come after every read has returned
  for (auto& writes : per_port) {
    for (size_t i = 0; i < writes.size() && hold_b; i++) writes[i].b = last_event + 1 + i;
    line.writes.insert(line.writes.end(), writes.begin(), writes.end());
  }
  for (TimedRead& read : line.reads) read.value = after_landing(line.writes, read.sample);
  return line;
}

void spoil(std::mt19937& rng, Timeline& line) {
  TimedRead& read = line.reads[rng() % line.reads.size()];
  const TimedWrite& write = line.writes[rng() % line.writes.size()];
  switch (rng() % 3) {
    case 0:
      read.value = Block{};
      break;
    case 1:
      read.value = merge(read.value, write.data, write.strobe);
      break;
    default: {
      std::vector<TimedWrite> shuffled = line.writes;
      std::shuffle(shuffled.begin(), shuffled.end(), rng);
      Block value{};
      size_t count = rng() % (shuffled.size() + 1);
      for (size_t i = 0; i < count; i++) value = merge(value, shuffled[i].data, shuffled[i].strobe);
      read.value = value;
    }
  }
}

// Feeds the timeline into a fresh model; true when the model reported a failure
bool model_flags(const Timeline& line, RefModel::Stats* stats = nullptr) {
  struct Event {
    uint64_t raw;
    unsigned tie;
    int kind;   // 0 AW, 1 W, 2 B, 3 AR, 4 R
    size_t index;
  };
  std::vector<Event> events;
  unsigned tie = 0;
  for (size_t i = 0; i < line.writes.size(); i++) {
    events.push_back({line.writes[i].aw, tie++, 0, i});
    events.push_back({line.writes[i].w, tie++, 1, i});
    events.push_back({line.writes[i].b, tie++, 2, i});
  }
  for (size_t i = 0; i < line.reads.size(); i++) {
    events.push_back({line.reads[i].ar, tie++, 3, i});
    events.push_back({line.reads[i].r, tie++, 4, i});
  }
  std::mt19937 shuffle_rng(unsigned(events.size()) * 7919u);
  for (Event& event : events) event.tie = unsigned(shuffle_rng() % 1000);
  std::sort(events.begin(), events.end(), [](const Event& a, const Event& b) {
    return a.raw != b.raw ? a.raw < b.raw : a.tie < b.tie;
  });

  std::vector<std::string> messages;
  RefModel model([&](const std::string& text) { messages.push_back(text); });
  std::vector<AxiWriteBurst> bursts(line.writes.size());
  uint64_t serial = 1;
  for (const Event& event : events) {
    uint64_t cycle = 1000 + event.raw;
    if (event.kind <= 2) {
      const TimedWrite& write = line.writes[event.index];
      AxiWriteBurst& burst = bursts[event.index];
      if (event.kind == 0) {
        burst.serial = serial++;
        burst.address.id = uint8_t(event.index);
        burst.address.addr = kX;
        burst.address.len = 0;
        burst.address.size = 5;
        burst.address.burst = kBurstIncr;
        burst.data = {write.data};
        burst.strobe = {write.strobe};
        model.on_aw(cycle, write.port, burst);
      } else if (event.kind == 1) {
        model.on_w(cycle, write.port, burst, 0);
      } else {
        model.on_b(cycle, write.port, burst.address.id, kRespOkay, &burst);
      }
    } else {
      const TimedRead& read = line.reads[event.index];
      if (event.kind == 3) {
        AxiReadBurst burst;
        burst.serial = serial++;
        burst.address.id = read.id;
        burst.address.addr = kX;
        burst.address.len = 0;
        burst.address.size = 5;
        burst.address.burst = kBurstIncr;
        model.on_ar(cycle, read.port, burst);
      } else {
        model.on_r(cycle, read.port, read.id, read.value, kRespOkay, true, nullptr, 0);
      }
    }
  }
  if (stats) *stats = model.stats();
  return !messages.empty();
}

// True when some write order and choice of prefixes explains every read
bool orders_allow(const Timeline& line) {
  size_t n = line.writes.size();
  std::vector<size_t> order(n);
  for (size_t i = 0; i < n; i++) order[i] = i;
  auto precedes = [&](size_t a, size_t b) {
    const TimedWrite& x = line.writes[a];
    const TimedWrite& y = line.writes[b];
    return (x.port == y.port && x.w < y.w) || x.b < y.aw;
  };
  std::vector<size_t> reads(line.reads.size());
  for (size_t i = 0; i < reads.size(); i++) reads[i] = i;
  std::sort(reads.begin(), reads.end(), [&](size_t a, size_t b) { return line.reads[a].ar < line.reads[b].ar; });
  do {
    bool legal = true;
    for (size_t i = 0; i < n && legal; i++) {
      for (size_t j = i + 1; j < n && legal; j++) legal = !precedes(order[j], order[i]);
    }
    if (!legal) continue;
    std::vector<Block> value(n + 1);
    for (size_t k = 0; k < n; k++) value[k + 1] = merge(value[k], line.writes[order[k]].data, line.writes[order[k]].strobe);
    std::map<unsigned, size_t> floor;
    bool explained = true;
    for (size_t index : reads) {
      const TimedRead& read = line.reads[index];
      unsigned chain = unsigned(read.port) * kIdCount + read.id;
      size_t low = floor.count(chain) ? floor[chain] : 0;
      for (size_t k = 0; k < n; k++) {
        if (line.writes[order[k]].b < read.ar) low = std::max(low, k + 1);
      }
      size_t pick = n + 1;
      for (size_t k = low; k <= n && pick > n; k++) {
        if (k > 0 && line.writes[order[k - 1]].w >= read.r) break;
        if (value[k] == read.value) pick = k;
      }
      if (pick > n) {
        explained = false;
        break;
      }
      floor[chain] = pick;
    }
    if (explained) return true;
  } while (std::next_permutation(order.begin(), order.end()));
  return false;
}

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

  // Small timelines against enumeration
  std::mt19937 rng(20261221);
  unsigned agreed = 0, flagged = 0, mismatched = 0;
  for (int round = 0; round < 1500; round++) {
    Timeline line = random_timeline(rng, 2 + int(rng() % 5), 2 + int(rng() % 6), 2 + int(rng() % 3), rng() % 4 == 0);
    if (rng() % 3 == 0) spoil(rng, line);
    bool expected = !orders_allow(line);
    bool seen = model_flags(line);
    if (seen == expected) {
      agreed++;
      flagged += seen;
    } else if (++mismatched <= 5) {
      print(std::string("WRONG  cross-check round ") + std::to_string(round) + (seen ? ": flagged" : ": accepted") +
            " where enumeration " + (expected ? "finds no order" : "finds an order"));
    }
  }
  print("cross-check: " + std::to_string(agreed) + " timelines agree with enumeration (" + std::to_string(flagged) +
        " flagged), " + std::to_string(mismatched) + " disagree");
  if (mismatched || flagged == 0 || flagged == agreed) failed++;

  // Four ports with 36 or 64 writes in flight to one block under held B, read throughout
  unsigned wide_wrong = 0;
  size_t wide_live = 0;
  for (int round = 0; round < 8; round++) {
    Timeline line = random_timeline(rng, round % 2 ? 64 : 36, 48, kNumPorts, true);
    RefModel::Stats stats;
    bool accepted = !model_flags(line, &stats);
    wide_live = std::max(wide_live, stats.most_live);
    Timeline spoiled = line;
    TimedRead& read = spoiled.reads[rng() % spoiled.reads.size()];
    read.value[0] ^= 0x5a;   // no write carries this byte value
    bool caught = model_flags(spoiled);
    if (!accepted || !caught) wide_wrong++;
  }
  print("held B: " + std::to_string(8 - wide_wrong) + " of 8 timelines judged right, up to " +
        std::to_string(wide_live) + " writes live in one block");
  if (wide_wrong || wide_live < 30) failed++;
  return failed;
}

}  // namespace sbm
