#include "msm_memory.h"

#include <algorithm>
#include <cstring>

namespace msm {

uint8_t* SparseMemory::page(uint64_t address, bool create) {
  const uint64_t key = address / kPageBytes;
  auto it = pages_.find(key);
  if (it != pages_.end()) return it->second.get();
  if (!create) return nullptr;
  auto block = std::make_unique<uint8_t[]>(kPageBytes);
  std::memset(block.get(), fill_, kPageBytes);
  uint8_t* raw = block.get();
  pages_.emplace(key, std::move(block));
  return raw;
}

const uint8_t* SparseMemory::page(uint64_t address) const {
  auto it = pages_.find(address / kPageBytes);
  return it == pages_.end() ? nullptr : it->second.get();
}

void SparseMemory::write(uint64_t address, const void* data, size_t bytes) {
  const uint8_t* source = static_cast<const uint8_t*>(data);
  while (bytes) {
    const uint64_t offset = address % kPageBytes;
    const size_t chunk = std::min<size_t>(bytes, kPageBytes - offset);
    std::memcpy(page(address, true) + offset, source, chunk);
    address += chunk;
    source += chunk;
    bytes -= chunk;
  }
}

void SparseMemory::write_masked(uint64_t address, const uint8_t* data, uint64_t strobe,
                                size_t bytes) {
  for (size_t i = 0; i < bytes; ++i) {
    if ((strobe >> i) & 1) write(address + i, &data[i], 1);
  }
}

void LineOverlay::write(uint64_t line, const uint8_t* data, uint64_t strobe, bool lost, const SparseMemory& base) {
  auto it = lines_.find(line);
  if (it == lines_.end()) {
    Entry entry;
    base.read(line * kLineBytes, entry.data.data(), kLineBytes);
    entry.known = ~0ull;
    it = lines_.emplace(line, entry).first;
  }
  Entry& entry = it->second;
  for (unsigned b = 0; b < kLineBytes; ++b) {
    if (!((strobe >> b) & 1)) continue;
    if (lost) {
      entry.known &= ~(1ull << b);
    } else {
      entry.data[b] = data[b];
      entry.known |= 1ull << b;
    }
  }
}

void LineOverlay::restore(uint64_t line, const uint8_t* data) {
  Entry& entry = lines_[line];
  std::memcpy(entry.data.data(), data, kLineBytes);
  entry.known = ~0ull;
}

void SparseMemory::read(uint64_t address, void* data, size_t bytes) const {
  uint8_t* target = static_cast<uint8_t*>(data);
  while (bytes) {
    const uint64_t offset = address % kPageBytes;
    const size_t chunk = std::min<size_t>(bytes, kPageBytes - offset);
    const uint8_t* source = page(address);
    if (source) {
      std::memcpy(target, source + offset, chunk);
    } else {
      std::memset(target, fill_, chunk);
    }
    address += chunk;
    target += chunk;
    bytes -= chunk;
  }
}

uint8_t SparseMemory::read8(uint64_t address) const {
  uint8_t value;
  read(address, &value, 1);
  return value;
}

uint32_t SparseMemory::read32(uint64_t address) const {
  uint8_t raw[4];
  read(address, raw, 4);
  return raw[0] | (raw[1] << 8) | (raw[2] << 16) | (static_cast<uint32_t>(raw[3]) << 24);
}

void SparseMemory::write32(uint64_t address, uint32_t value) {
  uint8_t raw[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                    static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 24)};
  write(address, raw, 4);
}

void SparseMemory::write64(uint64_t address, uint64_t value) {
  write32(address, static_cast<uint32_t>(value));
  write32(address + 4, static_cast<uint32_t>(value >> 32));
}

void SparseMemory::fill(uint64_t address, uint8_t value, size_t bytes) {
  std::vector<uint8_t> block(bytes, value);
  write(address, block.data(), bytes);
}

bool ErrorMap::any(uint64_t address, uint64_t bytes) const {
  if (lines_.empty() || bytes == 0) return false;
  for (uint64_t line = address / kLineBytes; line <= (address + bytes - 1) / kLineBytes; ++line) {
    if (lines_.count(line)) return true;
  }
  return false;
}

