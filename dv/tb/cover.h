#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <unordered_map>
#include <vector>

#include "Vsbm_top.h"
#include "harness.h"
#include "ref_model.h"
#include "regs.h"
#include "signal.h"

namespace sbm {

// TEST-PLAN COVER POINTS
// Everything here is seen at the AXI ports, the APB and the DFI. Each point counts events of one run,
// and the harness writes them with +cover_file=PATH as lines "cover <name> <count>".
class CoverMonitor : public Listener {
 public:
  explicit CoverMonitor(Harness& harness);

  static const std::vector<std::string>& names();
  void sample(uint64_t cycle);             // once per cycle out of reset, after the outputs settle
  bool write(const std::string& path) const;
  uint64_t count(const std::string& name) const;

  void on_reset(uint64_t cycle) override;
  void on_init_done(uint64_t cycle) override;
  void on_aw(uint64_t cycle, int port, const AxiWriteBurst& burst) override;
  void on_w(uint64_t cycle, int port, const AxiWriteBurst& burst, int beat) override;
  void on_b(uint64_t cycle, int port, uint8_t id, uint8_t resp, const AxiWriteBurst* burst) override;
  void on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) override;
  void on_r(uint64_t cycle, int port, uint8_t id, const Block& data, uint8_t resp, bool last,
            const AxiReadBurst* burst, int beat) override;
  void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override;
  void on_dram_cmd(const DramCommand& command) override;
  void on_dram_data(uint64_t cycle, int pc, int bank, int row, int col, bool write, const Block& data,
                    uint32_t mask) override;

 private:
  // POINT LIST
  enum Point {
    kReadFixed, kReadIncr, kReadWrap, kWriteFixed, kWriteIncr, kWriteWrap,
    kSize0, kSize1, kSize2, kSize3, kSize4, kSize5,
    kWrap2, kWrap4, kWrap8, kWrap16,
    kBurstOver128, kWritePartialStrobe, kWriteNoStrobe, kExclusiveOkay, kQosHighClass, kPortUrgent,
    kErrorSize, kErrorWrapLength, kErrorBurstType, kErrorDecode,
    kRespReadSlverr, kRespReadDecerr, kRespWriteSlverr, kRespWriteDecerr,
    kRBackpressure, kBBackpressure, kAwStall, kWStall, kArStall, kReturnPartitionFull,
    kRawAfterB, kRawForward, kRawForwardWriteIssued, kForwardLongRl, kRawPartialOrder, kRawPartialLowQueue,
    kWawCrossPort, kWawOrderedByB, kSameIdReadsOneBlock,
    kPageHitRead, kPageHitWrite, kPageRun16, kSwitchPageHit, kRunEndReopen, kWriteStallReadHits,
    kPreWithWriteHits, kPreConflictRead,
    kBypassSaturated, kBypassOldestOtherBank, kBypassLimit1, kBypassLimit4, kBypassLimit8, kBypassLimit15,
    kModeClosed, kModeAdaptive, kModeOpen, kModeChangeInTraffic,
    kReadBatchShort, kReadBatchMin, kWriteBatchMax, kWriteSaturatedRead,
    kRefreshPerBank, kRefreshAllBank, kRefreshMidRun, kRefreshPostponed, kRefreshUrgent, kRefreshPulledIn,
    kPowerDownEntry, kPowerDownExit, kPdPagesOpen, kPdExitAccess, kPdExitRefresh,
    kSrEntry, kSrExit, kSrUnderTraffic, kSrDrainRaw,
    kInitRegisterStart, kInitAutoStart, kInitCustomTable, kApbError, kApbLockedWrite, kCounterClear,
    kCounterFreeze, kResetMidTraffic, kResetFirstCycleAxi, kResetFirstCycleApb,
    kDfiDataAllBusy, kReadLatencyLong, kAllPortsReadWrite,
    kDualColumnConsecutive, kActColumnNextCycle, kApCloseNewHit, kRefreshWithWaitingRead, kActAfterRefresh,
    kBypassConsecutiveHits, kBypassLimitHitsWaiting, kRawPartialReleaseAtOnce,
    kRfmIssued, kRfmClosesOpenPage, kRfmNearRefresh, kRfmBeforePowerEntry, kRfmAllBankMode,
    kRhOverflowReported, kRhLockedWrite,
    kPointCount
  };

