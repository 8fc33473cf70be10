#include "tb_backdoor.h"

#include <stdexcept>
#include <string>

#include "Vmsm_top__Dpi.h"

namespace tb {

svScope TierBackdoor::scope(uint32_t bank, unsigned macro) {
  if (scopes_.empty()) scopes_.assign(size_t{banks_} * kMacros, nullptr);
  svScope& found = scopes_[size_t{bank} * kMacros + macro];
  if (!found) {
    const std::string path = "msm_top.u_onchip.g_bank[" + std::to_string(bank) +
                             "].u_ram.g_macros.g_row[0].g_col[" + std::to_string(macro) + "].g_2048x39.u_macro";
    // the model is constructed as "top"; other harnesses keep the default "TOP"
    for (const char* prefix : {"top.", "TOP.", ""}) {
      if (!found) found = svGetScopeFromName((prefix + path).c_str());
    }
    if (!found) throw std::runtime_error("tier backdoor: no scope " + path);
  }
  return found;
}

RawLine TierBackdoor::read(uint32_t line) {
  const uint32_t bank = line % banks_;
  const int address = static_cast<int>(line / banks_);
  std::array<uint64_t, kMacros> words{};
  for (unsigned m = 0; m < kMacros; ++m) {
    svSetScope(scope(bank, m));
    words[m] = static_cast<uint64_t>(fakeram7_2048x39_read(address));
  }
  auto bit = [&](unsigned position) { return (words[position / kMacroBits] >> (position % kMacroBits)) & 1; };
  RawLine raw;
  for (unsigned w = 0; w < 8; ++w) {
    for (unsigned b = 0; b < 64; ++b) raw.data[w] |= bit(72 * w + b) << b;
    for (unsigned b = 0; b < 8; ++b) raw.check[w] = static_cast<uint8_t>(raw.check[w] | (bit(72 * w + 64 + b) << b));
  }
  return raw;
}

void TierBackdoor::flip(uint32_t line, unsigned word, unsigned bit) {
  const unsigned position = 72 * (word % 8) + bit % 72;
  svSetScope(scope(line % banks_, position / kMacroBits));
  fakeram7_2048x39_flip(static_cast<int>(line / banks_), static_cast<long long>(1ull << (position % kMacroBits)));
}

}  // namespace tb
