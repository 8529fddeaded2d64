#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "types.h"

namespace sbm {

// DFI SIGNALS, ONE CONTROLLER CYCLE
struct DfiOut {
  bool reset_n = false;
  bool cke = false;
  bool init_start = false;
  uint8_t row_cmd[kNumPhases] = {};
  uint8_t row_bank[kNumPhases] = {};
  uint16_t row_addr[kNumPhases] = {};
  uint8_t col_cmd[kNumPhases] = {};
  uint8_t col_bank[kNumPhases] = {};
  uint8_t col_addr[kNumPhases] = {};
  bool col_ap[kNumPhases] = {};
  bool wrdata_en[kNumPc][kNumPhases] = {};
  uint8_t wrdata[kNumPc][kNumPhases][kPhaseBytes] = {};
  uint16_t wrdata_mask[kNumPc][kNumPhases] = {};
};

struct DfiIn {
  bool init_complete = false;
  bool rddata_valid[kNumPc][kNumPhases] = {};
  uint8_t rddata[kNumPc][kNumPhases][kPhaseBytes] = {};
  bool rddata_ecc_valid[kNumPc][kNumPhases] = {};   // check bits returned, in ECC mode only
  uint16_t rddata_ecc[kNumPc][kNumPhases] = {};
};

// Row and column command encodings on the DFI
enum RowCmd : uint8_t {
  kRowNop = 0, kRowAct = 1, kRowPre = 2, kRowPrea = 3, kRowRefPb = 4, kRowRefAb = 5, kRowMrs = 6,
  kRowPde = 7, kRowPdx = 8, kRowSre = 9, kRowSrx = 10, kRowRfm = 11
};
enum ColCmd : uint8_t { kColNop = 0, kColRd = 1, kColWr = 2 };

// Mode-register bit that puts the device in ECC mode, written by this entry of the default table
constexpr int kEccModeRegister = 3;
constexpr int kEccModeBit = 0;
constexpr int kEccInitEntry = 5;

class DramModel {
 public:
  using Reporter = std::function<void(const std::string& text)>;
  using CommandHook = std::function<void(const DramCommand& command)>;
  using DataHook = std::function<void(uint64_t cycle, int pc, int bank, int row, int col, bool write,
                                      const Block& data, uint32_t mask)>;

  struct Counters {
    uint64_t activates = 0;
    uint64_t precharges = 0;      // PRE, PREA banks closed and auto-precharges
    uint64_t reads = 0;
    uint64_t writes = 0;
    uint64_t data_phases = 0;     // data phases booked by RD and WR commands, two each
    uint64_t dfi_busy_phases = 0; // DFI phases with dfi_rddata_valid or dfi_wrdata_en high
    uint64_t refresh_per_bank = 0;
    uint64_t refresh_all_bank = 0;
    uint64_t rfm = 0;
    uint64_t activates_bank[kNumBanks] = {};
    uint64_t hits_bank[kNumBanks] = {};     // columns that are not the first since the bank's ACT
  };

  explicit DramModel(uint64_t seed);

  void configure(const Timing& timing, const RefreshConfig& refresh, const InitTable& table);
  const Timing& timing() const { return timing_; }
  const RefreshConfig& refresh() const { return refresh_; }
  void configure_row_hammer(const RowHammerConfig& config) { row_hammer_ = config; }
  const RowHammerConfig& row_hammer() const { return row_hammer_; }
  void set_reporter(Reporter reporter) { reporter_ = std::move(reporter); }
  void set_command_hook(CommandHook hook) { command_hook_ = std::move(hook); }
  void set_data_hook(DataHook hook) { data_hook_ = std::move(hook); }
  void set_init_delay(unsigned min_cycles, unsigned max_cycles);
  void set_read_delay(int ck);      // PHY delay D, negative draws 0 to 8 at every reset
  void set_refresh_check(bool enable) { refresh_check_ = enable; }

  // One controller cycle: consume the DFI outputs, drive the PHY inputs
  void cycle(uint64_t cycle, const DfiOut& out, DfiIn& in);

  // Backdoor
  Block peek(int pc, int bank, int row, int col) const;
  void poke(int pc, int bank, int row, int col, const Block& data);
  size_t blocks_stored() const { return store_.size(); }

