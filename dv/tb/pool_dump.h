#pragma once

// Pooled-vector dump read by dv/py/pool_check.py.
//
// Every field is little-endian. The file starts with a 16-byte header:
//
//   offset  size  field
//   0       8     magic "MSMPOOL1"
//   8       4     version, 2
//   12      4     reserved, 0
//
// and holds one record per pooled vector. A record starts with 32 bytes:
//
//   offset  size  field
//   0       4     marker 0x31434556 ("VEC1")
//   4       4     vector number, 0 for the first record of the file
//   8       2     job tag
//   10      1     pooling mode (0 sum, 1 mean, 2 weighted sum)
//   11      1     output format (0 FP32, 1 BF16)
//   12      4     sample
//   16      2     table number
//   18      2     table-list position
//   20      2     D, elements per row (1 to 256)
//   22      2     n, bag length (0 to 1,024)
//   24      2     rows recorded below, equal to n unless the vector is poisoned
//   26      1     poison flag (0 or 1)
//   27      1     exponent offset k of the table's FP8 rows, signed (-16 to 15)
//   28      4     reserved, 0
//
// followed by the recorded rows in index order, each a 12-byte row header
//
//   offset  size  field
//   0       1     row format (0 FP32, 1 BF16, 2 FP16, 3 INT8, 4 E4M3, 5 E5M2)
//   1       1     tier (0 off-chip, 1 on-chip)
//   2       2     row bytes, row_bytes(format, D)
//   4       4     weight, FP32 bits (1.0 unless the mode is weighted sum)
//   8       4     row number within the table
//
// and the row's bytes as they lie in memory (the start of its first line).
// The record ends with the output vector as it left the block, 4D bytes for
// FP32 output and 2D bytes for BF16, without the padding of its last beat.
// The format is per row because the map gives it per range.

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace tb {

class PoolDump {
 public:
  struct Vector {
    uint16_t tag = 0;
    uint8_t pool = 0;
    uint8_t ofmt = 0;
    uint32_t sample = 0;
    uint16_t table = 0;
    uint16_t position = 0;
    uint16_t dim = 0;
    uint16_t n = 0;
    bool poison = false;
    int8_t exp_offset = 0;
  };

  struct Row {
    uint8_t fmt = 0;
    uint8_t tier = 0;
    uint32_t weight = 0x3F800000u;
    uint32_t index = 0;
    std::vector<uint8_t> bytes;  // at least row_bytes(fmt, dim); extra bytes are dropped
  };

  static constexpr uint32_t kMarker = 0x31434556u;
  static constexpr uint32_t kVersion = 2;

  static size_t row_bytes(uint8_t fmt, uint16_t dim) {
    switch (fmt) {
      case 0:
        return 4u * dim;
      case 1:
      case 2:
        return 2u * dim;
      case 4:
      case 5:
        return dim;
      default:
        return 4u * ((dim + 3u) / 4u) + 4u;
    }
  }

  static size_t out_bytes(uint8_t ofmt, uint16_t dim) { return (ofmt ? 2u : 4u) * dim; }

  PoolDump() = default;
  PoolDump(const PoolDump&) = delete;
  PoolDump& operator=(const PoolDump&) = delete;
  ~PoolDump() { close(); }

  bool open(const std::string& path) {
    close();
    file_ = std::fopen(path.c_str(), "wb");
    if (!file_) return fail("cannot open " + path);
    count_ = 0;
    error_.clear();
    const uint8_t magic[8] = {'M', 'S', 'M', 'P', 'O', 'O', 'L', '1'};
    put(magic, sizeof magic);
    put32(kVersion);
    put32(0);
    return ok();
  }

  // out holds at least out_bytes(v.ofmt, v.dim) bytes; padding past them is dropped
  bool add_vector(const Vector& v, const std::vector<Row>& rows, const uint8_t* out,
                  size_t out_len) {
    if (!file_) return fail("dump not open");
    if (v.dim == 0 || v.dim > 256 || v.n > 1024 || v.pool > 2 || v.ofmt > 1 || v.exp_offset < -16 ||
        v.exp_offset > 15)
      return fail("vector " + std::to_string(count_) + " has a field out of range");
    if (!v.poison && rows.size() != v.n)
      return fail("vector " + std::to_string(count_) + " is not poisoned but has " +
                  std::to_string(rows.size()) + " rows for n = " + std::to_string(v.n));
    if (rows.size() > 0xFFFF) return fail("too many rows");
    if (out_len < out_bytes(v.ofmt, v.dim)) return fail("output vector too short");
    for (const Row& row : rows) {
      if (row.fmt > 5 || row.bytes.size() < row_bytes(row.fmt, v.dim))
        return fail("vector " + std::to_string(count_) + " has a short or malformed row");
    }

    put32(kMarker);
    put32(count_);
    put16(v.tag);
    put8(v.pool);
    put8(v.ofmt);
    put32(v.sample);
    put16(v.table);
    put16(v.position);
    put16(v.dim);
    put16(v.n);
    put16(static_cast<uint16_t>(rows.size()));
    put8(v.poison ? 1 : 0);
    put8(static_cast<uint8_t>(v.exp_offset));
    const uint8_t reserved[4] = {};
    put(reserved, sizeof reserved);

    for (const Row& row : rows) {
      size_t length = row_bytes(row.fmt, v.dim);
      put8(row.fmt);
      put8(row.tier);
      put16(static_cast<uint16_t>(length));
      put32(row.weight);
      put32(row.index);
      put(row.bytes.data(), length);
    }
    put(out, out_bytes(v.ofmt, v.dim));
    ++count_;
    return ok();
  }

  bool close() {
    if (!file_) return error_.empty();
    bool closed = std::fclose(file_) == 0;
    file_ = nullptr;
    return closed ? error_.empty() : fail("close failed");
  }

  bool is_open() const { return file_ != nullptr; }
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
                              static_cast<uint8_t>(value >> 16),
                              static_cast<uint8_t>(value >> 24)};
    put(bytes, 4);
  }

  std::FILE* file_ = nullptr;
  uint32_t count_ = 0;
  std::string error_;
};

}  // namespace tb
