#pragma once

#include <cstddef>
#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

namespace msm {

constexpr unsigned kLineBytes = 64;

// byte-addressable sparse memory in 4 KB pages; unwritten bytes read as fill
class SparseMemory {
 public:
  explicit SparseMemory(uint8_t fill = 0) : fill_(fill) {}

  void write(uint64_t address, const void* data, size_t bytes);
  void write_masked(uint64_t address, const uint8_t* data, uint64_t strobe, size_t bytes);
  void read(uint64_t address, void* data, size_t bytes) const;
  uint8_t read8(uint64_t address) const;
  uint32_t read32(uint64_t address) const;
  void write32(uint64_t address, uint32_t value);
  void write64(uint64_t address, uint64_t value);
  void fill(uint64_t address, uint8_t value, size_t bytes);
  void clear() { pages_.clear(); }

 private:
  static constexpr uint64_t kPageBytes = 4096;
  uint8_t* page(uint64_t address, bool create);
  const uint8_t* page(uint64_t address) const;

  uint8_t fill_;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

// error responses per 64-byte line; a beat whose address lies in a marked line
// answers with that response
class ErrorMap {
 public:
  void set(uint64_t address, uint8_t response) { lines_[address / kLineBytes] = response; }
  void clear_line(uint64_t address) { lines_.erase(address / kLineBytes); }
  void clear() { lines_.clear(); }
  uint8_t response(uint64_t address) const {
    auto it = lines_.find(address / kLineBytes);
    return it == lines_.end() ? 0 : it->second;
  }
  bool any(uint64_t address, uint64_t bytes) const;
  bool empty() const { return lines_.empty(); }

 private:
  std::unordered_map<uint64_t, uint8_t> lines_;
};

// on-chip tier contents as the testbench loaded them
class TierImage {
 public:
  explicit TierImage(uint32_t lines = 0) { resize(lines); }
  void resize(uint32_t lines) {
    lines_ = lines;
    bytes_.assign(static_cast<size_t>(lines) * kLineBytes, 0);
    written_.assign(lines, false);
  }
  uint32_t lines() const { return lines_; }
  void write_line(uint32_t line, const uint8_t* data, uint64_t strobe);
  const uint8_t* line(uint32_t line) const { return &bytes_[static_cast<size_t>(line) * kLineBytes]; }
  bool written(uint32_t line) const { return line < lines_ && written_[line]; }
  void invalidate() { std::fill(written_.begin(), written_.end(), false); }

 private:
  uint32_t lines_ = 0;
  std::vector<uint8_t> bytes_;
  std::vector<bool> written_;
};

}  // namespace msm