  // ECC mode, entered by the mode-register bit of the specification. Check bits are stored beside
  // the data and read zero in a block never written since reset.
  bool ecc_mode() const { return ecc_mode_; }
  uint32_t peek_check(int pc, int bank, int row, int col) const;
  void poke_check(int pc, int bank, int row, int col, uint32_t checks);
  // Flips stored bits until the block is next written: data_xor over the 32 bytes, check_xor over
  // the four check bytes (word w at bits 8w+7 to 8w)
  void flip(int pc, int bank, int row, int col, const Block& data_xor, uint32_t check_xor);
  // The next write of the pseudo-channel must carry the encoding of its data XOR this pattern
  void expect_check_xor(int pc, uint32_t pattern);
  bool check_xor_pending(int pc) const { return !check_xor_[pc].empty(); }
  // Writes of this block must carry the poison pattern in the words of word_mask, until cleared
  void expect_poison(int pc, int bank, int row, int col, unsigned word_mask);
  uint64_t ecc_writes_checked() const { return ecc_writes_checked_; }
  uint64_t ecc_writes_altered() const { return ecc_writes_altered_; }

  bool data_in_flight() const;
  bool initialized() const { return cke_seen_; }
  bool in_power_down() const { return power_ == Power::kPowerDown; }
  bool in_self_refresh() const { return power_ == Power::kSelfRefresh; }
  int read_delay() const { return read_delay_; }

  const Counters& counters(int pc) const { return counters_[pc]; }
  void clear_counters();
  uint64_t violations() const { return violations_; }
  const std::map<std::string, uint64_t>& rule_counts() const { return rule_counts_; }
  bool init_table_done() const { return init_entry_ >= kInitEntries; }
  bool refresh_running(int pc) const { return channel_[pc].schedule_running; }
  int64_t refresh_debt(int pc) const { return channel_[pc].intervals - channel_[pc].refreshes; }
  int64_t refresh_start(int pc) const { return channel_[pc].t0; }   // T0 of the running schedule
  int64_t refreshes_counted(int pc) const { return channel_[pc].refreshes; }
  uint16_t refresh_round(int pc) const { return channel_[pc].round; }   // banks refreshed in the round
  int64_t max_refresh_debt() const { return max_debt_; }
  int64_t min_refresh_debt() const { return min_debt_; }

  // Row disturbance: neighbour ACTs at distance 1 and 2 since each row's last refresh, checked
  // against B(e) while RH_CTRL.EN is set
  static constexpr int kBlastRadius = 2;
  static constexpr int kRowsPerRefresh = 4;
  uint64_t disturbance(int pc, int bank, int row) const;
  uint64_t disturbance_bound(int64_t elapsed_ck) const;
  int64_t last_refresh(int pc, int bank, int row) const;    // CK of the row's last refresh or DRAM reset
  int refresh_counter(int pc, int bank) const { return channel_[pc].refresh_row[bank]; }
  uint64_t max_disturbance() const { return max_disturbance_; }
  uint64_t max_disturbance_bound() const { return max_disturbance_bound_; }   // B(e) at that count
  double max_disturbance_ratio() const { return max_ratio_; }                // largest count / B(e)
  uint64_t disturbance_violations() const { return disturbance_violations_; }

 private:
  enum class State { kIdle, kActive, kPrecharging, kRefreshing };
  enum class Power { kActive, kPowerDown, kSelfRefresh };

  static constexpr int64_t kNever = -(int64_t(1) << 40);

  struct Bank {
    State state = State::kIdle;
    int row = 0;
    int64_t act = kNever;          // last ACT
    int64_t idle_at = kNever;      // end of tRP or tRFC
    int64_t last_read = kNever;
    int64_t last_write_end = kNever;
    bool column_since_activate = false;
    const char* busy_rule = "tRFC";   // rule of the Refreshing state
  };

  struct Pending {                 // a column's data on the bus
    int64_t first_ck;
    int pc, bank, row, col;
    bool write;
    Block data;
    uint32_t mask;                 // 1 = byte written
    uint32_t check = 0;            // check bits in ECC mode
    bool ecc = false;
    bool fetch = false;            // read data still to be taken from the array
  };

  struct Channel {                 // one pseudo-channel
    Bank banks[kNumBanks];
    std::deque<int64_t> activate_window;   // last four ACT or REFPB
    int64_t last_read = kNever;
    int64_t last_write_end_group[kNumBankGroups] = {kNever, kNever, kNever, kNever};
    int64_t last_column_group[kNumBankGroups] = {kNever, kNever, kNever, kNever};
    int64_t last_activate_bank[kNumBanks];
    int64_t busy_until = kNever;   // tRFCab, tMRD
    const char* busy_rule = "";
    std::deque<Pending> writes;    // waiting for their data phases
    std::deque<Pending> reads;     // data owed to the controller, in command order
    std::map<int64_t, int> bus;    // CK -> data owner, for overlap checks
    // Refresh schedule
    bool schedule_running = false;
    int64_t t0 = 0;
    int64_t next_boundary = 0;
    int64_t intervals = 0;
    int64_t refreshes = 0;
    uint16_t round = 0;            // banks refreshed in the current per-bank round
    bool refresh_all_bank_cycle = false;
    int refresh_row[kNumBanks] = {};   // next row of the refresh counter
  };

