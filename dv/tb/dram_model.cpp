#include "dram_model.h"

#include "secded.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>

namespace sbm {

namespace {

const char* row_name(uint8_t code) {
  static const char* const names[] = {"NOP", "ACT", "PRE", "PREA", "REFPB", "REFAB", "MRS", "PDE",
                                      "PDX", "SRE", "SRX", "RFM"};
  return code <= kRowRfm ? names[code] : "ROW_RESERVED";
}

std::string format(const char* format_string, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* format_string, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format_string);
  vsnprintf(buffer, sizeof buffer, format_string, args);
  va_end(args);
  return buffer;
}

}  // namespace

DramModel::DramModel(uint64_t seed) : rng_(seed ^ 0x5eedd7a3ull) {
  timing_ = Timing::defaults();
  refresh_ = RefreshConfig::defaults();
  init_table_ = default_init_table();
  reset_state();
}

void DramModel::configure(const Timing& timing, const RefreshConfig& refresh, const InitTable& table) {
  timing_ = timing;
  refresh_ = refresh;
  init_table_ = table;
}

void DramModel::set_init_delay(unsigned min_cycles, unsigned max_cycles) {
  init_min_ = min_cycles;
  init_max_ = std::max(min_cycles, max_cycles);
}

void DramModel::set_read_delay(int ck) {
  read_delay_setting_ = ck;
  read_delay_ = ck < 0 ? int(rng_() % 9) : ck;
}

void DramModel::clear_counters() {
  for (auto& counters : counters_) counters = Counters();
}

uint64_t DramModel::key(int pc, int bank, int row, int col) const {
  return (uint64_t(pc) << 24) | (uint64_t(bank) << 20) | (uint64_t(row) << 5) | uint64_t(col);
}

Block DramModel::peek(int pc, int bank, int row, int col) const {
  auto found = store_.find(key(pc, bank, row, col));
  if (found == store_.end()) return Block{};
  return found->second;
}

void DramModel::poke(int pc, int bank, int row, int col, const Block& data) {
  store_[key(pc, bank, row, col)] = data;
}

uint32_t DramModel::peek_check(int pc, int bank, int row, int col) const {
  auto found = check_store_.find(key(pc, bank, row, col));
  return found == check_store_.end() ? 0 : found->second;
}

void DramModel::poke_check(int pc, int bank, int row, int col, uint32_t checks) {
  check_store_[key(pc, bank, row, col)] = checks;
}

void DramModel::flip(int pc, int bank, int row, int col, const Block& data_xor, uint32_t check_xor) {
  Block data = peek(pc, bank, row, col);
  for (int byte = 0; byte < kBlockBytes; byte++) data[size_t(byte)] ^= data_xor[size_t(byte)];
  poke(pc, bank, row, col, data);
  poke_check(pc, bank, row, col, peek_check(pc, bank, row, col) ^ check_xor);
}

void DramModel::expect_check_xor(int pc, uint32_t pattern) { check_xor_[pc].push_back(pattern); }

void DramModel::expect_poison(int pc, int bank, int row, int col, unsigned word_mask) {
  if (word_mask) {
    poison_[key(pc, bank, row, col)] = word_mask;
  } else {
    poison_.erase(key(pc, bank, row, col));
  }
}

bool DramModel::data_in_flight() const {
  for (const auto& channel : channel_) {
    if (!channel.writes.empty() || !channel.reads.empty()) return true;
  }
  return false;
}

void DramModel::reset_state() {
  for (auto& channel : channel_) {
    channel = Channel();
    for (auto& last : channel.last_activate_bank) last = kNever;
  }
  store_.clear();
  check_store_.clear();
  ecc_mode_ = false;
  for (auto& patterns : check_xor_) patterns.clear();
  poison_.clear();
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int bank = 0; bank < kNumBanks; bank++) {
      disturbance_[pc][bank].clear();
      counter_refresh_[pc][bank].assign(kNumRows / kRowsPerRefresh, kNever);
    }
  }
  cke_ = false;
  cke_seen_ = false;
  cke_rise_ = kNever;
  power_ = Power::kActive;
  power_entry_ = kNever;
  power_exit_ = kNever;
  last_exit_ = Power::kActive;
  init_start_seen_ = false;
  init_start_dropped_ = false;
  init_complete_first_ = 0;
  init_complete_ = false;
  init_complete_at_ = 0;
  init_entry_ = 0;
  init_anchor_ = 0;
  read_delay_ = read_delay_setting_ < 0 ? int(rng_() % 9) : read_delay_setting_;
}

// REPORTING

void DramModel::report(uint64_t cycle, int64_t ck, int pc, const char* command, const char* rule,
                       const std::string& text) {
  violations_++;
  rule_counts_[rule]++;
  std::string where = pc < 0 ? "channel" : format("PC%d", pc);
  std::string line = format("DRAM cycle %llu CK %lld %s %s: %s violated, %s",
                            (unsigned long long)cycle, (long long)ck, where.c_str(), command, rule,
                            text.c_str());
  if (reporter_) {
    reporter_(line);
  } else {
    fprintf(stderr, "%s\n", line.c_str());
  }
}

// Lazy bank state: a precharge or refresh ends at idle_at.
void DramModel::settle(Channel& channel, int64_t ck) {
  for (auto& bank : channel.banks) {
    if ((bank.state == State::kPrecharging || bank.state == State::kRefreshing) && ck >= bank.idle_at) {
      bank.state = State::kIdle;
    }
  }
}

void DramModel::close_bank(Channel& channel, int bank, int64_t point) {
  Bank& state = channel.banks[bank];
  state.state = State::kPrecharging;
  state.idle_at = point + timing_.rp;
}

