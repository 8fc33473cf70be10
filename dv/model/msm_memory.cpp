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

void TierImage::write_line(uint32_t line, const uint8_t* data, uint64_t strobe) {
  if (line >= lines_) return;
  uint8_t* target = &bytes_[static_cast<size_t>(line) * kLineBytes];
  for (unsigned i = 0; i < kLineBytes; ++i) {
    if ((strobe >> i) & 1) target[i] = data[i];
  }
  // a partial write to a never-written line leaves the rest unknown
  if (strobe == ~0ull) written_[line] = true;
}

}  // namespace msm
