#include <string>
#include <vector>

#include "traffic.h"

#include "../../sw/sbm_regs.h"

namespace sbm {
namespace {

// REGISTER HEADER AGAINST THE REGISTER TABLE
// Every field of the register table is typed in below with its offset, bits, reset and access, next
// to the name the software header gives it. Offsets and masks are compared as numbers, the reset
// values are read at the header's offsets before initialization, and every writable register is
// written and read back through the header's names. A disagreement with the table fails the header.

enum class Access { kRo, kRw, kW1, kW1c };

struct Field {
  std::string name;
  uint32_t offset;          // from the register table
  unsigned lsb, width;      // from the register table
  uint32_t reset;           // field value after reset
  Access access;
  uint32_t header_offset;   // from the header
  uint32_t header_mask;     // from the header
};

uint32_t bits(unsigned lsb, unsigned width) {
  return width >= 32 ? 0xffffffffu : ((1u << width) - 1) << lsb;
}

// Register table values, each read off the specification
constexpr uint32_t kTimingReset[24] = {20, 20, 48, 68, 4, 6, 24, 2, 4, 4, 12, 8, 24, 24, 8, 20, 5616, 504, 230, 12,
                                       520, 8, 12, 230};
constexpr unsigned kTimingBits[24] = {8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 16, 10, 10, 8, 10, 8, 8, 10};
constexpr uint32_t kMapSelReset[7] = {0x08070600, 0x03020109, 0x0B0A0504, 0x0F0E0D0C, 0x13121110, 0x17161514,
                                      0x00000018};
constexpr uint32_t kMapHashReset[4] = {0, 0x7fff, 0, 0};
constexpr uint32_t kInitWord0Reset[16] = {0x30, 0x33, 0x36, 0x136, 0x236, 0x336, 0x35, 0x1035};
constexpr uint32_t kInitWaitReset[16] = {16, 20, 12, 12, 12, 12, 504, 504};

std::vector<Field> register_table() {
  std::vector<Field> table;
  auto add = [&](const std::string& name, uint32_t offset, unsigned lsb, unsigned width, uint32_t reset,
                 Access access, uint32_t header_offset, uint32_t header_mask) {
    table.push_back({name, offset, lsb, width, reset, access, header_offset, header_mask});
  };

  add("ID.ID", 0x000, 0, 32, 0x53420100, Access::kRo, SBM_ID, 0xffffffffu);
  add("CTRL.INIT_START", 0x004, 0, 1, 0, Access::kW1, SBM_CTRL, SBM_CTRL_INIT_START);
  add("CTRL.SR_REQ", 0x004, 1, 1, 0, Access::kRw, SBM_CTRL, SBM_CTRL_SR_REQ);
  add("CTRL.CNT_CLEAR", 0x004, 2, 1, 0, Access::kW1, SBM_CTRL, SBM_CTRL_CNT_CLEAR);
  add("CTRL.CNT_FREEZE", 0x004, 3, 1, 0, Access::kRw, SBM_CTRL, SBM_CTRL_CNT_FREEZE);
  add("STATUS.INIT_STARTED", 0x008, 0, 1, 0, Access::kRo, SBM_STATUS, SBM_STATUS_INIT_STARTED);
  add("STATUS.INIT_DONE", 0x008, 1, 1, 0, Access::kRo, SBM_STATUS, SBM_STATUS_INIT_DONE);
  add("STATUS.PD_ACTIVE", 0x008, 2, 1, 0, Access::kRo, SBM_STATUS, SBM_STATUS_PD_ACTIVE);
  add("STATUS.SR_ACTIVE", 0x008, 3, 1, 0, Access::kRo, SBM_STATUS, SBM_STATUS_SR_ACTIVE);
  add("POLICY.MODE", 0x010, 0, 2, 1, Access::kRw, SBM_POLICY, SBM_POLICY_MODE_MASK);
  add("POLICY.BYPASS_LIMIT", 0x010, 4, 4, 8, Access::kRw, SBM_POLICY, SBM_POLICY_BYPASS_LIMIT_MASK);
  add("POLICY.HOLD", 0x010, 8, 6, 16, Access::kRw, SBM_POLICY, SBM_POLICY_HOLD_MASK);
  add("WATERMARK.WQ_LOW", 0x014, 0, 7, 16, Access::kRw, SBM_WATERMARK, SBM_WATERMARK_WQ_LOW_MASK);
  add("WATERMARK.WQ_HIGH", 0x014, 8, 7, 48, Access::kRw, SBM_WATERMARK, SBM_WATERMARK_WQ_HIGH_MASK);
  add("BATCH.MIN_READ_BATCH", 0x018, 0, 7, 16, Access::kRw, SBM_BATCH, SBM_BATCH_MIN_READ_MASK);
  add("BATCH.MAX_WRITE_BATCH", 0x018, 8, 7, 32, Access::kRw, SBM_BATCH, SBM_BATCH_MAX_WRITE_MASK);
  for (unsigned p = 0; p < 4; p++) {
    add("PORT_WEIGHT.WEIGHT_" + std::to_string(p), 0x01c, 4 * p, 4, 1, Access::kRw, SBM_PORT_WEIGHT,
        SBM_PORT_WEIGHT_MASK(p));
  }
  add("PORT_QOS.QOS_HIGH", 0x020, 0, 4, 8, Access::kRw, SBM_PORT_QOS, SBM_PORT_QOS_HIGH_MASK);
  add("REFRESH.ALL_BANK", 0x024, 0, 1, 0, Access::kRw, SBM_REFRESH, SBM_REFRESH_ALL_BANK);
  add("REFRESH.POSTPONE_LIMIT", 0x024, 8, 5, 8, Access::kRw, SBM_REFRESH, SBM_REFRESH_POSTPONE_MASK);
  add("REFRESH.PULLIN_LIMIT", 0x024, 16, 5, 4, Access::kRw, SBM_REFRESH, SBM_REFRESH_PULLIN_MASK);
  add("POWER.PD_ENABLE", 0x028, 0, 1, 1, Access::kRw, SBM_POWER, SBM_POWER_PD_ENABLE);
  add("POWER.PD_IDLE", 0x028, 16, 16, 256, Access::kRw, SBM_POWER, SBM_POWER_PD_IDLE_MASK);
  for (unsigned i = 0; i < 24; i++) {
    add("TIMING[" + std::to_string(i) + "].VALUE", 0x040 + 4 * i, 0, kTimingBits[i], kTimingReset[i], Access::kRw,
        SBM_TIMING(i), bits(0, kTimingBits[i]));
  }
  for (unsigned k = 0; k < 7; k++) {
    for (unsigned j = 0; j < (k == 6 ? 1u : 4u); j++) {
      add("MAP_SEL[" + std::to_string(k) + "] field " + std::to_string(4 * k + j), 0x0c0 + 4 * k, 8 * j, 5,
          (kMapSelReset[k] >> (8 * j)) & 0x1f, Access::kRw, SBM_MAP_SEL(k), SBM_MAP_SEL_MASK(j));
    }
  }
  for (unsigned i = 0; i < 4; i++) {
    add("MAP_HASH[" + std::to_string(i) + "]", 0x0e0 + 4 * i, 0, 15, kMapHashReset[i], Access::kRw, SBM_MAP_HASH(i),
        SBM_MAP_HASH_MASK);
  }
  add("MAP_CTRL.HASH_EN", 0x0f0, 0, 1, 1, Access::kRw, SBM_MAP_CTRL, SBM_MAP_CTRL_HASH_EN);
  for (unsigned e = 0; e < 16; e++) {
    std::string entry = "INIT[" + std::to_string(e) + "].";
    uint32_t word0 = 0x100 + 8 * e;
    add(entry + "CMD", word0, 0, 4, kInitWord0Reset[e] & 0xf, Access::kRw, SBM_INIT_WORD0(e), SBM_INIT_CMD_MASK);
    add(entry + "PC_MASK", word0, 4, 2, (kInitWord0Reset[e] >> 4) & 3, Access::kRw, SBM_INIT_WORD0(e),
        SBM_INIT_PC_MASK_MASK);
    add(entry + "BANK", word0, 8, 4, (kInitWord0Reset[e] >> 8) & 0xf, Access::kRw, SBM_INIT_WORD0(e),
        SBM_INIT_BANK_MASK);
    add(entry + "LAST", word0, 12, 1, (kInitWord0Reset[e] >> 12) & 1, Access::kRw, SBM_INIT_WORD0(e), SBM_INIT_LAST);
    add(entry + "ADDR", word0, 16, 15, (kInitWord0Reset[e] >> 16) & 0x7fff, Access::kRw, SBM_INIT_WORD0(e),
        SBM_INIT_ADDR_MASK);
    add(entry + "WAIT_CK", word0 + 4, 0, 16, kInitWaitReset[e], Access::kRw, SBM_INIT_WORD1(e),
        SBM_INIT_WAIT_CK_MASK);
  }
  // ECC registers, with ecc_enable low. SCRUB_INTERVAL waits for the scrub engine and is left out.
  add("ECC_CTRL.EN", 0x240, 0, 1, 0, Access::kRw, SBM_ECC_CTRL, SBM_ECC_CTRL_EN);
  add("ECC_CTRL.CE_IRQ_EN", 0x240, 4, 1, 0, Access::kRw, SBM_ECC_CTRL, SBM_ECC_CTRL_CE_IRQ_EN);
  add("ECC_CTRL.UE_IRQ_EN", 0x240, 5, 1, 0, Access::kRw, SBM_ECC_CTRL, SBM_ECC_CTRL_UE_IRQ_EN);
  add("ECC_STATUS.CE", 0x244, 0, 1, 0, Access::kW1c, SBM_ECC_STATUS, SBM_ECC_STATUS_CE);
  add("ECC_STATUS.UE", 0x244, 1, 1, 0, Access::kW1c, SBM_ECC_STATUS, SBM_ECC_STATUS_UE);
  add("ECC_STATUS.LOG_VALID", 0x244, 2, 1, 0, Access::kW1c, SBM_ECC_STATUS, SBM_ECC_STATUS_LOG_VALID);
  add("ECC_LOG_ADDR.COL", 0x248, 0, 5, 0, Access::kRo, SBM_ECC_LOG_ADDR, SBM_ECC_LOG_COL_MASK);
  add("ECC_LOG_ADDR.BANK", 0x248, 8, 4, 0, Access::kRo, SBM_ECC_LOG_ADDR, SBM_ECC_LOG_BANK_MASK);
  add("ECC_LOG_ADDR.ROW", 0x248, 16, 15, 0, Access::kRo, SBM_ECC_LOG_ADDR, SBM_ECC_LOG_ROW_MASK);
  add("ECC_LOG_ADDR.PC", 0x248, 31, 1, 0, Access::kRo, SBM_ECC_LOG_ADDR, SBM_ECC_LOG_PC);
  add("ECC_LOG_INFO.SYNDROME", 0x24c, 0, 8, 0, Access::kRo, SBM_ECC_LOG_INFO, SBM_ECC_LOG_SYNDROME_MASK);
  add("ECC_LOG_INFO.WORD", 0x24c, 8, 2, 0, Access::kRo, SBM_ECC_LOG_INFO, SBM_ECC_LOG_WORD_MASK);
  add("ECC_LOG_INFO.UE", 0x24c, 12, 1, 0, Access::kRo, SBM_ECC_LOG_INFO, SBM_ECC_LOG_UE);
  add("ECC_LOG_INFO.SOURCE", 0x24c, 16, 2, 0, Access::kRo, SBM_ECC_LOG_INFO, SBM_ECC_LOG_SOURCE_MASK);
  add("ECC_INJECT.FLIP", 0x250, 0, 8, 0, Access::kRw, SBM_ECC_INJECT, SBM_ECC_INJECT_FLIP_MASK);
  add("ECC_INJECT.WORD", 0x250, 8, 2, 0, Access::kRw, SBM_ECC_INJECT, SBM_ECC_INJECT_WORD_MASK);
  add("ECC_INJECT.PC", 0x250, 12, 1, 0, Access::kRw, SBM_ECC_INJECT, SBM_ECC_INJECT_PC);
  add("ECC_INJECT.ARM", 0x250, 16, 1, 0, Access::kRw, SBM_ECC_INJECT, SBM_ECC_INJECT_ARM);
  // Row-hammer registers
  add("RH_CTRL.EN", 0x280, 0, 1, 1, Access::kRw, SBM_RH_CTRL, SBM_RH_CTRL_EN);
  add("RH_CTRL.OVF_IRQ_EN", 0x280, 4, 1, 0, Access::kRw, SBM_RH_CTRL, SBM_RH_CTRL_OVF_IRQ_EN);
  add("RH_THRESHOLD.T", 0x284, 0, 14, 10500, Access::kRw, SBM_RH_THRESHOLD, SBM_RH_THRESHOLD_MASK);
  add("RH_WINDOW.W", 0x288, 0, 16, 8192, Access::kRw, SBM_RH_WINDOW, SBM_RH_WINDOW_MASK);
  for (unsigned c = 0; c < 2; c++) {
    add("RH_STATUS.OVERFLOW[" + std::to_string(c) + "]", 0x28c, c, 1, 0, Access::kW1c, SBM_RH_STATUS,
        SBM_RH_STATUS_OVERFLOW(c));
  }
  return table;
}

// Counters are read-only with no fixed reset value, so only their offsets are compared
struct Counter {
  std::string name;
  uint32_t offset;
  uint32_t header_offset;
};

std::vector<Counter> counter_table() {
  std::vector<Counter> table = {{"CNT_CYCLE_LO", 0x200, SBM_CNT_CYCLE_LO}, {"CNT_CYCLE_HI", 0x204, SBM_CNT_CYCLE_HI}};
  for (unsigned c = 0; c < 2; c++) {
    std::string pc = "[" + std::to_string(c) + "]";
    table.push_back({"CNT_BYPASS" + pc, 0x210 + 16 * c, SBM_CNT_BYPASS(c)});
    table.push_back({"CNT_DISABLE" + pc, 0x214 + 16 * c, SBM_CNT_DISABLE(c)});
    table.push_back({"CNT_BUSY" + pc, 0x218 + 16 * c, SBM_CNT_BUSY(c)});
    table.push_back({"CNT_ECC_CE" + pc, 0x260 + 16 * c, SBM_CNT_ECC_CE(c)});
    table.push_back({"CNT_ECC_UE" + pc, 0x264 + 16 * c, SBM_CNT_ECC_UE(c)});
    table.push_back({"CNT_HOLD_PRE" + pc, 0x21c + 16 * c, SBM_CNT_HOLD_PRE(c)});
    table.push_back({"CNT_RFM" + pc, 0x290 + 8 * c, SBM_CNT_RFM(c)});
    table.push_back({"CNT_RH_OVERFLOW" + pc, 0x294 + 8 * c, SBM_CNT_RH_OVERFLOW(c)});
    for (unsigned b = 0; b < 16; b++) {
      std::string index = "[" + std::to_string(c) + "][" + std::to_string(b) + "]";
      table.push_back({"CNT_ACT" + index, 0x400 + 64 * c + 4 * b, SBM_CNT_ACT(c, b)});
      table.push_back({"CNT_HIT" + index, 0x500 + 64 * c + 4 * b, SBM_CNT_HIT(c, b)});
    }
  }
  return table;
}

// Two legal values per writable register, composed with the header's shifts and masks. The second
// sets the reserved bits as well, which must read back as 0.
struct WriteCase {
  const char* name;
  uint32_t offset;
  uint32_t values[2];
};

std::vector<WriteCase> write_cases() {
  std::vector<WriteCase> cases = {
      {"CTRL", SBM_CTRL, {SBM_CTRL_SR_REQ | SBM_CTRL_CNT_FREEZE, 0xfffffff0u | SBM_CTRL_CNT_FREEZE}},
      {"POLICY",
       SBM_POLICY,
       {SBM_POLICY_MODE_OPEN << SBM_POLICY_MODE_SHIFT | 3u << SBM_POLICY_BYPASS_LIMIT_SHIFT |
            5u << SBM_POLICY_HOLD_SHIFT,
        0xffffc00cu | SBM_POLICY_MODE_CLOSED << SBM_POLICY_MODE_SHIFT | 15u << SBM_POLICY_BYPASS_LIMIT_SHIFT |
            63u << SBM_POLICY_HOLD_SHIFT}},
      {"WATERMARK",
       SBM_WATERMARK,
       {5u << SBM_WATERMARK_WQ_LOW_SHIFT | 64u << SBM_WATERMARK_WQ_HIGH_SHIFT,
        0xffff8080u | 62u << SBM_WATERMARK_WQ_LOW_SHIFT | 63u << SBM_WATERMARK_WQ_HIGH_SHIFT}},
      {"BATCH",
       SBM_BATCH,
       {1u << SBM_BATCH_MIN_READ_SHIFT | 64u << SBM_BATCH_MAX_WRITE_SHIFT,
        0xffff8080u | 64u << SBM_BATCH_MIN_READ_SHIFT | 1u << SBM_BATCH_MAX_WRITE_SHIFT}},
      {"PORT_WEIGHT",
       SBM_PORT_WEIGHT,
       {15u << SBM_PORT_WEIGHT_SHIFT(0) | 2u << SBM_PORT_WEIGHT_SHIFT(1) | 9u << SBM_PORT_WEIGHT_SHIFT(2) |
            4u << SBM_PORT_WEIGHT_SHIFT(3),
        0xffff0000u | 1u << SBM_PORT_WEIGHT_SHIFT(0) | 14u << SBM_PORT_WEIGHT_SHIFT(1) | 7u << SBM_PORT_WEIGHT_SHIFT(2) |
            11u << SBM_PORT_WEIGHT_SHIFT(3)}},
      {"PORT_QOS", SBM_PORT_QOS, {3u << SBM_PORT_QOS_HIGH_SHIFT, 0xfffffff0u | 15u << SBM_PORT_QOS_HIGH_SHIFT}},
      {"REFRESH",
       SBM_REFRESH,
       {SBM_REFRESH_ALL_BANK | 16u << SBM_REFRESH_POSTPONE_SHIFT | 0u << SBM_REFRESH_PULLIN_SHIFT,
        0xffe0e0feu | 1u << SBM_REFRESH_POSTPONE_SHIFT | 16u << SBM_REFRESH_PULLIN_SHIFT}},
      {"POWER",
       SBM_POWER,
       {0xabcdu << SBM_POWER_PD_IDLE_SHIFT, 0x0000fffeu | SBM_POWER_PD_ENABLE | 0xffffu << SBM_POWER_PD_IDLE_SHIFT}},
      {"MAP_CTRL", SBM_MAP_CTRL, {0, 0xfffffffeu | SBM_MAP_CTRL_HASH_EN}},
  };
  for (unsigned i = 0; i < SBM_NUM_TIMING; i++) {
    cases.push_back({"TIMING", SBM_TIMING(i), {0x5a5au, 0xffffa5a5u}});
  }
  for (unsigned k = 0; k < SBM_MAP_SEL_WORDS; k++) {
    uint32_t plain = 0, reserved = 0;
    for (unsigned j = 0; j < 4; j++) {
      plain |= ((7 * k + 5 * j + 3) % (SBM_MAP_SEL_MAX + 1)) << SBM_MAP_SEL_SHIFT(j);
      reserved |= 0xe0u << SBM_MAP_SEL_SHIFT(j) | ((11 * k + 13 * j) % (SBM_MAP_SEL_MAX + 1)) << SBM_MAP_SEL_SHIFT(j);
    }
    cases.push_back({"MAP_SEL", SBM_MAP_SEL(k), {plain, reserved}});
  }
  for (unsigned i = 0; i < 4; i++) cases.push_back({"MAP_HASH", SBM_MAP_HASH(i), {0x5a5au + i, 0xffff8000u | (0x2bcdu >> i)}});
  for (unsigned e = 0; e < SBM_INIT_ENTRIES; e++) {
    uint32_t mrs = SBM_INIT_CMD_MRS << SBM_INIT_CMD_SHIFT | 2u << SBM_INIT_PC_MASK_SHIFT | (e & 15) << SBM_INIT_BANK_SHIFT |
                   SBM_INIT_LAST | (0x4321u + e) << SBM_INIT_ADDR_SHIFT;
    uint32_t prea = 0x8000ecc0u | SBM_INIT_CMD_PREA << SBM_INIT_CMD_SHIFT | 1u << SBM_INIT_PC_MASK_SHIFT |
                    0x1234u << SBM_INIT_ADDR_SHIFT;
    cases.push_back({"INIT word 0", SBM_INIT_WORD0(e), {mrs, prea}});
    cases.push_back({"INIT word 1", SBM_INIT_WORD1(e), {(0xbeefu - e) << SBM_INIT_WAIT_CK_SHIFT, 0xffff0000u | e}});
  }
  // ARM is left clear, because arming with EN clear is refused
  cases.push_back({"ECC_CTRL",
                   SBM_ECC_CTRL,
                   {SBM_ECC_CTRL_EN | SBM_ECC_CTRL_CE_IRQ_EN, 0xffffffceu | SBM_ECC_CTRL_EN | SBM_ECC_CTRL_UE_IRQ_EN}});
  cases.push_back({"ECC_STATUS", SBM_ECC_STATUS, {SBM_ECC_STATUS_CE | SBM_ECC_STATUS_UE, 0xffffffffu}});
  cases.push_back({"ECC_INJECT",
                   SBM_ECC_INJECT,
                   {0x5au << SBM_ECC_INJECT_FLIP_SHIFT | 2u << SBM_ECC_INJECT_WORD_SHIFT | SBM_ECC_INJECT_PC,
                    0xfffeec00u | 0xa5u << SBM_ECC_INJECT_FLIP_SHIFT | 1u << SBM_ECC_INJECT_WORD_SHIFT}});
  return cases;
}

class RegHeader : public CheckedTest {
  void run(Harness& h) override {
    std::vector<Field> table = register_table();
    std::vector<Counter> counters = counter_table();

    // Offsets and masks as numbers
    for (const Field& field : table) {
      expect(h, field.header_offset == field.offset, "%s: header offset 0x%03x, register table 0x%03x",
             field.name.c_str(), field.header_offset, field.offset);
      expect(h, field.header_mask == bits(field.lsb, field.width), "%s: header mask 0x%08x, register table 0x%08x",
             field.name.c_str(), field.header_mask, bits(field.lsb, field.width));
    }
    for (const Counter& counter : counters) {
      expect(h, counter.header_offset == counter.offset, "%s: header offset 0x%03x, register table 0x%03x",
             counter.name.c_str(), counter.header_offset, counter.offset);
    }

    // Named values and sizes
    expect(h, SBM_ID_VALUE == 0x53420100u, "SBM_ID_VALUE is 0x%08x", SBM_ID_VALUE);
    expect(h, SBM_POLICY_MODE_CLOSED == 0 && SBM_POLICY_MODE_ADAPTIVE == 1 && SBM_POLICY_MODE_OPEN == 2,
           "POLICY.MODE values %u, %u, %u, expected 0, 1, 2", SBM_POLICY_MODE_CLOSED, SBM_POLICY_MODE_ADAPTIVE,
           SBM_POLICY_MODE_OPEN);
    expect(h, SBM_INIT_CMD_NOP == 0 && SBM_INIT_CMD_PREA == 3 && SBM_INIT_CMD_REFAB == 5 && SBM_INIT_CMD_MRS == 6,
           "INIT.CMD values %u, %u, %u, %u, expected 0, 3, 5, 6", SBM_INIT_CMD_NOP, SBM_INIT_CMD_PREA,
           SBM_INIT_CMD_REFAB, SBM_INIT_CMD_MRS);
    const unsigned timing_index[] = {SBM_T_RCD,   SBM_T_RP,    SBM_T_RAS,   SBM_T_RC,    SBM_T_RRD_S, SBM_T_RRD_L,
                                     SBM_T_FAW,   SBM_T_CCD_S, SBM_T_CCD_L, SBM_T_WTR_S, SBM_T_WTR_L, SBM_T_RTP,
                                     SBM_T_WR,    SBM_T_RL,    SBM_T_WL,    SBM_T_RTW,   SBM_T_REFI,  SBM_T_RFCAB,
                                     SBM_T_RFCPB, SBM_T_XP,    SBM_T_XS,    SBM_T_CKE,   SBM_T_MRD,
                                     SBM_T_RFM};
    for (unsigned i = 0; i < 24; i++) {
      expect(h, timing_index[i] == i, "timing parameter %u of the default set is index %u in the header", i,
             timing_index[i]);
    }
    expect(h, SBM_NUM_TIMING == 24, "SBM_NUM_TIMING is %u", unsigned(SBM_NUM_TIMING));
    expect(h, SBM_RH_ENTRIES == 64 && SBM_RH_THRESHOLD_MIN == 2 && SBM_RH_THRESHOLD_DEFAULT == 10500 &&
                  SBM_RH_WINDOW_DEFAULT == 8192,
           "row-hammer sizes %u entries, threshold minimum %u and default %u, window default %u",
           unsigned(SBM_RH_ENTRIES), unsigned(SBM_RH_THRESHOLD_MIN), unsigned(SBM_RH_THRESHOLD_DEFAULT),
           unsigned(SBM_RH_WINDOW_DEFAULT));
    expect(h, SBM_MAP_SEL_WORDS == 7 && SBM_MAP_FIELDS == 25 && SBM_MAP_SEL_MAX == 24,
           "map sizes %u words, %u fields, largest select %u", unsigned(SBM_MAP_SEL_WORDS), unsigned(SBM_MAP_FIELDS),
           unsigned(SBM_MAP_SEL_MAX));
    expect(h, SBM_MAP_FIELD_PC == 0 && SBM_MAP_FIELD_BG(0) == 1 && SBM_MAP_FIELD_BG(1) == 2 &&
                  SBM_MAP_FIELD_BA(0) == 3 && SBM_MAP_FIELD_BA(1) == 4 && SBM_MAP_FIELD_COL(0) == 5 &&
                  SBM_MAP_FIELD_COL(4) == 9 && SBM_MAP_FIELD_ROW(0) == 10 && SBM_MAP_FIELD_ROW(14) == 24,
           "map field numbers differ from the register table");
    expect(h, SBM_MAP_HASH_BA0 == 0 && SBM_MAP_HASH_BA1 == 1 && SBM_MAP_HASH_BG0 == 2 && SBM_MAP_HASH_BG1 == 3,
           "MAP_HASH indices differ from the register table");
    expect(h, SBM_ECC_SOURCE_HOST == 0 && SBM_ECC_SOURCE_RMW == 1 && SBM_ECC_SOURCE_SCRUB == 2,
           "ECC_LOG_INFO.SOURCE values %u, %u, %u, expected 0, 1, 2", SBM_ECC_SOURCE_HOST, SBM_ECC_SOURCE_RMW,
           SBM_ECC_SOURCE_SCRUB);
    expect(h, SBM_INIT_ENTRIES == 16 && SBM_NUM_PC == 2 && SBM_NUM_BANKS == 16 && SBM_NUM_PORTS == 4,
           "sizes %u init entries, %u pseudo-channels, %u banks, %u ports", unsigned(SBM_INIT_ENTRIES),
           unsigned(SBM_NUM_PC), unsigned(SBM_NUM_BANKS), unsigned(SBM_NUM_PORTS));

    // Reset values at the header's offsets
    uint64_t fields_read = 0;
    for (const Field& field : table) {
      uint32_t data = 0;
      bool error = h.apb_read(field.header_offset, data);
      uint32_t value = (data & field.header_mask) >> field.lsb;
      expect(h, !error && value == field.reset, "%s after reset reads %u (register 0x%08x, PSLVERR %d), expected %u",
             field.name.c_str(), value, data, error, field.reset);
      fields_read++;
    }
    for (const Counter& counter : counters) {
      uint32_t data = 0;
      expect(h, !h.apb_read(counter.header_offset, data), "%s read gave PSLVERR", counter.name.c_str());
    }

    // Reserved bits read 0, at the offsets of the register table
    std::vector<uint32_t> offsets;
    for (const Field& field : table) {
      if (offsets.empty() || offsets.back() != field.offset) offsets.push_back(field.offset);
    }
    auto used = [&](uint32_t offset) {
      uint32_t mask = 0;
      for (const Field& field : table) {
        if (field.offset == offset) mask |= bits(field.lsb, field.width);
      }
      return mask;
    };
    for (uint32_t offset : offsets) {
      uint32_t data = 0;
      h.apb_read(offset, data);
      expect(h, (data & ~used(offset)) == 0, "register 0x%03x reads 0x%08x with reserved bits set", offset, data);
    }

    // Write and read back every writable register, then restore its reset value
    uint64_t writes = 0;
    for (const WriteCase& item : write_cases()) {
      uint32_t rw = 0, reset = 0;
      for (const Field& field : table) {
        if (field.offset != item.offset) continue;
        if (field.access == Access::kRw) rw |= bits(field.lsb, field.width);
        reset |= field.reset << field.lsb;
      }
      for (uint32_t value : item.values) {
        bool error = h.apb_write(item.offset, value);
        uint32_t data = 0;
        bool read_error = h.apb_read(item.offset, data);
        expect(h, !error && !read_error && data == (value & rw),
               "%s at 0x%03x: wrote 0x%08x (PSLVERR %d), read 0x%08x (PSLVERR %d), expected 0x%08x", item.name,
               item.offset, value, error, data, read_error, value & rw);
        writes++;
      }
      bool error = h.apb_write(item.offset, reset);
      uint32_t data = 0;
      h.apb_read(item.offset, data);
      expect(h, !error && data == reset, "%s at 0x%03x: restoring 0x%08x gave PSLVERR %d, reads 0x%08x", item.name,
             item.offset, reset, error, data);
    }

    // Read-only registers refuse writes and keep their value
    for (uint32_t offset :
         {uint32_t(SBM_ID), uint32_t(SBM_STATUS), uint32_t(SBM_ECC_LOG_ADDR), uint32_t(SBM_ECC_LOG_INFO)}) {
      uint32_t before = 0, after = 0;
      h.apb_read(offset, before);
      bool error = h.apb_write(offset, ~before);
      h.apb_read(offset, after);
      expect(h, error && after == before, "write to read-only 0x%03x: PSLVERR %d, 0x%08x became 0x%08x", offset, error,
             before, after);
    }

    h.note("register header: %zu fields and %zu counters compared, %llu fields read after reset, %llu writes read back",
           table.size(), counters.size(), (unsigned long long)fields_read, (unsigned long long)writes);
  }
};
SBM_REGISTER_TEST("reg_header", RegHeader);

}  // namespace
}  // namespace sbm