// Checks that hold for every command: reset, init, power state and the channel-wide waits.
bool DramModel::check_any(uint64_t cycle, int64_t ck, int pc, const char* name) {
  if (!reset_n_) {
    report(cycle, ck, pc, name, "reset", "command while dfi_reset_n is low");
    return false;
  }
  if (!cke_seen_) {
    report(cycle, ck, pc, name, "init", "command before dfi_cke first rose");
    return false;
  }
  if (power_ != Power::kActive || !cke_) {
    report(cycle, ck, pc, name, "cke", "command while dfi_cke is low or in power-down/self-refresh");
    return false;
  }
  if (last_exit_ == Power::kPowerDown && ck - power_exit_ < int64_t(timing_.xp)) {
    report(cycle, ck, pc, name, "tXP",
           format("PDX at CK %lld, %lld < %u", (long long)power_exit_, (long long)(ck - power_exit_),
                  timing_.xp));
  }
  int64_t xs_from = last_exit_ == Power::kSelfRefresh ? power_exit_ : cke_rise_;
  if (ck - xs_from < int64_t(timing_.xs)) {
    report(cycle, ck, pc, name, "tXS",
           format("SRX or init CKE rise at CK %lld, %lld < %u", (long long)xs_from,
                  (long long)(ck - xs_from), timing_.xs));
  }
  if (pc >= 0 && ck < channel_[pc].busy_until) {
    report(cycle, ck, pc, name, channel_[pc].busy_rule,
           format("pseudo-channel busy until CK %lld", (long long)channel_[pc].busy_until));
  }
  return true;
}

// ROW COMMANDS

void DramModel::row_command(uint64_t cycle, int phase, uint8_t code, int bank, int addr) {
  int64_t ck = int64_t(cycle) * 4 + phase;
  int pc = phase == 0 ? 0 : 1;
  const char* name = row_name(code);
  Channel& channel = channel_[pc];
  settle(channel, ck);

  if (code > kRowRfm) {
    report(cycle, ck, pc, name, "encoding", format("row command value %u", code));
    return;
  }
  if (phase == 1 || phase == 3) {
    report(cycle, ck, pc, name, "phase", format("row command at phase %d", phase));
    return;
  }
  if (code >= kRowPde && code <= kRowSrx) {
    if (phase != 0) report(cycle, ck, -1, name, "phase", "power command not at phase 0");
    return;  // handled per cycle by power_command
  }

  DramCommand command;
  command.cycle = cycle;
  command.ck = ck;
  command.phase = phase;
  command.pc = pc;
  command.bank = bank;
  command.row = addr;
  check_any(cycle, ck, pc, name);
  Bank& target = channel.banks[bank];
  const Timing& t = timing_;

  auto activate_spacing = [&](const char* what) {
    for (int other = 0; other < kNumBanks; other++) {
      if (other == bank || channel.last_activate_bank[other] == kNever) continue;
      int64_t distance = ck - channel.last_activate_bank[other];
      bool same_group = bank_group(other) == bank_group(bank);
      unsigned limit = same_group ? t.rrd_l : t.rrd_s;
      if (distance < int64_t(limit)) {
        report(cycle, ck, pc, what, same_group ? "tRRD_L" : "tRRD_S",
               format("bank %d after bank %d at CK %lld, %lld < %u", bank, other,
                      (long long)channel.last_activate_bank[other], (long long)distance, limit));
      }
    }
    if (channel.activate_window.size() == 4 && ck - channel.activate_window.front() < int64_t(t.faw)) {
      report(cycle, ck, pc, what, "tFAW",
             format("fifth activate %lld CK after the first at CK %lld, limit %u",
                    (long long)(ck - channel.activate_window.front()),
                    (long long)channel.activate_window.front(), t.faw));
    }
    channel.activate_window.push_back(ck);
    if (channel.activate_window.size() > 4) channel.activate_window.pop_front();
    channel.last_activate_bank[bank] = ck;
  };

  auto bank_must_be_idle = [&](const char* what) {
    switch (target.state) {
      case State::kIdle:
        return;
      case State::kActive:
        report(cycle, ck, pc, what, "bank state", format("bank %d is open (row %d)", bank, target.row));
        return;
      case State::kPrecharging:
        report(cycle, ck, pc, what, "tRP",
               format("bank %d precharging until CK %lld", bank, (long long)target.idle_at));
        return;
      case State::kRefreshing:
        report(cycle, ck, pc, what, target.busy_rule,
               format("bank %d refreshing until CK %lld", bank, (long long)target.idle_at));
        return;
    }
  };

  auto precharge_rules = [&](int index, const char* what) {
    Bank& closing = channel.banks[index];
    if (ck - closing.act < int64_t(t.ras)) {
      report(cycle, ck, pc, what, "tRAS",
             format("bank %d ACT at CK %lld, %lld < %u", index, (long long)closing.act,
                    (long long)(ck - closing.act), t.ras));
    }
    if (ck - closing.last_read < int64_t(t.rtp)) {
      report(cycle, ck, pc, what, "tRTP",
             format("bank %d RD at CK %lld, %lld < %u", index, (long long)closing.last_read,
                    (long long)(ck - closing.last_read), t.rtp));
    }
    if (ck - closing.last_write_end < int64_t(t.wr)) {
      report(cycle, ck, pc, what, "tWR",
             format("bank %d write data ended at CK %lld, %lld < %u", index,
                    (long long)closing.last_write_end, (long long)(ck - closing.last_write_end), t.wr));
    }
  };

  switch (code) {
    case kRowNop:
      return;
    case kRowAct: {
      command.op = DramOp::kAct;
      bank_must_be_idle(name);
      if (target.act != kNever && ck - target.act < int64_t(t.rc)) {
        report(cycle, ck, pc, name, "tRC",
               format("bank %d previous ACT at CK %lld, %lld < %u", bank, (long long)target.act,
                      (long long)(ck - target.act), t.rc));
      }
      activate_spacing(name);
      target.state = State::kActive;
      target.row = addr;
      target.act = ck;
      target.last_read = kNever;
      target.last_write_end = kNever;
      target.column_since_activate = false;
      counters_[pc].activates++;
      counters_[pc].activates_bank[bank]++;
      disturb(cycle, ck, pc, bank, addr);
      break;
    }
    case kRowPre: {
      command.op = DramOp::kPre;
      if (target.state != State::kActive) {
        report(cycle, ck, pc, name, "bank state", format("PRE to bank %d, which is not open", bank));
      } else {
        precharge_rules(bank, name);
        close_bank(channel, bank, ck);
        counters_[pc].precharges++;
      }
      break;
    }
    case kRowPrea: {
      command.op = DramOp::kPrea;
      for (int index = 0; index < kNumBanks; index++) {
        if (channel.banks[index].state != State::kActive) continue;
        precharge_rules(index, name);
        close_bank(channel, index, ck);
        counters_[pc].precharges++;
      }
      break;
    }
    case kRowRefPb: {
      command.op = DramOp::kRefPb;
      bank_must_be_idle(name);
      activate_spacing(name);
      target.state = State::kRefreshing;
      target.idle_at = ck + t.rfc_pb;
      target.busy_rule = "tRFC";
      counters_[pc].refresh_per_bank++;
      refresh_rows(pc, bank, ck);
      refresh_issued(cycle, ck, pc, bank);
      break;
    }
    case kRowRfm: {
      command.op = DramOp::kRfm;
      bank_must_be_idle(name);
      if (target.act != kNever && ck - target.act < int64_t(t.rc)) {
        report(cycle, ck, pc, name, "tRC",
               format("bank %d ACT at CK %lld, %lld < %u", bank, (long long)target.act,
                      (long long)(ck - target.act), t.rc));
      }
      activate_spacing(name);
      target.state = State::kRefreshing;
      target.idle_at = ck + row_hammer_.rfm;
      target.busy_rule = "tRFM";
      counters_[pc].rfm++;
      refresh_around(pc, bank, addr, ck);
      break;
    }
    case kRowRefAb:
    case kRowMrs: {
      bool refresh = code == kRowRefAb;
      command.op = refresh ? DramOp::kRefAb : DramOp::kMrs;
      for (int index = 0; index < kNumBanks; index++) {
        const Bank& state = channel.banks[index];
        if (state.state == State::kIdle) continue;
        const char* rule = state.state == State::kPrecharging ? "tRP"
                           : state.state == State::kRefreshing ? state.busy_rule
                                                                : "bank state";
        report(cycle, ck, pc, name, rule,
               format("bank %d not idle (%s)", index,
                      state.state == State::kActive ? "open" : "busy"));
      }
      if (refresh) {
        for (int index = 0; index < kNumBanks; index++) {
          Bank& state = channel.banks[index];
          state.state = State::kRefreshing;
          state.idle_at = ck + t.rfc_ab;
          state.busy_rule = "tRFC";
          refresh_rows(pc, index, ck);
        }
        channel.busy_until = ck + t.rfc_ab;
        channel.busy_rule = "tRFCab";
        counters_[pc].refresh_all_bank++;
        refresh_issued(cycle, ck, pc, -1);
      } else {
        channel.busy_until = ck + t.mrd;
        channel.busy_rule = "tMRD";
        if (bank == kEccModeRegister) ecc_mode_ = (addr >> kEccModeBit) & 1;
      }
      break;
    }
    default:
      return;
  }
  if (command_hook_) command_hook_(command);
}

