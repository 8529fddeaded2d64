#include "ref_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <set>
#include <unordered_set>

namespace sbm {

namespace {

std::string format(const char* format_string, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* format_string, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format_string);
  vsnprintf(buffer, sizeof buffer, format_string, args);
  va_end(args);
  return buffer;
}

constexpr uint32_t kBlockMask = (1u << 25) - 1;

int parity(uint32_t value) { return __builtin_parity(value); }

}  // namespace

// ADDRESS MAP

AddressMap AddressMap::defaults() {
  AddressMap map;
  const uint8_t select[kFields] = {0, 6, 7, 8, 9, 1, 2, 3, 4, 5, 10, 11, 12, 13, 14, 15, 16,
                                   17, 18, 19, 20, 21, 22, 23, 24};
  std::copy(select, select + kFields, map.select);
  map.hash[0] = 0;
  map.hash[1] = 0x7fff;
  map.hash[2] = 0;
  map.hash[3] = 0;
  map.hash_enable = true;
  return map;
}

uint32_t AddressMap::location(uint32_t byte_address) const {
  uint32_t block = (byte_address >> 5) & kBlockMask;
  auto field = [&](int index) { return (block >> select[index]) & 1u; };
  uint32_t pc = field(0);
  uint32_t bank = field(3) | field(4) << 1 | field(1) << 2 | field(2) << 3;
  uint32_t col = 0;
  for (int bit = 0; bit < 5; bit++) col |= field(5 + bit) << bit;
  uint32_t row = 0;
  for (int bit = 0; bit < 15; bit++) row |= field(10 + bit) << bit;
  if (hash_enable) {
    for (int bit = 0; bit < 4; bit++) bank ^= uint32_t(parity(row & hash[bit])) << bit;
  }
  return pc << 24 | bank << 20 | row << 5 | col;
}

bool AddressMap::apply_register(uint32_t addr, uint32_t data) {
  addr &= 0xffc;
  if (addr >= 0x0c0 && addr <= 0x0d8) {
    int word = int(addr - 0x0c0) / 4;
    for (int slot = 0; slot < 4; slot++) {
      int field = 4 * word + slot;
      if (field < kFields) select[field] = uint8_t((data >> (8 * slot)) & 31);
    }
    return true;
  }
  if (addr >= 0x0e0 && addr <= 0x0ec) {
    hash[(addr - 0x0e0) / 4] = uint16_t(data & 0x7fff);
    return true;
  }
  if (addr == 0x0f0) {
    hash_enable = data & 1;
    return true;
  }
  return false;
}

// AXI RULES

uint8_t expected_response(const AxiAddress& address) {
  bool wrap_length = address.len == 1 || address.len == 3 || address.len == 7 || address.len == 15;
  if (address.size > 5 || address.burst == 3 || (address.burst == kBurstWrap && !wrap_length)) {
    return kRespSlvErr;
  }
  if (address.addr >> 30) return kRespDecErr;
  return kRespOkay;
}

uint32_t beat_address(const AxiAddress& address, unsigned beat) {
  uint32_t size = 1u << std::min<unsigned>(address.size, 5);
  uint32_t aligned = address.addr & ~(size - 1);
  switch (address.burst) {
    case kBurstFixed:
      return address.addr;
    case kBurstWrap: {
      uint32_t window = (uint32_t(address.len) + 1) * size;
      uint32_t base = aligned & ~(window - 1);
      return base + (aligned - base + beat * size) % window;
    }
    default:
      return beat == 0 ? address.addr : aligned + beat * size;
  }
}

std::string block_text(const Block& block) {
  std::string text;
  for (int byte = kBlockBytes - 1; byte >= 0; byte--) text += format("%02x", block[byte]);
  return text;
}

// BOOKKEEPING

void RefModel::clear() {
  map_ = AddressMap::defaults();
  flips_.clear();
  for (int pc = 0; pc < kNumPc; pc++) corrected_[pc] = uncorrectable_[pc] = scrubs_[pc] = scrub_write_backs_[pc] = 0;
  ecc_events_.clear();
  for (auto& port : ports_) port = Port();
  blocks_.clear();
  writes_.clear();
}

void RefModel::fail(const std::string& text) {
  stats_.failures++;
  if (first_failures_.size() < 5) first_failures_.push_back(text);
  if (reporter_) reporter_("ref: " + text);
}

void RefModel::on_reset(uint64_t) { clear(); }

void RefModel::on_apb(uint64_t, bool write, uint32_t addr, uint32_t data, bool slverr) {
  if (write && !slverr) map_.apply_register(addr, data);
}

