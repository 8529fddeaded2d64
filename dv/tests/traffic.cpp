#include "traffic.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "Vsbm_top.h"

namespace sbm {

// DRAWS

Block Draw::block() {
  Block block;
  for (int word = 0; word < kBlockBytes / 8; word++) {
    uint64_t value = rng_();
    for (int byte = 0; byte < 8; byte++) block[word * 8 + byte] = uint8_t(value >> (8 * byte));
  }
  return block;
}

uint32_t Draw::strobe() {
  switch (below(4)) {
    case 0:
      return uint32_t(rng_());
    case 1: {
      unsigned first = unsigned(below(32));
      unsigned count = 1 + unsigned(below(32 - first));
      return uint32_t(((uint64_t(1) << count) - 1) << first);
    }
    case 2:
      return 0xffu << (8 * below(4));
    default:
      return below(16) == 0 ? 0 : 0x0000ffffu << (16 * below(2));
  }
}

uint64_t port_seed(uint64_t seed, int port) { return 16 * seed + uint64_t(port); }

uint64_t command_delay(const Timing& timing) {
  unsigned latency = std::min(timing.wl, timing.rl);
  return latency >= 8 ? 2 : latency >= 4 ? 3 : 4;
}

uint64_t mitigation_latency_bound(const Timing& timing, unsigned rfm, bool ecc) {
  uint64_t hold = 4 * (kHoldDefault + 1) + 1;
  uint64_t to_precharge = std::max<uint64_t>({hold, uint64_t(timing.wl) + 2 + timing.wr,
                                              uint64_t(timing.ras) - std::min(timing.ras, timing.rcd), timing.rtp});
  uint64_t service = timing.rcd + to_precharge + timing.rp;
  uint64_t mitigation = std::max<uint64_t>(service, timing.rc) + rfm;
  uint64_t slot = 4 + (timing.faw + 3) / 4;
  uint64_t request = service + mitigation + slot;
  uint64_t batch = 32 * request + timing.rtw + timing.wl + 2 + timing.wtr_l;
  uint64_t refresh = service + timing.rfc_pb + timing.rp + mitigation + slot;
  uint64_t reads = ecc ? 144 : 136;
  uint64_t batches = ecc ? 19 : 11;
  uint64_t fixed = reads * request + batches * batch + 16 * (mitigation + slot);

  // Refreshes of the bank that fit in the wait, which the refreshes themselves lengthen
  uint64_t refreshes = 0;
  uint64_t wait = fixed;
  for (;;) {
    wait = fixed + refreshes * refresh;
    uint64_t fit = (wait + timing.refi - 1) / timing.refi + 2;
    if (fit <= refreshes) break;
    refreshes = fit;
  }
  return 40 + 4 + (wait + 3) / 4 + (ecc ? 49 : 48);
}

Access read_access(uint8_t id, uint32_t addr, uint8_t len, uint8_t burst, uint8_t size) {
  Access access;
  access.address.id = id;
  access.address.addr = addr;
  access.address.len = len;
  access.address.burst = burst;
  access.address.size = size;
  return access;
}

Access write_access(Draw& draw, uint8_t id, uint32_t addr, uint8_t len, uint32_t strobe, uint8_t burst,
                    uint8_t size) {
  Access access = read_access(id, addr, len, burst, size);
  access.write = true;
  for (unsigned beat = 0; beat <= len; beat++) {
    access.data.push_back(draw.block());
    access.strobe.push_back(strobe);
  }
  return access;
}

// PAGES UNDER THE DEFAULT MAP

namespace {

uint32_t place(uint32_t block, int select, uint32_t value) {
  return (block & ~(1u << select)) | (value & 1u) << select;
}

}  // namespace

uint32_t column_address(uint32_t any_address, int col, const AddressMap& map) {
  uint32_t block = any_address >> 5;
  for (int bit = 0; bit < 5; bit++) block = place(block, map.select[5 + bit], uint32_t(col) >> bit);
  return block << 5;
}

std::vector<uint32_t> page_blocks(uint32_t any_address) {
  std::vector<uint32_t> blocks;
  for (int col = 0; col < kNumCols; col++) blocks.push_back(column_address(any_address, col));
  return blocks;
}

uint32_t page_address(int pc, int bank, int row, int col) {
  AddressMap map = AddressMap::defaults();
  uint32_t fold = 0;
  for (int bit = 0; bit < 4 && map.hash_enable; bit++) {
    fold |= uint32_t(__builtin_parity(uint32_t(row) & map.hash[bit])) << bit;
  }
  uint32_t selected = uint32_t(bank) ^ fold;
  uint32_t block = place(0, map.select[0], uint32_t(pc));
  block = place(block, map.select[1], selected >> 2);
  block = place(block, map.select[2], selected >> 3);
  block = place(block, map.select[3], selected);
  block = place(block, map.select[4], selected >> 1);
  for (int bit = 0; bit < 15; bit++) block = place(block, map.select[10 + bit], uint32_t(row) >> bit);
  return column_address(block << 5, col);
}

// TARGET WORKLOADS

Source streaming_reads(uint64_t seed, int port) {
  auto draw = std::make_shared<Draw>(port_seed(seed, port));
  uint32_t base = uint32_t(draw->below(kBytes >> 12)) << 12;
  auto burst = std::make_shared<uint64_t>(0);
  return [=](Access& access) {
    uint64_t n = (*burst)++;
    access = read_access(uint8_t(n % 4), uint32_t((base + n * 256) % kBytes), 7);
    return true;
  };
}

Source uniform_reads(uint64_t seed, int port) {
  auto draw = std::make_shared<Draw>(port_seed(seed, port));
  return [=](Access& access) {
    uint32_t addr = block_address(draw->below(uint64_t(1) << 25));
    access = read_access(uint8_t(draw->below(kIdCount)), addr);
    return true;
  };
}

// Draw order per access: column (run accesses only), kind, ID, then data for a write. After each run
// access one draw decides the random follower, whose block is drawn before its kind.
Source locality_mix(uint64_t seed, int port, const AddressMap& map) {
  struct State {
    explicit State(uint64_t s) : draw(s) {}
    Draw draw;
    uint32_t run_base = 0;
    unsigned run_left = 0;
    bool follower = false;
  };
  auto state = std::make_shared<State>(port_seed(seed, port));
  return [=](Access& access) {
    State& s = *state;
    auto finish = [&](uint32_t addr) {
      bool read = s.draw.below(4) != 0;
      uint8_t id = uint8_t(s.draw.below(kIdCount));
      access = read ? read_access(id, addr) : write_access(s.draw, id, addr);
    };
    if (s.follower) {
      s.follower = false;
      uint32_t run = map.location(s.run_base);
      uint32_t addr = 0;
      do {
        addr = block_address(s.draw.below(uint64_t(1) << 25));
      } while (location_pc(map.location(addr)) == location_pc(run) &&
               location_bank(map.location(addr)) == location_bank(run));
      finish(addr);
      return true;
    }
    if (s.run_left == 0) {
      s.run_base = block_address(s.draw.below(uint64_t(1) << 25));
      s.run_left = 4 + unsigned(s.draw.below(13));
    }
    uint32_t addr = column_address(s.run_base, int(s.draw.below(32)), map);
    s.run_left--;
    finish(addr);
    s.follower = s.draw.one_in(4);
    return true;
  };
}

// FUNCTIONAL MIX

Source mix(uint64_t seed, int port, const MixShape& shape) {
  auto draw = std::make_shared<Draw>(seed * 0x2545f4914f6cdd1dull + uint64_t(port) * 977 + 13);
  auto left = std::make_shared<uint64_t>(shape.count);
  return [=](Access& access) {
    if (shape.count && *left == 0) return false;
    if (shape.count) (*left)--;
    Draw& d = *draw;
    auto chance = [&](double p) { return p > 0 && double(d.below(1u << 20)) < p * double(1u << 20); };

    bool write = chance(shape.write);
    uint8_t id = uint8_t(d.below(shape.ids));
    uint32_t addr = shape.pool.empty() ? block_address(d.below(uint64_t(1) << 25))
                                       : shape.pool[d.below(shape.pool.size())];
    uint8_t len = uint8_t(d.below(shape.max_len + 1));
    uint8_t size = 5;
    uint8_t burst = kBurstIncr;

    if (chance(shape.narrow)) {
      size = uint8_t(d.below(5));
      addr += uint32_t(d.below(32)) & ~((1u << size) - 1);
    }
    if (chance(shape.wrap_fixed)) {
      if (d.below(2)) {
        burst = kBurstWrap;
        const uint8_t lengths[4] = {1, 3, 7, 15};
        len = lengths[d.below(4)];
      } else {
        burst = kBurstFixed;
      }
    }
    // INCR bursts stay inside their 4 KB page
    if (burst == kBurstIncr) {
      uint32_t bytes = 1u << size;
      uint32_t room = (0x1000 - (addr & 0xfff)) / bytes;
      if (room == 0) room = 1;
      if (len + 1u > room) len = uint8_t(room - 1);
    }

    if (chance(shape.errors)) {
      switch (d.below(4)) {
        case 0:
          addr |= d.below(2) ? 0x40000000u : 0x80000000u;
          break;
        case 1:
          size = uint8_t(6 + d.below(2));
          break;
        case 2:
          burst = kBurstWrap;
          len = uint8_t(d.below(2) ? 2 : 4);
          break;
        default:
          burst = 3;
          break;
      }
    }

    if (!write) {
      access = read_access(id, addr, len, burst, size);
      return true;
    }
    access = write_access(d, id, addr, len, 0xffffffffu, burst, size);
    bool partial = chance(shape.partial);
    for (unsigned beat = 0; beat <= len; beat++) {
      uint32_t strobe = 0xffffffffu;
      if (size < 5) {
        // Lanes of a narrow beat, as an AXI master drives them
        uint32_t bytes = 1u << size;
        uint32_t beat_addr = beat_address(access.address, beat);
        uint32_t lane = beat_addr & 31 & ~(bytes - 1);
        uint32_t first = beat_addr & 31;
        strobe = 0;
        for (uint32_t byte = first; byte < lane + bytes; byte++) strobe |= 1u << byte;
      }
      if (partial) strobe &= d.strobe();
      access.strobe[beat] = strobe;
    }
    return true;
  };
}

// TRAFFIC DRIVER

void Traffic::set_source(int port, Source source) {
  Port& p = ports_[port];
  p.source = std::move(source);
  p.ended = false;
  p.holding = false;
}

void Traffic::clear_sources() {
  for (auto& port : ports_) {
    port.source = nullptr;
    port.ended = false;
    port.holding = false;
    port.resume = 0;
  }
}

void Traffic::set_limits(unsigned read_beats, unsigned write_beats) {
  read_limit_ = read_beats;
  write_limit_ = write_beats;
}

void Traffic::set_error_share(double share, uint64_t seed) {
  error_share_ = share;
  error_draw_ = std::make_unique<Draw>(seed);
}

// The beat count is kept, so a write keeps its data. A WRAP length error is only drawn where the
// length is already illegal for WRAP.
void Traffic::make_error(Access& access) {
  Draw& d = *error_draw_;
  AxiAddress& address = access.address;
  switch (d.below(4)) {
    case 0:
      address.addr |= d.below(2) ? 0x40000000u : 0x80000000u;
      break;
    case 1:
      address.size = uint8_t(6 + d.below(2));
      break;
    case 2: {
      bool legal = address.len == 1 || address.len == 3 || address.len == 7 || address.len == 15;
      address.burst = legal ? uint8_t(3) : uint8_t(kBurstWrap);
      break;
    }
    default:
      address.burst = 3;
      break;
  }
}

void Traffic::stop() {
  for (auto& port : ports_) {
    port.ended = true;
    port.holding = false;
  }
}

void Traffic::tick(Harness& h) {
  for (int p = 0; p < kNumPorts; p++) {
    Port& port = ports_[p];
    for (int slot = 0; slot < 4; slot++) {
      if (h.cycle() < port.resume) break;
      if (!port.holding) {
        if (port.ended || !port.source) break;
        if (!port.source(port.held)) {
          port.ended = true;
          break;
        }
        if (error_draw_ && double(error_draw_->below(1u << 20)) < error_share_ * double(1u << 20)) {
          make_error(port.held);
        }
        port.holding = true;
      }
      unsigned beats = unsigned(port.held.address.len) + 1;
      if (port.held.write) {
        if (port.write_beats && port.write_beats + beats > write_limit_) break;
        AxiWriteBurst burst;
        burst.address = port.held.address;
        burst.data = port.held.data;
        burst.strobe = port.held.strobe;
        h.axi(p).write(std::move(burst));
        port.write_beats += beats;
      } else {
        if (port.read_beats && port.read_beats + beats > read_limit_) break;
        AxiReadBurst burst;
        burst.address = port.held.address;
        h.axi(p).read(burst);
        port.read_beats += beats;
      }
      port.holding = false;
      port.resume = h.cycle() + port.held.gap;
    }
  }
}

bool Traffic::exhausted() const {
  for (const auto& port : ports_) {
    if (port.source && (!port.ended || port.holding)) return false;
  }
  return true;
}

void Traffic::on_reset(uint64_t) {
  for (auto& port : ports_) {
    port.read_beats = 0;
    port.write_beats = 0;
  }
}

void Traffic::on_r(uint64_t, int port, uint8_t, const Block&, uint8_t, bool, const AxiReadBurst*, int) {
  if (ports_[port].read_beats) ports_[port].read_beats--;
  read_beats_done_++;
}

void Traffic::on_b(uint64_t, int port, uint8_t, uint8_t, const AxiWriteBurst* burst) {
  if (!burst) return;
  unsigned beats = unsigned(burst->address.len) + 1;
  ports_[port].write_beats -= std::min(ports_[port].write_beats, beats);
  write_beats_done_ += beats;
}

// LATENCY

void LatencyMonitor::on_ar(uint64_t cycle, int, const AxiReadBurst& burst) { pending_[burst.serial] = cycle; }

void LatencyMonitor::on_r(uint64_t cycle, int port, uint8_t id, const Block&, uint8_t, bool last,
                          const AxiReadBurst* burst, int beat) {
  if (!burst) return;
  auto found = pending_.find(burst->serial);
  if (found == pending_.end()) return;
  uint64_t latency = cycle - found->second;
  beats_++;
  last_ = latency;
  window_sum_ += latency;
  window_beats_++;
  worst_ = std::max(worst_, latency);
  if (enabled_ && allowed_ && bound_ && latency > bound_ && harness_) {
    harness_->error("port %d: read ID %u beat %d at 0x%08x took %llu cycles from AR (cycle %llu), bound %llu",
                    port, id, beat, burst->address.addr, (unsigned long long)latency,
                    (unsigned long long)found->second, (unsigned long long)bound_);
  }
  if (last) pending_.erase(found);
}

// DFI

void DfiMonitor::on_reset(uint64_t) {
  for (auto& pc : open_row_) std::fill(pc, pc + kNumBanks, -1);
  write_phases_previous_ = 0;
}

void DfiMonitor::sample(Harness& h) {
  // Write enables are this cycle's outputs, read valids the PHY inputs of the cycle before, so the
  // two are paired one cycle late.
  uint8_t write_phases = uint8_t(h.top().dfi_wrdata_en);
  uint8_t read_phases = uint8_t(h.top().dfi_rddata_valid);
  busy_ += unsigned(__builtin_popcount(read_phases | write_phases_previous_));
  write_phases_previous_ = write_phases;
}

void DfiMonitor::on_dram_cmd(const DramCommand& command) {
  if (command.pc < 0) return;
  int* rows = open_row_[command.pc];
  switch (command.op) {
    case DramOp::kAct:
      activates_++;
      rows[command.bank] = command.row;
      break;
    case DramOp::kPre:
      rows[command.bank] = -1;
      break;
    case DramOp::kPrea:
    case DramOp::kRefAb:
      std::fill(rows, rows + kNumBanks, -1);
      break;
    case DramOp::kRd:
    case DramOp::kWr:
      columns_++;
      if (on_column) on_column(command, rows[command.bank]);
      if (command.ap) {
        auto_precharges_++;
        rows[command.bank] = -1;
      }
      break;
    default:
      break;
  }
}

// IDLE COLUMN SLOTS

const char* IdleAccount::cause_name(int cause) {
  static const char* const names[kCauses] = {"no read queued",          "write or turnaround",
                                             "refresh",                 "bank not open",
                                             "bank in tRCD",            "tCCD_L, one bank group",
                                             "two reads from one port", "ready, not issued"};
  return names[cause];
}

void IdleAccount::restart() {
  for (int pc = 0; pc < kNumPc; pc++) {
    std::fill(idle_[pc], idle_[pc] + kCauses, 0);
    columns_[pc] = 0;
  }
  cycles_ = unmatched_ = reopened_ = reopened_pair_ = reopened_across_ = 0;
  pre_refresh_ = pre_other_ = pre_held_ = pre_gap_sum_ = 0;
  std::fill(waiting_, waiting_ + 3, 0);
}

void IdleAccount::on_reset(uint64_t) {
  for (int pc = 0; pc < kNumPc; pc++) {
    pending_[pc].clear();
    std::fill(banks_[pc], banks_[pc] + kNumBanks, BankState());
    slots_[pc][0] = slots_[pc][1] = Column();
    previous_[pc][0] = previous_[pc][1] = Column();
    last_write_ck_[pc] = 0;
  }
  std::fill(split_free_, split_free_ + kNumPorts, 0);
  issued_ = 0;
}

// The splitter takes up to two beats of a read burst per cycle, one per pseudo-channel, in beat
// order, and the next burst in the cycle after the last beat of the one before
void IdleAccount::on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) {
  uint64_t split = std::max(cycle, split_free_[port]);
  uint64_t last[kNumPc] = {};
  bool used[kNumPc] = {};
  std::vector<std::pair<uint32_t, uint64_t>> beats;
  for (unsigned beat = 0; beat <= burst.address.len; beat++) {
    uint32_t location = map_.location(beat_address(burst.address, beat));
    int pc = location_pc(location);
    if (used[pc]) split = std::max(split, last[pc] + 1);
    last[pc] = split;
    used[pc] = true;
    beats.push_back({location, split});
  }
  split_free_[port] = split + 1;
  if (expected_response(burst.address) != kRespOkay) return;
  for (unsigned beat = 0; beat <= burst.address.len; beat++) {
    uint32_t location = beats[beat].first;
    pending_[location_pc(location)][location].push_back(
        Beat{beats[beat].second + queue_delay_, port, beat_address(burst.address, beat)});
  }
}