// COLUMN COMMANDS

void DramModel::column_command(uint64_t cycle, int phase, uint8_t code, int bank, int col, bool ap) {
  int64_t ck = int64_t(cycle) * 4 + phase;
  int pc = phase & 1;
  Channel& channel = channel_[pc];
  settle(channel, ck);
  const Timing& t = timing_;
  bool write = code == kColWr;
  const char* name = write ? (ap ? "WRA" : "WR") : (ap ? "RDA" : "RD");

  if (code > kColWr) {
    report(cycle, ck, pc, "COL_RESERVED", "encoding", format("column command value %u", code));
    return;
  }
  check_any(cycle, ck, pc, name);

  Bank& target = channel.banks[bank];
  int group = bank_group(bank);
  if (target.state != State::kActive) {
    report(cycle, ck, pc, name, "bank state",
           format("bank %d is not open (%s)", bank,
                  target.state == State::kIdle ? "idle" : target.state == State::kRefreshing ? "refreshing"
                                                                                             : "precharging"));
  } else if (ck - target.act < int64_t(t.rcd)) {
    report(cycle, ck, pc, name, "tRCD",
           format("bank %d ACT at CK %lld, %lld < %u", bank, (long long)target.act,
                  (long long)(ck - target.act), t.rcd));
  }

  for (int other = 0; other < kNumBankGroups; other++) {
    int64_t last = channel.last_column_group[other];
    if (last == kNever) continue;
    unsigned limit = other == group ? t.ccd_l : t.ccd_s;
    if (ck - last < int64_t(limit)) {
      report(cycle, ck, pc, name, other == group ? "tCCD_L" : "tCCD_S",
             format("bank group %d column at CK %lld, %lld < %u", other, (long long)last,
                    (long long)(ck - last), limit));
    }
  }

  if (write) {
    if (ck - channel.last_read < int64_t(t.rtw)) {
      report(cycle, ck, pc, name, "tRTW",
             format("RD at CK %lld, %lld < %u", (long long)channel.last_read,
                    (long long)(ck - channel.last_read), t.rtw));
    }
  } else {
    for (int other = 0; other < kNumBankGroups; other++) {
      int64_t end = channel.last_write_end_group[other];
      if (end == kNever) continue;
      unsigned limit = other == group ? t.wtr_l : t.wtr_s;
      if (ck - end < int64_t(limit)) {
        report(cycle, ck, pc, name, other == group ? "tWTR_L" : "tWTR_S",
               format("bank group %d write data ended at CK %lld, %lld < %u", other, (long long)end,
                      (long long)(ck - end), limit));
      }
    }
  }

  // Data bus occupancy at the pins
  int64_t first = ck + (write ? t.wl : t.rl);
  for (int64_t phase_ck = first; phase_ck < first + 2; phase_ck++) {
    auto [slot, inserted] = channel.bus.emplace(phase_ck, write ? 1 : 0);
    if (!inserted) {
      report(cycle, ck, pc, name, "data bus",
             format("data phase CK %lld already carries %s data", (long long)phase_ck,
                    slot->second ? "write" : "read"));
    }
  }
  counters_[pc].data_phases += 2;

  channel.last_column_group[group] = ck;
  if (target.column_since_activate) counters_[pc].hits_bank[bank]++;
  target.column_since_activate = true;
  if (write) {
    int64_t end = ck + t.wl + 2;
    target.last_write_end = std::max(target.last_write_end, end);
    channel.last_write_end_group[group] = std::max(channel.last_write_end_group[group], end);
    counters_[pc].writes++;
  } else {
    target.last_read = ck;
    channel.last_read = ck;
    counters_[pc].reads++;
  }

  Pending pending{};
  pending.first_ck = write ? ck + t.wl : ck + t.rl + read_delay_;
  pending.pc = pc;
  pending.bank = bank;
  pending.row = target.row;
  pending.col = col;
  pending.write = write;
  pending.mask = 0;
  pending.ecc = ecc_mode_;
  bool open = target.state == State::kActive;
  if (write) {
    if (open) channel.writes.push_back(pending);
  } else {
    // Read data is taken from the array at the end of the command's cycle, once the write data of
    // that cycle is stored, because a RD at tWTR 0 to 2 can share its cycle with the last data phase
    // of the write before it. tWTR and tRTW keep every other write wholly before or after the RD.
    // A read of a bank that is not open still returns data so the controller keeps its count of
    // read phases.
    pending.fetch = open;
    channel.reads.push_back(pending);
    if (channel.reads.size() > 64) {
      report(cycle, ck, pc, name, "outstanding reads", format("%zu reads outstanding", channel.reads.size()));
    }
  }

  if (open && ap) {
    int64_t point = write ? std::max(ck + int64_t(t.wl) + 2 + t.wr, target.act + int64_t(t.ras))
                          : std::max(ck + int64_t(t.rtp), target.act + int64_t(t.ras));
    close_bank(channel, bank, point);
    counters_[pc].precharges++;
  }

  if (command_hook_) {
    DramCommand command;
    command.cycle = cycle;
    command.ck = ck;
    command.phase = phase;
    command.pc = pc;
    command.op = write ? DramOp::kWr : DramOp::kRd;
    command.bank = bank;
    command.row = target.row;
    command.col = col;
    command.ap = ap;
    command_hook_(command);
  }
}