void RefModel::check_drained() {
  for (int p = 0; p < kNumPorts; p++) {
    for (const auto& burst : ports_[p].writes) {
      fail(format("port %d: write burst ID %u at 0x%08x (AW cycle %llu, %u of %u W beats) got no B", p,
                  burst.address.id, burst.address.addr, (unsigned long long)burst.aw, burst.w_done,
                  burst.address.len + 1u));
      break;
    }
    for (const auto& burst : ports_[p].reads) {
      fail(format("port %d: read burst ID %u at 0x%08x (AR cycle %llu) returned %u of %u beats", p,
                  burst.address.id, burst.address.addr, (unsigned long long)burst.ar, burst.r_done,
                  burst.address.len + 1u));
      break;
    }
  }
}

std::string RefModel::summary() const {
  return format("ref model: %llu write beats, %llu read beats checked, %llu error beats, %llu B, "
                "at most %zu open states and %zu live writes per block, %zu states in one check, "
                "%llu failures",
                (unsigned long long)stats_.writes, (unsigned long long)stats_.reads,
                (unsigned long long)stats_.error_beats, (unsigned long long)stats_.b_responses,
                stats_.most_states, stats_.most_live, stats_.most_visited,
                (unsigned long long)stats_.failures);
}

// WRITES

void RefModel::on_aw(uint64_t cycle, int port, const AxiWriteBurst& burst) {
  WriteBurstState state;
  state.serial = burst.serial;
  state.address = burst.address;
  state.resp = expected_response(burst.address);
  state.aw = cycle;
  ports_[port].writes.push_back(state);
}

void RefModel::on_w(uint64_t cycle, int port, const AxiWriteBurst& burst, int beat) {
  Port& p = ports_[port];
  auto found = std::find_if(p.writes.begin(), p.writes.end(),
                            [&](const WriteBurstState& s) { return s.serial == burst.serial; });
  if (found == p.writes.end()) {
    fail(format("port %d: W beat %d accepted for a burst with no AW (ID %u)", port, beat, burst.address.id));
    return;
  }
  if (found->w_done != unsigned(beat) || beat > found->address.len) {
    fail(format("port %d: W beat %d of burst ID %u out of order (%u accepted)", port, beat,
                burst.address.id, found->w_done));
  }
  found->w_done++;
  if (found->resp != kRespOkay) return;

  // A beat with no strobe changes no byte. The port's previous write to the block has its B no
  // later, so it already carries every order this beat would add, and the beat is left out.
  if (burst.strobe[beat] == 0) {
    stats_.writes++;
    return;
  }

  uint32_t target = map_.location(beat_address(burst.address, unsigned(beat)));
  if (ecc_ && flips_.count(target)) merge_flips(target, burst.strobe[beat], cycle, kSourceRmw);

  uint64_t id = next_write_++;
  WriteBeat write;
  write.port = port;
  write.location = map_.location(beat_address(burst.address, unsigned(beat)));
  write.data = burst.data[beat];
  write.strobe = burst.strobe[beat];
  write.aw = found->aw;
  write.w = cycle;

  BlockState& state = blocks_[write.location];
  if (state.frontiers.empty()) state.frontiers.emplace_back();
  // The previous write of this port, and per other port its latest write whose B came before this
  // AW. Earlier writes of a port follow through its own chain.
  auto last = p.last_write.find(write.location);
  uint64_t latest[kNumPorts] = {};
  uint64_t latest_w[kNumPorts] = {};
  for (uint64_t other : state.writes) {
    const WriteBeat& earlier = writes_.at(other);
    if (last != p.last_write.end() && last->second == other) write.before.push_back(other);
    bool responded = earlier.b != kNone && earlier.b < write.aw;
    if (responded && earlier.port != port && (!latest[earlier.port] || earlier.w > latest_w[earlier.port])) {
      latest[earlier.port] = other;
      latest_w[earlier.port] = earlier.w;
    }
  }
  for (int q = 0; q < kNumPorts; q++) {
    if (latest[q]) write.before.push_back(latest[q]);
  }
  writes_[id] = write;
  state.writes.push_back(id);
  state.recent.push_back(write);
  if (state.recent.size() > 8) state.recent.pop_front();
  p.last_write[write.location] = id;
  found->beats.push_back(id);
  stats_.writes++;
}

