#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

namespace msm {

constexpr unsigned kLineBytes = 64;

using LineBytes = std::array<uint8_t, kLineBytes>;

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

// expected contents of off-chip lines that backward jobs wrote, over the
// memory as the testbench filled it; a byte not known (its write failed) has
// no defined value
class LineOverlay {
 public:
  struct Entry {
    LineBytes data{};
    uint64_t known = 0;
  };
  // strobed bytes become known with the data, or unknown when lost is set;
  // a line seen for the first time takes the rest from base
  void write(uint64_t line, const uint8_t* data, uint64_t strobe, bool lost, const SparseMemory& base);
  // the whole line taken as known from data
  void restore(uint64_t line, const uint8_t* data);
  const Entry* find(uint64_t line) const {
    auto it = lines_.find(line);
    return it == lines_.end() ? nullptr : &it->second;
  }
  const std::unordered_map<uint64_t, Entry>& lines() const { return lines_; }
  void clear() { lines_.clear(); }

 private:
  std::unordered_map<uint64_t, Entry> lines_;
};

constexpr unsigned kWordsPerLine = 8;
constexpr unsigned kCodeBits = 72;

// check bits of the tier's Hsiao (72,64) code
uint8_t secded_check(uint64_t data);

enum class WordState : uint8_t { kClean, kCorrectable, kUncorrectable };

// bits flipped in one stored 72-bit code word: data bits 0 to 63, check bits 64 to 71
struct WordFlips {
  uint64_t data = 0;
  uint8_t check = 0;
  unsigned count() const;
  WordState state() const;
};

// what one load-port beat does to its tier line
struct TierAccess {
  bool read = false;
  bool corrected = false;
  bool uncorrectable = false;
  // strobed bytes of an uncorrectable word were dropped (SLVERR)
  bool discarded = false;
};

// on-chip tier contents as the testbench loaded them, with the code-word
// errors injected into the stored lines
class TierImage {
 public:
  explicit TierImage(uint32_t lines = 0) { resize(lines); }
  void resize(uint32_t lines) {
    lines_ = lines;
    bytes_.assign(static_cast<size_t>(lines) * kLineBytes, 0);
    written_.assign(lines, false);
    flips_.clear();
  }
  uint32_t lines() const { return lines_; }
  // a load-port write beat, or a load read returning each word by its state
  TierAccess write_line(uint32_t line, const uint8_t* data, uint64_t strobe);
  TierAccess read_line(uint32_t line, uint8_t* data) const;
  const uint8_t* line(uint32_t line) const { return &bytes_[static_cast<size_t>(line) * kLineBytes]; }
  bool written(uint32_t line) const { return line < lines_ && written_[line]; }
  void invalidate() { std::fill(written_.begin(), written_.end(), false); }

  // injected errors
  void flip(uint32_t line, unsigned word, unsigned bit);
  WordFlips flips(uint32_t line, unsigned word) const;
  bool correctable(uint32_t line) const { return any_word(line, WordState::kCorrectable); }
  bool uncorrectable(uint32_t line) const { return any_word(line, WordState::kUncorrectable); }
  // the scrub of a line: correctable words rewritten, uncorrectable ones kept
  void scrub(uint32_t line);
  std::vector<uint32_t> faulty_lines() const;

 private:
  bool any_word(uint32_t line, WordState state) const;

  uint32_t lines_ = 0;
  std::vector<uint8_t> bytes_;
  std::vector<bool> written_;
  std::map<uint32_t, std::array<WordFlips, kWordsPerLine>> flips_;
};

}  // namespace msm