// POWER COMMANDS
// The cycle that carries PDE or SRE already has dfi_cke low, and the cycle that carries PDX or SRX
// has it high again.

void DramModel::power_command(uint64_t cycle, uint8_t code) {
  int64_t ck = int64_t(cycle) * 4;
  const char* name = row_name(code);
  const Timing& t = timing_;
  DramCommand command;
  command.cycle = cycle;
  command.ck = ck;
  command.pc = -1;

  if (!reset_n_) {
    report(cycle, ck, -1, name, "reset", "command while dfi_reset_n is low");
    return;
  }
  if (!cke_seen_) {
    report(cycle, ck, -1, name, "init", "command before dfi_cke first rose");
    return;
  }

  bool entry = code == kRowPde || code == kRowSre;
  if (entry) {
    command.op = code == kRowPde ? DramOp::kPde : DramOp::kSre;
    if (power_ != Power::kActive) {
      report(cycle, ck, -1, name, "cke", "entry while already in power-down or self-refresh");
    }
    if (cke_) report(cycle, ck, -1, name, "cke", "dfi_cke high in the cycle of the entry command");
    if (last_exit_ == Power::kPowerDown && ck - power_exit_ < int64_t(t.xp)) {
      report(cycle, ck, -1, name, "tXP",
             format("PDX at CK %lld, %lld < %u", (long long)power_exit_, (long long)(ck - power_exit_),
                    t.xp));
    }
    int64_t xs_from = last_exit_ == Power::kSelfRefresh ? power_exit_ : cke_rise_;
    if (ck - xs_from < int64_t(t.xs)) {
      report(cycle, ck, -1, name, "tXS",
             format("SRX or init CKE rise at CK %lld, %lld < %u", (long long)xs_from,
                    (long long)(ck - xs_from), t.xs));
    }
    for (int pc = 0; pc < kNumPc; pc++) {
      Channel& channel = channel_[pc];
      settle(channel, ck);
      if (ck < channel.busy_until) {
        report(cycle, ck, pc, name, channel.busy_rule,
               format("pseudo-channel busy until CK %lld", (long long)channel.busy_until));
      }
      for (int bank = 0; bank < kNumBanks; bank++) {
        const Bank& state = channel.banks[bank];
        if (state.state == State::kIdle) continue;
        report(cycle, ck, pc, name, "power entry",
               format("bank %d is %s", bank,
                      state.state == State::kActive       ? "open"
                      : state.state == State::kRefreshing ? "refreshing"
                                                          : "precharging"));
      }
      if (!channel.writes.empty() || !channel.reads.empty()) {
        report(cycle, ck, pc, name, "power entry", "read or write data outstanding");
      }
    }
    power_ = code == kRowPde ? Power::kPowerDown : Power::kSelfRefresh;
    power_entry_ = ck;
    if (power_ == Power::kSelfRefresh) {
      for (auto& channel : channel_) channel.schedule_running = false;
    }
  } else {
    command.op = code == kRowPdx ? DramOp::kPdx : DramOp::kSrx;
    Power expected = code == kRowPdx ? Power::kPowerDown : Power::kSelfRefresh;
    if (power_ != expected) {
      report(cycle, ck, -1, name, "cke", "exit without the matching entry");
    } else if (ck - power_entry_ < int64_t(t.cke)) {
      report(cycle, ck, -1, name, "tCKE",
             format("entry at CK %lld, %lld < %u", (long long)power_entry_,
                    (long long)(ck - power_entry_), t.cke));
    }
    if (!cke_) report(cycle, ck, -1, name, "cke", "dfi_cke low in the cycle of the exit command");
    if (power_ == Power::kSelfRefresh) start_schedule(ck + t.xs);
    last_exit_ = power_ == Power::kActive ? last_exit_ : power_;
    power_ = Power::kActive;
    power_exit_ = ck;
  }
  if (command_hook_) command_hook_(command);
}