void RefModel::on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst*) {
  Port& p = ports_[port];
  stats_.b_responses++;
  if (p.writes.empty()) {
    fail(format("port %d: B ID %u with no write burst outstanding", port, id));
    return;
  }
  auto match = p.writes.begin();
  if (match->address.id != id) {
    fail(format("port %d: B ID %u, expected ID %u of the oldest burst (AW cycle %llu, address 0x%08x)", port,
                id, match->address.id, (unsigned long long)match->aw, match->address.addr));
    match = std::find_if(p.writes.begin(), p.writes.end(), [&](const WriteBurstState& s) { return s.address.id == id; });
    if (match == p.writes.end()) return;
  }
  if (match->w_done <= match->address.len) {
    fail(format("port %d: B ID %u before the last W beat (%u of %u)", port, id, match->w_done,
                match->address.len + 1u));
  }
  if (resp != match->resp) {
    fail(format("port %d: BRESP %u for ID %u at 0x%08x len %u size %u burst %u, expected %u", port, resp, id,
                match->address.addr, match->address.len, match->address.size, match->address.burst,
                match->resp));
  }
  std::set<uint32_t> touched;
  for (uint64_t beat : match->beats) {
    auto write = writes_.find(beat);
    if (write == writes_.end()) continue;
    write->second.b = cycle;
    touched.insert(write->second.location);
    for (auto& recent : blocks_[write->second.location].recent) {
      if (recent.port == port && recent.w == write->second.w) recent.b = cycle;
    }
  }
  p.writes.erase(match);
  for (uint32_t location : touched) compact(location, cycle);
}

// READS

void RefModel::on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) {
  ReadBurstState state;
  state.serial = burst.serial;
  state.address = burst.address;
  state.resp = expected_response(burst.address);
  state.ar = cycle;
  ports_[port].reads.push_back(state);
  if (state.resp != kRespOkay) return;
  for (unsigned beat = 0; beat <= burst.address.len; beat++) {
    BlockState& block = blocks_[map_.location(beat_address(burst.address, beat))];
    if (block.frontiers.empty()) block.frontiers.emplace_back();
    block.reads.push_back({port, burst.address.id, cycle});
  }
}

void RefModel::on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
                    const AxiReadBurst*, int) {
  Port& p = ports_[port];
  auto burst = p.reads.end();
  if (p.in_burst) {
    burst = std::find_if(p.reads.begin(), p.reads.end(), [&](const ReadBurstState& s) { return s.serial == p.burst_serial; });
    if (burst != p.reads.end() && burst->address.id != id) {
      fail(format("port %d: R beat of ID %u interleaved into burst ID %u (AR cycle %llu) after beat %u", port, id,
                  burst->address.id, (unsigned long long)burst->ar, burst->r_done));
      burst = p.reads.end();
    }
  }
  if (burst == p.reads.end()) {
    burst = std::find_if(p.reads.begin(), p.reads.end(), [&](const ReadBurstState& s) { return s.address.id == id; });
  }
  if (burst == p.reads.end()) {
    fail(format("port %d: R beat of ID %u with no read of that ID outstanding", port, id));
    return;
  }

  unsigned beat = burst->r_done;
  bool final_beat = beat == burst->address.len;
  if (last != final_beat) {
    fail(format("port %d: RLAST %d on beat %u of %u, ID %u", port, last, beat, burst->address.len + 1u, id));
  }
  uint32_t flipped_location = 0;
  bool flipped = false;
  if (ecc_ && burst->resp == kRespOkay) {
    flipped_location = map_.location(beat_address(burst->address, beat));
    flipped = flips_.count(flipped_location) > 0;
  }
  if (flipped) {
    check_ecc_beat(port, id, beat, flipped_location, data, resp, cycle);
  } else if (resp != burst->resp) {
    fail(format("port %d: RRESP %u on beat %u of ID %u at 0x%08x len %u size %u burst %u, expected %u", port, resp,
                beat, id, burst->address.addr, burst->address.len, burst->address.size, burst->address.burst,
                burst->resp));
  }

  if (flipped) {
    BlockState& state = blocks_[flipped_location];
    auto wait = std::find_if(state.reads.begin(), state.reads.end(), [&](const ReadWait& w) {
      return w.port == port && w.id == id && w.ar == burst->ar;
    });
    if (wait != state.reads.end()) state.reads.erase(wait);
  } else if (burst->resp != kRespOkay) {
    stats_.error_beats++;
    if (data != Block{}) {
      fail(format("port %d: error beat %u of ID %u returns data %s, expected zero", port, beat, id,
                  block_text(data).c_str()));
    }
  } else {
    stats_.reads++;
    uint32_t address = beat_address(burst->address, beat);
    uint32_t location = map_.location(address);
    Observation read{port, id, burst->ar, cycle, &data};
    if (!observe(location, read, true)) {
      std::string text = format("port %d: read ID %u beat %u of 0x%08x (pc %d bank %d row %d col %d), AR cycle "
                                "%llu, R cycle %llu: seen %s",
                                port, id, beat, address, location_pc(location), location_bank(location),
                                location_row(location), location_col(location), (unsigned long long)burst->ar,
                                (unsigned long long)cycle, block_text(data).c_str());
      const BlockState& state = blocks_[location];
      for (const Block& value : candidates(state, cycle)) text += "\n    along the order " + block_text(value);
      text += history(location);
      for (auto younger = std::next(burst); younger != p.reads.end(); ++younger) {
        if (younger->address.id != id || younger->resp != kRespOkay || beat != 0) continue;
        uint32_t other = map_.location(beat_address(younger->address, 0));
        Observation moved{port, id, younger->ar, cycle, &data};
        if (observe(other, moved, false)) {
          text += format("\n    the data matches the younger burst of ID %u at 0x%08x (AR cycle %llu): "
                         "same-ID responses out of AR order",
                         id, younger->address.addr, (unsigned long long)younger->ar);
        }
        break;
      }
      fail(text);
    }
    BlockState& state = blocks_[location];
    auto wait = std::find_if(state.reads.begin(), state.reads.end(), [&](const ReadWait& w) {
      return w.port == port && w.id == id && w.ar == burst->ar;
    });
    if (wait != state.reads.end()) state.reads.erase(wait);
    compact(location, cycle);
  }

  burst->r_done++;
  if (final_beat) {
    p.reads.erase(burst);
    p.in_burst = false;
  } else {
    p.in_burst = true;
    p.burst_serial = burst->serial;
  }
}