  struct Disturbance {
    uint64_t count = 0;
    int64_t since = 0;             // last refresh of the row
  };

  void report(uint64_t cycle, int64_t ck, int pc, const char* command, const char* rule,
              const std::string& text);
  void reset_state();
  void row_command(uint64_t cycle, int phase, uint8_t code, int bank, int addr);
  void column_command(uint64_t cycle, int phase, uint8_t code, int bank, int col, bool ap);
  void power_command(uint64_t cycle, uint8_t code);
  bool check_any(uint64_t cycle, int64_t ck, int pc, const char* name);
  void settle(Channel& channel, int64_t ck);
  void close_bank(Channel& channel, int bank, int64_t point);
  void write_data(uint64_t cycle, const DfiOut& out);
  void check_ecc_write(uint64_t cycle, const Pending& write);
  void fetch_read_data();
  void read_data(uint64_t cycle, DfiIn& in);
  bool init_command(uint64_t cycle, const DfiOut& out);
  void advance_init_table();
  void start_schedule(int64_t t0);
  void refresh_tick(uint64_t cycle, int64_t ck);
  void refresh_issued(uint64_t cycle, int64_t ck, int pc, int bank);
  int64_t refresh_interval() const;
  void refresh_rows(int pc, int bank, int64_t ck);
  void refresh_around(int pc, int bank, int row, int64_t ck);
  void disturb(uint64_t cycle, int64_t ck, int pc, int bank, int row);
  uint64_t key(int pc, int bank, int row, int col) const;

  std::mt19937_64 rng_;
  Timing timing_;
  RefreshConfig refresh_;
  RowHammerConfig row_hammer_;
  InitTable init_table_;
  Reporter reporter_;
  CommandHook command_hook_;
  DataHook data_hook_;

  Channel channel_[kNumPc];
  std::unordered_map<uint64_t, Block> store_;
  std::unordered_map<uint64_t, uint32_t> check_store_;
  Counters counters_[kNumPc];

  bool ecc_mode_ = false;
  std::deque<uint32_t> check_xor_[kNumPc];
  std::unordered_map<uint64_t, unsigned> poison_;   // block key -> words that carry poison
  uint64_t ecc_writes_checked_ = 0;
  uint64_t ecc_writes_altered_ = 0;

  bool reset_n_ = false;
  bool cke_ = false;
  bool cke_seen_ = false;
  int64_t cke_rise_ = kNever;
  Power power_ = Power::kActive;
  int64_t power_entry_ = kNever;
  int64_t power_exit_ = kNever;
  Power last_exit_ = Power::kActive;

  bool init_start_seen_ = false;
  bool init_start_dropped_ = false;
  uint64_t init_complete_first_ = 0;
  uint64_t init_complete_at_ = 0;
  bool init_complete_ = false;
  unsigned init_min_ = 8;
  unsigned init_max_ = 64;
  int read_delay_setting_ = -1;
  int read_delay_ = 0;
  bool refresh_check_ = true;

  int init_entry_ = 0;             // next table entry expected on the DFI
  int64_t init_anchor_ = 0;        // CK from which the next entry's waits count
  int64_t schedule_anchor_ = 0;    // the same from the entry's last command, for T0

  uint64_t violations_ = 0;
  std::map<std::string, uint64_t> rule_counts_;
  int64_t max_debt_ = 0;
  int64_t min_debt_ = 0;

  // Rows with a count, or refreshed by RFM since the refresh counter last passed them
  std::unordered_map<int, Disturbance> disturbance_[kNumPc][kNumBanks];
  std::vector<int64_t> counter_refresh_[kNumPc][kNumBanks];   // per group of four rows
  int64_t dram_reset_ck_ = 0;
  uint64_t max_disturbance_ = 0;
  uint64_t max_disturbance_bound_ = 0;
  double max_ratio_ = 0.0;
  uint64_t disturbance_violations_ = 0;
};

}  // namespace sbm