// WRITE AND READ DATA

void DramModel::write_data(uint64_t cycle, const DfiOut& out) {
  for (int pc = 0; pc < kNumPc; pc++) {
    Channel& channel = channel_[pc];
    for (int phase = 0; phase < kNumPhases; phase++) {
      int64_t ck = int64_t(cycle) * 4 + phase;
      bool enable = out.wrdata_en[pc][phase];

      Pending* expected = nullptr;
      for (auto& pending : channel.writes) {
        if (pending.first_ck == ck || pending.first_ck + 1 == ck) {
          expected = &pending;
          break;
        }
      }
      if (!expected) {
        if (enable) {
          report(cycle, ck, pc, "WRDATA", "WL", "dfi_wrdata_en high with no write data due");
        }
        continue;
      }
      int half = int(ck - expected->first_ck);
      if (!enable) {
        report(cycle, ck, pc, "WRDATA", "WL",
               format("write to bank %d col %d at CK %lld has no data at CK %lld", expected->bank,
                      expected->col, (long long)(expected->first_ck - timing_.wl), (long long)ck));
      } else if (expected->ecc) {
        // In ECC mode the mask lanes carry the check bits of the phase's two words
        for (int byte = 0; byte < kPhaseBytes; byte++) expected->data[half * kPhaseBytes + byte] = out.wrdata[pc][phase][byte];
        expected->mask |= 0xffffu << (half * kPhaseBytes);
        expected->check |= uint32_t(out.wrdata_mask[pc][phase]) << (16 * half);
      } else {
        for (int byte = 0; byte < kPhaseBytes; byte++) {
          expected->data[half * kPhaseBytes + byte] = out.wrdata[pc][phase][byte];
          if (!(out.wrdata_mask[pc][phase] >> byte & 1)) expected->mask |= 1u << (half * kPhaseBytes + byte);
        }
      }
      if (half == 1 && expected->ecc) {
        check_ecc_write(cycle, *expected);
        poke(pc, expected->bank, expected->row, expected->col, expected->data);
        poke_check(pc, expected->bank, expected->row, expected->col, expected->check);
        if (data_hook_) {
          data_hook_(cycle, pc, expected->bank, expected->row, expected->col, true, expected->data,
                     expected->mask);
        }
      } else if (half == 1) {
        Block stored = peek(pc, expected->bank, expected->row, expected->col);
        for (int byte = 0; byte < kBlockBytes; byte++) {
          if (expected->mask >> byte & 1) stored[byte] = expected->data[byte];
        }
        if (expected->mask) poke(pc, expected->bank, expected->row, expected->col, stored);
        if (data_hook_) {
          data_hook_(cycle, pc, expected->bank, expected->row, expected->col, true, expected->data,
                     expected->mask);
        }
      }
    }
    while (!channel.writes.empty() && channel.writes.front().first_ck + 1 <= int64_t(cycle) * 4 + 3) {
      channel.writes.pop_front();
    }
    while (!channel.bus.empty() && channel.bus.begin()->first <= int64_t(cycle) * 4 + 3) {
      channel.bus.erase(channel.bus.begin());
    }
  }
}

// Every ECC write carries the encoding of its data. A word differs from it only by a pattern that
// was asked for: ECC_INJECT on the next write of the pseudo-channel, or the poison pattern in a
// word that the reference model expects poisoned.
void DramModel::check_ecc_write(uint64_t cycle, const Pending& write) {
  int64_t ck = write.first_ck + 1;
  uint32_t encoded = ecc_encode_block(write.data);
  uint32_t difference = write.check ^ encoded;
  ecc_writes_checked_++;

  auto& patterns = check_xor_[write.pc];
  if (!patterns.empty()) {
    uint32_t pattern = patterns.front();
    patterns.pop_front();
    if (difference != pattern) {
      report(cycle, ck, write.pc, "WRDATA", "ECC inject",
             format("bank %d row %d col %d: check bits 0x%08x, encoding 0x%08x XOR the injected 0x%08x expected",
                    write.bank, write.row, write.col, write.check, encoded, pattern));
    }
    if (difference) ecc_writes_altered_++;
    return;
  }

  auto poisoned = poison_.find(key(write.pc, write.bank, write.row, write.col));
  unsigned poison_words = poisoned == poison_.end() ? 0 : poisoned->second;
  for (int word = 0; word < kBlockWords; word++) {
    uint8_t expected = poison_words >> word & 1 ? kEccPoison : 0;
    uint8_t seen = check_byte(difference, word);
    if (seen == expected) continue;
    report(cycle, ck, write.pc, "WRDATA", "ECC check bits",
           format("bank %d row %d col %d word %d: check bits 0x%02x, encoding of 0x%016llx is 0x%02x%s", write.bank,
                  write.row, write.col, word, check_byte(write.check, word),
                  (unsigned long long)block_word(write.data, word), check_byte(encoded, word),
                  expected ? " XOR the poison pattern" : ""));
  }
  if (difference) ecc_writes_altered_++;
}