void IdleAccount::advance(uint64_t cycle) {
  if (cycle == slot_cycle_) return;
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int slot = 0; slot < 2; slot++) {
      previous_[pc][slot] = cycle == slot_cycle_ + 1 ? slots_[pc][slot] : Column();
      slots_[pc][slot] = Column();
    }
  }
  slot_cycle_ = cycle;
}

void IdleAccount::close_row(BankState& bank) {
  if (bank.row >= 0) {
    bank.closed_port = bank.last_port;
    bank.closed_addr = bank.last_addr;
  }
  bank.row = -1;
  bank.reopening = false;
}

void IdleAccount::settle_precharge(BankState& bank, bool refresh) {
  if (!bank.precharge_open) return;
  bank.precharge_open = false;
  if (!enabled_) return;
  if (refresh) {
    pre_refresh_++;
    return;
  }
  pre_other_++;
  pre_gap_sum_ += bank.precharge_gap;
  if (hold_ && bank.precharge_gap >= hold_) pre_held_++;
}

void IdleAccount::on_dram_cmd(const DramCommand& command) {
  if (command.pc < 0) return;
  advance(command.cycle);
  const Timing& timing = harness_->timing();
  BankState* banks = banks_[command.pc];
  int64_t ck = int64_t(command.ck);
  switch (command.op) {
    case DramOp::kAct: {
      BankState& bank = banks[command.bank];
      settle_precharge(bank, false);
      bank.reopening = bank.last_row == command.row;
      if (enabled_ && bank.reopening) reopened_++;
      bank.row = command.row;
      bank.last_row = command.row;
      bank.activate = ck;
      break;
    }
    case DramOp::kPre: {
      BankState& bank = banks[command.bank];
      settle_precharge(bank, false);
      close_row(bank);
      bank.precharge_open = true;
      bank.precharge_gap = command.cycle - bank.last_column;
      break;
    }
    case DramOp::kPrea:
      for (int bank = 0; bank < kNumBanks; bank++) close_row(banks[bank]);
      break;
    case DramOp::kRefPb:
      settle_precharge(banks[command.bank], true);
      close_row(banks[command.bank]);
      banks[command.bank].refresh_end = ck + timing.rfc_pb;
      break;
    case DramOp::kRefAb:
      for (int bank = 0; bank < kNumBanks; bank++) {
        settle_precharge(banks[bank], true);
        close_row(banks[bank]);
        banks[bank].refresh_end = ck + timing.rfc_ab;
      }
      break;
    case DramOp::kRd:
    case DramOp::kWr: {
      BankState& bank = banks[command.bank];
      Column& column = slots_[command.pc][((command.phase - command.pc) / 2) & 1];
      column.valid = true;
      column.write = command.op == DramOp::kWr;
      column.group = bank_group(command.bank);
      bank.last_column = command.cycle;
      if (column.write) {
        last_write_ck_[command.pc] = ck;
      } else {
        last_read_cycle_ = command.cycle;
        uint32_t location = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 |
                            uint32_t(command.row) << 5 | uint32_t(command.col);
        auto found = pending_[command.pc].find(location);
        if (found == pending_[command.pc].end()) {
          if (enabled_) unmatched_++;
        } else {
          const Beat& beat = found->second.front();
          column.port = beat.port;
          if (bank.reopening && enabled_) {
            bool pair = beat.port == bank.closed_port && (beat.addr >> 9) == (bank.closed_addr >> 9);
            (pair ? reopened_pair_ : reopened_across_)++;
          }
          bank.reopening = false;
          bank.last_port = beat.port;
          bank.last_addr = beat.addr;
          issued_++;
          found->second.pop_front();
          if (found->second.empty()) pending_[command.pc].erase(found);
        }
      }
      if (command.ap) close_row(bank);
      break;
    }
    default:
      break;
  }
}