  static constexpr const char* kNames[kPointCount] = {
    "read_fixed", "read_incr", "read_wrap", "write_fixed", "write_incr", "write_wrap",
    "size_0", "size_1", "size_2", "size_3", "size_4", "size_5",
    "wrap_2", "wrap_4", "wrap_8", "wrap_16",
    "burst_over_128", "write_partial_strobe", "write_no_strobe", "exclusive_okay", "qos_high_class", "port_urgent",
    "error_size", "error_wrap_length", "error_burst_type", "error_decode",
    "resp_read_slverr", "resp_read_decerr", "resp_write_slverr", "resp_write_decerr",
    "r_backpressure", "b_backpressure", "aw_stall", "w_stall", "ar_stall", "return_partition_full",
    "raw_after_b", "raw_forward", "raw_forward_write_issued", "forward_long_rl", "raw_partial_order",
    "raw_partial_low_queue", "waw_cross_port", "waw_ordered_by_b", "same_id_reads_one_block",
    "page_hit_read", "page_hit_write", "page_run_16", "switch_page_hit", "run_end_reopen", "write_stall_read_hits",
    "pre_with_write_hits", "pre_conflict_read",
    "bypass_saturated", "bypass_oldest_other_bank", "bypass_limit_1", "bypass_limit_4", "bypass_limit_8",
    "bypass_limit_15", "mode_closed", "mode_adaptive", "mode_open", "mode_change_in_traffic",
    "read_batch_short", "read_batch_min", "write_batch_max", "write_saturated_read",
    "refresh_per_bank", "refresh_all_bank", "refresh_mid_run", "refresh_postponed", "refresh_urgent",
    "refresh_pulled_in", "power_down_entry", "power_down_exit", "pd_pages_open", "pd_exit_access",
    "pd_exit_refresh", "sr_entry", "sr_exit", "sr_under_traffic", "sr_drain_raw",
    "init_register_start", "init_auto_start", "init_custom_table", "apb_error", "apb_locked_write",
    "counter_clear", "counter_freeze", "reset_mid_traffic", "reset_first_cycle_axi", "reset_first_cycle_apb",
    "dfi_data_all_busy", "read_latency_long", "all_ports_read_write",
    "dual_column_consecutive", "act_column_next_cycle", "ap_close_new_hit", "refresh_with_waiting_read",
    "act_after_refresh", "bypass_consecutive_hits", "bypass_limit_hits_waiting", "raw_partial_release_at_once",
    "rfm_issued", "rfm_closes_open_page", "rfm_near_refresh", "rfm_before_power_entry", "rfm_all_bank_mode",
    "rh_overflow_reported", "rh_locked_write",
  };

  static constexpr int kRead = 1;
  static constexpr int kWrite = 2;
  static constexpr uint64_t kStallCycles = 16;     // a write channel held off this long counts as a full queue
  static constexpr uint64_t kLongLatency = 1000;
  static constexpr unsigned kLongRl = 48;
  static constexpr uint64_t kModeSettle = 16;      // columns chosen before a POLICY write can still reach the DFI
  static constexpr uint64_t kQueued = 8;           // a beat is in its queue this long after its AR
  static constexpr uint64_t kLateArrival = 16;     // a read accepted this close before an auto-precharge column
  // A hit accepted this long before a column is in its queue by the time the next cycle's column is
  // chosen, if the choice leads the DFI by at most four cycles
  static constexpr uint64_t kHitWaiting = 12;
  static constexpr uint64_t kRfmNear = 64;         // an RFM and a REFPB of one bank this close meet
  static constexpr uint64_t kRfmBeforeEntry = 256; // an RFM this close before PDE or SRE was owed at the request

  // Byte lanes a beat of the burst may write
  static uint32_t beat_lanes(const AxiAddress& address, unsigned beat) {
    unsigned size = std::min<unsigned>(address.size, 5);
    uint32_t bytes = 1u << size;
    if (bytes == 32) return 0xffffffffu;
    uint32_t first = beat_address(address, beat) & 31 & ~(bytes - 1);
    return uint32_t(((uint64_t(1) << bytes) - 1) << first);
  }

  struct ReadBeat {
    int port = 0;
    uint8_t id = 0;
    uint32_t location = 0;
    uint64_t ar = 0;
    bool behind_partial = false;   // a partial write to the block was waiting for the DFI at AR
    bool low_queue = false;        // fewer write beats than WQ_LOW of its pseudo-channel waiting at AR
    unsigned passed = 0;           // younger RDs to another row of its bank
  };

  struct Bank {
    int row = -1;                  // open row, -1 when closed
    unsigned columns = 0;          // since the ACT
    int last_direction = 0;        // 1 read, 2 write, 0 none since the ACT
    int closed_row = -1;           // row of the last run, kept after the close
    unsigned closed_columns = 0;
    bool closed_by_ap = false;
    bool refreshed = false;        // refreshed since the close
    bool pre_with_write_hits = false;
    bool conflict_act = false;     // opened to another row right after such a PRE
    uint64_t act_cycle = 0;
    uint64_t last_column_cycle = 0;
    bool last_column_hit = false;
    bool late_hit = false;         // a read of the closed row arrived just before the auto-precharge
    uint64_t refresh_ready = 0;    // first cycle whose row slot meets tRFC, 0 when no refresh is pending
    bool closed_by_pre = false;    // an open page was closed by PRE, with no ACT since
    uint64_t refpb_cycle = 0;      // last REFPB, 0 before the first
    uint64_t rfm_cycle = 0;        // last RFM, 0 before the first
  };

  void hit(int index) { counts_[index]++; }
  void shape(const AxiAddress& address, bool write);
  void close_bank(int pc, int bank, bool by_ap);
  void column(const DramCommand& command);
  void row(const DramCommand& command);
  void power(const DramCommand& command);
  uint64_t page_key(int pc, int bank, int row) const { return uint64_t(pc) << 20 | uint64_t(bank) << 16 | uint64_t(row); }
  uint64_t beat_key(uint64_t serial, unsigned beat) const { return serial << 9 | beat; }
  bool traffic_outstanding() const;
  void forget_read(uint64_t key);
  bool read_waiting(int pc, int bank, uint64_t cycle) const;
  void refreshed(int pc, int bank, uint64_t ck, unsigned rfc);

  Harness& harness_;
  std::vector<uint64_t> counts_;

  // Registers as written
  AddressMap map_ = AddressMap::defaults();
  unsigned mode_ = 1;
  unsigned bypass_limit_ = 8;
  unsigned min_read_batch_ = 16;
  unsigned max_write_batch_ = 32;
  unsigned wq_low_ = 16;
  unsigned wq_high_ = 48;
  unsigned qos_high_ = 8;
  uint64_t mode_changed_ = 0;
  bool init_started_ = false;
  bool init_by_register_ = false;
  bool init_done_ = false;
  bool sr_requested_ = false;
  uint64_t sr_request_cycle_ = 0;
  bool sr_traffic_ = false;
  bool sr_window_closed_ = false;
  bool all_bank_ = false;
  uint64_t last_rfm_cycle_ = 0;