void DramModel::fetch_read_data() {
  for (auto& channel : channel_) {
    for (auto& read : channel.reads) {
      if (!read.fetch) continue;
      read.data = peek(read.pc, read.bank, read.row, read.col);
      read.check = peek_check(read.pc, read.bank, read.row, read.col);
      read.fetch = false;
    }
  }
}

void DramModel::read_data(uint64_t cycle, DfiIn& in) {
  for (int pc = 0; pc < kNumPc; pc++) {
    Channel& channel = channel_[pc];
    for (int phase = 0; phase < kNumPhases; phase++) {
      int64_t ck = int64_t(cycle) * 4 + phase;
      in.rddata_valid[pc][phase] = false;
      in.rddata_ecc_valid[pc][phase] = false;
      if (channel.reads.empty()) continue;
      Pending& front = channel.reads.front();
      int half = int(ck - front.first_ck);
      if (half != 0 && half != 1) continue;
      in.rddata_valid[pc][phase] = true;
      memcpy(in.rddata[pc][phase], &front.data[half * kPhaseBytes], kPhaseBytes);
      in.rddata_ecc_valid[pc][phase] = front.ecc;
      in.rddata_ecc[pc][phase] = uint16_t(front.check >> (16 * half));
      if (half == 1) {
        if (data_hook_) data_hook_(cycle, pc, front.bank, front.row, front.col, false, front.data, 0);
        channel.reads.pop_front();
      }
    }
  }
}

// CYCLE

void DramModel::cycle(uint64_t cycle, const DfiOut& out, DfiIn& in) {
  int64_t base = int64_t(cycle) * 4;

  if (!out.reset_n) {
    if (reset_n_ || cycle == 0) reset_state();
    reset_n_ = false;
    dram_reset_ck_ = base + kNumPhases;
    for (int phase = 0; phase < kNumPhases; phase++) {
      if (out.row_cmd[phase] != kRowNop) {
        report(cycle, base + phase, -1, row_name(out.row_cmd[phase]), "reset",
               "command while dfi_reset_n is low");
      }
      if (out.col_cmd[phase] != kColNop) {
        report(cycle, base + phase, -1, "COL", "reset", "command while dfi_reset_n is low");
      }
    }
    in = DfiIn();
    return;
  }

  // Init handshake
  if (!reset_n_ && !out.init_start) {
    report(cycle, base, -1, "INIT", "init", "dfi_reset_n rose without dfi_init_start");
  }
  reset_n_ = true;
  if (out.init_start && !init_start_seen_) {
    init_start_seen_ = true;
    init_complete_at_ = cycle + init_min_ + rng_() % (init_max_ - init_min_ + 1);
  }
  // dfi_init_start holds until the cycle after dfi_init_complete is first high; either that cycle
  // or the next is taken as its fall
  if (init_start_seen_ && !out.init_start && !init_start_dropped_) {
    init_start_dropped_ = true;
    if (!init_complete_) report(cycle, base, -1, "INIT", "init", "dfi_init_start fell before dfi_init_complete");
  }
  if (out.init_start && init_complete_ && cycle > init_complete_first_ + 2) {
    report(cycle, base, -1, "INIT", "init", "dfi_init_start still high after dfi_init_complete");
    init_start_dropped_ = true;
  }
  if (init_start_seen_ && cycle >= init_complete_at_ && !init_complete_) {
    init_complete_ = true;
    init_complete_first_ = cycle;
  }
  in.init_complete = init_complete_;

  // Clock enable
  bool power_change = out.row_cmd[0] >= kRowPde && out.row_cmd[0] <= kRowSrx;
  if (out.cke && !cke_seen_) {
    if (!init_complete_) report(cycle, base, -1, "CKE", "init", "dfi_cke rose before dfi_init_complete");
    cke_seen_ = true;
    cke_rise_ = base;
    init_anchor_ = base + timing_.xs;
    schedule_anchor_ = init_anchor_;
    init_entry_ = 0;
    advance_init_table();
  } else if (cke_seen_ && !power_change && out.cke != cke_) {
    report(cycle, base, -1, "CKE", "cke", format("dfi_cke changed to %d without a power command", out.cke));
  }
  cke_ = out.cke;
  if (power_change) {
    for (int phase = 1; phase < kNumPhases; phase++) {
      if (out.row_cmd[phase] != kRowNop || out.col_cmd[phase] != kColNop) {
        report(cycle, base + phase, -1, row_name(out.row_cmd[0]), "phase",
               "power command cycle carries another command");
      }
    }
    if (out.col_cmd[0] != kColNop) {
      report(cycle, base, -1, row_name(out.row_cmd[0]), "phase", "power command cycle carries a column");
    }
    power_command(cycle, out.row_cmd[0]);
  } else if (!init_command(cycle, out)) {
    for (int phase = 0; phase < kNumPhases; phase++) {
      if (out.row_cmd[phase] != kRowNop) {
        row_command(cycle, phase, out.row_cmd[phase], out.row_bank[phase] & 15, out.row_addr[phase] & 0x7fff);
      }
      if (out.col_cmd[phase] != kColNop) {
        column_command(cycle, phase, out.col_cmd[phase], out.col_bank[phase] & 15, out.col_addr[phase] & 31,
                       out.col_ap[phase]);
      }
    }
  }

  write_data(cycle, out);
  fetch_read_data();
  read_data(cycle, in);
  for (int pc = 0; pc < kNumPc; pc++) {
    for (int phase = 0; phase < kNumPhases; phase++) {
      if (in.rddata_valid[pc][phase] || out.wrdata_en[pc][phase]) counters_[pc].dfi_busy_phases++;
    }
  }
  for (int phase = 0; phase < kNumPhases; phase++) refresh_tick(cycle, base + phase);

  if (refresh_.all_bank && refresh_check_ &&
      channel_[0].refresh_all_bank_cycle != channel_[1].refresh_all_bank_cycle) {
    report(cycle, base, -1, "REFAB", "refresh pairing", "REFAB in one pseudo-channel only");
  }
  for (auto& channel : channel_) channel.refresh_all_bank_cycle = false;
}