// Reads that wait for the bank rank ready, then tRCD, then closed, then refresh. A ready read is
// kept out of a slot by the other slot of its cycle or by slot 1 of the cycle before (2 CK away).
int IdleAccount::classify(int pc, int slot, uint64_t cycle) const {
  const Timing& timing = harness_->timing();
  int64_t ck = int64_t(4 * cycle) + 2 * slot + pc;
  if (pending_[pc].empty()) return kNoRead;
  if (last_write_ck_[pc] && last_write_ck_[pc] + int64_t(timing.wl + 2 + timing.wtr_l) >= ck) return kWrite;

  const Column& other = slots_[pc][1 - slot];
  const Column& before = previous_[pc][1];
  enum { kNone, kRefreshing, kClosed, kOpening, kReady };
  int best = kNone;
  int ready = kCauses;
  for (const auto& entry : pending_[pc]) {
    int bank = location_bank(entry.first);
    int row = location_row(entry.first);
    const BankState& state = banks_[pc][bank];
    int group = bank_group(bank);
    for (const Beat& beat : entry.second) {
      if (beat.visible > cycle) continue;
      int level = kClosed;
      if (state.refresh_end > ck) {
        level = kRefreshing;
      } else if (state.row == row) {
        level = state.activate + int64_t(timing.rcd) <= ck ? kReady : kOpening;
      }
      best = std::max(best, level);
      if (level != kReady) continue;
      bool group_busy = (other.valid && other.group == group) || (slot == 0 && before.valid && before.group == group);
      if (group_busy) {
        ready = std::min(ready, int(kGroup));
      } else if (other.valid && !other.write && other.port == beat.port) {
        ready = std::min(ready, int(kSamePort));
      } else {
        return kOther;
      }
    }
  }
  switch (best) {
    case kNone:
      return kNoRead;
    case kRefreshing:
      return kRefresh;
    case kClosed:
      return kNotOpen;
    case kOpening:
      return kRcd;
    default:
      return ready == kGroup ? kGroup : kSamePort;
  }
}