  // Ports
  std::unordered_map<uint64_t, ReadBeat> reads_;                 // OKAY read beats between AR and R
  std::unordered_map<uint32_t, std::vector<uint64_t>> unissued_; // location -> read beats in AR order
  std::set<std::pair<uint64_t, uint64_t>> oldest_[kNumPc];       // (AR, beat) of unissued read beats
  std::vector<uint64_t> victims_[kNumPc][kNumBanks];             // unissued read beats per bank
  std::map<std::tuple<uint32_t, int, uint8_t>, unsigned> same_id_;
  std::unordered_map<uint32_t, unsigned> writes_pending_;        // W accepted, WR not yet on the DFI
  std::unordered_map<uint32_t, unsigned> partial_pending_;
  std::unordered_map<uint64_t, unsigned> page_writes_pending_;
  std::unordered_map<uint32_t, unsigned> unacknowledged_[kNumPorts];   // W accepted, B not yet
  std::unordered_map<uint32_t, uint64_t> last_b_[kNumPorts];
  std::map<uint64_t, uint64_t> aw_cycle_;                        // write burst serial -> AW cycle
  int64_t pc_writes_pending_[kNumPc] = {};
  uint64_t reads_outstanding_[kNumPorts] = {};
  uint64_t writes_outstanding_[kNumPorts] = {};
  uint64_t port_pc_reads_[kNumPorts][kNumPc] = {};
  uint64_t write_stall_[kNumPorts] = {};

  // DFI
  Bank banks_[kNumPc][kNumBanks];
  std::unordered_map<uint32_t, uint64_t> last_rd_;
  std::unordered_map<uint32_t, uint64_t> last_wr_;
  std::unordered_map<uint32_t, uint64_t> last_partial_wr_;
  int direction_[kNumPc] = {};
  unsigned batch_length_[kNumPc] = {};
  unsigned previous_read_batch_[kNumPc] = {};
  bool closed_for_idle_ = false;
  bool pdx_pending_refresh_ = false;
  bool pdx_traffic_ = false;
  uint64_t last_write_stall_cycle_ = 0;
  uint64_t last_valid_cycle_ = 0;
  int refresh_state_[kNumPc] = {};
  uint64_t column_cycle_[kNumPc] = {};
  unsigned columns_in_cycle_[kNumPc] = {};
  uint64_t dual_column_cycle_[kNumPc] = {};
};


inline const std::vector<std::string>& CoverMonitor::names() {
  static const std::vector<std::string> list(kNames, kNames + kPointCount);
  return list;
}

inline CoverMonitor::CoverMonitor(Harness& harness) : harness_(harness), counts_(kPointCount, 0) { on_reset(0); }

inline uint64_t CoverMonitor::count(const std::string& name) const {
  for (int index = 0; index < kPointCount; index++) {
    if (name == kNames[index]) return counts_[index];
  }
  return 0;
}

inline bool CoverMonitor::write(const std::string& path) const {
  std::vector<std::pair<std::string, uint64_t>> lines;
  for (int index = 0; index < kPointCount; index++) lines.emplace_back(kNames[index], counts_[index]);
  std::sort(lines.begin(), lines.end());
  FILE* file = fopen(path.c_str(), "w");
  if (!file) return false;
  for (const auto& line : lines) fprintf(file, "cover %s %llu\n", line.first.c_str(), (unsigned long long)line.second);
  return fclose(file) == 0;
}

inline bool CoverMonitor::traffic_outstanding() const {
  for (int port = 0; port < kNumPorts; port++) {
    if (reads_outstanding_[port] || writes_outstanding_[port]) return true;
  }
  return false;
}

// RESET

inline void CoverMonitor::on_reset(uint64_t) {
  if (init_done_ && traffic_outstanding()) hit(kResetMidTraffic);

  map_ = AddressMap::defaults();
  mode_ = 1;
  bypass_limit_ = 8;
  min_read_batch_ = 16;
  max_write_batch_ = 32;
  wq_low_ = 16;
  wq_high_ = 48;
  qos_high_ = 8;
  mode_changed_ = 0;
  init_started_ = false;
  init_by_register_ = false;
  init_done_ = false;
  sr_requested_ = false;
  sr_traffic_ = false;
  all_bank_ = false;
  last_rfm_cycle_ = 0;

  reads_.clear();
  unissued_.clear();
  for (auto& set : oldest_) set.clear();
  same_id_.clear();
  writes_pending_.clear();
  partial_pending_.clear();
  page_writes_pending_.clear();
  for (int port = 0; port < kNumPorts; port++) {
    unacknowledged_[port].clear();
    last_b_[port].clear();
    reads_outstanding_[port] = 0;
    writes_outstanding_[port] = 0;
    write_stall_[port] = 0;
    for (int pc = 0; pc < kNumPc; pc++) port_pc_reads_[port][pc] = 0;
  }
  for (auto& pc : victims_) {
    for (auto& list : pc) list.clear();
  }
  aw_cycle_.clear();

  for (int pc = 0; pc < kNumPc; pc++) {
    pc_writes_pending_[pc] = 0;
    direction_[pc] = 0;
    batch_length_[pc] = 0;
    previous_read_batch_[pc] = 0;
    for (auto& bank : banks_[pc]) bank = Bank();
    column_cycle_[pc] = 0;
    columns_in_cycle_[pc] = 0;
    dual_column_cycle_[pc] = 0;
  }
  last_rd_.clear();
  last_wr_.clear();
  last_partial_wr_.clear();
  closed_for_idle_ = false;
  pdx_pending_refresh_ = false;
  last_write_stall_cycle_ = 0;
  last_valid_cycle_ = 0;
  sr_window_closed_ = false;
  refresh_state_[0] = refresh_state_[1] = 0;
}

