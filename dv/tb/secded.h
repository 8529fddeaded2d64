#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "types.h"

namespace sbm {

// (72,64) SEC-DED CODE
// Codeword bits 0 to 63 are the data word and 64 to 71 the check bits. A block holds four words,
// word w being block bytes 8w to 8w+7 with byte 8w in bits 7 to 0.
constexpr int kWordDataBits = 64;
constexpr int kWordCheckBits = 8;
constexpr int kCodewordBits = kWordDataBits + kWordCheckBits;
constexpr int kBlockWords = 4;

// Check-bit pattern XORed into the encoding of a poisoned word
constexpr uint8_t kEccPoison = 0x03;

enum class EccKind : uint8_t { kClean, kCorrected, kUncorrectable };

struct WordDecode {
  EccKind kind = EccKind::kClean;
  uint8_t syndrome = 0;
  uint64_t data = 0;   // corrected when the flipped bit was a data bit
  int bit = -1;        // codeword bit that was corrected, -1 when none
};

uint8_t ecc_column(int bit);          // column of H for codeword bit 0 to 71
uint8_t ecc_encode(uint64_t data);
WordDecode ecc_decode(uint64_t data, uint8_t check);

uint64_t block_word(const Block& block, int word);
void set_block_word(Block& block, int word, uint64_t value);

// Check bits of a block, word w at bits 8w+7 to 8w
uint32_t ecc_encode_block(const Block& block);
inline uint8_t check_byte(uint32_t checks, int word) { return uint8_t(checks >> (8 * word)); }

// Properties of the typed-in H matrix and exhaustive single and double errors on a set of data
// words. Returns the number of faults found.
unsigned ecc_code_selftest(const std::function<void(const std::string&)>& print);

}  // namespace sbm
