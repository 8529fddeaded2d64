#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace sbm {

// SIZES
constexpr int kNumPorts = 4;
constexpr int kNumPc = 2;
constexpr int kNumPhases = 4;
constexpr int kNumBanks = 16;
constexpr int kNumBankGroups = 4;
constexpr int kNumRows = 1 << 15;
constexpr int kNumCols = 32;
constexpr int kBlockBytes = 32;
constexpr int kPhaseBytes = 16;
constexpr int kIdCount = 64;

using Block = std::array<uint8_t, kBlockBytes>;

inline int bank_group(int bank) { return bank >> 2; }

// AXI
enum AxiBurstType : uint8_t { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2 };
enum AxiResp : uint8_t { kRespOkay = 0, kRespExOkay = 1, kRespSlvErr = 2, kRespDecErr = 3 };

struct AxiAddress {
  uint8_t id = 0;
  uint32_t addr = 0;
  uint8_t len = 0;    // beats minus one
  uint8_t size = 5;   // log2 bytes per beat
  uint8_t burst = kBurstIncr;
  bool lock = false;
  uint8_t qos = 0;
};

struct AxiWriteBurst {
  uint64_t serial = 0;  // set by the master when queued, unique per run
  AxiAddress address;
  std::vector<Block> data;        // one entry per beat, lane j is byte j of the bus
  std::vector<uint32_t> strobe;   // one entry per beat
  bool last_override = false;     // drive WLAST from last_pattern instead of the beat count
  std::vector<bool> last_pattern;
};

struct AxiReadBurst {
  uint64_t serial = 0;
  AxiAddress address;
};

// DRAM COMMANDS
enum class DramOp : uint8_t { kAct, kPre, kPrea, kRefPb, kRefAb, kMrs, kPde, kPdx, kSre, kSrx, kRd, kWr, kRfm };

const char* dram_op_name(DramOp op);

struct DramCommand {
  uint64_t cycle = 0;
  uint64_t ck = 0;    // 4 * cycle + phase
  int phase = 0;
  int pc = 0;         // -1 for channel-wide power commands
  DramOp op = DramOp::kAct;
  int bank = 0;
  int row = 0;        // ACT and RFM row, MRS opcode
  int col = 0;
  bool ap = false;
};

// TIMING SET, IN CK
// Fields are in the order of the TIMING registers, so at(i) is register TIMING[i].
struct Timing {
  unsigned rcd, rp, ras, rc, rrd_s, rrd_l, faw, ccd_s, ccd_l, wtr_s, wtr_l, rtp, wr;
  unsigned rl, wl, rtw, refi, rfc_ab, rfc_pb, xp, xs, cke, mrd;
  static constexpr int kCount = 23;
  unsigned& at(int index);
  unsigned at(int index) const;
  static const char* name(int index);
  static Timing defaults();
};

// REFRESH REGISTER
struct RefreshConfig {
  bool all_bank = false;
  unsigned postpone_limit = 8;
  unsigned pullin_limit = 4;
  static RefreshConfig defaults() { return RefreshConfig(); }
};

// ROW-HAMMER REGISTERS
// RH_CTRL, RH_THRESHOLD, RH_WINDOW and tRFM (TIMING[23]), at their reset values
struct RowHammerConfig {
  bool enable = true;
  bool overflow_irq = false;
  unsigned threshold = 10500;
  unsigned window = 8192;      // in tREFI
  unsigned rfm = 230;          // tRFM in CK
  static RowHammerConfig defaults() { return RowHammerConfig(); }
};

// INIT TABLE ENTRY
struct InitEntry {
  uint8_t command = 0;    // row command value: NOP, PREA, REFAB or MRS
  uint8_t pc_mask = 0;
  uint8_t bank = 0;       // mode register number
  bool last = false;
  uint16_t addr = 0;      // MRS opcode
  uint16_t wait_ck = 0;
};

constexpr int kInitEntries = 16;
using InitTable = std::array<InitEntry, kInitEntries>;
InitTable default_init_table();

}  // namespace sbm