void IdleAccount::on_r(uint64_t, int, uint8_t, const Block&, uint8_t resp, bool, const AxiReadBurst* burst, int) {
  if (burst && resp == kRespOkay && issued_ > 0) issued_--;
}

void IdleAccount::close_cycle(uint64_t cycle) {
  advance(cycle);
  if (!enabled_) return;
  cycles_++;
  for (int pc = 0; pc < kNumPc; pc++) {
    for (const auto& entry : pending_[pc]) {
      for (const Beat& beat : entry.second) waiting_[beat.visible <= cycle ? 1 : 0]++;
    }
  }
  waiting_[2] += uint64_t(std::max<int64_t>(issued_, 0));
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int slot = 0; slot < 2; slot++) {
      if (slots_[pc][slot].valid) {
        columns_[pc]++;
      } else {
        idle_[pc][classify(pc, slot, cycle)]++;
      }
    }
  }
}

// BYPASS COUNT

void BypassChecker::attach(Harness& h, DfiMonitor& dfi) {
  harness_ = &h;
  dfi.on_column = [this](const DramCommand& command, int row) { column(command, row); };
}

void BypassChecker::on_reset(uint64_t cycle) {
  outstanding_.clear();
  victims_.clear();
  limits_.assign(1, {cycle, 8});
}