inline void CoverMonitor::on_init_done(uint64_t) { init_done_ = true; }

// PER CYCLE

inline void CoverMonitor::sample(uint64_t cycle) {
  Vsbm_top& top = harness_.top();

  // Reset release and initialization
  if (cycle == harness_.reset_release_cycle()) {
    if ((top.axi_awvalid | top.axi_wvalid | top.axi_arvalid) & 0xf) hit(kResetFirstCycleAxi);
    if (top.apb_psel) hit(kResetFirstCycleApb);
  }
  if (top.dfi_init_start && !init_started_) {
    init_started_ = true;
    hit(init_by_register_ ? kInitRegisterStart : kInitAutoStart);
  }

  // Handshake stalls
  bool write_stalled = false;
  bool any_valid = false;
  for (int port = 0; port < kNumPorts; port++) {
    unsigned bit = unsigned(port);
    bool awvalid = get_field(top.axi_awvalid, bit, 1);
    bool wvalid = get_field(top.axi_wvalid, bit, 1);
    bool arvalid = get_field(top.axi_arvalid, bit, 1);
    any_valid |= awvalid || wvalid || arvalid;
    if (get_field(top.axi_rvalid, bit, 1) && !get_field(top.axi_rready, bit, 1)) hit(kRBackpressure);
    if (get_field(top.axi_bvalid, bit, 1) && !get_field(top.axi_bready, bit, 1)) hit(kBBackpressure);
    if (!init_done_) continue;
    bool aw_stall = awvalid && !get_field(top.axi_awready, bit, 1);
    bool w_stall = wvalid && !get_field(top.axi_wready, bit, 1);
    if (aw_stall) hit(kAwStall);
    if (w_stall) hit(kWStall);
    if (arvalid && !get_field(top.axi_arready, bit, 1)) hit(kArStall);
    write_stall_[port] = (aw_stall || w_stall) ? write_stall_[port] + 1 : 0;
    write_stalled |= write_stall_[port] >= kStallCycles;
    if (get_field(top.port_urgent, bit, 1) && (arvalid || awvalid)) hit(kPortUrgent);
  }
  if (write_stalled) last_write_stall_cycle_ = cycle;
  if (any_valid) last_valid_cycle_ = cycle;

  // Data phases of both pseudo-channels
  if (((top.dfi_rddata_valid | top.dfi_wrdata_en) & 0xff) == 0xff) hit(kDfiDataAllBusy);

  bool all_mixed = true;
  for (int port = 0; port < kNumPorts; port++) all_mixed &= reads_outstanding_[port] && writes_outstanding_[port];
  if (all_mixed) hit(kAllPortsReadWrite);

  // Refresh debt as the DRAM model counts it
  const DramModel& dram = harness_.dram();
  // The controller may count one refresh more than the model, so urgency shows one step early here
  unsigned urgent = std::max(1u, harness_.refresh().postpone_limit - 1);
  unsigned near_urgent = std::max(1u, urgent - 1);
  for (int pc = 0; pc < kNumPc; pc++) {
    int state = 0;
    if (dram.refresh_running(pc)) {
      int64_t debt = dram.refresh_debt(pc);
      if (debt < 0) state = 1;
      if (debt >= 2) state = 2;
      if (debt >= int64_t(near_urgent)) state = 3;
    }
    if (state != refresh_state_[pc]) {
      if (state == 1) hit(kRefreshPulledIn);
      if (state >= 2 && refresh_state_[pc] < 2) hit(kRefreshPostponed);
      if (state == 3) hit(kRefreshUrgent);
      refresh_state_[pc] = state;
    }
  }
}

// AXI

inline void CoverMonitor::shape(const AxiAddress& address, bool write) {
  if (address.qos >= qos_high_) hit(kQosHighClass);
  if (address.len >= 128) hit(kBurstOver128);
  uint8_t resp = expected_response(address);
  if (resp != kRespOkay) {
    if (address.size > 5) {
      hit(kErrorSize);
    } else if (address.burst == 3) {
      hit(kErrorBurstType);
    } else if (address.burst == kBurstWrap && resp == kRespSlvErr) {
      hit(kErrorWrapLength);
    } else {
      hit(kErrorDecode);
    }
    return;
  }
  if (address.burst == kBurstFixed) {
    hit(write ? kWriteFixed : kReadFixed);
  } else if (address.burst == kBurstWrap) {
    hit(write ? kWriteWrap : kReadWrap);
    hit(address.len == 1 ? kWrap2 : address.len == 3 ? kWrap4 : address.len == 7 ? kWrap8 : kWrap16);
  } else {
    hit(write ? kWriteIncr : kReadIncr);
  }
  hit(kSize0 + address.size);
}

inline void CoverMonitor::on_aw(uint64_t cycle, int port, const AxiWriteBurst& burst) {
  writes_outstanding_[port]++;
  aw_cycle_[burst.serial] = cycle;
  shape(burst.address, true);
}

