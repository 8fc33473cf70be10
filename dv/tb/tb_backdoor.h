#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "svdpi.h"

namespace tb {

// one tier line as the bank macros hold it: eight 72-bit code words
struct RawLine {
  std::array<uint64_t, 8> data{};
  std::array<uint8_t, 8> check{};
};

// the tier's bank macros through the DPI functions of their simulation model;
// line l lies in bank l mod banks at word l / banks, and macro m of a bank
// holds bits 39m to 39m + 38 of the 576-bit word
class TierBackdoor {
 public:
  explicit TierBackdoor(uint32_t banks) : banks_(banks) {}
  RawLine read(uint32_t line);
  // bit 0 to 63 is a data bit of the word, 64 to 71 a check bit
  void flip(uint32_t line, unsigned word, unsigned bit);

 private:
  static constexpr unsigned kMacros = 15;
  static constexpr unsigned kMacroBits = 39;
  svScope scope(uint32_t bank, unsigned macro);

  uint32_t banks_;
  std::vector<svScope> scopes_;
};

}  // namespace tb
