#pragma once

// Aggregated-gradient dump read by dv/py/grad_check.py.
//
// Every field is little-endian. The file starts with a 16-byte header:
//
//   offset  size  field
//   0       8     magic "MSMGRAD1"
//   8       4     version, 1
//   12      4     reserved, 0
//
// and holds one record per updated unique row of a backward job. A record
// starts with 32 bytes:
//
//   offset  size  field
//   0       4     marker 0x31445247 ("GRD1")
//   4       4     record number, 0 for the first record of the file
//   8       2     job tag
//   10      1     gradient format (0 FP32, 1 BF16)
//   11      1     factors flag (0 or 1)
//   12      4     unique-row position u
//   16      4     row number
//   20      2     table number
//   22      2     table-list position
//   24      2     D, elements per row (1 to 256)
//   26      2     reserved, 0
//   28      4     n, references summed (1 to 16,777,215)
//
// followed by the n references in reference order, each an 8-byte header
//
//   offset  size  field
//   0       4     gradient row number
//   4       4     factor, FP32 bits (1.0 without factors)
//
// and the gradient row's D elements as they lie in memory. The record ends
// with the model's g, D FP32 values.

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace tb {

class GradDump {
 public:
  struct Record {
    uint16_t tag = 0;
    uint8_t gfmt = 0;
    bool factors = false;
    uint32_t unique = 0;
    uint32_t row = 0;
    uint16_t table = 0;
    uint16_t position = 0;
    uint16_t dim = 0;
  };

  static constexpr uint32_t kMarker = 0x31445247u;

  GradDump() = default;
  GradDump(const GradDump&) = delete;
  GradDump& operator=(const GradDump&) = delete;
  ~GradDump() { close(); }

  bool open(const std::string& path) {
    close();
    file_ = std::fopen(path.c_str(), "wb");
    if (!file_) return fail("cannot open " + path);
    count_ = 0;
    error_.clear();
    const uint8_t magic[8] = {'M', 'S', 'M', 'G', 'R', 'A', 'D', '1'};
    put(magic, sizeof magic);
    put32(1);
    put32(0);
    return ok();
  }

  // bytes[i] holds at least D elements of gradient row refs[i]
  bool add(const Record& r, const std::vector<uint32_t>& refs, const std::vector<uint32_t>& factors,
           const std::vector<std::vector<uint8_t>>& bytes, const std::vector<uint32_t>& g) {
    if (!file_) return fail("dump not open");
    const size_t row_bytes = (r.gfmt ? 2u : 4u) * r.dim;
    if (r.dim == 0 || r.dim > 256 || r.gfmt > 1 || refs.empty() || refs.size() > 0xFFFFFF ||
        factors.size() != refs.size() || bytes.size() != refs.size() || g.size() != r.dim) {
      return fail("record " + std::to_string(count_) + " has a field out of range");
    }
    for (const auto& row : bytes) {
      if (row.size() < row_bytes) return fail("record " + std::to_string(count_) + " has a short gradient row");
    }
    put32(kMarker);
    put32(count_);
    put16(r.tag);
    put8(r.gfmt);
    put8(r.factors ? 1 : 0);
    put32(r.unique);
    put32(r.row);
    put16(r.table);
    put16(r.position);
    put16(r.dim);
    put16(0);
    put32(static_cast<uint32_t>(refs.size()));
    for (size_t i = 0; i < refs.size(); ++i) {
      put32(refs[i]);
      put32(factors[i]);
      put(bytes[i].data(), row_bytes);
    }
    for (uint32_t value : g) put32(value);
    ++count_;
    return ok();
  }

  bool close() {
    if (!file_) return error_.empty();
    const bool closed = std::fclose(file_) == 0;
    file_ = nullptr;
    return closed ? error_.empty() : fail("close failed");
  }

  uint32_t count() const { return count_; }
  const std::string& error() const { return error_; }

 private:
  bool fail(const std::string& message) {
    if (error_.empty()) error_ = message;
    return false;
  }
  bool ok() const { return error_.empty(); }
  void put(const void* data, size_t length) {
    if (length && std::fwrite(data, 1, length, file_) != length) fail("write failed");
  }
  void put8(uint8_t value) { put(&value, 1); }
  void put16(uint16_t value) {
    const uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)};
    put(bytes, 2);
  }
  void put32(uint32_t value) {
    const uint8_t bytes[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                              static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 24)};
    put(bytes, 4);
  }

  std::FILE* file_ = nullptr;
  uint32_t count_ = 0;
  std::string error_;
};

}  // namespace tb