inline void CoverMonitor::on_w(uint64_t cycle, int port, const AxiWriteBurst& burst, int beat) {
  const AxiAddress& address = burst.address;
  if (expected_response(address) != kRespOkay) return;
  uint32_t lanes = beat_lanes(address, unsigned(beat));
  uint32_t strobe = burst.strobe[size_t(beat)] & lanes;
  if (strobe == 0) hit(kWriteNoStrobe);
  if (strobe != 0 && strobe != lanes) hit(kWritePartialStrobe);

  uint32_t location = map_.location(beat_address(address, unsigned(beat)));
  int pc = location_pc(location);
  for (int other = 0; other < kNumPorts; other++) {
    if (other == port) continue;
    auto pending = unacknowledged_[other].find(location);
    if (pending != unacknowledged_[other].end() && pending->second) hit(kWawCrossPort);
    auto acknowledged = last_b_[other].find(location);
    auto aw = aw_cycle_.find(burst.serial);
    if (acknowledged != last_b_[other].end() && aw != aw_cycle_.end() && acknowledged->second < aw->second) {
      hit(kWawOrderedByB);
    }
  }
  unacknowledged_[port][location]++;
  writes_pending_[location]++;
  if (strobe != 0xffffffffu) partial_pending_[location]++;
  page_writes_pending_[page_key(pc, location_bank(location), location_row(location))]++;
  pc_writes_pending_[pc]++;
}

inline void CoverMonitor::on_b(uint64_t cycle, int port, uint8_t, uint8_t resp, const AxiWriteBurst* burst) {
  if (writes_outstanding_[port]) writes_outstanding_[port]--;
  if (resp == kRespSlvErr) hit(kRespWriteSlverr);
  if (resp == kRespDecErr) hit(kRespWriteDecerr);
  if (!burst) return;
  aw_cycle_.erase(burst->serial);
  if (expected_response(burst->address) != kRespOkay) return;
  if (burst->address.lock && resp == kRespOkay) hit(kExclusiveOkay);
  for (unsigned beat = 0; beat <= burst->address.len; beat++) {
    uint32_t location = map_.location(beat_address(burst->address, beat));
    auto pending = unacknowledged_[port].find(location);
    if (pending != unacknowledged_[port].end() && --pending->second == 0) unacknowledged_[port].erase(pending);
    last_b_[port][location] = cycle;
  }
}

inline void CoverMonitor::on_ar(uint64_t cycle, int port, const AxiReadBurst& burst) {
  const AxiAddress& address = burst.address;
  unsigned beats = unsigned(address.len) + 1;
  reads_outstanding_[port] += beats;
  shape(address, false);
  if (expected_response(address) != kRespOkay) return;

  for (unsigned beat = 0; beat < beats; beat++) {
    ReadBeat entry;
    entry.port = port;
    entry.id = address.id;
    entry.location = map_.location(beat_address(address, beat));
    entry.ar = cycle;
    int pc = location_pc(entry.location);
    auto partial = partial_pending_.find(entry.location);
    entry.behind_partial = partial != partial_pending_.end() && partial->second > 0;
    entry.low_queue = pc_writes_pending_[pc] < int64_t(wq_low_);

    for (int other = 0; other < kNumPorts; other++) {
      if (last_b_[other].count(entry.location)) {
        hit(kRawAfterB);
        break;
      }
    }
    unsigned& same = same_id_[std::make_tuple(entry.location, port, address.id)];
    if (same) hit(kSameIdReadsOneBlock);
    same++;
    if (++port_pc_reads_[port][pc] == 64) hit(kReturnPartitionFull);

    uint64_t key = beat_key(burst.serial, beat);
    reads_[key] = entry;
    unissued_[entry.location].push_back(key);
    oldest_[pc].insert({cycle, key});
    victims_[pc][location_bank(entry.location)].push_back(key);
  }
}

inline void CoverMonitor::forget_read(uint64_t key) {
  auto found = reads_.find(key);
  if (found == reads_.end()) return;
  const ReadBeat& beat = found->second;
  int pc = location_pc(beat.location);
  oldest_[pc].erase({beat.ar, key});
  auto& list = unissued_[beat.location];
  list.erase(std::remove(list.begin(), list.end(), key), list.end());
  if (list.empty()) unissued_.erase(beat.location);
  auto& victims = victims_[pc][location_bank(beat.location)];
  victims.erase(std::remove(victims.begin(), victims.end(), key), victims.end());
}

inline bool CoverMonitor::read_waiting(int pc, int bank, uint64_t cycle) const {
  for (uint64_t key : victims_[pc][bank]) {
    auto found = reads_.find(key);
    if (found != reads_.end() && found->second.ar + kQueued <= cycle) return true;
  }
  return false;
}

// The row slot of PCc is phase 2c, so the earliest ACT after a refresh at CK n is the first cycle
// whose slot is at least tRFC later
inline void CoverMonitor::refreshed(int pc, int bank, uint64_t ck, unsigned rfc) {
  uint64_t ready = ck + rfc;
  uint64_t phase = uint64_t(2 * pc);
  banks_[pc][bank].refresh_ready = ready <= phase ? 1 : (ready - phase + 3) / 4;
}