// INIT TABLE
// Until the table has run, every row command must be its next entry. Returns true when the cycle
// was consumed by the init sequence.

bool DramModel::init_command(uint64_t cycle, const DfiOut& out) {
  if (init_entry_ >= kInitEntries || !cke_seen_) return false;
  int64_t base = int64_t(cycle) * 4;

  bool any = false;
  for (int phase = 0; phase < kNumPhases; phase++) {
    any |= out.row_cmd[phase] != kRowNop || out.col_cmd[phase] != kColNop;
  }
  if (!any) return true;

  const InitEntry& expected = init_table_[init_entry_];
  int64_t first_ck = -1;
  int64_t last_ck = -1;
  for (int phase = 0; phase < kNumPhases; phase++) {
    int64_t ck = base + phase;
    bool slot = (phase == 0 && (expected.pc_mask & 1)) || (phase == 2 && (expected.pc_mask & 2));
    uint8_t code = out.row_cmd[phase];
    if (out.col_cmd[phase] != kColNop) {
      report(cycle, ck, phase & 1, "COL", "init", "column command during the init sequence");
    }
    if (!slot) {
      if (code != kRowNop) {
        report(cycle, ck, phase >> 1, row_name(code), "init",
               format("init entry %d does not place a command at phase %d", init_entry_, phase));
      }
      continue;
    }
    if (code != expected.command) {
      report(cycle, ck, phase >> 1, row_name(code), "init",
             format("init entry %d expects %s at phase %d", init_entry_, row_name(expected.command), phase));
      continue;
    }
    if (code == kRowMrs && ((out.row_bank[phase] & 15) != expected.bank ||
                            (out.row_addr[phase] & 0x7fff) != expected.addr)) {
      report(cycle, ck, phase >> 1, "MRS", "init",
             format("init entry %d expects MR%u opcode 0x%x, got MR%u opcode 0x%x", init_entry_,
                    expected.bank, expected.addr, out.row_bank[phase] & 15, out.row_addr[phase] & 0x7fff));
    }
    if (first_ck < 0) {
      first_ck = ck;
      if (ck < init_anchor_) {
        report(cycle, ck, phase >> 1, row_name(code), "init",
               format("init entry %d at CK %lld, earliest CK %lld", init_entry_, (long long)ck,
                      (long long)init_anchor_));
      }
    }
    last_ck = ck;
    row_command(cycle, phase, code, out.row_bank[phase] & 15, out.row_addr[phase] & 0x7fff);
  }
  if (first_ck < 0) return true;

  // The next entry counts its wait from the entry's first command, T0 from its last
  init_anchor_ = first_ck + expected.wait_ck;
  schedule_anchor_ = last_ck + expected.wait_ck;
  if (expected.last) {
    init_entry_ = kInitEntries;
    start_schedule(schedule_anchor_);
  } else {
    init_entry_++;
    advance_init_table();
  }
  return true;
}

// Skips the entries that place nothing (NOP or an empty PC_MASK), adding their waits, and starts
// the refresh schedule after the LAST entry.
void DramModel::advance_init_table() {
  auto places_nothing = [this](int entry) {
    return init_table_[entry].command == kRowNop || (init_table_[entry].pc_mask & 3) == 0;
  };
  while (init_entry_ < kInitEntries && places_nothing(init_entry_)) {
    init_anchor_ += init_table_[init_entry_].wait_ck;
    schedule_anchor_ += init_table_[init_entry_].wait_ck;
    if (init_table_[init_entry_].last) break;
    init_entry_++;
  }
  if (init_entry_ >= kInitEntries || places_nothing(init_entry_)) {
    init_entry_ = kInitEntries;
    start_schedule(schedule_anchor_);
  }
}

// REFRESH DEBT
// Debt is the number of intervals elapsed since T0 minus the refreshes issued since then.

int64_t DramModel::refresh_interval() const {
  return refresh_.all_bank ? int64_t(timing_.refi) : std::max<int64_t>(1, timing_.refi >> 4);
}

void DramModel::start_schedule(int64_t t0) {
  for (auto& channel : channel_) {
    channel.schedule_running = true;
    channel.t0 = t0;
    channel.next_boundary = t0 + refresh_interval();
    channel.intervals = 0;
    channel.refreshes = 0;
    channel.round = 0;
  }
}

