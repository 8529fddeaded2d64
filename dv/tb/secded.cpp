#include "secded.h"

#include <cstdarg>
#include <cstdio>
#include <random>
#include <vector>

namespace sbm {

namespace {

// H MATRIX
// Rows of check bits 0 to 7 over the data bits, bit j of row i set where check bit i covers data
// bit j, typed in from the SEC-DED code table of the interface specification
constexpr uint64_t kRows[kWordCheckBits] = {
    0xf1000000001fffffull, 0xe300000fffe0003full, 0xc7003ff003e007c1ull, 0x8f0fc0f03c207842ull,
    0x1f71c711c4438884ull, 0x3eb65926488c9108ull, 0x7cdaaa4a91152210ull, 0xf8ed348d221a4420ull,
};

uint8_t data_column(int bit) {
  uint8_t column = 0;
  for (int row = 0; row < kWordCheckBits; row++) column |= uint8_t((kRows[row] >> bit & 1) << row);
  return column;
}

int weight(unsigned value) { return __builtin_popcount(value); }

std::string text(const char* format_string, ...) __attribute__((format(printf, 1, 2)));

std::string text(const char* format_string, ...) {
  char buffer[256];
  va_list args;
  va_start(args, format_string);
  vsnprintf(buffer, sizeof buffer, format_string, args);
  va_end(args);
  return buffer;
}

}  // namespace

uint8_t ecc_column(int bit) {
  return bit < kWordDataBits ? data_column(bit) : uint8_t(1u << (bit - kWordDataBits));
}

// Encoding by columns, so that the self-test can hold it against the rows
uint8_t ecc_encode(uint64_t data) {
  uint8_t check = 0;
  for (int bit = 0; bit < kWordDataBits; bit++) {
    if (data >> bit & 1) check ^= data_column(bit);
  }
  return check;
}

WordDecode ecc_decode(uint64_t data, uint8_t check) {
  WordDecode result;
  result.data = data;
  result.syndrome = uint8_t(ecc_encode(data) ^ check);
  if (result.syndrome == 0) return result;
  for (int bit = 0; bit < kCodewordBits; bit++) {
    if (ecc_column(bit) != result.syndrome) continue;
    result.kind = EccKind::kCorrected;
    result.bit = bit;
    if (bit < kWordDataBits) result.data ^= uint64_t(1) << bit;
    return result;
  }
  result.kind = EccKind::kUncorrectable;
  return result;
}

uint64_t block_word(const Block& block, int word) {
  uint64_t value = 0;
  for (int byte = 0; byte < 8; byte++) value |= uint64_t(block[size_t(8 * word + byte)]) << (8 * byte);
  return value;
}

void set_block_word(Block& block, int word, uint64_t value) {
  for (int byte = 0; byte < 8; byte++) block[size_t(8 * word + byte)] = uint8_t(value >> (8 * byte));
}

uint32_t ecc_encode_block(const Block& block) {
  uint32_t checks = 0;
  for (int word = 0; word < kBlockWords; word++) checks |= uint32_t(ecc_encode(block_word(block, word))) << (8 * word);
  return checks;
}

// SELF-TEST

unsigned ecc_code_selftest(const std::function<void(const std::string&)>& print) {
  unsigned faults = 0;
  auto fault = [&](const std::string& line) {
    if (++faults <= 20) print("WRONG  " + line);
  };

  // Columns as the specification describes them: data bits 0 to 55 take the sets of three check
  // bits in lexicographic order, 56 to 63 the sets of five adjacent check bits, and each check bit
  // covers 26 data bits
  int bit = 0;
  for (int a = 0; a < kWordCheckBits; a++) {
    for (int b = a + 1; b < kWordCheckBits; b++) {
      for (int c = b + 1; c < kWordCheckBits; c++, bit++) {
        uint8_t expected = uint8_t(1u << a | 1u << b | 1u << c);
        if (ecc_column(bit) != expected) fault(text("data bit %d has column 0x%02x, expected 0x%02x", bit, ecc_column(bit), expected));
      }
    }
  }
  for (int k = 0; k < 8; k++, bit++) {
    uint8_t expected = 0;
    for (int i = 0; i < 5; i++) expected |= uint8_t(1u << ((k + i) % kWordCheckBits));
    if (ecc_column(bit) != expected) fault(text("data bit %d has column 0x%02x, expected 0x%02x", bit, ecc_column(bit), expected));
  }
  for (int row = 0; row < kWordCheckBits; row++) {
    if (__builtin_popcountll(kRows[row]) != 26) fault(text("check bit %d covers %d data bits", row, __builtin_popcountll(kRows[row])));
  }
  for (int index = 0; index < kCodewordBits; index++) {
    uint8_t column = ecc_column(index);
    if (column == 0 || weight(column) % 2 == 0) fault(text("column of bit %d is 0x%02x, not of odd weight", index, column));
    for (int other = 0; other < index; other++) {
      if (ecc_column(other) == column) fault(text("bits %d and %d share column 0x%02x", other, index, column));
    }
  }

  // Encoder against the rows of H, one check bit at a time as a parity
  std::mt19937_64 rng(0x72640064ull);
  std::vector<uint64_t> words = {0, ~uint64_t(0), 0x0123456789abcdefull, 0x8000000000000001ull};
  for (int count = 0; count < 28; count++) words.push_back(rng());
  for (uint64_t data : words) {
    uint8_t check = 0;
    for (int row = 0; row < kWordCheckBits; row++) check |= uint8_t(__builtin_parityll(data & kRows[row]) << row);
    if (check != ecc_encode(data)) fault(text("data 0x%016llx encodes to 0x%02x, rows give 0x%02x",
                                              (unsigned long long)data, ecc_encode(data), check));
  }
  if (ecc_encode(0) != 0) fault("zero data does not encode to zero check bits");

  // Every single error corrected, every double error flagged, on every data word
  uint64_t singles = 0, doubles = 0;
  for (uint64_t data : words) {
    uint8_t check = ecc_encode(data);
    WordDecode clean = ecc_decode(data, check);
    if (clean.kind != EccKind::kClean || clean.data != data) fault(text("clean word 0x%016llx not decoded clean",
                                                                        (unsigned long long)data));
    auto flipped = [&](int bit, uint64_t& word, uint8_t& bits) {
      if (bit < kWordDataBits) {
        word ^= uint64_t(1) << bit;
      } else {
        bits ^= uint8_t(1u << (bit - kWordDataBits));
      }
    };
    for (int first = 0; first < kCodewordBits; first++) {
      uint64_t word = data;
      uint8_t bits = check;
      flipped(first, word, bits);
      WordDecode single = ecc_decode(word, bits);
      singles++;
      if (single.kind != EccKind::kCorrected || single.bit != first || single.data != data) {
        fault(text("data 0x%016llx, bit %d flipped: decoded kind %d bit %d", (unsigned long long)data, first,
                   int(single.kind), single.bit));
      }
      for (int second = first + 1; second < kCodewordBits; second++) {
        uint64_t word2 = word;
        uint8_t bits2 = bits;
        flipped(second, word2, bits2);
        WordDecode pair = ecc_decode(word2, bits2);
        doubles++;
        if (pair.kind != EccKind::kUncorrectable || weight(pair.syndrome) % 2 != 0 || pair.syndrome == 0) {
          fault(text("data 0x%016llx, bits %d and %d flipped: decoded kind %d syndrome 0x%02x",
                     (unsigned long long)data, first, second, int(pair.kind), pair.syndrome));
        }
      }
    }
  }

  // Block words and lanes
  Block block{};
  for (int byte = 0; byte < kBlockBytes; byte++) block[size_t(byte)] = uint8_t(byte * 29 + 7);
  for (int word = 0; word < kBlockWords; word++) {
    Block copy = block;
    set_block_word(copy, word, block_word(block, word));
    if (copy != block) fault(text("word %d does not round-trip through the block", word));
    if (check_byte(ecc_encode_block(block), word) != ecc_encode(block_word(block, word))) {
      fault(text("check byte of word %d misplaced", word));
    }
  }

  print(text("SEC-DED: %d columns, %llu single and %llu double errors on %zu words, %u faults", kCodewordBits,
             (unsigned long long)singles, (unsigned long long)doubles, words.size(), faults));
  return faults;
}

}  // namespace sbm