inline void CoverMonitor::on_r(uint64_t cycle, int port, uint8_t id, const Block&, uint8_t resp, bool, const AxiReadBurst* burst,
                        int beat) {
  if (reads_outstanding_[port]) reads_outstanding_[port]--;
  if (resp == kRespSlvErr) hit(kRespReadSlverr);
  if (resp == kRespDecErr) hit(kRespReadDecerr);
  if (!burst) return;
  if (burst->address.lock && resp == kRespOkay) hit(kExclusiveOkay);
  uint64_t key = beat_key(burst->serial, unsigned(beat));
  auto found = reads_.find(key);
  if (found == reads_.end()) return;
  ReadBeat entry = found->second;
  forget_read(key);
  reads_.erase(found);

  uint32_t location = entry.location;
  int pc = location_pc(location);
  if (port_pc_reads_[port][pc]) port_pc_reads_[port][pc]--;
  auto same = same_id_.find(std::make_tuple(location, port, id));
  if (same != same_id_.end() && --same->second == 0) same_id_.erase(same);
  if (cycle - entry.ar >= kLongLatency) hit(kReadLatencyLong);

  // A read with no RD of its block between AR and R was forwarded
  auto rd = last_rd_.find(location);
  bool forwarded = rd == last_rd_.end() || rd->second < entry.ar;
  if (forwarded) {
    hit(kRawForward);
    auto wr = last_wr_.find(location);
    if (wr != last_wr_.end() && wr->second >= entry.ar) hit(kRawForwardWriteIssued);
    if (harness_.timing().rl >= kLongRl) hit(kForwardLongRl);
  }

  auto partial = last_partial_wr_.find(location);
  if (entry.behind_partial && !forwarded && partial != last_partial_wr_.end() && partial->second >= entry.ar &&
      rd->second >= partial->second) {
    hit(kRawPartialOrder);
    if (entry.low_queue) hit(kRawPartialLowQueue);
    const Timing& timing = harness_.timing();
    uint64_t turnaround = (timing.wl + 2 + timing.wtr_l + 3) / 4;
    if (rd->second <= partial->second + turnaround + 2) hit(kRawPartialReleaseAtOnce);
  }
}

// APB

inline void CoverMonitor::on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t data, bool slverr) {
  addr &= 0xffc;
  if (slverr) {
    hit(kApbError);
    bool timing = addr >= reg::kTiming && addr < reg::kTiming + 4 * reg::kTimingCount;
    bool map = addr >= reg::kMapSel && addr <= reg::kMapCtrl;
    bool table = addr >= reg::kInit && addr < reg::kInit + 8 * kInitEntries;
    if (write && init_started_ && (timing || map || table)) hit(kApbLockedWrite);
    bool row_hammer = addr == reg::kRhCtrl || addr == reg::kRhThreshold || addr == reg::kRhWindow ||
                      addr == reg::kTimingRfm;
    if (write && init_started_ && row_hammer) hit(kRhLockedWrite);
    return;
  }
  if (!write) {
    if (addr == reg::kStatus && (data & reg::kStatusInitDone)) init_done_ = true;
    if (addr == reg::kRhStatus && (data & reg::kRhStatusOverflow)) hit(kRhOverflowReported);
    return;
  }
  if (addr == reg::kRefresh) all_bank_ = data & 1;
  map_.apply_register(addr, data);
  if (addr >= reg::kInit && addr < reg::kInit + 8 * kInitEntries && !init_started_) hit(kInitCustomTable);

  switch (addr) {
    case reg::kCtrl: {
      if ((data & reg::kCtrlInitStart) && !init_started_) init_by_register_ = true;
      if (data & reg::kCtrlCntClear) hit(kCounterClear);
      if (data & reg::kCtrlCntFreeze) hit(kCounterFreeze);
      bool request = data & reg::kCtrlSrReq;
      if (request && !sr_requested_) {
        sr_request_cycle_ = cycle;
        sr_window_closed_ = false;
        uint64_t beats = 0;
        for (int port = 0; port < kNumPorts; port++) beats += reads_outstanding_[port] + writes_outstanding_[port];
        sr_traffic_ = beats >= 8;
      }
      sr_requested_ = request;
      break;
    }
    case reg::kPolicy: {
      unsigned mode = data & 3;
      if (mode != mode_ && traffic_outstanding()) hit(kModeChangeInTraffic);
      if (mode != mode_) mode_changed_ = cycle;
      mode_ = mode;
      bypass_limit_ = reg::policy_bypass_limit(data);
      break;
    }
    case reg::kWatermark:
      wq_low_ = data & 127;
      wq_high_ = (data >> 8) & 127;
      break;
    case reg::kBatch:
      min_read_batch_ = data & 127;
      max_write_batch_ = (data >> 8) & 127;
      break;
    case reg::kPortQos:
      qos_high_ = data & 15;
      break;
    default:
      break;
  }
}

// DFI

inline void CoverMonitor::close_bank(int pc, int bank_index, bool by_ap) {
  Bank& bank = banks_[pc][bank_index];
  if (bank.row < 0) return;
  bank.closed_row = bank.row;
  bank.closed_columns = bank.columns;
  bank.closed_by_ap = by_ap;
  bank.refreshed = false;
  bank.row = -1;
}

inline void CoverMonitor::on_dram_cmd(const DramCommand& command) {
  if (command.pc < 0) {
    power(command);
  } else if (command.op == DramOp::kRd || command.op == DramOp::kWr) {
    column(command);
  } else {
    row(command);
  }
}

