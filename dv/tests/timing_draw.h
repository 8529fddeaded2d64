#pragma once

#include <cstdint>
#include <string>

#include "types.h"

namespace sbm {

// LEGAL TIMING SETS
// The draw of timing_set_random, for tests of other features. The delay class is 0 for WL of 8 CK
// or more, 1 for 4 to 7 CK and 2 for 2 or 3 CK. Per-bank intervals leave room for the slowest turn
// of a bank, and all-bank intervals for two turns and tRFCab.
Timing draw_timing_set(uint64_t seed, int delay_class, bool all_bank);
std::string timing_set_fault(const Timing& timing);   // empty inside the supported ranges
std::string timing_set_text(const Timing& timing);
InitTable init_table_for_set(const Timing& timing);   // default sequence, waits stretched to the set

}  // namespace sbm