void DramModel::refresh_issued(uint64_t cycle, int64_t ck, int pc, int bank) {
  Channel& channel = channel_[pc];
  if (init_entry_ < kInitEntries || !channel.schedule_running) return;
  bool all_bank = bank < 0;
  if (refresh_check_ && all_bank != refresh_.all_bank) {
    report(cycle, ck, pc, all_bank ? "REFAB" : "REFPB", "refresh mode",
           refresh_.all_bank ? "per-bank refresh in all-bank mode" : "all-bank refresh in per-bank mode");
  }
  if (all_bank) {
    channel.refresh_all_bank_cycle = true;
  } else {
    if (refresh_check_ && (channel.round >> bank & 1)) {
      report(cycle, ck, pc, "REFPB", "refresh round",
             format("bank %d refreshed twice in one round (round mask 0x%04x)", bank, channel.round));
    }
    channel.round |= uint16_t(1u << bank);
    if (channel.round == 0xffff) channel.round = 0;
  }
  channel.refreshes++;
  int64_t debt = channel.intervals - channel.refreshes;
  min_debt_ = std::min(min_debt_, debt);
  if (refresh_check_ && debt < -int64_t(refresh_.pullin_limit) - 1) {
    report(cycle, ck, pc, all_bank ? "REFAB" : "REFPB", "refresh pull-in",
           format("debt %lld below -PULLIN_LIMIT - 1 = %lld", (long long)debt,
                  -(long long)refresh_.pullin_limit - 1));
  }
}

void DramModel::refresh_tick(uint64_t cycle, int64_t ck) {
  for (int pc = 0; pc < kNumPc; pc++) {
    Channel& channel = channel_[pc];
    if (!channel.schedule_running || ck < channel.next_boundary) continue;
    channel.intervals++;
    channel.next_boundary += refresh_interval();
    int64_t debt = channel.intervals - channel.refreshes;
    max_debt_ = std::max(max_debt_, debt);
    if (refresh_check_ && debt > int64_t(refresh_.postpone_limit)) {
      report(cycle, ck, pc, "REF", "refresh debt",
             format("debt %lld above POSTPONE_LIMIT %u", (long long)debt, refresh_.postpone_limit));
    }
  }
}

// ROW DISTURBANCE
// Each refresh of a bank refreshes the next four rows of its counter, and an RFM the rows within
// the blast radius of the row it names. A row keeps an entry while it has a count, or while an RFM
// has refreshed it more recently than the counter.

void DramModel::refresh_rows(int pc, int bank, int64_t ck) {
  int& next = channel_[pc].refresh_row[bank];
  counter_refresh_[pc][bank][size_t(next / kRowsPerRefresh)] = ck;
  auto& rows = disturbance_[pc][bank];
  if (!rows.empty()) {
    for (int row = next; row < next + kRowsPerRefresh; row++) rows.erase(row);
  }
  next = (next + kRowsPerRefresh) % kNumRows;
}

void DramModel::refresh_around(int pc, int bank, int row, int64_t ck) {
  for (int victim = row - kBlastRadius; victim <= row + kBlastRadius; victim++) {
    if (victim < 0 || victim >= kNumRows) continue;
    disturbance_[pc][bank][victim] = Disturbance{0, ck};
  }
}

int64_t DramModel::last_refresh(int pc, int bank, int row) const {
  int64_t since = std::max(dram_reset_ck_, counter_refresh_[pc][bank][size_t(row / kRowsPerRefresh)]);
  auto found = disturbance_[pc][bank].find(row);
  if (found != disturbance_[pc][bank].end()) since = std::max(since, found->second.since);
  return since;
}

uint64_t DramModel::disturbance(int pc, int bank, int row) const {
  auto found = disturbance_[pc][bank].find(row);
  return found == disturbance_[pc][bank].end() ? 0 : found->second.count;
}

// B(e) = 4 ((T - 1) K(e) + 1), where K(e) is the number of tracker windows that e CK can touch
uint64_t DramModel::disturbance_bound(int64_t elapsed_ck) const {
  uint64_t window_ck = 4 * ((uint64_t(row_hammer_.window) * timing_.refi) / 4);
  uint64_t windows = 2 + (window_ck ? uint64_t(std::max<int64_t>(elapsed_ck, 0)) / window_ck : 0);
  uint64_t threshold = std::max(row_hammer_.threshold, 1u);
  return 4 * ((threshold - 1) * windows + 1);
}

void DramModel::disturb(uint64_t cycle, int64_t ck, int pc, int bank, int row) {
  auto& rows = disturbance_[pc][bank];
  for (int victim = row - kBlastRadius; victim <= row + kBlastRadius; victim++) {
    if (victim == row || victim < 0 || victim >= kNumRows) continue;
    auto found = rows.find(victim);
    if (found == rows.end()) {
      int64_t since = std::max(dram_reset_ck_, counter_refresh_[pc][bank][size_t(victim / kRowsPerRefresh)]);
      found = rows.emplace(victim, Disturbance{0, since}).first;
    }
    Disturbance& entry = found->second;
    entry.count++;
    uint64_t bound = disturbance_bound(ck - entry.since);
    double ratio = double(entry.count) / double(bound);
    if (entry.count > max_disturbance_) {
      max_disturbance_ = entry.count;
      max_disturbance_bound_ = bound;
    }
    max_ratio_ = std::max(max_ratio_, ratio);
    if (row_hammer_.enable && entry.count > bound) {
      disturbance_violations_++;
      report(cycle, ck, pc, "ACT", "row disturbance",
             format("bank %d row %d has %llu neighbour activates since its refresh at CK %lld, bound %llu",
                    bank, victim, (unsigned long long)entry.count, (long long)entry.since,
                    (unsigned long long)bound));
    }
  }
}

}  // namespace sbm