inline void CoverMonitor::power(const DramCommand& command) {
  switch (command.op) {
    case DramOp::kPde:
      hit(kPowerDownEntry);
      if (last_rfm_cycle_ && command.cycle <= last_rfm_cycle_ + kRfmBeforeEntry) hit(kRfmBeforePowerEntry);
      if (closed_for_idle_) hit(kPdPagesOpen);
      break;
    case DramOp::kPdx:
      hit(kPowerDownExit);
      if (traffic_outstanding() || last_valid_cycle_ + 8 >= command.cycle) {
        hit(kPdExitAccess);
      } else {
        pdx_pending_refresh_ = true;
      }
      break;
    case DramOp::kSre:
      hit(kSrEntry);
      if (last_rfm_cycle_ && command.cycle <= last_rfm_cycle_ + kRfmBeforeEntry) hit(kRfmBeforePowerEntry);
      if (sr_requested_ && sr_traffic_) hit(kSrUnderTraffic);
      sr_traffic_ = false;
      sr_window_closed_ = true;
      break;
    case DramOp::kSrx:
      hit(kSrExit);
      break;
    default:
      break;
  }
}

inline void CoverMonitor::row(const DramCommand& command) {
  int pc = command.pc;
  Bank* banks = banks_[pc];
  bool after_init = harness_.dram().init_table_done();
  switch (command.op) {
    case DramOp::kAct: {
      Bank& bank = banks[command.bank];
      if (bank.closed_row == command.row && bank.closed_columns >= 2 && bank.refreshed) hit(kRefreshMidRun);
      if (bank.closed_row == command.row && bank.closed_by_ap && !bank.refreshed) hit(kRunEndReopen);
      bank.conflict_act = bank.pre_with_write_hits && bank.closed_row != command.row;
      bank.pre_with_write_hits = false;
      if (bank.late_hit && bank.closed_row == command.row) hit(kApCloseNewHit);
      bank.late_hit = false;
      if (bank.refresh_ready && command.cycle <= bank.refresh_ready + 1) hit(kActAfterRefresh);
      bank.refresh_ready = 0;
      bank.closed_by_pre = false;
      bank.act_cycle = command.cycle;
      bank.row = command.row;
      bank.columns = 0;
      bank.last_direction = 0;
      closed_for_idle_ = false;
      pdx_pending_refresh_ = false;
      break;
    }
    case DramOp::kPre: {
      Bank& bank = banks[command.bank];
      if (bank.row >= 0) {
        bank.closed_by_pre = true;
        auto pending = page_writes_pending_.find(page_key(pc, command.bank, bank.row));
        if (mode_ == reg::kModeAdaptive && pending != page_writes_pending_.end() && pending->second) {
          hit(kPreWithWriteHits);
          bank.pre_with_write_hits = true;
        }
        closed_for_idle_ = true;
      }
      close_bank(pc, command.bank, false);
      break;
    }
    case DramOp::kPrea:
      for (int index = 0; index < kNumBanks; index++) {
        if (banks[index].row >= 0) closed_for_idle_ = true;
        close_bank(pc, index, false);
      }
      break;
    case DramOp::kRefPb:
      if (after_init && read_waiting(pc, command.bank, command.cycle)) hit(kRefreshWithWaitingRead);
      refreshed(pc, command.bank, command.ck, harness_.timing().rfc_pb);
      banks[command.bank].refreshed = true;
      banks[command.bank].late_hit = false;
      if (after_init) hit(kRefreshPerBank);
      if (pdx_pending_refresh_) hit(kPdExitRefresh);
      pdx_pending_refresh_ = false;
      if (banks[command.bank].rfm_cycle && command.cycle <= banks[command.bank].rfm_cycle + kRfmNear) {
        hit(kRfmNearRefresh);
      }
      banks[command.bank].refpb_cycle = command.cycle;
      break;
    case DramOp::kRfm: {
      Bank& bank = banks[command.bank];
      hit(kRfmIssued);
      if (bank.closed_by_pre) hit(kRfmClosesOpenPage);
      if (bank.refpb_cycle && command.cycle <= bank.refpb_cycle + kRfmNear) hit(kRfmNearRefresh);
      if (all_bank_) hit(kRfmAllBankMode);
      bank.rfm_cycle = command.cycle;
      last_rfm_cycle_ = command.cycle;
      closed_for_idle_ = false;
      break;
    }
    case DramOp::kRefAb: {
      bool waiting = false;
      for (int index = 0; index < kNumBanks; index++) {
        waiting |= read_waiting(pc, index, command.cycle);
        close_bank(pc, index, false);
        refreshed(pc, index, command.ck, harness_.timing().rfc_ab);
        banks[index].refreshed = true;
        banks[index].late_hit = false;
      }
      if (after_init && waiting) hit(kRefreshWithWaitingRead);
      if (after_init) hit(kRefreshAllBank);
      if (pdx_pending_refresh_) hit(kPdExitRefresh);
      pdx_pending_refresh_ = false;
      break;
    }
    default:
      break;
  }
}