void BypassChecker::on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) {
  if (!write || slverr || (addr & 0xffc) != reg::kPolicy) return;
  unsigned limit = reg::policy_bypass_limit(data);
  unsigned old = limits_.back().second;
  limits_.push_back({cycle + 1, limit});
  for (auto& victim : victims_) {
    if (limit < old && victim.second.count >= limit) victim.second.above = true;
    if (limit > old) victim.second.raised = victim.second.count;
  }
}

void BypassChecker::on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) {
  if (expected_response(burst.address) != kRespOkay) return;
  for (unsigned beat = 0; beat <= burst.address.len; beat++) {
    uint32_t location = map_.location(beat_address(burst.address, beat));
    Beat entry{cycle, port, burst.serial, 0};
    outstanding_[location].push_back(entry);
    if (port == watched_) victims_.push_back({location, entry});
  }
}

unsigned BypassChecker::limit_at(uint64_t cycle) const {
  unsigned limit = limits_.front().second;
  for (const auto& change : limits_) {
    if (change.first <= cycle) limit = change.second;
  }
  return limit;
}

unsigned BypassChecker::most_waiting() const {
  unsigned most = 0;
  for (const auto& victim : victims_) most = std::max(most, victim.second.count);
  return most;
}

void BypassChecker::column(const DramCommand& command, int row) {
  if (command.op != DramOp::kRd || row < 0) return;
  uint32_t location = uint32_t(command.pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(row) << 5 |
                      uint32_t(command.col);
  auto found = outstanding_.find(location);
  if (found == outstanding_.end() || found->second.empty()) return;
  Beat beat = found->second.front();
  found->second.pop_front();
  if (found->second.empty()) outstanding_.erase(found);

  uint64_t delay = command_delay(harness_ ? harness_->timing() : Timing::defaults());
  unsigned allowed = limit_at(command.cycle >= delay ? command.cycle - delay : 0);

  for (auto it = victims_.begin(); it != victims_.end();) {
    uint32_t victim = it->first;
    Beat& waiting = it->second;
    bool same_bank = (victim >> 20) == (location >> 20);
    if (beat.port == watched_ && beat.serial == waiting.serial && victim == location) {
      checked_++;
      worst_ = std::max(worst_, waiting.count);
      if (waiting.above) held_above_++;
      if (waiting.count > waiting.raised && waiting.raised) gained_after_raise_++;
      it = victims_.erase(it);
      continue;
    }
    if (same_bank && location_row(victim) != row && beat.ar >= waiting.ar + 8) {
      if (waiting.count >= allowed && harness_) {
        harness_->error("read of port %d at pc %d bank %d row %d (AR cycle %llu) passed again at cycle %llu by a "
                        "younger hit to row %d after %u bypasses, limit %u",
                        watched_, location_pc(victim), location_bank(victim), location_row(victim),
                        (unsigned long long)waiting.ar, (unsigned long long)command.cycle, row, waiting.count,
                        allowed);
      }
      waiting.count++;
    }
    ++it;
  }
}

// CHECKED TEST

void CheckedTest::start(Harness& h) {
  harness_ = &h;
  ref_.set_reporter([&h](const std::string& text) { h.error("%s", text.c_str()); });
  h.add_listener(&ref_);
  h.add_listener(&traffic_);
  h.add_listener(&latency_);
  h.add_listener(&dfi_);
  h.add_listener(this);
  dfi_.on_reset(h.cycle());
  latency_.attach(h);
  latency_.set_enabled(false);
  if (read_delay_ >= 0) h.dram().set_read_delay(read_delay_);
  uint64_t bound = mitigation_bound_ ? mitigation_latency_bound(timing_, h.row_hammer_wanted().rfm, false) : kLatencyBound;
  latency_.set_bound(bound + uint64_t(h.dram().read_delay() + 3) / 4);

  // The test name goes into the seed, so the variants of one seed see different disturbances
  uint64_t name_hash = 0xcbf29ce484222325ull;
  for (char c : h.test_name()) name_hash = (name_hash ^ uint8_t(c)) * 0x100000001b3ull;

  // Back-pressure, register writes and resets break the assumptions of the latency bound, and each
  // reset costs a new initialization, so the budget doubles.
  if (disturbances_) {
    disturb_draw_ = std::make_unique<Draw>(h.seed() * 0x9e3779b97f4a7c15ull + name_hash);
    latency_.set_allowed(false);
    h.set_budget(2 * budget());
    next_knobs_ = h.cycle();
    next_register_ = h.cycle() + 500 + disturb_draw_->below(1000);
    next_reset_ = h.cycle() + 4000 + disturb_draw_->below(16000);
    resets_left_ = 1 + unsigned(disturb_draw_->below(3));
  }
  if (disturbances_ & kErrors) traffic_.set_error_share(0.05, h.seed() * 0x2545f4914f6cdd1dull + name_hash + 7);

  run(h);
  if (drain_at_end_) settle(h, 200000, "end of test");
}

void CheckedTest::settle(Harness& h, uint64_t max_cycles, const char* what) {
  if (drain(h, max_cycles)) return;
  h.error("%s: ports did not drain in %llu cycles", what, (unsigned long long)max_cycles);
  ref_.check_drained();
  throw TestAbort{"hang"};
}

void CheckedTest::finish(Harness& h) {
  if (drain_at_end_) ref_.check_drained();
  h.note("%s", ref_.summary().c_str());
  for (const auto& text : ref_.first_failures()) h.note("first reference model failures: %s", text.c_str());
  h.note("read latency: %llu beats, worst %llu cycles", (unsigned long long)latency_.beats(),
         (unsigned long long)latency_.worst());
  if (disturbances_) {
    h.note("disturbances: %u resets, %u back-pressure changes, %u register events (%u rejected writes, %u "
           "self-refresh requests)",
           disturbed_.resets, disturbed_.knobs, disturbed_.writes, disturbed_.rejected, disturbed_.self_refresh);
  }
}

void CheckedTest::cycles(Harness& h, uint64_t count) {
  for (uint64_t i = 0; i < count; i++) {
    if (disturbances_) disturb(h);
    traffic_.tick(h);
    dfi_.sample(h);
    h.step();
    stepped(h);
  }
}

bool CheckedTest::drain(Harness& h, uint64_t max_cycles) {
  uint64_t end = h.cycle() + max_cycles;
  while (h.cycle() < end) {
    if (traffic_.exhausted() && h.all_masters_idle()) return true;
    cycles(h, 1);
  }
  return false;
}

// DISTURBANCES

void CheckedTest::disturb(Harness& h) {
  if (sr_release_ && h.cycle() >= sr_release_) {
    ctrl_ &= ~reg::kCtrlSrReq;
    sr_release_ = 0;
    h.note("disturbance: write 0x%08x to 0x%03x", ctrl_, reg::kCtrl);
    h.apb_write_ok(reg::kCtrl, ctrl_);
  }
  if ((disturbances_ & kBackpressure) && h.cycle() >= next_knobs_) {
    random_knobs(h);
    disturbed_.knobs++;
    next_knobs_ = h.cycle() + 300 + disturb_draw_->below(3000);
  }
  if ((disturbances_ & kRegisterWrites) && h.cycle() >= next_register_) {
    random_register(h);
    disturbed_.writes++;
    next_register_ = h.cycle() + 100 + disturb_draw_->below(1400);
  }
  if ((disturbances_ & kResets) && resets_left_ && h.cycle() >= next_reset_) {
    random_reset(h);
    resets_left_--;
    next_reset_ = h.cycle() + 5000 + disturb_draw_->below(15000);
  }
}

// Each port gets full speed, random gaps, or responses held off most of the time. No probability
// is zero, so every stretch drains.
void CheckedTest::random_knobs(Harness& h) {
  Draw& d = *disturb_draw_;
  auto probability = [&d](double low) { return low + (1.0 - low) * double(d.below(1000)) / 1000.0; };
  for (int p = 0; p < kNumPorts; p++) {
    AxiKnobs& knobs = h.axi(p).knobs();
    knobs = AxiKnobs();
    switch (d.below(4)) {
      case 0:
        break;
      case 1:
        knobs.aw_valid = probability(0.1);
        knobs.w_valid = probability(0.1);
        knobs.ar_valid = probability(0.1);
        knobs.bready = probability(0.1);
        knobs.rready = probability(0.1);
        break;
      case 2:
        knobs.bready = 0.01 + 0.05 * double(d.below(100)) / 100.0;
        knobs.rready = 0.01 + 0.05 * double(d.below(100)) / 100.0;
        break;
      default:
        knobs.aw_valid = probability(0.3);
        knobs.ar_valid = probability(0.3);
        knobs.w_valid = probability(0.05);
        knobs.w_before_aw = d.below(2) != 0;
        break;
    }
  }
}

// Only registers the specification lets software write under traffic. REFRESH is left alone,
// because its effect outside self-refresh is not specified.
void CheckedTest::random_register(Harness& h) {
  Draw& d = *disturb_draw_;
  uint32_t addr = 0;
  uint32_t data = 0;
  switch (d.below(10)) {
    case 0:
      addr = reg::kPolicy;
      data = reg::policy(uint32_t(d.below(3)), uint32_t(1 + d.below(15)));
      break;
    case 1: {
      uint32_t high = uint32_t(1 + d.below(64));
      addr = reg::kWatermark;
      data = reg::watermark(uint32_t(d.below(high)), high);
      break;
    }
    case 2:
      addr = reg::kBatch;
      data = reg::batch(uint32_t(1 + d.below(64)), uint32_t(1 + d.below(64)));
      break;
    case 3:
      addr = reg::kPortWeight;
      for (int p = 0; p < kNumPorts; p++) data |= uint32_t(1 + d.below(15)) << (4 * p);
      break;
    case 4:
      addr = reg::kPortQos;
      data = uint32_t(d.below(16));
      break;
    case 5: {
      uint32_t idle = uint32_t(d.below(4) == 0 ? d.below(16) : d.below(1024));
      addr = reg::kPower;
      data = reg::power(d.below(4) != 0, idle);
      break;
    }
    case 6:
      ctrl_ = (ctrl_ & ~reg::kCtrlCntFreeze) | (d.below(2) ? reg::kCtrlCntFreeze : 0);
      addr = reg::kCtrl;
      data = ctrl_ | (d.below(2) ? reg::kCtrlCntClear : 0);
      break;
    case 7:
      if (sr_release_) return;
      ctrl_ |= reg::kCtrlSrReq;
      disturbed_.self_refresh++;
      sr_release_ = h.cycle() + 20 + d.below(4000);
      addr = reg::kCtrl;
      data = ctrl_;
      break;
    case 8: {
      unsigned mask = unsigned(d.below(16));
      h.note("disturbance: port_urgent 0x%x", mask);
      h.set_port_urgent(mask);
      return;
    }
    default:
      rejected_write(h);
      return;
  }
  h.note("disturbance: write 0x%08x to 0x%03x", data, addr);
  h.apb_write_ok(addr, data);
}

// A write that breaks its register's rule, or hits a locked or unmapped address, must give PSLVERR
void CheckedTest::rejected_write(Harness& h) {
  Draw& d = *disturb_draw_;
  uint32_t addr = 0;
  uint32_t data = 0;
  switch (d.below(7)) {
    case 0:
      addr = reg::kPolicy;
      data = d.below(2) ? reg::policy(3, uint32_t(1 + d.below(15))) : reg::policy(uint32_t(d.below(3)), 0);
      break;
    case 1: {
      uint32_t high = uint32_t(d.below(64));
      addr = reg::kWatermark;
      data = d.below(2) ? reg::watermark(high + uint32_t(d.below(64 - high)), high)
                        : reg::watermark(uint32_t(d.below(64)), uint32_t(65 + d.below(63)));
      break;
    }
    case 2:
      addr = reg::kBatch;
      data = d.below(2) ? reg::batch(0, uint32_t(1 + d.below(64))) : reg::batch(uint32_t(1 + d.below(64)), uint32_t(65 + d.below(63)));
      break;
    case 3:
      addr = reg::kPortWeight;
      data = 0x1111u & ~(0xfu << (4 * d.below(kNumPorts)));
      break;
    case 4:
      addr = reg::kRefresh;
      data = reg::refresh(false, 0, 4);
      break;
    case 5:
      addr = 0x09c + 4 * uint32_t(d.below(9));
      data = uint32_t(d.below(1u << 31));
      break;
    default: {
      // Locked registers only refuse once initialization has started
      if (!(h.apb_read(reg::kStatus) & reg::kStatusInitStarted)) return;
      int index = int(d.below(Timing::kCount));
      addr = reg::kTiming + 4 * uint32_t(index);
      data = h.timing().at(index) + 1;
      break;
    }
  }
  h.note("disturbance: write 0x%08x to 0x%03x, expecting PSLVERR", data, addr);
  bool slverr = h.apb_write(addr, data);
  disturbed_.rejected++;
  expect(h, slverr, "APB write of 0x%08x to 0x%03x was accepted, expected PSLVERR", data, addr);
}

void CheckedTest::random_reset(Harness& h) {
  h.note("reset in mid-traffic");
  disturbed_.resets++;
  h.reset();
  init(h);
}

void CheckedTest::on_reset(uint64_t) {
  ctrl_ = 0;
  sr_release_ = 0;
}

// Power commands go into the log of a disturbed run, where SR_REQ comes and goes at random
void CheckedTest::on_dram_cmd(const DramCommand& command) {
  if (!disturbances_ || command.pc >= 0) return;
  if (command.op == DramOp::kSre || command.op == DramOp::kSrx) {
    harness_->note("%s on the DFI", dram_op_name(command.op));
  }
}

// A map given as +map_sel=W0,...,W6 (MAP_SEL words), +map_hash=H0,...,H3 (MAP_HASH) and
// +map_ctrl=V replaces the default one. The workloads stay as they are.
void CheckedTest::write_map(Harness& h) {
  const struct {
    const char* name;
    uint32_t base;
    uint32_t count;
  } fields[] = {{"map_sel", reg::kMapSel, 7}, {"map_hash", reg::kMapHash, 4}, {"map_ctrl", reg::kMapCtrl, 1}};
  for (const auto& field : fields) {
    std::string words = h.plusarg(field.name);
    for (uint32_t k = 0; k < field.count && !words.empty(); k++) {
      size_t used = 0;
      h.apb_write_ok(field.base + 4 * k, uint32_t(std::stoul(words, &used, 16)));
      words = used < words.size() ? words.substr(used + 1) : std::string();
    }
  }
}

void CheckedTest::knobs(Harness& h, const AxiKnobs& knobs) {
  for (int p = 0; p < kNumPorts; p++) h.axi(p).knobs() = knobs;
}

void CheckedTest::expect(Harness& h, bool condition, const char* format, ...) {
  if (condition) return;
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  h.error("%s", buffer);
}

}  // namespace sbm
