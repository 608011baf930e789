// Atomic reference model for the atomic unit testbench

#include <cstdint>
#include <cstring>

#include "svdpi.h"

namespace {

constexpr int kLineBytes = 64;
constexpr int kHalfBytes = 32;
constexpr int kFetchAdd = 1;
constexpr int kSwap = 2;
constexpr int kCompareSwap = 3;

void unpack(const svBitVecVal* words, int bytes, uint8_t* out) {
  for (int i = 0; i < bytes; i++) out[i] = static_cast<uint8_t>(words[i / 4] >> (8 * (i % 4)));
}

void pack(const uint8_t* bytes, int count, svBitVecVal* words) {
  for (int i = 0; i < count / 4; i++) words[i] = 0;
  for (int i = 0; i < count; i++) words[i / 4] |= static_cast<svBitVecVal>(bytes[i]) << (8 * (i % 4));
}

}  // namespace

// Apply one atomic to a line. The W data is the 32-byte half of the line
// that holds the operand window. Returns 1 when a compare matched.
extern "C" int tcb_atomic_model(int atop, int size, int offset, const svBitVecVal* line,
                                const svBitVecVal* wdata, svBitVecVal* new_line,
                                svBitVecVal* old_data) {
  uint8_t memory[kLineBytes];
  uint8_t operand_half[kHalfBytes];
  uint8_t window[kLineBytes];
  uint8_t result[kLineBytes];
  uint8_t old_value[kLineBytes];
  unpack(line, kLineBytes, memory);
  unpack(wdata, kHalfBytes, operand_half);

  // Place the W half in its lanes of a full line
  std::memset(window, 0, sizeof(window));
  int half = offset / kHalfBytes;
  std::memcpy(window + half * kHalfBytes, operand_half, kHalfBytes);

  int bytes = 1 << size;
  if (atop == kCompareSwap) bytes /= 2;

  std::memcpy(result, memory, kLineBytes);
  std::memset(old_value, 0, sizeof(old_value));
  for (int i = 0; i < bytes; i++) old_value[offset + i] = memory[offset + i];

  int matched = 0;
  if (atop == kFetchAdd) {
    // Byte-serial add, wrapping at the size
    unsigned carry = 0;
    for (int i = 0; i < bytes; i++) {
      unsigned sum = memory[offset + i] + window[offset + i] + carry;
      result[offset + i] = static_cast<uint8_t>(sum);
      carry = sum >> 8;
    }
  } else if (atop == kSwap) {
    for (int i = 0; i < bytes; i++) result[offset + i] = window[offset + i];
  } else if (atop == kCompareSwap) {
    matched = std::memcmp(memory + offset, window + offset, bytes) == 0;
    if (matched) {
      for (int i = 0; i < bytes; i++) result[offset + i] = window[offset + bytes + i];
    }
  }

  pack(result, kLineBytes, new_line);
  pack(old_value, kLineBytes, old_data);
  return matched;
}