inline void CoverMonitor::column(const DramCommand& command) {
  int pc = command.pc;
  Bank& bank = banks_[pc][command.bank];
  int direction = command.op == DramOp::kRd ? kRead : kWrite;
  closed_for_idle_ = false;
  pdx_pending_refresh_ = false;
  if (bank.row < 0) return;   // the DRAM model flags it

  // Two columns of one pseudo-channel in each of two consecutive cycles
  if (command.cycle != column_cycle_[pc]) {
    column_cycle_[pc] = command.cycle;
    columns_in_cycle_[pc] = 0;
  }
  if (++columns_in_cycle_[pc] == 2) {
    if (dual_column_cycle_[pc] && dual_column_cycle_[pc] + 1 == command.cycle) hit(kDualColumnConsecutive);
    dual_column_cycle_[pc] = command.cycle;
  }
  if (bank.columns == 0 && command.cycle == bank.act_cycle + 1) hit(kActColumnNextCycle);
  bool after_hit = bank.columns >= 1 && bank.last_column_hit && bank.last_column_cycle + 1 == command.cycle;
  bank.last_column_hit = bank.columns >= 1;
  bank.last_column_cycle = command.cycle;

  uint32_t location = uint32_t(pc) << 24 | uint32_t(command.bank) << 20 | uint32_t(bank.row) << 5 |
                      uint32_t(command.col);

  // Page policy
  if (bank.columns >= 1) {
    hit(direction == kRead ? kPageHitRead : kPageHitWrite);
    if (direction == kRead && last_write_stall_cycle_ + 1 >= command.cycle && init_done_) hit(kWriteStallReadHits);
  }
  if (bank.columns + 1 == 16) hit(kPageRun16);
  if (direction_[pc] && direction != direction_[pc] && bank.last_direction && bank.last_direction != direction) {
    hit(kSwitchPageHit);
  }
  if (bank.columns == 0 && bank.conflict_act && direction == kRead) hit(kPreConflictRead);
  bank.conflict_act = false;
  if (command.cycle >= mode_changed_ + kModeSettle) {
    hit(mode_ == reg::kModeClosed ? kModeClosed : mode_ == reg::kModeOpen ? kModeOpen : kModeAdaptive);
  }

  // Batches, seen as runs of one direction
  if (direction != direction_[pc]) {
    if (direction == kWrite && direction_[pc] == kRead && previous_read_batch_[pc]) {
      unsigned reads = batch_length_[pc];
      if (reads < min_read_batch_) hit(kReadBatchShort);
      if (reads >= min_read_batch_ && reads <= min_read_batch_ + 3) hit(kReadBatchMin);
    }
    if (direction == kRead && direction_[pc] == kWrite) {
      if (batch_length_[pc] == max_write_batch_) hit(kWriteBatchMax);
      previous_read_batch_[pc] = 1;   // a write batch came before the next read batch
    }
    direction_[pc] = direction;
    batch_length_[pc] = 0;
  }
  batch_length_[pc]++;

  if (direction == kRead) {
    if (pc_writes_pending_[pc] >= int64_t(wq_high_)) hit(kWriteSaturatedRead);
    last_rd_[location] = command.cycle;
    if (sr_requested_ && !sr_window_closed_) {
      auto partial = last_partial_wr_.find(location);
      if (partial != last_partial_wr_.end() && partial->second >= sr_request_cycle_) hit(kSrDrainRaw);
    }

    // The RD belongs to the oldest unissued read beat of its block, which gives the smallest count the
    // DFI allows for the beats it passes
    auto beats = unissued_.find(location);
    if (beats != unissued_.end() && !beats->second.empty()) {
      uint64_t key = beats->second.front();
      ReadBeat issued = reads_[key];
      forget_read(key);
      bool bypass = false;
      for (uint64_t victim_key : victims_[pc][command.bank]) {
        ReadBeat& victim = reads_[victim_key];
        if (location_row(victim.location) == bank.row || issued.ar < victim.ar + 8) continue;
        bypass = true;
        if (++victim.passed != bypass_limit_) continue;
        hit(kBypassSaturated);
        for (uint64_t other_key : victims_[pc][command.bank]) {
          const ReadBeat& other = reads_[other_key];
          if (location_row(other.location) == bank.row && other.ar >= victim.ar + 8 &&
              other.ar + kHitWaiting <= command.cycle) {
            hit(kBypassLimitHitsWaiting);
            break;
          }
        }
        if (bypass_limit_ == 1) hit(kBypassLimit1);
        if (bypass_limit_ == 4) hit(kBypassLimit4);
        if (bypass_limit_ == 8) hit(kBypassLimit8);
        if (bypass_limit_ == 15) hit(kBypassLimit15);
        if (!oldest_[pc].empty()) {
          const ReadBeat& oldest = reads_[oldest_[pc].begin()->second];
          if (location_bank(oldest.location) != command.bank) hit(kBypassOldestOtherBank);
        }
      }
      if (bypass && after_hit) hit(kBypassConsecutiveHits);
    }
  } else {
    last_wr_[location] = command.cycle;
    auto pending = writes_pending_.find(location);
    if (pending != writes_pending_.end() && --pending->second == 0) writes_pending_.erase(pending);
    auto page = page_writes_pending_.find(page_key(pc, command.bank, bank.row));
    if (page != page_writes_pending_.end() && --page->second == 0) page_writes_pending_.erase(page);
    if (pc_writes_pending_[pc] > 0) pc_writes_pending_[pc]--;
  }

  bank.columns++;
  bank.last_direction = direction;
  if (command.ap) {
    bank.late_hit = false;
    for (uint64_t key : victims_[pc][command.bank]) {
      const ReadBeat& waiting = reads_[key];
      if (location_row(waiting.location) == bank.row && waiting.ar + kLateArrival >= command.cycle) bank.late_hit = true;
    }
    close_bank(pc, command.bank, true);
  }
}

inline void CoverMonitor::on_dram_data(uint64_t, int pc, int bank, int row, int col, bool write, const Block&, uint32_t mask) {
  if (!write || mask == 0xffffffffu) return;
  uint32_t location = uint32_t(pc) << 24 | uint32_t(bank) << 20 | uint32_t(row) << 5 | uint32_t(col);
  auto partial = partial_pending_.find(location);
  if (partial != partial_pending_.end() && --partial->second == 0) partial_pending_.erase(partial);
  auto wr = last_wr_.find(location);
  if (wr != last_wr_.end()) last_partial_wr_[location] = wr->second;
}

}  // namespace sbm
