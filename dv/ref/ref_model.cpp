#include "ref_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <set>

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

std::string order_key(const std::vector<uint64_t>& writes) {
  std::string text;
  for (uint64_t id : writes) text += std::to_string(id) + ",";
  return text;
}

}  // namespace

// ADDRESS MAP

AddressMap AddressMap::defaults() {
  AddressMap map;
  const uint8_t select[kFields] = {0, 4, 7, 8, 9, 1, 2, 3, 5, 6, 10, 11, 12, 13, 14, 15, 16,
                                   17, 18, 19, 20, 21, 22, 23, 24};
  std::copy(select, select + kFields, map.select);
  map.hash[0] = 0x1111;
  map.hash[1] = 0x2222;
  map.hash[2] = 0x4444;
  map.hash[3] = 0x0888;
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
                "at most %zu write orders per block, %llu failures",
                (unsigned long long)stats_.writes, (unsigned long long)stats_.reads,
                (unsigned long long)stats_.error_beats, (unsigned long long)stats_.b_responses,
                stats_.most_orders, (unsigned long long)stats_.failures);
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

  uint64_t id = next_write_++;
  WriteBeat write;
  write.port = port;
  write.location = map_.location(beat_address(burst.address, unsigned(beat)));
  write.data = burst.data[beat];
  write.strobe = burst.strobe[beat];
  write.aw = found->aw;
  write.w = cycle;

  BlockState& state = blocks_[write.location];
  if (state.orders.empty()) state.orders.emplace_back();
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
  for (auto& order : state.orders) order.pending.push_back(id);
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
    if (block.orders.empty()) block.orders.emplace_back();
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
  if (resp != burst->resp) {
    fail(format("port %d: RRESP %u on beat %u of ID %u at 0x%08x len %u size %u burst %u, expected %u", port, resp,
                beat, id, burst->address.addr, burst->address.len, burst->address.size, burst->address.burst,
                burst->resp));
  }

  if (burst->resp != kRespOkay) {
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

bool RefModel::peel(const Block& from, const Block& to, const std::vector<uint64_t>& set) const {
  // Take writes off the end of the order while each one agrees with the value on every byte that no
  // later write covers. A write that can be taken off stays so, so the first fit never blocks a solution.
  uint32_t open = 0xffffffffu;
  size_t count = set.size();
  std::vector<const WriteBeat*> write(count);
  std::unordered_map<uint64_t, size_t> index;
  for (size_t i = 0; i < count; i++) {
    write[i] = &writes_.at(set[i]);
    index[set[i]] = i;
  }
  std::vector<unsigned> later(count, 0);   // writes of the set still to be taken that follow this one
  for (size_t i = 0; i < count; i++) {
    for (uint64_t before : write[i]->before) {
      auto found = index.find(before);
      if (found != index.end()) later[found->second]++;
    }
  }
  std::vector<bool> taken(count, false);
  for (size_t step = 0; step < count; step++) {
    size_t pick = count;
    for (size_t i = 0; i < count && pick == count; i++) {
      if (taken[i] || later[i]) continue;
      uint32_t covered = write[i]->strobe & open;
      bool agrees = true;
      for (int byte = 0; byte < kBlockBytes && agrees; byte++) {
        if ((covered >> byte) & 1) agrees = write[i]->data[byte] == to[byte];
      }
      if (agrees) pick = i;
    }
    if (pick == count) return false;
    taken[pick] = true;
    open &= ~write[pick]->strobe;
    for (uint64_t before : write[pick]->before) {
      auto found = index.find(before);
      if (found != index.end()) later[found->second]--;
    }
  }
  for (int byte = 0; byte < kBlockBytes; byte++) {
    if (((open >> byte) & 1) && from[byte] != to[byte]) return false;
  }
  return true;
}

void RefModel::subsets(const std::vector<uint64_t>& set, const std::vector<bool>& required,
                       const std::vector<bool>& allowed,
                       const std::function<void(const std::vector<uint64_t>&, const std::vector<uint64_t>&)>& visit,
                       bool& overflow) const {
  std::unordered_map<uint64_t, size_t> index;
  for (size_t i = 0; i < set.size(); i++) index[set[i]] = i;
  std::vector<bool> chosen(set.size(), false);
  size_t visits = 0;

  std::function<void(size_t)> walk = [&](size_t i) {
    if (overflow) return;
    if (i == set.size()) {
      if (++visits > subset_limit_) {
        overflow = true;
        return;
      }
      std::vector<uint64_t> in, out;
      for (size_t k = 0; k < set.size(); k++) (chosen[k] ? in : out).push_back(set[k]);
      visit(in, out);
      return;
    }
    bool can_take = allowed[i];
    for (uint64_t before : writes_.at(set[i]).before) {
      auto found = index.find(before);
      if (found != index.end() && !chosen[found->second]) can_take = false;
    }
    if (can_take) {
      chosen[i] = true;
      walk(i + 1);
      chosen[i] = false;
    }
    if (!required[i]) walk(i + 1);
  };
  walk(0);
}

void RefModel::expand(const BlockState& state, const Order& order, const Observation& read,
                      std::vector<Order>& out, bool& overflow) const {
  std::unordered_map<uint64_t, int> layer_of;   // 1-based layer, -1 pending
  for (size_t i = 0; i < order.layers.size(); i++) {
    for (uint64_t id : order.layers[i].writes) layer_of[id] = int(i) + 1;
  }
  for (uint64_t id : order.pending) layer_of[id] = -1;

  size_t layers = order.layers.size();
  std::vector<uint64_t> position(layers + 1, order.base_position);
  for (size_t i = 1; i <= layers; i++) position[i] = position[i - 1] + order.layers[i - 1].writes.size();
  auto value = [&](size_t i) -> const Block& { return i == 0 ? order.base : order.layers[i - 1].value; };

  // Writes whose B came before the read's AR must be in the prefix
  std::set<uint64_t> required;
  size_t required_layer = 0;
  bool required_pending = false;
  for (uint64_t id : state.writes) {
    const WriteBeat& write = writes_.at(id);
    if (write.b == kNone || write.b >= read.ar) continue;
    auto found = layer_of.find(id);
    if (found == layer_of.end()) continue;
    required.insert(id);
    if (found->second < 0) {
      required_pending = true;
    } else {
      required_layer = std::max(required_layer, size_t(found->second));
    }
  }

  unsigned key = unsigned(read.port) * kIdCount + read.id;
  auto seen = order.seen.find(key);
  uint64_t floor = seen == order.seen.end() ? order.base_position : seen->second;
  const Block& data = *read.seen;

  auto record = [&](Order next, uint64_t at) {
    next.seen[key] = at;
    out.push_back(std::move(next));
  };

  if (!required_pending) {
    // Layer boundaries
    for (size_t i = required_layer; i <= layers; i++) {
      if (position[i] >= floor && value(i) == data) record(order, position[i]);
    }

    // Points inside a layer
    for (size_t li = std::max<size_t>(required_layer, 1); li <= layers; li++) {
      const std::vector<uint64_t>& members = order.layers[li - 1].writes;
      if (members.size() < 2 || position[li] <= floor) continue;
      std::vector<uint64_t> sorted = members;
      std::sort(sorted.begin(), sorted.end(), [&](uint64_t a, uint64_t b) { return writes_.at(a).w < writes_.at(b).w; });
      std::vector<bool> must(sorted.size()), allowed(sorted.size(), true);
      for (size_t k = 0; k < sorted.size(); k++) must[k] = li == required_layer && required.count(sorted[k]);
      subsets(sorted, must, allowed,
              [&](const std::vector<uint64_t>& first, const std::vector<uint64_t>& rest) {
                if (first.empty() || rest.empty()) return;
                if (position[li - 1] + first.size() < floor) return;
                if (!peel(value(li - 1), data, first) || !peel(data, value(li), rest)) return;
                Order next = order;
                Layer head{first, data};
                Layer tail{rest, order.layers[li - 1].value};
                next.layers[li - 1] = tail;
                next.layers.insert(next.layers.begin() + long(li - 1), head);
                record(std::move(next), position[li - 1] + first.size());
              },
              overflow);
    }
  }

  // Pending writes appended as a new layer
  if (!order.pending.empty()) {
    std::vector<uint64_t> sorted = order.pending;
    std::sort(sorted.begin(), sorted.end(), [&](uint64_t a, uint64_t b) { return writes_.at(a).w < writes_.at(b).w; });
    std::vector<bool> must(sorted.size()), allowed(sorted.size());
    for (size_t k = 0; k < sorted.size(); k++) {
      must[k] = required.count(sorted[k]) > 0;
      allowed[k] = writes_.at(sorted[k]).w < read.r;
    }
    subsets(sorted, must, allowed,
            [&](const std::vector<uint64_t>& taken, const std::vector<uint64_t>& rest) {
              if (taken.empty() || !peel(value(layers), data, taken)) return;
              Order next = order;
              next.layers.push_back(Layer{taken, data});
              next.pending = rest;
              record(std::move(next), position[layers] + taken.size());
            },
            overflow);
  }
}

namespace {
std::string canonical(const std::vector<uint64_t>& writes) {
  std::vector<uint64_t> sorted = writes;
  std::sort(sorted.begin(), sorted.end());
  return order_key(sorted);
}
}  // namespace

bool RefModel::observe(uint32_t location, const Observation& read, bool commit) {
  BlockState& state = blocks_[location];
  if (state.orders.empty()) state.orders.emplace_back();

  std::vector<Order> next;
  bool overflow = false;
  for (const Order& order : state.orders) {
    expand(state, order, read, next, overflow);
    if (next.size() > order_limit_) overflow = true;
    if (overflow) break;
  }
  if (overflow) {
    fail(format("block pc %d bank %d row %d col %d has too many possible write orders to check "
                "(%zu kept, %zu writes live)",
                location_pc(location), location_bank(location), location_row(location), location_col(location),
                state.orders.size(), state.writes.size()));
    return true;
  }
  if (next.empty()) return false;
  if (!commit) return true;

  state.orders = std::move(next);
  deduplicate(state.orders);
  stats_.most_orders = std::max(stats_.most_orders, state.orders.size());
  return true;
}

void RefModel::deduplicate(std::vector<Order>& orders) const {
  std::set<std::string> keys;
  std::vector<Order> unique;
  for (auto& order : orders) {
    auto raw = [](const Block& block) { return std::string(block.begin(), block.end()); };
    std::string key = std::to_string(order.base_position) + "|" + raw(order.base) + "|";
    for (const auto& layer : order.layers) key += canonical(layer.writes) + raw(layer.value) + "|";
    key += canonical(order.pending) + "|";
    for (const auto& entry : order.seen) key += std::to_string(entry.first) + ":" + std::to_string(entry.second) + ",";
    if (keys.insert(key).second) unique.push_back(std::move(order));
  }
  orders = std::move(unique);
}

void RefModel::compact(uint32_t location, uint64_t now) {
  auto found = blocks_.find(location);
  if (found == blocks_.end()) return;
  BlockState& state = found->second;

  for (Order& order : state.orders) {
    std::unordered_map<uint64_t, int> layer_of;
    for (size_t i = 0; i < order.layers.size(); i++) {
      for (uint64_t id : order.layers[i].writes) layer_of[id] = int(i) + 1;
    }
    for (uint64_t id : order.pending) layer_of[id] = -1;
    size_t layers = order.layers.size();
    std::vector<uint64_t> position(layers + 1, order.base_position);
    for (size_t i = 1; i <= layers; i++) position[i] = position[i - 1] + order.layers[i - 1].writes.size();

    // Lowest position a read can still observe: the start of the layer of its latest required write,
    // found from the B cycles in order
    std::vector<std::pair<uint64_t, uint64_t>> responded;   // B cycle, lowest position once required
    for (uint64_t id : state.writes) {
      const WriteBeat& write = writes_.at(id);
      if (write.b == kNone) continue;
      auto where = layer_of.find(id);
      if (where == layer_of.end()) continue;
      uint64_t at = where->second < 0 ? position[layers] : position[size_t(where->second) - 1];
      responded.push_back({write.b, at});
    }
    std::sort(responded.begin(), responded.end());
    for (size_t i = 1; i < responded.size(); i++) {
      responded[i].second = std::max(responded[i].second, responded[i - 1].second);
    }
    auto lowest = [&](uint64_t before) {
      auto end = std::lower_bound(responded.begin(), responded.end(), std::make_pair(before, uint64_t(0)));
      return end == responded.begin() ? position[0] : std::prev(end)->second;
    };
    uint64_t floor = lowest(now);
    for (const ReadWait& wait : state.reads) {
      uint64_t bound = lowest(wait.ar);
      auto seen = order.seen.find(unsigned(wait.port) * kIdCount + wait.id);
      if (seen != order.seen.end()) bound = std::max(bound, seen->second);
      floor = std::min(floor, bound);
    }

    while (!order.layers.empty() && order.base_position + order.layers.front().writes.size() <= floor) {
      order.base_position += order.layers.front().writes.size();
      order.base = order.layers.front().value;
      order.layers.erase(order.layers.begin());
    }
    for (auto it = order.seen.begin(); it != order.seen.end();) {
      it = it->second <= order.base_position ? order.seen.erase(it) : std::next(it);
    }

    // Positions count from the base, so orders that differ only in what they settled look alike
    for (auto& entry : order.seen) entry.second -= order.base_position;
    order.base_position = 0;
  }
  deduplicate(state.orders);

  // Writes that no order still holds are settled in every base
  std::set<uint64_t> live;
  for (const Order& order : state.orders) {
    for (const auto& layer : order.layers) live.insert(layer.writes.begin(), layer.writes.end());
    live.insert(order.pending.begin(), order.pending.end());
  }
  std::vector<uint64_t> kept;
  for (uint64_t id : state.writes) {
    if (live.count(id)) {
      kept.push_back(id);
    } else {
      writes_.erase(id);
    }
  }
  state.writes = std::move(kept);
  // Writes referring to a settled write no longer need it
  for (uint64_t id : state.writes) {
    auto& before = writes_.at(id).before;
    before.erase(std::remove_if(before.begin(), before.end(), [&](uint64_t other) { return !live.count(other); }),
                 before.end());
  }

  bool empty = state.writes.empty() && state.reads.empty() && state.orders.size() == 1 &&
               state.orders.front().base == Block{};
  if (empty) blocks_.erase(found);
}

// REPORTS

std::vector<Block> RefModel::candidates(const BlockState& state, uint64_t r) const {
  std::vector<Block> values;
  if (state.orders.empty()) return {Block{}};
  const Order& order = state.orders.front();
  values.push_back(order.base);
  for (const auto& layer : order.layers) values.push_back(layer.value);
  Block merged = values.back();
  std::vector<uint64_t> sorted = order.pending;
  std::sort(sorted.begin(), sorted.end(), [&](uint64_t a, uint64_t b) { return writes_.at(a).w < writes_.at(b).w; });
  for (uint64_t id : sorted) {
    const WriteBeat& write = writes_.at(id);
    if (write.w >= r) continue;
    for (int byte = 0; byte < kBlockBytes; byte++) {
      if ((write.strobe >> byte) & 1) merged[byte] = write.data[byte];
    }
  }
  if (merged != values.back()) values.push_back(merged);
  if (values.size() > 4) values.erase(values.begin(), values.end() - 4);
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