// WRITE ORDER SEARCH
// The live writes of a block form a partial order of at most one chain per port. A path adds them
// one at a time in an order that this partial order allows, and carries the block value and the
// returned reads still waiting for their point. A read takes the first point that fits it, which
// never blocks a path that a later point would allow.

struct RefModel::Search {
  struct Write {
    uint64_t serial;
    uint64_t w, b;
    uint32_t strobe;
    Block data;
    std::vector<int> before;
  };
  struct Read {
    uint64_t serial;
    uint64_t r;
    Block value;
    int after;              // index of the earlier read of its port and ID, -1 once that one is placed
    std::vector<int> lo;    // writes whose B came before its AR
  };
  struct Node {
    std::vector<uint8_t> in;
    Block value{};
    std::vector<uint8_t> waiting;
  };

  std::vector<Write> writes;
  std::vector<Read> reads;
  std::unordered_map<uint64_t, int> write_index, read_index;
  std::unordered_set<std::string> visited;
  size_t limit;
  size_t peak = 0;
  bool overflow = false;

  Search(const RefModel& model, const BlockState& state, const SeenRead* extra, uint64_t extra_serial, size_t limit)
      : limit(limit) {
    for (uint64_t serial : state.writes) {
      const WriteBeat& beat = model.writes_.at(serial);
      write_index[serial] = int(writes.size());
      writes.push_back({serial, beat.w, beat.b, beat.strobe, beat.data, {}});
    }
    for (Write& write : writes) {
      for (uint64_t other : model.writes_.at(write.serial).before) {
        auto found = write_index.find(other);
        if (found != write_index.end()) write.before.push_back(found->second);
      }
    }

    std::vector<std::pair<uint64_t, const SeenRead*>> seen;
    for (const auto& entry : state.seen) seen.push_back({entry.first, &entry.second});
    if (extra) seen.push_back({extra_serial, extra});
    std::sort(seen.begin(), seen.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
    for (const auto& entry : seen) read_index[entry.first] = int(reads.size()), reads.push_back({});
    for (const auto& entry : seen) {
      Read& read = reads[size_t(read_index[entry.first])];
      read.serial = entry.first;
      read.r = entry.second->r;
      read.value = entry.second->value;
      auto after = read_index.find(entry.second->after);
      read.after = entry.second->after && after != read_index.end() ? after->second : -1;
      for (size_t i = 0; i < writes.size(); i++) {
        if (writes[i].b != kNone && writes[i].b < entry.second->ar) read.lo.push_back(int(i));
      }
    }
  }

  // False when the frontier already holds a write that came too late for one of its reads
  bool start(const Frontier& frontier, bool with_extra, uint64_t extra_serial, Node& node) const {
    node.in.assign(writes.size(), 0);
    node.value = frontier.value;
    node.waiting.assign(reads.size(), 0);
    for (uint64_t serial : frontier.included) node.in[size_t(write_index.at(serial))] = 1;
    for (uint64_t serial : frontier.waiting) node.waiting[size_t(read_index.at(serial))] = 1;
    if (with_extra) node.waiting[size_t(read_index.at(extra_serial))] = 1;
    for (size_t k = 0; k < reads.size(); k++) {
      if (!node.waiting[k]) continue;
      for (size_t i = 0; i < writes.size(); i++) {
        if (node.in[i] && writes[i].w >= reads[k].r) return false;
      }
    }
    return true;
  }

  void place(Node& node) const {
    for (bool changed = true; changed;) {
      changed = false;
      for (size_t k = 0; k < reads.size(); k++) {
        const Read& read = reads[k];
        if (!node.waiting[k] || read.value != node.value) continue;
        if (read.after >= 0 && node.waiting[size_t(read.after)]) continue;
        bool covered = std::all_of(read.lo.begin(), read.lo.end(), [&](int i) { return node.in[size_t(i)] != 0; });
        if (!covered) continue;
        node.waiting[k] = 0;
        changed = true;
      }
    }
  }

  bool settled(const Node& node) const {
    return std::none_of(node.waiting.begin(), node.waiting.end(), [](uint8_t w) { return w != 0; });
  }

  bool can_add(const Node& node, size_t i) const {
    if (node.in[i]) return false;
    for (int before : writes[i].before) {
      if (!node.in[size_t(before)]) return false;
    }
    for (size_t k = 0; k < reads.size(); k++) {
      if (node.waiting[k] && writes[i].w >= reads[k].r) return false;
    }
    return true;
  }

  Node add(const Node& node, size_t i) const {
    Node next = node;
    next.in[i] = 1;
    for (int byte = 0; byte < kBlockBytes; byte++) {
      if ((writes[i].strobe >> byte) & 1) next.value[size_t(byte)] = writes[i].data[size_t(byte)];
    }
    return next;
  }

  std::string key(const Node& node) const {
    std::string text(node.in.begin(), node.in.end());
    text.append(node.value.begin(), node.value.end());
    text.append(node.waiting.begin(), node.waiting.end());
    return text;
  }

  bool remember(const Node& node) {
    if (!visited.insert(key(node)).second) return false;
    peak = std::max(peak, visited.size());
    if (visited.size() > limit) overflow = true;
    return !overflow;
  }

  // A path from node that places every waiting read. Writes are tried in W order, which is close
  // to the order the controller uses, so a correct design is usually confirmed on the first path.
  bool find(Node node) {
    place(node);
    if (settled(node)) return true;
    if (!remember(node)) return false;
    for (size_t i = 0; i < writes.size(); i++) {
      if (!can_add(node, i)) continue;
      if (find(add(node, i))) return true;
      if (overflow) return false;
    }
    return false;
  }

  // Every state at the first point of its path that lies below the point of every open or future
  // read and of every write still to come. A future read sees all writes whose B it follows. A
  // future write follows every placed read and every write whose B came before its AW.
  void advance(Node node, const std::vector<uint8_t>& seen_by_reads, const std::vector<uint8_t>& before_writes,
               std::vector<Node>& out, std::unordered_set<std::string>& out_keys) {
    place(node);
    auto holds = [&](const std::vector<uint8_t>& set) {
      for (size_t i = 0; i < writes.size(); i++) {
        if (set[i] && !node.in[i]) return false;
      }
      return true;
    };
    if (holds(seen_by_reads) || (settled(node) && holds(before_writes))) {
      if (out_keys.insert(key(node)).second) out.push_back(node);
      return;
    }
    if (!remember(node)) return;
    for (size_t i = 0; i < writes.size() && !overflow; i++) {
      if (can_add(node, i)) advance(add(node, i), seen_by_reads, before_writes, out, out_keys);
    }
  }

  Frontier frontier(const Node& node) const {
    Frontier result;
    for (size_t i = 0; i < writes.size(); i++) {
      if (node.in[i]) result.included.push_back(writes[i].serial);
    }
    std::sort(result.included.begin(), result.included.end());
    result.value = node.value;
    for (size_t k = 0; k < reads.size(); k++) {
      if (node.waiting[k]) result.waiting.push_back(reads[k].serial);
    }
    return result;
  }
};

bool RefModel::observe(uint32_t location, const Observation& read, bool commit) {
  BlockState& state = blocks_[location];
  if (state.frontiers.empty()) state.frontiers.emplace_back();

  SeenRead seen;
  seen.port = read.port;
  seen.id = read.id;
  seen.ar = read.ar;
  seen.r = read.r;
  seen.value = *read.seen;
  unsigned key = unsigned(read.port) * kIdCount + read.id;
  auto last = state.last_read.find(key);
  if (last != state.last_read.end() && state.seen.count(last->second)) seen.after = last->second;

  uint64_t serial = next_read_;
  Search search(*this, state, &seen, serial, search_limit_);
  std::vector<Frontier> kept;
  bool undecided = false;
  for (const Frontier& frontier : state.frontiers) {
    Search::Node node;
    if (!search.start(frontier, true, serial, node)) continue;
    search.visited.clear();
    search.overflow = false;
    if (search.find(node)) {
      search.place(node);
      kept.push_back(search.frontier(node));
    } else if (search.overflow) {
      undecided = true;
      kept.push_back(search.frontier(node));
    }
  }
  stats_.most_visited = std::max(stats_.most_visited, search.peak);
  if (undecided) {
    fail(format("block pc %d bank %d row %d col %d: read could not be decided within %zu states "
                "(%zu writes live, %zu reads open)",
                location_pc(location), location_bank(location), location_row(location), location_col(location),
                search_limit_, state.writes.size(), state.seen.size()));
  }
  if (kept.empty()) return false;
  if (!commit) return true;

  state.frontiers = std::move(kept);
  state.seen[serial] = seen;
  state.last_read[key] = serial;
  next_read_++;
  stats_.most_states = std::max(stats_.most_states, state.frontiers.size());
  stats_.most_live = std::max(stats_.most_live, state.writes.size());
  return true;
}

void RefModel::compact(uint32_t location, uint64_t now) {
  auto found = blocks_.find(location);
  if (found == blocks_.end()) return;
  BlockState& state = found->second;
  if (state.frontiers.empty()) state.frontiers.emplace_back();

  // Writes that every open and future read must see, and writes that every write still to come
  // must follow. An AR or AW of this same cycle may still arrive, so a B of this cycle orders neither.
  uint64_t read_horizon = now;
  for (const ReadWait& wait : state.reads) read_horizon = std::min(read_horizon, wait.ar);
  uint64_t write_horizon = now;
  for (const Port& port : ports_) {
    for (const WriteBurstState& burst : port.writes) {
      if (burst.w_done <= burst.address.len) write_horizon = std::min(write_horizon, burst.aw);
    }
  }
  std::vector<uint8_t> seen_by_reads(state.writes.size(), 0), before_writes(state.writes.size(), 0);
  for (size_t i = 0; i < state.writes.size(); i++) {
    const WriteBeat& write = writes_.at(state.writes[i]);
    seen_by_reads[i] = write.b != kNone && write.b < read_horizon;
    before_writes[i] = write.b != kNone && write.b < write_horizon;
  }

  // Move every frontier up to the first point that no later read or write can pass below
  Search search(*this, state, nullptr, 0, compact_limit_);
  std::vector<Search::Node> reached;
  std::unordered_set<std::string> reached_keys;
  for (const Frontier& frontier : state.frontiers) {
    Search::Node node;
    if (!search.start(frontier, false, 0, node)) continue;
    search.advance(node, seen_by_reads, before_writes, reached, reached_keys);
    if (search.overflow) return;
  }
  if (reached.empty()) return;

  // A state that waits for more reads than another with the same writes and value adds nothing
  std::vector<Frontier> frontiers;
  for (size_t a = 0; a < reached.size(); a++) {
    bool covered = false;
    for (size_t b = 0; b < reached.size() && !covered; b++) {
      if (a == b || reached[a].in != reached[b].in || reached[a].value != reached[b].value) continue;
      bool subset = true;
      for (size_t k = 0; k < reached[a].waiting.size() && subset; k++) {
        subset = !reached[b].waiting[k] || reached[a].waiting[k];
      }
      covered = subset && (reached[a].waiting != reached[b].waiting || b < a);
    }
    if (!covered) frontiers.push_back(search.frontier(reached[a]));
  }
  state.frontiers = std::move(frontiers);
  stats_.most_states = std::max(stats_.most_states, state.frontiers.size());

  // Writes held by every frontier are settled
  std::set<uint64_t> settled(state.frontiers.front().included.begin(), state.frontiers.front().included.end());
  for (const Frontier& frontier : state.frontiers) {
    std::set<uint64_t> both;
    for (uint64_t serial : frontier.included) {
      if (settled.count(serial)) both.insert(serial);
    }
    settled = std::move(both);
  }
  if (!settled.empty()) {
    for (Frontier& frontier : state.frontiers) {
      auto& included = frontier.included;
      included.erase(std::remove_if(included.begin(), included.end(), [&](uint64_t s) { return settled.count(s) > 0; }),
                     included.end());
    }
    std::vector<uint64_t> kept;
    for (uint64_t serial : state.writes) {
      if (settled.count(serial)) {
        writes_.erase(serial);
      } else {
        kept.push_back(serial);
      }
    }
    state.writes = std::move(kept);
    for (uint64_t serial : state.writes) {
      auto& before = writes_.at(serial).before;
      before.erase(std::remove_if(before.begin(), before.end(), [&](uint64_t s) { return settled.count(s) > 0; }),
                   before.end());
    }
  }

  // Reads placed in every frontier are done
  std::set<uint64_t> open;
  for (const Frontier& frontier : state.frontiers) open.insert(frontier.waiting.begin(), frontier.waiting.end());
  for (auto it = state.seen.begin(); it != state.seen.end();) {
    it = open.count(it->first) ? std::next(it) : state.seen.erase(it);
  }

  bool empty = state.writes.empty() && state.reads.empty() && state.seen.empty() && state.frontiers.size() == 1 &&
               state.frontiers.front().value == Block{};
  if (empty) blocks_.erase(found);
}

// ECC

void RefModel::inject(uint32_t location, const Block& data_xor, uint32_t check_xor, uint64_t cycle) {
  compact(location, cycle);
  auto found = blocks_.find(location);
  if (found != blocks_.end() && (!found->second.writes.empty() || found->second.frontiers.size() > 1)) {
    fail(format("bit flips injected into pc %d bank %d row %d col %d while writes to it are in flight (test fault)",
                location_pc(location), location_bank(location), location_row(location), location_col(location)));
  }
  Flips& flips = flips_[location];
  for (int byte = 0; byte < kBlockBytes; byte++) flips.data[size_t(byte)] ^= data_xor[size_t(byte)];
  flips.check ^= check_xor;
}

// A word's syndrome depends only on its flipped bits, because the code is linear. A poisoned word
// holds the encoding of its data XOR the poison pattern.
std::vector<RefModel::EccEvent> RefModel::word_errors(uint32_t location) const {
  std::vector<EccEvent> events;
  auto found = flips_.find(location);
  if (found == flips_.end()) return events;
  for (int word = 0; word < kBlockWords; word++) {
    EccEvent event;
    event.location = location;
    event.word = word;
    if (found->second.poisoned >> word & 1) {
      event.syndrome = kEccPoison;
      event.uncorrectable = true;
    } else {
      WordDecode decode = ecc_decode(block_word(found->second.data, word), check_byte(found->second.check, word));
      if (decode.kind == EccKind::kClean) continue;
      event.syndrome = decode.syndrome;
      event.uncorrectable = decode.kind == EccKind::kUncorrectable;
    }
    events.push_back(event);
  }
  return events;
}

unsigned RefModel::poison_words(uint32_t location, uint32_t strobe) const {
  unsigned words = 0;
  for (const EccEvent& event : word_errors(location)) {
    bool covered = (strobe >> (8 * event.word) & 0xffu) == 0xffu;
    if (event.uncorrectable && !covered) words |= 1u << event.word;
  }
  return words;
}

unsigned RefModel::poisoned(uint32_t location) const {
  auto found = flips_.find(location);
  return found == flips_.end() ? 0 : found->second.poisoned;
}

void RefModel::set_flips(uint32_t location, const Flips* flips) {
  unsigned before = poisoned(location);
  if (flips && (flips->poisoned || flips->check || flips->data != Block{})) {
    flips_[location] = *flips;
  } else {
    flips_.erase(location);
  }
  unsigned after = poisoned(location);
  if (after != before && poison_hook_) poison_hook_(location, after);
}

void RefModel::count_event(EccEvent event, uint64_t cycle, int source) {
  event.cycle = cycle;
  event.source = source;
  int pc = location_pc(event.location);
  (event.uncorrectable ? uncorrectable_[pc] : corrected_[pc])++;
  ecc_events_.push_back(event);
}

// Write to a block with flips, by a partial write or a scrub write-back. Its read finds the errors
// first and is counted.
void RefModel::merge_flips(uint32_t location, uint32_t strobe, uint64_t cycle, int source) {
  const BlockState& state = blocks_[location];
  if (!state.reads.empty() || !state.seen.empty()) {
    fail(format("write to pc %d bank %d row %d col %d, which holds bit flips, while reads of it are in flight "
                "(test fault)",
                location_pc(location), location_bank(location), location_row(location), location_col(location)));
  }
  if (strobe == 0xffffffffu) {
    set_flips(location, nullptr);
    return;
  }
  Flips flips = flips_.at(location);
  unsigned poisoned = poison_words(location, strobe);
  for (const EccEvent& event : word_errors(location)) count_event(event, cycle, source);
  for (int byte = 0; byte < kBlockBytes; byte++) {
    if ((strobe >> byte & 1) || !(poisoned >> (byte / 8) & 1)) flips.data[size_t(byte)] = 0;
  }
  flips.check = 0;
  flips.poisoned = poisoned;
  set_flips(location, &flips);
}

// The scrub sees the block as stored. With flips, no write to the block may be in flight, so the
// block has one settled value. Without flips the block reads clean whatever is in flight.
RefModel::ScrubOutcome RefModel::scrub(uint32_t location, uint64_t cycle) {
  ScrubOutcome outcome;
  int pc = location_pc(location);
  scrubs_[pc]++;
  auto found = flips_.find(location);
  if (found == flips_.end()) return outcome;

  compact(location, cycle);
  BlockState& state = blocks_[location];
  if (state.frontiers.empty()) state.frontiers.emplace_back();
  if (!state.writes.empty() || state.frontiers.size() != 1) {
    fail(format("scrub of pc %d bank %d row %d col %d with injected flips and writes in flight (test fault)", pc,
                location_bank(location), location_row(location), location_col(location)));
    return outcome;
  }
  outcome.events = word_errors(location);
  outcome.image = state.frontiers.front().value;
  for (EccEvent& event : outcome.events) {
    event.cycle = cycle;
    event.source = kSourceScrub;
    if (event.uncorrectable) {
      outcome.poisoned |= 1u << event.word;
      uint64_t raw = block_word(outcome.image, event.word) ^ block_word(found->second.data, event.word);
      set_block_word(outcome.image, event.word, raw);
    } else {
      outcome.write_back = true;
    }
  }
  if (!outcome.write_back) {
    outcome.poisoned = 0;
    outcome.image = Block{};
    for (const EccEvent& event : outcome.events) count_event(event, cycle, kSourceScrub);
    return outcome;
  }
  scrub_write_backs_[pc]++;
  merge_flips(location, 0, cycle, kSourceScrub);
  return outcome;
}

// A beat of a block with flips is read from the DRAM, because no write to it is queued to forward
// from. A beat with an uncorrectable word returns SLVERR, and each word carries what the decoder
// gives it: a UE word as stored with its flips, a CE word corrected, a clean word as stored.
bool RefModel::check_ecc_beat(int port, uint8_t id, unsigned beat, uint32_t location, const Block& data, uint8_t resp,
                              uint64_t cycle) {
  compact(location, cycle);
  BlockState& state = blocks_[location];
  if (state.frontiers.empty()) state.frontiers.emplace_back();
  if (!state.writes.empty() || state.frontiers.size() != 1) {
    fail(format("port %d: read ID %u of pc %d bank %d row %d col %d with injected flips and writes in flight "
                "(test fault)",
                port, id, location_pc(location), location_bank(location), location_row(location),
                location_col(location)));
    return false;
  }
  const Block& stored = state.frontiers.front().value;
  const Flips& flips = flips_.at(location);

  std::vector<EccEvent> events = word_errors(location);
  Block expected = stored;
  bool uncorrectable = false;
  for (const EccEvent& event : events) {
    count_event(event, cycle, kSourceHost);
    if (!event.uncorrectable) continue;
    uncorrectable = true;
    set_block_word(expected, event.word, block_word(stored, event.word) ^ block_word(flips.data, event.word));
  }
  uint8_t expected_resp = uncorrectable ? kRespSlvErr : kRespOkay;
  stats_.reads++;
  bool ok = resp == expected_resp && data == expected;
  if (!ok) {
    std::string words;
    for (const EccEvent& event : events) {
      words += format(" word %d %s syndrome 0x%02x;", event.word, event.uncorrectable ? "UE" : "CE", event.syndrome);
    }
    fail(format("port %d: read ID %u beat %u of pc %d bank %d row %d col %d with injected flips (%s): RRESP %u data "
                "%s, expected RRESP %u data %s",
                port, id, beat, location_pc(location), location_bank(location), location_row(location),
                location_col(location), words.c_str(), resp, block_text(data).c_str(), expected_resp,
                block_text(expected).c_str()));
  }
  return ok;
}

// REPORTS

std::vector<Block> RefModel::candidates(const BlockState& state, uint64_t r) const {
  if (state.frontiers.empty()) return {Block{}};
  const Frontier& frontier = state.frontiers.front();
  std::vector<Block> values{frontier.value};
  Block merged = frontier.value;
  for (uint64_t serial : state.writes) {
    const WriteBeat& write = writes_.at(serial);
    if (write.w >= r || std::binary_search(frontier.included.begin(), frontier.included.end(), serial)) continue;
    for (int byte = 0; byte < kBlockBytes; byte++) {
      if ((write.strobe >> byte) & 1) merged[size_t(byte)] = write.data[size_t(byte)];
    }
    if (merged != values.back()) values.push_back(merged);
  }
  if (values.size() > 4) values.erase(values.begin() + 1, values.end() - 3);
  return values;
}

std::string RefModel::history(uint32_t location) const {
  auto found = blocks_.find(location);
  if (found == blocks_.end() || found->second.recent.empty()) return "\n    no write since reset";
  std::string text;
  for (const WriteBeat& write : found->second.recent) {
    text += format("\n    write port %d AW %llu W %llu B %s strobe %08x data %s", write.port,
                   (unsigned long long)write.aw, (unsigned long long)write.w,
                   write.b == kNone ? "-" : std::to_string(write.b).c_str(), write.strobe,
                   block_text(write.data).c_str());
  }
  return text;
}

}  // namespace sbm
