#include "types.h"

namespace sbm {

const char* dram_op_name(DramOp op) {
  switch (op) {
    case DramOp::kAct: return "ACT";
    case DramOp::kPre: return "PRE";
    case DramOp::kPrea: return "PREA";
    case DramOp::kRefPb: return "REFPB";
    case DramOp::kRefAb: return "REFAB";
    case DramOp::kMrs: return "MRS";
    case DramOp::kPde: return "PDE";
    case DramOp::kPdx: return "PDX";
    case DramOp::kSre: return "SRE";
    case DramOp::kSrx: return "SRX";
    case DramOp::kRd: return "RD";
    case DramOp::kWr: return "WR";
    case DramOp::kRfm: return "RFM";
  }
  return "?";
}

// TIMING SET

namespace {
unsigned Timing::*const kTimingFields[Timing::kCount] = {
    &Timing::rcd,   &Timing::rp,    &Timing::ras,   &Timing::rc,     &Timing::rrd_s,  &Timing::rrd_l,
    &Timing::faw,   &Timing::ccd_s, &Timing::ccd_l, &Timing::wtr_s,  &Timing::wtr_l,  &Timing::rtp,
    &Timing::wr,    &Timing::rl,    &Timing::wl,    &Timing::rtw,    &Timing::refi,   &Timing::rfc_ab,
    &Timing::rfc_pb, &Timing::xp,   &Timing::xs,    &Timing::cke,    &Timing::mrd};

const char* const kTimingNames[Timing::kCount] = {
    "tRCD", "tRP",  "tRAS", "tRC",  "tRRD_S", "tRRD_L", "tFAW",   "tCCD_S", "tCCD_L", "tWTR_S", "tWTR_L", "tRTP",
    "tWR",  "RL",   "WL",   "tRTW", "tREFI",  "tRFCab", "tRFCpb", "tXP",    "tXS",    "tCKE",   "tMRD"};

const unsigned kTimingDefaults[Timing::kCount] = {20, 20, 48, 68, 4,    6,   24,  2,   4,  4,  12, 8,
                                                  24, 24, 8,  20, 5616, 504, 230, 12, 520, 8, 12};
}  // namespace

unsigned& Timing::at(int index) { return this->*kTimingFields[index]; }
unsigned Timing::at(int index) const { return this->*kTimingFields[index]; }
const char* Timing::name(int index) { return kTimingNames[index]; }

Timing Timing::defaults() {
  Timing timing{};
  for (int index = 0; index < kCount; index++) timing.at(index) = kTimingDefaults[index];
  return timing;
}

// INIT TABLE

InitTable default_init_table() {
  InitTable table{};
  auto set = [&](int entry, uint8_t command, uint8_t bank, uint16_t wait_ck, bool last) {
    table[entry].command = command;
    table[entry].pc_mask = 3;
    table[entry].bank = bank;
    table[entry].wait_ck = wait_ck;
    table[entry].last = last;
  };
  set(0, 0, 0, 16, false);
  set(1, 3, 0, 20, false);
  for (int mr = 0; mr < 4; mr++) set(2 + mr, 6, uint8_t(mr), 12, false);
  set(6, 5, 0, 504, false);
  set(7, 5, 0, 504, true);
  return table;
}

}  // namespace sbm