uint8_t secded_check(uint64_t data) {
  // data bit c has the c-th weight-3 column below 56 and a weight-5 column above
  static const std::array<uint8_t, 64> columns = [] {
    std::array<uint8_t, 64> table{};
    unsigned c = 0;
    for (unsigned weight : {3u, 5u}) {
      for (unsigned value = 0; value < 256 && c < 64; ++value) {
        if (static_cast<unsigned>(__builtin_popcount(value)) == weight) {
          table[c++] = static_cast<uint8_t>(value);
        }
      }
    }
    return table;
  }();
  uint8_t check = 0;
  for (unsigned c = 0; c < 64; ++c) {
    if ((data >> c) & 1) check ^= columns[c];
  }
  return check;
}

unsigned WordFlips::count() const {
  return static_cast<unsigned>(__builtin_popcountll(data) + __builtin_popcount(check));
}

WordState WordFlips::state() const {
  const unsigned flipped = count();
  return flipped == 0 ? WordState::kClean : flipped == 1 ? WordState::kCorrectable : WordState::kUncorrectable;
}

TierAccess TierImage::write_line(uint32_t line, const uint8_t* data, uint64_t strobe) {
  TierAccess access;
  if (line >= lines_ || strobe == 0) return access;
  uint8_t* target = &bytes_[static_cast<size_t>(line) * kLineBytes];
  auto faults = flips_.find(line);

  // anything short of a whole line reads it first; an uncorrectable word
  // keeps its raw contents unless all eight of its bytes are written
  uint64_t kept = 0;
  if (strobe != ~0ull) {
    access.read = true;
    access.corrected = correctable(line);
    access.uncorrectable = uncorrectable(line);
    for (unsigned w = 0; w < kWordsPerLine && faults != flips_.end(); ++w) {
      const uint64_t bytes = (strobe >> (8 * w)) & 0xFF;
      if (faults->second[w].state() != WordState::kUncorrectable || bytes == 0xFF) continue;
      kept |= 0xFFull << (8 * w);
      if (bytes != 0) access.discarded = true;
    }
  }
  for (unsigned i = 0; i < kLineBytes; ++i) {
    if (((strobe & ~kept) >> i) & 1) target[i] = data[i];
  }

  // every word but a kept one is written with a fresh code
  if (faults != flips_.end()) {
    for (unsigned w = 0; w < kWordsPerLine; ++w) {
      if (!((kept >> (8 * w)) & 1)) faults->second[w] = WordFlips{};
    }
    if (kept == 0) flips_.erase(faults);
  }
  // a partial write to a never-written line leaves the rest unknown
  if (strobe == ~0ull) written_[line] = true;
  return access;
}

TierAccess TierImage::read_line(uint32_t line, uint8_t* data) const {
  TierAccess access;
  access.read = true;
  access.corrected = correctable(line);
  access.uncorrectable = uncorrectable(line);
  std::memcpy(data, this->line(line), kLineBytes);
  auto it = flips_.find(line);
  if (it == flips_.end()) return access;
  for (unsigned w = 0; w < kWordsPerLine; ++w) {
    if (it->second[w].state() != WordState::kUncorrectable) continue;
    for (unsigned b = 0; b < 8; ++b) data[8 * w + b] ^= static_cast<uint8_t>(it->second[w].data >> (8 * b));
  }
  return access;
}

void TierImage::flip(uint32_t line, unsigned word, unsigned bit) {
  WordFlips& flips = flips_[line][word % kWordsPerLine];
  if (bit < 64) {
    flips.data ^= 1ull << bit;
  } else {
    flips.check = static_cast<uint8_t>(flips.check ^ (1u << (bit - 64)));
  }
}

WordFlips TierImage::flips(uint32_t line, unsigned word) const {
  auto it = flips_.find(line);
  return it == flips_.end() ? WordFlips{} : it->second[word % kWordsPerLine];
}

bool TierImage::any_word(uint32_t line, WordState state) const {
  auto it = flips_.find(line);
  if (it == flips_.end()) return false;
  return std::any_of(it->second.begin(), it->second.end(),
                     [&](const WordFlips& flips) { return flips.state() == state; });
}

void TierImage::scrub(uint32_t line) {
  auto it = flips_.find(line);
  if (it == flips_.end()) return;
  bool left = false;
  for (auto& flips : it->second) {
    if (flips.state() == WordState::kCorrectable) flips = WordFlips{};
    left = left || flips.count() != 0;
  }
  if (!left) flips_.erase(it);
}

std::vector<uint32_t> TierImage::faulty_lines() const {
  std::vector<uint32_t> lines;
  for (const auto& [line, words] : flips_) {
    if (std::any_of(words.begin(), words.end(), [](const WordFlips& flips) { return flips.count() != 0; })) {
      lines.push_back(line);
    }
  }
  return lines;
}

}  // namespace msm
